Test plan
=========

Joinville-VPU is verified at the top level by one Verilator testbench. A C++ harness drives the four core models, the load-store model and the APB driver, and a transaction-level reference model written from the specification predicts every retire, trap record, register dump, store packet and register read, and the value of every committed destination register, taken from the register-file writes. Bound SystemVerilog checkers carry the handshake, queue and invariant assertions, and a bound monitor passes the observation points of the unit interfaces to the harness. The hardest units also have their own unit tests, and the model's arithmetic is checked against softfloatpy and ml-dtypes. Every test below runs from random initial state with assertions on, and the convert-latency and trap-latency monitors run in every test.

The convert-latency monitor follows the groups that enter the convert unit (``cvt_in_valid``), and it checks every group whose source was written back by the FMA no earlier than the convert's dispatch. It also takes every convert select from the scheduler's group count event, which is high the cycle after the select. Each select must be followed by its group entering the unit one cycle after that event, unless a flush of its context comes first, so no group is lost and no squashed select is checked. A late group is excused only for the cycles in which it waited behind an older convert of its context, the unit selected another group (squashed ones included), a write buffer it needs could be full, or its source's read port was busy after the bypass window. The lane-utilization tests allow none of these. Every load-write request of the memory path (``ld_wr_req`` and ``ld_wr_pd``) must name the destination of a renamed LD that is still live, except in the flush cycle of its context.

Register placement is checked in every test by a model in the harness. It follows each context's renames (``pd0`` and ``pd1`` of the dispatch bus), commits (one cycle before each retire pulse) and rollbacks (one cycle before ``flush``) with its own free list, committed maps and per-bank occupancy. It takes the active set from the ops accepted and not yet retired or squashed and from the trap port, with a context that trapped kept active until its handler's first op is queued or TURN_LIMIT cycles after the flush, and the weights from the CTRL writes. For every register taken it works out the bank that the bank rule gives (bank r mod 4 while it has a free register, else the lowest bank with one) and the bank that the per-bank allowance rule gives: the first bank in the rule's order with room and a free register, the first bank with a free register when no bank with room has one (the fallback), and no rename at all when no bank has room. The specification does not fix the cycle in which rename sees a commit, a rollback or a change of the active set or weights, so each is taken with a lag of 0 to 2 cycles, and a register passes when some combination of lags gives its bank. With a lag the renaming context can still be idle in the active set that rename sees, and its allowance is then worked out as rename's own test gives it (the weighted test with that active set, which always passes when no context counts as active). Each run prints the registers taken, those outside each rule's banks, the fallbacks, the takes on which the lags disagree, and the lags that explain every take. The option ``+placement_rule=bank`` or ``+placement_rule=allowance`` (``TB_PLACEMENT_RULE`` of ``dv/tb/run_tests.sh``) selects the rule whose misses fail the run, and the bank rule is the default because the RTL places by it. Under the allowance rule a run also fails when, in a cycle in which every active context is within its allowances and neither the active set nor a weight has changed for two cycles, an active context has room in a bank that has no free register.
A convert result can reach the register file after its op commits, or never, when its register is freed first. A committed destination half whose result still waits in its write buffer is compared with the model at its drain, and the run fails if it is never written while mapped. A drain after the commit cycle of the op that replaces its register, a write to a mapped register other than such a drain, a second write of a half since its allocation, and a read and write of one row on one port in one cycle other than by a drain also fail the run. The monitor also passes the convert unit's output (``cvt_out_valid``, ``cvt_out_tag``, ``cvt_out_kind`` and ``cvt_out_result``). The harness keeps the output of a half that misses its direct write only as the data that reads of the register get from the write buffer, for the predicted select hold and early overflow mark, and never as an expected value. The monitor passes every granted store and index read (``st_rd_req``, ``st_rd_gnt``, ``st_rd_pd`` and ``st_rd_half``), which drives its read port in the grant cycle.

The select hold is checked against the harness's own copy of the register data, which holds every word written since each register was allocated. At every FMA grant, ``a_select_hold_predicted`` (``dv/checkers/jv_sched_predict_chk.sv``) takes from the harness the op's prediction, recomputed from that copy by the rule of the architecture document (Exponent summary) with a half not yet written counted as set. The scheduler must start a select hold in the next cycle when the op's captured trap enable is set and the prediction holds, and must not start one otherwise.

``make test`` runs every suite. ``make coverage`` builds the same testbench twice, once with line and user coverage and once with toggle coverage, runs the whole top-level list on both and checks the figures and cover points below.

Top-level tests
---------------

