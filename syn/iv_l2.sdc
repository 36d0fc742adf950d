# -----------------------------------------------------------------------------
# iv_l2.sdc : clock and port constraints for the block and its units
# -----------------------------------------------------------------------------

# Times in ps, loads in fF (units of the ASAP7 cell libraries).

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
set clock_name        clk
set port_clock_name   clk_port
set clock_period      2500.0

# Setup margin for source jitter. Hold margin for the skew left after the tree.
set uncertainty_setup 50.0
set uncertainty_hold  20.0

# Insertion delay of the clock tree at the registers, for synthesis and the
# layout steps before the tree: about 500 ps at the slow corner and half that
# at the fast corner. The layout build's tree now takes 655 to 766 ps at the
# slow corner, and from the tree on the layout times the tree itself.
set tree_latency       500.0
set tree_latency_early 250.0
set tree_latency_late  550.0

# A unit without a clock port (pure logic) is timed against a virtual clock.
set clock_ports [get_ports -quiet $clock_name]
if {[llength $clock_ports] > 0} {
  create_clock -name $clock_name -period $clock_period $clock_ports
} else {
  create_clock -name $clock_name -period $clock_period
}

# Until the tree is built the registers see the clock at its expected insertion
# delay. Once the clock is propagated this ideal latency no longer applies.
set_clock_latency $tree_latency [get_clocks $clock_name]

# The input ports are driven by registers on the same clock tree as this
# block's own, so their delays count from the sender's clock edge after the
# tree. Counted from the clock port instead, the minimum input delay would
# come a whole tree delay before the edge at the registers, and every input
# path would be padded for hold by that much. Here the sender's edge is a
# virtual clock whose source latency stands for the tree. One latency serves
# both corners, so its early value is the fast corner's and its late value the
# slow corner's. Once the layout has built the tree, the same delays are
# counted from a register of the block instead (sender_clock.tcl).
create_clock -name $port_clock_name -period $clock_period
set_clock_latency -source -early $tree_latency_early [get_clocks $port_clock_name]
set_clock_latency -source -late  $tree_latency_late  [get_clocks $port_clock_name]

foreach clock [list $clock_name $port_clock_name] {
  set_clock_uncertainty -setup $uncertainty_setup [get_clocks $clock]
  set_clock_uncertainty -hold  $uncertainty_hold  [get_clocks $clock]
}

# -----------------------------------------------------------------------------
# Port groups
# -----------------------------------------------------------------------------
set reset_ports [get_ports -quiet rst_n]
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}
set data_outputs [all_outputs]

# -----------------------------------------------------------------------------
# Input delays
# -----------------------------------------------------------------------------
# Max 750 (30 % of the period): the sender spends at most 30 % of its cycle
# after its own register, so a unit keeps 70 % for its input logic.
# Min 0: the sender may drive straight from a register, so hold is checked
# with no credit for the sender's clock-to-output delay.
set input_delay_max   750.0
set input_delay_min   0.0

set_input_delay -clock $port_clock_name -max $input_delay_max $data_inputs
set_input_delay -clock $port_clock_name -min $input_delay_min $data_inputs

# The reset comes from a register of the reset tree, so it has the same budget.
if {[llength $reset_ports] > 0} {
  set_input_delay -clock $port_clock_name -max $input_delay_max $reset_ports
  set_input_delay -clock $port_clock_name -min $input_delay_min $reset_ports
}

# -----------------------------------------------------------------------------
# Output delays
# -----------------------------------------------------------------------------
# Max 750 (30 % of the period): the receiver keeps 30 % of its cycle for its
# own input logic and register setup.
# Min -20: the receiving register needs its data held about 20 ps past the edge.
# The receivers are on the block's own clock tree, so once the layout has built
# the tree these delays count from the same register as the input delays.
set output_delay_max  750.0
set output_delay_min  -20.0

set_output_delay -clock $clock_name -max $output_delay_max $data_outputs
set_output_delay -clock $clock_name -min $output_delay_min $data_outputs

# -----------------------------------------------------------------------------
# Port drive and load
# -----------------------------------------------------------------------------
# Inputs are driven by a BUFx2, the buffer the router places at a port.
# Outputs carry a few register inputs and a short wire, taken as 4 fF.
set driving_cell      BUFx2_ASAP7_75t_R
set output_load       4.0

set_driving_cell -lib_cell $driving_cell -pin Y $data_inputs
if {[llength $reset_ports] > 0} {
  set_driving_cell -lib_cell $driving_cell -pin Y $reset_ports
}
set_load $output_load $data_outputs

# -----------------------------------------------------------------------------
# Reset before placement
# -----------------------------------------------------------------------------
# The reset net has no buffer tree until placement, so its paths are cut
# until then to keep its unbuffered fan-out from hiding the data paths. The
# layout hooks in this folder take the cut away once the net is buffered.
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
