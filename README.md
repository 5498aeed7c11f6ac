# Joinville-VPU

Joinville-VPU is a vector floating-point unit shared by four scalar cores of a language-model inference chip. It has sixteen fused bf16 x bf16 + fp32 multiply-add lanes, a chained fp32-to-bf16 narrowing convert, and 512-bit vector registers renamed over a 160-entry physical register file. Overflow traps are precise per context, and four contexts share the unit by weighted fair arbitration. Beside it sits a vector load-store unit (`jv_lsu`) for the same four contexts, with strided and indexed access, a shared TLB with faults precise to the element, and one AXI4 manager port. The cluster top (`jv_cluster`) joins the two and gives each core one issue port. It is written in Verilog-2005 for ASAP7 at 400 MHz.

The vector unit (`jv_top`) is release 1.0 with its scheduler defects fixed and the memory ops of the load-store unit added. The load-store unit and the cluster are new and not yet released: 4 of the 35 cluster runs and 1 of the 51 runs of the load-store unit's testbench fail, each listed under Known issues. The targets that are missed and the checks that do not pass are listed under Known issues.

```
 core 0..3 --issue--> jv_issue --> jv_rename --dispatch--> jv_sched --select--> jv_vrf --operands--> jv_fma (16 lanes, 5 stages)
   ^  (wr_en/afull)   8-entry     maps, ROBs,              unit queues,         4 banks x           +-> jv_cvt (2 stages)
   |                  queues      free list, commit        ready bits,          2 halves            +-> jv_vmem store --> m_axis_store
   +--trap / retire-- jv_rename <-- group done + flags <-- writeback <--------- 1R1W macros <------- jv_vmem load  <-- s_axis_load
 APB4 --> jv_csr (weights, trap enables, rounding mode, flags, trap records, counters)
```

```
 core c --issue (op, base, stride)--> jv_cluster --op--> jv_top --m_axis_index--> jv_lsu_agen --> jv_lsu_tlb --walk--> page-table walker
   ^                                      |                 |  <--s_axis_check-- jv_lsu_store --AW/W/B--+
   +-- afull, trap, retire <--------------+                 |  <--s_axis_load--- jv_lsu_load  --AR/R----+--> AXI4 memory
                                          |                 |  --m_axis_store--> jv_lsu_store
                                          +--request------------------------> jv_lsu_req (8-entry queues, marks)
 APB4 --> jv_cluster: jv_csr at 0x0000, jv_lsu_csr at 0x1000 (errors, TLB invalidation, counters) --> irq
```

## Features

- Widening FMA (vector-vector and vector-scalar), fp32 FMA, narrowing and widening converts, move, load and store, in all five IEEE rounding modes with subnormals.
- 32 architectural registers per context renamed over 160 physical registers, 16-entry reorder buffer per context, commit-time flag merge.
- Element-group chaining from the FMA into the convert.
- Precise overflow, illegal-op and memory-fault traps with one-cycle rollback of the trapping context only.
- Weighted FMA arbitration by start-time fair queuing with a reserved-rate deficit counter per context, and a register allocation rule that keeps every context's reserve.
- An early overflow mark from the FMA lanes' first stage, which stops a trap-enabled context's younger FMA selects until the marked group writes back, and readiness notices from every register-file write.
- AXI4-Stream load and store paths, APB4 register block (`sw/jv_regs.h`).
- Strided and indexed loads and stores (LDS, STS, LDX and STX, each with 16- and 32-bit elements) in the 5-bit opcode of the 52-bit op word. They execute as LD and ST in the vector unit, which sends the index registers of LDX and STX to the load-store unit as index packets under credit, holds the load-store unit's store checks, and sends a store's data only after its own clean check. A store check with fault bits traps as a precise memory fault.
- Load-store unit: four 8-entry request queues, access generation with one access per cycle round robin over contexts (a unit-stride op as one INCR burst per page part, a strided or indexed op as one single-beat access per 32-byte block of up to four elements), a 32-entry fully associative TLB tagged by context with two lookup ports, pseudo-LRU and tagged walks answered in any order, load assembly into a 128 x 256 load RAM with two rows reserved per load op, a store unit with 20 pending stores per context, physical ranges per page part for the store-to-load hazard check, write-time translation and byte strobes, and an APB4 register block with error bits, the first failing write, TLB invalidation, an interrupt and counters (`sw/jv_regs.h`).

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, `jv.f` file list of the vector unit, shared definitions in `jv_defs.vh`, and the cluster top `jv_cluster.v` with its file list `jv_cluster.f` (the vector unit's and the load-store unit's lists) |
| `doc/` | specification: `architecture.rst`, `interface.rst` (ports, contracts, registers), `units.rst`, `lsu.rst` (load-store unit and cluster), `lsu_units.rst`, `design_review.rst`, `test_plan.rst` |
| `dv/` | reference model, arithmetic checks, unit and top-level testbenches, bound checkers, formal proofs, coverage, mutants |
| `syn/` | synthesis, timing, elaboration, gate-level and layout scripts |
| `sw/` | C register header |

## Build and test

Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys, python3 with softfloatpy and ml-dtypes, for `make model` rumur and gcc, and for `make synth`, `make gates` and `make pnr` OpenSTA, Icarus Verilog and the OpenROAD flow with its ASAP7 platform in `$FLOW_HOME`.

```
make test    # closing line "N passed, N failed"
```

`make lint` and `make elab` cover the three shipped builds (`rtl/jv.f` with top `jv_top`, `rtl/jv_lsu.f` with each load-store unit and `jv_lsu`, and `rtl/jv_cluster.f` with top `jv_cluster`). `make test` runs the load-store unit testbench (`dv/unit/lsu`) and the cluster testbench (`dv/cluster`) beside the vector unit's suites.

