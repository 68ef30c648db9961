# ============================================================================
# sta.tcl : worst slack, cell counts and port paths per unit
# ============================================================================

# OpenSTA on the Yosys netlist at the slow corner. A unit left as a black box
# is timed through the model that its own build wrote (GN_STA_MODELS). The
# constraints are read from the source tree, so a budget change needs no new
# synthesis run.
proc env_list { name } {
  return [expr { [info exists ::env($name)] ? $::env($name) : "" }]
}

foreach lib [concat $::env(WC_LIB_FILES) [env_list GN_STA_MODELS]] {
  read_liberty $lib
}

# OpenSTA takes no parameter list on an instance, and a black box or a model
# cell needs none.
set netlist $::env(RESULTS_DIR)/1_2_yosys.v
if { [env_list GN_STA_MODELS] != "" || [env_list SYNTH_BLACKBOXES] != "" } {
  set in [open $netlist]
  set text [read $in]
  close $in
  regsub -all {([A-Za-z_][A-Za-z0-9_$]*) #\(\n(?:    \.[^\n]*\n)*  \) } $text {\1 } text
  set netlist $::env(RESULTS_DIR)/1_2_yosys_sta.v
  set out [open $netlist w]
  puts -nonewline $out $text
  close $out
}
read_verilog $netlist
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# A clear or preset arc is not a data path. Recovery and removal are checked
# without it, and with it every reset would reach every flop output.
set sta_preset_clear_arcs_enabled 0

set model_cells {}
foreach model [env_list GN_STA_MODELS] {
  lappend model_cells [file rootname [file tail $model]]
}

# The report is written under a temporary name and renamed last, so a run
# that stops early leaves no report.
set report_file $::env(REPORTS_DIR)/gn_sta.txt
set report_part $::env(REPORTS_DIR)/gn_sta.part
file delete -force $report_file $report_part

# GN_STA_UNITS holds label=regex pairs, matched in order against instance
# paths. Port endpoints and top-level cells fall into the last label.
set units {}
foreach pair $::env(GN_STA_UNITS) {
  lassign [split $pair =] label pattern
  lappend units $label $pattern
}

proc unit_of { name } {
  foreach {label pattern} $::units {
    if { [regexp -- $pattern $name] } {
      return $label
    }
  }
  return [lindex $::units end-1]
}

# ----------------------------------------------------------------------------
# Cells and macros
# ----------------------------------------------------------------------------

foreach {label pattern} $units {
  set cells($label)  0
  set macros($label) 0
  set blocks($label) 0
  set ends($label)   0
  set failing($label) 0
}

foreach inst [sta::network_leaf_instances] {
  set label [unit_of [get_full_name $inst]]
  set cell [get_name [$inst cell]]
  if { [string match fakeram* $cell] } {
    incr macros($label)
  } elseif { [lsearch -exact $model_cells $cell] >= 0 } {
    incr blocks($label)
  } else {
    incr cells($label)
  }
}

# ----------------------------------------------------------------------------
# Worst setup slack per unit
# ----------------------------------------------------------------------------

report_tns -max
report_wns -max

foreach pin [sta::endpoints] {
  set slack [get_property $pin slack_max]
  if { $slack == "INF" || $slack > 1e29 } {
    continue
  }
  set label [unit_of [get_full_name $pin]]
  incr ends($label)
  if { $slack < 0 } {
    incr failing($label)
  }
  if { ![info exists worst($label)] || $slack < $worst($label) } {
    set worst($label) $slack
    set worst_pin($label) $pin
  }
}

# logic depth counts the cells between launch and capture
proc path_summary { pin { delay max } } {
  set path [lindex [find_timing_paths -to $pin -path_delay $delay \
    -group_path_count 1] 0]
  set start [get_property $path startpoint]
  set start_inst ""
  if { ![$start is_top_level_port] } {
    set start_inst [get_full_name [$start instance]]
  }
  set depth 0
  set last_inst $start_inst
  foreach point [lrange [get_property $path points] 0 end-1] {
    set point_pin [get_property $point pin]
    if { [$point_pin is_top_level_port] } {
      continue
    }
    set inst [get_full_name [$point_pin instance]]
    if { $inst != $last_inst && $inst != $start_inst } {
      incr depth
      set last_inst $inst
    }
  }
  return [list [get_property $path slack] \
    "[get_full_name $start] -> [get_full_name $pin], $depth"]
}

set row_format "%-10s %12.1f %10d %10d %8d %7d %7d  %s"
set out [open $report_part w]
puts $out [format "%-10s %12s %10s %10s %8s %7s %7s  %s" unit slack_ps endpoints failing cells macros \
  blocks \
  "worst path (start -> end, logic depth)"]
set total_cells  0
set total_macros 0
set total_ends   0
set total_failing 0
set total_blocks 0
foreach {label pattern} $units {
  if { $cells($label) + $macros($label) + $blocks($label) == 0 } {
    error "unit $label matches no cell"
  }
  if { ![info exists worst($label)] } {
    error "unit $label has no timed endpoint"
  }
  lassign [path_summary $worst_pin($label)] slack text
  puts $out [format $row_format $label $slack $ends($label) $failing($label) $cells($label) \
    $macros($label) $blocks($label) $text]
  incr total_cells $cells($label)
  incr total_macros $macros($label)
  incr total_blocks $blocks($label)
  incr total_ends $ends($label)
  incr total_failing $failing($label)
  if { ![info exists worst_all] || $worst($label) < $worst_all } {
    set worst_all $worst($label)
    set worst_all_pin $worst_pin($label)
  }
}
lassign [path_summary $worst_all_pin] slack text
puts $out [format $row_format all $slack $total_ends $total_failing $total_cells $total_macros \
  $total_blocks $text]

# ----------------------------------------------------------------------------
# Paths from an input port to an output port
# ----------------------------------------------------------------------------

# No unit may pass an input to an output without a register. The build's own
# ports are checked, rst_ni among them, and with GN_STA_PORT_UNITS also the
# ports of the listed instances. Every path found is listed and fails the
# build, also one that the constraints leave untimed. The clock pins and the
# rst_ni pins of the listed instances are left out. A unit's rst_ni is the
# staged reset of its block, a flop output, so a path from it is timed whole
# from that flop in this build, and one that reaches an output port is in the
# gated row of the reset checks.
proc unit_data_pins { pins } {
  set kept {}
  foreach pin $pins {
    if { ![regexp {/(clk_i|rst_ni)$} [get_full_name $pin]] } {
      lappend kept $pin
    }
  }
  return $kept
}

proc unit_of_inst { inst } {
  foreach candidate [env_list GN_STA_PORT_UNITS] {
    if { $inst == $candidate || [string first "$candidate/" $inst] == 0 } {
      return $candidate
    }
  }
  return ""
}

# Unit, ends and logic depth of a path. The unit is the first listed instance
# on the path that holds neither its startpoint nor its endpoint, because the
# path has entered and left it, and the build's ports when there is none.
proc port_path_row { path } {
  set depth 0
  set last_inst ""
  set touched {}
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if { [$pin is_top_level_port] } {
      continue
    }
    set inst [get_full_name [$pin instance]]
    if { $inst == $last_inst } {
      continue
    }
    incr depth
    set last_inst $inst
    lappend touched [unit_of_inst $inst]
  }
  set start [get_property $path startpoint]
  set end [get_property $path endpoint]
  set ends {}
  if { [llength $touched] > 0 && ![$start is_top_level_port] } {
    lappend ends [lindex $touched 0]
  }
  if { [llength $touched] > 0 && ![$end is_top_level_port] } {
    lappend ends [lindex $touched end]
  }
  set unit ports
  foreach candidate $touched {
    if { $candidate != "" && [lsearch -exact $ends $candidate] < 0 } {
      set unit $candidate
      break
    }
  }
  return "[format "%-10s %s" port_path $unit]  [get_full_name $start] -> [get_full_name $end],\
 $depth"
}

