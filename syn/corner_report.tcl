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
