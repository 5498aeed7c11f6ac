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
     - per-context FMA and convert queues (the four convert queues in one ``fakeregfile_64x64`` macro), ready bits and exponent summaries, weighted FMA arbitration, convert arbitration, register-file port control, operand routing, bypass and convert write buffers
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
   * - LD, LDS, LDX
     - 2 beats
     - beat g of the load stream
     - half g of vd
   * - ST, STS, STX
     - 2 beats
     - half g of va
     - beat g of the store stream

Every source is read from the state before the op, so a destination may overlap a source. A widening FMA is an fp32 fused multiply-add on exactly widened bf16 operands, so one lane serves all three FMA ops.

The rounding mode DYN is replaced, when the op is written to its issue port, by the context's rounding-mode register, and the context's overflow trap enable is captured with it. An op is illegal when its opcode is 16 to 31, its rounding mode is 5 or 6, or a register that must be a pair base is odd (vd and vc of FMAW, va of CVT.N, vd of CVT.W, vb of LDX.H and STX.H). An illegal op takes a reorder entry, executes nothing and traps when it becomes the oldest op of its context.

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

At reset architectural register r of context c maps to physical register 32c + r, and registers 128 to 159 are free, eight per bank. Every result goes to a fresh physical register. Rename places the result of architectural register r in bank r mod 4 when that bank has a free register, and otherwise in the lowest bank that has one. An op that writes a pair takes two registers, CVT.N, FMA.VV, MOV and the load ops one, and the store ops none.

Each physical register is always exactly one of free, mapped (in the committed map of a context) or pending (taken by a renamed op that has not committed). At commit an op's new registers become mapped and the registers they replace become free. At rollback every pending register of the context becomes free. A register that becomes free in cycle t can be taken again by rename from t+1.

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
   * - last read cycle L of an FMA group to ``fma_in``, to ``fma_mark`` and to writeback
     - L+2, L+3 and L+7
   * - writeback to select of a dependent group
     - 1 (at most 2 is required)
   * - convert select to writeback, write slot free
     - 4
   * - last group done to commit, or to trap for the oldest entry
     - 1; the reorder entry is reusable by rename in its commit cycle
   * - commit to registers free for allocation
     - 1
   * - trap to rollback complete and record on the trap port
     - 1

A widening FMA issues one element group per cycle. Per cycle it reads 512 bits of accumulator (both halves of one bank), 256 bits of va and 256 bits of vb, and writes 512 bits. An FMA.VV group needs 1,536 bits of operands, so it gathers them over two read cycles and uses two FMA slots. The groups of one op issue in consecutive cycles unless a bank conflict inserts a read cycle.

An FMA op wins the slot in its select cycle S and issues its first read cycle there. It holds the slot for its k read cycles, two without bank conflicts and up to six with them, in consecutive cycles unless convert reads hold one back (see below). The last read cycle of a group, issued in cycle L, reads the register file in L+1. The group is presented on ``fma_in`` in L+2, sits in the lanes' first-stage registers in L+3, where its overflow mark reaches the scheduler, and is written back with its done report in L+7. The reorder entry is done from the cycle after the writeback of its last group. In that cycle it commits or, as the oldest entry, traps, and the retire pulse, or the flush and the trap record, follow one cycle later. For an op whose last read cycle is S+k-1 the last writeback is in S+k+6, the commit or trap in S+k+7 and the trap record in S+k+8, which is ten cycles after the select of a conflict-free op.

Each FMA group books its writeback in a per-bank reservation table in its last read cycle L, for cycle L+7, with its context, destination register and the op's trap enable. A read cycle that convert reads hold back books nothing until it issues. A chained convert reads its source from a bypass of the recent FMA results, so it needs no register-file read port. A convert that misses the bypass reads the register file ahead of the FMA, because a late convert would break the two-cycle chaining bound, and an FMA read cycle held up this way waits at most two cycles before converts keep off its ports. This holds for the read cycles of the op in the slot and for the first read cycle of the op at the head of each context's FMA queue. A head op counts the cycles in which the FMA arbitration would have selected it but for a convert read of one of its first ports, and the count is cleared only when the op is selected or its context is flushed. At two the op is due. A due op that no aged load, store or convert blocks is selected as soon as the slot is free, ahead of the arbitration and of an op that has waited eight cycles as the oldest entry, and every convert group, urgent or not, keeps off its first ports in that cycle. When several ops are due, the lowest-numbered context goes first. Load beats and store reads take the slots left over. A load write that has waited eight cycles blocks new FMA selects that would write its bank and new convert writes to its bank half (see below), and a store or index read that has waited eight cycles blocks new FMA selects that would read its bank and convert reads of its bank half, until it is served, so neither can be starved. A convert group stuck at the head of its queue for eight cycles likewise blocks new FMA selects that would write its bank.

A convert group is selected without regard to its write slot. Its result is written in the cycle it leaves the convert unit when the group was given that write slot at its select, and otherwise it enters a two-entry write buffer of its bank half. A buffer books the write of its older entry, the drain, one cycle ahead, for a cycle in which no FMA writeback or direct convert write holds the bank half. A booked drain is made in its cycle unless its entry is dropped in that cycle (see below). A load write that has waited eight cycles only stops new bookings on its bank half, and its grant yields to a drain already booked, also when that drain is not made. A result that has waited three cycles in a buffer sends every convert result selected after that for its bank half into the buffer too, and holds new FMA selects that would write its bank off, except an urgent op, until it is written, so a newer convert result can pass a parked one only while it is young. The scheduler checker fails a result that waits 64 cycles. The convert stalls only when a buffer it needs could be full.

A convert result sets its ready bits, its readiness notice (see Arbitration and isolation) and its exponent summaries in the cycle t in which it leaves the convert unit, whether it is written directly in t or enters its buffer because an FMA writeback, another direct convert write or an aged load write holds its bank half. Its drain writes only the register file. One convert group leaves the unit per cycle, so there is at most one such set per cycle besides the FMA and load writes, and like every ready-bit set it is suppressed in the flush cycle of its context. Every reader comes at least a cycle after t, because a group selected in t+1 reads the register file in t+2, so it finds the result in the buffer or in the register file.

Each bank half's read port returns the data of an entry of that half's write buffer when the register it reads is held there. A read presented in cycle X whose register matches a valid entry in X, including an entry drained in X, takes the entry's data in X+1 instead of the register file's. The entry's data and a hit flag are registered in X, so X+1 adds only a 2:1 select to the read data. Every reader uses the port (FMA read cycles, convert groups that miss the bypass, store reads and index reads), so all of them see the result from t+1. When a read meets a drain of the same row in one cycle, the scheduler does not enable the register file's read, because the macros' data would be undefined, and the entry serves the read.

A buffered result stays in its buffer until it is drained, also after its op commits and across a flush of its context once its op has committed. It is dropped, and a drain booked for it is not made, in the cycle after its register returns to the free list: the flush cycle for the result of an op that the rollback squashes, or the cycle after the commit of the later op of its context that replaces its register. Rename can take the register again in that cycle at the earliest, and its next owner writes it several cycles later, so the drop comes before any new write or read of the register, and every reader of the old value has read it before the replacing op commits.

The scheduler checker fails a write to a register half that is already ready other than a drain, a drain of a half that is not ready, a drain of a dropped result, a booked drain that is not made while its result is held, a buffered result still held two cycles after its register returned, a read that hits a buffered result and delivers other data, and, at a flush, a committed result that leaves its buffer without a drain or an uncommitted one that stays or drains.

