# -----------------------------------------------------------------------------
# sender_clock.tcl : input delays from a register on the tree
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

set port_inputs    [all_inputs -no_clocks]
set port_delay_max 750.0
set port_delay_min 0.0

unset_input_delay -clock [get_clocks clk_port] $port_inputs
set_input_delay -clock [get_clocks clk] -reference_pin $sender_pins -max $port_delay_max $port_inputs
set_input_delay -clock [get_clocks clk] -reference_pin $sender_pins -min $port_delay_min $port_inputs
puts "input delays count from [get_full_name $sender_pins] from here on"
