# ============================================================================
# constraint.sdc : gn_pu_tile clock and port budget
# ============================================================================

current_design gn_pu_tile

set clk_name     core_clock
set clk_port     clk_i
set clk_period   2600
set port_delay   1300

create_clock -name $clk_name -period $clk_period [get_ports $clk_port]

# A path across a block boundary is split evenly, half of the cycle on each
# side. Wires are not modelled before placement, so each half includes its
# share of the top-level route. rst_ni comes from the synchronizer at the top
# and takes the same budget.
set_input_delay  $port_delay -clock $clk_name [all_inputs -no_clocks]
set_output_delay $port_delay -clock $clk_name [all_outputs]

# ----------------------------------------------------------------------------
# Reset tree
# ----------------------------------------------------------------------------

# The reset stage drives every clear of the tile on one net, which is not
# buffered before placement, so the delay computed for its driver means
# nothing. The delay and the slew of that driver alone are replaced by the
# budget of a tree of BUFx4 with a fanout of 8 at the slow corner, as
# timed by syn/reset_tree.tcl: 25 ps for the driving inverter into the first
# level, 52 ps for each level and a leaf slew of 31 ps. Five levels are
# budgeted, which reach up to 262,144 loads in 285 ps. The budget holds before
# placement only, and a netlist with more loads stops here.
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

reset_tree_budget u_rst_stage/rst_no 5