CI runs `.ci/run`, which installs the packages it uses and runs `make lint`, `make elab`, `make test`, `make mutants`, `make coverage` and `make formal` (see Checks below).

## Measured results

Every figure below was measured by `make test`, in the top-level test named in brackets, unless another target is named. Misses are marked as missed and appear again under Known issues.

| target | requirement | measured |
|---|---|---|
| FMA lanes busy, one context, 1,000 FMAW.VV/CVT.N pairs on independent accumulators, bank rule | at least 90% | 100.0%, peak reorder occupancy 15, peak registers 23 (`target_utilization`) |
| the same with the overflow trap enabled, normal data | at least 90% | 100.0% (`target_utilization_trap_enabled`) |
| the same with every group carrying the early overflow mark, trap enabled | two conflict-free ops every eleven cycles (36.4%, specification, Early overflow mark) | 36.4% (`target_utilization_marked`) |
| the same with colliding bank placement | reported | 50.0%: every group needs a second read cycle (`target_utilization_collide`) |
| the same with every convert destination in bank 0 | at least 90%, convert within 2 cycles | 100.0%, convert worst 1 (`utilization_convert_one_bank`) |
| convert select after its producing group's writeback, every convert group | at most 2 cycles | worst 1 in the utilization runs, where every group is checked (`target_utilization*`); in the other tests a group that waits for an older convert of its context, a busy unit or port or a full write buffer is counted but not failed, up to 61 cycles in the random mixes (`random_mix/11`) and up to 755 in the stress tests (`stress_backpressure/12`); no strict failure in any top-level test, `random_mix/913` and `stress_reset_random/12` included |
| FMA share, 1:1:1:1, every 1,024-cycle window | 25% plus or minus 2 | 25.00% for each context (`target_share_equal`) |
| FMA share, 4:2:1:1 | 50/25/12.5/12.5 plus or minus 2 | 49.82-50.18 / 24.82-25.09 / 12.29-12.55 / 12.29-12.55% (`target_share_4211`) |
| weight change 1:1:1:1 to 4:2:1:1 under full load | new shares plus or minus 2 | 49.80-50.30 / 24.77-25.20 / 12.29-12.65 / 12.30-12.67% (`weight_change`) |
| FMA share at 1:1:1:1 in every window after one context's load is held 300 cycles | 25% plus or minus 2 | 24.39-25.31% (`load_stall_300`) |
| FMA share at 4:2:1:1 with up to 13 load beats of context 3 landed ahead of its LDs | 50/25/12.5/12.5 plus or minus 2 | 49.60-50.39 / 24.73-25.26 / 12.27-12.75 / 12.17-12.80% (`share_early_beats`) |
| trap isolation, contexts 1 to 3 below their share, acknowledge at once | at most 4 cycles | -1 to 0 at 1:1:1:1, 0 to 0 at 4:2:1:1 (`target_trap_isolation_equal`, `target_trap_isolation_4211`) |
| trap isolation, contexts 1 to 3 below their share, acknowledge after 2, 16 and 64 cycles, four seeds each | at most 4 cycles | -4 to +4 in all 24 runs, -4 to +2 at 1:1:1:1 and -2 to +4 at 4:2:1:1 (`trap_isolation_*_below_*`) |
| trap isolation, all four backlogged, acknowledge at once | at most 4 cycles | 0 at 1:1:1:1 (`target_trap_isolation_backlog_equal`); 0 to +10 at 4:2:1:1: missed (`target_trap_isolation_backlog_4211`) |
| trap isolation, all four backlogged, acknowledge after 2, 16 and 64 cycles, four seeds each | at most 4 cycles | 0 to +4 in 8 of 12 runs at 1:1:1:1; +6 with 16 cycles where context 0 ends first, and -70, -168 and -340 in three runs where register placement changes after the rollback: missed; at 4:2:1:1 -10 to +12 with 2 cycles, -21 to +22 with 16 and -37 to +55 with 64: missed (`trap_isolation_*_backlog_*`) |
| kept turns after a flush under TURN_LIMIT, all four backlogged at 1:1:1:1, 64-cycle acknowledge | more commits of contexts 1 to 3 in the 88 cycles after the flush when the turns end early, none when the limit exceeds h + 3 | +6 with 0, +6 with 256 rewritten to 4 during the turns, +3 with 32, +0 with 1023, each against the reset value 256 (`turn_limit`) |
| trap isolation, context 1's dependent FMAW.VV/CVT.N chain beside context 0's FMAW.VV stream, two contexts active, acknowledge after 0, 16, 64 and 140 cycles | at most 4 cycles | -4 to +1, -4 to 0, -5 to 0 and -5 to 0 at 1:1:1:1; 0 to +9, -5 to +2, -3 to +4 and -12 to 0 at 4:2:1:1: missed in five runs, every move from register placement (`trap_isolation_*_chain_*`) |
| the same chain started in the same cycle as context 0's stream, and beside context 0's FMA.VV/FMAW.VV pairs paced one every eight cycles | at most 4 cycles | started together: -2 to +3, -1 to 0, -2 to +3 and -4 to 0 at 1:1:1:1; -11 to 0, -6 to 0, -16 to 0 and -13 to 0 at 4:2:1:1: missed, every move from register placement (`trap_isolation_*_stream_*`); beside the pairs with 200 and 240 cycles: 0 to 0 at both weights (`trap_isolation_*_pairs_*`) |
| trap isolation at 15:1:1:1 | reported | -25 to +12 (`isolation_15111`) |
| trap record after the trapping entry becomes oldest | at most 20 cycles | worst over eight seeds each: 18 at 1:1:1:1, 19 with bank conflicts, 19 at 4:2:1:1, 20 and 19 with conflicts in the weight-4 or the weight-2 context (`trap_latency_*`); 19 for a weight-1 context with one conflict per op (`trap_latency_weight1`); 8 to 9 for a CVT.N overflow on a register-file source behind three streaming contexts (`corner_convert_trap_latency`); 15 and 10 with an urgent convert beside an urgent FMAW or a second urgent convert (`trap_latency_urgent_convert_bank`, `trap_latency_two_urgent_converts`); 19 in `corner_trap_ack` and 20 in `random_mix/197`; 19 with conflicts in every context at 4:2:1:1 (`target_trap_latency/16`); 20, 18, 19 and 20 for bank-conflicting ops in `random_mix/581`, `corner_multi_trap/3` and `/12` and `corner_chain_memory/10`; 21 in a chained random mix at 4:2:1:1: missed (`random_mix/254`); 19 with traps in several contexts (`corner_multi_trap`) |
| select of an FMA op with k read cycles after it becomes its context's oldest entry, under the conditions of the specification (Trap latency) | at most 12 - k cycles | proved for k = 2 to 6 by the arbiter's oldest-entry proofs (`make formal`), and asserted by the scheduler's wait checker in every top-level test, no failure, including `random_mix/572`, `/704` and `/885`, `corner_load_fault_mix/60`, `corner_chain_memory/239`, `stress_backpressure/194` and `/218`, `stress_apb/24`, `stress_contract/31` and `stress_reset_random/35`, where an op dispatched into an empty queue raises the overrun in the cycle the wait runs out |
| flooding bound (specification, Arbitration and isolation) | at most 8 cycles added | worst +7 (`flooding`); +7 for contexts 0 to 2 while context 3 floods early-beat loads and traps (`share_early_beats`); under a move flood on shared banks 17 cycles write to retire against 12 alone (`cov_convert_flood`); a move parked in its write buffer while another context floods moves into its bank half +7 (`convert_buffer_flood`), and a paced convert stream beside an unpaced one into the same bank +1 (`convert_one_bank_two_contexts`) |
| load beats of one context while another traps with load writes queued | no change against the trap-free run | no change in 26 run pairs per seed (`trap_load_latency`) |
| load stream, one context back to back | one beat per cycle | 1.000 (`stream_throughput_load`) |
| store stream, one context back to back | one beat per cycle | 1.000 (`stream_throughput_store`) |
| arithmetic of the reference model against softfloatpy's f32 fused multiply-add and ml-dtypes' bfloat16 cast | no mismatch | 112,420 reference vectors and 95 hand-worked cases, no mismatch (`make test`, `dv/arith`) |
| early overflow mark against the reference model's overflow | no missed mark | 0 missed of 1,070 overflowing groups; 1,607 false marks of 8,375 groups on the unit test's data (`make test`, FMA unit test) |

