# elaboration checks of one load-store unit, named by TOP: no latch, no
# combinational loop, no undriven or multiply driven net
yosys read_slang -Irtl -f rtl/jv_lsu.f rtl/jv_ram_1r1w.v dv/models/fakeregfile_64x64.v --top $::env(TOP)
yosys hierarchy -check -top $::env(TOP)
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
yosys stat
