Load-store unit interfaces
==========================

The units of ``jv_lsu`` talk over the signals below. ``jv_lsu`` itself holds only the six units and the wires between them. Field layouts and counts are in ``rtl/jv_defs.vh``. Ports carrying one field per context are packed with context 0 in the least significant slice. C is the number of contexts (four). A cycle named t is the cycle in which a signal is high, and a signal is driven from a register unless it is marked combinational. Every unit takes ``clk`` and ``rst_n``, and every valid and pulse named here is low while ``rst_n`` is low.

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - unit
     - job
     - ports of jv_lsu that it owns
   * - ``jv_lsu_req``
     - four request queues of eight entries with almost-full at three free, the request-overflow error, the vector unit's mark, and the trap cancel (``kill``)
     - ``req_*``, ``trap_valid``, ``trap_ack``
   * - ``jv_lsu_agen``
     - one access per cycle, round robin over contexts; element addresses, alignment, fault masks and physical ranges; index buffer and credit; the load hazard check
     - ``s_axis_index_*``, ``index_credit``
   * - ``jv_lsu_tlb``
     - 32-entry fully associative TLB tagged by context, two lookup ports, pseudo-LRU, walks, invalidation
     - ``walk_*``
   * - ``jv_lsu_load``
     - load row reservation, read-address queue, per-context assembly registers, load RAM (128 x 256), load beats
     - ``m_axi_ar*``, ``m_axi_r*``, ``m_axis_load_*``
   * - ``jv_lsu_store``
     - pending stores and their ranges, checks, store RAM (128 x 256), store data matching, retire counting, write generation on the TLB's second port, write responses
     - ``m_axis_check_*``, ``s_axis_store_*``, ``retire_valid``, ``retire_store``, ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
   * - ``jv_lsu_csr``
     - APB4 registers, error bits, first store error, TLB invalidation, interrupt, counters
     - ``s_apb_*``, ``irq``

The load and store RAMs sit behind the RAM wrapper. The wrapper's macro holds 64 rows, so each 128-row RAM is two macros deep.

Pipeline
--------

An access is one TLB lookup and at most one AXI transaction. It is picked by ``jv_lsu_agen`` in cycle P, looked up in P+1, and its translation is known in P+2, where the access either goes on to the load or store unit or waits. The figures below hold for an otherwise idle unit and are budgets: a design that needs an extra cycle needs a new budget in the specification first.

.. list-table::
   :header-rows: 1
   :widths: 30 30 30 10

   * - step
     - from
     - to
     - cycles
   * - request written to first access picked
     - ``req_wr_en[c]`` in W
     - pick in W+1
     - 1
   * - access picked to TLB result
     - pick in P
     - ``tlb_a_done`` in P+2
     - 2
   * - TLB hit to read address valid
     - ``tlb_a_hit`` in P+2
     - ``m_axi_arvalid`` in P+3
     - 1
   * - last translation of a store to its check valid
     - ``st_close_valid`` in P+2
     - ``m_axis_check_tvalid`` in P+3
     - 1
   * - last read beat of a load to its first load beat valid
     - last ``m_axi_rvalid`` of the op in r
     - ``m_axis_load_tvalid`` by r+3
     - at most 3
   * - walk response to the waiting access picked again
     - ``walk_rsp_valid`` in R
     - pick by R+2
     - at most 2
   * - store write picked to write address valid
     - pick in Q
     - ``m_axi_awvalid`` in Q+3
     - 3
   * - store write picked to its first write data valid
     - pick in Q
     - first ``m_axi_wvalid`` in Q+5
     - 5
   * - retire pulse of a store to its first write pick
     - ``retire_store[c]`` in T
     - pick in T+1
     - 1
   * - last write response of a store to its pending entry offered again
     - ``m_axi_bvalid`` in B
     - ``st_room[c]`` in B+2
     - 2

