[tasks]
reference
oldest_equal
oldest_4211
progress_one
progress_4211
reach
progress_reach

[options]
reference: mode prove
reference: depth 2
oldest_equal: mode prove
oldest_equal: depth 12
oldest_4211: mode prove
oldest_4211: depth 12
progress_one: mode prove
progress_one: depth 2
progress_4211: mode prove
progress_4211: depth 2
reach: mode cover
reach: depth 16
progress_reach: mode cover
progress_reach: depth 20

[engines]
reference: smtbmc bitwuzla
oldest_equal: smtbmc bitwuzla
oldest_4211: smtbmc bitwuzla
progress_one: smtbmc bitwuzla
progress_4211: smtbmc bitwuzla
reach: smtbmc bitwuzla
progress_reach: smtbmc bitwuzla

[script]
reference: read_slang -I. jv_sched_fma_arb.v jv_sched_fma_arb_formal.sv --top jv_sched_fma_arb_formal
oldest_equal: read_slang -I. -DWEQUAL -DOLDEST=10 -DREFERENCE_HELD jv_sched_fma_arb.v jv_sched_fma_arb_formal.sv --top jv_sched_fma_arb_formal
oldest_4211: read_slang -I. -DW4211 -DOLDEST=10 -DREFERENCE_HELD jv_sched_fma_arb.v jv_sched_fma_arb_formal.sv --top jv_sched_fma_arb_formal
progress_one: read_slang -I. -DWONE -DPROGRESS jv_sched_fma_arb.v jv_sched_fma_arb_formal.sv --top jv_sched_fma_arb_formal
progress_4211: read_slang -I. -DW4211 -DPROGRESS jv_sched_fma_arb.v jv_sched_fma_arb_formal.sv --top jv_sched_fma_arb_formal
reach: read_slang -I. -DW4211 -DOLDEST=10 -DREFERENCE_HELD jv_sched_fma_arb.v jv_sched_fma_arb_formal.sv --top jv_sched_fma_arb_formal
progress_reach: read_slang -I. -DW4211 -DPROGRESS jv_sched_fma_arb.v jv_sched_fma_arb_formal.sv --top jv_sched_fma_arb_formal
prep -top jv_sched_fma_arb_formal
# induction starts from a free state, and that would include the contents of the case tables
# that proc turns into read-only memories, so every memory becomes logic first
flatten
memory_map
opt -fast

[files]
../../rtl/jv_defs.vh
../../rtl/jv_sched_fma_arb.v
jv_sched_fma_arb_formal.sv
