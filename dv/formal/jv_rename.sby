[tasks]
own
counters
chain
hold
reach

[options]
own: mode bmc
own: depth 7
counters: mode bmc
counters: depth 6
chain: mode bmc
chain: depth 5
hold: mode prove
hold: depth 3
reach: mode cover
reach: depth 6

[engines]
own: smtbmc bitwuzla
counters: smtbmc yices
chain: smtbmc yices
hold: smtbmc yices
reach: smtbmc yices

[script]
own: read_slang -I. -DPARTITION jv_ram_1r1w.v fakeregfile_64x64.v jv_rename_free.v jv_rename_rob.v jv_rename.v jv_rename_formal.sv --top jv_rename_formal
counters: read_slang -I. -DCOUNTERS jv_ram_1r1w.v fakeregfile_64x64.v jv_rename_free.v jv_rename_rob.v jv_rename.v jv_rename_formal.sv --top jv_rename_formal
chain: read_slang -I. -DJV_CTX_N=2 -DJV_PREG_N=96 -DPARTITION -DCOUNTERS -DCHAIN jv_ram_1r1w.v fakeregfile_64x64.v jv_rename_free.v jv_rename_rob.v jv_rename.v jv_rename_formal.sv --top jv_rename_formal
hold: read_slang -I. -DHOLD jv_ram_1r1w.v fakeregfile_64x64.v jv_rename_free.v jv_rename_rob.v jv_rename.v jv_rename_formal.sv --top jv_rename_formal
reach: read_slang -I. jv_ram_1r1w.v fakeregfile_64x64.v jv_rename_free.v jv_rename_rob.v jv_rename.v jv_rename_formal.sv --top jv_rename_formal
prep -top jv_rename_formal

[files]
../../rtl/jv_defs.vh
../../rtl/jv_ram_1r1w.v
../../dv/models/fakeregfile_64x64.v
../../rtl/jv_rename_free.v
../../rtl/jv_rename_rob.v
../../rtl/jv_rename.v
jv_rename_formal.sv
