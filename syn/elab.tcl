# whole-design elaboration checks: no latch, no combinational loop, no undriven or multiply driven net
# DEFINES holds NAME=VALUE overrides of the primary counts for a reduced build
set defines {}
if {[info exists ::env(DEFINES)]} {
  foreach define $::env(DEFINES) {
    lappend defines -D $define
  }
}
yosys read_slang {*}$defines -Irtl -f rtl/jv.f dv/models/fakeregfile_64x64.v --top jv_top
yosys hierarchy -check -top jv_top
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
yosys stat
