# -----------------------------------------------------------------------------
# corner_report.tcl : setup and hold slack of each corner
# -----------------------------------------------------------------------------

# The flow's own report gives the worst over both corners only, so each corner
# is written here once more, in ps, with its worst endpoints.
set corner_file [file join $::env(REPORTS_DIR) 6_corners.rpt]
set channel     [open $corner_file w]
set path_count  10

foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $min_max] * 1e12}]
    puts $channel [format "corner %-4s %-6s worst %12.2f total %14.2f" $corner $check $worst $total]
  }
}
close $channel

# worst endpoints
foreach corner $::env(CORNERS) {
  foreach path_delay {max min} {
    set channel [open $corner_file a]
    puts $channel "\npaths $corner $path_delay"
    close $channel
    report_checks -scenes $corner -path_delay $path_delay -format summary \
      -group_path_count $path_count >> $corner_file
  }
}

# -----------------------------------------------------------------------------
# Routing and design rules
# -----------------------------------------------------------------------------
# Signal nets with two or more pins and no wire, then the nets over their
# slew, capacitance or fanout limits, to 6_checks.rpt.
set checks_file [file join $::env(REPORTS_DIR) 6_checks.rpt]
set block       [ord::get_db_block]
set net_count   0
set unrouted    {}
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr net_count
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}

set channel [open $checks_file w]
puts $channel [format "nets %d unrouted %d" $net_count [llength $unrouted]]
foreach name $unrouted {
  puts $channel "unrouted $name"
}
puts $channel "\nlimits"
close $channel
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $checks_file

# -----------------------------------------------------------------------------
# Port paths
# -----------------------------------------------------------------------------
# Worst paths to the outputs and from the inputs at each corner, to
# 6_ports.rpt. The port delays count from a leaf of the tree, and the worst
# over the block would hide how close the ports come to their limits.
set ports_file [file join $::env(REPORTS_DIR) 6_ports.rpt]
close [open $ports_file w]
foreach corner $::env(CORNERS) {
  foreach path_delay {max min} {
    foreach {side direction ports} [list outputs -to [all_outputs] inputs -from [all_inputs -no_clocks]] {
      set channel [open $ports_file a]
      puts $channel "\n$side $corner $path_delay"
      close $channel
      report_checks -scenes $corner -path_delay $path_delay $direction $ports -format summary \
        -group_path_count $path_count >> $ports_file
    }
  }
}
