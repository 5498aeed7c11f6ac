Interface
=========

Joinville-VPU has one clock (``clk``, 400 MHz) and one synchronous active-low reset (``rst_n``). Every port is sampled on the rising edge of ``clk``. Ports that carry one field per context are packed, context 0 in the least significant slice (for example ``issue_op[51*c+50:51*c]`` belongs to context ``c``).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - signal
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low; also ARESETn of both streams
   * - ``issue_wr_en``
     - in
     - 4
     - one per context: write the op on ``issue_op`` into the context's issue queue
   * - ``issue_op``
     - in
     - 4 x 51
     - op word per context (see `Op word`_)
   * - ``issue_afull``
     - out
     - 4
     - almost-full per context (see `Core contract`_)
   * - ``trap_valid``
     - out
     - 4
     - a trap record is pending for the context
   * - ``trap_cause``
     - out
     - 4 x 2
     - 1 overflow, 2 illegal op, 3 load fault
   * - ``trap_tag``
     - out
     - 4 x 8
     - tag of the trapping op
   * - ``trap_element``
     - out
     - 4 x 5
     - lowest overflowing element, or lowest faulting 16-bit slot of a load; 0 for an illegal op
   * - ``trap_flags``
     - out
     - 4 x 5
     - flags of the trapping op (0 for an illegal op or a load fault)
   * - ``trap_ack``
     - in
     - 4
     - one-cycle acknowledge of the pending trap record
   * - ``retire_valid``
     - out
     - 4
     - one pulse per committed op
   * - ``retire_tag``
     - out
     - 4 x 8
     - tag of the committed op
   * - ``retire_flags``
     - out
     - 4 x 5
     - flags of the committed op, as merged into the accrued flags
   * - ``s_axis_load_tvalid``
     - in
     - 1
     - load beat valid
   * - ``s_axis_load_tready``
     - out
     - 1
     - load beat accepted
   * - ``s_axis_load_tdata``
     - in
     - 256
     - one half of a register: 16 bf16 or 8 fp32 elements
   * - ``s_axis_load_tid``
     - in
     - 2
     - context of the beat
   * - ``s_axis_load_tlast``
     - in
     - 1
     - high on the second beat of a load
   * - ``s_axis_load_tuser``
     - in
     - 16
     - element-fault mask, one bit per 16-bit slot of the beat
   * - ``m_axis_store_tvalid``
     - out
     - 1
     - store beat valid
   * - ``m_axis_store_tready``
     - in
     - 1
     - store beat accepted
   * - ``m_axis_store_tdata``
     - out
     - 256
     - one half of the stored register
   * - ``m_axis_store_tid``
     - out
     - 2
     - context of the store
   * - ``m_axis_store_tlast``
     - out
     - 1
     - high on the second beat of a store
   * - ``s_apb_*``
     - in/out
     - 
     - APB4 completer: ``psel``, ``penable``, ``pwrite``, ``paddr`` (12), ``pwdata`` (32), ``pstrb`` (4), ``pprot`` (3, accepted and ignored), ``prdata`` (32), ``pready``, ``pslverr``

Op word
-------

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 3:0
     - opcode
     - see the opcode table
   * - 6:4
     - rm
     - rounding mode: 0 RNE, 1 RTZ, 2 RDN, 3 RUP, 4 RMM, 7 DYN; 5 and 6 are reserved
   * - 11:7
     - vd
     - destination register (pair base for a two-register destination)
   * - 16:12
     - va
     - first source (pair base for CVT.N)
   * - 21:17
     - vb
     - second source
   * - 26:22
     - vc
     - accumulator (pair base for FMAW)
   * - 42:27
     - scalar
     - bf16 scalar of FMAW.VF
   * - 50:43
     - tag
     - opaque to the block, returned on the retire and trap ports

.. list-table::
   :header-rows: 1

   * - opcode
     - op
     - operation
     - must be even
   * - 0
     - FMAW.VV
     - vd:vd+1 (fp32) = va (bf16) x vb (bf16) + vc:vc+1 (fp32)
     - vd, vc
   * - 1
     - FMAW.VF
     - vd:vd+1 (fp32) = va (bf16) x scalar (bf16) + vc:vc+1 (fp32)
     - vd, vc
   * - 2
     - FMA.VV
     - vd = va x vb + vc, all fp32
     - 
   * - 3
     - CVT.N
     - vd (bf16) = narrow(va:va+1 (fp32))
     - va
   * - 4
     - CVT.W
     - vd:vd+1 (fp32) = widen(va (bf16))
     - vd
   * - 5
     - MOV
     - vd = va
     - 
   * - 6
     - LD
     - vd = two beats of the load stream
     - 
   * - 7
     - ST
     - two beats of va to the store stream
     - 

