[tasks]
stream
reach

[options]
stream: mode bmc
stream: depth 19
reach: mode cover
reach: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -I. -DJV_CTX_N=2 -DJV_LOAD_ROWS=4 -DJV_LANE_N=4 jv_ram_1r1w.v jv_ram_1r1w_mask.v fakeregfile_64x64.v jv_lsu_load.v jv_lsu_load_formal.sv --top jv_lsu_load_formal
prep -top jv_lsu_load_formal

[files]
../../rtl/jv_defs.vh
../../rtl/jv_ram_1r1w.v
../../rtl/jv_ram_1r1w_mask.v
../../dv/models/fakeregfile_64x64.v
../../rtl/jv_lsu_load.v
jv_lsu_load_formal.sv
