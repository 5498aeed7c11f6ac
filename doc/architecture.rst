Architecture
============

Joinville-VPU is a vector floating-point unit shared by four scalar cores. Each core owns one context with 32 architectural registers of 512 bits. The four contexts are renamed onto one 160-entry physical register file and share sixteen fused multiply-add lanes, one convert unit and one memory path. Each context commits in program order through its own 16-entry reorder buffer, so an overflow trap is precise for the context that takes it and invisible to the others.

.. code-block:: text

   core 0..3 --issue--> jv_issue --> jv_rename --dispatch--> jv_sched --select--> jv_vrf --operands--> jv_fma (16 lanes, 5 stages)
     ^  (wr_en/afull)   8-entry     maps, ROBs,              unit queues,         4 banks x           +-> jv_cvt (2 stages)
     |                  queues      free list, commit        ready bits,          2 halves            +-> jv_vmem store --> m_axis_store
     +--trap / retire-- jv_rename <-- group done + flags <-- writeback <--------- 1R1W macros <------- jv_vmem load  <-- s_axis_load
   APB4 --> jv_csr (weights, trap enables, rounding mode, flags, trap records, counters)

.. list-table:: Units
   :header-rows: 1

   * - unit
     - job
   * - ``jv_issue``
     - four 8-entry op queues written from the issue ports, almost-full, DYN and trap-enable capture, illegal-op decode, load order numbering
   * - ``jv_rename``
     - round-robin rename of one op per cycle, speculative and committed maps, reorder buffers (the fields read at commit in one ``fakeregfile_64x64`` macro per context), free list, allocation rule, commit, flag merge, trap and rollback
   * - ``jv_sched``
     - per-context FMA and convert queues (the four convert queues in one ``fakeregfile_64x64`` macro), ready bits, weighted FMA arbitration, convert arbitration, register-file port control, operand routing, bypass and convert write buffers
   * - ``jv_vrf``
     - 160 x 512 bits in four banks of two 256-bit halves, 32 ``fakeregfile_64x64`` macros behind the RAM wrapper
   * - ``jv_fma``
     - sixteen identical five-stage fp32 fused multiply-add lanes
   * - ``jv_cvt``
     - two-stage narrowing, widening and move, sixteen elements per cycle
   * - ``jv_vmem``
     - load beats through a landing RAM into the register file, store beats out once every older op has completed
   * - ``jv_csr``
     - APB4 register block

Instructions
------------

A decoded op carries an opcode, a rounding mode, register numbers vd, va, vb and vc, a bf16 scalar and an 8-bit tag chosen by the core (see the interface document, section Op word). Every op covers all elements of its registers. A bf16 register holds 32 elements and an fp32 register 16. Element i of an fp32 register occupies bits 32i+31 to 32i, and element i of a bf16 register bits 16i+15 to 16i. The lower 256 bits of a register are half 0 and the upper 256 bits half 1.

An op is split into element groups of sixteen elements. Group g of a two-group op reads bf16 elements 16g to 16g+15 (half g of a bf16 register) and register g of an fp32 pair.

.. list-table::
   :header-rows: 1

   * - op
     - groups
     - group g reads
     - group g writes
   * - FMAW.VV
     - 2
     - half g of va and vb, all of vc+g
     - all of vd+g
   * - FMAW.VF
     - 2
     - half g of va, the scalar, all of vc+g
     - all of vd+g
   * - FMA.VV
     - 1
     - all of va, vb and vc
     - all of vd
   * - CVT.N
     - 2
     - all of va+g
     - half g of vd
   * - CVT.W
     - 2
     - half g of va
     - all of vd+g
   * - MOV
     - 1
     - all of va
     - all of vd
   * - LD
     - 2 beats
     - beat g of the load stream
     - half g of vd
   * - ST
     - 2 beats
     - half g of va
     - beat g of the store stream

Every source is read from the state before the op, so a destination may overlap a source. A widening FMA is an fp32 fused multiply-add on exactly widened bf16 operands, so one lane serves all three FMA ops.

The rounding mode DYN is replaced, when the op is written to its issue port, by the context's rounding-mode register, and the context's overflow trap enable is captured with it. An op is illegal when its opcode is 8 to 15, its rounding mode is 5 or 6, or a register that must be a pair base is odd (vd and vc of FMAW, va of CVT.N, vd of CVT.W). An illegal op takes a reorder entry, executes nothing and traps when it becomes the oldest op of its context.

Arithmetic
----------

Formats are IEEE 754 binary32 (fp32) and bfloat16 (bf16, the upper 16 bits of an fp32). The flags form one 5-bit field: NX bit 0, UF bit 1, OF bit 2, DZ bit 3 and NV bit 4. DZ is never set.

