# -----------------------------------------------------------------------------
# paths.tcl : worst path into each named endpoint group of a netlist
# -----------------------------------------------------------------------------

# Words are name=value: netlist, top, libs, sdc, groups. A group is a pin
# pattern (u_lookup.b3_hit*/D), an output port pattern after "port:", or a
# start point pattern after "from:" (u_order.oldest*/CLK).
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> name value]} {
    error "paths.tcl: malformed word '$word'"
  }
  set option($name) $value
}
foreach name {netlist top libs sdc groups} {
  if {![info exists option($name)] || $option($name) eq ""} {
    error "paths.tcl: $name= is missing"
  }
}

foreach lib $option(libs) {
  read_liberty $lib
}
read_verilog $option(netlist)
link_design -as_written $option(top)
read_sdc $option(sdc)

# A group that names nothing is an error, so a renamed register never passes
# as a path without a slack.
foreach group $option(groups) {
  set side -to
  if {[string match "port:*" $group]} {
    set ends [get_ports -quiet [string range $group 5 end]]
  } elseif {[string match "from:*" $group]} {
    set side -from
    set ends [get_pins -quiet [string range $group 5 end]]
  } else {
    set ends [get_pins -quiet $group]
  }
  if {[llength $ends] == 0} {
    error "paths.tcl: no pin matches '$group'"
  }
  puts "@@ group $group"
  report_checks $side $ends -format full -digits 1
}
puts "@@ end"
