yosys -import

set top $::env(TOP)
set out $::env(OUT)
set libs [lsort [glob $out/lib/*.lib]]
set period [expr {[info exists ::env(CLOCK_PERIOD)] ? $::env(CLOCK_PERIOD) : 2500}]
set platform $::env(FLOW_HOME)/platforms

# the stock flow's ASAP7 don't-use list
set dont_use {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $cell
}
set liberty_args {}
foreach lib $libs {
  lappend liberty_args -liberty $lib
}

# cells and register-file macros are black boxes with known pin directions
foreach lib $libs {
  read_liberty -lib $lib
}
read_liberty -lib $::env(LIB_DIR)/fakeregfile_64x64.lib

# KEEP_HIERARCHY keeps the modules apart, so that stat counts cells per submodule
set keep [info exists ::env(KEEP_HIERARCHY)]
set flatten [expr {$keep ? {} : {-flatten}}]
set slang_keep [expr {$keep ? {--keep-hierarchy} : {}}]

read_slang -D SYNTHESIS -Irtl -f $::env(RTL_F) --top $top --ignore-assertions {*}$slang_keep
hierarchy -check -top $top

# coarse and fine passes as in the stock flow, with its parallel-prefix adders
set synth_args [list -noabc -extra-map $platform/common/lcu_kogge_stone.v]
synth -top $top {*}$flatten -run :fine {*}$synth_args
synth -top $top -run fine: {*}$synth_args
opt -purge

# registers, then logic with the stock speed script, which buffers and sizes
dfflibmap {*}$liberty_args {*}$dont_use
opt
setundef -zero
set constraints [open $out/abc.constr w]
puts $constraints "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraints "set_load 3.898"
close $constraints
abc -script $::env(FLOW_HOME)/scripts/abc_speed.script {*}$liberty_args {*}$dont_use \
  -constr $out/abc.constr -D $period
splitnets
opt_clean -purge

hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
check -assert -mapped

tee -q -o $out/stat.txt stat {*}$liberty_args -liberty $::env(LIB_DIR)/fakeregfile_64x64.lib
write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