FMA lane. The result is round(a x b + c) with the exact product and a single rounding, in the op's rounding mode: RNE, RTZ, RDN, RUP or RMM (nearest, ties away from zero).

- Subnormal inputs and outputs are supported, and nothing is flushed to zero.
- Tininess is detected after rounding. UF is set when the result is tiny and inexact. NX is set whenever the result is inexact, overflow included.
- Overflow sets OF and NX. RNE and RMM then give an infinity, RTZ the largest finite magnitude, RDN +max for a positive result and -infinity for a negative one, and RUP +infinity for a positive result and -max for a negative one.
- A product beyond the fp32 range whose fused sum is finite gives that sum, correctly rounded, with no OF.
- Every NaN result is the canonical quiet NaN 0x7FC00000. NV is set when an operand is a signalling NaN, when the product is infinity times zero (whatever c is, a quiet NaN included), and when the product is infinite and c is the infinity of the opposite sign.
- When a x b and c are zeros of the same sign the result is that zero. Any other exactly zero sum is +0, or -0 under RDN. A nonzero sum keeps its sign when it rounds to zero.
- A widened signalling NaN stays signalling and raises NV.

Narrowing convert (CVT.N), per element: the fp32 value is rounded to bf16 in the op's rounding mode, with bf16 subnormals. NX, UF (tiny after rounding and inexact) and OF follow the FMA rules, and an overflow gives the same per-mode result (the largest bf16 magnitude is 0x7F7F). A NaN gives 0x7FC0, with NV when it is signalling.

Widening convert (CVT.W) is exact and raises no flag, except that a NaN gives 0x7FC00000, with NV when it is signalling. MOV copies all 512 bits and raises nothing.

An element group's flags are the OR over its sixteen lanes. Its lowest overflowing element is 16g plus the lowest lane whose OF is set (the lane alone for a one-group op). An op's flags are the OR over its groups, and its lowest overflowing element is the lowest over its groups.

Register file and renaming
--------------------------

Physical register p sits in bank p mod 4 at row p div 4. Each bank is two independent 256-bit halves, and each bank half has one read port and one write port, built from four ``fakeregfile_64x64`` macros. The file therefore has eight 256-bit read ports and eight write ports.

At reset architectural register r of context c maps to physical register 32c + r, and registers 128 to 159 are free, eight per bank. Every result goes to a fresh physical register. Rename places the result of architectural register r in bank r mod 4 when that bank has a free register, and otherwise in the lowest bank that has one. An op that writes a pair takes two registers, CVT.N, FMA.VV, MOV and LD one, and ST none.

Each physical register is always exactly one of free, mapped (in the committed map of a context) or pending (taken by a renamed op that has not committed). At commit an op's new registers become mapped and the registers they replace become free. At rollback every pending register of the context becomes free.

Software that keeps the operands of one op in different banks reads them in one cycle. The bank rule for full rate is: accumulator pairs split between banks 0/1 and 2/3, with each op's va and vb in the other two banks. When two reads of one op need the same bank half, the op takes one extra read cycle.

Pipeline and budgets
--------------------

.. list-table::
   :header-rows: 1

   * - step
     - cycles
   * - issue-port write to rename, empty queue
     - 1
   * - rename to first select
     - 1
   * - FMA select to writeback (read, five stages, write)
     - 7
   * - writeback to select of a dependent group
     - 1 (at most 2 is required)
   * - convert select to writeback, write slot free
     - 4
   * - last group done to commit
     - 1; the reorder entry is reusable by rename in its commit cycle
   * - commit to registers free for allocation
     - 1
   * - trap to rollback complete and record on the trap port
     - 1

A widening FMA issues one element group per cycle. Per cycle it reads 512 bits of accumulator (both halves of one bank), 256 bits of va and 256 bits of vb, and writes 512 bits. An FMA.VV group needs 1,536 bits of operands, so it gathers them over two read cycles and uses two FMA slots. The groups of one op issue in consecutive cycles unless a bank conflict inserts a read cycle.