The pending entry of a unit-stride store lives from its pick P to B+2. With the check in P+3, the vector unit's store read in P+4 and P+5, commit in P+6 and the retire pulse in P+7, the write pick falls in P+8, the write address in P+11, the two W beats in P+13 and P+14, and the response 24 cycles after the last W beat in P+38, so an entry is offered again 40 cycles after its pick. ``JV_STORE_PEND_N`` is 20, so a context can keep 20 stores, 40 W beats, in flight over that lifetime, which covers 0.9 W beats per cycle up to a lifetime of 44 cycles. Sixteen entries would give at most 0.8 beats per cycle with this lifetime.

Trap cancel
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 14 8 56

   * - signal
     - from
     - width
     - meaning
   * - ``kill``
     - req
     - C
     - high for one cycle, the cycle after the first cycle of a trap record of context c (a cycle in which ``trap_valid[c]`` is high and in the cycle before it was low or ``trap_ack[c]`` was high). Every op of context c that ``jv_lsu`` holds in the kill cycle, and was therefore written before it, is dead from the next cycle unless it is a store that has received its retire pulse. An op written in the kill cycle itself is not affected. ``jv_lsu_tlb`` takes ``kill`` too (section TLB lookups).

A dead load is still answered with two beats, and a dead store with a check, at its position. A unit may finish the accesses of a dead load that are already in flight, but it picks no new access for it. ``jv_lsu_store`` frees a dead store's rows, ranges and pending entry as soon as its check has been sent and its data, which never comes, is no longer expected.

Requests
--------

``jv_lsu_req`` keeps one queue of ``JV_LSU_REQ_DEPTH`` entries per context and decodes the core's memory op into a request (``JV_REQ_*``: kind, mode, element size, live, tag, base, stride). An entry is live when the vector unit's mark was taken and no ``kill`` has hit it.

.. list-table::
   :header-rows: 1
   :widths: 22 14 8 56

   * - signal
     - from
     - width
     - meaning
   * - ``head_valid``
     - req
     - C
     - the context's queue is not empty
   * - ``head_req``
     - req
     - C x ``JV_REQ_W``
     - the oldest request of the context, with ``JV_REQ_LIVE`` already cleared in the kill cycle
   * - ``head_pop``
     - agen
     - C
     - combinational: the head is taken in this cycle, and the next entry is presented from the next cycle
   * - ``index_wr``
     - req
     - C
     - an indexed op (LDX or STX) was stored in the queue in the cycle before, whatever its mark
   * - ``index_wr_word``
     - req
     - C
     - with ``index_wr``: the op is .W, so its packet is two beats unless void (four for .H)
   * - ``index_wr_live``
     - req
     - C
     - with ``index_wr``: the vector unit took the op, so its packet may be real

A request written in cycle W is at the head in W+1 when the queue was empty. ``req_afull[c]`` is high when ``JV_LSU_REQ_AFULL_FREE`` or fewer entries are free and ``req_full[c]`` when none is, both decoded from the count register, and both are high during reset. A write that meets ``req_full[c]`` is not stored and pulses ``err_overflow[c]`` in the next cycle.

Access generation
-----------------

``jv_lsu_agen`` keeps one current op per context and picks one access per cycle, round robin over the contexts whose current op can proceed. A context cannot proceed while it waits for a walk (until its ``tlb_a_walk_done``), for a store range (until its ``range_freed``), for its index packet, or for room (``ld_room``, ``rd_room``, ``st_room``, ``st_room_index``). A context whose current op is finished takes its next head with ``head_pop`` and may pick that op's first access in the same cycle.

Each context keeps the ops that it has opened and not yet closed in a window of four, oldest first, with a cursor on the op that picks next. Ops are closed in order, so the access in the TLB stage always belongs to the oldest op of its window. An access carries its op's window slot, its first element and its address, and an access sent back restores the cursor from them.

When an access in the TLB stage misses, must wait for a store range, or faults, the accesses of the same context picked after it are squashed, whichever op they belong to. After a miss or a wait the context resumes from the access that stopped, and after a fault the op is closed and the context goes on with its next op. Accesses of other contexts are not affected. An op is opened once, in the pick cycle of its first access, and an access picked again after a squash does not open its op again, so ``jv_lsu_agen`` keeps an op until its last access has left the TLB stage. A dead op is picked once, without a lookup, to open and close it in order.