Fields an op does not use are ignored. Opcodes 8 to 15, rounding modes 5 and 6, and an odd register where the table asks for an even one make the op illegal. The rounding mode is checked for every op. The full semantics are in the architecture document, section Instructions.

Core contract
-------------

Each context's issue queue holds eight ops. ``issue_afull[c]`` is decoded from the queue's count register and is high when three or fewer entries are free, from the trap of the context until and including the cycle of its ``trap_ack``, and during reset. Counted from the first cycle in which ``issue_afull[c]`` is high, that cycle included, a core writes at most three ops while it stays high. A core that keeps this rule never loses an op to a full queue. A write to a full queue is dropped and sets the context's issue-overflow error bit.

An op written in cycle t is visible to rename in cycle t+1. Configuration written over APB in a transfer that completes in cycle t (rounding mode for DYN, overflow trap enable) applies to every op written from cycle t+1. Ops written in cycle t or earlier use the earlier value.

``trap_valid[c]`` rises the cycle after the trap and stays high, with its record fields stable, until the cycle in which ``trap_ack[c]`` is high. An acknowledge while ``trap_valid[c]`` is low is ignored. Every op of the context written before ``trap_valid[c]`` rose that has not retired by then never retires: it is squashed. Every op written while ``trap_valid[c]`` is high, the acknowledge cycle included, is discarded and counted. The core must pulse ``trap_ack[c]`` only after the last op that it launched before it saw ``trap_valid[c]``, so that no op launched ahead of the trap survives it. Ops written after the acknowledge cycle execute normally against the rolled-back state.

``retire_valid[c]`` pulses once per committed op, in program order, the cycle after the commit. Illegal and trapping ops never retire. Retire pulses of a context all come before its ``trap_valid`` rises.

Load-store unit contract
------------------------

Loads:

- For every LD that its core writes on the issue port, whether it is accepted, dropped at a full queue or discarded during a trap, the load-store unit delivers exactly two beats with TID equal to the context, in the order the LDs were written. Beat 0 is half 0 (bits 255:0) of the destination and beat 1 is half 1. TLAST is high on beat 1.
- Beats of different contexts may interleave at any beat. A beat of an LD is never sent before the cycle after that LD was written.
- At most 31 LDs of one context may be written and not yet fully delivered.
- TUSER bit s of beat b reports a fault on 16-bit slot s of that beat. A faulting LD traps with cause load fault when it becomes the oldest op of its context and both beats have arrived; the element is the lowest faulting slot over both beats, 16b + s.
- TLAST on the wrong beat sets the context's load-protocol error bit. The beat is still used by its position.
- Beats for LDs that were dropped, discarded or squashed are accepted and discarded at their own position in the context's load order, so older accepted LDs still receive their own data.
- ``s_axis_load_tready`` drops only for short write-port contention or when the arriving beat's context already holds sixteen beats that its LDs have not taken.

Stores:

- An ST issues only when every older op of its context has completed without a trap (it is the oldest op, or the op just older is an ST that has issued). It reads its register and sends two beats, half 0 then half 1, with TID equal to the context and TLAST on beat 1. The two beats of one store are adjacent on the stream.
- Every ST that retires sends both beats, even if the stream stalls after the retire pulse. An ST that is squashed or discarded sends nothing. At a trap the load-store unit cancels the address of every ST of the context that has no retire pulse, including those discarded while the trap is pending, and matches store packets to addresses per context in retire order.
- Stores of one context leave in program order. Stores of different contexts leave in the order they issue.

Reset
-----

While ``rst_n`` is low, ``issue_afull`` is high, ``s_axis_load_tready`` and ``m_axis_store_tvalid`` are low, every trap and retire output (fields included, from the second reset cycle) is zero and ``s_apb_pready`` is low, so no transfer completes. The cores and the load-store unit are reset with the block. A beat owed for an LD written before reset is never sent after it, and a store packet cut by reset is not resumed. In the first cycle after ``rst_n`` rises every port accepts a transfer. Every control register is reset. The register file is not, so a register read before any write returns an undefined value.

APB registers
-------------

