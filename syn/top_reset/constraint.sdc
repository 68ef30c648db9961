# ============================================================================
# constraint.sdc : gn_top reset tree, clock and port budget
# ============================================================================

current_design gn_top

set clk_name     core_clock
set clk_port     clk_i
set clk_period   2600
set port_delay   1300

create_clock -name $clk_name -period $clk_period [get_ports $clk_port]

# A path across a block boundary is split evenly, half of the cycle on each
# side. Wires are not modelled before placement, so each half includes its
# share of the top-level route.
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]
set_input_delay  $port_delay -clock $clk_name $data_inputs
set_output_delay $port_delay -clock $clk_name [all_outputs]

# rst_ni of the chip is asynchronous to the clock and reaches only the clears
# of gn_rst_sync, which synchronizes its release, so it has no clock edge to
# be timed against.
set_false_path -from [get_ports rst_ni]

# ----------------------------------------------------------------------------
# Reset trees
# ----------------------------------------------------------------------------

# The synchronizer and the reset stage of the control each drive their clears
# on one net, which is not buffered before placement, so the delay computed
# for their drivers means nothing. The delay and the slew of these two
# drivers alone are replaced by the budget of a tree of BUFx4 with a fanout
# of 8 at the slow corner, as timed by syn/reset_tree.tcl: 25 ps for the
# driving inverter into the first level, 52 ps for each level and a leaf slew
# of 31 ps. The synchronizer drives the stage of the control and 96 repeater
# flops, so two levels are budgeted, which reach up to 512 loads in 129 ps.
# The pins of the tiles are black boxes and take no load. The stage of the
# control has 18,528 loads, so four levels are budgeted, which reach
# up to 32,768 loads in 233 ps. The budget holds before placement only, and a
# netlist with more loads stops here.
proc reset_tree_budget { net levels } {
  set driver_ps 25
  set level_ps  52
  set slew_ps   31

  set driver [sta::net_driver_pins [get_nets $net]]
  set loads  {}
  foreach pin [sta::net_load_pins [get_nets $net]] {
    if { [$pin is_leaf] } {
      lappend loads $pin
    }
  }
  if { [llength $driver] != 1 || [llength $loads] > pow(8, $levels + 1) } {
    error "reset tree: [llength $loads] loads on $net exceed the budget"
  }
  set inputs [get_pins -of_objects [get_cells -of_objects $driver] -filter "direction == input"]
  set_assigned_delay -cell -from $inputs -to $driver [expr { $driver_ps + $levels * $level_ps }]
  set_assigned_transition $slew_ps $driver
}

reset_tree_budget u_rst_sync/rst_no 2
reset_tree_budget u_ctl/u_rst_stage/rst_no 4
