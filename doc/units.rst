Unit interfaces
===============

The units of ``jv_top`` talk over the signals below. Field layouts of the packed buses are in ``rtl/jv_defs.vh``. A cycle named t is the cycle in which a signal is high. Unless a signal is marked combinational, it is driven from a register.

Issue to rename
---------------

``iq_valid[c]`` and ``iq_uop[c]`` present the head entry of context c's issue queue, already decoded: opcode, illegal bit, resolved rounding mode, captured trap enable, register numbers, scalar, tag and load number. Rename pulses ``iq_pop[c]`` (combinational) in the cycle it renames that entry, and the next entry is presented from the next cycle. An op written on the port in cycle t is at the head in cycle t+1 when the queue was empty.

``ld_note_valid[c]``, ``ld_note_seq[c]`` and ``ld_note_live[c]`` are combinational in the cycle t in which a load op (LD, LDS or LDX) is written on context c's port. ``ld_note_seq`` is the op's number in the context's load order (five bits, wrapping), and ``ld_note_live`` is high when the op entered the queue and is legal, and low when it is illegal (it is never dispatched), was dropped at a full queue or was discarded during a trap. Accepted load ops carry the same number in ``iq_uop`` and on the dispatch bus.

``st_note_valid[c]`` and ``st_note_live[c]`` do the same for every store op (ST, STS, STX) and ``ix_note_valid[c]`` and ``ix_note_live[c]`` for every indexed op (LDX, STX), with the same meaning of live. The memory path counts them to place store checks and index packets. ``issue_mark[c]`` is the port's write-cycle mark, combinational from the same classification.

The decoder turns LDS and LDX into LD and STS and STX into ST (``JV_UOP_OPC``), and it marks indexed ops (``JV_UOP_INDEXED``) and the .H forms among them (``JV_UOP_PAIR``). Rename reads the map of an indexed op's vb and vb+1 through the accumulator reads, which memory ops do not use otherwise, and dispatches them as ``pc0`` and ``pc1``. ``ix_room[c]`` is high when the memory path's index queue of context c (four entries) has room, and rename dispatches an indexed op only then.

Dispatch
--------

``disp_valid`` and ``disp_bus`` are combinational from rename in its rename cycle R. The scheduler captures FMA ops (FMAW.VV, FMAW.VF, FMA.VV) and convert ops (CVT.N, CVT.W, MOV), the memory path captures LD and ST, each at the end of R, and the op may be selected from R+1. Illegal ops are not dispatched. The bus carries the context, reorder index, opcode, resolved rounding mode, captured overflow trap enable (``JV_DISP_TRAP_EN``, the bit that rename also writes into the reorder entry), the new destination registers ``pd0`` and ``pd1``, the source registers ``pa0``, ``pa1``, ``pb``, ``pc0`` and ``pc1``, the scalar, the load number and the tag. Fields an op does not use are don't-care.

.. list-table::
   :header-rows: 1

   * - op
     - pd0 / pd1
     - sources
   * - FMAW.VV
     - vd / vd+1
     - pa0 = va, pb = vb, pc0 = vc, pc1 = vc+1
   * - FMAW.VF
     - vd / vd+1
     - pa0 = va, pc0 = vc, pc1 = vc+1, scalar
   * - FMA.VV
     - vd
     - pa0 = va, pb = vb, pc0 = vc
   * - CVT.N
     - vd
     - pa0 = va, pa1 = va+1
   * - CVT.W
     - vd / vd+1
     - pa0 = va
   * - MOV
     - vd
     - pa0 = va
   * - LD, LDS
     - vd
     - load number
   * - LDX
     - vd
     - load number, pc0 = vb, pc1 = vb+1 (.H)
   * - ST, STS
     - 
     - pa0 = va
   * - STX
     - 
     - pa0 = va, pc0 = vb, pc1 = vb+1 (.H)

``fma_room[c]``, ``cvt_room[c]``, ``ld_room[c]`` and ``st_room[c]`` are high when the named per-context queue has at least one free entry, counting every op captured up to the previous cycle. Rename dispatches an op only when its queue has room. The destination halves of a dispatched op become not ready when the op is captured.

Completion
----------

