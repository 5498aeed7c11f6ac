# Joinville-VPU

Joinville-VPU is a vector floating-point unit shared by four scalar cores of a language-model inference chip. It has sixteen fused bf16 x bf16 + fp32 multiply-add lanes, a chained fp32-to-bf16 narrowing convert, and 512-bit vector registers renamed over a 160-entry physical register file. Overflow traps are precise per context, and four contexts share the unit by weighted fair arbitration. It is written in Verilog-2005 for ASAP7 at 400 MHz.

```
 core 0..3 --issue--> jv_issue --> jv_rename --dispatch--> jv_sched --select--> jv_vrf --operands--> jv_fma (16 lanes, 5 stages)
   ^  (wr_en/afull)   8-entry     maps, ROBs,              unit queues,         4 banks x           +-> jv_cvt (2 stages)
   |                  queues      free list, commit        ready bits,          2 halves            +-> jv_vmem store --> m_axis_store
   +--trap / retire-- jv_rename <-- group done + flags <-- writeback <--------- 1R1W macros <------- jv_vmem load  <-- s_axis_load
 APB4 --> jv_csr (weights, trap enables, rounding mode, flags, trap records, counters)
```

## Features

- Widening FMA (vector-vector and vector-scalar), fp32 FMA, narrowing and widening converts, move, load and store, in all five IEEE rounding modes with subnormals.
- 32 architectural registers per context renamed over 160 physical registers, 16-entry reorder buffer per context, commit-time flag merge.
- Element-group chaining from the FMA into the convert.
- Precise overflow, illegal-op and load-fault traps with one-cycle rollback of the trapping context only.
- Weighted FMA arbitration by start-time fair queuing with a reserved-rate deficit counter per context, and a register allocation rule that keeps every context's reserve.
- An early overflow mark from the FMA lanes' first stage, which stops a trap-enabled context's younger FMA selects until the marked group writes back, and readiness notices from every register-file write.
- AXI4-Stream load and store paths, APB4 register block (`sw/jv_regs.h`).

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, `jv.f` file list, shared definitions in `jv_defs.vh` |
| `doc/` | specification: `architecture.rst`, `interface.rst` (ports, contracts, registers), `units.rst`, `design_review.rst` |
| `dv/` | reference model, arithmetic checks, unit and top-level testbenches, bound checkers, mutants |
| `syn/` | synthesis, timing and elaboration scripts |
| `sw/` | C register header |

## Build and test

Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys, python3 with softfloatpy and ml-dtypes, and for `make synth` OpenSTA, Icarus Verilog and the ASAP7 platform of the OpenROAD flow in `$FLOW_HOME`.

```
make test    # closing line "N passed, N failed"
```

CI runs `.ci/run`, which installs the packages it uses and runs `make lint`, `make elab`, `make test`, `make mutants`, `make coverage` and `make formal` (see Checks below).

## Measured results

Every figure below was measured by `make test` (the top-level test named in brackets) unless another target is named.

| target | requirement | measured |
|---|---|---|
| FMA lanes busy, one context, 1,000 FMAW.VV/CVT.N pairs, bank rule | at least 90% | 100.0%, peak reorder occupancy 15, peak registers 23 (`target_utilization`) |
| same with colliding bank placement | reported | 50.0% (`target_utilization_collide`): every group needs a second read cycle |
| convert select after its producer's writeback | at most 2 cycles | worst 1 (`target_utilization`), checked in every test |
| FMA share, 1:1:1:1, every 1,024-cycle window | 25% plus or minus 2 | 25.00% for each context (`target_share_equal`) |
| FMA share, 4:2:1:1 | 50/25/12.5/12.5 plus or minus 2 | 49.82-50.18 / 24.82-25.09 / 12.29-12.55 / 12.29-12.55% (`target_share_4211`) |
| weight change 1:1:1:1 to 4:2:1:1 under load | new shares plus or minus 2 | 49.70-50.30 / 24.80-25.20 / 12.31-12.65 / 12.30-12.65% (`weight_change`) |
| trap isolation, contexts 1 to 3 below share | at most 4 cycles | -1 to 0 at 1:1:1:1, 0 to 0 at 4:2:1:1 (`target_trap_isolation_equal`, `target_trap_isolation_4211`) |
| trap isolation, all four backlogged | at most 4 cycles | 0 at 1:1:1:1, 0 to +10 at 4:2:1:1: missed (`target_trap_isolation_backlog`) |
| trap isolation at 15:1:1:1 | reported | -25 to +12 (`isolation_15111`) |
| trap record after the entry becomes oldest | at most 20 cycles | worst 20 with seed 1 and one bank conflict per op (`target_trap_latency`, `trap_latency_weight1`); 23 with seed 16: missed (`target_trap_latency/16`) |
| flooding bound (specification, Arbitration and isolation) | at most 8 cycles added | worst +6 (`flooding`); under a move flood on shared banks worst 16 cycles write to retire against 12 alone (`cov_convert_flood`) |
| load stream, one context back to back | one beat per cycle | 1.000 (`stream_throughput_load`) |
| store stream, one context back to back | one beat per cycle | 1.000 (`stream_throughput_store`) |

