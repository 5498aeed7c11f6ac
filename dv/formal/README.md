# Formal proofs

Each unit proof is a harness module (`jv_<unit>_formal.sv`) that instantiates the unit, drives its inputs freely under the environment assumptions below, and states the properties as immediate assumptions and one-expression `assert property` checks, the form Yosys reads through `read_slang`. The same properties are written as concurrent SVA in the unit checkers and in `dv/checkers/jv_formal_twins.sv`, which the top-level testbench compiles. `run.sh` starts every task of every `.sby` file in parallel under `build/formal/` and prints one verdict per task. A task passes only on a PASS verdict, so a counterexample, an undecided induction, a time-out or a tool error fails it. `make formal` runs it.

Ordering and ownership are checked by following one item that the solver picks: an op, a queue entry, a load, a physical register, a store read beat or a store. An item kept in a stored symbolic input is universally quantified, so a pass covers every item.

A BMC task is reported as "BMC at depth N" and a prove task as proved. A task listed in `known_failures.txt` is reported as an expected failure only when it ends with one of the verdicts that its entry accepts, and the run fails if it passes or ends with any other verdict. An entry is one line of three fields separated by tabs: the task (`proof/task`), the accepted verdicts separated by spaces, and the reason. An undecided proof accepts UNKNOWN and TIMEOUT only, so a counterexample (FAIL) of a listed prove task still fails the run.