### Load-store unit

Measured by `make test` against the specification's targets (load-store document, Targets) with a memory model of fixed 24-cycle read and write latency, in the load-store unit testbench (`dv/unit/lsu`) and in the cluster testbench (`dv/cluster`), tests in brackets.

| target | requirement | measured |
|---|---|---|
| unit-stride load stream, one context, 1,000 LDs, TLB hits | at least 0.9 beats per cycle | unit 0.969; cluster 0.746: missed (`target_lsu_load_stream`) |
| unit-stride store stream, one context, 1,000 STs | at least 0.9 W beats per cycle | unit 1.000, pending-entry lifetime 38.1 cycles on average and 54 at most, peak 20 pending stores; cluster 0.952, peak 20 (`target_lsu_store_stream`) |
| strided and indexed access | 32 reads in 32 consecutive cycles at a stride of 32 bytes or more, four elements per access at 2 bytes | 32 reads over 32 cycles (16 over 16 for 32-bit elements) in each case at the unit and the cluster, 8 reads of four elements at a 2-byte stride (`target_lsu_strided`) |
| fair share, four contexts streaming LDs, every 1,024-cycle window | 25% plus or minus 2 | cluster 0.58 points over 413 windows; unit 6.54 points: missed (`target_lsu_share`) |
| isolation, contexts 1 to 3 streaming LDs while context 0 floods | at least 90% of their rate alone | unit 93.6% under indexed loads that miss or fault, 100.0% under strided stores, 91.8% under LDX.W that trap at element 0; cluster 102.0%, 108.6 to 111.2% and 102.0% (`target_lsu_isolation`) |
| element-precise faults | trap element equals the model's lowest faulting slot, no faulting store writes memory | checked at every load beat and check of every test; no mismatch in the passing tests (`lsu_faults_*`, `lsu_random_mix`) |
| ordering | every load matches the model's memory image | checked at every load beat; no mismatch in the passing tests (`lsu_random_mix`, `lsu_hazard_store_load_back_to_back`, `lsu_page_cross_store_load`) |

## Synthesis, gate-level simulation and layout

Synthesis (`make synth`, Yosys and OpenSTA at the ASAP7 slow corner, 2,500 ps, ideal clock, before placement) of the RTL of commit 7642f76, before the write-buffer read-through and the readiness predictions changed `jv_sched`, `jv_rename`, `jv_vmem` and `jv_top`: 370,134 cells and 41 `fakeregfile_64x64` macros (32 in the register file, 4 in the landing RAM, 4 holding the reorder payload and 1 holding the convert queues), worst setup slack +201.5 ps and worst hold slack +47.9 ps. The run takes about 47 minutes, so it is not part of CI.