Unit-stride ops are one access per page part. A strided or indexed access covers the current element and the elements that directly follow it in the same 32-byte block, up to ``JV_ACCESS_ELEMS`` in all. Alignment is checked per element in the pick cycle. A misaligned element ends the access before it, and the next access of the op carries only the fault.

An access whose context meets a miss, a store range or a fault in the TLB stage in the access's own lookup cycle drives no lookup (``tlb_a_valid`` is low), so no walk is requested for an element beyond a fault. An access in flight whose op has become dead makes no read and sets no range, and if it is the op's last access it closes the op as dead.

An STX sends its index rows on ``st_index`` before its first access. Each of its first two or four picks makes no access and sends one row in the next cycle, and the first of them opens the op. A dead STX sends no rows.

Index buffer
------------

``jv_lsu_agen`` takes ``s_axis_index`` (see the interface document, section Load-store streams) into ``JV_INDEX_ROWS`` rows per context. A packet can arrive long before its op reaches access generation, because the vector unit sends it once the op's index register is read, so every beat that credit admits is kept, in a ring of rows per context. Access generation learns each indexed op from ``index_wr`` when the op is stored in the request queue and keeps its length and mark in order per context. The first beat of a packet takes the oldest of these: a beat with TUSER set is the whole packet, and otherwise the packet is two beats for a .W op and four for a .H op, whatever TLAST says.

An indexed op takes its packet in the pick cycle of its first pick, once every beat of the packet has arrived, and an op whose packet is void is dead. It frees the rows of the packet at the op's close (``ld_close_valid`` or ``st_close_valid``), when no access of the op can be squashed and picked again, and returns each row with a pulse of ``index_credit[c]`` from the next cycle, one row per cycle and context. An STX has sent its rows on ``st_index`` by then. An indexed op, dead or not, is closed only after its packet has arrived. A void beat takes and returns a row like any other beat. ``s_axis_index_tready`` is high outside reset.

These beats pulse ``err_index[c]`` in the next cycle:

- a first beat of a context that has no indexed op stored whose packet has not started; the beat is dropped and its row is returned at once,
- a later beat of a packet with TUSER set, or with TLAST that does not mark the packet's last beat, and
- the first beat of a packet that is not void for an op that the vector unit did not take.

Every beat but the first kind is used by its position.

TLB lookups
-----------

``jv_lsu_tlb`` has two lookup ports with the same signals: ``tlb_a_*`` for access generation and ``tlb_w_*`` for the store writes of ``jv_lsu_store``.

.. list-table::
   :header-rows: 1
   :widths: 22 14 8 56

   * - signal
     - from
     - width
     - meaning
   * - ``tlb_a_valid``
     - agen
     - 1
     - a lookup in this cycle (P+1 of the access)
   * - ``tlb_a_ctx``
     - agen
     - 2
     - context of the lookup
   * - ``tlb_a_vpn``
     - agen
     - ``JV_VPN_W`` (36)
     - virtual page number
   * - ``tlb_a_done``
     - tlb
     - 1
     - the cycle after a lookup: its result is on the next five signals
   * - ``tlb_a_hit``
     - tlb
     - 1
     - the translation is known, from an entry or from the held walk result; when low the lookup missed and a walk of that context and port is requested or already outstanding
   * - ``tlb_a_map``
     - tlb
     - 1
     - with ``tlb_a_hit``: the page is mapped; low for a walk that answered no mapping
   * - ``tlb_a_ppn``
     - tlb
     - ``JV_PPN_W`` (28)
     - physical page number
   * - ``tlb_a_read``
     - tlb
     - 1
     - read permission
   * - ``tlb_a_write``
     - tlb
     - 1
     - write permission
   * - ``tlb_a_walk_done``
     - tlb
     - C
     - pulse in the cycle after the response of the context's access-port walk; the requester looks up again

The write port has ``tlb_w_valid``, ``tlb_w_ctx``, ``tlb_w_vpn``, ``tlb_w_done``, ``tlb_w_hit``, ``tlb_w_map``, ``tlb_w_ppn``, ``tlb_w_read``, ``tlb_w_write`` and ``tlb_w_walk_done`` with the same meaning.

