# -----------------------------------------------------------------------------
# sender_clock.tcl : port delays from a register on the tree
# -----------------------------------------------------------------------------

# Once the clock tree is built, the input delays count from the clock pin of
# the reset synchronizer's first register, a leaf of the same tree, in place
# of the virtual port clock. The pin follows the tree at each corner, where
# the virtual clock has one latency for both. The delays are the constraints'
# own (30 % of the period late, none early).
set sender_pins [get_pins -quiet {u_reset_sync.stage*/CLK}]
if {[llength $sender_pins] != 1} {
  error "sender_clock.tcl: [llength $sender_pins] pins match u_reset_sync.stage*/CLK, one is needed"
}

# -----------------------------------------------------------------------------
# Input delays
# -----------------------------------------------------------------------------
set port_inputs          [all_inputs -no_clocks]
set input_delay_max      750.0
set input_delay_min      0.0

unset_input_delay -clock [get_clocks clk_port] $port_inputs
set_input_delay -clock [get_clocks clk] -reference_pin $sender_pins -max $input_delay_max $port_inputs
set_input_delay -clock [get_clocks clk] -reference_pin $sender_pins -min $input_delay_min $port_inputs

# -----------------------------------------------------------------------------
# Output delays
# -----------------------------------------------------------------------------
# The receiving registers sit on the same tree, so their edge comes at the
# leaf's latency and not at the clock port. Left at the port, an output would
# be checked for hold against an edge a whole tree delay too early, and would
# lose that delay from its setup budget. The delays are the constraints' own
# (30 % of the period late, 20 ps of receiver hold early).
set port_outputs         [all_outputs]
set output_delay_max     750.0
set output_delay_min     -20.0

unset_output_delay -clock [get_clocks clk] $port_outputs
set_output_delay -clock [get_clocks clk] -reference_pin $sender_pins -max $output_delay_max $port_outputs
set_output_delay -clock [get_clocks clk] -reference_pin $sender_pins -min $output_delay_min $port_outputs

puts "port delays count from [get_full_name $sender_pins] from here on"