Each bank half has one read port, which reads one register per cycle. Four kinds of request can meet on it: a read cycle of the op in the FMA slot, the first read cycle of an FMA op selected in that cycle, a convert group that misses the bypass, and a store or index read of the memory path. When two meet, the table gives the one that reads, and the other waits at least a cycle. No other pair meets, because an FMA op is selected only into a free slot, one convert group is selected per cycle, store and index reads take turns at the memory path's one request register, and a load beat only writes.

.. list-table:: Read-port meetings
   :header-rows: 1

   * - requests on one read port
     - reads
   * - a read cycle of the op in the slot and a convert group, urgent or not
     - the read cycle when the op in the slot is its context's oldest entry, another context's oldest op is near urgent (see Trap latency) or convert reads have already held this read cycle twice, and the convert group otherwise
   * - the first read cycle of a due op and a convert group, urgent or not
     - the due op
   * - the first read cycle of the urgent op that goes first (see Trap latency), in a cycle in which the slot is free and no due op is selected, and a convert group that is not urgent
     - the urgent op
   * - the first read cycle of any other FMA op that would be selected, and a convert group, and the first read cycle of the urgent op that goes first and an urgent convert group
     - the convert group. The FMA op is not selected in that cycle, and another op may be selected in its place
   * - a store or index read and an FMA or convert read
     - the FMA or convert read, because a store or index read is granted only in a cycle in which nothing else reads its port

For one context streaming FMAW/CVT.N pairs, an FMAW renamed in cycle R selects its groups at R+1 and R+2 and writes them at R+8 and R+9. Its convert selects at R+9 and R+10, writes at R+13 and R+14 and commits at R+15. Every op holds its reorder entry for about 15 cycles, so about 15 of the 16 reorder entries and about 22 registers are in use at full rate. Any added cycle needs a new budget.

Register allocation
-------------------

A context's held count is the number of registers allocated to its renamed, uncommitted ops. An op needing n registers may rename when the reorder buffer has room, its unit queue has room (eight entries per context in each of the FMA, convert, load and store queues), and either of these holds:

- held + n <= 2, the context's reserve;
- (held + n - 2) x W <= 24 x w, where w is the context's weight and W the sum of the weights of active contexts, and the free count less n still covers the unused reserve of every other context, the sum over j of max(0, 2 - held_j).

A context is active while its issue queue or reorder buffer is not empty or a trap is pending. The first rule guarantees every context one widening op at any time. The second gives one context alone up to 26 registers and shares the rest in proportion to weight.

Ordering, chaining and commit
-----------------------------

Each context issues its FMA ops in order, its converts and moves in order, its loads in order and its stores in order. The four streams of one context are independent except through registers. Ready bits are kept per physical register half. An FMA or widening-convert group sets both halves of its destination, a narrowing-convert group and a load beat set one half. A consumer group waits only for the halves it reads, so a convert starts on group 0 while the FMA still computes group 1.

An element group reports done to its reorder entry with its flags and, for an overflow, its lowest overflowing lane. FMA and load groups report at their register write, convert groups when they leave the convert unit, and a store when both its halves have been read. An entry is done when all its groups are done. Each context commits at most one entry per cycle, and all four may commit in the same cycle. Commit does not wait for a buffered convert result to drain, so a committed op's result can still be in its write buffer, where every read of the register finds it (see Pipeline and budgets). At commit the entry's registers join the committed map and the registers it replaces return to the free list. The retire port pulses the next cycle, and the entry's flags are merged into the accrued flags in that cycle.

Traps and rollback
------------------

The oldest entry of a context traps when it is illegal, or it is a memory op that is done and received a fault bit on a load beat or its store check, or it is done and overflowed with its captured trap enable set. The causes are checked in that order. The trapping op does not commit and its flags are not merged.

Rollback takes one cycle and touches only the trapping context. Its speculative map is reloaded from its committed map, every register it holds returns to the free list, and its reorder buffer, unit queues and issue queue are emptied. Every pipeline stage, buffer entry and landing-RAM beat of the context is invalidated, so no squashed group writes a register, sets a ready bit or reports done. A write-buffer entry of an op that has already committed is kept and drained as usual. A context is not eligible for rename in its trap cycle or the cycle after, so no op of it is renamed against the old state. Traps in several contexts and commits in others can happen in one cycle.

The record (cause, tag, element, flags) appears on the trap port the cycle after the trap and stays until the core acknowledges it. It is mirrored in TRAP_INFO. From the cycle in which ``trap_valid[c]`` rises until and including the acknowledge cycle, context c holds almost-full high and discards ops written on its port. Loads among the squashed or discarded ops still receive their beats, which are dropped at their position in the context's load order.

Early overflow mark
~~~~~~~~~~~~~~~~~~~

Each FMA lane marks a group in its first stage when the group could overflow fp32 in some rounding mode, so that the scheduler stops selecting younger FMA ops of a context that is about to trap. Let E be the 8-bit exponent field of an fp32 operand as the lane receives it (a widened bf16 keeps its field), with a field of 0 (zero or subnormal) counted as 1. A lane is marked when

- Ea + Eb >= 380, or
- Ec >= 254.

Infinities and NaNs have a field of 255 and need no term of their own. The test cannot miss an overflow. When Ea + Eb <= 379 and Ec <= 253, the product is at most (2 - 2^-23)^2 x 2^125 = 2^127 - 2^104 + 2^79 in magnitude and the addend at most 2^127 - 2^103, so the exact sum stays below the largest finite value 2^128 - 2^104, and no rounding mode takes a value below it to an overflow. The test is as tight as the exponents allow: a = b = (2 - 2^-23) x 2^63 (Ea + Eb = 380) on c = (2 - 2^-23) x 2^126 (Ec = 253) sums to more than 2^128 and overflows in every mode, and c = 2^128 - 2^104 (Ec = 254) plus any positive product overflows under RUP. A mark is false when the significands or a cancellation keep the result in range, or when an operand is an infinity or a NaN. Products below 2^126 in magnitude on accumulators below 2^127 are never marked.

The group is marked when any of its sixteen lanes is. The mark is registered with the group at the end of the first stage and reaches the scheduler as ``fma_mark`` in cycle L+3 for a group whose last read cycle was L (see the unit interfaces document, section FMA and convert pipelines). The FMA unit marks every group, whatever its trap enable.

The op's overflow trap enable, captured when the op is written on its issue port, travels on the dispatch bus into the FMA queue entry and is booked with the writeback reservation of each of its groups, which is written in the group's actual last read cycle L for cycle L+7 (see Pipeline and budgets). In cycle L+3 that reservation is four cycles ahead of its writeback, and no other group's reservation can be there, because one read cycle issues per cycle. The scheduler therefore matches ``fma_mark`` to it without a tag. A context is held

- from L+3 through the writeback in L+7 for every marked group of one of its trap-enabled ops, and
- from the cycle after the writeback of a group of a trap-enabled op that reports overflow until the context's flush, because that op will trap or an older trap will flush it first.

Every hold of a context ends at its flush, whatever trap caused it: the flush drops the reservations of the context and with them its marks.

While held, the context's head FMA op is not selected by the arbitration, the urgent rule or the due rule, but its readiness is still predicted (see Arbitration and isolation). It keeps a turn only in the cycles in which that op would compete without the hold (see Arbitration and isolation). A read cycle of the op already in the slot is never stopped, so the trapping op's own groups complete. The hold concerns FMA selects only, and converts, loads and stores of the held context go on and are squashed at the flush.

