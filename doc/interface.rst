Interface
=========

Joinville-VPU has one clock (``clk``, 400 MHz) and one synchronous active-low reset (``rst_n``). Every port is sampled on the rising edge of ``clk``. Ports that carry one field per context are packed, context 0 in the least significant slice (for example ``issue_op[52*c+51:52*c]`` belongs to context ``c``). This section gives the ports of ``jv_top``, the vector unit. The cluster top ``jv_cluster``, which joins it to the load-store unit ``jv_lsu``, and the ports of ``jv_lsu`` follow in sections Cluster ports and Load-store unit ports.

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
     - 4 x 52
     - op word per context (see `Op word`_)
   * - ``issue_mark``
     - out
     - 4 x 2
     - combinational, meaningful in a cycle with ``issue_wr_en[c]`` high: 0 the op was taken into the issue queue, 1 dropped at a full queue, 2 discarded during a trap, 3 taken but illegal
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
     - 1 overflow, 2 illegal op, 3 memory fault
   * - ``trap_tag``
     - out
     - 4 x 8
     - tag of the trapping op
   * - ``trap_element``
     - out
     - 4 x 5
     - lowest overflowing element, or lowest faulting 16-bit slot of a memory op; 0 for an illegal op
   * - ``trap_flags``
     - out
     - 4 x 5
     - flags of the trapping op (0 for an illegal op or a memory fault)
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
   * - ``retire_store``
     - out
     - 4
     - high with ``retire_valid[c]`` when the committed op is a store (ST, STS or STX)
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
     - high on the second beat of a load op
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
   * - ``m_axis_index_tvalid``
     - out
     - 1
     - index beat valid
   * - ``m_axis_index_tready``
     - in
     - 1
     - index beat accepted
   * - ``m_axis_index_tdata``
     - out
     - 256
     - eight 32-bit indices, index 8k + j in bits 32j+31:32j of beat k
   * - ``m_axis_index_tid``
     - out
     - 2
     - context of the packet
   * - ``m_axis_index_tlast``
     - out
     - 1
     - high on the last beat of a packet
   * - ``m_axis_index_tuser``
     - out
     - 1
     - void: the packet is one beat and carries no indices
   * - ``index_credit``
     - in
     - 4
     - one pulse per index row freed in the load-store unit
   * - ``s_axis_check_tvalid``
     - in
     - 1
     - store check valid
   * - ``s_axis_check_tready``
     - out
     - 1
     - store check accepted
   * - ``s_axis_check_tdata``
     - in
     - 32
     - fault mask, bit s for 16-bit slot s of the store
   * - ``s_axis_check_tid``
     - in
     - 2
     - context of the check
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
   * - 4:0
     - opcode
     - see the opcode table
   * - 7:5
     - rm
     - rounding mode: 0 RNE, 1 RTZ, 2 RDN, 3 RUP, 4 RMM, 7 DYN; 5 and 6 are reserved
   * - 12:8
     - vd
     - destination register (pair base for a two-register destination)
   * - 17:13
     - va
     - first source (pair base for CVT.N), stored register of a store
   * - 22:18
     - vb
     - second source, index register of LDX and STX (pair base for .H)
   * - 27:23
     - vc
     - accumulator (pair base for FMAW)
   * - 43:28
     - scalar
     - bf16 scalar of FMAW.VF
   * - 51:44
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
   * - 8, 9
     - LDS.H, LDS.W
     - vd = strided load; two beats of the load stream, as LD
     - 
   * - 10, 11
     - STS.H, STS.W
     - strided store of va; two beats of the store stream, as ST
     - 
   * - 12, 13
     - LDX.H, LDX.W
     - vd = indexed load; an index packet from vb (.W) or vb:vb+1 (.H), then two beats of the load stream
     - vb of LDX.H
   * - 14, 15
     - STX.H, STX.W
     - indexed store of va; an index packet from vb (.W) or vb:vb+1 (.H), then two beats of the store stream
     - vb of STX.H

Opcodes 8 to 15 are built from their bits: bit 3 set, bit 2 indexed, bit 1 store, bit 0 32-bit elements. Opcodes 16 to 31 are reserved for later units. Base address and stride of a memory op are not part of the op word. They come with it on the cluster's issue port (see Cluster ports). Fields an op does not use are ignored. Opcodes 16 to 31, rounding modes 5 and 6, and an odd register where the table asks for an even one make the op illegal. The rounding mode is checked for every op. The full semantics are in the architecture document, section Instructions.

