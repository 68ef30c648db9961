# ============================================================================
# constraint.sdc : clock and port budget of every layout unit
# ============================================================================

set clk_name     core_clock
set clk_port     clk_i
set clk_period   2600
set port_delay   1300
set port_hold    0

create_clock -name $clk_name -period $clk_period [get_ports $clk_port]

# Each side of a unit boundary keeps half of the cycle, and each half holds
# its share of the route between the units. The pins of a child unit that
# is laid out on its own are ports here and take the same budget. rst_ni
# takes it too.
#
# The minimum delays are 0 ps on every port. The sending flop's clock-to-Q
# and the wire are not counted, so data may change at the clock edge, which
# is the worst case for hold of the receiving side, and an output only has
# to hold past the edge.
set inputs [all_inputs -no_clocks]
set_input_delay  -max $port_delay -clock $clk_name $inputs
set_input_delay  -min $port_hold  -clock $clk_name $inputs
set_output_delay -max $port_delay -clock $clk_name [all_outputs]
set_output_delay -min $port_hold  -clock $clk_name [all_outputs]