Cells per unit, each synthesized alone with `syn/run_synth.sh UNIT` from 919bb4c, except `jv_sched` from 7642f76: `jv_sched` 171,960 and 1 macro, `jv_rename` 41,396 and 4 macros, `jv_vmem` 35,570 and 4 macros, `jv_issue` 10,686, `jv_csr` 6,122, `jv_cvt` 3,445, `jv_vrf` 33 and 32 macros, one FMA lane 6,793 (`jv_fma` has sixteen). A unit alone sees the port delays of `syn/jv.sdc` on what are internal wires of the block, so its printed slack (`jv_rename` -347.3 ps, on the path from `iq_uop` to `disp_bus`) is not a timing figure of the block. The submodules below, of 919bb4c, come from `make synth TOP=jv_sched KEEP_HIERARCHY=1` and `make synth TOP=jv_rename KEEP_HIERARCHY=1` on the same RTL, which keep the hierarchy and so count 179,104 and 44,076 cells, a little more than the flattened units. Each figure is the module's own count, without its submodules.

| unit | submodule or structure | cells |
|---|---|---|
| `jv_sched` | four FMA head evaluations (`jv_sched_fma_head` with their read plans) | 55,776 |
| `jv_sched` | convert select (`jv_sched_cvt`) and its queues in one macro (`jv_sched_shared_queue`) | 33,212 and 2,672 |
| `jv_sched` | ready bits, register-file port control and bypass in `jv_sched` itself | 24,686 |
| `jv_sched` | FMA operand crossbar and holding registers (`jv_sched_fma_opnd`) | 19,165 |
| `jv_sched` | convert write buffers (`jv_sched_wbuf`) | 17,114 |
| `jv_sched` | four FMA queues (`jv_sched_queue`) | 14,230 |
| `jv_sched` | FMA arbiter (`jv_sched_fma_arb`) | 9,414 |
| `jv_sched` | FMA issue and read stages (`jv_sched_fma_issue` with its plan), kept turns (`jv_sched_fma_turn`) and the rest of `jv_sched_fma` | 1,747, 651 and 434 |
| `jv_rename` | map tables, their reads for the head ops, physical-register decoders, allocation masks and the completion-event merge, all in `jv_rename` itself | 29,233 |
| `jv_rename` | four reorder buffers (`jv_rename_rob`) with their payload macros | 13,034 |
| `jv_rename` | free list (`jv_rename_free`) | 1,809 |

The FMA heads are the largest structure of `jv_sched` because each plans its op's first read cycle and meets its ports with those of every convert head, so that the grant and the convert pick only select among the results. The three largest structures of `jv_rename` sit in its own module. The reorder-buffer fields read only at commit (tag, destination and the new and old registers) sit in one macro per context behind the RAM wrapper, and the four convert queues, which see one dispatch and one pop per cycle, share one macro.

Gate-level simulation (`make gates`) of the netlist of 7642f76 passes the reset check and `smoke` and `trap_rollback` (netlist testbench built in 754 s). The figures that follow are of the earlier run on the netlist of 919bb4c, in one run of 50 minutes with a peak of 8.2 GB: the reset check, started from X in Icarus with the ASAP7 cell models and with every port of `jv_top` connected and every input driven, leaves reset with every output known and STATUS and ERROR at their reset values (94 s). After a Verilator build of the netlist of 48 minutes, `smoke` (212 cycles) and `trap_rollback` (eight overflow traps of one context rolled back beside a streaming context, 692 cycles) pass on the netlist with no error. The bound checkers probe internal signals that the flattened netlist lacks, so the gate-level testbench runs on its port-level checks alone (`+jv_ports_only`: retire tags and flags, trap records, store data, APB counters). On the RTL built without the bound checkers and run with `+jv_ports_only`, `smoke` and `trap_rollback` pass. For Verilator the cells are first replaced by their Liberty functions in Yosys, because 300,000 instances of the cell models exhausted the memory.

Layout (`make pnr`, the stock OpenROAD flow at 2,500 ps, slow corner WC and fast corner BC, one configuration `syn/pnr/config.mk` and the constraints `syn/jv.sdc` with separate minimum and maximum delays on every port): each unit is laid out alone, `jv_fma` as one of its sixteen identical lanes, and `jv_sched` and `jv_rename` at the reduced size of the layout build (specification, Configuration). The ports of the block itself get 900 ps of input and output delay, with a minimum of 50 ps at the inputs and 0 ps at the outputs. Every net between two units has one budget in `syn/jv.sdc`, the latest and the earliest arrival at the driving unit's port. The driving unit is held to both by its output delay, and every receiving unit assumes both as its input delay with 100 ps of wire added to the latest, so that driver, wire and receiver share the 2,500 ps cycle. Register outputs arrive by 200 ps (150 ps for `flush`), outputs behind a few gates by 400 to 650 ps, and outputs that follow the unit's own inputs (dispatch, operands, grants, completion, register-file ports) by 800 to 1,500 ps. The earliest arrival is 25 ps, below a register's clock-to-output at the fast corner, except on nets that reach a macro, whose hold time is 50 ps: 50 ps at the register file's inputs, 40 ps for the results and the load data that reach it through one gate of the write-port select, 60 ps for `iq_uop` and `disp_bus`, and 150 ps for the register file's read data, which leaves its macros 218 ps after the clock. Six unit outputs that are gated by `rst_n` (`iq_valid`, the valid, flags and overflow outputs of `jv_fma` and the valid output of `jv_cvt`) have a false path from the reset, with its reason in the SDC. The port delays count from the clock at one of the unit's own registers, because the logic on the far side of every port sits on the same clock tree. The ports of `jv_vrf` count from the clock pin of the macro that each one reaches or leaves, because with 32 macros the skew inside the unit's own tree is larger than the macros' hold time, and a single reference made it a hold violation at every port behind a later clock pin (after the clock tree of the run below the macro clock pins are reached from 206 to 324 ps at the fast corner, and the old reference fails 187 write-data pins by up to 24 ps where the new one fails none). `jv_vrf` is not sized by utilization: `syn/pnr/jv_vrf_place.tcl` places its macros in one row per bank, in pairs that face each other across a routing channel on their pin edge (every signal pin of the macro is on one edge), and puts the ports of banks 0 and 1 on the bottom edge and those of banks 2 and 3 on the top, each pair's ports across the end of its own channel. The whole-block synthesis above times these paths end to end. The reset is timed from placement on. `syn/pnr/report.sh` prints one line per unit from the flow's reports and fails on a missing report or a missed unit.

