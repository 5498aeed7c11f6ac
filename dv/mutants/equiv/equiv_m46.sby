[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
# all four contexts and their eight walk slots, with four entries, because at 32 entries the
# induction step did not close within the script's 15 minutes
read_slang -I. -DJV_TLB_N=4 jv_lsu_tlb.v jv_lsu_tlb_mutant.v jv_lsu_tlb_miter.sv --top jv_lsu_tlb_miter
prep -top jv_lsu_tlb_miter

[files]
jv_defs.vh
jv_lsu_tlb.v
jv_lsu_tlb_mutant.v
jv_lsu_tlb_miter.sv