The list and its seeds are in ``dv/tb/tests.txt``. A run that fails is listed in ``dv/tb/known_failures.txt``, one line per run with three fields separated by tabs: the run (``name/seed``), an extended regular expression for the failing lines of its failure, and the reason. The failing lines of a log are the testbench's ``ERROR`` lines, Verilator's ``%Error`` and ``%Fatal`` messages (the checkers' assertions among them), and the ``error at cycle``, ``scenario not reached`` and ``not met`` lines of the cluster and load-store unit testbenches, which print their first twelve errors and then one line saying that more were not shown. A listed run is reported as an expected failure only when it exits with code 1 after its ``RESULT`` line and prints at least one failing line, every one of which matches its pattern. Every check that stops a run early (the watchdog, the hang check, the error limit, a time-out) prints a failing line of its own, so a run that did not reach its end never matches. Any other outcome of a listed run, a pass included, fails the suite. The cluster and load-store unit suites apply the same rule to their own lists. The review column names the row of the design review that the test covers.

.. list-table::
   :header-rows: 1
   :widths: 26 8 56 10

   * - test
     - seeds
     - what it covers
     - review
   * - ``smoke``
     - 1
     - loads, one widening FMA and two stores in one context
     -
   * - ``fmaw_chain``
     - 1
     - chained FMAW/CVT.N pairs in all four contexts, every rounding mode, DYN resolved from CTRL
     -
   * - ``random_mix``
     - 1 to 17, 29, 54, 58, 142, 148, 197, 233, 254, 266, 572, 581, 704, 885, 913
     - random op mixes (trap-heavy, general, chained, memory) in all contexts with random pacing, load gaps, store backpressure, faults, wrong TLAST, illegal ops and background APB traffic. Seed 254 fails the trap-latency bound (21 cycles) because an oldest op held off its banks by a convert claim or an aged memory request waits behind another context's op with six read cycles. Seeds 572, 704 and 885 keep the case of an op dispatched into an empty queue that raises the overrun of another context's oldest op in the cycle its urgent wait runs out, which the oldest-op wait of 12 - k cycles (``a_oldest_granted``) checks. Seed 913 keeps a CVT.N group 1 past its bypass window while two contexts have urgent ops, which the convert-latency check allows to wait for the first read cycle of one of them only. Only seed 254 is an expected failure.
     - 22
   * - ``corner_group1_overflow``
     - 1
     - overflow in group 1 of an FMAW after its convert consumed group 0
     -
   * - ``corner_product_overflow``
     - 1
     - products beyond the fp32 range with finite and with overflowing fused sums, FMAW.VV, FMAW.VF and FMA.VV
     -
   * - ``corner_bf16_boundary``
     - 1
     - fp32 values between the bf16 maximum and the rounding boundary narrowed in every rounding mode, with and without the trap enable
     -
   * - ``corner_two_traps``
     - 1
     - traps in two contexts in one cycle while a third commits, each pair of overflow and illegal causes
     - 24
   * - ``corner_rollback_empty``
     - 1
     - a load-fault rollback in a cycle with the free list empty
     -
   * - ``corner_trap_next_op``
     - 1
     - the trapping context's next op written at every cycle from four before to five after the trap
     - 1
   * - ``trap_rollback``
     - 1
     - eight overflow traps in context 0 while context 1 streams FMAW/CVT.N pairs, each followed by younger ops that accumulate into their own sources and stores of their results, so a write that escaped the rollback changes a later store. Every second trap is handled by writing the younger ops again. Its checks need only the ports (retire tags and flags, trap records, store data, register dumps and APB counters), so ``make gates`` also runs it on the synthesized netlist
     -
   * - ``corner_ack_after_three``
     - 1
     - a core that launches three ops after the trap and acknowledges at the earliest legal cycle
     - 2
   * - ``corner_illegal``
     - 1
     - every illegal opcode, rounding mode and odd pair base
     -
   * - ``corner_multi_trap``
     - 1 to 16
     - traps of two, three or four contexts aimed at one cycle, over 150 trials in which the other contexts stream FMAW/CVT.N pairs. In most trials each trapping context finishes in a different unit (FMA or convert overflow, load fault or illegal op), and the write cycles come from the write-to-record latency of each kind, measured first in context 0 beside three streaming contexts and then taken from recent trials. Each planned context must take exactly one trap and no other context any, and the streaming contexts must keep retiring. The run fails unless some trial has traps of several contexts in one cycle with a commit of another and some trial has three or four in one cycle. Seed 14 fails the trap-latency bound (22 cycles for a conflict-free op of a context a whole step ahead by its urgent lead, behind the ops of three other contexts) and is an expected failure.
     -
   * - ``corner_trap_ack``
     - 1 to 16
     - trap acknowledges over 40 trials with other contexts streaming, after the same latency probe. The core acknowledges in the cycle the record rises, with writes around it, or 1 to 4, 8 to 24 or 60 to 120 cycles later, with up to two writes while the record is pending, a write in the acknowledge cycle, stray acknowledges one or two cycles before the record and a trapping or plain op written in the cycle after the acknowledge. ``trap_valid`` must stay high until the acknowledge and be low the cycle after, the ops written from the record to the acknowledge must all be discarded and counted, the op written after it must be taken, and a trapping op there must take the next trap. The run fails if a write in the acknowledge cycle, a stray acknowledge in the trap cycle, an acknowledge 60 cycles or more after the record or a second trap never occurs.
     - 2
   * - ``corner_rollback_full``
     - 1 to 16
     - rollbacks with the free list empty over 24 trials, at 1:1:1:1 and at uneven weights in turn. Each context fills its share of the registers behind a held load, at least one held load faults, and the loads are released in random order, some in one cycle. Every faulting load must trap, and the run fails unless some rollback comes with the free list empty and all four reorder windows full.
     -
   * - ``corner_chain_memory``
     - 1 to 16, 239
     - 160 chain steps per context, each an FMA op, a CVT.N of its accumulator, a store of the result and a load back into the same register, with zero, subnormal, infinite, NaN and large load data, overflow of the FMAW or of the convert in either group, random weights and trap enables, load gaps, store backpressure and CTRL writes of rounding mode and trap enable under traffic. Every retire, trap and store packet is checked against the model, and the run fails without an overflow trap. Seed 239 keeps the same dispatch case for the oldest-op wait (``a_oldest_granted``) of context 0 at 1:3:3:3, before any trap.
     -
   * - ``corner_load_fault_mix``
     - 1 to 16, 60
     - load element faults mixed with overflow traps in 260 ops per context, in four patterns (a faulting load ahead of an overflowing FMA op that finishes first, an overflowing op ahead of a faulting load, an FMA op that reads the faulting load's register, and clean loads), with the loads of one context or of all held for 4 to 120 cycles, load gaps and store backpressure at random weights. Every retire and trap record is checked against the model, and the run fails unless some context takes both load-fault and overflow traps. Seed 60 keeps the dispatch case for the oldest-op wait (``a_oldest_granted``) of context 3's first op after its load-fault trap, at 1:3:4:1.
     -
   * - ``corner_cfg_at_trap``
     - 1 to 16
     - a CTRL write completing between four cycles before a trap record and three cycles after it, over 60 trials with the other contexts streaming. The write changes the trapping context's weight, trap enable or rounding mode, all three by a whole-word write, or another context's weight, and the traps are of every kind with overflowing and DYN ops among the younger ops. The model takes each op's rounding mode and trap enable from CTRL in its write cycle, CTRL is read back after each trial, and the run fails unless some write completes in the trap cycle.
     - 9
   * - ``corner_load_flush_buffer``
     - 1 to 16
     - 300 ops per context on banks 0 and 1 (loads into bank 0, FMAW ops with their accumulators there, moves within bank 0 and stores) with load faults and FMA overflow traps at random weights, so that load writes queue behind FMA writebacks and moves and a flush takes entries from the middle of the load-write buffer. The run fails without an overflow trap and a load-fault trap, or without a beat that waited four cycles or more for its write.
     -
   * - ``corner_convert_trap_latency``
     - 1 to 8
     - 24 CVT.N overflow traps in one context, 20 to 60 cycles apart, on a source read from the register file, while the other three contexts stream chained FMAW/CVT.N pairs at full rate. Odd seeds run at 1:1:1:1 and even seeds at 4:2:1:1, and the seed picks the trapping context. The context must take all 24 traps, and the trap-latency monitor checks each record.
     -
   * - ``trap_latency_urgent_convert_bank``, ``trap_latency_two_urgent_converts``
     - 1 to 4
     - 16 rounds at 1:1:1:1 in which two contexts picked by the seed write, in one cycle, a CVT.N predicted to overflow with its destination in bank 2 and either an overflowing FMAW.VV whose destination pair starts in bank 2 or a second such CVT.N, while the other two contexts stream chained FMAW/CVT.N pairs whose accumulators and convert results also use bank 2. Both contexts must take every trap, and the trap-latency monitor checks each record. The stimulus does not force the full write buffer of the failing cases of the design review.
     -
   * - ``corner_contract_drop_trap``
     - 1 to 4
     - a core (context 1) that ignores almost-full while its load beats are held for 10 to 80 cycles now and then, so that its writes, LDs among them, are dropped at a full queue, with load-fault and overflow traps in it and in the other contexts. The contract assertion is off for context 1. Context 1 must drop writes and take traps, its ERROR must show the issue-overflow bit, and every retire, trap, register and store is checked against the model. All four seeds are expected failures, because the load path's twin checker (``a_write_data``) fires although every beat is written with its own LD's data and every committed register and store matches the model.
     - 4, 17
   * - ``contract_blocked``
     - 1
     - cores writing until the contract stops them while rename is blocked; no write is dropped
     - 4
   * - ``contract_break``
     - 1
     - a core that breaks the contract loses ops and sets the issue-overflow error bit
     - 4, 17
   * - ``cfg_ctrl_change``
     - 1
     - rounding mode and trap enable changed over APB around the write cycles of a backlogged context
     - 9
   * - ``cfg_flags_w1c``
     - 1
     - W1C of FLAGS completing in each cycle around a flag-merging retire
     - 9
   * - ``cfg_regs``
     - 1
     - reset value and access of every register, byte strobes, ignored writes, unmapped and unaligned addresses
     -
   * - ``target_utilization``
     - 1
     - FMA lane use and convert latency with 1,000 FMAW.VV/CVT.N pairs that follow the bank rule; peak reorder and register occupancy
     - 5, 10
   * - ``target_utilization_collide``
     - 1
     - the same stream with colliding placement, reported only
     - 11
   * - ``target_utilization_trap_enabled``, ``target_utilization_marked``
     - 1
     - the same stream with the overflow trap enabled, on normal data (no group marked, lanes busy at least 90% of cycles) and on data that marks every group through accumulators with exponent field 254 and never overflows (two conflict-free ops every eleven cycles, 4/11 of the cycles busy to within one point); no trap, every result against the model
     - 22
   * - ``utilization_convert_one_bank``
     - 1
     - the ``target_utilization`` stream with every convert destination in bank 0 (v24 and v28). The lanes must be busy at least 90% of cycles, and every chained convert group must be selected within two cycles of its source's writeback with no allowance.
     - 31
   * - ``convert_one_bank_two_contexts``
     - 1
     - context 0 writes 200 FMAW.VV/CVT.N pairs, one every six cycles, with its converts into bank 0, alone and while context 1 streams 400 such pairs into bank 0 at full rate. Context 0's worst write-to-retire latency beside the stream may exceed the latency alone by at most 8 cycles.
     - 31
   * - ``placement_own_banks``
     - 1
     - two contexts at 1:1:1:1. Context 0 runs a dependent chain of 80 FMA.VV whose results all have bank 0 as home bank, beside context 1's stream of 500 FMAW.VV on accumulator pairs by the bank rule. The run is made twice, once with context 1's trap disabled and once with its op 120 overflowing, trapping in the middle of context 0's chain and written again after a 16-cycle acknowledge. In both runs every register of context 0 must be in the bank that the placement model's allowance rule gives under the lags that explain every take of the run, bank 0 must run out of room, and context 0's sequence of registers, banks and expected banks must be the same in both runs. It is an expected failure while rename places by the bank rule.
     -
   * - ``target_share_equal``, ``target_share_4211``
     - 1
     - FMA share in every sliding 1,024-cycle window at 1:1:1:1 and 4:2:1:1
     -
   * - ``weight_change``
     - 1
     - weights changed from 1:1:1:1 to 4:2:1:1 over APB with all four contexts backlogged
     - 28
   * - ``target_trap_isolation_equal``, ``target_trap_isolation_4211``, ``target_trap_isolation_backlog_equal``, ``target_trap_isolation_backlog_4211``, ``isolation_15111``
     - 1
     - commit-cycle shift of contexts 1 to 3 when context 0 traps, below their share and backlogged; 15:1:1:1 reported only. ``target_trap_isolation_backlog_4211`` fails (+10 cycles) and is an expected failure.
     - 12, 16, 20, 25, 29
   * - ``trap_isolation_<w>_<load>_ack<d>``
     - 1 to 4
     - the same comparison with context 0's acknowledge 2, 16 or 64 cycles after its record, at 1:1:1:1 and 4:2:1:1 (``equal``, ``4211``), contexts 1 to 3 below their share (context 3's chain written at 5/4 of its share period) or all four backlogged (``below``, ``backlog``); the seed picks the trapping op, the start of contexts 1 to 3 and their data, and each run prints the worst earlier and later shift per context. The backlogged runs also print the specification's wasted time (h + 11) x w0 / W. Sixteen of the 24 backlogged runs fail the 4-cycle bound and are expected failures: at 4:2:1:1 with every delay, and at 1:1:1:1 with 16 cycles (seeds 1 and 2) and 64 cycles (seeds 1 and 2)
     - 12, 25
   * - ``trap_isolation_<w>_chain_ack<d>``
     - 1
     - the same comparison with two contexts active. Context 0 writes 400 FMAW.VV on eight accumulator pairs that follow the bank rule, and its op 100 reads bf16 0x7F00 in every element of va and vb and overflows. Context 1 writes 120 ops of a dependent chain as fast as the core contract allows: FMAW.VV v0:v1 = v18 x v19 + v0:v1, CVT.N v20 = v0:v1, FMAW.VV v2:v3 = v20 x v17 + v2:v3, CVT.N v18 = v2:v3. The registers are loaded one context at a time, and the run fails unless every architectural register r then sits in bank r mod 4. The weights are 1:1:1:1 or 4:2:1:1 (``equal``, ``4211``) and the acknowledge comes 0, 16, 64 or 140 cycles after the record. Each run prints the first commit of context 1 that moves, and context 1's FMA_SLOTS and its results placed outside bank r mod 4 in both runs. Five of the eight fail the 4-cycle bound on register placement: at 1:1:1:1 with 64 and 140 cycles and at 4:2:1:1 with 0, 16 and 140 cycles. All five are expected failures. The two at 4:2:1:1 with 0 and 16 cycles passed before the readiness predictions and the write-buffer read-through changed the schedule.
     - 25
   * - ``trap_isolation_<w>_stream_ack<d>``, ``trap_isolation_<w>_pairs_ack<d>``
     - 1
     - the chain comparison above with the first ops of both contexts written in the same cycle, where the chain runs write context 0's first op five cycles ahead. In the ``stream`` runs context 0 writes the same 400 FMAW.VV and the acknowledge comes 0, 16, 64 or 140 cycles after the record. In the ``pairs`` runs it writes 120 pairs instead. Pair j is FMA.VV v(8+b+4a) = v9 x v11 + v(8+b+4a) and, in the next cycle, FMAW.VV v(4a+b) = va x vb + v(4a+b), with b = 0 for even j and 2 for odd j, a = (j / 2) mod 2, and va and vb v18 and v19 for b = 0 or v16 and v17 for b = 2. Each FMA.VV is written 7 cycles after the core's previous write, or later under almost-full, also when the handler writes it again. Op 101, the FMAW.VV of pair 50, reads v26 and v27 (bf16 0x7F00) and overflows, and the acknowledge comes 200 or 240 cycles after the record. Each run also prints context 0's FMA_SLOTS and placement, and how many of context 1's convert result halves were written one cycle and two or more cycles after their direct write cycle. The four ``stream`` runs at 4:2:1:1 fail the 4-cycle bound on register placement and are expected failures, and the other eight pass.
     - 25
   * - ``trap_isolation_<w>_dependent_ack16``
     - 1
     - the chain comparison above with context 0 running a dependent chain of 60 FMAW.VV v0:v1 = v4 x v8 + v0:v1, each written 14 cycles after the previous one. Group 0 reads three halves from one port of bank 0, so every op takes five read cycles, the most that an FMAW.VV can take with every register in bank r mod 4. Op 30 reads v24 and v28 (bf16 0x7F00) in bank 0 and overflows, and the acknowledge comes 16 cycles after the record. Both runs must place every result of both contexts in bank r mod 4. In these runs each op is dispatched in the cycle its predecessor retires, so it is its context's oldest entry from its dispatch on, and the case of an op that is ready a cycle before it becomes the oldest entry is not reached. Faster writes fill the queue and spill context 0's results.
     - 25
   * - ``read_port_share``
     - 1 to 8
     - four contexts at 1:1:1:1 with the overflow trap enabled (CTRL 0x101), every register loaded with fp32 words of exponent field 100 to 150 and about one in ten of 254, so that most CVT.N sources are predicted to overflow. Each core writes 2,000 ops in 50 to 100% of cycles: one in eight an ST of a random register, the others CVT.N from a random even pair into a random register, FMA.VV or FMAW.VV on random registers, in random rounding modes, and it acknowledges each trap 0 to 5 cycles after its record. Every committed register, store, flag and trap record is checked against the model, and the trap-latency check is off, because nearly every op has bank conflicts.
     -
   * - ``read_port_share_4211``
     - 1 to 4
     - the stimulus of ``read_port_share`` with the same seeds at weights 4:2:1:1.
     -
   * - ``read_port_urgent_fma``, ``read_port_urgent_fma_4211``
     - 1, 3, 5, 7 and 7, 10, 12, 14
     - urgent FMA ops against urgent CVT.N groups on the same banks, with the overflow trap enabled in every context, at 1:1:1:1 (two FMA contexts picked by the seed) and at 4:2:1:1 (contexts 2 and 3, of weight 1, are the FMA contexts). Each FMA context writes 500 ops as fast as the core contract allows, on product operands of fields 100 to 150 in either format and on accumulators with about one word in ten of field 254, so that every op is predicted to overflow and most are marked. One FMA op in sixteen takes an accumulator as a product operand and mostly traps. Each convert context writes 1,000 ops, mostly CVT.N from pairs that only loads write, so that every convert reads the register file, with about one source word in twelve at 0x7F7F8000 or above in magnitude, so that many of them trap and the handler's next CVT.N becomes the oldest entry of an empty reorder buffer and is urgent. FMA operands, convert sources and convert results sit in banks 0 and 1. Both kinds of context also write STs, LDX and STX with random index registers, and one op in eight of a convert context is an FMA.VV with all three sources in one bank. The run prints the urgent convert groups, those selected while another context's oldest FMA op, not yet issued, had waited eight cycles on their bank, and the FMA ops that had been oldest for eight cycles at their first group, and it fails when it sees no urgent convert group, no such FMA op or no compared index packet. Data are checked as in ``read_port_share``. The seeds are the first four of each test at which two requesters met on a read port in a scheduler without the read-port meetings of Pipeline and budgets.
     -
   * - ``turn_limit``
     - 1 to 4
     - context 0 traps with a 64-cycle acknowledge while all four are backlogged at 1:1:1:1, once with TURN_LIMIT at its reset value and once with 0 (seed 1), 1023 (seed 2), 256 rewritten to 4 six cycles after the flush (seed 3) or 32 (seed 4); the commits of contexts 1 to 3 in the 88 cycles after the flush must rise by +4 to +16, +0, +3 to +16 and +2 to +12 against the reset value, a quarter of the slot for the cycles of kept turns that the limit removes, and the scheduler checker asserts that no kept turn outlasts the limit and none starts with a limit of 0
     -
   * - ``trap_load_latency``
     - 1, 2
     - context 1 streams loads with FMAW.VF ops chained on them while context 0 traps (overflow and load fault) with up to five of its own beats between acceptance and register write; every beat-to-write latency of context 1 equals that of the run without the trap
     -
   * - ``target_trap_latency``, ``trap_latency_weight1``
     - 1 (and 16)
     - oldest-to-record latency of a weight-1 context's overflowing FMAW with the others backlogged, with and without bank conflicts. ``target_trap_latency`` with seed 16 reaches 19 cycles at 4:2:1:1 with bank conflicts in every context. The order among several urgent ops (urgent ops still within their wait of 12 - k first, the longest wait as the oldest entry first) is asserted in every top-level test by ``a_urgent_order`` of the arbiter's twin checker, and its covers ``c_urgent_pair`` and ``c_urgent_pair_unequal`` count the cycles in which two eligible urgent ops meet at a free slot, and those in which their waits differ or one of them is late.
     - 3, 15, 19
   * - ``trap_latency_equal``, ``trap_latency_equal_conflict``, ``trap_latency_4211``, ``trap_latency_4211_conflict_w4``, ``trap_latency_4211_conflict_w2``
     - 1 to 8
     - the same latency at 1:1:1:1 with and without bank conflicts, at 4:2:1:1 without them, and at 4:2:1:1 with conflicts in the weight-4 and in the weight-2 context; the seed picks the data and the spacing of the eight traps
     - 3
   * - ``flooding``
     - 1, 2
     - per-op latency of a context at its share while another writes as fast as the contract allows and keeps trapping
     - 29
   * - ``convert_buffer_flood``
     - 1
     - a move of context 1 into bank 0 that an FMA.VV writeback of context 2 can send to the write buffer, written at eleven offsets from the FMA.VV, alone and while context 0 floods moves from bank 3 into bank 0. The move's write-to-retire latency under the flood may exceed the latency alone by at most 8 cycles (the flooding bound).
     - 30, 33
   * - ``wbuf_read_through``
     - 1, 2
     - context 2's FMAW writebacks send context 1's moves into bank 0 to the write buffer, context 0's moves into bank 0 keep them there, and context 1 reads each at once with a store and a move; then, over 48 offsets, an illegal op behind such a move flushes context 1 after the move has committed, and the handler reads the moved register. The run fails unless a read finds its result in a write buffer and a flush meets a committed result there.
     -
   * - ``convert_bypass_flood``
     - 1
     - six moves of context 1 within bank 1, alone and beside a full-rate chained FMAW.VF/CVT.N stream of context 0 that never uses bank 1, so that they meet only in the convert select, where a group in the last cycle of its bypass window goes first. All six moves must retire, and their worst write-to-retire latency beside the stream may exceed the latency alone by at most 8 cycles.
     -
   * - ``share_load_stall``, ``load_stall_300``
     - 1
     - a context's load held 300 cycles at equal weights; shares after the release
     - 6
   * - ``share_early_beats``
     - 1
     - early load beats of a low-weight context at 4:2:1:1: every context's FMA share in every 1,024-cycle window within 2 points of its target, and the head-to-retire latency of each op of the others, at or below their share, at most 8 cycles over the same streams with that context idle (the flooding bound)
     - 7
   * - ``load_write_starvation``
     - 1
     - load writes under a move stream that writes the same bank
     - 14
   * - ``load_errors``
     - 1
     - load faults on each beat and slot, and TLAST on the wrong beat
     -
   * - ``reset_mid_traffic``
     - 1
     - reset with a load beat owed, with a store packet cut and with a trap pending, and an access on every port in the first cycle after it
     - 8
   * - ``stream_throughput_load``, ``stream_throughput_store``
     - 1
     - one beat per cycle for back-to-back loads and back-to-back stores of one context
     - 18
   * - ``store_precision``
     - 1
     - stores behind a trapping op never reach the stream, and a retired store is sent across a later trap
     - 13, 18
   * - ``cov_product_overflow``
     - 1
     - every lane's product beyond the fp32 range with a finite fused sum, in FMAW.VV, FMAW.VF and FMA.VV and every rounding mode; no trap with the trap enable set
     -
   * - ``cov_load_backpressure``
     - 1
     - load writes held off by a move stream on their bank until a context's landing area fills and TREADY drops
     -
   * - ``cov_store_starvation``
     - 1
     - store reads of a bank that a move stream reads every cycle; the stores finish while the stream runs
     -
   * - ``cov_store_pair``
     - 1
     - back-to-back stores beside moves of their context whose results can wait in a write buffer
     -
   * - ``cov_error_clear``
     - 1
     - W1C of ERROR in the cycles in which beats with TLAST on the wrong beat raise the load-protocol error
     -
   * - ``cov_convert_flood``
     - 1
     - per-op latency of an FMAW stream at its share while another context floods moves that read the banks of its va and vb and write the bank of its accumulators
     -
   * - ``cov_bank_pressure``
     - 1
     - a move flood, a load stream and two FMAW streams on shared banks, so that the held-off FMA context falls far behind in the fair order
     -
   * - ``cvt_queue_full``
     - 1
     - each context's convert queue filled behind a held load while the others stream; every op retires in order with the model's results
     -
   * - ``trap_record_uf``
     - 1
     - overflow traps of context 0 whose op also underflows in another lane or group, in every rounding mode; record and TRAP_INFO against the model
     -
   * - ``core_ack_early``
     - 1
     - a core that sees the record three cycles late and acknowledges before its last op launched ahead of it; ``jv_core_chk`` must fire once for each such op
     - 2
   * - ``stress_reset_points``
     - 1 to 4
     - reset after a load beat, between the beats of a load, with a load beat refused, with a store beat stalled or mid-packet, around a pending or acknowledged trap record and during an APB transfer, each followed by an op on every issue port, an acknowledge, an APB transfer in the first cycle after reset and a load beat in the second, then checked random traffic; port values checked in every reset cycle.
     - 8
   * - ``stress_reset_random``, ``stress_reset_short``
     - 1 to 8, 12, 35; 1
     - the same first-cycle accesses after resets at random cycles of random traffic, of three to five cycles and of one or two cycles. Seed 35 keeps the dispatch case for the oldest-op wait (``a_oldest_granted``). Seed 12 keeps group 1 of a chained CVT.W that misses the bypass while a due op takes the slot beside an urgent op, whose first ports the convert must not wait for.
     - 8
   * - ``stress_reset_store_cut``
     - 1
     - resets with a store packet cut after its first beat or with the block idle, then stores whose second beat stalls, with every packet checked for its data, order, adjacency and TLAST.
     - 8
   * - ``stress_backpressure``
     - 1 to 40, 146, 194, 218
     - random traffic in all four contexts with bursty store TREADY, bursty load TVALID, held load contexts, a move and load burst that fills a landing area, load faults, wrong TLAST, traps with replaying handlers and all rounding modes. Seeds 194 and 218 keep the dispatch case for the oldest-op wait (``a_oldest_granted``) at 1:3:7:15.
     -
   * - ``stress_apb``
     - 1 to 8, 24
     - CTRL writes of weight, trap enable and rounding mode at random times under traffic, counter reads against the testbench's counts, writes to read-only registers and accesses to unmapped and unaligned addresses. Seed 24 keeps the dispatch case for the oldest-op wait (``a_oldest_granted``) after weight changes.
     -
   * - ``stress_contract``
     - 1 to 8, 9, 31
     - cores that write three ops after almost-full rises, at once or with pauses, while both streams stall the block; no op is dropped and the issue-overflow bit stays clear. Seed 31 keeps the dispatch case for the oldest-op wait (``a_oldest_granted``).
     - 4
   * - ``wbuf_read_fma``, ``wbuf_read_convert``, ``wbuf_read_store``, ``wbuf_read_index``
     - 1
     - write-buffer read-through. Context 1's CVT.N A (v4, bank 0) leaves the convert unit in the cycles in which context 0's FMA.VV and FMAW write bank 0 back, and context 0's moves then write bank 0 directly, so both halves of A wait four cycles or more in their buffers. Meanwhile an FMAW.VF, a move and a CVT.W, a store and an LDX.W index read of context 1 read v4. Each test confirms the writebacks that parked A, the cycles A waited and that the reader was dispatched before A's group 1 left, and when A commits before its drain, that every read of A came no later than the drain.
     -
   * - ``wbuf_read_replace``
     - 1
     - the same rig, with a store of v4 and a move R that writes v4 again behind A. When R commits while A waits, A's entries must be dropped and never written. Moves written after R's retire take bank-0 registers until one gets A's register, which its new owner must write and commit with the model's data.
     -
   * - ``wbuf_read_trap``, ``wbuf_read_trap_other``
     - 1
     - the same rig, with an overflowing trap-enabled FMAW younger than A in context 1, or in context 2 with context 1's younger CVT.N held uncommitted behind a late load. When A commits before its drain, A must still wait at the flush and a younger CVT.N C2 of context 1 must have a half waiting. A drains, also in the flush cycle, and is read back after the trap. C2 is never written after the flush of its own context and always drains when another context traps.
     -
   * - ``wbuf_read_commit_timing``
     - 1
     - the same rig: A commits in the cycle after its group 1 left the unit, and an FMAW.VF on A is selected in that cycle and commits nine cycles later, whatever the drain cycle (specification, Pipeline and budgets).
     -

Invariants and corner cases
---------------------------

The three invariants of the specification are checked in every top-level test, and each of its corner cases has a directed test and a cover point.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - invariant
     - check
   * - committed state equals the reference model's in-order prefix
     - Every retire pulse and trap record is compared with the model's next op of that context in program order, every committed destination register with the model's value at its retire, and every store packet and register dump with the model's registers.
   * - accrued flags are the OR over committed ops only
     - The model merges an op's flags only at its retire, and FLAGS of every context is read and compared with it at the end of every test and by the background APB reads of ``random_mix``. The comparison is skipped while a merged flag depends on a register value that the model treats as unknown. ``cfg_flags_w1c`` clears FLAGS in each cycle around a flag-merging retire. The nine families from ``corner_multi_trap`` to ``corner_contract_drop_trap`` write every register before use, so their final comparison is never skipped, and they also require STATUS to show every context idle at that point. They report the contexts whose only OF came from trapping ops.
   * - every physical register is exactly one of free, mapped or pending release
     - Assertion ``a_partition`` of the rename checker in every test, and the formal task ``jv_rename/own``, bounded at depth 7. The same nine ``corner_*`` families end with a register census at rest. The testbench's rename mirror must count 32 free registers and no held register or reorder entry. Context 0 alone must then take its reserve and the 24 shared registers, and the other contexts their reserves, so that all 32 are allocated. A lost register stops the fill short, and a register handed out twice is rejected by the mirror.

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - corner case
     - test
     - cover point
   * - overflow in group 1 after the convert has consumed group 0
     - ``corner_group1_overflow``
     - ``cp_group1_overflow_after_convert``
   * - a product that overflows fp32 while the fused sum is finite
     - ``corner_product_overflow``, ``cov_product_overflow``
     - ``cp_product_overflow_finite``
   * - fp32 values between the bf16 maximum and the rounding boundary, under each rounding mode
     - ``corner_bf16_boundary``
     - ``cp_bf16_boundary``
   * - traps in two contexts in one cycle while a third commits
     - ``corner_two_traps``, ``corner_multi_trap``
     - ``cp_two_traps_commit``
   * - rollback with the free list empty
     - ``corner_rollback_empty``, ``corner_rollback_full``
     - ``cp_rollback_free_empty``
   * - a weight change under full load
     - ``weight_change``
     - ``cp_weight_write_loaded``

Load-store unit testbench
-------------------------

``jv_lsu`` has a unit testbench of its own in ``dv/unit/lsu``, run by ``dv/unit/lsu/run.sh``. A C++ Verilator harness plays the four cores, the vector unit's side of the four streams, an AXI4 memory and the page-table walker (models shared with the cluster testbench in ``dv/models/lsu_env.h``), and the load-store part of the reference model (``dv/model/jv_lsu_model.h``) predicts every check, load beat, read, write and memory byte. The tests and seeds are in ``dv/unit/lsu/tests.txt`` and the suite's known failures in ``dv/unit/lsu/known_failures.txt``. The suite has run against ``jv_lsu`` with its access generation and store unit (``JOBS=2 dv/unit/lsu/run.sh``), and every test fails. The results are under Results against jv_lsu below, and each failure is on the known-failures list. The suite is not part of ``dv/run_all.sh``.

The store unit also has a small testbench of its own in ``dv/unit/lsu_store``, run by ``dv/unit/lsu_store/run.sh``. It drives ``jv_lsu_store`` alone, playing access generation (opens, index rows and closes with the ranges), the vector unit (checks, store data, retire pulses and the trap cancel), the TLB's write port (misses with walks, pages that lose their mapping) and an AXI4 memory with write errors, with ``dv/checkers/jv_lsu_store_chk.sv`` bound. An independent C++ model of the store rules predicts every check and the final memory image, and the bench also checks the hazard answer for stores that have not retired, the burst and W-before-AW rules, the error reports and that every row and pending entry is returned. Its six scenarios passed, one of them with the trap cancel in the close cycle of a live store (the second counterexample of the protocol model), and the unit-stride scenario measured 0.956 W beats per cycle at the unit alone.

The reference model keeps a page table per context and one physical memory image. It plans each op when it is written: the element addresses with 48-bit wrap, the translation, permission, alignment and read-error faults of every element, the lowest faulting element and its slots, and the accesses in issue order (one burst per page part of a unit-stride op, one single-beat access per 32-byte block of up to four elements otherwise). A store takes effect on the image at its retire, translated again with the tables in force then, element by element so that the higher element wins on a shared byte, and without the blocks that answer writes with an error. A load is predicted at its retire from the image and the older stores of its context that are still owed. The model's self-test, ``jv_lsu_model_test``, runs in the model suite (``dv/arith/run.sh``).

The models of the environment:

- Each core writes its script on the request port, keeps the issue contract against ``req_afull`` and the limit of 31 load ops owed, and marks an op dropped, illegal or, while ``trap_valid`` is high, discarded.
- The vector unit keeps each context's ops in program order. A load retires when both beats have arrived and a store when its check has arrived clean and its data has been sent. A faulting op, an illegal op or a trapping vector-unit op raises ``trap_valid`` until a random acknowledge, and every op of the context written before that has not retired is squashed. The acknowledge may come in the first cycle of the trap record, and an op written in the next cycle is live. Store data is sent only after a clean check, when every older op of the context is a store that has sent its data, and the store retires one to four cycles later. Index packets start only on credit for the whole packet and are always completed, and squashed or dead ops get void packets. A packet is sent as soon as its op has been written and the credit allows, so it often arrives while its op waits behind other ops of its context. Load beats are taken with random TREADY and checks at once.
- The memory accepts addresses with random ready, answers after a random or a fixed 24-cycle latency, in order per ID and in any order and interleaved across IDs, and answers the 32-byte blocks marked bad with SLVERR or DECERR. A read returns memory as it was at the address handshake, and a write takes effect at its response.
- The walker answers after a random latency in any order, from the context's table as it was at the request, or youngest first where a test asks for it.

Every test checks, at every transfer: the load beats and checks of every op at its position with the model's fault mask (exactly the lowest faulting element's slots), zero beats and masks of dead ops, the load data of every retired load byte by byte, every read against the accesses of the context's loads in program order (no read of a dead op, none past a translation or alignment fault), every write against the accesses of the retired stores of its ID in order, strobes and data included, no write before its store's retire, the AXI4 attributes, bursts of at most three beats inside 4 KiB, W after its address, RREADY, BREADY and the index stream's TREADY high outside reset, index credit never above four, one walk per context and port and only for a page that an op of the context looks up on that port (none past an alignment or translation fault), at most 16 stores of a context checked and not yet written, and the reset rules (outputs quiet and ``req_afull`` high during reset, every port ready and an APB access completing in the first cycle after it). After the drain it compares every memory byte with the model and reads every error bit, the store-error record, the counters, the idle bits, ``irq`` and an unmapped address. The bound checker ``dv/checkers/jv_lsu_port_chk.sv`` adds the valid and payload stability of every handshake, the same burst, credit and walk rules, WLAST against AWLEN, and that a context writes only after it has retired a store.