The TLB holds ``JV_TLB_N`` entries, each valid, context, VPN, PPN, read and write, fully associative and replaced by pseudo-LRU. A miss requests a walk with tag {context, port} unless a walk with that tag is outstanding, so at most one walk per context and port is in flight. A response fills an entry in its cycle unless it has no mapping or an invalidation of its context hit it while it was in flight (from the cycle its request was valid to its response), and a fill whose context and VPN are already held updates that entry instead of a second one. Every response is also held per context and port, and the next lookup of that context and port is answered from it when the VPN matches, which serves the waiting access even when nothing was cached. That next lookup clears the held result.

A held result is also dropped at the end of a cycle in which ``kill`` of its context is high, on the access port only, because a kill leaves retired stores live and their accesses on the write port still wait for their walks. It is dropped as well by an invalidation of its context and page in a later cycle than its response, while an invalidation up to and including the response cycle leaves it to serve the waiting access, as above. An access-port walk of a context that is requested or in flight in its kill cycle, or that a lookup in the kill cycle starts, is cached as usual but its result is not held, and a lookup in its response cycle does not take it and starts a new walk when it misses. An access restarted after a trap therefore never uses a translation older than the last invalidation of its page.

.. list-table::
   :header-rows: 1
   :widths: 22 14 8 56

   * - signal
     - from
     - width
     - meaning
   * - ``inval_valid``
     - csr
     - 1
     - pulse in the cycle after an APB write of TLB_INVAL completes
   * - ``inval_ctx``
     - csr
     - C
     - contexts whose entries are invalidated
   * - ``inval_page``
     - csr
     - 1
     - only entries whose VPN equals ``inval_vpn``
   * - ``inval_vpn``
     - csr
     - 36
     - page of a page invalidation

An invalidation clears the matching entries at the end of its cycle, so a lookup from the next cycle misses.

Load ops
--------

.. list-table::
   :header-rows: 1
   :widths: 22 14 8 56

   * - signal
     - from
     - width
     - meaning
   * - ``ld_room``
     - load
     - C
     - at least two rows of the context's ``JV_LOAD_ROWS`` are free, counting every ``ld_open`` up to the cycle before
   * - ``ld_open_valid``
     - agen
     - 1
     - combinational, in the pick cycle of the first access of a load op (or of a dead load): reserve its two rows
   * - ``ld_open_ctx``
     - agen
     - 2
     - context of the op
   * - ``rd_room``
     - load
     - 1
     - the read-address queue has at least three free entries, counting every ``rd_valid`` up to the cycle before
   * - ``rd_valid``
     - agen
     - 1
     - combinational, in P+2 of a load access that hits and does not wait: one read
   * - ``rd_ctx``
     - agen
     - 2
     - context, also the ARID
   * - ``rd_addr``
     - agen
     - 40
     - physical address of the first block, a multiple of 32
   * - ``rd_len``
     - agen
     - 2
     - beats minus one (ARLEN), at most 2
   * - ``rd_unit``
     - agen
     - 1
     - unit stride: the beats carry op bytes by position
   * - ``rd_block``
     - agen
     - 2
     - unit stride: block number of the first beat counted from the block that holds the op's first byte
   * - ``rd_shift``
     - agen
     - 5
     - unit stride: the op's base address modulo 32
   * - ``rd_size``
     - agen
     - 1
     - strided or indexed: element size (``JV_SIZE_*``)
   * - ``rd_count``
     - agen
     - 3
     - strided or indexed: elements carried by the beat, 1 to 4
   * - ``rd_elem``
     - agen
     - 4 x 5
     - strided or indexed: element number of each carried element
   * - ``rd_offset``
     - agen
     - 4 x 5
     - strided or indexed: byte offset of each carried element in the block
   * - ``ld_close_valid``
     - agen
     - 1
     - combinational, in P+2 of the op's last access, or of its dead pick: the op has no more reads
   * - ``ld_close_ctx``
     - agen
     - 2
     - context
   * - ``ld_close_fault``
     - agen
     - 32
     - the slots of the op's lowest element that faulted in translation or alignment (two slots for a .W element, one otherwise), or zero
   * - ``ld_close_dead``
     - agen
     - 1
     - the op is dead: its beats carry zero data and a zero mask

