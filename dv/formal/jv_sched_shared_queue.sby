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
depth8: read_slang -I. -G DEPTH=8 jv_ram_1r1w.v fakeregfile_64x64.v jv_sched_shared_queue.v jv_sched_shared_queue_formal.sv --top jv_sched_shared_queue_formal
reach: read_slang -I. -G DEPTH=8 jv_ram_1r1w.v fakeregfile_64x64.v jv_sched_shared_queue.v jv_sched_shared_queue_formal.sv --top jv_sched_shared_queue_formal
depth4: read_slang -I. -G DEPTH=4 jv_ram_1r1w.v fakeregfile_64x64.v jv_sched_shared_queue.v jv_sched_shared_queue_formal.sv --top jv_sched_shared_queue_formal
prep -top jv_sched_shared_queue_formal

[files]
../../rtl/jv_defs.vh
../../rtl/jv_ram_1r1w.v
../../dv/models/fakeregfile_64x64.v
../../rtl/jv_sched_shared_queue.v
jv_sched_shared_queue_formal.sv