The mark alone cannot stop every younger op, because the slot is free again in L1+1, the cycle after the trapping op's last read cycle L1, and the earliest mark arrives in L0+3 for group 0 and in L1+3 for the last group. The select hold below closes that gap from the register contents. Without it, one younger FMA op of the trapping context could be selected in L1+1 or L1+2 and execute all its read cycles, two to six, only to be squashed with the trap. That is still what happens when the context has the FMA to itself (see Select hold).

Exponent summary
~~~~~~~~~~~~~~~~

The scheduler keeps three summary bits for every physical register half, beside its ready bits. A half holds sixteen 16-bit slots, and the field of a slot is its bits 14 to 7. The field of every slot is the exponent field of a bf16 element, and the field of every odd slot is also the exponent field of an fp32 element.

.. list-table::
   :header-rows: 1

   * - bit
     - set when
     - read for
   * - E190
     - the field of some even slot is 190 or more
     - bf16 operands (va and vb of FMAW)
   * - O190
     - the field of some odd slot is 190 or more
     - bf16 operands of FMAW, fp32 operands (va and vb of FMA.VV)
   * - O254
     - the field of some odd slot is 254 or more
     - the addend of every FMA op (vc, and vc+1 of FMAW) and the source pair of CVT.N

The bits of a half are written with every ready-bit set of that half, from the data of the write or result that sets it: an FMA writeback, a convert result as it leaves the convert unit, written directly or buffered, and a load beat. They are registered with the ready bit, so an op that finds its sources ready also finds their summaries. A drain writes no summary. The bits depend on the data alone, so a register moved, loaded or converted into another format keeps a summary that is right for either reading. They are reset to ones, so a register read before any write counts as able to overflow. A flush changes no summary, because no squashed group writes.

An FMA op is predicted to overflow when the halves that its groups read say so:

- FMAW.VV: E190 or O190 in a half of va or vb, or O254 in a half of vc or vc+1;
- FMAW.VF: the same for va, vc and vc+1, or a scalar field (bits 14 to 7 of the scalar) of 190 or more;
- FMA.VV: O190 in a half of va or vb, or O254 in a half of vc.

The prediction is never false when the mark would be set. With every field of the product operands at 189 or less, Ea + Eb is at most 378 in every lane, and with every fp32 field of the addend at 253 or less, Ec is at most 253, so the test of the mark fails in every lane. A CVT.N is predicted to overflow when O254 is set in a half of va or va+1. An fp32 value with a field of 253 or less is below 2^127 in magnitude and rounds to at most the largest bf16 value, and a field of 255 is an infinity or a NaN, which narrows without OF. CVT.W and MOV never overflow.

Select hold
~~~~~~~~~~~

When an FMA op whose captured trap enable is set and that is predicted to overflow wins the slot in cycle S, its context is held from S+1 through L1+2, two cycles after the op's last read cycle L1. In L1+3 the marks of all its groups have arrived, and a marked group holds the context from there as described above, so a predicted op that no lane marks releases its context in L1+3. The select hold stops the context's head op only in cycles in which another context has an FMA op whose sources are ready and that no aged request or convert write blocks, so it never leaves the slot empty for a context that runs alone. Like the mark hold, it keeps turns (see Arbitration and isolation), it does not stop the read cycles of the op in the slot, and it ends at the flush.

With other contexts competing, no younger FMA op of a trapping context is therefore selected after the trapping op, because the select hold covers L1+1 and L1+2 and the mark of the last group arrives in L1+3. Alone, the context selects its next op in L1+1 as before, and it is held from that op's own select, so still at most one younger op executes and is squashed.

A false mark costs the held context its FMA selects until the marked group writes back. A trap-enabled context whose every group is marked and that runs alone selects an op A in S and a second op B in S+2, is held from S+3 through B's last writeback in S+10, and selects its next op in S+11, two conflict-free ops every eleven cycles. With other contexts competing, it is held from S+1 through A's last writeback in S+8 and keeps its turns, each charged to its lead and allowance like the op it stands for, so a false mark costs it share, up to one op per turn kept, and the empty turn ends in the cycle the hold ends. A predicted op that no lane marks costs the same for two cycles, from L1+1 through L1+2. Data of ordinary magnitude are not predicted: product operands below 2^63 and addends below 2^127 in magnitude set no bit that the prediction reads. The exception is an fp32 register read as a bf16 operand, whose low mantissa halves sit in the even slots.

Trap latency
~~~~~~~~~~~~

The trap record appears at most 20 cycles after the trapping entry becomes the oldest of its context, counted at equal and at 4:2:1:1 weights, including the entry's own wait for the FMA. An entry is the oldest from the cycle after its rename into an empty reorder buffer, or from the cycle after the commit of the entry before it (the cycle of that entry's retire pulse). For memory faults the bound is counted from the entry's last beat or its store check.

For an FMA op that becomes the oldest entry in cycle O and is selected in O + w, with k read cycles, the record appears in O + w + k + 8 (see Pipeline and budgets), where k counts any cycle in which convert reads hold a read cycle back. The bound needs w + k <= 12, so every FMA op must have issued its read cycles by O + 12, whatever k is. A conflict-free op (k = 2) spends ten cycles from its select to its record, which leaves a wait of ten cycles: the op must be selected no later than O + 10, and its read cycles must not be held by convert reads. An op with bank conflicts has a wait of 12 - k cycles, nine to six.

Three rules serve this wait. The op turns urgent at a wait of eight cycles less its own overrun (its read cycles less two) and less the longest overrun of the other head ops, and near urgent two cycles before that, except that an op with six read cycles is near urgent from the cycle after it becomes oldest. Counting its own overrun makes an op with k read cycles urgent k - 2 cycles earlier than a conflict-free one, so that its wait ends by O + 12 - k. The near-urgent flag is registered, so it cannot be set in O itself, and two cycles before an urgent wait of four would be O + 2 for an op with six read cycles when no other head op overruns. Convert reads could then hold the read cycle of another context's op in the slot in O and O + 1, and an op selected in O - 1 with six read cycles would issue its last read cycle in O + 6, one cycle after the wait of six ends. Set from O + 1, the flag leaves convert reads only O, and that op frees the slot by O + 6. By the read-port meetings of Pipeline and budgets, the read cycles of the op in the slot go before convert reads while another context's oldest op is near urgent or the op in the slot is its context's oldest entry, and the first read cycle of the urgent op that goes first goes before convert groups that are not urgent. The urgent op that goes first is the first by the order among several urgent ops given below as it stood in the cycle before, so that a convert waits for the first read cycle of one urgent op at a time. When that order changes from one cycle to the next, for example because an allowance turns positive, the op kept clear can differ from the urgent op selected. An urgent op is not held off by a convert that has waited eight cycles for its write buffer (see Pipeline and budgets).

The grant follows the urgent rule in its own cycle. The read-port meetings, the convert claims of Convert ops and the exemptions from the write holds of waiting convert results (see Pipeline and budgets) follow registered flags instead. Each flag is worked out in the cycle before, from that cycle's wait plus one, the context's urgent lead and step, and the read cycles of that cycle's head ops, among which an op dispatched into an empty queue already counts. A head op that is granted or flushed therefore still counts in the next cycle, and the op behind it counts only from the cycle after. A flag can thus be a cycle late or a cycle early against the rule, in the cycles that the table gives. A late urgent flag leaves the op's first ports to convert groups that are not urgent and leaves the op to the convert claims and to those write holds, so another op can take a free slot in its place. A late near-urgent flag lets a convert read hold a read cycle of the op in the slot. An early urgent flag frees the op from the convert claims for that cycle.