Core contract
-------------

Each context's issue queue holds eight ops. ``issue_afull[c]`` is decoded from the queue's count register and is high when three or fewer entries are free, from the cycle in which ``trap_valid[c]`` rises until and including the cycle of its ``trap_ack``, and during reset. Counted from the first cycle in which ``issue_afull[c]`` is high, that cycle included, a core writes at most three ops while it stays high. A core that keeps this rule never loses an op to a full queue. A write to a full queue is dropped and sets the context's issue-overflow error bit.

An op written in cycle t is visible to rename in cycle t+1. Configuration written over APB in a transfer that completes in cycle t (rounding mode for DYN, overflow trap enable) applies to every op written from cycle t+1. Ops written in cycle t or earlier use the earlier value.

``trap_valid[c]`` rises the cycle after the trap and stays high, with its record fields stable, until the cycle in which ``trap_ack[c]`` is high. An acknowledge while ``trap_valid[c]`` is low is ignored. Every op of the context written before ``trap_valid[c]`` rose that has not retired by then never retires: it is squashed. Every op written while ``trap_valid[c]`` is high, the acknowledge cycle included, is discarded and counted. The core must pulse ``trap_ack[c]`` only after the last op that it launched before it saw ``trap_valid[c]``, so that no op launched ahead of the trap survives it. Ops written after the acknowledge cycle execute normally against the rolled-back state.

``retire_valid[c]`` pulses once per committed op, in program order, the cycle after the commit. Illegal and trapping ops never retire. Retire pulses of a context all come before its ``trap_valid`` rises.

Load-store streams
------------------

The vector unit and the load-store unit exchange four AXI4-Stream interfaces, all with TID equal to the context. Beats of different contexts may interleave at any beat on every stream but ``m_axis_store``. Everything that a stream owes for an op is owed whatever ``issue_mark`` said about it, so the positions of beats, checks and index packets always match the order in which the context's ops were written.

Loads (LD, LDS, LDX):

- For every load op written on the issue port the load-store unit delivers exactly two beats on ``s_axis_load``, in the order the load ops were written. Beat 0 is half 0 (bits 255:0) of the destination and beat 1 is half 1. TLAST is high on beat 1. A beat is never sent before the cycle after its op was written.
- At most 31 load ops of one context may be written and not yet fully delivered.
- TUSER bit s of beat b reports a fault on 16-bit slot 16b + s of the op. A load op with any fault bit traps with cause memory fault when it becomes the oldest op of its context and both beats have arrived, and its element is the lowest faulting slot. The load-store unit sets only the slots of the op's lowest faulting element.
- TLAST on the wrong beat sets the context's load-protocol error bit. The beat is still used by its position.
- Beats of load ops that were dropped, discarded, illegal or squashed are accepted and discarded at their own position in the context's load order.
- ``s_axis_load_tready`` drops only for short write-port contention or when the arriving beat's context already holds sixteen beats that its load ops have not taken.

Store checks (ST, STS, STX):

- For every store op written on the issue port the load-store unit sends exactly one check on ``s_axis_check``, in the order the store ops were written. TDATA bit s is set when 16-bit slot s of the store faults, and only the slots of the lowest faulting element are set.
- ``s_axis_check_tready`` is high outside reset. The vector unit holds every check that arrives before its store has been renamed.
- A store op is done only when its check has arrived. A check with any bit set makes the store trap with cause memory fault when it is the oldest op of its context, with the lowest set bit as its element. Checks of stores that were dropped, discarded, illegal or squashed are discarded at their position.
- A check of a context with no store op waiting for one sets the context's check-protocol error bit and is dropped.

Store data:

- A store op reads its register and sends its data only after its own check has arrived with no bit set, and only when it is the oldest op of its context or the op just older is a store that has sent its data. It then sends two beats on ``m_axis_store``, half 0 then half 1, adjacent on the stream, with TLAST on beat 1. STX sends its data as any store, without indices.
- Every store that sends data retires, and ``retire_store[c]`` is high with its ``retire_valid[c]``. A store that is squashed, discarded, dropped, illegal or faulting sends nothing.
- Stores of one context leave in program order. Stores of different contexts leave in the order they issue.
- A store beat of a context with no live store waiting for data, or with TLAST on the wrong beat, sets the context's store-protocol error bit in the load-store unit. A beat with no store waiting is dropped, and any other is used by its position.

