[tasks]
oldest_equal
oldest_4211
reach

[options]
oldest_equal: mode bmc
oldest_equal: depth 15
oldest_4211: mode bmc
oldest_4211: depth 15
reach: mode cover
reach: depth 16

[engines]
oldest_equal: abc bmc3
oldest_4211: abc bmc3
reach: smtbmc bitwuzla

[script]
oldest_equal: read_slang -I. -DWEQUAL -DOLDEST=10 jv_sched_fma_arb.v jv_sched_fma_arb_formal.sv --top jv_sched_fma_arb_formal
oldest_4211: read_slang -I. -DW4211 -DOLDEST=10 jv_sched_fma_arb.v jv_sched_fma_arb_formal.sv --top jv_sched_fma_arb_formal
reach: read_slang -I. -DW4211 -DOLDEST=10 jv_sched_fma_arb.v jv_sched_fma_arb_formal.sv --top jv_sched_fma_arb_formal
prep -top jv_sched_fma_arb_formal
# abc reads no undefined bits, so out-of-range selects become free values
oldest_equal: flatten
oldest_equal: techmap
oldest_equal: opt -fast
oldest_equal: setundef -anyseq
oldest_4211: flatten
oldest_4211: techmap
oldest_4211: opt -fast
oldest_4211: setundef -anyseq

[files]
../../rtl/jv_defs.vh
../../rtl/jv_sched_fma_arb.v
jv_sched_fma_arb_formal.sv
