+incdir+rtl
rtl/jv_ram_1r1w.v
rtl/jv_vrf.v
rtl/jv_fma_unpack.v
rtl/jv_fma_csa.v
rtl/jv_fma_lzc.v
rtl/jv_fma_lane.v
rtl/jv_fma.v
rtl/jv_cvt_lane.v
rtl/jv_cvt.v
rtl/jv_issue.v
rtl/jv_rename_free.v
rtl/jv_rename_rob.v
rtl/jv_rename.v
rtl/jv_sched_queue.v
rtl/jv_sched_shared_queue.v
rtl/jv_sched_fma_plan.v
rtl/jv_sched_fma_head.v
rtl/jv_sched_fma_notice.v
rtl/jv_sched_fma_turn.v
rtl/jv_sched_fma_arb.v
rtl/jv_sched_fma_opnd.v
rtl/jv_sched_fma_issue.v
rtl/jv_sched_fma.v
rtl/jv_sched_cvt.v
rtl/jv_sched_wbuf.v
rtl/jv_sched.v
rtl/jv_vmem_load.v
rtl/jv_vmem_store.v
rtl/jv_vmem_check.v
rtl/jv_vmem_index.v
rtl/jv_vmem.v
rtl/jv_csr.v
rtl/jv_config_check.v
rtl/jv_top.v