FMA writebacks reserve their write slot at select in a per-bank reservation table. A convert group is selected without regard to its write slot. Its result enters a two-entry write buffer per bank half and is written in the first cycle that no FMA writeback holds that bank half, and that write sets its ready bits. The convert stalls only when a buffer it needs could be full. A chained convert reads its source from a bypass of the recent FMA results, so it needs no register-file read port. A convert that misses the bypass reads the register file ahead of the FMA, because a late convert would break the two-cycle chaining bound, and an FMA read cycle held up this way waits at most two cycles before converts keep off its ports. This holds for the read cycles of the op in the slot and for the first read cycle of the op at the head of each context's FMA queue. A head op counts the cycles in which the FMA arbitration would have selected it but for a convert read of one of its first ports, and the count is cleared only when the op is selected or its context is flushed. At two the op is due. A due op that no aged load, store or convert blocks is selected as soon as the slot is free, ahead of the arbitration and of an op that has waited eight cycles as the oldest entry, and its first ports are held against the convert in that cycle. When several ops are due, the lowest-numbered context goes first. Load beats and store reads take the slots left over, except that a load write or store read that has waited eight cycles blocks new FMA selects and convert writes that would use its bank half until it is served, so neither can be starved. A convert group stuck at the head of its queue for eight cycles likewise blocks new FMA selects that would write its bank.

For one context streaming FMAW/CVT.N pairs, an FMAW renamed in cycle R selects its groups at R+1 and R+2 and writes them at R+8 and R+9. Its convert selects at R+9 and R+10, writes at R+13 and R+14 and commits at R+15. Every op holds its reorder entry for about 15 cycles, so about 15 of the 16 reorder entries and about 22 registers are in use at full rate. Any added cycle needs a new budget.

Register allocation
-------------------

A context's held count is the number of registers allocated to its renamed, uncommitted ops. An op needing n registers may rename when the reorder buffer has room, its unit queue has room, and either of these holds:

- held + n <= 2, the context's reserve;
- (held + n - 2) x W <= 24 x w, where w is the context's weight and W the sum of the weights of active contexts, and the free count less n still covers the unused reserve of every other context, the sum over j of max(0, 2 - held_j).

A context is active while its issue queue or reorder buffer is not empty or a trap is pending. The first rule guarantees every context one widening op at any time. The second gives one context alone up to 26 registers and shares the rest in proportion to weight.

Ordering, chaining and commit
-----------------------------

Each context issues its FMA ops in order, its converts and moves in order, its loads in order and its stores in order. The four streams of one context are independent except through registers. Ready bits are kept per physical register half. An FMA or widening-convert group sets both halves of its destination, a narrowing-convert group and a load beat set one half. A consumer group waits only for the halves it reads, so a convert starts on group 0 while the FMA still computes group 1.

An element group reports done to its reorder entry with its flags and, for an overflow, its lowest overflowing lane. FMA and load groups report at their register write, convert groups when they leave the convert unit, and a store when both its halves have been read. An entry is done when all its groups are done. Each context commits at most one entry per cycle, and all four may commit in the same cycle. A context does not commit while one of its convert results is still waiting in a write buffer, so a committed op's results are always in the register file. At commit the entry's flags are merged into the accrued flags, its registers join the committed map, the registers it replaces return to the free list, and the retire port pulses the next cycle.

Traps and rollback
------------------

The oldest entry of a context traps when it is illegal, or it is a load that is done and received a fault bit, or it is done and overflowed with its captured trap enable set. The causes are checked in that order. The trapping op does not commit and its flags are not merged.

Rollback takes one cycle and touches only the trapping context. Its speculative map is reloaded from its committed map, every register it holds returns to the free list, and its reorder buffer, unit queues and issue queue are emptied. Every pipeline stage, buffer entry and landing-RAM beat of the context is invalidated, so no squashed group writes a register, sets a ready bit or reports done. A context is not eligible for rename in its trap cycle or the cycle after, so no op of it is renamed against the old state. Traps in several contexts and commits in others can happen in one cycle.

The record (cause, tag, element, flags) appears on the trap port the cycle after the trap and stays until the core acknowledges it. It is mirrored in TRAP_INFO. From the trap until and including the acknowledge cycle the context holds almost-full high and discards ops written on its port. Loads among the squashed or discarded ops still receive their beats, which are dropped at their position in the context's load order.

The trap record appears at most 20 cycles after the trapping entry becomes the oldest of its context, counted at equal and at 4:2:1:1 weights, including the entry's own wait for the FMA. An FMA op that has been its context's oldest entry for eight cycles without being selected is granted ahead of the credit rule and still charged, unless its context's credit is already at -2 or below. For load faults the bound is counted from the entry's last beat.

Arbitration and isolation
-------------------------