.. list-table::
   :header-rows: 1
   :widths: 26 8 56 10

   * - test
     - seeds
     - what it covers
     - review
   * - ``lsu_random_mix``
     - 1 to 6
     - four contexts, random mixes of every mode and size over private, read-only, write-only and unmapped pages and shared read-only pages, misalignment, dropped and illegal ops, trapping vector-unit ops, random latencies and backpressure
     -
   * - ``lsu_random_errors``
     - 1 to 3
     - as ``lsu_random_mix`` with 200 blocks answering reads or writes with errors
     -
   * - ``lsu_misaligned``
     - 1
     - as ``lsu_random_mix`` with a quarter of the addresses odd
     -
   * - ``lsu_reset_traffic``
     - 1 to 3
     - resets at random cycles in mid-traffic, a write on every request port and an APB read completing in the first cycle after each
     -
   * - ``lsu_backpressure``
     - 1, 2
     - as ``lsu_random_mix`` with every ready of the memory, the walker and the load stream high in three cycles of ten, slow index and store beats, and read data interleaved across IDs
     -
   * - ``lsu_shared_block``
     - 1
     - two contexts storing and loading alternate halfwords of the same physical blocks through their own pages, so that every write must keep to its strobes
     -
   * - ``lsu_faults_unit``, ``lsu_faults_strided_h``, ``lsu_faults_strided_w``, ``lsu_faults_indexed_h``, ``lsu_faults_indexed_w``
     - 1
     - loads and stores with a missing mapping, a missing permission or a read error at every element position, and misaligned elements (every position for indexed ops, positions 0 and 1 for strided ones, 0 for unit stride), each followed by a clean op once the trap has been taken
     -
   * - ``lsu_faulting_sts_then_st``
     - 1, 2
     - STS with element 3 unmapped followed by STs and loads of their addresses, walks of 5 to 80 cycles
     - L1
   * - ``target_lsu_store_stream``
     - 1
     - 1,000 aligned STs of one context at the fixed latency, W beats per cycle at least 0.9, with the pending-entry lifetime (check to last write response, plus the three cycles from pick to check) and the peak of pending stores reported
     - L2, L9
   * - ``lsu_walk_reorder``
     - 1
     - the write-port walk of a retired STS whose entry was invalidated and the access-port walk of a younger load, answered youngest first, onto swapped physical pages
     - L3
   * - ``lsu_page_cross_store_load``
     - 1, 2
     - unit-stride and strided stores across a page boundary onto a second page below the first, followed by loads of each part, with write latencies of 40 to 90 cycles
     - L4
   * - ``lsu_trap_mid_index_packet``
     - 1, 2
     - a trap after two of the four beats of an LDX.H packet that waited for credit held by an LDX.W, then LDX and STX ops checked against the model; the index-protocol bit must stay clear
     - L5
   * - ``lsu_write_errors``
     - 1, 2
     - write errors in three contexts and a write-port lookup that lost its permission in the fourth, the store-error record, ``irq`` under IRQ_ENABLE, a write with no byte strobe, and the W1C that clears the bits and the record
     -
   * - ``lsu_invalidate_walk``
     - 1
     - whole-context and page invalidations while a walk of the page is in flight: the remapped page is walked again and the page beside it only after a whole-context invalidation
     -
   * - ``lsu_protocol_errors``
     - 1
     - a core that writes into a full request queue, index beats of a context with no indexed op waiting, store beats with no store waiting
     -
   * - ``target_lsu_load_stream``
     - 1
     - 1,000 LDs of one context at the fixed latency, load beats per cycle at least 0.9
     -
   * - ``target_lsu_strided``
     - 1
     - 32-element LDS and LDX with strides and indices of 32 bytes or more issue one read per cycle, and a 2-byte stride gives four elements per read
     -
   * - ``target_lsu_share``
     - 1
     - four contexts streaming LDs, every 1,024-cycle window within 25% plus or minus 2 points of the load beats
     -
   * - ``target_lsu_isolation``
     - 1
     - contexts 1 to 3 streaming LDs keep 90% of their beat rate while context 0 floods indexed loads that miss or fault, while it floods strided stores, and while it floods LDX.W whose element 0 has no mapping, each of which traps, with the acknowledge in the first cycle of the trap record
     - L10
   * - ``lsu_hazard_store_load_back_to_back``
     - 1, 2
     - 32 rounds of an ST and an LD, LDS or unit-stride LD of an overlapping block written in consecutive cycles with both pages in the TLB, write latency 30 to 60 cycles, a second context competing for the pick in half of them; every load against the model and HAZARD_CYCLES at least one per round
     - model 1
   * - ``lsu_trap_in_store_check_cycle``
     - 1, 2
     - 42 rounds of an ST behind a vector-unit op that traps from zero to six cycles after the ST is written, so that the cancel meets the ST's check in some rounds, each followed by two stores and a load of the same block; more than sixteen rounds, so a pending entry left behind stops the context
     - model 2
   * - ``lsu_trap_ack_early_then_op``
     - 1, 2
     - 24 rounds of an ST to a page with no mapping, the acknowledge in the first cycle of the trap record and an LDX (.W or .H) or ST written in the next cycle, then the other and a load of the stored bytes; every op after the acknowledge must be live
     - model 3
   * - ``lsu_write_lookup_fault``
     - 1, 2
     - 21 retired stores (ST, STS.H whose accesses on the second page fail, STX.W) whose page is unmapped and invalidated between check and retire, each followed by an LD of the same physical bytes through another page; the lookup error bit and record, the memory image, and the drain with more failing stores than pending entries
     - L6
   * - ``lsu_inval_after_dead_walk``
     - 1
     - 12 rounds of an LD whose walk is in flight when an older op traps; the handler remaps the page and invalidates the context, or maps a page that had no mapping, and the restarted LD is checked against the model with exactly two walks of the page per round
     - L7
   * - ``lsu_index_packet_early``
     - 1, 2
     - 8 rounds of an LDS.W with sixteen TLB misses followed by an LD, an LDX.W, an STX and an LDX.H whose packets arrive while the LDS.W is current, and in odd rounds a trap that squashes two more LDX ops; no index-protocol error, and every round's first packet ahead of the LDS.W's first beat
     - L8
   * - ``lsu_store_error_burst``
     - 1 to 3
     - 192 single-beat writes of context 1 that answer with errors at the fixed latency, while one store of each of contexts 2 and 3, whose page was unmapped and invalidated, is released one cycle apart inside the burst (offset by the seed); every error bit, STORE_ERROR record and counter against the model
     - L11