Index packets (LDX, STX):

- For every indexed op written on the issue port the vector unit sends exactly one packet on ``m_axis_index``, in the order the indexed ops of the context were written. The packet of an LDX.W or STX.W is two beats, halves 0 and 1 of vb. The packet of an LDX.H or STX.H is four beats, halves 0 and 1 of vb and then of vb+1. TUSER is low and TLAST is high on the last beat.
- The packet of an op that was dropped, discarded or illegal, or was squashed before its packet started, is one beat with TUSER (void) and TLAST high and TDATA zero.
- The vector unit keeps an index credit per context, four after reset, lowers it by one for every beat it sends and raises it by one for every pulse of ``index_credit[c]``. A packet starts only when its context's credit covers all its beats. Once its first beat has been sent, a packet is always completed, through a trap of its context too, and the beats sent after the trap carry unspecified data.
- ``m_axis_index_tready`` is high outside reset.
- The load-store unit takes every packet by position: a first beat with TUSER high is a one-beat packet, and any other packet is taken as the two or four beats that its op needs, whatever TLAST says. A TLAST or TUSER that does not match, a packet that is not void for an op that was not taken or was illegal, or a beat of a context with no indexed op waiting for a packet, sets the context's index-protocol error bit. A beat with no op waiting is dropped. A void packet for an op that was taken makes the op dead, and it is answered as an op that was not taken.

Write cycle mark:

- In every cycle in which ``issue_wr_en[c]`` reaches ``jv_top``, ``issue_mark[c]`` says what became of the op: taken (0), dropped at a full queue (1), discarded while a trap is pending or in the acknowledge cycle (2), or taken and illegal (3). The load-store unit answers a memory op that was not taken, or was illegal, at its position without any memory access: its load beats carry zero data and no fault bit, its check has no bit set, and it never writes.
- When ``trap_valid[c]`` rises, every store op of the context that was written before that cycle and has no retire pulse is cancelled in the load-store unit. It still sends its check if that is owed, but never writes. An op written after a ``trap_ack[c]`` in the first cycle of the trap record is live.

Cluster ports
-------------

``jv_cluster`` holds ``jv_top`` and ``jv_lsu`` and gives each core one issue port, one trap port and one retire port. The streams between the two blocks (load, store, index, check) and the retire and trap signals that ``jv_lsu`` takes are internal. Trap and retire ports are those of ``jv_top`` and keep their meaning.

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
     - synchronous reset, active low, for the whole cluster; also ARESETn of the AXI4 port and the reset of the walk and APB ports
   * - ``issue_wr_en``
     - in
     - 4
     - one per context: write the op on ``issue_op``
   * - ``issue_op``
     - in
     - 4 x 52
     - op word per context (see `Op word`_)
   * - ``issue_base``
     - in
     - 4 x 48
     - base virtual address of a memory op; ignored for other ops
   * - ``issue_stride``
     - in
     - 4 x 32
     - signed byte stride of LDS and STS; ignored for other ops
   * - ``issue_afull``
     - out
     - 4
     - almost-full per context: the OR of the vector unit's and the load-store unit's almost-full
   * - ``trap_valid``, ``trap_cause``, ``trap_tag``, ``trap_element``, ``trap_flags``
     - out
     -
     - as ``jv_top``
   * - ``trap_ack``
     - in
     - 4
     - as ``jv_top``
   * - ``retire_valid``, ``retire_tag``, ``retire_flags``
     - out
     -
     - as ``jv_top``
   * - ``m_axi_*``
     -
     -
     - AXI4 manager (see `AXI4 port`_)
   * - ``walk_*``
     -
     -
     - page-table walk port (see `Walk port`_)
   * - ``s_apb_*``
     - in/out
     -
     - APB4 completer as ``jv_top`` with a 13-bit ``paddr``: the vector unit's registers at 0x0000 to 0x0FFF and the load-store unit's at 0x1000 to 0x1FFF
   * - ``irq``
     - out
     - 1
     - level interrupt of the load-store unit

A memory op is LD, ST or one of opcodes 8 to 15. The cluster writes every op whose ``issue_wr_en[c]`` is high to ``jv_top``, and every memory op also to ``jv_lsu`` in the same cycle, except that a memory op meeting ``req_full[c]`` is written to neither. ``jv_top``'s ``issue_mark`` tells ``jv_lsu`` in that cycle what became of the op. The cluster decodes nothing else and holds no state. The core contract (section Core contract) holds for the cluster's ``issue_afull``, so a core that keeps it never meets a full queue in either block.

