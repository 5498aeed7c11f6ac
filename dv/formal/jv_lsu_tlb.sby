[tasks]
walks
reach

[options]
walks: mode prove
walks: depth 3
reach: mode cover
reach: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -I. -DJV_CTX_N=2 -DJV_TLB_N=4 jv_lsu_tlb.v jv_lsu_tlb_formal.sv --top jv_lsu_tlb_formal
prep -top jv_lsu_tlb_formal

[files]
../../rtl/jv_defs.vh
../../rtl/jv_lsu_tlb.v
jv_lsu_tlb_formal.sv