| unit | commit | attempt | cells | macros | utilization | routed | DRC | WC setup / hold (ps) | BC setup / hold (ps) | run time |
|---|---|---|---|---|---|---|---|---|---|---|
| `jv_issue` | 417e221 | 1 | 11,498 | 0 | 53% | yes | 0 | +10.0 / +65.0 | +118.2 / +37.4 | 91 min |
| `jv_rename`, layout build | eb878a1 | 1 | 18,445 | 2 | 51% | yes | 0 | +3.0 / +49.8 | +84.2 / +21.8 | 69 min |
| `jv_fma_lane` | 417e221 | 1 | 7,189 | 0 | 51% | yes | 0 | +215.7 / +13.3 | +475.3 / +17.5 | 40 min |
| `jv_cvt` | 417e221 | 1 | 4,735 | 0 | 58% | yes | 0 | +45.8 / +10.2 | +126.6 / +16.8 | 28 min |
| `jv_csr` | 417e221 | 1 | 6,546 | 0 | 53% | yes | 0 | +41.7 / +56.4 | +127.2 / +38.1 | 49 min |
| `jv_vrf` | 445390b | 3 | 12,539 | 32 | 39%, macros placed by hand | yes | 0 | +73.9 / +43.1 | +122.2 / +19.1 | 25 min |
| `jv_vmem` | 445390b | 1 | 37,065 | 4 | 52% | yes | 0 | +15.9 / +53.1 | +89.7 / +14.6 | 57 min |
| `jv_sched`, layout build | 7642f76 | 4 | 58,111 | 1 | 41% | yes | 0 | +25.7 / +32.5 | +118.9 / +15.5 | 71 min |

The commit of each row is the commit that the layout ran on, and each is in the history of this branch. At that commit the unit's RTL, `syn/jv.sdc`, `syn/pnr/config.mk` and the unit's settings in `syn/pnr/pnr.mk` are those of the run, and `make pnr-UNIT` at that commit repeats it. Since 417e221, `rtl/` changed in the scheduler, in rename, in the memory path and in the wiring and configuration checks of `jv_top`, `syn/jv.sdc` in a comment and in the nets between the scheduler, rename and the memory path, and `syn/pnr/pnr.mk` only in the scheduler's settings, so the RTL and constraints of `jv_issue`, `jv_fma_lane`, `jv_cvt` and `jv_csr` are those of their rows. `jv_vrf` is unchanged since 445390b. The row of `jv_vmem` is of the RTL before the write-buffer read-through (b593e8e) removed its `cvt_pending` input. Its layout of the current RTL was stopped in detailed route after 80 minutes, with 4,708 violations left in its second iteration, to leave the machine's memory to `jv_sched` (see Known issues). The row of `jv_sched` is of 7642f76, before the write-buffer read-through and the readiness predictions. Its layout of the current RTL (8a0f908, four threads) did not finish: the first iteration of its detailed route ended after about 45 minutes with 22,620 violations, where 7642f76 routed with none in 52 minutes in all. Each unit's folder `build/pnr/UNIT` records the commit it ran on and whether `rtl/` differed from it. Run times are the sums of the flow's steps on two cores (three for `jv_vmem`, four for `jv_sched` and `jv_rename`) of a shared machine. The detailed route of `jv_vmem` was stopped once by the machine's out-of-memory killer and started again from the global route, and its run time counts the second run. `jv_vrf` ran with the placement and port references above, its third configuration. Its earlier two attempts placed the macros by the flow: at 25% utilization the global route did not clear the congestion beside the macro pins, and at 12% the hold repair after the clock tree stopped at the flow's buffer limit. `jv_sched` had two attempts on earlier RTL at 52% utilization and a placement density of 0.60, which stalled in detailed route with 7,000 to 11,800 violations in the pin access of M2 and M3, and a third at 40% and 0.45 on the RTL of 3fd5e51, whose detailed route was stopped with 2,040 violations left. The fourth, on the current RTL at 40% and 0.45, routed with no violation in 52 minutes of detailed route at a peak of 18.0 GB with four threads. The macro Liberty has one corner, so the layouts time the macros with it at both corners.

## Checks