The review column names the design-review row or the counterexample of the pipeline protocol model (Protocol models below) that a test covers.

The targets are measured here at the unit, with the stream models above in place of the vector unit. The cluster tests of the same names, which the load-store document names for its targets, are described in Cluster testbench below.

Bytes that two contexts write while both stores are in flight are ordered freely, so the model cannot predict them. The random tests keep every writable page private to its context and share only read-only pages, so the order between contexts is not exercised on written bytes. The reads of a squashed load are accepted wherever some assignment of the reads to the context's loads keeps program order, and the data of squashed and dead loads is not checked. The store-error record expected for a write-lookup failure is taken at the store's retire, because the lookup itself is not seen at the ports, so a write error response of an older store of the same context that arrives between that retire and the failed lookup would be expected second although it is reported first. No test mixes the two kinds of failure in one context.

Results against jv_lsu
----------------------

``JOBS=2 dv/unit/lsu/run.sh`` on this branch, with ``jv_lsu`` built from its access generation, TLB, load, store and register units, ran all 51 tests and seeds: none passed, and every failure is on ``dv/unit/lsu/known_failures.txt``. The failures fall into the cases below. Each test's line on the list names the cases it meets.

.. list-table::
   :header-rows: 1
   :widths: 24 26 24 26

   * - case
     - stimulus
     - expected
     - seen
   * - outputs in reset
     - every test, first reset cycle, registers at random values
     - TVALID of every stream and every AXI4 valid low while ``rst_n`` is low (interface document, section Reset)
     - WVALID high in every test, and the check's TVALID or AWVALID in some, before the first clock edge; the port checker's ``a_reset_quiet`` fires too
   * - page with no mapping
     - random mixes, fault tests and the random traffic beside the directed tests, for example a unit-stride LD whose second page has no mapping (``lsu_faults_unit``, page 0x4079 of context 3) or an ST to the hole page (``lsu_trap_ack_early_then_op`` seed 2)
     - the walk answers no mapping, the element faults and the op is answered at its position
     - the same page is walked about every 21 cycles, over 9,000 times, and the op's beats or check never come, so the run does not drain; the LDX.W flood of ``target_lsu_isolation``, whose element 0 has no mapping, traps as expected
   * - store writes
     - random mixes with strided and indexed stores (``lsu_random_mix`` seed 3, context 1, cycle 1902)
     - the writes of the model's accesses in program order, for example block 0x11500000 with WSTRB 0xcc00 first
     - block 0x11500060 with WSTRB 0xc000 first, and later writes shifted against the model's
   * - pending stores
     - ``target_lsu_store_stream``, and the strided-store flood of ``target_lsu_isolation``
     - at most 16 stores of a context checked and not yet written (load-store document, section Positions, credits and reservations)
     - 20, as review row L9 proposes; 1.000 W beats per cycle, pending-entry lifetime 38.1 cycles on average and 54 at most
   * - STORE_OPS
     - ``lsu_write_lookup_fault`` seed 2 and ``lsu_store_error_burst``: stores whose every write lookup failed
     - not counted, because the store had no write response (interface document, section Load-store registers)
     - counted (21 against 14, and 1 against 0 in contexts 2 and 3)
   * - held walk result
     - ``lsu_inval_after_dead_walk``: an LD whose walk of a page with no mapping is in flight at the kill, the page mapped by the handler, the LD restarted
     - a new walk and a clean load (load-store document, section Translation; review row L7)
     - the restarted LD faults at element 0 without a walk, in all six rounds of that kind; the six rounds with a remap and TLB_INVAL pass

