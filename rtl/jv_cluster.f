-f rtl/jv.f
-f rtl/jv_lsu.f
rtl/jv_cluster.v
