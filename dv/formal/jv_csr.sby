[tasks]
counters
reach

[options]
counters: mode prove
counters: depth 2
reach: mode cover
reach: depth 10

[engines]
smtbmc yices

[script]
read_slang -I. jv_csr.v jv_csr_formal.sv --top jv_csr_formal
prep -top jv_csr_formal

[files]
../../rtl/jv_defs.vh
../../rtl/jv_csr.v
jv_csr_formal.sv
