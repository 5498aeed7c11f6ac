+incdir+rtl
rtl/jv_ram_1r1w.v
rtl/jv_lsu_tlb.v