.. list-table:: Cycles in which the registered flags differ from the urgent rule
   :header-rows: 1

   * - cycle
     - flags
     - effect on the waiting op
   * - O, when the overruns alone make the op near urgent or urgent
     - both late
     - Convert reads can hold the op in the slot in O. An op with six read cycles beside another head op with six is urgent in O, another op can take the slot in its place for six read cycles, and the op is still selected by O + 6.
   * - after a grant of another context, when the op behind the granted one has more read cycles than every head op of the cycle before
     - both late
     - A convert read can hold the second read cycle of the op just granted. When that op's context is flushed in this cycle, the slot is free and another op can take it in place of the urgent op. Its read cycles counted in the flags of the cycle before, so the wait still ends by O + 12 - k.
   * - after a grant of another context that lowers the urgent lead below the step
     - both late
     - A convert read can hold a read cycle of the op in the slot, which adds a cycle. When the slot is free in this cycle, because the granted op's context is flushed or a kept turn ends with its hold, another op can be granted in place of the urgent op and adds its read cycles, up to six. This is a case left out below.
   * - the first cycle of a lower weight that raises the step above the urgent lead
     - both late
     - As in the row above.
   * - after a grant or a flush that removes the head op with the longest overrun
     - both early
     - Convert reads keep off the second read cycle of an op just granted, which the wait of 12 - k needs (see below). An op whose urgent flag is early is not held by the convert claims.
   * - the first cycle of a higher weight that lowers the step to the urgent lead or below
     - both early
     - The op is not held by the convert claims, although its context is a whole step ahead.

The wait of 12 - k cycles then holds whenever, from O until the select, the op's context is not a whole step ahead (its urgent lead is below its step), no other context has a due or urgent op, no urgent convert op claims the op's banks, and no aged load write or store read blocks the op's banks. An op granted before the waiting op turns urgent was a head op whose read cycles counted in the overrun. From the cycle after its grant they no longer count, so the waiting op can drop out of near urgency until its own wait brings it back, and convert reads can hold the granted op in between. The granted op still frees the slot by a wait of 12 - k, with no cycle to spare, because the near-urgent flag of the cycle after its grant still counts it. For example, a conflict-free op is oldest in O, another context dispatches an op with six read cycles into its empty queue in O+2, and that op is granted by lead in O+3, when the waiting op is near urgent but not urgent. The waiting op's flag keeps convert reads off the granted op's read cycle in O+4 but not in O+5, so the granted op reads until O+9 and the waiting op is selected in O+10. A flag that followed the head ops of its own cycle would leave O+4 to convert reads as well, and the op would be selected in O+11 and recorded in O+21. The scheduler checker asserts the wait of 12 - k cycles under these conditions, with another context's urgent op taken from its registered flag, and a formal proof of the FMA arbiter, in which convert reads hold the slot by the arbiter's own near-urgent flag, uses the same figures and conditions.

The urgent rule compares the step with the context's urgent lead, not with its lead. The urgent lead is kept beside the lead and falls with it at every grant, by the same advance and down to zero. A grant raises it by the step only for an op that issues, so an empty kept turn does not raise it, and the context's flush clears it. Squashed ops and the turns kept for them therefore never withhold an urgent grant, and after a trap the first op of the handler that becomes the oldest entry has the full wait. Ops granted by the rate tier do raise the urgent lead. The reserved rate is counted in ops, and a context within its rate whose ops are oldest as soon as they are ready would otherwise take urgent grants on top of its rate grants: with rate-tier grants left out, a weight-1 context went to 14.0 to 15.0% of the slots at 4:2:1:1 in the stimulus of ``share_early_beats``, against 12.5 plus or minus 2 points. Because every grant that raises the urgent lead is an op that executed, a context whose urgent lead is below its step is less than one executed op ahead of the least-served ready context, so urgent grants move a share by at most one op in any window.

The cases left out miss the wait by the cycles stated:

- each due or urgent op of another context that goes first adds its read cycles, two to six. Several urgent ops that can still be selected within their own wait of 12 - k go first, the longest wait as the oldest entry first, because each must issue its read cycles by its own O + 12. Ops of equal wait, and after them the urgent ops whose wait is already past 12 - k, go in the order of the rest of the arbitration (rate, lead, ready order). With two conflict-free urgent ops that became oldest in the same cycle the second is selected at a wait of 11 and traps at 21 cycles. With the order of the rest of the arbitration for every urgent op, an op with four read cycles that became oldest two cycles later could go first and leave a weight-1 op with three read cycles, oldest first, at a wait of 10 and 21 cycles. With the longest wait first for every urgent op, an op already late, such as a weight-1 op whose urgent lead kept it from the urgent rule until a wait of 14, could go first and make a second op late as well;
- a context a whole step ahead waits until other grants lower its urgent lead below its step, or a lower weight raises its step above it, and then for its late flags as the table above gives;
- an urgent convert op (see Convert ops below) whose source or destination banks meet the op's banks keeps the op from being selected until it turns urgent, and urgent convert groups may then take the op's first ports in two cycles at most, because those two cycles make the op due and a due op's first read cycle goes before every convert group. In each of those two cycles another op may take the free slot and hold it for up to six read cycles, so the op is selected by a wait of 24 - k (the slot free by 12 - k, then two such ops of six read cycles), and recorded 32 cycles after it became oldest, however many such convert ops there are;
- an aged load write or store read on the op's banks delays it until that request is served, at most 16 cycles after it turned aged.

Keeping converts off these ports does not break the convert's two-cycle chaining bound. A chained convert selected within two cycles of its producer's writeback reads its source from the bypass, not from the register file, so the rule delays only converts that read the register file, whose source came from a load, a convert or an older FMA result. Such a convert waits at most for the remaining read cycles of the op in the slot and the first read cycle of the urgent op.