``jv_lsu_load`` writes each read into its read-address queue at the end of P+2 and drives ``m_axi_ar*`` from the queue's output register, so an access that hits drives ``m_axi_arvalid`` in P+3 when the queue was empty. Reads of one context leave in the order written. Each read beat is placed in the context's 512-bit assembly register by its descriptor. A beat with RRESP SLVERR or DECERR marks every element it carries as faulting. When the op's last read has returned and its close has arrived, the op's mask keeps only the slots of its lowest faulting element, over translation and read faults, and the op's two rows are offered on ``m_axis_load`` in program order per context. Both rows are freed when beat 1 is accepted.

Each context offers the next beat of its oldest complete op. A pick of the stream register (a cycle in which it is empty or its beat is accepted) takes a beat of a live op, round robin over the contexts that offer one, and a beat of a dead op (``ld_close_dead``), round robin over the contexts that offer one, only when no live beat is offered or when 15 picks in a row have taken a live beat while a dead beat was offered. The two classes keep their own round-robin turns. With the stream always ready, a dead beat therefore leaves at least once in every 16 cycles while one is offered, and a flood of dead ops takes at most one beat in 16 from contexts that keep the stream full.

Store ops
---------

.. list-table::
   :header-rows: 1
   :widths: 22 14 8 56

   * - signal
     - from
     - width
     - meaning
   * - ``st_room``
     - store
     - C
     - a pending entry and two rows of the context are free, counting every ``st_open`` up to the cycle before
   * - ``st_room_index``
     - store
     - C
     - a pending entry and six rows of the context are free, counting the same way; used for STX
   * - ``st_open_valid``
     - agen
     - 1
     - combinational, in the pick cycle of a store op's first pick (its first access, the first row of an STX, or the pick of a dead store): allocate its pending entry and reserve its rows
   * - ``st_open_ctx``
     - agen
     - 2
     - context
   * - ``st_open_req``
     - agen
     - ``JV_REQ_W``
     - the request, live bit included
   * - ``st_index_valid``
     - agen
     - 1
     - one index row of the open STX of ``st_index_ctx``, sent in order between its open and its close
   * - ``st_index_ctx``
     - agen
     - 2
     - context
   * - ``st_index_data``
     - agen
     - 256
     - the row, eight 32-bit indices
   * - ``st_close_valid``
     - agen
     - 1
     - combinational, in P+2 of the store's last access or of its dead pick: translation is complete
   * - ``st_close_ctx``
     - agen
     - 2
     - context
   * - ``st_close_fault``
     - agen
     - 32
     - the slots of the store's lowest faulting element, or zero; sent as the check
   * - ``st_close_lo0``
     - agen
     - 40
     - first byte of the first physical range
   * - ``st_close_hi0``
     - agen
     - 40
     - last byte of the first physical range
   * - ``st_close_two``
     - agen
     - 1
     - the second range is used (a unit-stride store across a page boundary)
   * - ``st_close_lo1``
     - agen
     - 40
     - first byte of the second range
   * - ``st_close_hi1``
     - agen
     - 40
     - last byte of the second range

A unit-stride store has one range per page part. A strided or indexed store has one range, the hull of its elements' physical bytes, and ``st_close_two`` low. A dead or faulting store has no range. The store unit sends the check in P+3 at the earliest, in program order per context, and the checks of the contexts interleave round robin.

Store data from ``s_axis_store`` fills the two data rows of the oldest store of its context that is live and has no data. A pulse of ``retire_store[c]`` with ``retire_valid[c]`` retires the oldest live store of context c that has not retired. A retired store whose data has arrived is written: in program order per context, round robin over contexts, the store unit picks one access per cycle (Q), looks it up on the write port in Q+1, drives ``m_axi_awvalid`` in Q+3 and the first ``m_axi_wvalid`` in Q+5, after the store RAM read that forms the beat. Accesses are formed as in access generation, so a unit-stride store is one burst per page part and a strided or indexed store one single-beat write per block of up to four elements. A write-port miss squashes the context's later picks as in access generation. A lookup with no mapping or no write permission writes nothing for its elements, sends no AW or W beat, reports ``err_lookup_*`` and counts as an answered access. All rows of a store, data and index, are freed together once its last access is answered and its last W beat has been accepted, because a write-port miss can squash an access and pick it again. The ranges and the pending entry are kept until every access of the store has received its write response or failed its lookup, so a store whose pages have lost their mapping still releases them.

