# -----------------------------------------------------------------------------
# boundary.tcl : whole-design timing of a hierarchical netlist
# -----------------------------------------------------------------------------

# Environment: NETLIST, TOP, LIBS, SDC, KEPT (instance pattern of kept
# modules). Wires are not estimated here, so slacks read high against the
# synthesis estimate.
foreach name {NETLIST TOP LIBS SDC KEPT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "ERROR $name is not set"
    exit 2
  }
}

foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)

# -----------------------------------------------------------------------------
# Kept instances and their pins
# -----------------------------------------------------------------------------
set kept [get_cells $::env(KEPT)]
if {[llength $kept] == 0} {
  puts "ERROR no instance matches $::env(KEPT)"
  exit 1
}
set inputs  [get_pins -of_objects $kept -filter "direction == input"]
set outputs [get_pins -of_objects $kept -filter "direction == output"]
puts "@@ kept"
puts "instances [llength $kept]"
puts "input pins [llength $inputs]"
puts "output pins [llength $outputs]"

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
puts "@@ worst slack"
report_worst_slack -max -digits 1
report_tns -digits 1
puts "@@ into kept"
report_checks -through $inputs -path_delay max -format full -digits 1
puts "@@ out of kept"
report_checks -through $outputs -path_delay max -format full -digits 1
puts "@@ end"
exit 0
