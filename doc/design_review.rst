Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and who worked concrete cases through it. Each row below is a fault shown with a failing case, the fix now in the specification, and the test or run that covers it. A second set of cases, found by reading the plan, follows the first. A named test that fails is listed in ``dv/tb/known_failures.txt`` and reported as an expected failure, and its row says so.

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
     - Top-level test ``corner_trap_next_op`` (the next op written at each cycle around the trap), with the free, mapped and pending partition asserted every cycle by the rename checker and the testbench's rename mirror.
   * - 2
     - The core launched three ops before it saw the trap and acknowledges after the second, so the third enters an empty queue and retires.
     - high
     - Ops written in the acknowledge cycle are discarded too, and the core may acknowledge only after its last op launched before it saw the trap.
     - Top-level test ``corner_ack_after_three`` (three ops launched after the trap, acknowledge at the earliest legal cycle). The almost-full rule is asserted at the port by the top-level monitor, and the acknowledge rule by the bound checker ``jv_core_chk`` in every test, which ``core_ack_early`` shows firing on a core that acknowledges too early.
   * - 3
     - At 4:2:1:1 a weight-1 context's FMAW becomes oldest in an empty reorder buffer while the others are backlogged. Its two groups are granted a round apart and the record comes 25 cycles after the entry became oldest.
     - high
     - The groups of one op are granted in consecutive cycles, and an FMA op that has been its context's oldest entry for eight cycles without a select is granted ahead of the fair order. The bound is counted from the cycle the entry becomes oldest, at equal and at 4:2:1:1 weights.
     - Top-level tests ``target_trap_latency`` and ``trap_latency_weight1`` (11 to 19 cycles over 64 traps), and the trap-latency monitor in every test. ``target_trap_latency`` with seed 16 reaches 19 cycles with bank conflicts in every context at 4:2:1:1. ``random_mix`` fails with seed 254 (27 cycles) and is an expected failure.
   * - 4
     - Almost-full rises with three entries free, but a core may write once in the rising cycle and three times after it, and the fourth write is dropped.
     - high
     - Almost-full is decoded from the count register, and the core contract counts at most three writes from the first cycle almost-full is high, that cycle included.
     - Top-level tests ``contract_blocked`` (no overflow under the contract) and ``contract_break`` (a core that breaks it sets the error bit).
   * - 5
     - An FMA group selected three cycles earlier holds the write slot a convert needs, so the convert issues three cycles after its producer's writeback.
     - high
     - A convert is selected without regard to its write slot and its result waits in a two-entry write buffer per bank half. The write sets the ready bits.
     - Top-level test ``target_utilization``, with the convert destinations in the banks the FMA writes (worst 1 cycle). ``utilization_convert_one_bank`` puts every convert destination in bank 0 (worst 1 cycle). The convert-latency monitor runs in every test and fails every late group except one that waits behind an older convert of its context, a busy unit or port or a full write buffer, which is counted. Such waits reach 61 cycles in the random mixes and 755 in the stress tests, which is a known issue.
   * - 6
     - A context stalled 300 cycles on a load gains its weight at every replenish and then takes about 33 slots from each other context.
     - high
     - The FMA is granted by start-time fair queuing over a system virtual time. A context with no ready op falls back level with the least-served ready context, so it cannot bank a share.
     - Top-level test ``load_stall_300`` (one context's load held 300 cycles at equal weights, every window after the release within the share bound) and ``share_load_stall``.
   * - 7
     - A low-weight context's early load beats block the shared load stream while its LDs wait to rename, and context 0 loses about 4 points of share.
     - medium
     - Beats land in a 64 x 256 landing RAM with sixteen beats per context.
     - Top-level test ``share_early_beats`` (every context's share at 4:2:1:1 within 2 points, and the others' op latencies within the flooding bound) and the memory-path unit test (landing isolation).
   * - 8
     - Reset while a load beat is owed leaves the first LD after reset one load behind, and a store packet cut by reset heads the next packet.
     - medium
     - The reset is also the streams' ARESETn, and the cores and the load-store unit are reset with the block and owe nothing across it.
     - Top-level test ``reset_mid_traffic`` and the resets in mid-traffic of every unit test.
   * - 9
     - An APB write of the trap enable lands while an op is queued, so neither the core nor the model knows which value the op sees. A W1C of the flags in the cycle of a merge loses the flag.
     - medium
     - Rounding mode and trap enable are captured when the op is written, and the flags' next value is (flags and not cleared) or merged.
     - Top-level tests ``cfg_ctrl_change`` and ``cfg_flags_w1c``.
   * - 10
     - With the plan's first latencies every op holds its reorder entry 16 cycles, so all 16 entries are busy at full rate.
     - medium
     - Rename to select is one cycle and an entry is reusable in its commit cycle, which leaves about 15 entries at full rate.
     - Top-level test ``target_utilization``, which reports peak reorder and register occupancy (15 entries and 23 registers at 100% lane use).
   * - 11
     - Accumulators in v0 to v15 with va and vb in banks that half of them use make two groups in four take a second read cycle, and lane use falls to about 67%.
     - medium
     - The placement rule is kept and the specification states the bank rule for software. Steering results away from their sources was rejected because registers would migrate into a few banks.
     - Top-level test ``target_utilization_collide``, which reports the lane use with colliding placement (50.0%, against 100.0% under the bank rule).
   * - 12
     - At 15:1:1:1 a trap in context 0 moves a weight-1 context's commit by up to 15 cycles, and the squashed work of context 0 delays the others by about 6 cycles.
     - medium
     - The arbiter keeps no round-robin credit state for a trap to shift, and a trapping context keeps its turns as empty two-slot ops until its next FMA op arrives, for at most TURN_LIMIT cycles after the flush (256 from reset). The squashed work is bounded by context 0's groups in flight. The target is measured at equal and 4:2:1:1 weights, and the shift at extreme weights is a stated limitation.
     - Top-level tests ``target_trap_isolation_equal``, ``target_trap_isolation_4211``, ``target_trap_isolation_backlog_equal``, ``target_trap_isolation_backlog_4211`` and ``isolation_15111`` (-25 to +12 cycles at 15:1:1:1, reported only). ``target_trap_isolation_backlog_4211`` fails (+10 cycles) and is an expected failure.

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
     - Top-level test ``store_precision``.
   * - 14
     - A stream of moves keeps both write halves of one bank busy, so another context's load beat waits for as long as the moves continue and its landing area fills.
     - high
     - A load write or store read that has waited eight cycles blocks new FMA selects and convert writes on its bank half until it is served.
     - Top-level test ``load_write_starvation``.
   * - 15
     - At 4:2:1:1 with one bank conflict per op, a weight-1 context's overflowing FMAW becomes oldest and is reported 24 cycles later.
     - high
     - An FMA op that has been its context's oldest entry for eight cycles without a select is granted ahead of the fair order and still charged.
     - Top-level test ``target_trap_latency`` with one bank conflict per op and ``trap_latency_weight1`` (11 to 19 cycles with one conflict per op). ``target_trap_latency`` with seed 16 reaches 19 cycles.
   * - 16
     - A lightly loaded context with a dependent chain finishes about 10 cycles earlier when context 0 traps, because small arbitration shifts add up, and the backlogged check only looked for later commits.
     - medium
     - The isolation tests check movement in both directions. Kept turns of the trapping context and a rate tier ahead of the fair order keep the other contexts' grants where they were.
     - The four trap-isolation tests check movement in both directions. ``target_trap_isolation_backlog_4211`` fails (+10 cycles) and is an expected failure.
   * - 17
     - A dropped LD adds two beats to a discard count, so the next two beats, which belong to the oldest accepted LD, are discarded and every accepted LD receives its successor's data.
     - high
     - Every LD written gets a number in its context's load order, and beats of LDs that will not execute are dropped at their own position.
     - Top-level test ``contract_break`` (a dropped LD between accepted LDs) and the memory-path unit test.

.. list-table:: Review of later changes
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 18
     - Stores may now issue behind an older ST that has issued, so one context's stores stream at one beat per cycle. A remembered index of the last issued ST outlives its commit, and sixteen entries later a much younger ST whose reorder index happens to follow it is released while an older op can still trap.
     - high
     - The remembered index is forgotten in the cycle the reorder head leaves that ST and at a flush of the context.
     - Memory-path unit tests for reorder-index wrap, stores behind other ops and a flush between chained stores; checker assertion that an issued ST is the head or directly follows an issued ST that has not committed; top-level tests ``stream_throughput_store`` and ``store_precision``.
   * - 19
     - At 4:2:1:1 a conflict-free oldest op of context 3 waits while an op of context 0 in the slot has its second read cycle held two cycles by convert reads, or while a convert that has waited eight cycles blocks its write bank, and its trap record comes 21 or more cycles after it became oldest.
     - medium
     - Two cycles before an oldest op turns urgent, convert reads keep off the read ports of the op in the slot, never hold a read cycle of an oldest op in the slot, and keep off an urgent op's first ports when the slot is free for it. An urgent op is exempt from the aged-convert block. Several urgent ops went by rate, lead and ready order, an order that row 45 replaces. The ten-cycle wait holds while the op's context is not a whole step ahead, no other context has a due or urgent op and no aged load write or store read blocks its banks, and the cases outside these conditions are listed with their cost.
     - Scheduler checker assertion of the ten-cycle wait under those conditions in every top-level test; ``target_trap_latency`` at its seeds and ``trap_latency_weight1``. ``target_trap_latency`` with seed 16, with bank conflicts in every context, reaches 19 cycles.
   * - 20
     - A context held by a mark competes with empty turns while its head op still waits for its sources, or with an empty queue, so other contexts lose slots that the trap-free run gave them (+4 and +6 cycles at 4:2:1:1).
     - medium
     - A held context keeps a turn only in the cycles in which its head op would compete without the hold, and none with an empty queue. A context whose trapping op was its last FMA op keeps no turns.
     - Top-level tests ``target_trap_isolation_equal``, ``target_trap_isolation_4211``, ``target_trap_isolation_backlog_equal`` and ``target_trap_isolation_backlog_4211``, the last of which fails (+10 cycles) and is an expected failure; checker assertions that a held context is never granted and that an empty turn belongs to a held or kept context.
   * - 21
     - A read cycle held by convert reads after the select moves the group's writeback, so a mark matched to a reservation booked at select finds no entry four cycles ahead and younger ops keep executing.
     - medium
     - The specification states what the scheduler already does: each group books its reservation, with context and trap enable, in its actual last read cycle L for L+7, and ``fma_mark`` in L+3 is matched to that entry.
     - Checker assertion that ``fma_mark`` only comes with a valid reservation four cycles ahead of its writeback, and the reservation assertions that each writeback lands in its booked slot.
   * - 22
     - A trap-enabled context alone with every group falsely marked takes empty turns through its hold and passes two ops every twelve cycles, not eleven, and with competitors each empty turn costs it share.
     - medium
     - No kept turn is taken while no other context has an eligible op, and an empty turn taken during a hold ends in the cycle the hold ends without a flush. The figure of eleven cycles holds, and the share cost of a false mark with competitors is stated.
     - FMA arbiter checker assertion that an empty turn holds the slot for its read cycles unless its hold ends without a flush. ``target_utilization_marked`` marks every one of its 2,000 groups and checks the eleven-cycle figure. Every ``random_mix`` seed marks groups (434 to 2,256 per seed) with other contexts competing, but no test measures the share cost of a false mark. Seed 254 fails the trap-latency bound and is an expected failure.
   * - 23
     - Whether FMA_SLOTS and FMA_LOST count empty kept turns and held ops was not stated, so the counters could not be checked.
     - medium
     - FMA_SLOTS counts the cycles in which a read cycle of the context issues or is held back, and never an empty turn. FMA_LOST counts another context's read cycles only while the context's ready head op is not held.
     - The top-level check, in every test, that FMA_SLOTS of a context without traps is at least the slots seen at the lanes.
   * - 24
     - A mark hold begun just before a flush from an older load fault outlasts the flush, so the handler's next op waits for an empty turn.
     - low
     - Every hold of a context ends at its flush, because the flush drops its reservations and marks.
     - Checker assertion that nothing of a context survives its flush cycle; ``corner_two_traps``.
   * - 25
     - The isolation figures depended on an unstated handler, and the definition of wasted lane time counted the trapping op's own read cycles while the table did not.
     - medium
     - The isolation handler is specified (acknowledge h cycles after the record, write again every op after the trapping op, not the trapping op), the definition counts only work that the trap run repeats plus empty turns, and the shifts are given for h = 0, 2, 16 and 64. The backlogged case at 4:2:1:1 stays a miss at every h, and a handler that acknowledges 16 cycles or more after the record can miss in the other cases.
     - The three top-level isolation tests at h = 0, and ``trap_isolation_*`` at h = 2, 16 and 64 with four seeds each. Expected failures: backlogged at 4:2:1:1 at every h, and backlogged at 1:1:1:1 in two of four runs with h = 16 and two of four with h = 64. Every other run stays within 4 cycles, the runs below their share with h = 64 included.
   * - 26
     - The budget row gave the mark three cycles after the select, which holds only for group 0 of a conflict-free FMAW, and the ``fma_in`` timing left out read cycles held by convert reads.
     - low
     - The mark and ``fma_in`` are counted from the group's last read cycle L (``fma_in`` in L+2, ``fma_mark`` in L+3, writeback in L+7).
     - FMA and scheduler checker assertions on the reservation and the mark.
   * - 27
     - The testbench could not see ``fma_mark``, so it could not check the mark against the test or tell where a younger op slipped.
     - low
     - ``fma_mark`` is an observation point of the top-level monitors.
     - The top-level monitor check, in every top-level test, that ``fma_mark`` follows each group on ``fma_in`` by one cycle, as the test on the exponent fields of its source registers gives, and is low after a cycle with no group. A group whose context is flushed in the mark cycle is not checked, and no monitor yet finds the younger op that slips past a mark.
   * - 28
     - A weight change under load left open whether stored allowances are clamped to the new range and whether the next grant adds the old step or the new one.
     - low
     - From the cycle the new weight is in CTRL every allowance earns, pays and is clamped with the new weights, and the changed context's next grant adds its new step. This is what the arbiter does.
     - Top-level test ``weight_change``.
   * - 29
     - "A context within its rate waits at most for the op in the slot" was false, since due and urgent ops, contexts within their rates with smaller leads and kept turns also go first.
     - low
     - Restated as a property of the rate tier: a context above its rate never passes one within its rate.
     - Top-level tests ``target_trap_isolation_equal`` and ``flooding``.
   * - 30
     - A convert result that an FMA writeback sends to its write buffer waits while newer convert results of another context are written straight into the same bank half. A move flood of context 0 into bank 0 kept context 1's parked move for 567 cycles, and ``cvt_pending`` held every commit of context 1 with it.
     - high
     - A result that has waited three cycles in a buffer sends every convert result selected after that for its bank half into the buffer behind it, and holds new FMA selects that would write its bank off, except an urgent op's, until it is written.
     - Top-level test ``convert_buffer_flood`` (the victim's move against the flooding bound of 8 cycles at eleven offsets), scheduler checker assertions ``a_park_bound`` (64 cycles) and ``a_cvt_no_pass_aged``.
   * - 31
     - The first form of that fix let no result skip a buffer that held or was owed a result. One parked result then slowed its bank half to two results in six cycles for good: 72.2% lane utilization and convert selects 8 cycles late with every convert destination of the utilization stream in bank 0, and +38 cycles for a second context converting into the same bank.
     - high
     - A newer result may pass a parked one while the parked one is young, as above.
     - Top-level tests ``utilization_convert_one_bank`` and ``convert_one_bank_two_contexts``.
   * - 32
     - The age counted only the older buffer entry, from the cycle it became the older one, so a flush of the older entry's context restarted the count of the younger entry of another context, about 7 cycles later with whole-bank FMA writebacks in every cycle.
     - low
     - Each entry counts from the cycle it entered its buffer, and the checker counts the same way.
     - Scheduler checker assertion ``a_park_bound``. The case was worked through by hand and is not a test of its own.
   * - 33
     - The interface's outcome row for an FMA writeback meeting a convert or load write on one bank half pointed to a section that does not exist and left out the outcomes of aged convert results and aged load writes.
     - low
     - The row gives the outcomes and points to Pipeline and budgets.
     - Top-level tests ``convert_buffer_flood`` and ``load_write_starvation``.

The load-store unit and the cluster were reviewed the same way before their design started, by a reviewer who had no part in their plan and who received the requirements, that plan and the vector unit's interface and architecture. The fixes are in the load-store document and the interface document. The tests named below exist in the unit testbench of ``jv_lsu`` and, where the row says so, in the cluster testbench. The unit tests have run against ``jv_lsu`` and every one of them still fails, at least on the reset rule that outputs are quiet from the first reset cycle, so the column says what else each run found (test plan, section Load-store unit testbench). The cluster tests have not yet run against ``jv_lsu``, apart from three first runs described in the test plan. Rows L1 and L5 also have tests of the vector unit's side at ``jv_top``, which run in ``make test``.

.. list-table:: Review of the load-store unit and cluster plan
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - L1
     - An STS whose element 3 has no mapping becomes oldest at once and, under the former ST rule, sends its data before its check has arrived. It then traps and is cancelled, so the next retired ST receives its beats and every later store of the context writes another store's data. A younger ST issued behind a store whose check is still outstanding leaks its data the same way.
     - high
     - A store reads its register and sends its data only after its own check has arrived with no fault bit, and it issues behind an older store only when that store has sent its data. Every store that sends data therefore retires.
     - At ``jv_top``: ``lsu_store_late_check`` (a store and a younger one wait for a check up to 140 cycles late), ``lsu_store_behind_store`` (a store behind an older store whose check is outstanding, clean or faulting) and ``lsu_store_fault``, with the stream checker's ``a_store_clean`` and ``a_store_after_clean`` (no store packet of a context without a clean check of its own live store). Unit and cluster test ``lsu_faulting_sts_then_st`` (a faulting STS followed by STs, walks of random latency, memory image checked against the model). The unit runs do not drain, because a lookup of a page with no mapping walks again and again.
   * - L2
     - One context streams aligned STs at a write latency of 24 cycles. A pending entry then lives about 30 cycles from check to write response, so eight entries give 0.53 W beats per cycle, short of the 0.9 target.
     - high
     - Sixteen pending stores per context. Data rows are freed at the W handshake and the range is kept until the write response.
     - Unit and cluster test ``target_lsu_store_stream``, which reports W beats per cycle and the peak of pending entries. The unit run gives 1.000 W beats per cycle with a peak of 20 stores checked and not yet written, more than the sixteen that the specification allows.
   * - L3
     - A write-port walk for a retired STS (page A) and an access-port walk for a younger LD (page B) of the same context are outstanding. The walker answers B first, and a response that names only the context gives B's page and permissions to A, so the store writes the wrong page, possibly a read-only one.
     - high
     - Every walk carries a tag of context and lookup port that its response returns, and responses may come in any order.
     - The walker model reorders responses in every cluster test, and the directed test ``lsu_walk_reorder`` of both testbenches answers two outstanding walks of one context in reverse order. The unit run finds nothing beyond the reset rule.
   * - L4
     - A unit-stride ST at virtual address 0x0FE0 crosses into a page that maps below the first one in physical memory. A single range from the first translation misses the second part, so a younger LD of that page reads memory before the store writes and returns stale data.
     - high
     - A unit-stride store keeps one physical range per page part, and a strided or indexed store the hull of its elements' physical bytes.
     - Unit and cluster test ``lsu_page_cross_store_load`` (page-crossing stores onto non-adjacent physical pages, followed by loads of each part). The unit runs find nothing beyond the reset rule.
   * - L5
     - An LDX.H packet has sent two of its four beats when its context traps. Rollback drops the other two, and the next void beat and the following packet fill the gap, so every later LDX and STX of the context uses another op's indices, or the unit waits forever for TLAST.
     - high
     - A packet starts only when its context's index credit covers all of it and, once started, is completed even through rollback. The load-store unit takes packets by position and raises the index-protocol error when TLAST or void does not match.
     - At ``jv_top``: ``lsu_index_trap`` (an LDX.H packet that starts in its context's trap cycle is completed after the flush, and an LDX.H held back by short credit is squashed and sent void) and ``lsu_index_credit``, with the stream checker's ``a_packet_length``, ``a_void_packet``, ``a_packet_credit``, ``a_credit_held`` and ``a_packet_completes``. Unit and cluster test ``lsu_trap_mid_index_packet``. The unit runs fail on the repeated walks of a page with no mapping (seed 1) and on the order and strobes of store writes (seed 2).

Load-store specification
------------------------

The specification of the load-store unit and the cluster (the load-store document, the load-store unit interfaces and the load-store sections of the interface document) was reviewed against the requirements and its plan by a reviewer who had no part in either, before any RTL of the unit was written. The cases were worked through the stated rules and budgets by hand. The rows continue those of the plan review. The fix of L8 is in the specification and in the RTL of access generation, and the fixes of L6, L9 and L11 are in the specification and in the RTL of the store unit. The other fixes are proposed and are not yet in the specification. The tests named are planned with the cluster testbench unless the row says otherwise.

.. list-table:: Review of the load-store specification
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - L6
     - A retired ST whose page has lost its mapping fails its write-port lookup, so it sends no AW, no W beat and receives no write response. Its data rows are freed only at a W handshake and its range and pending entry only at its last write response, so all three stay allocated for good. A younger LD of the same bytes waits on the range forever and its context hangs, and sixteen such stores leave the context without a pending entry.
     - high
     - An access whose write-port lookup fails sends nothing and counts as answered. The store's rows are freed once its last access is answered and its last W beat accepted, and its range and pending entry when every access has received its write response or failed its lookup. Done in the specification and in ``jv_lsu_store``.
     - Unit test ``lsu_write_lookup_fault``: 21 retired stores (ST, STS.H whose later accesses fail, STX.W) whose page is unmapped and invalidated before the write, each followed by an LD of the same physical bytes through another page. The unit runs find every lookup error and release the ranges, and count in STORE_OPS the stores that had no write at all, which the interface document's definition leaves out (seed 2). Seed 1 does not drain on the repeated walks of another context. Checker assertion on pending-entry release not written.
   * - L7
     - An LD waits for a walk when an older op of its context traps, so the LD is dead and never looks up again. The response is cached and also held for the context and lookup port. The handler remaps the page and writes TLB_INVAL for the context, which clears the entry but not the held result, and the restarted LD of the same page is answered from the held result with the old physical page. Across a context switch this is another address space's page.
     - high
     - A held walk result is dropped at the kill of its context and by every invalidation that matches its context and page. A waiting access that then misses sends a new walk. Done in the specification and in ``jv_lsu_tlb``, which takes ``kill``: the kill drops the access port's held result and marks an access-port walk still owed so that its response is cached but not held, and an invalidation drops a result held from an earlier cycle.
     - Unit test of ``jv_lsu_tlb``: directed ``held_result_dropped`` (this case, a held no-mapping result followed by a page invalidation, and a no-mapping result of a killed walk) and random ``kills_and_invalidations``, against the bench's model of the rules. Unit test ``lsu_inval_after_dead_walk``: a walk in flight for an LD killed by an older trap, then the handler either remaps the page and writes TLB_INVAL or maps a page that had no mapping, and the restarted LD is checked against the model with two walks per round. The unit run fails in every round of the second kind: the restarted LD faults from the killed walk's no-mapping result without a walk.
   * - L8
     - An LDS.W of context 2 with sixteen TLB misses keeps access generation busy for hundreds of cycles, with an LD at the queue head and an LDX.W behind it. The vector unit sends the LDX.W packet as soon as vb is ready, while access generation sees only its current op and the queue head, so the beats count as having no indexed op waiting. They are dropped with the index-protocol error, and the LDX.W later waits forever for a packet that has already been sent. A void packet of a discarded LDX arrives early in the same way.
     - high
     - ``jv_lsu_req`` pulses ``index_wr`` with the op's size and mark for every indexed op that it stores, and access generation keeps these in order per context and every beat that credit admits. The first beat of a packet takes the oldest op written whose packet has not started, which gives the packet's length, so length, void and a real packet for an op not taken are checked as the beats arrive. A beat is a protocol error for want of an op only when every indexed op written has its packet. Done in the specification and in ``jv_lsu_agen``.
     - Unit test ``lsu_index_packet_early`` (LDX and STX packets sent while an LDS.W with sixteen misses is ahead of them, and LDX ops squashed behind a trap). The unit runs raise no index-protocol error. Checker assertion not written.
   * - L9
     - The store stream cannot reach 0.9 W beats per cycle. A pending entry is taken at the first pick P and kept until the write response. With the check in P+3 and registered on arrival as load beats are, the vector unit's store read in P+4 and P+5, commit in P+6, the retire pulse in P+7, the write pick in P+8, AW in P+11 and the response 24 cycles after AW, an entry lives at least 36 cycles, so sixteen entries give at most 0.89 beats per cycle (0.86 with the latency counted from the last W beat).
     - medium
     - Twenty pending stores per context (``JV_STORE_PEND_N``), which covers a lifetime of 44 cycles at 0.9 beats per cycle. The budget table of the unit interfaces states the store round trip, 40 cycles from pick to the entry offered again with the response 24 cycles after the last W beat. Done in the specification and in ``jv_lsu_store``.
     - Unit test ``target_lsu_store_stream``, which also reports the pending-entry lifetime (check to last write response plus the three cycles from pick to check) and the peak of pending stores: 1.000 W beats per cycle, lifetime 38.1 cycles on average and 54 at most, peak 20. The cluster test reports the peak only.
   * - L10
     - The isolation target cannot be met while context 0 floods faulting indexed loads. Every faulting, killed or discarded load op is still answered with two beats, and context 0 always has a complete beat, so the round-robin load stream gives it one beat in four. Contexts 1 to 3, which fill the stream when context 0 is idle, then get 0.75 beats per cycle, 75% of their figure against the target of 90%.
     - medium
     - Beats of dead load ops go behind the complete beats of other contexts, with one dead beat at least every sixteen cycles so that they cannot starve. A flood then takes about 7% of the stream. The cost is that a context's first loads after its own trap wait behind its dead beats. Without this change the target must be restated as the round-robin share of the stream. Done in the specification and in ``jv_lsu_load``: live and dead beats keep separate round-robin turns, and a dead beat goes next after 15 live picks in a row that passed it.
     - Unit test of ``jv_lsu_load``: every dead beat sent with the stream always ready is checked against the complete live beats of other contexts by the budgets, and a complete dead beat must leave within 16 cycles (``dead_flood``, ``dead_mix``, ``faults_and_errors``, and ``dead_floor``, in which live ops that need no read fill the stream and 160 of context 0's 800 dead beats go by the floor). Unit and cluster test ``target_lsu_isolation`` with context 0 flooding LDX.W whose first element has no mapping and a handler that acknowledges at once. The unit run gives contexts 1 to 3 a ratio of 0.912 under this flood, and the run fails its own checks on the reset rule and on more than sixteen pending stores in the store flood.
   * - L11
     - One store error is reported per cycle, and a second one waits a cycle. A burst of failing write responses of context 1 arrives one per cycle while the write-port lookups of contexts 2 and 3 fail in consecutive cycles, so two lookup errors wait for one slot. One is lost, and a context whose only failure it was gets no error bit, no STORE_ERROR record and no interrupt for a store that was not written.
     - medium
     - ``err_store_*`` becomes two report channels, ``err_write_*`` for write responses and ``err_lookup_*`` for write-port lookups, both taken by ``jv_lsu_csr`` in the same cycle. Within one context the write response is recorded first. Done in the specification, ``jv_lsu_store`` and ``jv_lsu_csr``.
     - Unit test ``lsu_store_error_burst`` with 192 error responses of context 1 and the failed lookups of contexts 2 and 3 released one cycle apart inside the burst; every error bit and record is checked against the model. The unit runs set every bit and record and fail on STORE_OPS as in L6.

Arbitration changes for trap latency
------------------------------------

The later changes to the arbitration (exponent summary and select hold, urgent lead, urgent convert ops, per-context limit of kept turns, isolation arithmetic, and the convert reads that keep off the first ports of only the urgent op that goes first) were reviewed against the whole architecture document and the requirements' targets, before their RTL. The fixes below are in the specification and the RTL.

.. list-table:: Review of the arbitration changes for trap latency
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 34
     - Equal weights, conflict-free ops. The write buffers of bank 2 are full and FMA writebacks are booked to bank 2 through cycle 112. In cycle 100 context 1's CVT.N, predicted to overflow and writing bank 2, and context 0's FMAW, trap-enabled and writing bank 2, both become oldest, with the FMA slot held through cycle 100. From 101 the urgent convert forbids every new FMA grant that writes bank 2, urgent ops included, while its own groups wait for the buffer until 112 and 113. The FMAW is selected in 114 and its record appears in 124, 24 cycles after it became oldest. Before the change an urgent op was exempt from the hold of parked convert results, so the FMAW was selected by cycle 110 and recorded by 120. The ten-cycle wait states this case as two cycles.
     - high
     - Neither bank claim of an urgent convert op holds an urgent FMA op, which goes first, and the claim on the source banks holds only while the op's next group has its source ready. The convert bound is recomputed with that FMA op's read cycles, up to six, ahead of the groups: record by O+19 with one urgent FMA op ahead, and each such op that writes the destination bank adds two cycles to the full-buffer case (architecture document, Convert ops). The ten-cycle wait of the FMA op lists the convert as a delay until the op turns urgent plus two cycles.
     - Top-level directed test ``trap_latency_urgent_convert_bank`` (this case, and the case of the slot op being its context's oldest entry) and the trap-latency check in every test.
   * - 35
     - Context 0's urgent CVT.N waits for a full write buffer until O+12 as the stated left-out case allows. Context 1's urgent CVT.N, oldest in the same cycle with free buffers and ports, waits behind it because the lowest-numbered urgent op keeps the unit until its group 1 is selected. Its groups are selected in O+14 and O+15 and its record appears at O+21, outside the bound though none of its own left-out cases applies.
     - medium
     - An urgent op keeps the convert unit only in cycles in which its next group can be selected, and another urgent op goes in the others. Urgent groups that can be selected together go in round-robin order, and the pointer stays on an op after its group 0 (architecture document, Convert ops).
     - Top-level directed test ``trap_latency_two_urgent_converts``, with the first op's destination buffer full.
   * - 36
     - The wasted time at 4:2:1:1 is given as 6, 7, 14 and 38 cycles in whole two-cycle turns for h = 0, 2, 16 and 64. For h = 2 the share is 13 x 4 / 8 = 6.5 cycles, which is 6 or 8 in whole turns, never 7, and the expected figures of the isolation runs are taken from this list.
     - low
     - The figures are given in cycles, 5.5, 6.5, 13.5 and 37.5, and rounded up to whole two-cycle turns, 6, 8, 14 and 38 (architecture document, Arbitration and isolation).
     - The backlogged isolation runs report the stated figure beside their shift (``trap_isolation_*_backlog_*``, ``target_trap_isolation_backlog_*``).

Register-file read ports
------------------------

The rule for every meeting of two requests on one register-file read port, with the convert and FMA trap-latency arithmetic redone from it, was reviewed against the whole architecture document and the requirements. Row 37 is the fault that led to the rule, and rows 38 to 42 were found in its review. The fixes are in the specification and, for row 37, in the RTL.

.. list-table:: Review of the read-port rule
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 37
     - Four trap-enabled contexts at 1:1:1:1 with CVT.N sources predicted to overflow. Context A's oldest FMA op is urgent and, after convert reads held its first read cycle twice, due. Context B's oldest op is an urgent CVT.N whose next group reads a bank half of A's first read cycle. The slot is free, the due rule selects A and the convert pick selects B's group, so both enable one read port. The port reads A's register, B narrows another context's register, and wrong bf16 halves are committed and stored. Pipeline and budgets held a due op's first ports against the convert, while Convert ops said that an urgent convert's reads do not give way to them.
     - high
     - Pipeline and budgets gives one table of read-port meetings. A due op's first read cycle goes before every convert group, urgent or not, and urgent groups keep off a due op's first ports in ``jv_sched_fma``. Because the urgent convert's claim holds every other op on its banks, such a due op is urgent, and the convert bound becomes O + 13 + 6u + 2v with u urgent FMA ops and v other urgent convert ops (architecture document, Convert ops).
     - Top-level tests ``read_port_share``, seeds 1 to 8, ``read_port_share_4211``, seeds 1 to 4, and ``read_port_urgent_fma`` and ``read_port_urgent_fma_4211``, in which urgent FMA ops meet urgent CVT.N groups, store reads and index reads, and the scheduler checker's ``a_read_port_one`` (no read port requested by two requesters in one cycle) in every top-level test. On the RTL before the fix ``a_read_port_one`` fires in ``read_port_share`` seeds 3, 4, 7 and 8, in ``read_port_share_4211`` seeds 2 and 4, and in every listed seed of the two urgent tests.
   * - 38
     - Context 0's FMAW X (k = 2) is oldest at O and urgent from O+5, because context 3's head op has five read cycles. Urgent CVT.N groups of contexts 1 and 2 take X's first ports in O+7 and O+12, and in each of those cycles context 3's five-cycle op takes the free slot. X is due and selected in O+17 and recorded in O+27, where the document gave a wait of 12.
     - medium
     - The case left out of the wait states a wait of 24 - k, 22 for this op: in each of the two cycles that make the op due, another op may take the free slot for up to six read cycles (architecture document, Trap latency). No RTL change: leaving the slot empty in those cycles would lower the wait to 12, but the record would still come after the bound, at 12 + k + 8 cycles, and the empty cycles would have to be added to the proved progress bound of the FMA arbiter.
     - The trap-latency monitor in every top-level test. No directed test reaches this case.
   * - 39
     - Row 3 of the read-port meetings applied only when no op was due. Context 1's head op is due but held by an urgent convert's claim, so it takes no slot, and two MOVs of context 3 that read bank 1 from the register file take the first ports of context 0's urgent FMA.VV in O+9 and O+10, so it is recorded in O+21.
     - low
     - Row 3 applies when no due op is selected, which is what the RTL does: a due op is selected only when nothing blocks it, and only a selected due op's first ports are held.
     - The scheduler checker's ten-cycle wait (``a_oldest_granted``) in every top-level test, which counts only a selected due op as going first.
   * - 40
     - A convert group that misses its bypass reads bank 2, and in the same cycle the arbitration picks an op that is neither due nor urgent and reads bank 2 half 0. Arbitration and isolation granted the convert after the FMA pick, so a model written from it selects the FMA op, while the read-port meetings select the convert group.
     - low
     - The convert grant in Arbitration and isolation no longer says that it follows the FMA pick and refers to the read-port meetings.
     - ``a_first_read_claims`` and ``a_free_pick_granted`` in the scheduler checker, which fail an op that the arbitration would pick unless a convert read took its first ports.
   * - 41
     - Convert ops said that a new FMA op whose first read cycle takes an urgent convert op's ports is due. With the convert's group 0 waiting for a full write buffer, an urgent FMA op that is not due is selected and reads that group's source port, with no meeting.
     - low
     - Convert ops says that a new FMA op on the urgent convert's source banks is urgent, and that when its first read cycle meets one of the convert's groups it goes first only once it is due.
     - The convert bound that follows, in ``corner_convert_trap_latency``, ``trap_latency_urgent_convert_bank`` and ``trap_latency_two_urgent_converts`` and the trap-latency monitor in every top-level test.
   * - 42
     - Group 1's destination half has a full write buffer, and a load write to that half has waited eight cycles. The last FMA writeback passes in O+12, the load write takes O+13, no drain is booked while it waits, and group 1 is selected after O+13, where the full-buffer case gave O+13 and a record by O+19.
     - low
     - The full-buffer case adds up to two cycles for each load write to the destination half that has waited eight cycles (architecture document, Convert ops).
     - Not covered by a directed test. The aged load write's own bound is asserted by ``a_ld_aged_served`` in every top-level test.

Urgent wait with the op's own read cycles
-----------------------------------------

The urgent rule that counts the waiting op's own read cycles, and the order among several urgent ops, were reviewed against the whole architecture document and the requirements before their RTL. Row 43 is the fault that led to the change, and rows 44 and 45 were found in its review. The fixes are in the specification and the RTL.

.. list-table:: Review of the urgent wait with own read cycles
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 43
     - Equal weights, overflow traps in several contexts. Context 2's op with four read cycles becomes oldest in cycle O. Its own kept turn, a two-cycle op that context 1 is granted within its rate, two empty turns that context 0 keeps after its flush and context 1's next op hold the slot until O+8, while the op turns urgent at a wait of eight because only the other head ops' overrun counted. It is selected in O+9 and recorded at 9 + 4 + 8 = 21 cycles. The urgent rule gave every op a wait of ten, whatever its read cycles, where the bound leaves 12 - k.
     - high
     - The op turns urgent at a wait of eight less its own overrun and the longest overrun of the other head ops, so an op with k read cycles is selected within 12 - k cycles under the conditions of the wait (architecture document, Trap latency).
     - ``corner_multi_trap`` seeds 3 and 12 and ``corner_chain_memory/10``, which now pass, the scheduler checker's ``a_oldest_granted`` for every k in every top-level test, and the arbiter's ``oldest_equal`` and ``oldest_4211`` proofs for two to six read cycles.
   * - 44
     - An op X with six read cycles becomes oldest in O, no other head op overruns, and another context's op W with six read cycles was selected in O-1. X turns near urgent two cycles before its urgent wait of four, which is O+2 because the flag is registered, so convert reads hold W's second read cycle in O and O+1. W reads until O+6, X is selected in O+7 and recorded at O+21, while the document stated a wait of 12 - k.
     - high
     - An op with six read cycles is near urgent from the cycle after it becomes oldest, so convert reads can hold W only in O, W frees the slot by O+6 and X is selected by O+6 (architecture document, Trap latency). The arbiter proof found the same case at six read cycles and proves the bound of 12 - k with the fix.
     - The arbiter's ``oldest_equal`` and ``oldest_4211`` proofs, and ``a_oldest_granted`` in every top-level test.
   * - 45
     - At 4:2:1:1 a weight-1 context's op Y with three read cycles has been oldest since O-6 and turns urgent in O+8 only, after its urgent lead falls below its step, with a wait of 14, so it is already late. Context 0's conflict-free op X, oldest in O, is urgent in O+8 too. Longest wait first sends Y ahead, X is selected in O+11 and recorded at O+21, and one miss becomes two, where the previous order met X's bound.
     - medium
     - Urgent ops that can still be selected within their wait of 12 - k go first, the longest wait first, and urgent ops already past it follow in the order of the rest of the arbitration (architecture document, Arbitration and isolation).
     - ``a_urgent_order`` in the FMA arbiter's twin, in every top-level test (two eligible urgent ops competed in 159 of the 435 runs), and ``trap_latency_weight1/1``, where two urgent ops that are both still in time go longest wait first. Not covered by a directed test.

Registered urgent flags
-----------------------

The text of Trap latency on the registered urgent and near-urgent flags, which records how the RTL works them out, was reviewed against the arbiter RTL and against Trap latency, Convert ops, the read-port meetings and Arbitration and isolation, with each bound recomputed cycle by cycle. Rows 46 to 48 are the faults found. The fixes are in the specification, and none needs an RTL change.

.. list-table:: Review of the registered urgent flags
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 46
     - A conflict-free op X becomes oldest in O. Another context dispatches an op W with six read cycles into its empty queue in O+2, so X is near urgent from O+3, and W is granted by lead in O+3, before X is urgent. By the near-urgent rule as written, from the overrun of the current head ops, X is not near urgent in O+4 and O+5, because W has left the head. Convert reads hold W's second read cycle in both, W reads until O+10, and X is selected in O+11 and recorded at O+21. Trap latency described the flags only as late and said that an op granted before the waiting op turns near urgent frees the slot by a wait of 11 - k, but such an op with six read cycles granted in O is held in O+1, O+2, O+4 and O+5 and frees the slot in O+10.
     - medium
     - Trap latency states that each flag is worked out in the cycle before from that cycle's head ops, so the flag of O+4 still counts W and convert reads can hold W only in O+5. W frees the slot in O+10, and the argument of the wait gives 12 - k with no cycle to spare. The RTL already works the flags out this way.
     - The arbiter's ``oldest_equal`` and ``oldest_4211`` proofs, whose harness lets convert reads hold the slot by the arbiter's own near-urgent flag, pass. With the holds keyed instead to near urgency worked out from the head ops of its own cycle, the bounded check of ``oldest_equal`` fails ``a_oldest_wait`` at step 10: an op with five read cycles waits behind a six-cycle op granted in the cycle it became oldest, whose read cycle is held in O+1 and O+2, and is selected at a wait of 8 against 7. ``a_oldest_granted`` runs in every top-level test. No directed test reaches this case.
   * - 47
     - Trap latency listed three cases in which the flags are late. The near-urgent flag is late with the urgent flag when a grant uncovers a head op with more read cycles, both are late in the first cycle of a lower weight that raises the step above the urgent lead, and both are a cycle early after a grant or a flush removes the head op with the longest overrun, or at a higher weight. An early urgent flag passes the convert claims. Context 1's urgent CVT.N is oldest in O, and the op holding the slot at O reads its source ports until O+4. Context 2's FMA op F with five read cycles on the same banks becomes oldest in O+4 beside context 3's head op with six read cycles, and context 3 is flushed in O+4. F's flag for O+5 counts context 3's op, so F passes the claim and is granted by rate in O+5, though its wait makes it urgent only in O+9, and reads the convert's ports until O+9. Group 1 is selected in O+11 and recorded at O+17, or at O+21 with two other urgent convert ops whose groups go first, where Convert ops gave O+13 + 2v and said the bound holds while 6u + 2v is at most 7.
     - medium
     - Trap latency gives every cycle in which the flags differ from the rule in one table, with its effect. The convert claims hold no FMA op whose registered urgent flag is set, and u counts the FMA ops selected with that flag set, an early one included (architecture document, Convert ops). Trap latency says that the scheduler checker takes another context's urgent op from its registered flag.
     - Worked by hand from the flag logic of ``jv_sched_fma_arb``. No directed test reaches these cases.
   * - 48
     - In ``random_mix`` with seed 233, context 1's op with three read cycles (tag f6) is oldest from 2515 and still a whole step ahead in 2519. A turn that context 3 keeps while it is held is granted in 2519 and lowers context 1's urgent lead below its step, and the hold ends in 2520, which frees the slot. Context 1's op is urgent by its wait in 2520, but its flags are not set, so a convert group of context 2 takes its first port and context 2's op with four read cycles is granted in its place. The op is selected in 2524 instead of 2520, and an op with six read cycles in its place would have cost six cycles, where Trap latency said the late flags add one cycle. For the late flags after a grant that uncovers a longer head op, Trap latency said likewise that the op just granted holds the slot, which a flush of its context in the next cycle frees.
     - low
     - The table states that when the slot is free in such a cycle another op can take it in place of the urgent op. For a context that was a whole step ahead this adds that op's read cycles, up to six, in a case left out of the wait. After a grant that uncovers a longer head op, the op granted instead counted in the flags of the cycle before, so the wait of 12 - k still holds (architecture document, Trap latency).
     - ``random_mix/233`` reaches the first case in 2520 and passes, because the op still meets its wait of 12 - k. No check fails on it, and no directed test reaches the case of the uncovered head op.

Convert writes that keep their ready time
-----------------------------------------

The convert result that keeps its ready time when its write waits one cycle was reviewed against the whole architecture document, the unit interfaces document, the write meetings of the interface document and the requirements, before its RTL. The change serves the trap-isolation target of the chain tests (``trap_isolation_equal_chain_*`` and ``trap_isolation_4211_chain_*``), where the write meetings of the trapping context let a trap move another context's commits. Rows 49 to 52 are the faults found by the review. The fixes are in the specification.

.. list-table:: Review of convert writes that keep their ready time
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 49
     - A load write to bank 1 half 0 has waited seven cycles in D. Convert result R (register p, same half) misses its direct write in D because of an FMA writeback, its drain is booked for D+1, and p is set ready in D. In D+1 the load write turns aged and, as Pipeline and budgets then read, blocks convert writes to the half, so the load is written in D+1 and R drains in D+3 behind an FMA writeback in D+2. An FMA op selected in D+1 on p's early ready bit reads p in D+2 and gets its previous value.
     - high
     - A booked drain is always made in its cycle unless its context is flushed. An aged load write only stops new bookings, and its grant yields to a booked drain. Only a result that enters its buffer as the older entry with its drain booked for the next cycle sets its ready bits early (architecture document, Pipeline and budgets).
     - The scheduler checker fails a booked drain that is not made in its cycle while its context is not flushed, and a write to a register half that is already ready other than such a drain. With these assertions the full top-level list ran with the RTL of this change: 412 runs passed, none failed, and the 23 runs of the known-failures list failed as listed. No directed test makes a load write turn aged in the cycle after a missed convert write.
   * - 50
     - In D an FMA writeback writes register q in bank 1 half 0 and sets its ready bits, summaries and notice, while convert result p of the same half, which missed its write, sets its ready bits and notice early. The half then sees two sets in one cycle, and the readiness notice, which feeds the grant in the FMA select path, compares one more register with each head op.
     - low
     - The early set is stated as a second ready-bit set per bank half, suppressed in its context's flush cycle like every ready-bit set. At most one result sets early per cycle, because one convert group leaves the unit per cycle. Its summaries are written at the drain, and in the drain cycle the overflow prediction and the convert's urgent test read them from a copy registered in the cycle of the early set (architecture document, Pipeline and budgets and Exponent summary).
     - The scheduler checker compares the registered copy with the summaries of the drained data in every such drain cycle, and its ready-bit assertions run, in every top-level test (row 49). The timing of the added compare has not been measured.
   * - 51
     - ``cvt_pending`` also gates the start of an index packet, and an index read drives its read port in its grant cycle. If ``cvt_pending`` fell in the drain cycle and the packet's read were granted in that cycle, it would read the row in the cycle it is written.
     - low
     - ``cvt_pending`` is worked out a cycle ahead and leaves out an entry whose drain is booked, for the commit and the index packet alike. A packet starts through a register, so its first read comes in the cycle after its start at the earliest, after the drain (architecture document, Pipeline and budgets, and the unit interfaces document, Completion and Memory path and scheduler).
     - The register-file checker fails a read and a write of one row on one port in one cycle, in every top-level test. No directed test starts an index packet in a drain cycle.
   * - 52
     - Context 0 has convert result X parked on bank 2 half 1 behind its FMA writebacks in D-1 and D. Context 1's result Y misses its write in D, X drains in D+1 and Y in D+2, so Y is ready a cycle later than with no meeting. After a trap of context 0, X and its writebacks are gone and Y is written directly in D. A result that meets FMA writebacks in consecutive cycles likewise drains after the next cycle.
     - low
     - Only a result that enters its buffer as the older entry with its drain booked for the next cycle kept its ready time. Row 53 replaces this fix: every buffered result now keeps it.
     - No directed test reaches this case. In the chain tests context 0 writes only FMAW.VV, so it parks no convert result. With this change ``trap_isolation_equal_chain_ack0``, ``trap_isolation_equal_chain_ack16``, ``trap_isolation_4211_chain_ack0`` and ``trap_isolation_4211_chain_ack16`` pass, while ``trap_isolation_equal_chain_ack64``, ``trap_isolation_equal_chain_ack140``, ``trap_isolation_4211_chain_ack64`` and ``trap_isolation_4211_chain_ack140`` still fail on register placement and stay on the known-failures list.
   * - 53
     - Context 0 writes FMA.VV/FMAW.VV pairs into banks 0 and 2, seven cycles apart, beside context 1's FMAW.VV/CVT.N chain. Every 72 cycles a group of context 1's CVT.N v20 (bank 0 half 1) leaves the convert unit in the cycle of the FMA.VV writeback, enters its buffer, cannot book its drain for the next cycle because of the FMAW.VV writeback, and turns ready two cycles after its missed write. While context 0's handler is away these results are written directly, so the chain gains two cycles at each such meeting: -8 to 0 with an acknowledge of 200 cycles.
     - target miss
     - Every buffered convert result sets its ready bits, notice and summaries when it misses its direct write. The read port of its bank half returns the entry's data to every reader, the drain writes only the RAM, commit no longer waits for buffered results (``cvt_pending`` is gone), and an entry is dropped in the cycle after its register returns to the free list (architecture document, Pipeline and budgets).
     - ``trap_isolation_equal_pairs_ack200``, ``_ack240`` and ``trap_isolation_4211_pairs_ack200``, ``_ack240`` move by 0 cycles. ``wbuf_read_commit_timing``, the ``wbuf_read_*`` data tests and ``wbuf_read_through``, with the scheduler checker's read-hit, drain and drop assertions in every top-level test.
   * - 54
     - A committed convert result waits in its buffer when its context traps, and its drain is booked for the flush cycle. If the flush suppressed every write of the context, the drain would be lost while the register stays mapped and ready, and the handler would read stale data.
     - high
     - A flush drops only the entries of uncommitted ops, whose registers return to the free list. A committed result's entry stays, and its drain is made in the flush cycle like any other.
     - ``wbuf_read_trap`` and ``wbuf_read_trap_other``, and the top-level checker's assertions that a committed entry survives a flush and an uncommitted one is dropped without a drain.
   * - 55
     - With read-through, a drain writes a row that a read of the same port may address in the same cycle, a committed result can reach the RAM after its commit or never, and ``cvt_pending`` disappears. The register-file rule against a read and a write of one row, two scheduler checker rules, the observation points and the testbench's committed values taken from register-file writes then contradict the design.
     - low
     - A read that meets a drain of its row takes the entry's data, and the register file does not read its macros at that row. The checker rules, the observation points and the testbench follow the buffers.
     - The testbench fails a read and a write of one row in a cycle other than a drain, and compares every committed half that drains after its commit with the reference model, in every top-level test.

Readiness predictions ahead of the hold
---------------------------------------

The prediction of each head op's readiness up to five cycles ahead, and the grants withheld for it, were reviewed against the whole architecture document and the requirements before their RTL. The change serves the trap-isolation target of the chain and stream tests, where an op of the trapping context granted before a chained op of another context turned ready held the slot in the trap-free run only. Rows 56 to 61 are the faults found by the review, and row 62 was found when the RTL ran the top-level list. Row 62 was reviewed after its RTL was built, and rows 63 and 64 are the faults found. The review also asked whether a convert group can stall after its select. It cannot: the write-buffer stall is applied at the select, and every stage after it advances in every cycle, so a group selected in s always leaves the unit in s+4 unless its context is flushed.

.. list-table:: Review of the readiness predictions
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 56
     - Predictions of the write cycle: context 1's CVT.N group selected in s is written in s+4, so its FMAW can be selected in s+5, yet a two-cycle op asking in s+3 is withheld for readiness in s+4. An FMA writeback in g makes an op selectable in g+1, yet a three-cycle op asking in g is granted, because g is outside g+1 to g+2.
     - medium
     - A prediction names the first cycle in which the op can be selected (L+8 for a writeback booked in L, s+5 for a convert group selected in s), and a grant of hold k in g is withheld for readiness in g+1 to g+k-1 (architecture document, Arbitration and isolation).
     - The scheduler checker fails a prediction that is not met in its cycle, or met earlier, while the context is not flushed, and a grant made while a context that goes first is predicted ready within its hold, in every top-level test.
   * - 57
     - At 1:1:1:1 a ready three-cycle op A (allowance -1, lead 0) is withheld in r-2 and r-1 for context B (within its rate, lead 512), which turns ready in r. In r, A's allowance is +1, A has the smaller lead and is granted, and B waits until r+3, with two empty slots.
     - medium
     - The order between the withheld context and the predicted one is taken as it will stand in the predicted cycle: each allowance with its weight added for every cycle up to then, the leads as they are.
     - The same checker assertion takes the allowances grown to the predicted cycle. The arbiter twin and the formal progress tasks credit withheld cycles by the same order.
   * - 58
     - Context 0 is held after its trapping op's mark, and its next op can be selected in r0. Context 2, behind it by lead, has a three-cycle op ready from r0-2. Without the trap, context 2 is withheld in r0-2 and r0-1; with it, a held context gives no notice, so context 2 is granted in r0-2 and moves four cycles earlier.
     - medium
     - A held context keeps its predictions and its one- and two-cycle notices, and its kept turn stands for its op once the op is ready. Its predictions end only at its flush.
     - The arbiter twin checks in every top-level test that notices, held or not, count down to readiness or to a hold that takes it. The formal arbiter tasks assume the same.
   * - 59
     - Context 2's two-cycle op granted in g has its second read cycle held by a convert read of context 0 that the trap squashes. Context 1, selectable in g+2, is not predicted inside the hold, waits until g+3 or g+4 in the trap-free run, and is granted in g+2 in the trap run.
     - low
     - Not built. The prediction counts the nominal read cycles, and the case is stated as a limit (architecture document, Arbitration and isolation).
     - None. In the chain, stream and pairs tests context 1's converts read the bypass and context 0 has no converts, so the case does not arise there.
   * - 60
     - A prediction latched at the FMA booking misses an op that becomes the head after the booking: H2 becomes head in L+2 behind H1, its last source is booked in L for L+7, and a three-cycle op of another context granted in L+6 holds context B until L+9.
     - low
     - The prediction is worked out in every cycle from the current head op's sources against the reservation table and the convert groups in flight, and registered. The head behind a granted op is predicted from its second cycle as head, which is in time because the granted op holds the slot for at least two cycles.
     - The scheduler checker (row 56).
   * - 61
     - The stated limits left out dispatches into an empty queue, due and urgent ops, equal leads and read cycles held by convert reads.
     - low
     - The specification lists every wait that the predictions leave (architecture document, Arbitration and isolation).
     - Not applicable.
   * - 62
     - At 1:1:1:1 context 0's oldest op, with four read cycles and its context a whole step ahead by its urgent lead, is withheld for three cycles by a five-cycle prediction of context 3. It cannot turn urgent, context 3 is granted four read cycles, and context 0's record comes 22 cycles after its op became oldest, against the bound of 20.
     - high
     - An oldest entry whose context is a whole step ahead is never withheld. Any other oldest entry can still turn urgent, and an urgent op is never withheld.
     - ``trap_isolation_equal_below_ack2``, ``trap_isolation_equal_below_ack16`` and ``trap_isolation_equal_below_ack64`` with seed 4, and the trap-latency monitor in every test. ``corner_multi_trap`` with seed 14, a case of the same kind before the change, now passes.
   * - 63
     - At 1:1:1:1 context 0 runs a dependent FMAW stream with four read cycles per op and is a whole step ahead, and context 1 runs its chain within its rate. Context 0's op X is ready in c and becomes its oldest entry in c+1, and context 1's FMAW Y is predicted ready in c+2. X is withheld in c, exempt and granted in c+1, and Y waits until c+5: three cycles, with the slot empty in c, against two without predictions.
     - medium
     - Not built. The review's fix withholds an exempt oldest entry while its wait as the oldest entry, the cycles to the predicted readiness and the read cycles of both ops sum to at most 12, so that its trap-latency bound still holds.
     - None yet.
   * - 64
     - The case of row 63 with six read cycles, where X reads the result of context 0's trap-enabled op T that overflows. Without the trap X is withheld in c, exempt in c+1 and holds the slot until c+6, so Y is granted in c+7. With the trap X never becomes the oldest entry and context 0 has only empty turns, which are withheld, so Y is granted in c+2. Context 1's later commits move five cycles earlier with the trap.
     - high
     - Not built (row 63).
     - Not reached. ``trap_isolation_equal_dependent_ack16`` and ``trap_isolation_4211_dependent_ack16`` put a dependent FMAW stream of context 0 beside the chain with no spill, but with every register in its home bank an op has at most five read cycles, and at a pace with no spill the op after T is never queued before T commits. Both pass, with context 1 moved by 0 to +4 cycles, and the +4 has not been traced.
