# Protocol models of the load-store unit

Two Murphi models check the ordering, position and cancel rules of jv_lsu against the vector unit, memory and the page-table walker before the RTL of jv_lsu_store and jv_lsu_agen is written. They are checked with rumur. `make model` runs them outside CI: `run.sh` sets the constants of each run, generates the verifier with `rumur --threads 2`, compiles it with `gcc -O2 -mcx16` and runs it with a 300-second limit under `build/murphi/`. A run passes only when the verifier exits cleanly and reports no error. An error, a build failure or a time-out fails it, and the target fails with it.

## Message model

`jv_lsu_msg.m` models each block as a process that exchanges messages with the others over bounded channels, one message deep. A rule fires whenever its process can act, so every interleaving of the processes is explored. A message that arrives when its receiver expects none, or out of its position, is an error.

| process | state and rules |
|---|---|
| core | writes up to `OPS` memory ops (LD, ST, LDX, STX, each to one of two addresses) to both blocks in one step; acknowledges a trap |
| vector unit, per context | op taken, dropped (at any time) or discarded (in the trap window); index packets in program order with a credit counter, two beats or one void beat, started only with credit for the whole packet and then always completed, the beats of the two contexts interleaving on the stream; store data only after a clean check and behind stores that have sent theirs; retire in order with `retire_store`; memory-fault trap of the oldest op, which squashes the context, turns unread index packets void and raises `trap_valid`; checks and load beats taken at their positions and dropped there for dead ops |
| jv_lsu, per context | request entries with their mark; index beats into rows with the length and void checks; access generation in program order; load hazard wait on the ranges of pending stores; at a trap every op held becomes dead but a store with its retire pulse; load beats and store checks in program order; pending stores with range, retire mark, data and cancel; store data matched to the oldest live store without data; in-order write with a lookup on the write port |
| walker | one walk per context and lookup port, tagged with both; any outstanding walk is answered next, so responses of the two ports and of the two contexts return in any order; an access-port walk answers with read and write permission, read permission only or no mapping |
| memory | one image per context; a read samples memory when it is issued; a write updates memory and returns its response |

## Pipeline model

`jv_lsu_pipe.m` models jv_lsu's access generation and store path cycle by cycle for one context. One rule is the clock edge: it reads the state at the start of the cycle and writes the state at its end, so a table written by one stage is seen by another stage one cycle later. Between clock edges the core, the vector unit, the walker and memory act as in the message model and leave their outputs in input registers that the next clock edge samples. Each clock edge also chooses whether the other context asks for the pick and whether a mapped page still hits in the TLB.

| step | cycle |
|---|---|
| pick: the oldest op of the context that can proceed, round robin against the other context; a store's first pick reserves a pending entry and a load's the rows of one load, dead ops included | t |
| stage 1: TLB lookup | t+1 |
| stage 2: lookup result; a miss starts a walk and a load that meets a range waits, and either sends the access in stage 1 back to the queue; a store writes its range | t+2 |
| stage 3: read address issued (memory sampled), or the check sent and the pending entry written; index rows freed and credit returned | t+3 |
| write path: the oldest retired store with data looks up on the write port (two cycles); a miss starts a walk and sends the younger store in the first stage back | |
| AW and W: data rows freed; the range is kept until the write response | |
| one load beat per cycle to the vector unit, in program order | |

`trap_valid` is sampled by the clock edge after the vector unit raises it, and the ops written up to then are dead two cycles later. Tables in the model: the request entries, index rows and credit, pending stores with their ranges, retire and data marks, the load-RAM reservation, the two walk slots and the TLB state (as the hit input). The only stalls are the architecture's: a context is skipped at the pick while it waits for a walk, an index packet, a store range or a reservation. There is no bypass.

## Runs

| run | constants | states | time |
|---|---|---|---|
| `msg_one` | context 0 with 3 ops of any kind, context 1 idle | 192,905 | 8 s |
| `msg_two` | context 0 with 2 ops of any kind, context 1 with one LDX | 160,854 | 7 s |
| `pipe` | 3 ops, 2 index rows, 2 pending stores, load rows for 2 loads | 3,427,457 | 147 s |

The figures are from `make model` on a shared machine under load, each verifier with two threads, and the time is the verifier's alone (generating and compiling each verifier takes about 40 seconds more). Context 0 with three ops beside context 1's LDX gave more than nine million states and did not finish within five minutes, so the message model runs as two cut-down configurations.

## What is checked

| property | check |
|---|---|
| ownership | an index row belongs to one waiting LDX or STX, and an op frees exactly the rows of its packet; credits, rows in use and beats in flight add up to the row count; a range is held only by a live pending store; `retire_store` marks the store that the vector unit retired; store data fills the store that sent it; a walk response serves the access that asked for it; no second walk per context and port |
| data | every load that retires returns the value of the youngest older store of its context or memory's initial value; a store that writes has retired and writes its own data; a store that sent data is never squashed or cancelled; a live op is never answered as dead |
| order | stores of one context write memory in program order; load beats, checks and index packets arrive at the position the receiver expects, with void and TLAST as the packet length requires |
| deadlock | message model: rumur's stuck detection, with a rule that keeps the state only once every op is answered and every channel is empty (the model has no cycles otherwise); pipeline model: a clock edge that changes nothing while no outside process can act is an error unless every op is answered |

## Left out

