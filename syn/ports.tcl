# -----------------------------------------------------------------------------
# ports.tcl : logic on both sides of a kept module's ports
# -----------------------------------------------------------------------------

# Environment: NETLIST, TOP, LIBS, SDC, KEPT (instance pattern of kept
# modules). Every pin of a kept instance but the clock is traced through the
# flat netlist to the registers, macros and top ports on both of its sides. A
# pin fails when gates other than buffers and inverters lie on both sides, and
# the script then exits 1.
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
# Cells that count as wire
# -----------------------------------------------------------------------------
# Registers and macros end a trace. Buffers, inverters and tie cells carry a
# value without logic; an inverter stands behind most registers, whose library
# cells drive only the inverted output.
set wire_cells {BUF* INV* HB* TIEHI* TIELO*}
set state_cells {DFF* DHL* DLL* ASYNC_DFF* ICG* fake*}

# The top instance stands for the top's ports in a trace, and counts as a
# register.
proc cell_is_logic {cell} {
  if {[get_full_name $cell] eq ""} {
    return 0
  }
  set master [get_property $cell ref_name]
  foreach pattern [concat $::wire_cells $::state_cells] {
    if {[string match $pattern $master]} {
      return 0
    }
  }
  return 1
}

proc first_logic {cells} {
  foreach cell $cells {
    if {[cell_is_logic $cell]} {
      return [get_full_name $cell]
    }
  }
  return ""
}

# -----------------------------------------------------------------------------
# Kept instances and their pins
# -----------------------------------------------------------------------------
set kept [get_cells $::env(KEPT)]
if {[llength $kept] == 0} {
  puts "ERROR no instance matches $::env(KEPT)"
  exit 1
}
set clocks {}
foreach clock [get_clocks *] {
  lappend clocks [get_full_name $clock]
}
if {[llength $clocks] == 0} {
  puts "ERROR the constraints define no clock"
  exit 1
}

puts "@@ pins"
set checked 0
set failed 0
array set failed_ports {}
foreach instance $kept {
  set instance_name [get_full_name $instance]
  foreach pin [get_pins -of_objects $instance] {
    set pin_name [get_full_name $pin]
    set port [get_property $pin lib_pin_name]
    if {$port eq ""} {
      set port [lindex [split $pin_name /] end]
    }
    if {[regexp {^clk$} $port]} {
      continue
    }
    incr checked
    set before [get_fanin -to $pin -flat -only_cells]
    set after [get_fanout -from $pin -flat -only_cells]
    set logic_before [first_logic $before]
    set logic_after [first_logic $after]
    if {$logic_before ne "" && $logic_after ne ""} {
      incr failed
      regsub {\[[0-9]+\]$} $port {} bus
      if {![info exists failed_ports($bus)]} {
        set failed_ports($bus) [list 0 $instance_name $logic_before $logic_after]
      }
      lset failed_ports($bus) 0 [expr {[lindex $failed_ports($bus) 0] + 1}]
    }
  }
}

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
puts "@@ result"
puts "instances [llength $kept]"
puts "pins checked $checked"
puts "pins with logic on both sides $failed"
foreach bus [lsort [array names failed_ports]] {
  lassign $failed_ports($bus) count instance_name logic_before logic_after
  puts "FAIL $bus bits $count first $instance_name before $logic_before after $logic_after"
}
puts "@@ end"
exit [expr {$failed == 0 ? 0 : 1}]
