+incdir+rtl
rtl/jv_ram_1r1w_mask.v
rtl/jv_lsu_req.v
rtl/jv_lsu_tlb.v
rtl/jv_lsu_load.v
rtl/jv_lsu_csr.v
rtl/jv_lsu_agen.v
rtl/jv_lsu.v
