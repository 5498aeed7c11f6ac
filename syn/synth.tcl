yosys -import

set top $::env(TOP)
set out $::env(OUT)
set libs [lsort [glob $out/lib/*.lib]]
set period [expr {[info exists ::env(CLOCK_PERIOD)] ? $::env(CLOCK_PERIOD) : 2500}]
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}

# cells and register-file macros are black boxes with known pin directions
foreach lib $libs {
  read_liberty -lib $lib
}
read_liberty -lib $::env(LIB_DIR)/fakeregfile_64x64.lib

read_slang -Irtl -f $::env(RTL_F) --top $top --ignore-assertions
hierarchy -check -top $top

synth -top $top -flatten
opt_clean

# map to cells
set liberty_args {}
foreach lib $libs {
  lappend liberty_args -liberty $lib
}
dfflibmap {*}$liberty_args {*}$dont_use
abc {*}$liberty_args {*}$dont_use -D $period
opt_clean
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean
check -assert

tee -q -o $out/stat.txt stat {*}$liberty_args
write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