Four ports report element groups done to the reorder buffers: ``fma_done`` and ``cvt_done`` from the scheduler, ``ld_done`` and ``st_done`` from the memory path. Each is a valid bit and a bundle of context, reorder index, group, flags, an exception bit and a lane. For FMA and convert groups the exception bit and lane are the overflow and lowest overflowing lane. For a load beat they are the fault and the lowest faulting slot of that beat. An event in cycle D marks the group done from D+1, so the entry can commit in D+1.

- ``fma_done`` is high in the FMA writeback cycle.
- ``cvt_done`` is high in the cycle the group leaves the convert unit.
- ``ld_done`` is high in the cycle the beat is written to the register file.
- ``st_done`` is high in the cycle the second half of the store has been read (both beats are then in the output buffer), or the cycle after the store's check arrived at the head of its context with a fault bit. Rename treats an ST as done on any event. A fault report has the exception bit set, and its group bit and lane give the lowest faulting 16-bit slot (slot = 16 x group + lane). A flush of the store's context withdraws a fault report in the flush cycle.

Reorder state and rollback
--------------------------

``rob_head[c]`` and ``rob_head_valid[c]`` give the reorder index of the oldest entry of context c. ``rob_empty[c]`` is high when the buffer holds no entry. ``rob_wait[c]`` and ``rob_wait_valid[c]`` give, from a register, the oldest entry of context c that is not yet done, so every entry older than it is done. ``retire_store[c]`` is high with ``retire_valid[c]`` when the committed op is a store.

A trap of context c is decided in cycle T. ``flush[c]`` pulses in cycle T+1. In T+1 every unit suppresses every register write, ready-bit set, done report, store read and landing-RAM write of context c, and at the end of T+1 it drops every queue entry, pipeline stage and buffer entry of context c. The write buffers are the exception: an entry of an op that has committed stays, and its drain is made in T+1 as in any other cycle, while an entry of an uncommitted op is dropped in T+1 without its drain, through ``free_return`` below. Rename itself rolls back at the end of T and ignores done events for entries it no longer holds. The trap record is on the trap port from T+1.

``free_return[p]`` is high, combinationally, in the cycle in which rename returns physical register p to the free list: the commit cycle of the op that replaces p in its context's map, or the trap cycle T for every register that the context holds pending. Rename can take p again from the next cycle. The scheduler registers the vector and, in the next cycle, drops a write-buffer entry of p, and a drain booked for that cycle is not made. Every reader of p has read it by then, because its op is older than the commit or is squashed by the rollback.

Register file ports
-------------------

Port p = 2 x bank + half of ``jv_vrf`` has ``rd_en``, ``rd_row``, ``wr_en``, ``wr_row`` and ``wr_data``, driven by the scheduler, and ``rd_data``, valid the cycle after ``rd_en``. A port is read and written at the same row in one cycle only when the write is a write-buffer drain. ``jv_vrf`` then does not read its macros, ``rd_data`` is undefined in the next cycle, and the scheduler takes the read's data from the buffer entry.

Every read of a bank half that the scheduler presents in cycle X (``rd_en``, ``rd_row``, including a store or index read granted in X) is compared with the valid entries of that half's write buffer in X. On a match, which includes an entry drained in X, the scheduler registers the entry's data and a hit flag in X, and in X+1 every reader of the port (FMA operands, convert source, ``st_rd_data``) gets the entry's data instead of ``rd_data``. An entry dropped in X is not matched.

FMA and convert pipelines
-------------------------

The scheduler drives ``fma_in_*`` two cycles after the last read cycle L of the group, which is the select of a conflict-free FMAW's group 0 and comes one cycle later for each further read cycle and for each cycle in which convert reads hold a read cycle back. The FMA unit returns the group on ``fma_out_*`` five cycles later, in L+7, the writeback cycle. The scheduler drives ``cvt_in_*`` two cycles after the select of a convert group, and the convert unit returns it on ``cvt_out_*`` two cycles later. The execution tag carries the context, reorder index, group and destination register. Both units drop groups of a context in its ``flush`` cycle. In a cycle in which the FMA unit returns no group, ``fma_out_flags``, ``fma_out_ovf`` and ``fma_out_ovf_lane`` are zero, and ``fma_out_ovf_lane`` is zero for a group without overflow.