The block is an APB4 completer with no wait states: ``s_apb_pready`` is high in every access phase outside reset. Addresses are byte addresses, and every register is 32 bits wide at a word-aligned address. An access to any address not in the tables, including an unaligned one, completes with ``s_apb_pslverr`` high and read data zero, and has no effect. A write to a read-only register is ignored without an error. Writes honour ``s_apb_pstrb`` per byte lane.

.. list-table:: Block registers
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x4A560100
     - block identifier
   * - 0x004
     - STATUS
     - RO
     - 0x000000F0
     - [3:0] trap pending per context, [7:4] idle per context (issue queue and reorder buffer empty, no trap pending)

Each context c has a block of registers at 0x100 + 0x40 x c.

.. list-table:: Context registers (offset within the context block)
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00
     - CTRL
     - RW
     - 0x00000001
     - [3:0] weight (a written 0 is stored as 1), [8] overflow trap enable, [18:16] rounding mode used for DYN (a write of 5, 6 or 7 leaves the field unchanged)
   * - 0x04
     - FLAGS
     - W1C
     - 0
     - [4:0] accrued flags NX, UF, OF, DZ, NV
   * - 0x08
     - ERROR
     - W1C
     - 0
     - [0] issue overflow (a write to a full queue), [1] load protocol (TLAST on the wrong beat)
   * - 0x0C
     - TRAP_INFO
     - RO
     - 0
     - record of the latest trap: [1:0] cause, [15:8] tag, [20:16] element, [28:24] flags, [31] trap pending
   * - 0x10
     - TRAP_COUNT
     - RO
     - 0
     - traps taken
   * - 0x14
     - OPS_ACCEPTED
     - RO
     - 0
     - ops written into the issue queue
   * - 0x18
     - OPS_DISCARDED
     - RO
     - 0
     - ops discarded while a trap was pending
   * - 0x1C
     - FMA_SLOTS
     - RO
     - 0
     - cycles in which a read cycle of the context's FMA op issues or is held back by convert reads; an empty kept turn is not counted
   * - 0x20
     - CVT_GROUPS
     - RO
     - 0
     - convert groups selected
   * - 0x24
     - AFULL_CYCLES
     - RO
     - 0
     - cycles with ``issue_afull`` high outside reset
   * - 0x28
     - FMA_LOST
     - RO
     - 0
     - cycles in which another context's FMA read cycle issues or is held back while the context has a ready head FMA op that no mark holds
   * - 0x2C
     - TURN_LIMIT
     - RW
     - 0x00000100
     - [9:0] cycles after a flush of the context in which it keeps its FMA turns, 0 for none

Counters are 32 bits and wrap. The C header ``sw/jv_regs.h`` gives the same map.

The weight sets a context's share of the FMA slots, its weight over the sum of the four weights while all four have FMA work. The slots are granted by start-time fair queuing over a system virtual time, and each context also keeps a deficit counter at its reserved rate, which puts a context within its rate ahead of the others. A new weight is used by the deficit counters from the next cycle and by the context's virtual time from its next grant (architecture document, section Arbitration and isolation).

After a trap a context that had FMA work queued or issuing keeps its FMA turns, left empty, from its flush until the first FMA op written by its handler is captured, so that the other contexts find its turns where its ops would have been. TURN_LIMIT ends the kept turns that many cycles after the flush if the handler has not returned by then, and a limit of 0 keeps none after the flush. A written limit is used from the next cycle, and a run of kept turns that is already as long as the new limit ends then.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - what meets in one cycle
     - outcome
   * - W1C of FLAGS and a retire of the same context
     - next value is (FLAGS and not written ones) or the retired op's flags, so a committed flag is never lost
   * - W1C of ERROR and a new error of the same context
     - the new error bit is set
   * - APB write of CTRL and an op written on the issue port
     - the op uses the value before the write
   * - write on the issue port and ``trap_ack`` of the same context
     - the op is discarded
   * - write on the issue port of a full queue
     - the op is dropped, the error bit is set, its LD beats are discarded at its position
   * - traps in several contexts and commits in others
     - all take place; each context's rollback touches only that context
   * - an FMA writeback and a convert write or load beat on one bank half
     - the FMA writes; the other waits in its buffer (see the architecture document, section Pipeline and budgets). A convert result that has waited three cycles holds new FMA selects that would write its bank off, except an urgent op's, and sends every convert result selected after that for its half into the buffer behind it. A load write that has waited eight cycles goes before a buffered convert result, and a younger one after it.
   * - a counter read and its increment
     - the read returns the value before the increment
