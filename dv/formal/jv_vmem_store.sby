[tasks]
order
drain
reach

[options]
order: mode prove
order: depth 2
drain: mode prove
drain: depth 2
reach: mode cover
reach: depth 16

[engines]
smtbmc bitwuzla

[script]
order: read_slang -I. jv_vmem_store.v jv_vmem_store_formal.sv --top jv_vmem_store_formal
drain: read_slang -I. -DIDEAL jv_vmem_store.v jv_vmem_store_formal.sv --top jv_vmem_store_formal
reach: read_slang -I. jv_vmem_store.v jv_vmem_store_formal.sv --top jv_vmem_store_formal
prep -top jv_vmem_store_formal

[files]
../../rtl/jv_defs.vh
../../rtl/jv_vmem_store.v
jv_vmem_store_formal.sv
