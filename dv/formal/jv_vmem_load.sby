[tasks]
pointers
beats
reach

[options]
pointers: mode prove
pointers: depth 4
beats: mode prove
beats: depth 2
reach: mode cover
reach: depth 16

[engines]
smtbmc bitwuzla

[script]
pointers: read_slang -I. -DPOINTERS_ONLY jv_ram_1r1w.v fakeregfile_64x64.v jv_vmem_load.v jv_vmem_load_formal.sv --top jv_vmem_load_formal
beats: read_slang -I. -DTHREE_CONTEXTS -DINDUCTION jv_ram_1r1w.v fakeregfile_64x64.v jv_vmem_load.v jv_vmem_load_formal.sv --top jv_vmem_load_formal
reach: read_slang -I. -DTWO_CONTEXTS jv_ram_1r1w.v fakeregfile_64x64.v jv_vmem_load.v jv_vmem_load_formal.sv --top jv_vmem_load_formal
prep -top jv_vmem_load_formal

[files]
../../rtl/jv_defs.vh
../../rtl/jv_ram_1r1w.v
../../dv/models/fakeregfile_64x64.v
../../rtl/jv_vmem_load.v
jv_vmem_load_formal.sv