``fma_mark`` is the early overflow mark of the group in the FMA unit's first stage. It is the output ``mark`` of ``jv_fma``, computed from the per-lane output ``mark`` of each ``jv_fma_lane``, and the input ``fma_mark`` of ``jv_sched``. It is high in cycle t+1 exactly when a group entered on ``fma_in`` in cycle t (``fma_in_valid`` high, its context not flushed in t) and at least one of its sixteen lanes is marked, by the test in the architecture document, section Early overflow mark. Each lane drives its ``mark`` combinationally from ``in_a``, ``in_b`` and ``in_c`` in the cycle the group is on ``fma_in``, and ``fma_mark`` is the AND of two registers of stage 1, the group's valid bit and the OR of the sixteen lane marks, with no other logic after them, because the scheduler uses it in its select path. It is low during reset and carries no tag, since at most one group enters per cycle and the scheduler knows which one it presented. A flush of the group's context in t+1 may leave it high, and the scheduler ignores it then. The FMA unit does not see trap enables and marks every group, and the scheduler takes the trap enable from its own writeback reservation.

Memory path and scheduler
-------------------------

``ld_wr_req``, ``ld_wr_pd``, ``ld_wr_half``, ``ld_wr_data`` and ``ld_wr_aged`` ask for one load-beat write, held until ``ld_wr_gnt`` (combinational) is high. In a cycle with request and grant the beat is written, its ready bit is set and the memory path reports ``ld_done``. ``ld_wr_aged`` is high once the request has waited eight cycles. The scheduler takes a granted load write as a readiness notice for its register half in the grant cycle, as it does for its own writes (see the architecture document, section Arbitration and isolation). This needs no other signal, but the memory path must keep driving ``ld_wr_req``, ``ld_wr_pd`` and ``ld_wr_half`` from registers, with at most a flush of the request's context gating ``ld_wr_req``.

``st_rd_req``, ``st_rd_pd``, ``st_rd_half`` and ``st_rd_aged`` ask for one store read, held until ``st_rd_gnt`` (combinational). The read port is driven in the grant cycle and ``st_rd_data`` is valid the next cycle. Index reads share this port. A store and an index read take the request register in turn when both wait, and the two halves of a store follow each other. An index read whose context is flushed while it waits for its grant is withdrawn, and its beat is sent without a read.

Inside the memory path, ``jv_vmem_check`` takes the check stream in its arrival cycle and holds the checks of live stores, sixteen per context, which is enough because the load-store unit sends the check of a live store only while the store holds one of its sixteen pending entries, and the store takes its check before it retires. It presents each context's oldest held check to the store unit (``chk_valid``, ``chk_fault``, ``chk_slot``), which takes it with ``chk_pop``. ``jv_vmem_index`` keeps the index order, the credit and the index queues, and hands the reads of one packet at a time to the store unit's request register (``ix_req_*``, taken with ``ix_req_take``, answered with ``ix_rsp_valid``). A packet starts through a register, so its first read is granted in the cycle after its start at the earliest.

Counter events
--------------

``ev_accept``, ``ev_discard``, ``ev_afull`` and ``err_overflow`` come from ``jv_issue``, ``ev_fma_slot``, ``ev_cvt_group`` and ``ev_fma_lost`` from ``jv_sched``, and ``err_ldproto`` and ``err_chkproto`` from ``jv_vmem``. Each is one bit per context, high for one cycle per counted event. ``jv_csr`` also takes the retire and trap ports and ``flush``.

Observation points
------------------

The testbench monitors bind to ``jv_top`` and read only these wires: ``disp_valid`` and ``disp_bus`` (rename), ``fma_in_valid`` and ``fma_in_tag`` (an FMA group enters the lanes), ``fma_out_valid`` and ``fma_out_tag`` (FMA writeback), ``cvt_in_valid`` and ``cvt_in_tag`` (a convert group enters, two cycles after its select), ``fma_mark`` (the group that entered in the cycle before is marked), ``cvt_out_valid``, ``cvt_out_tag``, ``cvt_out_kind`` and ``cvt_out_result`` (a convert group leaves the unit, and its result is the value of its register half from that cycle, written directly or buffered), the four completion ports, ``rob_head``, ``rob_head_valid``, ``flush`` and the register-file ports. The exceptions read state that no port shows: the select-hold check, which is bound inside ``jv_sched_fma`` and reads the select hold of the issue stage, and the write-buffer checks and cover point, which read the scheduler's buffer entries and rename's commit.
