[tasks]
depth8
depth4
reach

[options]
depth8: mode prove
depth4: mode prove
depth 4
reach: mode cover
reach: depth 14

[engines]
smtbmc yices

[script]
depth8: read_slang -I. -G DEPTH=8 jv_sched_queue.v jv_sched_queue_formal.sv --top jv_sched_queue_formal
reach: read_slang -I. -G DEPTH=8 jv_sched_queue.v jv_sched_queue_formal.sv --top jv_sched_queue_formal
depth4: read_slang -I. -G DEPTH=4 jv_sched_queue.v jv_sched_queue_formal.sv --top jv_sched_queue_formal
prep -top jv_sched_queue_formal

[files]
../../rtl/jv_defs.vh
../../rtl/jv_sched_queue.v
jv_sched_queue_formal.sv
