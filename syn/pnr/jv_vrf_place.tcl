# register-file macros in one row per bank and its ports at the channel ends
#
# every signal pin of fakeregfile_64x64 sits on the west edge, so the macros
# of a row face each other in pairs (mirrored left, unmirrored right) across a
# routing channel, and their backs abut the next pair. banks 0 and 1 take their
# ports on the bottom edge, banks 2 and 3 on the top, each pair's buses in the
# span of its own channel; the wires pass over the macros on M5 to M7.
# macro corners sit on multiples of 0.432 um across and 4.32 um up, where
# the M4 pin tracks, the M5 tracks and the cell rows line up.

set pair_start 6.48
set pair_pitch 34.128
set pair_span 23.76
set row_start 8.64
set row_pitch 34.56
set macro_width 8.36

set block [ord::get_db_block]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne "fakeregfile_64x64"} {
    continue
  }
  if {![regexp {g_port\\?\[([0-9]+)\\?\].*g_column\\?\[([0-9]+)\\?\]} [$inst getName] -> port column]} {
    error "unexpected register-file macro [$inst getName]"
  }

  # pairs of columns, bank half 0 on the left of the row
  set pair [expr {($port % 2) * 2 + $column / 2}]
  set x [expr {$pair_start + $pair * $pair_pitch}]
  set orientation MY
  if {$column % 2} {
    set x [expr {$x + $pair_span}]
    set orientation R0
  }
  set y [expr {$row_start + ($port / 2) * $row_pitch}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
}

# bus widths
foreach bterm [$block getBTerms] {
  if {[regexp {^([a-z_]+)\[[0-9]+\]$} [$bterm getName] -> bus]} {
    incr width($bus)
  }
}
set port_n $width(wr_en)
set bits(wr_data) [expr {$width(wr_data) / $port_n}]
set bits(rd_data) $bits(wr_data)
set bits(wr_row) [expr {$width(wr_row) / $port_n}]
set bits(rd_row) $bits(wr_row)
set bits(wr_en) 1
set bits(rd_en) 1

# a 64-bit column of write and read data per macro, rows and enables by the
# first pair of their half
foreach bterm [$block getBTerms] {
  if {![regexp {^([a-z_]+)\[([0-9]+)\]$} [$bterm getName] -> bus bit]} {
    continue
  }
  set port [expr {$bit / $bits($bus)}]
  set pair [expr {($port % 2) * 2}]
  if {$bus in {wr_data rd_data}} {
    incr pair [expr {($bit % $bits($bus)) / 128}]
  }
  set edge [expr {$port < $port_n / 2 ? "bottom" : "top"}]
  lappend pins($edge,$pair) [$bterm getName]
}

foreach key [array names pins] {
  lassign [split $key ,] edge pair
  set left [expr {$pair_start + $pair * $pair_pitch - 1.0}]
  set right [expr {$pair_start + $pair * $pair_pitch + $pair_span + $macro_width + 1.0}]
  set_io_pin_constraint -pin_names $pins($key) -region $edge:$left-$right
}
