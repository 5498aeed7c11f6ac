# worst slack and worst paths at each corner, and nets left without wires
set handle [open $::env(REPORTS_DIR)/6_jv_signoff.rpt w]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  set setup [sta::time_sta_ui [sta::worst_slack_scene $scene max]]
  set hold [sta::time_sta_ui [sta::worst_slack_scene $scene min]]
  puts $handle [format "%s setup %.1f hold %.1f" $corner $setup $hold]
}

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $handle "unrouted nets $unrouted"
close $handle

foreach corner $::env(CORNERS) {
  report_checks -path_delay min_max -scenes $corner -group_path_count 5 -digits 1 \
    > $::env(REPORTS_DIR)/6_jv_paths_$corner.rpt
}
