# -----------------------------------------------------------------------------
# worst.tcl : worst endpoints with cell count and fan-out
# -----------------------------------------------------------------------------

# Environment: NETLIST, TOP, LIBS, SDC, COUNT (endpoint groups to list). The
# netlist is timed with ideal clocks and no wire estimate. Register data pins
# are grouped by register, with the bit index dropped, and the worst path of
# each of the COUNT worst groups is listed with its cells and its largest
# fan-out.
foreach name {NETLIST TOP LIBS SDC COUNT} {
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

# loads of the net that a cell output drives, through the hierarchy
proc net_fanout {pin} {
  return [expr {[llength [get_fanout -from $pin -flat -pin_levels 1]] - 1}]
}

# -----------------------------------------------------------------------------
# Worst endpoint of each register
# -----------------------------------------------------------------------------
# Endpoint slacks are read pin by pin, which is far cheaper than a list of
# thousands of paths.
array set group_slack {}
array set group_pin {}
foreach pin [all_registers -data_pins] {
  set slack [get_property $pin slack_max]
  if {$slack eq "INF" || $slack eq ""} {
    continue
  }
  set name [get_full_name $pin]
  regsub {/[^/]*$} $name {} group
  regsub {\$_.*$} $group {} group
  regsub {(\[[0-9]+\])+$} $group {} group
  if {![info exists group_slack($group)] || $slack < $group_slack($group)} {
    set group_slack($group) $slack
    set group_pin($group) $pin
  }
}
if {[array size group_slack] == 0} {
  puts "ERROR no timed register"
  exit 1
}
set order [lsort -real -index 1 [lmap group [array names group_slack] {list $group $group_slack($group)}]]

# -----------------------------------------------------------------------------
# Paths
# -----------------------------------------------------------------------------
puts "@@ worst"
puts [format "%-9s %-6s %-8s %s" "slack" "cells" "fan-out" "start -> end (widest net)"]
foreach entry [lrange $order 0 [expr {$::env(COUNT) - 1}]] {
  set group [lindex $entry 0]
  set path [lindex [find_timing_paths -path_delay max -to $group_pin($group)] 0]
  set cells 0
  set widest 0
  set widest_pin ""
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] ne "output"} {
      continue
    }
    incr cells
    set fanout [net_fanout $pin]
    if {$fanout > $widest} {
      set widest $fanout
      set widest_pin [get_full_name $pin]
    }
  }
  puts [format "%-9.1f %-6d %-8d %s -> %s (%s)" [get_property $path slack] $cells $widest \
          [get_full_name [get_property $path startpoint]] \
          [get_full_name [get_property $path endpoint]] $widest_pin]
}
puts "@@ end"
exit 0