The FMA is granted per op by start-time fair queuing over a system virtual time. Each context has a lead, the amount of virtual time by which its last grant ends after the system virtual time. A grant adds one op's virtual time, 1024 divided by the context's weight and rounded to an integer, to the context's lead. At every grant the system virtual time moves up to the smallest lead among the contexts with a ready op, and every lead falls by that amount, down to zero. A context that has had no ready op for a while returns level with the least-served ready context, so it cannot bank a share, and a context that becomes active starts at lead zero. The credit named in the trap-latency rule is the lead counted in the context's own FMA slots with the sign reversed, two slots per op, so a credit of -2 means that the context is one whole op ahead of the system virtual time.

Each context also has an allowance at its reserved rate, which is its weight over the sum of the four weights, of one FMA group per cycle. The allowance gains the context's weight every cycle and loses twice the weight sum per op. It is capped at one op and floored at four ops owed. A context whose allowance is positive is within its rate.

Among the contexts with an eligible op, a context within its rate goes first, then the one with the smaller lead, then the op that has been ready longest, and ties go round robin. An FMA op is ready when the sources of both its groups are ready, so its groups stay consecutive. Weights are 4-bit and a written 0 is stored as 1. A weight change takes effect in the next cycle for the allowance and at the context's next grant for its lead.

A grant is withheld for a cycle, and the slot stays empty, when a context that would go before it turns ready while the granted op would still hold the slot. A context is seen to turn ready in the next cycle when the FMA writes back the last missing source of its head op in this cycle or when rename dispatches an FMA op into its empty queue. It is seen two cycles ahead when that writeback is booked for the next cycle, and this is checked only against an op that holds the slot for more than two cycles. An op that turns ready without notice, on a convert or load write, can still wait for the op in the slot.

A context that traps while it has an FMA op in its queue or in the slot keeps its turns from its flush cycle until its next FMA op is captured, for at most 32 cycles. In that time it is arbitrated as if it had a ready two-slot op. When it wins, the slot stays empty for two cycles and the context's lead and allowance are charged as for an op. The other contexts then find the trapping context's turns where they would have found them without the trap. A context that had no FMA work left when it trapped keeps no turns, so its next op is not delayed past the trap-latency bound.

The convert is granted round robin among ready groups, after the FMA pick, except that a group in the last cycle of its bypass window goes first and group 1 of an op follows its group 0.

A flooding context is held back in four places. Rename is round robin, so it waits at most three cycles for another context. The register rule keeps every other context's reserve. The FMA arbitration limits its share to its weight and puts it behind every context within its rate. Its load beats wait in its own part of the landing RAM, so they never block the shared load stream. A trapping context releases its resources in one cycle and touches no other context's state.

The flooding bound is stated per op. While one context writes ops as fast as the core contract allows, with traps enabled and taken, an op of another context that is at or below its share takes at most 8 cycles longer from the cycle it reaches the head of its issue queue to its retire pulse than the longest such latency of the same stream with the flooding context idle.

A trap moves no commit of a context that stays within its rate, except by an op that already holds the slot when that context's op turns ready without notice. A context above its rate shares the remaining slots with the others by lead, and it sees the trapping context's kept turns as it would have seen its ops. The squashed ops of the trapping context and its empty turns are still lost slots. When all four contexts are backlogged and the trapping context ends its stream first, the others' last ops move later by that lost time. At 4:2:1:1 this is about three ops of the trapping context, up to 10 cycles, which exceeds the isolation target.

Memory path
-----------

Load beats pass a registered skid stage and land in a 64 x 256 landing RAM, sixteen beats per context, behind the RAM wrapper. Each LD written on an issue port gets the next number in its context's load order, whether it is accepted, dropped or discarded. Beats are counted per context in arrival order, two to an LD, so every beat belongs to one number. Beats of LDs that will never execute (dropped, discarded or squashed) are dropped on arrival, and a trap empties the context's landing area, so older accepted LDs always receive their own data. Landed beats are matched to the context's renamed LDs in order and written, one half per beat, into free write slots. Each write sets its half's ready bit, so an FMA can chain on beat 0. A flushing context takes no landing read, and its entries leave the three-entry write-request buffer in the flush cycle while the others close up behind the head, so a trap costs the other contexts no load-write cycle.

An ST waits until it is the oldest entry of its context, or until the entry just older than it is an ST that has already read its register, then reads its two halves through the store read port and places both beats in the output buffer, which drives ``m_axis_store``. In both cases every older op of the context is done and can no longer trap, so no store of a squashed op reaches the stream, and back-to-back stores of one context stream without waiting for each commit. Back-to-back loads and back-to-back stores each sustain one beat per cycle while the other side is ready.

Errors
------

