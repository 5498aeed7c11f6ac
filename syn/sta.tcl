set top $::env(TOP)
set out $::env(OUT)

if {[catch {
  foreach lib [lsort [glob $out/lib/*.lib]] {
    read_liberty $lib
  }
  read_liberty $::env(LIB_DIR)/fakeregfile_64x64.lib
  read_verilog $out/$top.v
  link_design $top
  read_sdc syn/jv.sdc

  # reset fans out to the registers unbuffered until placement, so those paths
  # are timed only after layout; its few paths to output ports stay timed
  set reset_ports [get_ports -quiet rst_n]
  if {[llength $reset_ports] > 0} {
    set_false_path -from $reset_ports -to [all_registers -data_pins]
  }

  check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops
  report_checks -path_delay max -group_path_count 5 -fields {slew cap fanout net} \
    -digits 1 > $out/setup.rpt
  report_checks -path_delay min -group_path_count 5 -digits 1 > $out/hold.rpt
  set setup [worst_slack -max]
  set hold [worst_slack -min]
  set summary [format "setup slack %.1f ps, hold slack %.1f ps" $setup $hold]
  set handle [open $out/summary.txt w]
  puts $handle $summary
  close $handle
  puts $summary
} message]} {
  puts "Error: $message"
  exit 1
}
exit 0