Load-store unit ports
---------------------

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
     - synchronous reset, active low
   * - ``req_wr_en``
     - in
     - 4
     - the core wrote a memory op on its issue port
   * - ``req_opcode``
     - in
     - 4 x 5
     - its opcode
   * - ``req_tag``
     - in
     - 4 x 8
     - its tag
   * - ``req_base``
     - in
     - 4 x 48
     - base virtual address
   * - ``req_stride``
     - in
     - 4 x 32
     - signed byte stride
   * - ``req_mark``
     - in
     - 4 x 2
     - ``issue_mark`` of ``jv_top`` for the op
   * - ``req_afull``
     - out
     - 4
     - request queue almost full: three or fewer of its eight entries free; high during reset
   * - ``req_full``
     - out
     - 4
     - request queue full; high during reset
   * - ``retire_valid``
     - in
     - 4
     - from ``jv_top``
   * - ``retire_store``
     - in
     - 4
     - from ``jv_top``
   * - ``trap_valid``
     - in
     - 4
     - from ``jv_top``
   * - ``trap_ack``
     - in
     - 4
     - from the core
   * - ``s_axis_index_*``
     - in/out
     -
     - ``tvalid``, ``tready``, ``tdata`` (256), ``tid`` (2), ``tlast``, ``tuser`` (1, void); the other side of ``m_axis_index``
   * - ``index_credit``
     - out
     - 4
     - one pulse per index row freed
   * - ``m_axis_check_*``
     - out/in
     -
     - ``tvalid``, ``tready``, ``tdata`` (32), ``tid`` (2)
   * - ``m_axis_load_*``
     - out/in
     -
     - ``tvalid``, ``tready``, ``tdata`` (256), ``tid`` (2), ``tlast``, ``tuser`` (16)
   * - ``s_axis_store_*``
     - in/out
     -
     - ``tvalid``, ``tready``, ``tdata`` (256), ``tid`` (2), ``tlast``
   * - ``m_axi_*``
     -
     -
     - AXI4 manager (see `AXI4 port`_)
   * - ``walk_*``
     -
     -
     - page-table walk port (see `Walk port`_)
   * - ``s_apb_*``
     - in/out
     -
     - APB4 completer as ``jv_top``, 12-bit ``paddr`` (the offset within the load-store unit's window)
   * - ``irq``
     - out
     - 1
     - level interrupt

``req_afull`` and ``req_full`` are decoded from the count register. A request written in cycle t is seen by access generation in t+1.

AXI4 port
---------

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - signal
     - dir
     - width
     - meaning
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1, 1
     - write address handshake
   * - ``m_axi_awid``
     - out
     - 2
     - context of the store
   * - ``m_axi_awaddr``
     - out
     - 40
     - physical address of the first 32-byte block, a multiple of 32
   * - ``m_axi_awlen``
     - out
     - 8
     - beats minus one: 0 for a strided or indexed write, up to 2 for a unit-stride part
   * - ``m_axi_awsize``
     - out
     - 3
     - always 5 (32 bytes)
   * - ``m_axi_awburst``
     - out
     - 2
     - always INCR
   * - ``m_axi_awlock``
     - out
     - 1
     - always 0
   * - ``m_axi_awcache``
     - out
     - 4
     - always 0011 (normal, non-cacheable, bufferable)
   * - ``m_axi_awprot``
     - out
     - 3
     - always 000
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1, 1
     - write data handshake
   * - ``m_axi_wdata``
     - out
     - 256
     - one block, byte k at bits 8k+7:8k
   * - ``m_axi_wstrb``
     - out
     - 32
     - the bytes written
   * - ``m_axi_wlast``
     - out
     - 1
     - last beat of the write
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1, 1
     - write response; ``bready`` is high outside reset
   * - ``m_axi_bid``
     - in
     - 2
     - context
   * - ``m_axi_bresp``
     - in
     - 2
     - OKAY or EXOKAY succeed, SLVERR and DECERR fail
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1, 1
     - read address handshake
   * - ``m_axi_arid``
     - out
     - 2
     - context of the load
   * - ``m_axi_araddr``
     - out
     - 40
     - physical address of the first block, a multiple of 32
   * - ``m_axi_arlen``
     - out
     - 8
     - beats minus one, at most 2
   * - ``m_axi_arsize``, ``m_axi_arburst``, ``m_axi_arlock``, ``m_axi_arcache``, ``m_axi_arprot``
     - out
     - 3, 2, 1, 4, 3
     - as for writes
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1, 1
     - read data; ``rready`` is high outside reset
   * - ``m_axi_rid``
     - in
     - 2
     - context
   * - ``m_axi_rdata``
     - in
     - 256
     - one block
   * - ``m_axi_rresp``
     - in
     - 2
     - OKAY or EXOKAY succeed, SLVERR and DECERR fail
   * - ``m_axi_rlast``
     - in
     - 1
     - last beat of the read

The port follows AXI4. No transaction crosses a 4 KiB boundary. The W beats of a write are sent in the order of their write addresses, and the first one is never valid before the cycle in which its address is valid. The memory must return the responses of one ID in order, and may reorder responses of different IDs.

Walk port
---------

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - signal
     - dir
     - width
     - meaning
   * - ``walk_req_valid``, ``walk_req_ready``
     - out, in
     - 1, 1
     - walk request handshake; tag and VPN stay stable while valid is high and ready is low
   * - ``walk_req_tag``
     - out
     - 3
     - bit 0 the lookup port (0 access generation, 1 store write), bits 2:1 the context
   * - ``walk_req_vpn``
     - out
     - 36
     - virtual page number in the context's address space
   * - ``walk_rsp_valid``
     - in
     - 1
     - a walk response; always accepted
   * - ``walk_rsp_tag``
     - in
     - 3
     - the tag of the walk it answers
   * - ``walk_rsp_ppn``
     - in
     - 28
     - physical page number
   * - ``walk_rsp_read``
     - in
     - 1
     - the page may be read
   * - ``walk_rsp_write``
     - in
     - 1
     - the page may be written
   * - ``walk_rsp_nomap``
     - in
     - 1
     - the page has no mapping; the other fields are ignored

At most one walk per tag is outstanding, so at most eight. The walker answers each request exactly once, at any later cycle and in any order, and never answers a tag with no outstanding walk.

Reset
-----

One reset covers the cluster. ``rst_n`` resets ``jv_top`` and ``jv_lsu`` in the same cycles and is also ARESETn of every stream and of the AXI4 port and the reset of the issue, trap, walk and APB ports. The cores, the memory and the page-table walker are reset with the cluster, so a beat, check, index packet, walk or AXI4 transaction owed for an op written before reset is never sent after it, and a packet cut by reset is not resumed. Neither block can be reset alone. While ``rst_n`` is low:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - port
     - during reset
   * - issue
     - ``issue_afull`` (and ``req_afull``, ``req_full``) high; writes are ignored
   * - trap, retire
     - every output, valids included, zero from the second reset cycle
   * - ``s_axis_load``, ``m_axis_store``, ``m_axis_index``, ``s_axis_check``
     - TVALID and TREADY low on both sides; no ``index_credit`` pulse
   * - AXI4
     - ``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_rready`` and ``m_axi_bready`` low
   * - walk
     - ``walk_req_valid`` low; a response is ignored
   * - APB
     - ``s_apb_pready`` low, so no transfer completes
   * - ``irq``
     - low

In the first cycle after ``rst_n`` rises every port accepts a transfer: an op written on the issue port is taken, every stream's TREADY is high, ``m_axi_rready`` and ``m_axi_bready`` are high, and an APB access completes. Every control register is reset. The TLB is empty, every queue, row and pending entry is free, and the vector unit holds four index credits per context. The register file and the load and store RAMs are not reset, so a register read before any write returns an undefined value.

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
     - [0] issue overflow (a write to a full queue), [1] load protocol (TLAST on the wrong beat), [2] check protocol (a store check of a context with no store op waiting for one)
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

An APB read that completes in the cycle after an op's retire pulse, or later, includes its flags. ERROR bit 0 is set at the end of the cycle of the dropped write, bit 2 at the end of the cycle after the check arrives, and bit 1 at the end of the second cycle after the beat's handshake, or later while the beat waits for room in its context's landing area. TRAP_COUNT counts a trap in the cycle in which ``trap_valid`` rises.

The weight sets a context's share of the FMA ops granted, its weight over the sum of the four weights while all four have FMA work. An op holds the slot for its read cycles, so a context whose ops have bank conflicts takes that many more slots. The slot is granted per op by start-time fair queuing over a system virtual time, and each context also keeps a deficit counter at its reserved rate, which puts a context within its rate ahead of the others. A new weight is used by the deficit counters from the next cycle and by the context's virtual time from its next grant (architecture document, section Arbitration and isolation).

Load-store registers
--------------------

The load-store unit's registers sit at 0x1000 in the cluster's APB window, and the offsets below are from there. The rules of the vector unit's registers apply: no wait states, 32-bit registers at word-aligned addresses, PSLVERR and read data zero with no effect for any other address, writes to read-only registers ignored, and PSTRB honoured per byte lane.

.. list-table:: Load-store block registers
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - LSU_ID
     - RO
     - 0x4A4C0100
     - block identifier
   * - 0x004
     - LSU_STATUS
     - RO
     - 0x0000000F
     - [3:0] idle per context: request queue empty, no op in access generation, no index row held, no load op reserved and no pending store
   * - 0x008
     - IRQ_ENABLE
     - RW
     - 0x0000000F
     - [3:0] per context: a set bit of the context's ERROR raises ``irq``
   * - 0x00C
     - TLB_INVAL
     - WO
     - 0
     - a write invalidates TLB entries: [3:0] the contexts, [8] only the page in TLB_INVAL_VPN; reads return zero
   * - 0x010
     - TLB_INVAL_VPN_LO
     - RW
     - 0
     - [31:0] bits 31:0 of the virtual page number for a page invalidation
   * - 0x014
     - TLB_INVAL_VPN_HI
     - RW
     - 0
     - [3:0] bits 35:32 of that virtual page number

Each context c has a block of registers at 0x100 + 0x40 x c.

.. list-table:: Load-store context registers (offset within the context block)
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00
     - ERROR
     - W1C
     - 0
     - [0] request overflow (a memory op written while the request queue was full), [1] index protocol, [2] write error (SLVERR or DECERR), [3] write lookup (no mapping or no write permission when the store was written), [4] store protocol
   * - 0x04
     - STORE_ERROR_INFO
     - RO
     - 0
     - first store error since ERROR[3:2] were last both clear: [7:0] tag of the store, [8] the address is virtual (a write lookup error), [31] valid
   * - 0x08
     - STORE_ERROR_ADDR_LO
     - RO
     - 0
     - [31:0] of its address: the AWADDR of the failing write, or the virtual address of the lowest element of the access whose lookup failed
   * - 0x0C
     - STORE_ERROR_ADDR_HI
     - RO
     - 0
     - [15:0] bits 47:32 of that address
   * - 0x10
     - LOAD_OPS
     - RO
     - 0
     - load ops answered (beat 1 accepted by the vector unit), dead ones included
   * - 0x14
     - STORE_OPS
     - RO
     - 0
     - live stores each of whose accesses has its write response or has failed its lookup
   * - 0x18
     - READ_BEATS
     - RO
     - 0
     - read data beats of the context
   * - 0x1C
     - WRITE_BEATS
     - RO
     - 0
     - write data beats of the context
   * - 0x20
     - TLB_MISSES
     - RO
     - 0
     - walk requests of the context accepted, both lookup ports
   * - 0x24
     - HAZARD_CYCLES
     - RO
     - 0
     - cycles in which the context's next load access waits on the range of an older store

``irq`` is high while some context c has an ERROR bit set and IRQ_ENABLE bit c set. It is a level and falls in the cycle after the W1C that clears the last such bit. The STORE_ERROR registers keep the first failure until a W1C leaves ERROR[3:2] both clear, and a failure reported in the cycle of that write is kept as the new first one. A write of TLB_INVAL that completes in cycle t takes effect at the end of t+1, so lookups from t+2 miss the invalidated entries. Counters are 32 bits and wrap.
After a trap a context that had FMA work queued or issuing keeps its FMA turns, left empty, from its flush until the first FMA op written by its handler is captured, so that the other contexts find its turns where its ops would have been. TURN_LIMIT ends the kept turns that many cycles after the flush if the handler has not returned by then, and a limit of 0 keeps none after the flush. A written limit is used from the next cycle, and a run of kept turns that is already as long as the new limit ends then.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - what meets in one cycle
     - outcome
   * - W1C of FLAGS and a retire pulse of the same context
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
     - the FMA writes; the other waits in its buffer (see the architecture document, section Pipeline and budgets). A convert result that enters the buffer is ready, and its op can commit, as if it had been written in this cycle, and every read of its register takes it from the buffer until it is drained. A convert result that has waited three cycles holds new FMA selects that would write its bank off, except an urgent op's, and sends every convert result selected after that for its half into the buffer behind it. A load write that has waited eight cycles stops new drain bookings on the half and goes after a drain already booked, whether that drain is made or not, and a load write that has waited less goes after the buffered convert results.
   * - a read of a register and the drain of its buffered convert result on one bank half
     - the read returns the buffered result
   * - a trap of a context and convert results of that context in write buffers
     - the result of an op that has committed stays in its buffer and is drained as in any other cycle, the flush cycle included; the result of an op that has not committed is dropped in the flush cycle without a write
   * - the commit of an op and a buffered convert result of an older op of its context in the register that the commit frees
     - the buffered result is dropped in the cycle after the commit without a write, because no read of the register can follow
   * - two of an FMA read, a convert read and a store or index read on one bank-half read port of the register file
     - each reads its own register; one reads in that cycle and the other waits, in the order of the read-port meetings (see the architecture document, section Pipeline and budgets)
   * - a counter read and its increment
     - the read returns the value before the increment
   * - a load and an older store of the same context on one address, the store not yet written
     - the load's access waits until the store's last write response and returns the store's bytes; bytes that the store does not write come from memory
   * - a load and an older unit-stride store of the same context that crosses a page, on either page
     - the store keeps one physical range per page part, so a load of either part waits for the store's last write response, even when the second page lies below the first in physical memory
   * - a load and a younger store of the same context on one address
     - the load returns memory's value before the store, because the store writes only after it retires, and it retires after the load
   * - a load and a store of different contexts on one address
     - order free: each byte of the load returns the value before or after the store
   * - two elements of one store on one byte
     - the higher element's value remains
   * - a trap while store data is on the store stream
     - the data belongs to a store that has retired or will retire before ``trap_valid`` rises, so the store is written
   * - a trap while an index packet of the context is on the stream
     - the packet is completed, with unspecified data after the trap, and taken by its op, which is dead; packets not yet started are sent void
   * - a trap while a walk of the context is in flight
     - the walk completes and its result is cached as usual; the dead access does not use it, no later lookup is answered from it other than through a TLB entry, and a later miss of the same context and lookup port waits for it before it sends its own walk
   * - TLB_INVAL of a context and page taking effect after a walk response of that context and page that the waiting access has not yet used
     - the result is dropped with the entries, so the access misses when it looks up again and sends a new walk
   * - an invalidation of a context (TLB_INVAL) while a walk of that context is in flight, the response in the same cycle or later
     - the response serves the access waiting for it once and is not cached
   * - TLB_INVAL write completing in cycle t and a lookup
     - a lookup up to t+1 may hit the old entry, a lookup from t+2 misses it
   * - a write error response after the store has retired
     - no trap; ERROR bit 2 is set, STORE_ERROR records the first failure and ``irq`` rises while enabled; the other writes of the store and the later stores are made
   * - a write-port lookup of a retired store that no longer finds its mapping or write permission
     - the elements of that access are not written; ERROR bit 3 is set and STORE_ERROR records the virtual address if it is the first failure; the store's other accesses are made, and its range and pending entry are released when its last access is answered, so a load of the same bytes does not wait for good
   * - a failing write response and a failed write-port lookup in one cycle
     - both error bits are set; when both belong to one context and STORE_ERROR holds no failure, the write response is recorded
   * - two walks of one context, one per lookup port, answered in reverse order
     - each response is matched by its tag, so each access receives the page and permissions of its own VPN
   * - a store beat and the trap of its context in one cycle
     - the beat belongs to a retired store and is written
   * - W1C of the load-store ERROR and a new error of the same context
     - the new error bit is set
   * - a memory op written while the context's request queue is full and the vector unit's queue is not
     - the op is written to neither block and sets the request-overflow error bit
   * - ``trap_ack`` in the first cycle of a trap record and a memory op written in the next cycle
     - the op is live and is not cancelled by that trap
   * - the cancel of a trap and the check of a store of the same context in one cycle
     - the store is cancelled, its range is never compared and its pending entry is freed once the check has been sent
   * - a store's last translation and a load access of the same context on the same block, picked in the next cycle
     - the load access finds the store's range and waits for its last write response
   * - a taken LDX or STX squashed before its index packet started
     - its packet is void and the load-store unit answers it as an op that was not taken