# A search frees the paths of the one before, so each is written out first.
set port_rows {}
set port_ins [all_inputs -no_clocks]
foreach path [find_timing_paths -from $port_ins -to [all_outputs] -unconstrained \
  -path_delay max -group_path_count 100000 -endpoint_path_count 1] {
  lappend port_rows [port_path_row $path]
}

# One search covers every listed instance. A path that enters one instance
# and leaves another has passed an output of the first without a register,
# so the search finds a path exactly when some instance has one.
set unit_ins {}
set unit_outs {}
foreach inst [env_list GN_STA_PORT_UNITS] {
  set ins [unit_data_pins [get_pins -filter "direction == input" $inst/*]]
  set outs [get_pins -filter "direction == output" $inst/*]
  if { [llength $ins] == 0 || [llength $outs] == 0 } {
    error "port check: instance $inst has no pins"
  }
  set unit_ins [concat $unit_ins $ins]
  set unit_outs [concat $unit_outs $outs]
}
if { [llength $unit_ins] > 0 } {
  foreach path [find_timing_paths -through $unit_ins -through $unit_outs -unconstrained \
    -path_delay max -group_path_count 100000 -endpoint_path_count 1] {
    lappend port_rows [port_path_row $path]
  }
}

puts $out [format "%-10s %d" port_paths [llength $port_rows]]
foreach row $port_rows {
  puts $out $row
}

# ----------------------------------------------------------------------------
# Reset checks
# ----------------------------------------------------------------------------

# Recovery and removal of every asynchronous clear and preset that is not
# tied, the paths from the reset stage through the ready gates to the output
# ports, the clears that no constraint times, and the loads of rst_ni. Any
# failing row fails the build. GN_STA_RESET_ENTRY names the instance that
# alone may take rst_ni, and GN_STA_RESET_STAGES the instances whose flop
# drives the reset of a block. GN_STA_RESET_ASYNC names the synchronizer that
# takes the chip's asynchronous rst_ni, whose clears have nothing to time.
proc inside { name instances } {
  foreach inst $instances {
    if { [string first "$inst/" $name] == 0 } {
      return 1
    }
  }
  return 0
}

proc untimed { slack } {
  return [expr { $slack == "INF" || $slack > 1e29 }]
}

set reset_format "%-11s %-9s %9s %10d %10d  %s"
set reset_rows {}

set async_pins {}
set async_names {}
set untimed_pins {}
foreach pin [all_registers -async_pins] {
  set name [get_full_name $pin]
  lappend async_names $name
  if { [sta::pin_sim_logic_value $pin] != "X" || [inside $name [env_list GN_STA_RESET_ASYNC]] } {
    continue
  }
  if { [untimed [get_property $pin slack_max]] || [untimed [get_property $pin slack_min]] } {
    lappend untimed_pins $name
  } else {
    lappend async_pins $pin
  }
}
if { [llength $async_pins] == 0 } {
  error "reset check: no timed recovery or removal check"
}

foreach {kind property delay} {recovery slack_max max removal slack_min min} {
  set count 0
  set reset_failing 0
  set worst_slack ""
  foreach pin $async_pins {
    set slack [get_property $pin $property]
    incr count
    if { $slack < 0 } {
      incr reset_failing
    }
    if { $worst_slack == "" || $slack < $worst_slack } {
      set worst_slack $slack
      set worst_reset_pin $pin
    }
  }
  lassign [path_summary $worst_reset_pin $delay] slack text
  lappend reset_rows [format $reset_format reset_check $kind [format %.1f $slack] $count $reset_failing \
    $text]
  set reset_worst($kind) $worst_reset_pin
}

set stage_regs {}
foreach reg [all_registers -cells] {
  if { [inside [get_full_name $reg] [env_list GN_STA_RESET_STAGES]] } {
    lappend stage_regs $reg
  }
}
if { [env_list GN_STA_RESET_STAGES] != "" && [llength $stage_regs] == 0 } {
  error "reset check: no flop in [env_list GN_STA_RESET_STAGES]"
}
set gated_count 0
set gated_failing 0
set gated_slack "-"
set gated_text "-"
if { [llength $stage_regs] > 0 } {
  set gated_paths [find_timing_paths -from $stage_regs -to [all_outputs] -path_delay max \
    -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack]
  foreach path $gated_paths {
    set slack [get_property $path slack]
    incr gated_count
    if { $slack < 0 } {
      incr gated_failing
    }
  }
  if { $gated_count > 0 } {
    set worst_path [lindex $gated_paths 0]
    set reset_worst(gated) [get_property $worst_path endpoint]
    lassign [path_summary $reset_worst(gated)] slack gated_text
    set gated_slack [format %.1f $slack]
  }
}
lappend reset_rows [format $reset_format reset_check gated $gated_slack $gated_count \
  $gated_failing $gated_text]

lappend reset_rows [format $reset_format reset_check untimed - [llength $untimed_pins] \
  [llength $untimed_pins] [expr { [llength $untimed_pins] > 0 ? [lindex $untimed_pins 0] : "-" }]]

# rst_ni of a block reaches the clears of its entry flops and nothing else
set entry [env_list GN_STA_RESET_ENTRY]
set entry_loads 0
set entry_stray {}
foreach pin [sta::net_load_pins [get_nets rst_ni]] {
  if { ![$pin is_leaf] } {
    continue
  }
  incr entry_loads
  set name [get_full_name $pin]
  if { $entry != "" && (![inside $name $entry] || [lsearch -exact $async_names $name] < 0) } {
    lappend entry_stray $name
  }
}
if { $entry_loads == 0 } {
  error "reset check: rst_ni has no load"
}
set entry_text [expr { $entry == "" ? "no entry stage" : $entry }]
if { [llength $entry_stray] > 0 } {
  set entry_text "[lindex $entry_stray 0] outside $entry"
}
lappend reset_rows [format $reset_format reset_check entry - $entry_loads [llength $entry_stray] \
  $entry_text]

puts $out [format "%-11s %d" reset_checks [llength $reset_rows]]
foreach row $reset_rows {
  puts $out $row
}
close $out

foreach {label pattern} $units {
  if { [info exists worst_pin($label)] } {
    report_checks -to $worst_pin($label) -path_delay max -format full_clock_expanded \
      -fields {fanout cap slew} -digits 1
  }
}
report_checks -to $reset_worst(recovery) -path_delay max -format full_clock_expanded \
  -fields {fanout cap slew} -digits 1
report_checks -to $reset_worst(removal) -path_delay min -format full_clock_expanded \
  -fields {fanout cap slew} -digits 1
if { [info exists reset_worst(gated)] } {
  report_checks -to $reset_worst(gated) -path_delay max -format full_clock_expanded \
    -fields {fanout cap slew} -digits 1
}

# a unit that another build instantiates leaves its model for that build
write_timing_model -library_name $::env(DESIGN_NAME) -cell_name $::env(DESIGN_NAME) \
  $::env(RESULTS_DIR)/$::env(DESIGN_NAME).lib

file rename -force $report_part $report_file
puts [exec cat $report_file]
