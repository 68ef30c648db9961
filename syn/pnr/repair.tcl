# ============================================================================
# repair.tcl : hold repair without the buffer cap of the flow
# ============================================================================

# Sourced before CTS and global route, where the flow repairs setup and
# hold. Every data input has a minimum delay of 0 ps while its flop sees
# the whole clock insertion delay, so a unit with many inputs needs more
# hold buffers than the repair's default cap of 20 % of its instances, and
# the repair stops with RSZ-0060. The flow's helper is redefined with the
# same arguments and a cap of PNR_HOLD_BUFFER_PERCENT.
proc repair_timing_helper { args } {
  set additional_args {}
  append_env_var additional_args SETUP_SLACK_MARGIN -setup_margin 1
  append_env_var additional_args HOLD_SLACK_MARGIN -hold_margin 1
  append_env_var additional_args SETUP_MOVE_SEQUENCE -sequence 1
  append_env_var additional_args TNS_END_PERCENT -repair_tns 1
  append_env_var additional_args SKIP_PIN_SWAP -skip_pin_swap 0
  append_env_var additional_args SKIP_GATE_CLONING -skip_gate_cloning 0
  append_env_var additional_args SKIP_BUFFER_REMOVAL -skip_buffer_removal 0
  append_env_var additional_args SKIP_LAST_GASP -skip_last_gasp 0
  append_env_var additional_args SKIP_VT_SWAP -skip_vt_swap 0
  append_env_var additional_args SKIP_CRIT_VT_SWAP -skip_crit_vt_swap 0
  append_env_var additional_args MATCH_CELL_FOOTPRINT -match_cell_footprint 0
  append_env_var additional_args PNR_HOLD_BUFFER_PERCENT -max_buffer_percent 1
  lappend additional_args {*}$args -verbose

  log_cmd repair_timing {*}$additional_args
}
