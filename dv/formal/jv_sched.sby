[tasks]
aged
reach

[options]
aged: mode prove
aged: depth 4
reach: mode cover
reach: depth 13
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
aged: read_slang -I. jv_ram_1r1w.v fakeregfile_64x64.v jv_sched_queue.v jv_sched_shared_queue.v jv_sched_fma_plan.v jv_sched_fma_head.v jv_sched_fma_notice.v jv_sched_fma_turn.v jv_sched_fma_arb.v jv_sched_fma_opnd.v jv_sched_fma_issue.v jv_sched_fma.v jv_sched_cvt.v jv_sched_wbuf.v jv_sched.v jv_fma_unpack.v jv_fma_csa.v jv_fma_lzc.v jv_fma_lane.v jv_fma.v jv_cvt_lane.v jv_cvt.v jv_sched_formal.sv --top jv_sched_formal
reach: read_slang -I. -D JV_LANE_N=4 jv_ram_1r1w.v fakeregfile_64x64.v jv_sched_queue.v jv_sched_shared_queue.v jv_sched_fma_plan.v jv_sched_fma_head.v jv_sched_fma_notice.v jv_sched_fma_turn.v jv_sched_fma_arb.v jv_sched_fma_opnd.v jv_sched_fma_issue.v jv_sched_fma.v jv_sched_cvt.v jv_sched_wbuf.v jv_sched.v jv_fma_unpack.v jv_fma_csa.v jv_fma_lzc.v jv_fma_lane.v jv_fma.v jv_cvt_lane.v jv_cvt.v jv_sched_formal.sv --top jv_sched_formal
prep -top jv_sched_formal

[files]
../../rtl/jv_defs.vh
../../rtl/jv_ram_1r1w.v
../../dv/models/fakeregfile_64x64.v
../../rtl/jv_sched_fma.vh
../../rtl/jv_sched_queue.v
../../rtl/jv_sched_shared_queue.v
../../rtl/jv_sched_fma_plan.v
../../rtl/jv_sched_fma_head.v
../../rtl/jv_sched_fma_notice.v
../../rtl/jv_sched_fma_turn.v
../../rtl/jv_sched_fma_arb.v
../../rtl/jv_sched_fma_opnd.v
../../rtl/jv_sched_fma_issue.v
../../rtl/jv_sched_fma.v
../../rtl/jv_sched_cvt.v
../../rtl/jv_sched_wbuf.v
../../rtl/jv_sched.v
../../rtl/jv_fma_unpack.v
../../rtl/jv_fma_csa.v
../../rtl/jv_fma_lzc.v
../../rtl/jv_fma_lane.v
../../rtl/jv_fma.v
../../rtl/jv_cvt_lane.v
../../rtl/jv_cvt.v
jv_sched_formal.sv