.. list-table::
   :header-rows: 1

   * - case
     - behaviour
   * - write to a full issue queue
     - op dropped, issue-overflow error bit set, its load beats discarded at their position
   * - op written while a trap is pending, or in the acknowledge cycle
     - op discarded and counted, no error
   * - W1C of accrued flags in a cycle that a retire merges flags
     - next value is (flags and not cleared) or merged
   * - illegal op
     - precise trap with cause illegal
   * - load beat with fault bits
     - precise trap with cause load fault when the load is oldest and done
   * - load beat with TLAST on the wrong beat
     - load-protocol error bit set; the beat is used by position
   * - APB access to an unmapped address
     - PSLVERR, read data zero, no effect

Reset
-----

Reset is synchronous and there is one clock domain, so one reset covers the whole block, including both streams, the issue, trap and retire ports and APB. All control state is reset. Register-file and landing-RAM contents are not, so an architectural register read before any write returns an undefined value, and the reference model treats it as unknown.

Configuration
-------------

The block is sized by a few primary counts in ``rtl/jv_defs.vh``: contexts, architectural and physical registers, banks, reorder-buffer depth, issue and unit queue depths, lanes, landing depth per context and the register reserve. Every width and field position of the buses and tags is derived from them, and each count can be overridden by a define (``+define+JV_CTX_N=2`` or ``-DJV_CTX_N=2``). The contexts must be a power of two and the physical registers a multiple of the banks. The rules above hold at any size with the counts put in. The registers above those mapped at reset are free, and the shared registers of the allocation rule are the free count less the reserves of all contexts.

``jv_sched`` and ``jv_rename`` are each over 40,000 cells at full size, so the release layout runs them at a reduced size. The reduced build has two contexts and 96 physical registers (``JV_CTX_N=2``, ``JV_PREG_N=96``). Each context keeps its 32 architectural registers and the free list keeps 32 registers, so the allocation rule and the bank rule work as at full size. The scheduler's size is set mostly by its 512-bit operand, bypass and write-buffer paths, which do not depend on these counts, so the layout build also narrows the lanes to four (``JV_LANE_N=4``, 128-bit registers and 64-bit halves). ``make test`` lints and elaborates both builds and runs the top-level ``smoke`` test on the reduced build, with the testbench driving only its two contexts. The testbench is written for sixteen lanes, so the layout build is not simulated, and the other top-level tests assume four contexts and run at full size only.

.. list-table::
   :header-rows: 1

   * - figure
     - full size
     - reduced build
     - layout build
   * - contexts
     - 4
     - 2
     - 2
   * - physical registers
     - 160
     - 96
     - 96
   * - free at reset
     - 32 (128 to 159)
     - 32 (64 to 95)
     - 32 (64 to 95)
   * - shared registers of the allocation rule
     - 24
     - 28
     - 28
   * - rows per bank
     - 40
     - 24
     - 24
   * - physical register number
     - 8 bits
     - 7 bits
     - 7 bits
   * - lanes, register width
     - 16, 512 bits
     - 16, 512 bits
     - 4, 128 bits
   * - dispatch bus, execution tag, completion event
     - 97, 15 and 17 bits
     - 89, 13 and 16 bits
     - 89, 13 and 14 bits
   * - landing RAM rows
     - 64
     - 32
     - 32
   * - APB context blocks
     - 0x100 to 0x1FF
     - 0x100 to 0x17F
     - 0x100 to 0x17F

In both smaller builds each bank half keeps its ``fakeregfile_64x64`` macros side by side (four for a 256-bit half, one for a 64-bit half), of whose 64 rows 24 are used instead of 40, so the 64-row macros still fit. The op word and the decoded op keep their widths, because the architectural register count does not change. The STATUS register keeps its field positions, trap bits from bit 0 and idle bits from bit 4, so it has room for four contexts at most.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - scenario and bound
   * - FMA lanes busy
     - one context, 1,000 FMAW.VV/CVT.N pairs on eight rotating accumulator pairs that follow the bank rule; busy cycles over cycles from the first to the last FMA select at least 90%
   * - convert latency
     - every convert group in every test: select cycle minus the producing group's writeback cycle at most 2
   * - equal share
     - four contexts backlogged with FMAW streams at weights 1:1:1:1; each context's share of FMA slots in every sliding 1,024-cycle window after the first within 25% plus or minus 2 points
   * - weighted share
     - as above at 4:2:1:1, within 50/25/12.5/12.5 plus or minus 2 points
   * - trap isolation
     - the same stimulus with and without a trap in context 0, at equal and 4:2:1:1 weights; no op of contexts 1 to 3 commits more than 4 cycles earlier or later
   * - trap latency
     - oldest to trap valid at most 20 cycles in every overflow and illegal trap at equal or 4:2:1:1 weights
