[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I. jv_lsu_req.v jv_lsu_req_mutant.v jv_lsu_req_miter.sv --top jv_lsu_req_miter
prep -top jv_lsu_req_miter

[files]
jv_defs.vh
jv_lsu_req.v
jv_lsu_req_mutant.v
jv_lsu_req_miter.sv