Synthesis (`make synth`, Yosys and OpenSTA at the ASAP7 slow corner, 2,500 ps, ideal clock, before placement): 297,318 cells and 36 macros (32 register-file and 4 landing-RAM `fakeregfile_64x64`), worst setup slack +237 ps, worst hold slack +47.9 ps, and the netlist leaves reset with every control output known when started from X in Icarus. Cells per unit, each synthesized alone with `syn/run_synth.sh UNIT`: `jv_fma` 105,273 (one lane 6,896), `jv_sched` 102,596, `jv_rename` 61,356, `jv_vmem` 20,984, `jv_issue` 10,272, `jv_csr` 5,820, `jv_cvt` 3,445, `jv_vrf` 33. The run takes about 30 minutes, so it is not part of CI. These figures are from the RTL before the later changes to the FMA arbitration in `jv_sched` (fair queuing with kept turns, the convert-flood fix, and the early overflow mark with readiness notices from every write). `jv_sched` synthesized alone with all of them has 109,102 cells and positive register-to-register slack (+209.9 ps); its paths from input ports, timed with the 900 ps input delay of a unit synthesized alone, show -581.7 ps (from `flush`, a register output of rename in the whole block). The whole block has not been synthesized again.

## Checks

| target | what it runs | in CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/jv.f`; waivers in `rtl/jv_lint.vlt` with their reasons | yes |
| `make elab` | Yosys `read_slang`: no latch, combinational loop, undriven or multiply driven net | yes |
| `make test` | arithmetic checks against softfloatpy and ml-dtypes, unit tests, the top-level test list (`dv/tb/tests.txt`) | yes |
| `make mutants` | the 30 deliberate one-line faults of `dv/mutants/mutants.tsv`, each against its test | yes |
| `make coverage` | line and branch coverage of `rtl/` over the top-level tests, and the cover points of `doc/test_plan.rst` | yes |
| `make formal` | SymbiYosys proofs in `dv/formal/` (depths and assumptions in its README) | yes |
| `make synth` | whole-block synthesis and timing, gate-level reset check | no |

## Known issues

Failing tests stay in the suite and are listed with their reason in `dv/tb/known_failures.txt`, which the test runner reads. The list below is the complete known-issues list.

- Trap isolation with all four contexts backlogged at 4:2:1:1 is missed: the others' commits move by +6 cycles, and one op of each by up to +10 (target 4), after context 0's stream ends (`target_trap_isolation_backlog`). The op that slips past the overflow mark and the kept turns after the flush are lost lane time, and the specification (Arbitration and isolation) shows that no arbitration order changes that sum. With a handler that acknowledges 16 or 64 cycles after the record, the isolation tests, run at those delays, also miss the target below share at 4:2:1:1 (-8 to +6 and -40 to +2) and, at 64 cycles, at 1:1:1:1 (-2 to +5, backlogged -10 to 0), because the kept turns after the flush grow with the delay and end after 32 cycles.
- At 15:1:1:1 a trap moves other contexts' commits by -25 to +12 cycles (`isolation_15111`). The specification measures the isolation target at equal and 4:2:1:1 weights only.
- The trap-latency bound of 20 cycles is not met for bank-conflicting ops of a weight-1 context at 4:2:1:1 (specification, Trap latency). In a stream the latency equals the gap between two selects, which the share target keeps above 20 cycles on average, and with conflicts in every context an op can wait behind urgent ops of two other contexts: 23 cycles with seed 16 (`target_trap_latency/16`), at most 20 with seeds 1 to 8.
- The convert-latency monitor of the testbench can report a late convert falsely when a convert select is squashed by a flush before it enters the unit; this was seen with extra seeds of `random_mix` on earlier versions of the scheduler, and those seeds (17, 29, 54, 58) pass with the current one.
- No layout has been run, and there is no `make pnr` target yet. The timing above is before placement with an ideal clock. The gate-level netlist has passed only the reset check, not a top-level test. `jv_sched` and `jv_rename` are over 40,000 cells alone, so the release layout must run them at reduced size, which needs the field positions in `rtl/jv_defs.vh` derived from the context and register counts.
- The rename ownership proof is bounded at depth 7 and the load-beat proof at depth 12; the store side, the FMA arbiter's progress and the trap-latency bound are not proved.
- The scheduler's aged-request proof (`jv_sched/aged`) does not complete since the early overflow mark, the kept turns of a held context and the convert rules for a near-urgent op were added: its base case and induction at depth 18 grew past 10 GB of solver memory, with the mark free and with it held low, and were stopped. `jv_sched/reach` passes.
- Verilator's coverage has no points on continuous assignments, so assign-only logic (`jv_vrf`, `jv_top`, `jv_ram_1r1w`, `jv_fma_unpack`, `jv_vmem`) is not measured, and neither is toggle or expression coverage.
- Three of the 30 mutants survive the tests: one is proved equivalent by a SymbiYosys miter (`dv/mutants/equivalent.tsv`), and two, both reset values of registers that are only read behind a valid bit, are waived in `dv/mutants/waivers.tsv` with their reasons.
- A flush can leave up to three dead entries in the memory path's write-request buffer, which then cost other contexts up to three load-write cycles.
- A kept turn of a trapping context whose handler never returns wastes up to 32 cycles of that context's share.
