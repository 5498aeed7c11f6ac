# Formal proofs

Each unit proof is a harness module (`jv_<unit>_formal.sv`) that instantiates the unit, drives its inputs freely under the environment assumptions below, and states the properties as immediate assumptions and one-expression `assert property` checks, the form Yosys reads through `read_slang`. The same properties are written as concurrent SVA in the unit checkers and in `dv/checkers/jv_formal_twins.sv`, which the top-level testbench compiles. `run.sh` starts every task of every `.sby` file in parallel under `build/formal/` and prints one verdict per task. A task passes only on a PASS verdict, so a counterexample, an undecided induction, a time-out or a tool error fails it. `make formal` runs it.

Ordering and ownership are checked by following one item that the solver picks: an op, a queue entry, a load or a physical register. An item kept in a stored symbolic input is universally quantified, so a pass covers every item.

| task | property | method | twin |
|---|---|---|---|
| `jv_issue/order` | per-context queue order, nothing lost or duplicated, decoded op word, accept, discard and drop outcomes, almost-full decode, load numbering | k-induction at depth 4, unbounded | `jv_issue_twin` |
| `jv_issue/contract` | no op dropped when the core keeps the almost-full contract | k-induction at depth 4, unbounded | `a_overflow_broken` in `jv_issue_chk` |
| `jv_sched_queue/depth8`, `depth4` | unit-queue order, nothing lost or duplicated, count, room and head valid, at depths 8 and 4 with an 8-bit entry | k-induction at depth 4, unbounded | `jv_sched_queue_twin` |
| `jv_vmem_load/pointers` | landing and load-queue bounds, no landing write when full, no read when empty, request-buffer room and packing, `ld_wr_aged` exactly after eight waiting cycles | k-induction at depth 4, unbounded | `jv_vmem_chk`, `jv_vmem_land_twin` |
| `jv_vmem_load/beats` | per context, every live beat written once, in dispatch order, half 0 before half 1, with its own data and fault lane, and dead and squashed beats never written | BMC at depth 12 (the reset cycle and 11 more), contexts 0 and 1 | `jv_vmem_load_twin` |
| `jv_rename/own` | every physical register exactly one of free, committed-mapped or pending | BMC at depth 7 (the reset cycle and 6 more) | `a_partition` in `jv_rename_chk` |
| `jv_rename/counters` | free count and per-context held counts equal the vectors they count | BMC at depth 6 (the reset cycle and 5 more) | `a_free_count`, `a_held` in `jv_rename_chk` |
| `jv_rename/hold` | a trap record stays on the port, unchanged, until its acknowledge, and the trapped context renames and retires nothing meanwhile | k-induction at depth 3, unbounded | `a_trap_hold` in `jv_rename_chk`, `jv_rename_trap_twin` |
| `jv_sched/aged` | an aged load write or store read is granted within 16 cycles, with the real FMA and convert pipelines attached | k-induction at depth 18, unbounded | `a_ld_aged_served`, `a_st_aged_served` in `jv_sched_chk` |

The `reach` and `reach_contract` tasks are cover runs that show the assumptions leave the interesting states reachable: a full queue turning over, a tracked item with seven ahead of it, discards in the acknowledge cycle, overflow without the contract, a dead beat dropped ahead of a live one, a flushed beat in the request buffer, an aged load write granted, an aged request granted after two cycles of waiting in the scheduler, and a commit beside a rename and a rollback beside a retire.

## Environment

- Every harness starts in reset. Reset of the block resets the cores and the load-store unit.
- Issue: rename raises `trap_valid` with `flush`, holds it until the acknowledge cycle and drops it after. The CSR rounding mode is never reserved. The contract task adds the core contract: at most three writes from the first almost-full cycle.
- Unit queue: a push only with `room`.
- Load path: load numbers come from issue in write order. A note is not live in its context's flush cycle. At most 31 loads of a context are owed. A beat is sent only for an LD written in an earlier cycle, in load order, and is held with its payload until taken. Rename dispatches the live loads of a context in order, only with `ld_room` and never in the flush cycle. The grant is free.
- Beat data is a label (dead bit, beat, live index) repeated in every byte, and pd0 and the reorder index of a dispatched LD are its context and live index. The load path never looks at either, so the labels lose no behaviour and make every misplaced beat visible.
- Rename: issue never presents an odd pair base on a legal op, and weights are never 0. Head ops, rooms, completion events, `cvt_pending` and acknowledges are otherwise free every cycle.
- Scheduler: the real FMA and convert pipelines are attached. Rename dispatches only into a queue with room and never in the flush cycle, and a context does not flush in two cycles running. A memory request is held with its register and half until granted, and may be withdrawn only by a flush. The aged bits may rise at any time while their request waits and stay high until the grant. The early overflow mark is a free input.

## Limits

The rename and load-beat proofs are bounded. Induction on the rename partition needs the reorder-buffer chain and the free-list counting as invariants, and the load-beat proof needs the position of every beat in flight, and neither was closed. Six cycles after reset cover renames, completions, commits, the reuse of a freed register and traps with rollback in several contexts at once, but not a full reorder buffer or an empty free list. Eleven cycles cover three loads of a context with a dead one between them, interleaving with a second context and a flush, but not a full landing area, which the unbounded pointer task covers instead.