| task | property | method | twin |
|---|---|---|---|
| `jv_issue/order` | per-context queue order, nothing lost or duplicated, decoded op word, accept, discard and drop outcomes, almost-full decode, load numbering | k-induction at depth 4, unbounded | `jv_issue_twin` |
| `jv_issue/contract` | no op dropped when the core keeps the almost-full contract | k-induction at depth 4, unbounded | `a_overflow_broken` in `jv_issue_chk` |
| `jv_sched_queue/depth8`, `depth4` | unit-queue order, nothing lost or duplicated, count, room and head valid, at depths 8 and 4 with an 8-bit entry | k-induction at depth 4, unbounded | `jv_sched_queue_twin` |
| `jv_sched_shared_queue/depth8`, `depth4` | the four convert queues in one macro: per-context order, nothing lost or duplicated, count, room and head valid, and the head after a pop or a push into the empty queue is the follow entry of the cycle before, at depths 8 and 4 with an 8-bit entry | k-induction at depth 4, unbounded | `jv_sched_shared_queue_chk` |
| `jv_vmem_load/pointers` | landing and load-queue bounds, no landing write when full, no read when empty, request-buffer room and packing, no request-buffer entry or landing read in flight of a context after its flush cycle, `ld_wr_aged` exactly after eight waiting cycles | k-induction at depth 4, unbounded | `jv_vmem_chk`, `jv_vmem_land_twin` |
| `jv_vmem_load/beats` | per context, every live beat written once, in dispatch order, half 0 before half 1, with its own data and fault lane, and dead and squashed beats never written | k-induction at depth 2, unbounded, contexts 0 to 2 | `jv_vmem_load_twin`, `jv_vmem_load_place_twin` |
| `jv_rename/own` | every physical register exactly one of free, committed-mapped or pending | BMC at depth 7 (the reset cycle and 6 more) | `a_partition` in `jv_rename_chk` |
| `jv_rename/counters` | free count and per-context held counts equal the vectors they count | BMC at depth 6 (the reset cycle and 5 more) | `a_free_count`, `a_held` in `jv_rename_chk` |
| `jv_rename/chain` | at the reduced size, with the partition and both counts, the invariants that an induction on the partition needs: the reorder window, valid bits and head verdicts, the payload row read for commit, each written half replacing the register of the writer it follows (or the committed mapping for the oldest writer) with no writer of the same name between them, the speculative map at the youngest writer, each allocation mask holding exactly the new registers of its entries, each once, free and held counts adding up to the spare registers, the free count covering the unused reserves, and the registered allocation tests matching the counts | BMC at depth 5 (the reset cycle and 4 more) | `jv_rename_chain_chk`, `jv_rename_rob_chk`, `a_reserve_cover` in `jv_rename_chk` |
| `jv_rename/hold` | a trap record stays on the port, unchanged, until its acknowledge, and the trapped context renames and retires nothing meanwhile | k-induction at depth 3, unbounded | `a_trap_hold` in `jv_rename_chk`, `jv_rename_trap_twin` |
| `jv_sched/aged` | an aged load write or store read is granted within 16 cycles, with the real FMA and convert pipelines attached, built with sixteen lanes, the block's own size | k-induction at depth 4, unbounded | `a_ld_aged_served`, `a_st_aged_served` in `jv_sched_chk` |
| `jv_csr/counters` | every counter register of every context reads back, without an error, as the number of its events since reset modulo 2^32 (a read in an event's cycle returns the value before it), and a write to it completes without an error and changes nothing, so only reset clears it | k-induction at depth 2, unbounded | `jv_csr_count_twin` |
| `jv_vmem_store/order` | store reads per context in program order: the next half of the oldest store that has not read both, half 0 then half 1 back to back, each once, and only when every older entry is a store that has read both halves, so no store of a squashed op is read; done the cycle after the second read; beats leave in read order, each exactly once, with the data read and the context as the id | k-induction at depth 2, unbounded | `jv_vmem_store_twin` |
| `jv_vmem_store/drain` | with the sink always ready and every read granted at once, a store reads its second half at most 9 cycles after it becomes eligible (oldest, or behind a store that has read both halves) and each beat leaves 2 cycles after its read; an eligible store is never squashed | k-induction at depth 2, unbounded | `a_store_drained`, `a_beat_drained` in `jv_vmem_store_twin` |
| `jv_sched_fma_arb/reference` | the arbiter's leads, urgent leads, allowances and oldest-entry waits follow the documented rules recomputed from its ports, the urgent lead never exceeds the lead, the ready order of the waiting contexts is a strict total order, and the slot keeps within its read cycles, at any fixed weights | k-induction at depth 2, unbounded | `a_lead_rule`, `a_allow_rule`, `a_wait_rule` in `jv_sched_fma_arb_twin` |
| `jv_sched_fma_arb/oldest_equal`, `oldest_4211` | an FMA op with k read cycles that is its context's oldest entry is granted at most 12 - k cycles after it becomes oldest (10 for a conflict-free op, 6 for six read cycles), at equal and at 4:2:1:1 weights, while its context's urgent lead is below its step and no other context has a due or urgent op | k-induction at depth 12, unbounded, with the relations of the `reference` task assumed | `a_oldest_wait` in `jv_sched_fma_arb_twin` |
| `jv_sched_fma_arb/progress_one`, `progress_4211` | a continuously eligible FMA head op is granted within B cycles plus 24 for every withheld cycle once its context is within its rate and a term for every flush of another context, and within B' cycles plus the terms for the flushes and hold starts of the other contexts in that time (see FMA progress bound), at 1:1:1:1 and at 4:2:1:1; a context gives at most six notices between two grants of its ops, flushes or hold starts | k-induction at depth 2, unbounded | `a_progress`, `a_progress_quiet`, `a_notice_most` in `jv_sched_fma_arb_twin` |
| `jv_lsu_req/queue` | per-context request queues at full size: the count stays within the depth and equals the writes stored less the pops, almost-full is high exactly from three free entries and full exactly at the depth, a write while full is not stored and leaves every entry as it was, and each request reaches the head in write order with its tag, base and stride, its live bit cleared by a kill | k-induction at depth 4, unbounded | `a_model_count`, `a_order` in `jv_lsu_req_chk` |
| `jv_lsu_tlb/walks` | at two contexts and four entries: at most one walk per context and port outstanding, a fill writes the page that its own tag walked and never follows an invalidation of its context (and page) that met the walk from its request to its response or a walk with no mapping, no two valid entries hold one context and page, and a hit on a page returns its cached translation, the held answer of the lookup's own context and port, or that walk's response in the lookup cycle | k-induction at depth 3, unbounded | `a_walk_single`, `a_fill_page`, `a_fill_fresh`, `a_unique`, `a_hit_mapping` in `jv_lsu_tlb_chk` |
| `jv_lsu_load/stream` | at two contexts, four rows per context and four lanes: the rows in use per context never exceed its reduced count and match `ld_room`, a read address leaves only while its context holds two rows, RREADY is high outside reset, and each context's beats leave half 0 then half 1, only for closed ops, each op's pair after those of the ops opened before it, a dead op's with zero data and no fault, and a faulty op's with its lowest fault slot flagged | BMC at depth 19 (the reset cycle and 18 more) | `a_rows_held`, `a_read_address_rows`, `a_rready`, `a_beat_order`, `a_beat_closed`, `a_beat_dead`, `a_beat_fault` in `jv_lsu_load_chk` |

The `reach` and `reach_contract` tasks are cover runs that show the assumptions leave the interesting states reachable: a full queue turning over, a tracked item with seven ahead of it, discards in the acknowledge cycle, overflow without the contract, a dead beat dropped ahead of a live one, a flushed beat in the request buffer, an aged load write granted, an aged request granted after two cycles of waiting in the scheduler, a counter read in the cycle of its event and a write to a counter, and a commit beside a rename and a rollback beside a retire, a store read behind a store that is not the oldest entry, a trap of a context with a store waiting while an older store of it is still on the stream, a store beat leaving behind three others, an FMA grant at the longest wait allowed, an urgent grant, a grant after another context's op held the slot, and, for the progress tasks, a grant after a wait of twelve cycles, a withheld cycle with the slot free, a flush or hold start of another context during a wait and a grant of an op whose context was below its rate when the wait began. For the load-store units they reach a write to a full request queue and a request with seven ahead of it, a hit served from the cache and one from the held answer on each TLB port and a walk overtaken by an invalidation, and a context holding all its rows as an op leaves, a faulty op's second beat and an op that made a read of its own leaving the load stream.

## Environment

- Every harness starts in reset. Reset of the block resets the cores and the load-store unit.
- Issue: rename raises `trap_valid` with `flush`, holds it until the acknowledge cycle and drops it after. The CSR rounding mode is never reserved. The contract task adds the core contract: at most three writes from the first almost-full cycle.
- Unit queue: a push only with `room`. The shared queue takes at most one push and one pop per cycle, as the convert side gives it.
- Load path: load numbers come from issue in write order. A note is not live in its context's flush cycle. At most 31 loads of a context are owed. A beat is sent only for an LD written in an earlier cycle, in load order, and is held with its payload until taken. Rename dispatches the live loads of a context in order, only with `ld_room` and never in the flush cycle. The grant is free.
- Beat data is a label (dead bit, beat, live index) repeated in every byte, and pd0 and the reorder index of a dispatched LD are its context and live index. The load path never looks at either, so the labels lose no behaviour and make every misplaced beat visible.
- Rename: issue never presents an odd pair base on a legal op, and weights are never 0. Head ops, rooms, completion events and acknowledges are otherwise free every cycle.
- Register block: the requester keeps the APB4 setup and access phases, and `flush` rises with `trap_valid`. Event inputs are otherwise free, in reset too.
- Scheduler: the real FMA and convert pipelines are attached. Rename dispatches only into a queue with room and never in the flush cycle, and a context does not flush in two cycles running. A memory request is held with its register and half until granted, and may be withdrawn only by a flush. The aged bits may rise at any time while their request waits and stay high until the grant. The early overflow mark and the rename return vector are free inputs, so the proof covers every pattern of marks, holds and write-buffer drops.
- Store path: each context has a model reorder buffer of 16 entries. Rename allocates one entry per cycle, in order, with room (an entry that commits in the same cycle counts as room), dispatching an ST only with `st_room`, or allocates an illegal op without dispatch. It commits the head when it is not a store or when the store's done event has arrived, traps only on a head that is not a store, empties the buffer at the end of the trap cycle, pulses `flush` the cycle after, and allocates nothing of that context in either cycle. The head may start anywhere after reset, as it can after any run of commits. The register of a store (its pa0) is labelled with its context and reorder index, and the register file returns, the cycle after a granted read, the label and half read in the low bits and zero above, so the data path is checked on the label bits alone. The read grant and the sink's ready are free, except in `drain`, where the sink is always ready and every read is granted at once. Every store's check is present and clean and no index read is offered, so the check gate, fault reports and index reads are not covered by these tasks, and the induction states that the read and response stages then hold store reads only and that no fault report is pending.
- Load-store request queue: every input is free, writes to a full queue, pops of an empty one and traps included.
- Load-store TLB: the walker answers only a walk that it has taken, once, with a free translation, permissions and no-mapping flag, and may answer walks in any order. Lookups, kills and invalidations are free in every cycle. The page followed (a context and VPN) is picked by the solver and fixed after reset, so a pass covers every page. A held answer counts as legal until an invalidation of its context and page after its response, so the proof does not check that a kill or the next lookup drops it.
- Load-store load unit: access generation opens an op only with `ld_room`, reads only with `rd_room` while its context has an op opened and not closed, and closes only an op that it has opened. The subordinate returns read data only for bursts that it has taken, of any length and in any order across contexts, and never with an error response. The read-address and load-stream ready signals are free. The op followed is picked by the solver at its open, and its close marks (dead, fault vector) label its beats.
- FMA arbiter: the arbiter alone, with its inputs as the scheduler presents them, and a free hold per context. Weights are fixed after reset and never 0. A head op holds two to six read cycles, and keeps that figure while it waits, unless it is flushed or a dispatch into an empty queue was noticed the cycle before. The read cycles announced for the next cycle are the head op's, except while a dispatch into an empty queue gives notice or comes to a held context, and they are those of the head op in the next cycle, unless a grant or a flush changes the head. A grant of an op holds the slot for the op's read cycles after the grant cycle, each of which convert reads may delay by up to two cycles, except while the op is its context's oldest entry (which it stays once it is) or another context's oldest op is near urgent by the arbiter's own flag, and a flush of the owner frees it. A grant of a held context is an empty turn, and so may be any other grant. An empty turn holds the slot for exactly its read cycles, a grant in the owner's flush cycle for one, and a flush does not end it, but a turn kept for a hold ends in the cycle the hold ends without a flush. A context does not flush in two cycles running. Eligible is a subset of free, free of ready. A notice says that the op turns ready in one to five cycles, with one distance per cycle, and a held context gives its notices like any other. A notice d cycles ahead is followed by one d - 1 cycles ahead, down to one cycle ahead, and then by readiness unless the context is flushed, except that a dispatch into an empty queue may give a notice one cycle ahead without it, and a hold may take the promised readiness, each once per op (a grant that is not an empty turn, or a flush). Once the op turned ready, or a hold took its readiness, no notice comes until the op's grant or flush. A due op is one-hot, comes only with a free slot and an unheld context, and only after two cycles in which the context was the free pick and its first read cycle was claimed, counted since its op was granted or flushed. The oldest-entry tasks add the specification's conditions, with lead and urgency recomputed from the ports by the documented rules: from the cycle the tracked op becomes oldest until its grant it keeps its read cycles, two to six, and is eligible and not held, its context's urgent lead is below its step, and no other context has a due or urgent op. An op in the slot is older than the ops behind it in its queue, so while a grant that is not an empty turn holds the slot, its context's head op is not the oldest entry. A due op is never an empty turn. A notice comes only while the context's op is not ready and never in its flush cycle, and a ready op stays ready until a grant that is not an empty turn, a flush or a hold. The exception is a turn kept from the flush cycle on: while it stands for the op, a dispatch into the empty queue may give its notice once, as the dispatch exception of its op, and readiness may end with the turn. The progress tasks fix the weights at 1:1:1:1 or at 4:2:1:1, and in them a context whose op is or has waited as its oldest entry is not held and gets no empty turn, except in its flush cycle. A hold needs an older op of the context in flight or trapping, and a turn kept after the flush has no head op, so the scheduler never gives an oldest op an empty turn. The twin is bound to the scheduler's FMA side, so that it also checks the holds, the empty turns, the slot's convert waits, its op's oldest state and the head op behind it.

## FMA progress bound

An FMA op is continuously eligible from the first cycle in which the arbiter sees it eligible (`op_eligible`: sources ready, context not held, no aged request or aged convert on its banks, first read ports not claimed by a convert read, or an empty turn) until its grant, with `op_eligible` high and no flush of its context in every cycle. The bound follows from the arbitration rules of the architecture document (section Arbitration and isolation). W is the weight sum, w the weight of the op's context c, and s the step of another context j.

- The allowance of c grows by w in every cycle without a grant, from no less than four ops owed, so c is within its rate after at most 8W/w + 1 cycles and stays there.
- While c is within its rate, j goes first only within its rate with a smaller lead, at an equal lead ahead of c in the ready order, as an urgent op or as a due op. Every grant to j, kept turns included, raises its lead over c's by s, from no less than -4095 with 12-bit leads, so j takes at most ceil((4095 + s)/s) grants before its lead is a whole step above c's, and one more at equal leads that both saturate.
- An urgent op of j goes first only while j's urgent lead is below s. Every op that j issues raises its urgent lead over c's lead by s, from no less than -4095, so j takes at most ceil((4095 + s)/s) urgent grants before its urgent lead is a whole step above c's lead. A kept turn does not raise the urgent lead, but it is never urgent, because only an oldest entry is urgent and an oldest entry gets no empty turn. A flush of j clears its urgent lead, which allows up to ceil((4095 + s)/s) urgent grants again, and j may take a turn in its flush cycle.
- A grant holds the slot for at most 16 cycles, six read cycles with two convert waits on each after the first. A pick of a blocked op in the same cycle can add one to that op's due count, and a due grant needs two, so every grant is charged 24 cycles, and a grant in flight with the due counts outstanding when c enters its rate 63.
- Once c is within its rate, a cycle in which the slot is free and a notice of a context that goes first in the predicted cycle withholds c can hand the slot to an op of up to six read cycles of another context, which goes before c in that cycle but not now, and add a due count, so it is charged 3 × 5 + 8 = 23, rounded to 24 cycles. Before that, the allowance term pays for every cycle.

The bound is B = 8W/w + 1 + 63 + 24 × (2 × ceil((4095 + s)/s) + 1) summed over the other contexts. That is 888 cycles at 1:1:1:1, and 1064, 1464, 1688 and 1688 cycles for contexts 0 to 3 at 4:2:1:1. Each flush of another context j in the wait adds 24 × (ceil((4095 + s)/s) + 1) cycles, which is 144 at a step of 1024, 240 at 512 and 432 at 256. The proof is a potential argument checked by induction. For each other context the harness counts the grants that the wait still pays for: grants by lead, grants by urgent lead and one for a place ahead in the ready order, each set to its term of B when the wait starts. Each count is tied to the leads by an asserted relation. With n grants left by lead, the context's lead plus n steps is at least one step above the lead of the waiting context, the same holds for the urgent lead, and a context ahead of the waiting op in the ready order still has its place counted. A grant of the context uses up each count whose relation still holds after it, and its flush renews the urgent count. The cycles that the counts, the slot, the allowance and the due counts still allow never exceed B less the cycles waited plus 24 per withheld cycle and the flush terms, and every waited cycle lowers them by at least one. The bound is larger than a count of lead grants alone, because it also covers urgent, due and saturated grants and the due counts.

Notices are bounded as well. Between two grants of its ops, its flushes or the starts of its holds, a context gives at most six notices: one for a dispatch that leaves the op not ready, then one in each of the five cycles at most before the op is ready, after which no notice comes. Charging six notices of 24 cycles to every grant, and to the entry term for each other context, gives the closed bound B' = 8W/w + 1 + 495 + 168 × (2 × ceil((4095 + s)/s) + 1) summed over the other contexts, with no credit for withheld cycles. A flush or hold start of another context renews its notices and adds 144 cycles, and a flush of j also adds 168 × (ceil((4095 + s)/s) + 1) cycles for the urgent grants it allows again. B' is 6072 cycles at 1:1:1:1, and 7400, 10104, 11480 and 11480 cycles for contexts 0 to 3 at 4:2:1:1, so the op is granted within B' cycles while no other context traps or is held.

## Limits

The oldest-entry tasks need induction at depth 12, because a path has to reach back to the grant that holds the slot when the op becomes oldest, and at depths 8 to 11 the step fails. Their base case takes the relations of the `reference` task as assumptions, because with them asserted it did not get past step 8 in five minutes, having to show two differently built lead updates equal. The arbiter raises its near-urgent flag a cycle ahead from the read cycles announced for the next cycle, which are the current head op's unless an op is dispatched into an empty queue, so an op granted with six read cycles while the waiting op is near urgent keeps its read cycles protected in the cycle after its grant, when it no longer counts in the overrun, and the cover task reaches a grant at exactly the wait of 12 - k cycles. At six read cycles the proof failed while the near-urgent flag was set two cycles before the urgent wait, in the second cycle after the op became oldest, because convert reads could hold the read cycle of another context's six-cycle op in the slot in both cycles before it. With the flag set from the cycle after the op becomes oldest, as the specification now gives, it passes.

The closed progress bound still grows with every flush and hold start of another context, because each lets that context give new notices, and both bounds grow with every flush of another context, because it clears that context's urgent lead. No proof limits how often the other contexts trap or are held. Both progress tasks close by induction at depth 2, `progress_one` in about 6 minutes and `progress_4211` in about 10 minutes of bitwuzla. The counts of grants keep the potential linear in the leads. The same potential computed from the leads by rounded division left the induction step at 4:2:1:1 undecided after 50 minutes. Both bounds are loose, since each grant is charged its longest slot time and a due count, and they are stated at 1:1:1:1 and 4:2:1:1 only, because the steps and the allowance range change with the weights. The twin checks them only while one of these weightings holds.

The rename proofs are bounded. For the rename partition the harness records, in two registers per written half and per architectural register, which writer each written half of a reorder entry follows and which writer of each name is the youngest, so the chain invariants compare fixed pairs of entries and never search the buffer. With every invariant of the chain task asserted, the induction step at the reduced size was still undecided after 28 minutes of yices. A 16-minute bitwuzla run with the done bits and the share test cut to free values, and a 20-minute yices run with four-entry reorder buffers, did not decide it either. The reorder-buffer invariants alone (window, head verdicts, payload row, writer chain and speculative map), which need nothing from the free list, were still undecided after 19 minutes of yices. At full size bitwuzla needed more than 3 GB by the fifth cycle of the chain invariants, so the chain task runs at the reduced size, where five cycles take about three minutes and the sixth took more than five. Six cycles after reset cover renames, completions, commits, the reuse of a freed register and traps with rollback in several contexts at once, but not a full reorder buffer or an empty free list.

The load-beat proof is closed by invariants that place every live beat by its position among the live beats of its context, two per load. The positions written, read from the landing area, landed and next to arrive follow from the reference counters and the pointers of the load path, and every request-buffer entry, the landing read in flight and every load-queue entry holds the position that follows the older entries of its context. For each owed load the reference keeps its live index and whether a flush has come since its note, and the invariants on them relate neighbouring load numbers only, because with a count over all owed loads the induction step was still undecided after five minutes. Data and fault lanes are checked on the tracked load, whose beats are placed in the skid stage, a landing row, the read in flight or a request-buffer entry, so a pass covers every beat. The harness reads the landing rows through a probe bound into the macro model, because the slang front end cannot name a memory word in another module. Context 3 stays idle, so the round-robin landing read is proved with three contexts competing, and the task takes about 25 minutes. With all four contexts active the induction step was still undecided after 29 minutes. The twin checks the same placement on every beat in simulation.

The aged-request proof closes by induction at depth 4 with invariants that the same task proves. The FMA writeback bookings match the read and data stages and the valid bits and tags of the FMA lane pipeline, and the lane and output stages of the convert unit match those of the scheduler. While an aged load waits, its port has no write-buffer drain booked and no direct convert write in flight that was selected after the load turned aged. Only the op that held the slot when the wait began can book the load's bank, so the bookings made on that bank since then, together with the groups on it that this op has still to read, number two at most. The op in the slot is within the read cycles of its plan and has at most five left. While an aged store waits with its read port busy, the read was issued by that op, so the store has waited at most five cycles, and those cycles plus the op's remaining read cycles are at most five. An op granted during a wait never writes the load's bank or reads the store's bank, and the ready order of the arbiter's waiting contexts is a strict total order, so one op is granted at a time. At depth 3 the step fails with two bookings on the load's bank after 14 cycles of waiting. Run alone, the task takes about 2 minutes and 1.2 GB.

The TLB proof closes with invariants that tie each walk slot to the walk channel (a slot is walking exactly while its request is valid or answered is owed, with the page sent and the overtaken flag of the harness), each held slot to the harness's held answer, each slot's copy vector to the entries holding its page, and every entry of the followed page to the shadow translation. At full size (four contexts, 32 entries) the base case passed at depth 3 but the induction step was still undecided after ten minutes of bitwuzla, so the task runs at the reduced size.

The load-stream task is bounded, because closing it needs invariants over the op records, the read marks and the read-address queue that were not written. Nineteen cycles cover an op that makes a read and leaves the stream with ten cycles to spare. They take about six minutes, of which the last step takes two and a half, so a deeper bound was not run. It follows the op and the beat counts through the ports, not the row data, so a beat written to the wrong row of a live op with no fault is not seen, and read errors are excluded because a failed read may flag a lower slot than the close. The twin in the load checker checks every op's marks in close order, read errors included, with the lower slot allowed.