For ops with bank conflicts the bound is not met at 4:2:1:1 for a weight-1 context when the ops of the other contexts have bank conflicts too, because it cannot be met together with the share target. In a stream of FMA ops each op becomes the oldest entry only when its predecessor commits, which for a predecessor selected in S' with k' read cycles is O = S' + k' + 8. An op selected in S with k read cycles then traps with a latency of (S + k + 8) - (S' + k' + 8) = (S - S') + k - k', exactly the gap between the two selects when the ops are alike. Every gap must therefore be at most 20 cycles. With three read cycles for every op, the slot grants at most 342 ops in a 1,024-cycle window, one every three cycles. A weight-1 context at 4:2:1:1 may take at most 14.5% of them, that is, 49 ops in the window and one op per 3 / 0.145 = 20.7 cycles on average, so some gap is at least 21 cycles. Gaps of at most 20 cycles would put at least 51 of its ops, 14.9% of 342, in every window. The share target stands. When only its own ops have bank conflicts, it is granted one op in eight, every 7 x 2 + 3 = 17 cycles on average, and without bank conflicts every 8 x 2 = 16 cycles, which leaves room.

An op with bank conflicts that becomes the oldest entry of an otherwise empty reorder buffer has w <= 9 available for three read cycles. At 4:2:1:1 with bank conflicts in every context, two other contexts can have urgent oldest ops of their own, holding the slot for up to six and four read cycles ahead of it, which gives w = 12 and a latency of 23 cycles. The bound is not met in that case either.

Convert ops
^^^^^^^^^^^

A CVT.N that traps has both groups to select when it becomes the oldest entry in cycle O, or it has already been selected, because the converts of a context issue in order and its older converts have committed. Its record appears six cycles after the select of its group 1 (read, the two convert stages, the done report, the trap and the record), so group 1 must be selected no later than O + 14.

A convert op is urgent from O+1 while it is the oldest entry of its context, its captured trap enable is set and it is predicted to overflow (see Exponent summary). CVT.W and MOV are never urgent. The convert queue entry carries the captured trap enable for this. An urgent group goes first in the convert pick, ahead of a group in the last cycle of its bypass window. Among urgent groups that can be selected in the same cycle the round-robin pointer decides, and the pointer stays on an op after its group 0, so group 1 follows as soon as it can be selected. An urgent op whose next group cannot be selected in a cycle, because its write buffer is full or a port is taken, does not keep the unit, and another urgent op goes in that cycle. While an op is urgent:

- no new FMA op is granted that writes the bank of its destination, nor, while its next group has its source ready, one whose read cycles use a bank that its remaining groups read. Neither claim holds an FMA op whose registered urgent flag is set (see Trap latency), due or not, and a due op that is not urgent is held like any other;
- its register-file reads meet FMA and memory reads as the read-port meetings of Pipeline and budgets give. Because of the claim, a new FMA op that reads its source banks is an urgent op, and when its first read cycle meets one of its groups, the op goes first only once it is due.

From O+1 the op's next group is selected in every cycle except one in which an FMA read cycle takes one of its source ports, another urgent group is selected, or a case left out below applies. The FMA read cycles on those ports after O belong to the op selected in O or holding the slot then, which has at most five read cycles left, and to FMA ops of other contexts selected after O with their urgent flag set, because the claim holds every other op that reads the banks of the remaining groups, from O+1 on, since every source of the oldest entry is ready. An urgent FMA op is its context's oldest entry, so its read cycles go first, up to six, its first read cycle included when it is due. With u such FMA ops, which include an op whose urgent flag is a cycle early, and the groups of v urgent convert ops of other contexts selected ahead of the op's, group 1 is selected by O + 7 + 6u + 2v and the record appears by O + 13 + 6u + 2v. That is O+13 with neither, O+19 with one urgent FMA op or with urgent convert ops in all four contexts, and O+25 with an urgent FMA op ahead of three other urgent convert ops. The bound of 20 cycles therefore holds while 6u + 2v is at most 7.

The cases left out miss that bound by the cycles stated:

- a full write buffer on a destination half holds a group until one entry is written. New FMA selects that write the bank are held from O+1, except those of urgent FMA ops, so the last FMA writeback booked before then passes by O+12, and group 1 is selected by O+13 and recorded by O+19 when no other convert op and no urgent FMA op is selected after O. Each urgent FMA op selected after O adds up to six read cycles when it reads the op's source banks, as above, and the two cycles of its writebacks when it writes that bank. Each load write to the destination half that has waited eight cycles adds up to two cycles, one for its own write and one because no drain is booked while it waits, so none follows in the cycle after its write;
- an aged store or index read on a source port delays the group until it is served.

The urgent groups cost the other contexts little. A chained group of another context that an urgent group passes waits a cycle, or reads the register file if its bypass window has closed, and counts as waiting for a busy unit in the convert-latency check. An FMA op whose banks meet an urgent convert op waits for its two groups. Ops whose data stay below 2^127 are never urgent.

Arbitration and isolation
-------------------------

The FMA slot is granted per op by start-time fair queuing over a system virtual time, with a reserved-rate tier ahead of it.

Each context has a lead, the virtual time by which its last grant ends after the system virtual time. A grant adds the op's step, 1024 divided by the context's weight and rounded to an integer, to the context's lead. At every grant the system virtual time moves up to the smallest lead among the contexts with a ready op, and every lead falls by that amount, down to zero. Ordering by the smaller lead is ordering by start time, since a backlogged context's next op starts where its last op ended. A context that has had no ready op for a while returns level with the least-served ready context, so it cannot bank a share, and a context that becomes active starts at lead zero.

Each context also has a deficit counter at its reserved rate, the allowance. The reserved rate is the context's weight over the sum W of the four weights, of one op every two cycles. The allowance gains the context's weight every cycle and pays 2W for each op granted. It is capped at one op (2W) and floored at four ops owed (-8W). A context whose allowance is positive is within its rate.

Among the contexts with an eligible op, the order is:

1. a head op that is due after convert reads held it off (the lowest-numbered context among several);
2. an urgent op, which has been its context's oldest entry for eight cycles without a select, less its own overrun and the longest overrun of the other contexts' head ops (read cycles less two), unless its context's urgent lead (see Trap latency) is already a whole step or more. Among several urgent ops those whose wait is at most 12 less their read cycles go first, the one that has waited longest as its context's oldest entry first, with waits counted up to 15 cycles. Ops of equal wait, and the urgent ops already past that wait, go in the order below;
3. a context within its rate;
4. the smaller lead;
5. the op that has been ready longest, then round robin from the context after the last grant.

An FMA op is ready when the sources of both its groups are ready, so its groups stay consecutive. Weights are 4-bit and a written 0 is stored as 1. A weight change takes effect from the cycle in which the new weight is in CTRL. In that cycle the allowances of all contexts earn the new weights, pay the new price 2W and are clamped to the new range, and the next grant of the changed context adds the step of its new weight. Leads already accumulated are kept.

A round-based deficit order was not kept. Deficit round robin serves the contexts in turn, each spending a quantum of ops in proportion to its weight, which at 4:2:1:1 is four, two, one and one ops, or sixteen slots a round. A context that turns ready just after its turn then waits for the quanta of the other three, up to seven ops or fourteen cycles for a weight-1 context at 4:2:1:1, even when it is within its rate. That wait alone breaks the trap-latency bound of a conflict-free op (14 + 10 cycles), and a trap that changes one context's quantum shifts every later round of the others. Start-time fair queuing interleaves the contexts op by op, and the rate tier never lets a context above its rate pass one within its rate. A context within its rate can still wait for the op in the slot, for due and urgent ops, for contexts within their rates with smaller leads and for kept turns, but never for a whole round of the others. The allowance is the only deficit state.

A grant is withheld, and the slot stays empty, when a context that goes before it turns ready while the granted op would still hold the slot. A context turns ready in the first cycle in which its head op can be selected, the cycle after the write of the last missing half of its sources. In every cycle the scheduler works out, for the head op of each context, whether it will turn ready in one to five cycles because every half that it still lacks has a write already scheduled: an FMA writeback booked in the reservation table (the consumer of a group whose last read cycle is L turns ready in L+8), or a convert group already selected (a group selected in s makes its consumer ready in s+5). The result is registered as one bit per cycle ahead for each context, so the grant reads those bits and compares no registers. The prediction is exact. A reservation is always written unless its context is flushed, nothing stalls a convert group after its select, and a convert result sets its ready bits in the cycle it leaves the unit, whether it is written directly or enters its write buffer (see Pipeline and budgets). Only a flush of the context cancels such a write, and the flush also removes the op. The head op that follows a granted one is predicted from the cycle after it becomes the head, which is early enough because the op granted holds the slot for at least two cycles. Readiness in the next cycle is also seen from the ready-bit sets of the cycle (an FMA writeback, a convert result as it leaves the unit and a load beat, but not a drain) and from a dispatch into an empty queue, and readiness in two cycles from an FMA writeback booked for the next cycle. The convert and load sets of a cycle are known in that cycle from registered state, because a convert result's set is known from the scheduler's own out stage, and a load write is a registered request of the memory path that the scheduler grants against the FMA writeback, the direct convert write and the drain booked a cycle ahead.

A grant in cycle g that holds the slot for k cycles, an op with k read cycles or a kept turn as long as the op it stands for, is withheld when a context that goes before it by rate or lead is predicted to turn ready in one of the cycles g+1 to g+k-1. The order is taken as it will stand in the predicted cycle. Leads do not change without a grant, and each allowance is taken with its weight added for every cycle up to then, so a context that will be within its rate by then counts as within it. Due and urgent ops are never withheld, and neither is an oldest entry whose context is a whole step ahead by its urgent lead. Such an op cannot turn urgent (see Trap latency), and when it waited for five-cycle predictions its trap record came 22 cycles after it became oldest in ``trap_isolation_equal_below_ack2`` with seed 4. Every other oldest entry turns urgent in time, and from then on it is not withheld. A held context keeps its predictions, because its kept turn stands for its op once the op is ready, and its predictions end only at its flush. The scheduler checker fails a prediction that is not met in its cycle while the context is not flushed, or that is met earlier, and a grant that is not exempt while a context that goes before it in the predicted cycle is predicted to turn ready within the grant's hold.

So a context within its rate whose last source comes from an FMA writeback or a convert group does not wait behind an op or kept turn granted before it turned ready. It can still wait in these cases:

- behind an op with six read cycles granted in the select cycle of the convert group, which is seen four cycles ahead and makes its consumer ready five cycles later;
- behind an op granted two or more cycles before a load beat, or before a dispatch into an empty queue of an op whose sources are already ready, which are seen one cycle ahead;
- behind another context's oldest entry whose context is a whole step ahead;
- behind due and urgent ops, and behind a context with an equal lead that has been ready longer;
- behind an op whose read cycles after its first are held by convert reads (see Read-port meetings), because the prediction counts the nominal read cycles;
- behind an op granted while it was withheld, because the order in the predicted cycle does not count grants made in between.

A held context keeps its turns. In each cycle of a hold it competes with an empty turn when its head op would compete without the hold: the op's sources are ready, no aged request blocks it, convert reads do not hold its first ports, and another context has an eligible op. When the empty turn wins, the slot stays empty for that op's read cycles, and the turn ends early in the cycle the hold ends without a flush. From its flush until its next FMA op is captured, a context that had FMA work in its queue or in the slot at the flush competes with an empty two-cycle turn in every cycle, because its readiness is no longer known. A context with no FMA op queued keeps no turns during a hold, and one whose trapping op was its last FMA op keeps none after the flush either, so its next op is not delayed past the trap-latency bound. Kept turns that start at an overflow writeback end at the flush or 32 cycles after the writeback, whichever comes first. Kept turns after the flush end when the handler's first FMA op is captured or when the context's TURN_LIMIT register allows no more (see the interface document, section APB registers), 256 cycles after the flush from reset, and a limit of 0 keeps none after the flush. An empty turn is charged to the context's lead and allowance like an op. The other contexts then find the held context's turns where its ops would have competed, during the hold exactly and after the flush as far as a ready two-slot op stands for the ops it had.

The kept turns stay at full length although every write now gives its notice. The notices protect a context within its rate, whichever context holds the slot. They do not protect a context above its rate, which shares the slots that the rate tier leaves with the trapping context by lead. Each turn of the trapping context that is handed to such a context moves its ops earlier, and a chained stream carries the gain on to every later op. In the below-share isolation case at 4:2:1:1, context 3 runs a dependent chain that asks for about 22% of the slots at weight 1. In the top-level isolation tests with h = 0 (see below) and the mark computed by the test above, it moved by -14 to +6 cycles without kept turns, by -29 to +5 with one-cycle empty turns, and by -22 to +2 with kept turns after the flush only, against 0 to 0 with the kept turns specified here.

The convert is granted round robin among ready groups, except that an urgent group (see Trap latency) goes first, then a group in the last cycle of its bypass window, and group 1 of an op follows its group 0. Its register-file reads take their ports as the read-port meetings of Pipeline and budgets give.

A flooding context is held back in four places. Rename is round robin, so it waits at most three cycles for another context. The register rule keeps every other context's reserve. The FMA arbitration limits its share to its weight and puts it behind every context within its rate. Its load beats wait in its own part of the landing RAM, so they never block the shared load stream. A trapping context releases its resources in one cycle and touches no other context's state.

The flooding bound is stated per op. While one context writes ops as fast as the core contract allows, with traps enabled and taken, an op of another context that is at or below its share takes at most 8 cycles longer from the cycle it reaches the head of its issue queue to its retire pulse than the longest such latency of the same stream with the flooding context idle.

The 8 cycles do not cover a load or store whose bank half another context's converts or moves keep busy. Load writes and store reads take only the port cycles that the FMA and the convert leave, so such a request is served by the aged-request rule (see Pipeline and budgets). A load write that has waited eight cycles as the request of the write-request buffer keeps the convert groups selected from then on, and new drain bookings, off its bank half. The port can then be taken for four more cycles, by groups selected before, which choose their direct write at the select and make it four cycles later, and by a drain booked a cycle ahead, so the beat is written at most 8 + 4 = 12 cycles after it became the request. An aged store read keeps the reads of convert groups selected from then on off its port, and a group reads in the cycle after its select, so the read is made at most 8 + 1 = 9 cycles after it became the request. The two beats of a load and the two reads of a store are requested in turn, each counting its own wait, so for such a load the bound is 8 + 2 x 12 = 32 cycles and for such a store 8 + 2 x 9 = 26 cycles, as long as no older request waits ahead of theirs.

Isolation. The isolation target is measured with a handler of fixed behaviour in the trapping context's core. It sees the trap record in its first cycle and pulses ``trap_ack`` h cycles later (h is the acknowledge delay, a parameter of the test). From the cycle after the acknowledge it writes again, in order, every op that it had written after the trapping op, and it does not write the trapping op again. The trap-free run writes the same ops with trapping disabled.

A trap moves no commit of a context that stays within its rate, except by the waits behind an op granted before that context turned ready that the predictions leave (listed above), by a kept turn after the flush where the trapping context would not have competed, or by the changes of register placement and of register-write cycles described at the end of this section. A context above its rate sees the trapping context's kept turns where its ops would have competed during the hold, and as a ready two-slot op after the flush. The lane time that the trap wastes is what the trap run spends on the FMA slot beyond the trap-free run: the read cycles of younger FMA groups that executed, were squashed and are written again by the handler, plus the empty cycles of kept turns. The trapping op's own read cycles are spent in both runs, because the handler does not write it again, so they are not counted. A handler that wrote it again would add them. When the lanes are busy every cycle and the trapping context ends its stream first, the others' last commits move later by exactly the wasted time, because the same work then finishes that much later. No arbitration order changes this sum, so it comes down only by wasting less lane time. Handing the turns to the others instead does not move backlogged contexts earlier for long, because the trapping context's allowance grows while it is away, up to one op, and puts it ahead again when it returns, so it takes those slots back. A context above its rate that runs a chain is moved earlier instead, by up to 14 cycles in the below-share case at 4:2:1:1 with h = 0, which is why the turns are kept.

Neither the mark nor the select hold shortens the wasted time, because the turns that they empty are still kept. The trapping context owns its share of the slot from the cycle after the trapping op's last read cycle, L1+1, until its handler's next FMA op is captured. With the trapping op the oldest entry at its writeback, the flush and the trap record come in L1+9, the acknowledge in L1+9+h, the first op written again in L1+10+h, renamed in L1+11+h and captured at its end, so the kept turns after the flush last h+3 cycles. With all four contexts backlogged the wasted time is the trapping context's share of the slot from L1+1 through L1+11+h, about (h + 11) x w0 / W cycles: 5.5, 6.5, 13.5 and 37.5 cycles for h = 0, 2, 16 and 64 at 4:2:1:1, where context 0 has half the slot, or 6, 8, 14 and 38 cycles rounded up to whole two-cycle turns. Before the select hold, a younger op that slipped past the mark spent part of the same turns on read cycles that were squashed, so the sum was the same.

TURN_LIMIT covers every handler that acknowledges within 253 cycles at its reset value. Such a handler leaves the other contexts' grants as they would be in the trap-free run while it is away, and when its ops return, the trapping context's lead and allowance are those it would have had, so it neither banks credit nor loses its place. A handler that acknowledges later leaves the slot to the others from the limit on, and they move earlier by what they take of its share. With a limit of 32 cycles and h = 64, context 0 returned with its lead at zero and one op in hand, went ahead of a context above its rate and moved it by +5 and +6 cycles in the below-share cases. A core that never acknowledges costs its own context TURN_LIMIT cycles of its share after each trap.

The bound on the shifts follows from where the wasted time falls:

.. list-table::
   :header-rows: 1

   * - case
     - shift of contexts 1 to 3, h + 3 within TURN_LIMIT
   * - contexts 1 to 3 below their share, either weight set
     - none from the trap itself, because the lanes have idle cycles and the others find context 0's turns where its ops were. The grant effects named above remain: the waits behind an op granted before a context turned ready that the predictions leave, and a kept two-cycle turn after the flush where context 0 would not have competed or where its op had more read cycles. A context that holds its whole register share can also see its registers placed in other banks and its convert results written in other cycles, as described below.
   * - all four backlogged, context 0's stream ends last
     - none from the arbitration, because the wasted time falls on context 0's own last ops.
   * - all four backlogged, context 0's stream ends first
     - later by up to the wasted time for every op after context 0's stream ends, because context 0 still has that much work when its trap-free stream has ended, and by up to one op period more for the op of each context that meets context 0's last ops, when the order among the others changes.

At 4:2:1:1 context 0 has half the slot and ends first, so the isolation target of 4 cycles cannot be met with all four backlogged for any handler. The lane time that context 0 cannot use between L1+1 and its handler's return either goes to the others, which moves them earlier while it is away, or stays empty, which moves them later once context 0 ends first, and it is at least (0 + 11) / 2 = 5.5 cycles, six in whole turns. At 1:1:1:1 context 0 ends first when its ops have fewer read cycles than the others', and the wasted time of (h + 11) / 4 cycles then exceeds 4 cycles from h = 6 on. The turns are kept because handing them over moves the contexts above their rate earlier for the rest of the run, which the below-share cases do not allow.

A trap can also change the work of the other contexts. Rename places a result in bank r mod 4 only while that bank has a free register, and otherwise in the lowest bank that has one. When the active contexts together hold every shared register, only the reserves of the idle contexts stay free, and a bank runs out whenever the results in flight crowd it. The rollback returns every register of the trapping context at once, and its handler takes registers again later, so the free registers per bank differ between the two runs, other contexts' results land in other banks, and their ops have a different number of bank-conflict read cycles. A dependent chain carries every such read cycle on to its later ops.

With all four backlogged this changes the work by much more than the wasted time. In ``trap_isolation_equal_backlog_ack16`` and ``trap_isolation_equal_backlog_ack64`` with seed 2 (1:1:1:1), contexts 1 to 3 issued the same 300 FMAW.VV each in 2,286 read cycles in the trap-free run and in 2,178 after a trap with h = 16, and in 1,940 with h = 64, and their last commits moved up to 70 and 347 cycles earlier.

It also moves a context below its FMA share. In the ``trap_isolation_*_chain_*`` tests only contexts 0 and 1 are active, each holds its register share (14 and 14 registers at 1:1:1:1, 18 and 10 at 4:2:1:1), and the four free registers are those kept for contexts 2 and 3. Context 1 runs the chain FMAW.VV v0:v1 = v18 x v19 + v0:v1, CVT.N v20 = v0:v1, FMAW.VV v2:v3 = v20 x v17 + v2:v3, CVT.N v18 = v2:v3, which places two of every six results in bank 0 and two in bank 2, while context 0's results fill all four banks alike. Banks 0 and 2 therefore run out. A spilled convert result always lands in a bank that its consumer reads in the same read cycle, and a spilled accumulator often does, which costs one more read cycle. At 1:1:1:1 with h = 0, context 1 placed 38 results outside their bank in the trap-free run and 22 after the trap, its FMA ops took 150 and 139 read cycles, and its commits moved by -7 to +3 cycles. At 4:2:1:1 with h = 64 the read cycles were 149 and 152, but they fell on other ops, and the commits moved by -9 to 0 cycles. No arbitration rule changes this. The predictions remove the other cause in these tests. Without them, context 1's FMA ops waited in the trap-free run behind an op of context 0 with three or four read cycles, granted two or more cycles before they turned ready, 7 to 28 times per run in the chain tests and in the ``trap_isolation_*_stream_*`` tests, where the trap run often had a shorter op or none in that place. With them no such wait remains, and in all twenty chain, stream and pairs runs every change in the select cycle of one of context 1's FMA ops against the trap-free run equals the change in the read cycles of its previous FMA op, which comes from register placement.

Two placement rules that keep each context's banks apart from the others' were measured and not kept. With no spill, where an op waits for a free register in bank r mod 4, the chain took 120 read cycles in both runs and moved by 0 to -2 cycles for h up to 64, but a context alone that writes every convert into bank 0 kept its lanes busy in only 70.7% of cycles, and the below-share isolation runs at 1:1:1:1 moved by up to +9 and -7 cycles. An op then waits while another context holds the spare registers of its bank. With each bank's spare registers divided among the active contexts by weight, where an op waits while its context's part of its bank is full, the chain also moved by 0 to -2 cycles, but a weight-1 context beside a weight-4 flooding context at 4:2:1:1 gets one register of each bank and took up to 29 cycles longer than alone, against the flooding bound of 8.

The kept turns stand for the trapping context's grants, not for its register writes. While the trapping context is away its FMA writebacks are missing, so a convert result of another context that met one of them in its bank half in the trap-free run is written directly in the trap run. It sets its ready bits, its readiness notice and its exponent summaries in the cycle it leaves the convert unit in both runs, because a buffered result sets them as the direct write would have, and its op commits in the same cycle in both runs (see Pipeline and budgets). Only its drain moves, which changes the cycles in which its bank half's write port is free for other buffered results and load writes, and the aging and stall rules of the buffers.

Memory path
-----------

Load beats pass a registered skid stage and land in a 64 x 256 landing RAM, sixteen beats per context, behind the RAM wrapper. Each LD written on an issue port gets the next number in its context's load order, whether it is accepted, dropped or discarded. Beats are counted per context in arrival order, two to an LD, so every beat belongs to one number. Beats of LDs that will never execute (dropped, discarded or squashed) are dropped on arrival, and a trap empties the context's landing area, so older accepted LDs always receive their own data. Landed beats are matched to the context's renamed LDs in order and written, one half per beat, into free write slots. Each write sets its half's ready bit, so an FMA can chain on beat 0. A flushing context takes no landing read, and its entries leave the three-entry write-request buffer in the flush cycle while the others close up behind the head, so a trap costs the other contexts no load-write cycle.

The strided and indexed ops are memory ops of the load-store unit, which computes their addresses (load-store document, section Memory ops). Inside the memory path an LDS or LDX is an LD and an STS or STX is an ST, and LD in this section stands for every load op and ST for every store op. An LDX or STX also reads its index register, vb or the pair vb:vb+1, and sends it as an index packet on ``m_axis_index`` in the order of the context's indexed ops. Its packet starts when every older entry of its context is done, so that its index registers hold their values or a write buffer holds them for its reads (see Pipeline and budgets), and when its context holds index credit for the whole packet. One packet is read at a time, and its two or four reads take turns with store reads at the store read port. The load-store unit answers an indexed op only after its packet, so the op itself is never done before its packet starts. Every indexed op written on an issue port is owed a packet, so an op that was dropped, discarded or illegal, or was squashed before its packet started, is sent a one-beat void packet, and a packet that has started is finished through a rollback. Every store op written on an issue port is owed a store check on ``s_axis_check``. Checks arrive in the order of the context's store ops, are held until their store is renamed, and are dropped at their position for stores that will never execute, as load beats are.

An ST waits until its check has arrived with no fault bit and it is the oldest entry of its context, or until its check has arrived clean and the entry just older than it is an ST that has already read its register, then reads its two halves through the store read port and places both beats in the output buffer, which drives ``m_axis_store``. In both cases every older op of the context is done and can no longer trap, and the store itself cannot trap, so every ST that reaches the stream retires and no store of a squashed or faulting op reaches it, and back-to-back stores of one context stream without waiting for each commit. Back-to-back loads and back-to-back stores each sustain one beat per cycle while the other side is ready.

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
   * - load beat or store check with fault bits
     - precise trap with cause memory fault when the op is oldest and done
   * - load beat with TLAST on the wrong beat
     - load-protocol error bit set; the beat is used by position
   * - APB access to an unmapped address
     - PSLVERR, read data zero, no effect

Reset
-----

Reset is synchronous and there is one clock domain, so one reset covers the whole block, including both streams, the issue, trap and retire ports and APB. All control state is reset. Register-file and landing-RAM contents are not, so an architectural register read before any write returns an undefined value, and the reference model treats it as unknown.

Configuration
-------------

The block is sized by a few primary counts in ``rtl/jv_defs.vh``: contexts, architectural and physical registers, banks, reorder-buffer depth, issue and unit queue depths, the issue queue's almost-full free count, lanes, landing depth per context and the register reserve. Every width and field position of the buses and tags is derived from them, and each count can be overridden by a define (``+define+JV_CTX_N=2`` or ``-DJV_CTX_N=2``). At reset architectural register r of context c maps to physical register c x JV_AREG_N + r, and the registers from JV_CTX_N x JV_AREG_N up are free. The shared registers of the allocation rule are the free count less the reserves of all contexts, JV_PREG_N - JV_CTX_N x (JV_AREG_N + JV_RESERVE).

The counts must meet the rules below, which hold at any size with the counts put in. A count that breaks a rule stops elaboration in ``jv_config_check``, which then instantiates a module that does not exist and whose name states the rule. Verilator, slang and Yosys all stop on it with that name in their message.

.. list-table:: Configuration rules
   :header-rows: 1

   * - rule
     - reason
     - module instantiated when broken
   * - JV_CTX_N is a power of two
     - the round-robin pointers wrap at a power of two
     - ``jv_config_error_contexts_not_a_power_of_two``
   * - JV_CTX_N <= 4
     - STATUS has its trap bits from bit 0 and its idle bits from bit 4
     - ``jv_config_error_more_than_four_contexts_in_status``
   * - JV_AREG_N is a power of two
     - every value of an op's register field must name a register, and every even register an odd neighbour
     - ``jv_config_error_architectural_registers_not_a_power_of_two``
   * - JV_AREG_N >= JV_BANK_N
     - rename takes a result's preferred bank from the low bits of its architectural register, and the registers mapped at reset then fill whole rows
     - ``jv_config_error_fewer_architectural_registers_than_banks``
   * - JV_BANK_N is a power of two
     - a physical register number is its row above its bank
     - ``jv_config_error_banks_not_a_power_of_two``
   * - JV_BANK_N >= 4
     - a pair's preferred banks are 2k and 2k + 1, where k is taken from the bank bits of its even register above the lowest, and k needs at least one bit
     - ``jv_config_error_fewer_than_four_banks``
   * - JV_PREG_N is a multiple of JV_BANK_N
     - every bank has the same rows
     - ``jv_config_error_physical_registers_not_a_multiple_of_banks``
   * - JV_PREG_N / JV_BANK_N <= 64
     - a bank half is built from ``fakeregfile_64x64`` macros, which have 64 rows
     - ``jv_config_error_bank_over_64_rows``
   * - JV_PREG_N / JV_BANK_N >= 9
     - the free list finds a bank's lowest and highest free rows in groups of eight rows and needs at least two groups
     - ``jv_config_error_bank_under_9_rows``
   * - JV_RESERVE >= 2
     - the first allocation rule must admit a widening op, which takes two registers, of a context that holds none
     - ``jv_config_error_reserve_below_two_registers``
   * - JV_PREG_N >= JV_CTX_N x (JV_AREG_N + JV_RESERVE)
     - the registers mapped at reset must fit, and those free at reset must cover the reserves of all contexts
     - ``jv_config_error_physical_registers_below_mapped_and_reserved``
   * - JV_ROB_N, JV_IQ_DEPTH, JV_UQ_DEPTH and JV_LAND_DEPTH are powers of two
     - their pointers wrap at a power of two
     - ``jv_config_error_reorder_depth_not_a_power_of_two``, ``jv_config_error_issue_queue_depth_not_a_power_of_two``, ``jv_config_error_unit_queue_depth_not_a_power_of_two`` and ``jv_config_error_landing_depth_not_a_power_of_two``
   * - 0 <= JV_IQ_AFULL_FREE < JV_IQ_DEPTH
     - ``issue_afull`` must rise by the time the queue is full and fall when it drains, or a core that keeps the core contract loses ops or stops writing
     - ``jv_config_error_almost_full_free_not_below_issue_depth``
   * - JV_LANE_N >= 4
     - a register half must be at least 64 bits, the width of one macro
     - ``jv_config_error_fewer_than_four_lanes``
   * - JV_CTX_N x JV_LAND_DEPTH <= 64
     - the landing RAM has the 64 rows of one macro
     - ``jv_config_error_landing_ram_over_64_rows``

The register rules keep renaming as at full size. The free list starts with every context's reserve and always keeps the unused reserve of every context, so an op that fits its context's reserve never waits for a register, and a context that holds none can rename any op. The free count is a multiple of the banks and so of four, and the sums that rename compares with a reserve or with the free count, at most the free count plus two, therefore fit the width of the free count.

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
     - 100, 15 and 17 bits
     - 92, 13 and 16 bits
     - 92, 13 and 14 bits
   * - landing RAM rows
     - 64
     - 32
     - 32
   * - APB context blocks
     - 0x100 to 0x1FF
     - 0x100 to 0x17F
     - 0x100 to 0x17F

In both smaller builds each bank half keeps its ``fakeregfile_64x64`` macros side by side (four for a 256-bit half, one for a 64-bit half), of whose 64 rows 24 are used instead of 40, so the 64-row macros still fit. The op word and the decoded op keep their widths, because the architectural register count does not change. The STATUS register keeps its field positions.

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
     - four contexts backlogged with FMAW streams at weights 1:1:1:1; each context's share of FMA ops (the streams follow the bank rule, so every op holds the slot for two cycles) in every sliding 1,024-cycle window after the first within 25% plus or minus 2 points
   * - weighted share
     - as above at 4:2:1:1, within 50/25/12.5/12.5 plus or minus 2 points
   * - trap isolation
     - the same stimulus with and without a trap in context 0, at equal and 4:2:1:1 weights; no op of contexts 1 to 3 commits more than 4 cycles earlier or later
   * - trap latency
     - oldest to trap valid at most 20 cycles in every overflow and illegal trap at equal or 4:2:1:1 weights
