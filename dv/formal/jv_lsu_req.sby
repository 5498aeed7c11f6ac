[tasks]
queue
reach

[options]
queue: mode prove
queue: depth 4
reach: mode cover
reach: depth 14

[engines]
smtbmc yices

[script]
read_slang -I. jv_lsu_req.v jv_lsu_req_formal.sv --top jv_lsu_req_formal
prep -top jv_lsu_req_formal

[files]
../../rtl/jv_defs.vh
../../rtl/jv_lsu_req.v
jv_lsu_req_formal.sv
