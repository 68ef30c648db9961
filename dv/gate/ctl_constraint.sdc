# ============================================================================
# ctl_constraint.sdc : clock and port budget of gn_gate_ctl
# ============================================================================

current_design gn_gate_ctl

set clk_name     core_clock
set clk_port     clk_i
set clk_period   2600
set port_delay   1300

create_clock -name $clk_name -period $clk_period [get_ports $clk_port]

set_input_delay  $port_delay -clock $clk_name [all_inputs -no_clocks]
set_output_delay $port_delay -clock $clk_name [all_outputs]