- Context 0 with three ops and context 1 together (see Runs). Context 1 writes only one LDX, which meets context 0 on the index stream and at the walker. The pipeline model has one context in full, and the other only takes the pick.
- Each op is one access to one 32-byte block at one of two addresses, and a store's range is that address. Page-crossing unit-stride stores with two ranges, several accesses per op, the lowest faulting element and byte strobes are not modelled.
- The two contexts have disjoint physical memory, so there are no loads of another context's stores, whose order is free.
- The message model carries the two beats of a load as one message. Store data is one beat per store in both models.
- Index packets are two beats long (`.W`). Four-beat packets (`.H`) are not modelled.
- In the pipeline model an op is dead from the start only when it is written in the trap window. Drops at the vector unit's full queue are checked by the message model only.
- The reservation sizes are cut down (2 index rows, 2 pending stores, load rows for 2 loads). The read-address queue is not modelled.
- TLB capacity, replacement and invalidation are not modelled. In the message model every lookup walks. The write-port lookup always finds the mapping the check found, because software drains stores before it changes a mapping, so the store write error is not modelled. In the pipeline model both lookup ports hit or miss together in a cycle.
- Read and write error responses, request-queue overflow, illegal ops and reset are not modelled.
- The message model reads memory in the step that issues the read, and writes it in the step that issues the write. An earlier read is the harder case for the hazard wait, because no younger store of the context can write before the load retires. The pipeline model keeps the read data and the write response apart from their requests.
- The vector unit's rename, issue queue and landing RAM are not modelled, and it takes every check and beat in the cycle it is sent.

## Decisions

The architecture left these rules open when the models were written, and the models use them. The load-store specification, written alongside, now states every one of them.

1. The index register of an LDX or STX is read in program order, when its packet starts. A packet that has started is completed even if the op is squashed.
2. A void beat takes one credit and one index row, like any index beat, and its row is freed when access generation takes the op.
3. A taken LDX or STX may get a void packet, because the vector unit squashed it before its packet started. jv_lsu answers it as a dead op. A real packet for a dropped or discarded op is an index-protocol error.
4. The index rows of an op are freed when its access leaves access generation (read address issued, or check and pending entry written), not at the pick, because a walk or a range can send the access back to be picked again.
5. A dead op (dropped, discarded, void packet or cancelled) still takes a pick and passes through the pipe without a lookup, so its answer keeps its position. It reserves like a live op. Its check has no fault bit and its beats have no data and no fault bit.
6. A store whose check has a fault bit keeps no range, because it never writes, so younger loads do not wait for it.
7. The vector unit sends a store's data only when its check is clean and every older live op of its context is a store that has sent its data.
8. `trap_valid` makes dead every op written before it rose, all but stores that have had their retire pulse, two cycles later. A dead load picks no new access. The core may acknowledge in the first cycle of the trap record, and an op written after the acknowledge is live (see counterexample 3).
9. A miss or a range hit at the lookup result sends the access back to the queue, together with the access of the same context in stage 1 and that context's pick in the same cycle, so the op's accesses are picked again in order. The write path does the same for a write-port miss.
10. A store's range is written in its lookup-result cycle, one cycle before its check and pending entry (see counterexample 1).
11. Pending entries and load rows are reserved at the pick and stay reserved when the access is sent back.

## Counterexamples

The first two were found by runs of the pipeline model while it was written. The third was found by a run with the cancel applied to every op held two cycles after the rise of `trap_valid`, as the specification first had it. Each became a fix of the rule in the model, and the tests are planned for the unit testbench.

| # | scenario | fix | test |
|---|---|---|---|
| 1 | ST to address A, then LD to A picked in the next cycle. The store's range was written with its check in stage 3, in the same cycle as the load's range compare in stage 2, so the load found no range, read memory before the store wrote it and retired with the old value. | The store writes its range at its lookup result (stage 2), so the next access sees it in its own stage 2 (decision 10). | `lsu_hazard_store_load_back_to_back` |
| 2 | The cancel of a trap takes effect in the cycle an ST (squashed in the vector unit) sends its check from stage 3. The cancel marked the pending list before the entry was written, so the entry stayed in the list, was never freed and kept its reservation, and the op was never finished. With the pending list full the context could pick no store again. | A store whose check leaves in the cycle its trap takes effect is cancelled and its entry freed at once, and a store in stage 2 then writes no range. | `lsu_trap_in_store_check_cycle` |
| 3 | ST faults, `trap_valid` rises and the core acknowledges in the same cycle, then writes an LDX in the next cycle. With the cancel applied to every op held two cycles after the rise, it also killed the new LDX, which the vector unit had taken as live, so the vector unit took the dead beats as the load's data. A new ST is cancelled in the same way and never writes. | The cancel covers only the ops written before `trap_valid` rose. The model records the context's request position at the rise and applies the cancel two cycles later up to that position (decision 8). | `lsu_trap_ack_early_then_op` |

With its fix undone, each of the three still fails on the final pipeline model with `OPS` at 2, within a second (a stale load value, a deadlock, a live store cancelled). Before the core's acknowledge was tied to the rise of `trap_valid`, the pipeline model also let an op be acknowledged and written before jv_lsu had seen the trap. That order cannot happen at the ports and was a fault of the model's environment.

The message model found no fault in the architecture's rules. To show that its checks can fail, four rules of the final model were changed by hand, one at a time, and run as `msg_one`: cutting an index packet at rollback (index credit invariant), sending store data before the check (store data with no store waiting for it), dropping the hazard wait (load returns a stale value) and not freeing pending stores at a trap (range held by a cancelled store). Each gave the error in parentheses within a second.
