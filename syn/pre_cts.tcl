# -----------------------------------------------------------------------------
# pre_cts.tcl : constraints of the layout from the clock tree on
# -----------------------------------------------------------------------------

set hook_dir [file dirname [info script]]
source [file join $hook_dir time_reset.tcl]
source [file join $hook_dir sender_clock.tcl]
