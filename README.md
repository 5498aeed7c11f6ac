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
- Deficit-weighted round robin for the FMA, a register allocation rule that keeps every context's reserve.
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

Verilator 5.052, slang, Yosys 0.69 with `read_slang`, python3 with softfloatpy and ml-dtypes.

```
make lint    # Verilator -Wall and slang on the shipped file list
make elab    # Yosys: no latch, combinational loop, undriven or multiply driven net
make test    # unit, arithmetic and top-level tests; closing line "N passed, N failed"
make synth   # Yosys and OpenSTA at the ASAP7 slow corner, 400 MHz
```

CI runs `.ci/run`, which installs the packages and runs `make lint`, `make elab` and `make test`.

## Measured results

To be filled from the runs named here.

## Known issues

To be filled.
