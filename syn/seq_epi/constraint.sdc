# ============================================================================
# constraint.sdc : gn_seq_epi clock and port budget
# ============================================================================

current_design gn_seq_epi

set clk_name     core_clock
set clk_port     clk_i
set clk_period   2600
set port_delay   1300

create_clock -name $clk_name -period $clk_period [get_ports $clk_port]

# A path across a block boundary is split evenly, half of the cycle on each
# side. Wires are not modelled before placement, so each half includes its
# share of the top-level route. rst_ni comes from the reset stage of the
# block and takes the same budget.
set_input_delay  $port_delay -clock $clk_name [all_inputs -no_clocks]
set_output_delay $port_delay -clock $clk_name [all_outputs]
