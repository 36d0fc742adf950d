# -----------------------------------------------------------------------------
# time_reset.tcl : time the reset paths once placement buffered them
# -----------------------------------------------------------------------------

set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  unset_path_exceptions -from $reset_ports
  puts "reset paths from rst_n are timed from here on"
}
