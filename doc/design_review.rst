Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and who worked concrete cases through it. Each row below is a fault shown with a failing case, the fix now in the specification, and the test or run that covers it. A second set of cases, found by reading the plan, follows the first.

.. list-table:: Faults found in the plan
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 1
     - A context traps while rename picks its next op in the same cycle. The op takes a register and sets its allocation bit while rollback returns and clears the mask, so the register leaks or the op retires after the trap.
     - high
     - A context is not eligible for rename in its trap cycle or the cycle after. An op renamed earlier is in the reorder buffer and its registers return with the mask.
     - TBD
   * - 2
     - The core launched three ops before it saw the trap and acknowledges after the second, so the third enters an empty queue and retires.
     - high
     - Ops written in the acknowledge cycle are discarded too, and the core may acknowledge only after its last op launched before it saw the trap.
     - TBD
   * - 3
     - At 4:2:1:1 a weight-1 context's FMAW becomes oldest in an empty reorder buffer while the others are backlogged. Its two groups are granted a round apart and the record comes 25 cycles after the entry became oldest.
     - high
     - The groups of one op are granted in consecutive cycles, a newly active context starts with one quantum, and an oldest FMA op unselected for eight cycles is granted ahead of credit.
     - TBD
   * - 4
     - Almost-full rises with three entries free, but a core may write once in the rising cycle and three times after it, and the fourth write is dropped.
     - high
     - Almost-full is decoded from the count register, and the core contract counts at most three writes from the first cycle almost-full is high, that cycle included.
     - TBD
   * - 5
     - An FMA group selected three cycles earlier holds the write slot a convert needs, so the convert issues three cycles after its producer's writeback.
     - high
     - A convert is selected without regard to its write slot and its result waits in a two-entry write buffer per bank half. The write sets the ready bits.
     - TBD
   * - 6
     - A context stalled 300 cycles on a load gains its weight at every replenish and then takes about 33 slots from each other context.
     - high
     - At replenish a context with no ready op keeps at most one quantum, and credits saturate.
     - TBD
   * - 7
     - A low-weight context's early load beats block the shared load stream while its LDs wait to rename, and context 0 loses about 4 points of share.
     - medium
     - Beats land in a 64 x 256 landing RAM with sixteen beats per context.
     - TBD
   * - 8
     - Reset while a load beat is owed leaves the first LD after reset one load behind, and a store packet cut by reset heads the next packet.
     - medium
     - The reset is also the streams' ARESETn, and the cores and the load-store unit are reset with the block and owe nothing across it.
     - TBD
   * - 9
     - An APB write of the trap enable lands while an op is queued, so neither the core nor the model knows which value the op sees. A W1C of the flags in the cycle of a merge loses the flag.
     - medium
     - Rounding mode and trap enable are captured when the op is written, and the flags' next value is (flags and not cleared) or merged.
     - TBD
   * - 10
     - With the plan's first latencies every op holds its reorder entry 16 cycles, so all 16 entries are busy at full rate.
     - medium
     - Rename to select is one cycle and an entry is reusable in its commit cycle, which leaves about 15 entries at full rate.
     - TBD
   * - 11
     - Accumulators in v0 to v15 with va and vb in banks that half of them use make two groups in four take a second read cycle, and lane use falls to about 67%.
     - medium
     - The placement rule is kept and the specification states the bank rule for software. Steering results away from their sources was rejected because registers would migrate into a few banks.
     - TBD
   * - 12
     - At 15:1:1:1 a trap in context 0 moves a weight-1 context's commit by up to 15 cycles, and the squashed work of context 0 delays the others by about 6 cycles.
     - medium
     - Consecutive group grants remove the credit-state case, and the squashed work is bounded by context 0's groups in flight. The target is measured at equal and 4:2:1:1 weights, and the shift at extreme weights is a stated limitation.
     - TBD

.. list-table:: Cases from a second reading of the plan
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 13
     - After a trap the core writes ST B, and a load-store unit that matches store data to addresses in order writes B's data at the address of the squashed ST A.
     - high
     - The load-store unit contract states that at a trap the core cancels the address of every ST without a retire pulse, and that every retired ST sends both beats.
     - TBD
   * - 14
     - A stream of moves keeps both write halves of one bank busy, so another context's load beat waits for as long as the moves continue and its landing area fills.
     - high
     - A load write or store read that has waited eight cycles blocks new FMA selects and convert writes on its bank half until it is served.
     - TBD
   * - 15
     - At 4:2:1:1 with one bank conflict per op, a weight-1 context's overflowing FMAW becomes oldest and is reported 24 cycles later.
     - high
     - An FMA op that has been its context's oldest entry for eight cycles without a select is granted ahead of credit and still charged.
     - TBD
   * - 16
     - A lightly loaded context with a dependent chain finishes about 10 cycles earlier when context 0 traps, because small arbitration shifts add up, and the backlogged check only looked for later commits.
     - medium
     - The isolation tests check movement in both directions.
     - TBD
   * - 17
     - A dropped LD adds two beats to a discard count, so the next two beats, which belong to the oldest accepted LD, are discarded and every accepted LD receives its successor's data.
     - high
     - Every LD written gets a number in its context's load order, and beats of LDs that will not execute are dropped at their own position.
     - TBD
