# whole-design elaboration checks of the vector unit, or of the cluster with TOP=jv_cluster: no latch, no combinational loop, no undriven or multiply driven net
# DEFINES holds NAME=VALUE overrides of the primary counts for a reduced build
set defines {}
if {[info exists ::env(DEFINES)]} {
  foreach define $::env(DEFINES) {
    lappend defines -D $define
  }
}
set top jv_top
set list rtl/jv.f
if {[info exists ::env(TOP)] && $::env(TOP) eq "jv_cluster"} {
  set top jv_cluster
  set list rtl/jv_cluster.f
}
yosys read_slang {*}$defines -Irtl -f $list dv/models/fakeregfile_64x64.v --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
yosys stat
