# ============================================================================
# constraint.sdc : gn_pe clock and neighbour PE boundary
# ============================================================================

current_design gn_pe

set clk_name    core_clock
set clk_port    clk_i
set clk_period  2600
set input_share 0.1

create_clock -name $clk_name -period $clk_period [get_ports $clk_port]

# Every data input is a neighbour PE flop or an array edge register. rst_ni
# comes from the reset stage of the tile and takes half of the cycle.
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]
set_input_delay  [expr $clk_period * $input_share] -clock $clk_name $data_inputs
set_input_delay  [expr $clk_period / 2] -clock $clk_name [get_ports rst_ni]
set_output_delay 0 -clock $clk_name [all_outputs]
