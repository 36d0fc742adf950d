# -----------------------------------------------------------------------------
# worst.tcl : worst endpoints with cell count and fan-out
# -----------------------------------------------------------------------------

# Environment: NETLIST, TOP, LIBS, SDC, COUNT (endpoint groups to list). The
# netlist is timed with ideal clocks and no wire estimate. Register data pins
# are grouped by register, with the bit index dropped, and the worst path of
# each of the COUNT worst groups is listed with its cells, its largest
# fan-out and its slack once its wide nets are counted as buffered.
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
# Wide nets counted as buffered
# -----------------------------------------------------------------------------
# The netlist has no buffer trees yet. A net with more than WIDE_FANOUT loads
# is given the load of four buffer inputs, and each further level of a
# four-way tree adds one buffer stage. BUFFER_LOAD (fF) and BUFFER_STAGE (ps)
# are those of BUFx4f at the slow corner driving four of its own kind with no
# wire, so the estimate leaves wires out.
set wide_fanout  16
set buffer_load  3.79
set buffer_stage 32.0

array set buffered_levels {}

proc tree_levels {fanout} {
  set levels 0
  set reach 4
  while {$reach < $fanout} {
    incr levels
    set reach [expr {$reach * 4}]
  }
  return $levels
}

# driver pins of the wide nets on a path, with each one's fan-out
proc wide_drivers {path} {
  set found {}
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] ne "output"} {
      continue
    }
    set fanout [net_fanout $pin]
    if {$fanout > $::wide_fanout} {
      lappend found [list $pin $fanout]
    }
  }
  return $found
}

# Slack of an endpoint once the wide nets of its worst path are buffered. The
# worst path can move to other logic after each step, so the step repeats
# until the worst path has no wide net left unbuffered.
proc buffered_slack {endpoint} {
  for {set round 0} {$round < 40} {incr round} {
    set path [lindex [find_timing_paths -path_delay max -to $endpoint] 0]
    set added 0
    set levels 0
    foreach entry [wide_drivers $path] {
      lassign $entry pin fanout
      set name [get_full_name $pin]
      if {![info exists ::buffered_levels($name)]} {
        set_load -subtract_pin_load $::buffer_load [get_nets -of_objects $pin]
        set ::buffered_levels($name) [tree_levels $fanout]
        set added 1
      }
      incr levels $::buffered_levels($name)
    }
    if {!$added} {
      return [expr {[get_property $path slack] - $levels * $::buffer_stage}]
    }
  }
  return ""
}

# -----------------------------------------------------------------------------
# Paths
# -----------------------------------------------------------------------------
# The unbuffered figures of every listed path come first, because buffering
# one path's nets changes the timing of the others.
set rows {}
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
  lappend rows [list [get_property $path slack] $cells $widest \
                  [get_full_name [get_property $path startpoint]] \
                  [get_full_name [get_property $path endpoint]] $widest_pin $group_pin($group)]
}

puts "@@ worst"
puts [format "%-9s %-9s %-6s %-8s %s" "slack" "buffered" "cells" "fan-out" "start -> end (widest net)"]
foreach row $rows {
  lassign $row slack cells widest start end widest_pin endpoint
  set buffered [buffered_slack $endpoint]
  if {$buffered eq ""} {
    puts "ERROR no settled buffered slack for $end"
    exit 1
  }
  # a tree is only built where it helps
  if {$buffered < $slack} {
    set buffered $slack
  }
  puts [format "%-9.1f %-9.1f %-6d %-8d %s -> %s (%s)" $slack $buffered $cells $widest \
          $start $end $widest_pin]
}
puts "@@ end"
exit 0