Apart from the reset case, ``lsu_hazard_store_load_back_to_back`` (HAZARD_CYCLES 1,459 and 1,336 over 32 rounds), ``lsu_index_packet_early`` (every round's packet ahead of its op, no index-protocol error), ``lsu_walk_reorder``, ``lsu_page_cross_store_load``, ``lsu_shared_block``, ``lsu_write_errors``, ``lsu_invalidate_walk``, ``lsu_protocol_errors``, ``target_lsu_load_stream`` (0.969 beats per cycle), ``target_lsu_strided`` and ``target_lsu_share`` found nothing. ``target_lsu_isolation`` gives contexts 1 to 3 ratios of 0.936, 1.000 and 0.912 of their 0.966 beats per cycle under the three floods, against 0.9. ``lsu_store_error_burst`` finds every error bit and STORE_ERROR record of the three contexts.

Protocol models
---------------

The Murphi models of the load-store protocol (``dv/murphi``, run by ``make model`` outside CI) are described in the document Protocol models of the load-store unit. Each counterexample that the pipeline model found is a directed test of the unit testbench, and the first and third are also tests of the cluster testbench.

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - #
     - counterexample
     - test
   * - 1
     - an ST and an LD of the same block picked in consecutive cycles, the store's range written too late for the load's compare
     - ``lsu_hazard_store_load_back_to_back`` (unit and cluster)
   * - 2
     - the cancel of a trap in the cycle a squashed ST sends its check, leaving its pending entry behind
     - ``lsu_trap_in_store_check_cycle`` (unit)
   * - 3
     - an acknowledge in the first cycle of the trap record and an LDX written in the next cycle, killed by a cancel of every op held two cycles after the rise of ``trap_valid``
     - ``lsu_trap_ack_early_then_op`` (unit and cluster)

Coverage
--------

The coverage build instruments the RTL with Verilator line coverage and the cover-point checker with user coverage. Each test writes its own database from the checker's final block, the databases of passing tests and of expected failures (see Top-level tests) are merged with ``verilator_coverage``, and only points in ``rtl/`` are counted. Points of generate copies and of instances of one module are summed, so a point counts as reached when any copy reached it. Both figures must reach 90%.

.. list-table::
   :header-rows: 1

   * - figure
     - definition
   * - lines
     - source lines of ``rtl/`` that carry a coverage point; a line is covered when every point attached to it was reached
   * - branches
     - every arm of every decision: each ``if`` and ``else`` arm, whether written or implied, each arm of an ``if``/``else if`` chain, each ``case`` item and each side of a conditional operator

An exclusion in ``dv/cov/exclusions.txt`` names either a file and line (``rtl/jv_csr.v:120``), which removes every point shown on that line, or a module (``module jv_csr``), followed by its reason. A line that is neither, or an exclusion that matches no point, fails the run. Unreached points are listed in ``build/cov/missed.txt`` and annotated sources in ``build/cov/annotate/``.

Verilator places no line or branch point on a continuous assignment, so the modules made mostly of assignments (``jv_top``, ``jv_vrf``, ``jv_ram_1r1w``, ``jv_fma_unpack`` and ``jv_vmem``) are measured by toggle coverage. The second build enables toggle coverage in the files of those modules only, for signals up to 4,096 bits wide, and its runs clear their counters at the end of the first reset, so a random power-up value never counts as a toggle. The toggle figure is reported per module and in total and has no target. Bits that are neither toggled nor excluded are printed and listed in ``build/cov/untoggled.txt``. The run fails when the toggle build, its data or the points of one of the five modules are missing.

.. list-table::
   :header-rows: 1

   * - figure
     - definition
   * - toggles
     - every bit of every port and net of the five modules, counted separately in each instance; a bit is toggled when it has both risen and fallen in the merged runs

A toggle exclusion in ``dv/cov/toggle_exclusions.txt`` names a module and a signal, optionally with a list of bits and bit ranges (``jv_vmem st_done[16:6]``), followed by its reason, and applies to every instance of the module. Only bits that can never change are excluded, such as a field tied to a constant or a flag that no operation raises. Read-data bits that only a counter of 2^21 or more drives are excluded too, because the unbounded proof ``jv_csr/counters`` covers every counter value and the exclusion names it. A line that is not understood, an exclusion that names a bit without a toggle point, and an excluded bit that changed fail the run. A bit that the tests should toggle but do not is a test gap and is never excluded.

Cover points
------------

The points are ``cover property`` statements in ``dv/checkers/jv_cov_points.sv``, bound to ``jv_top``. They sample the ports and the observation points of the unit interfaces, and where those cannot show an event, the inter-unit wires named in the unit interface document (write and read requests of the memory path, the FMA and convert operands, the issue counters) and, for ``cp_convert_pending``, the scheduler's write-buffer entries. Opcode, rounding mode and register count of a committed op come from a mirror of the dispatch bus indexed by reorder entry, read at the head in the commit cycle because rename may reuse the entry in that cycle. The free-register count is 32 less the registers held by dispatched, unretired ops, which a flush clears, and the issue-queue fill counts accepted writes less pops. Two assertions keep these mirrors within 32 registers and eight entries. Every point must be hit and must have the number of instances given here.

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - cover point
     - instances
     - event
   * - ``cp_commit_op``
     - 32
     - each opcode committed in each context
   * - ``cp_commit_rm``
     - 20
     - each rounding mode committed per arithmetic op (FMAW.VV, FMAW.VF, FMA.VV, CVT.N)
   * - ``cp_dyn_written``
     - 4
     - an op with rounding mode DYN written on each context's port
   * - ``cp_four_commits``
     - 1
     - all four contexts retire in one cycle
   * - ``cp_trap_cause``
     - 12
     - each trap cause in each context
   * - ``cp_two_traps``
     - 1
     - traps in two contexts in one cycle
   * - ``cp_two_traps_commit``
     - 1
     - traps in two contexts in one cycle while a third commits
   * - ``cp_rollback_free_empty``
     - 1
     - a rollback while the free list is empty
   * - ``cp_trap_cycle_write``
     - 1
     - an op written on the trapping context's port in its trap cycle
   * - ``cp_discard_pending``
     - 1
     - an op discarded while a trap record is pending
   * - ``cp_discard_ack``
     - 1
     - an op discarded in the acknowledge cycle
   * - ``cp_group1_overflow_after_convert``
     - 1
     - an FMAW group 1 reports overflow after a CVT.N group 0 read that FMAW's group-0 result
   * - ``cp_product_overflow_finite``
     - 1
     - an FMA group with a product beyond the fp32 range in some lane writes back without OF
   * - ``cp_queue_full``
     - 4
     - each context's issue queue holds eight ops
   * - ``cp_afull_third_write``
     - 1
     - a core's third write counted from the first cycle almost-full is high
   * - ``cp_overflow_drop``
     - 1
     - a write to a full issue queue is dropped
   * - ``cp_load_dropped``
     - 1
     - an LD written to a full issue queue
   * - ``cp_illegal_opcode``, ``cp_illegal_rm``, ``cp_illegal_odd``
     - 1
     - an op with opcode 8 to 15, with rounding mode 5 or 6, and with an odd pair base written
   * - ``cp_first_cycle_write``
     - 1
     - an issue write in the first cycle after reset
   * - ``cp_convert_write_delayed``
     - 1
     - a convert group leaves the convert unit in a cycle in which an FMA writeback holds its bank
   * - ``cp_convert_pending``
     - 1
     - a convert result waits in a write buffer
   * - ``cp_bf16_boundary``
     - 5
     - a narrowing group with an element between the bf16 maximum and 2^128, in each rounding mode
   * - ``cp_weight_write_loaded``
     - 1
     - a CTRL weight write while all four contexts have ops in their reorder buffers
   * - ``cp_load_backpressure``, ``cp_store_backpressure``
     - 1
     - TREADY low with a load beat valid, and a store beat stalled
   * - ``cp_tlast_early``, ``cp_tlast_missing``
     - 1
     - TLAST on beat 0, and beat 1 without TLAST
   * - ``cp_load_beat_in_trap``
     - 1
     - a load beat of a context whose trap record is pending
   * - ``cp_load_write_aged``, ``cp_store_read_aged``
     - 1
     - a load write and a store read granted after waiting eight cycles
   * - ``cp_store_behind_store``
     - 1
     - a store packet of a context starts in the cycle after the last beat of the same context's previous store, so the store issued behind an older store that had not yet committed
   * - ``cp_reset_load_packet``, ``cp_reset_store_packet``
     - 1
     - reset asserted between the two beats of a load, and between the two beats of a store packet
   * - ``cp_apb_write_id``, ``cp_apb_read_id``, ``cp_apb_write_status``, ``cp_apb_read_status``
     - 1
     - each block register written and read
   * - ``cp_apb_write_ctx``, ``cp_apb_read_ctx``
     - 44
     - each context register of each context written and read
   * - ``cp_apb_error_write``, ``cp_apb_error_read``
     - 1
     - a write and a read that complete with PSLVERR
   * - ``cp_apb_first_cycle``
     - 1
     - an APB transfer completing in the first cycle after reset
   * - ``cp_flags_clear_merge``
     - 1
     - a W1C of FLAGS clearing a flag that a retire of the same context merges in that cycle
   * - ``cp_ctrl_write_issue``
     - 1
     - a CTRL write completing in the cycle its context writes an op
   * - ``cp_error_clear_new``
     - 1
     - a W1C of ERROR in the cycle a new error of the same context is raised

Cluster testbench
-----------------

``jv_cluster`` has a testbench of its own in ``dv/cluster``, run by ``dv/cluster/run.sh``, which prints the same closing line as the other suites. The tests and seeds are in ``dv/cluster/tests.txt`` and the suite's known failures in ``dv/cluster/known_failures.txt``. A C++ Verilator harness drives the cluster's ports only: four issue ports with base and stride, the trap acknowledges, the AXI4 port, the walk port and APB with the load-store registers at 0x1000. The cores are the vector unit's core models (``dv/tb/tb_core.h``), which keep the issue contract and the limit of 31 load ops owed and acknowledge traps after a random delay. The AXI4 memory and the page-table walker are the models of the load-store unit testbench (``dv/models/lsu_env.h``), with random or fixed latency, reordering across IDs, error blocks and walks answered in any order or youngest first.

The reference model joins the vector unit's model (``dv/model/jv_model.h``) and the load-store model (``dv/model/jv_lsu_model.h``). A memory op is planned by the load-store model when it is written, with the tables in force then. At each retire pulse and each rising ``trap_valid`` the next op of the context in program order is executed by the vector unit's model, with a load's beats taken from the load-store model's memory image and its fault mask from the plan, and a store's check from the plan. The stored register, as the vector unit's model holds it at the store's retire, is the store's data, and the store takes effect on the image then. Bytes stored from register words that the model does not know are left out of every comparison. The indices that a test gives an LDX or STX are checked against the model's index register at the op.

The ports between ``jv_top`` and ``jv_lsu`` are not cluster ports, so a bound monitor (``dv/cluster/jv_cluster_mon.sv``) passes the named ports of both blocks to the harness at every clock edge: the write-cycle mark, the load stream, the store checks, the store and index streams, the index credit, and ``req_wr_en`` and ``req_full`` of ``jv_lsu``. The monitor only observes. The vector unit's checkers that report to its own testbench are left out of the build, and every other bound checker is in.

Every test checks, at every transfer:

- every retire and trap record against the model: tag, flags, cause and element, so the trap element of every memory fault is the model's lowest faulting slot;
- every op on the issue port reaching the blocks it must, and its mark (taken, discarded in the trap window, illegal); a memory op that meets ``req_full`` reaches neither block and sets the request-overflow bit, and a full queue or a dropped op is an error unless that core broke the contract;
- the load beats of every load op at their position, TLAST on beat 1, never in the op's write cycle, zero data and mask for ops not taken, the model's fault mask (exactly the lowest faulting element's slots) for live loads, and every byte of every retired load against the model;
- every store check at its position against the model's mask, every index packet at its position (void for dead ops, length and TLAST from the op, started only on credit for all its beats), and the index credit never above four;
- every read against the accesses planned for the live loads of its context, none for dead ops, and every access of a retired load made (reads of a squashed load are accepted for 2,000 cycles after its trap);
- every write against the writes of the retired stores of its ID in program order, address, length, strobes and data, no write before its store's retire, the AXI4 attributes and bursts inside 4 KiB, W never ahead of its address, RREADY and BREADY high;
- the reset rules: afull high, AXI4 and walk valids low, RREADY, BREADY and PREADY low and ``irq`` low in every reset cycle, the trap and retire ports zero from the third reset cycle, and in the first cycle after reset afull low, an op taken where a test writes one on every issue port, RREADY and BREADY high and a read of LSU_ID completing.

After the drain, every memory byte is compared with the model's image, and the registers are read: STATUS, ERROR, TRAP_COUNT and FLAGS of the vector unit, LSU_STATUS, ERROR, STORE_ERROR and the counters LOAD_OPS, STORE_OPS, READ_BEATS, WRITE_BEATS and TLB_MISSES of the load-store unit, ``irq`` against the error bits and IRQ_ENABLE, and an unmapped address in each window. Every test ends with register dumps, stores of all 32 registers of each context to its own page, so the memory comparison also checks every register against the model.

.. list-table::
   :header-rows: 1
   :widths: 26 8 56 10

   * - test
     - seeds
     - what it covers
     - review
   * - ``cluster_smoke``
     - 1
     - one context: LD, ST, LDS.W, STS.H with a negative stride, LDX.W and STX.H
     -
   * - ``cluster_vector_ops``
     - 1
     - moves and illegal ops in four contexts, which reach the vector unit only
     -
   * - ``lsu_random_mix``
     - 1 to 4
     - four contexts, random mixes of every mode and size whose loads and stores overlap on three private pages, page crossings, zero and negative strides, the shared read-only page, the write-only page and the hole, misalignment, illegal ops and moves, random latencies and ready
     -
   * - ``cluster_misaligned``
     - 1
     - as ``lsu_random_mix`` with a quarter of the addresses or indices odd
     -
   * - ``cluster_errors``
     - 1, 2
     - as ``lsu_random_mix`` with blocks that answer reads or writes with SLVERR or DECERR: read errors trap at their element, write errors set the error bit, STORE_ERROR and ``irq``
     -
   * - ``cluster_write_error_clear``
     - 1
     - a write error in every context, the store-error record, ``irq`` high and low after the W1C of the error bits
     -
   * - ``cluster_faults_unit``, ``cluster_faults_strided_h``, ``cluster_faults_strided_w``, ``cluster_faults_indexed_h``, ``cluster_faults_indexed_w``
     - 1
     - loads and stores with a missing mapping or a missing permission at every element position, loads with a read error at every position, misaligned elements (every position for indexed ops, positions 0 and 1 for strided ones, 0 for unit stride); every faulting op is written alone and a clean op follows its trap, and each must trap
     -
   * - ``lsu_page_cross_store_load``
     - 1, 2
     - unit-stride and strided stores across a page boundary onto a second page placed below the first and not next to it, each followed by loads of both parts, write latency 40 to 90 cycles
     - L4
   * - ``lsu_faulting_sts_then_st``
     - 1, 2
     - 24 STS ops per context with element 3 unmapped, each followed by STs and loads of their addresses, walks of 5 to 80 cycles, memory image checked
     - L1
   * - ``lsu_walk_reorder``
     - 1
     - STS ops and younger loads of one context on two pages mapped onto each other's physical pages, whole-context invalidations every 37 cycles so that the stores' writes walk on the write port, walks answered youngest first; the run fails without write-port walks and reversed answers
     - L3
   * - ``cluster_invalidate_walk``
     - 1
     - six remappings of a page while its walk is in flight, with whole-context and page invalidations; the walk serves its load with the old page and the loads written two cycles after the invalidation see the new one
     -
   * - ``cluster_contract_break``
     - 1
     - context 1 writes every cycle whatever almost-full says while walks take 150 to 250 cycles; the ops that meet a full request queue reach neither block and set the request-overflow bit, and the other contexts lose nothing
     -
   * - ``cluster_reset_traffic``
     - 1 to 3
     - eight resets per run, each while a walk, an AXI4 transaction, an index packet or store data is in flight, in turn, each followed by an op on every issue port and a read of LSU_ID in the first cycle after reset and new traffic checked against the model
     -
   * - ``lsu_trap_mid_index_packet``
     - 1, 2
     - in every context, an LDX.W whose element 0 is misaligned followed by LDX.H, STX.H and LDX.H, so that the LDX.H packet waits for credit held by the LDX.W and the LDX.W traps around the packet; the run fails unless four traps come with a packet of the context half sent, and the index-protocol bit must stay clear
     - L5
   * - ``target_lsu_load_stream``
     - 1
     - 1,000 LDs of one context after 100 that fill the TLB, fixed 24-cycle memory, load-stream beats per cycle at least 0.9
     -
   * - ``target_lsu_store_stream``
     - 1
     - 1,000 STs of one context after 100, fixed 24-cycle memory, W beats per cycle at least 0.9; reports the peak of stores with a clean check not yet written
     - L2
   * - ``target_lsu_strided``
     - 1
     - LDS.H with strides of 64 and 32 bytes and LDS.W with 128 bytes issue 32 or 16 reads in as many consecutive cycles, LDS.H with a 2-byte stride eight reads of four elements, LDX.W with indices 96 bytes apart 16 reads in 16 cycles
     -
   * - ``target_lsu_share``
     - 1
     - four contexts streaming 1,500 LDs each; every 1,024-cycle window, in steps of 64 cycles after the first, within 25% plus or minus 2 points of the load beats
     -
   * - ``target_lsu_isolation``
     - 1
     - the beats per cycle of contexts 1 to 3 streaming 600 LDs each, alone and while context 0 floods LDX.W ops whose elements all lie on unmapped pages, while it floods STS ops, and while it floods LDX.W whose element 0 has no mapping with a core that acknowledges in the first cycle of the trap record; each must keep 90%
     - L10
   * - ``lsu_hazard_store_load_back_to_back``
     - 1
     - 24 rounds per context of an ST written right after the older ops have retired and an LD or LDS of an overlapping block written in the next cycle, write latency 30 to 60 cycles; every load against the model and HAZARD_CYCLES at least one per round
     - model 1
   * - ``lsu_trap_ack_early_then_op``
     - 1, 2
     - 16 rounds per context of an ST to the hole, an acknowledge in the first cycle of the trap record and an LDX.W (index register loaded before the trap) or ST written right after, then the other and a load of the stored bytes
     - model 3

The load stream is counted at ``jv_top``'s ``s_axis_load`` port through the bound monitor, and the W beats at the AXI4 port. The memory runs at a fixed 24-cycle latency with every ready high and the walker at 10 cycles for the targets.

The whole suite has run against ``jv_lsu`` and ``jv_top`` (``JOBS=3 dv/cluster/run.sh``), and 31 of its 35 runs pass (``cluster_contract_break`` was run alone after its last change). The four that fail are on ``dv/cluster/known_failures.txt``: ``lsu_walk_reorder`` does not drain and is not yet traced, ``lsu_trap_mid_index_packet`` passes every check but never places a trap while an index packet of the context is half sent, and ``target_lsu_load_stream`` measures 0.746 load beats per cycle against the 0.9 target, where the unit testbench measures 0.969 for the same scenario. ``target_lsu_store_stream`` measures 0.952 W beats per cycle with a peak of 20 pending stores. The second counterexample of the protocol model (a cancel in the cycle of a squashed store's check) needs the trap placed to the cycle against the store's check, which the cluster's vector unit does not allow, so it is tested at the unit only. Rows L6, L7, L8 and L11 have directed tests at the unit only so far. Before ``jv_lsu`` existed, the harness was compiled with ``rtl/jv_cluster.v``, the whole vector unit and a port-only stub of ``jv_lsu`` kept outside the repository. In that build ``cluster_vector_ops`` checks 588 retires and 30 illegal-op traps of the vector unit against the model with no mismatch and fails on the load-store registers that the stub does not have, and every other test runs without a crash until a 15-second limit, because the stub answers no memory op. In the same build the vector unit's APB checker (``a_enable_select`` in ``jv_csr_chk``) fires at every access of the load-store window, because ``jv_top`` sees PENABLE high with its PSEL low. Every cluster test reads LSU_ID in the first cycle after reset, so every one will fail on it until the window decode or the checker changes. The suite is not part of ``dv/run_all.sh``.

What the cluster tests do not check: HAZARD_CYCLES outside ``lsu_hazard_store_load_back_to_back``, the pending-entry lifetime, and the vector unit's counters other than TRAP_COUNT, and the data of squashed or dead loads. Written pages are private to their context, so the free order between contexts is not exercised on written bytes. The trap and retire ports are checked from the third reset cycle, as the vector unit's testbench does, because the interface document's "from the second reset cycle" can be read as either the second cycle or the second edge.

