# the reset reaches the registers unbuffered until placement, so the floorplan
# timing repair skips its paths; they are timed again from placement on
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  if {[info exists ::jv_reset_untimed]} {
    unset_path_exceptions -from $reset_ports
    unset ::jv_reset_untimed
  } else {
    set_false_path -from $reset_ports
    set ::jv_reset_untimed 1
  }
}