Hazards
-------

.. list-table::
   :header-rows: 1
   :widths: 22 14 8 56

   * - signal
     - from
     - width
     - meaning
   * - ``hazard_valid``
     - agen
     - 1
     - combinational, in P+2 of a load access that hits: check it against the context's pending stores
   * - ``hazard_ctx``
     - agen
     - 2
     - context
   * - ``hazard_lo``
     - agen
     - 40
     - physical address of the first byte of the access's first block
   * - ``hazard_hi``
     - agen
     - 40
     - physical address of the last byte of its last block
   * - ``hazard_wait``
     - store
     - 1
     - combinational, same cycle: [``hazard_lo``, ``hazard_hi``] overlaps a range of a pending store of the context that is not dead
   * - ``range_freed``
     - store
     - C
     - the cycle after a pending store of the context released its ranges (its last write response, or its death)

A load access with ``hazard_wait`` does not read. The context waits and picks the access again in the cycle after the next ``range_freed[c]``. Every pending store of the context is older than the access, because access generation takes the ops of a context in order and a store's ranges are known at its close.

Registers, events and status
----------------------------

``jv_lsu_csr`` is the APB4 completer (``s_apb_*`` of ``jv_lsu``) and drives ``irq``. The other units report to it with the pulses below, each high for one cycle per event, and with one idle bit per context from each unit.

.. list-table::
   :header-rows: 1
   :widths: 22 14 8 56

   * - signal
     - from
     - width
     - meaning
   * - ``err_overflow``
     - req
     - C
     - a request met a full queue
   * - ``err_index``
     - agen
     - C
     - an index beat broke the packet rule (interface document, section Load-store streams)
   * - ``err_write_valid``
     - store
     - 1
     - a write response with SLVERR or DECERR arrived
   * - ``err_write_ctx``
     - store
     - 2
     - its context (BID)
   * - ``err_write_addr``
     - store
     - 40
     - the AWADDR of the failing write
   * - ``err_write_tag``
     - store
     - 8
     - tag of the store
   * - ``err_lookup_valid``
     - store
     - 1
     - a write-port lookup found no mapping or no write permission
   * - ``err_lookup_ctx``
     - store
     - 2
     - context
   * - ``err_lookup_addr``
     - store
     - 48
     - virtual address of the first element of the access (the first byte of a unit-stride page part)
   * - ``err_lookup_tag``
     - store
     - 8
     - tag of the store
   * - ``err_store_proto``
     - store
     - C
     - a store beat of a context with no live store waiting for data, or with TLAST on the wrong beat
   * - ``ev_load_op``
     - load
     - C
     - beat 1 of a load op was accepted
   * - ``ev_read_beat``
     - load
     - C
     - a read beat of the context arrived
   * - ``ev_store_op``
     - store
     - C
     - the last write response of a live store arrived
   * - ``ev_write_beat``
     - store
     - C
     - a W beat of the context was accepted
   * - ``ev_tlb_miss``
     - tlb
     - C
     - a walk request of the context was accepted (either port)
   * - ``ev_hazard``
     - agen
     - C
     - the context's current access waits on a store range
   * - ``req_idle``
     - req
     - C
     - the context's request queue is empty
   * - ``agen_idle``
     - agen
     - C
     - no current op, no index row held
   * - ``load_idle``
     - load
     - C
     - no load op reserved
   * - ``store_idle``
     - store
     - C
     - no pending store

The two store-error channels are independent, so a write response and a lookup failure of the same cycle are both reported in that cycle, and ``jv_lsu_csr`` takes both. When they belong to one context and STORE_ERROR holds no failure, the write response is recorded as the first one.