| target | what it runs | in CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/jv.f` (top `jv_top`), on `rtl/jv_lsu.f` (each load-store unit and `jv_lsu`) and on `rtl/jv_cluster.f` (top `jv_cluster`); waivers in `rtl/jv_lint.vlt` with their reasons | yes |
| `make elab` | Yosys `read_slang` of the same builds: no latch, combinational loop, undriven or multiply driven net | yes |
| `make test` | arithmetic checks against softfloatpy and ml-dtypes, the reference models' self-tests, unit tests, the top-level test list (`dv/tb/tests.txt`), the load-store unit testbench (`dv/unit/lsu/tests.txt`), the cluster testbench (`dv/cluster/tests.txt`), and `make reduced` | yes |
| `make reduced` | Verilator `-Wall`, slang and Yosys elaboration of the reduced build (`JV_CTX_N=2 JV_PREG_N=96`) and of the layout build (`JV_CTX_N=2 JV_PREG_N=96 JV_LANE_N=4`), the `smoke` test of the reduced build, and twelve illegal configurations, each of which Verilator, slang and Yosys must reject with the name of the rule it breaks and of no other | yes, in `make test` |
| `make format` | every `rtl/*.v` file is in Verible's format, or the files that are not are listed | no |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv` (30 in the vector unit, and 25 so far of the 30 of the load-store unit), each against its test | yes |
| `make coverage` | line and branch coverage of `rtl/` over the top-level tests, toggle coverage of the modules made of continuous assignments, and the cover points of `doc/test_plan.rst` | yes |
| `make formal` | SymbiYosys proofs in `dv/formal/` (depths, assumptions and limits in its README) | yes |
| `make model` | Murphi models of the load-store protocol in `dv/murphi/`, checked with rumur (sizes, decisions and limits in its README) | no |
| `make synth` | whole-block synthesis and timing | no |
| `make gates` | the synthesized netlist from X through reset in Icarus, and the `smoke` and `trap_rollback` tests in Verilator | no |
| `make pnr` | layout of each unit, then `syn/pnr/report.sh` | no |

Coverage (`make coverage`, of the vector unit `jv_top` over its top-level tests, on commit 8a0f908): lines 2,708 of 2,709 (99.9%), branches 894 of 895 (99.8%), all 47 cover points of the test plan in all 204 of their instances, and toggles 28,804 of 28,898 bits (99.6%) of the modules made of continuous assignments, with 151 bits excluded for the reasons given in `dv/cov/toggle_exclusions.txt`. The branch not reached is a write-buffer entry that has waited three cycles as the younger of two (`rtl/jv_sched_wbuf.v`, the aged case of the younger entry's wait count). `jv_lsu` and `jv_cluster` are not yet measured.

## Known issues

Failing tests stay in the suite and are listed in `dv/tb/known_failures.txt` with a pattern of their failing lines and their reason, so a listed run that fails on anything else still fails (test plan, Top-level tests). Failing proofs are listed in `dv/formal/known_failures.txt` with the verdicts that each may end with and its reason. The list below is the complete known-issues list.

- Trap isolation with all four contexts backlogged is missed at 4:2:1:1 for every acknowledge delay h: 0 to +10 cycles with h = 0, -10 to +12 with h = 2, -21 to +22 with h = 16, -37 to +55 with h = 64 (target 4, `target_trap_isolation_backlog_4211`, `trap_isolation_4211_backlog_*`). Context 0 ends its stream first, and the trap run adds idle FMA slot cycles only in context 0's empty kept turns, so an op of another context moves by the kept-turn cycles before it, plus the change in read cycles of the ops granted ahead of it, plus the read cycles of ops that the trap moves ahead of it, less those of ops that it moves behind it. The kept turns come to about (h + 11) x w0 / W = 5.5, 6.5, 13.5 and 37.5 cycles and were measured at 6, 6 to 8, 13 to 16 and 37 to 40 empty cycles. They can exceed the formula because every turn kept during the hold lasts as many cycles as context 0's head op has read cycles, and with seed 3 two turns of four cycles stand for ops of four and two. Ops of the others moved ahead add 0 to 6 cycles, and every later move stays within (h + 11) x w0 / W plus one op period (16 cycles for a weight-1 context), that is 21.5, 22.5, 29.5 and 53.5 cycles, except +55 at h = 64, seed 1. In that run context 0's head op has three read cycles, so the hold leaves the slot empty for three cycles after the trapping op's last read cycle, and 17 two-cycle turns follow the flush, 37 cycles in all. After the rollback, rename places more results of contexts 1 to 3 outside bank r mod 4 (21, 9 and 18 against 13, 0 and 17), and their ops take 617, 609 and 619 read cycles against 609, 600 and 618. For example, context 2's FMAW.VV on v14:v15 renamed 1,595 cycles after the trap record finds bank 2 empty and gets p116 in bank 0, so the next op on v14:v15 reads that accumulator with v20 (p48) from bank 0 half 0 and needs an extra read cycle, which recurs every 16 ops, nine times. The last ops of contexts 2 and 3 are the last FMA ops of both runs, so they commit exactly 37 + 18 = 55 cycles later, with no op moved ahead of them. The 1.5 cycles above 37.5 + 16 are therefore the 18 read cycles of changed register placement, which that sum leaves out, while the kept turns stay 0.5 cycles below 37.5 and no op period is added. Moves earlier have the same causes with the other sign. Context 0's ops take about three read cycles each (905 to 945 for its 300 ops), and a turn kept after the flush stands for one of them with two cycles, so until context 0's stream ends the others gain about a cycle per kept turn. With h = 64 and seed 2, context 2's commit 72 moves by 38 - 58 - 2 - 15 = -37 cycles, that is 38 kept-turn cycles, less the read cycles of context 0's ops 270 to 288 and of one op of context 3, which are ahead of it only in the trap-free run, and less 15 read cycles that changed placement saves the ops ahead of it. No arbitration order changes the sum (specification, Arbitration and isolation). In release 1.0, whose kept turns after the flush ended after 32 cycles at most, the same runs at 4:2:1:1 moved by -19 to +20 cycles with h = 16 and by -76 to +28 with h = 64. With h = 64 the moves later are now larger and those earlier smaller, because context 0 keeps its turns for all h + 3 = 67 cycles until its handler's first FMA op is captured, within the 256 cycles of TURN_LIMIT's reset value. At 1:1:1:1 with all four backlogged, 8 of 12 runs are within 0 to +4; seed 1 with h = 16 moves +6, because context 0's ops have fewer read cycles and its stream ends first, so the wasted time (16 + 11) / 4 = 6.75 cycles falls on the others; seed 2 with h = 16 and seeds 1 and 2 with h = 64 move -70, -168 and -340 cycles, because after the rollback the rename spill rule places the others' results in other banks and their ops need fewer bank-conflict read cycles (2,286 read cycles against 1,940 at h = 64, seed 2), which a per-context spare quota per bank would fix and no arbitration rule can (`trap_isolation_equal_backlog_*`). With TURN_LIMIT at its reset value of 256 cycles, the below-share runs are all within -4 to +4 (they were +5 and +6 with the former fixed 32-cycle limit).
- Trap isolation of a dependent chain is missed with two contexts active in nine of the sixteen chain runs (`trap_isolation_*_chain_*`, `trap_isolation_*_stream_*`): context 1's commits move by up to -16 and +9 cycles (target 4). The cause is register placement. Both contexts hold their register share, banks 0 and 2 run out under the chain, rename spills context 1's results into the lowest bank with a free register, and after the rollback those spills fall on other ops, which then take more or fewer read cycles (specification, Arbitration and isolation). In all sixteen runs every change in the select cycle of one of context 1's FMA ops against the trap-free run equals the change in the read cycles of its previous FMA op. The waits behind an op of context 0 granted before context 1 turned ready, 7 to 28 per trap-free run before, no longer occur, because grants are withheld for readiness predicted up to five cycles ahead, and convert results no longer move with their drains (the pairs runs pass). `trap_isolation_4211_chain_ack0` and `trap_isolation_4211_chain_ack16` passed before those two changes and fail with them (0 to +9 and -5 to +2), by the same placement cause on a different schedule. A placement by each context's own per-bank allowance, built on a branch and not in this tree, moved all twenty chain, stream and pairs runs by 0 cycles when combined with both changes.
- The exemption from withheld grants of an oldest entry whose context is a whole step ahead (design review, row 62) was reviewed after its RTL was built, and two faults were found by working cases through it and are not fixed (rows 63 and 64): a dependent stream's op that is withheld in the cycle before it becomes its context's oldest entry is granted in the next cycle and can delay a predicted context by up to five cycles, one more than without predictions, and with a trap-enabled op ahead of it the same case moves another context's commits by five cycles against the trap-free run. No test reaches the second case, because with every register in its home bank an op has at most five read cycles (`trap_isolation_*_dependent_ack16` pass with 0 to +4).
- Register placement by each context's own per-bank allowance was built and reviewed on a branch, the third placement rule measured: rename counts each context's registers per bank, mapped or pending, and places a result only in a bank where the context is below an allowance worked out from the bank's spare rows and the weights of the active contexts. Together with the write-buffer read-through and the readiness predictions it moved all twenty chain, stream and pairs isolation runs by 0 cycles. It is not in this tree, because 142 runs of the top-level list that pass here failed with it. The per-bank floors give a lone context 24 registers instead of 26 and leave the free list with registers at unequal weights, while the register-census and `corner_rollback_full` runs fill each context to the share rule's limit and time out. Mapped registers that stay in other banks from a time with fewer active contexts keep a context above its allowance, so the others fall back and `trap_isolation_equal_backlog_ack2` seeds 1 and 2 moved by +60 and +72 cycles. `share_early_beats/1` added 10 cycles against the flooding bound of 8, four runs exceeded the trap-latency bound with 21 to 27 cycles, and `utilization_convert_one_bank` fell from 100.0% to 91.6%.
- Rename still places a result in bank r mod 4 while that bank has a free register, and otherwise in the lowest bank that has one, not by each context's own per-bank allowance, so `placement_own_banks/1` fails: context 0's bank-0 chain beside context 1 at 1:1:1:1 puts its fourth and fifth pending bank-0 results in bank 0 past their allowance of 11, where the allowance rule gives bank 2, and after context 1's rollback its take 60 lands in bank 1 instead of bank 0. The testbench's placement model holds every top-level run to the bank rule and prints the takes outside the allowance rule's banks, and `+placement_rule=allowance` (`TB_PLACEMENT_RULE=allowance`) makes those fail (test plan, Top-level tests).
- At 15:1:1:1 a trap moves other contexts' commits by -25 to +12 cycles (`isolation_15111`). The specification measures the isolation target at equal and 4:2:1:1 weights only.
- The trap-latency bound of 20 cycles cannot be guaranteed for bank-conflicting ops of a weight-1 context at 4:2:1:1, the case the specification exempts. In a stream the latency equals the gap between two selects, and the share target keeps that gap above 20 cycles on average for an op with three read cycles (specification, Trap latency). No test fails on it: with one conflict per op the worst is 19 cycles (`trap_latency_weight1`).
- The trap-latency bound is missed in `random_mix/254` at 4:2:1:1 by one trap of 21 cycles (context 1, tag 65). Its op with five read cycles is its context's oldest entry but is held off its banks, by a convert claim or an aged memory request, in the two cycles in which context 0's op with six read cycles takes the slot, a case that the specification leaves out (Trap latency).
- The trap-latency bound of 20 cycles is not met in two cases that the specification leaves out (Trap latency and Convert ops), both found by working the read-port rule through by hand. An urgent convert op of another context whose banks meet an FMA op's banks holds that op until it is urgent, and its groups may then take the op's first ports in two cycles, in each of which another op may take the free slot for up to six read cycles, so the op is selected by a wait of 24 - k for k read cycles and recorded up to 32 cycles after it became oldest. A CVT.N that traps is recorded by O + 13 + 6u + 2v, where u counts urgent FMA ops of other contexts on its source ports and v other urgent convert ops, which passes 20 when 6u + 2v is more than 7. No directed test reaches the FMA case.
- The convert-latency bound of two cycles is checked strictly in the utilization runs. In the other tests a convert group that waits for an older convert of its context, for a busy unit or read port, or for a full write buffer is counted as late but not failed, because converts of one context issue in order. Such waits reach 61 cycles in the random mixes (`random_mix/11`) and 755 in the stress tests (`stress_backpressure/12`).
- `make synth` and `make gates` have not been run on the current RTL, so the synthesis and gate-level figures above are of 7642f76, and the timing of the write-buffer read-through and of the readiness predictions is unmeasured except in the layout of `jv_rename`. The whole-block synthesis of the current RTL was started beside the layout of `jv_sched` and stopped when the machine ran short of memory. The layouts of `jv_sched` and `jv_vmem` on the current RTL did not complete (see Layout), so their rows are of earlier RTL.
- The gate-level netlist runs only the `smoke` and `trap_rollback` tests, and only with the testbench's port-level checks.
- The rename ownership proof is bounded at depth 7. The chain invariants that its induction would need are proved by BMC at depth 5 at the reduced size only, and no induction closed within 30 minutes. The load-beat proof is unbounded with three contexts active, and with all four its induction was undecided after 29 minutes. The progress bound of an FMA op that is not its context's oldest entry is proved unbounded at 1:1:1:1 and 4:2:1:1 only, with a closed bound that grows by 144 cycles with every trap or hold start of another context and by 1,008 to 3,024 more with every trap, depending on that context's weight.
- Line and branch coverage has no points on continuous assignments, so the modules made of them (`jv_top`, `jv_vrf`, `jv_ram_1r1w`, `jv_fma_unpack`, `jv_vmem`) are measured by toggle coverage, which has no target. The unused upper bits of the reorder-payload and convert-queue macros' read data only fall once from their power-up value and are listed as untoggled. APB read-data bits 21, 23 and 29 are excluded from toggle coverage and covered by the unbounded counter proof `jv_csr/counters` instead. Expression coverage is not measured.
- Four of the 30 mutants survive the tests: two are proved equivalent by SymbiYosys miters (`dv/mutants/equivalent.tsv`), and two, both reset values of registers that are only read behind a valid bit, are waived in `dv/mutants/waivers.tsv` with their reasons. Mutant 3, which sets the FMA unit's overflow lane of a cycle without a group to all ones, became equivalent when the unit's flags were made zero in such cycles, and its miter proves it at four lanes.
- Two of the 25 load-store mutants drawn so far survive their unit tests, and both are proved equivalent by SymbiYosys miters with k-induction (`dv/mutants/equivalent.tsv`, `dv/mutants/equiv/run.sh 38` and `46`). Mutant 38 sets the default of the request decode to ones, which every field of the request then overwrites, and its miter closes at depth 4 at full size. Mutant 46 sets the reset value of the TLB's drop bits to ones, which are read only while a slot walks and are written when the walk starts. Its miter closes at depth 2 with all four contexts and eight walk slots but four TLB entries, because at 32 entries the induction step was still undecided when the script's 15-minute limit stopped it. The other 23 are killed (`dv/mutants/run.sh jv_lsu_req jv_lsu_tlb jv_lsu_load jv_lsu_csr`). The five rows of access generation and the store unit are not drawn yet.
- Four cluster runs fail, each listed in `dv/cluster/known_failures.txt`. `lsu_walk_reorder/1` does not drain: at its 400,000-cycle limit context 0 still owes two loads' beats and two store checks after 1,885 walks under invalidations every 37 cycles, which is a hang not yet traced to its side. `lsu_trap_mid_index_packet` seeds 1 and 2 pass every check but never place a trap in the middle of an index packet, so their stimulus does not reach the case of design-review row L5 at the cluster (the vector unit's `lsu_index_trap` and the unit bench's `lsu_trap_mid_index_packet` do). `target_lsu_load_stream/1` reaches 0.746 load beats per cycle at the cluster against 0.9: the beats of every 16 LDs come back to back and then the stream idles for 12 cycles, and 16 is both the vector unit's reorder window per context and the load RAM's op count per context; not yet traced further.
- The cluster testbench found a fault of the vector unit's store-check queue, whose storage held 20 entries per context while its pointers wrap at 32, so contexts 2 and 3 read undefined fault marks and trapped on clean checks. It is fixed (`rtl/jv_vmem_check.v`), and no vector-unit test had caught it.
- The load-store fair-share target is missed at the unit: 6.54 points against 2 (`target_lsu_share`). Every context keeps 16 load ops in flight and the read-data channel carries one beat per cycle, so the memory's choice among IDs with data ready sets the shares. Nothing in access generation limits a context's reads in flight to its share.
- `jv_lsu` has no coverage measurement, no synthesis or layout run, and no formal proof of its access generation or store unit (no write of a cancelled or faulting store, store order, nothing lost on the check, index and store streams). The request queue, TLB and load unit have proofs (`dv/formal`), and every unit has its bound checker. Five of the 30 load-store mutant rows are still to be drawn, for access generation and the store unit.
- Timing at 400 MHz of the load-store unit's same-cycle paths (the hazard compare over 80 pending entries, the oldest-store search for incoming store data, the pick through the address adders) has not been checked.
- An indexed op's packet starts only when every older entry of its context is done, because the memory path has no view of the scheduler's ready bits, so back-to-back LDX or STX of one context are spaced by the load-store unit's round trip of the op ahead. Strided ops and unit-stride ops are not affected.
- The formal harness of the store path ties every store check clean and presents no index read, so the proofs of `jv_vmem_store` cover the store rule without the check gating and without index reads, which are checked in simulation only.
- A trapping context whose handler never returns, or returns later than its TURN_LIMIT, keeps empty turns for TURN_LIMIT cycles after its flush (256 from reset), and those are lost lane time of its own share.
