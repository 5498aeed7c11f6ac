[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I. -DJV_LANE_N=4 jv_fma.v jv_fma_lane.v jv_fma_csa.v jv_fma_lzc.v jv_fma_unpack.v jv_fma_mutant.v jv_fma_miter.sv --top jv_fma_miter
prep -top jv_fma_miter
# the lanes of the two copies see the same inputs, so merging them leaves only the mutated output stage
flatten
opt -full
setundef -anyseq

[files]
jv_defs.vh
jv_fma.v
jv_fma_lane.v
jv_fma_csa.v
jv_fma_lzc.v
jv_fma_unpack.v
jv_fma_mutant.v
jv_fma_miter.sv
