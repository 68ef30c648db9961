# ============================================================================
# sta.tcl : worst setup slack and cell counts per unit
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

# OpenSTA takes no parameter list on an instance, and a model cell needs none.
set netlist $::env(RESULTS_DIR)/1_2_yosys.v
if { [env_list GN_STA_MODELS] != "" } {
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

set model_cells {}
foreach model [env_list GN_STA_MODELS] {
  lappend model_cells [file rootname [file tail $model]]
}

set report_file $::env(REPORTS_DIR)/gn_sta.txt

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
proc path_summary { pin } {
  set path [lindex [find_timing_paths -to $pin -path_delay max \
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
set out [open $report_file w]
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
close $out

foreach {label pattern} $units {
  if { [info exists worst_pin($label)] } {
    report_checks -to $worst_pin($label) -path_delay max -format full_clock_expanded \
      -fields {fanout cap slew} -digits 1
  }
}

# a unit that another build instantiates leaves its model for that build
write_timing_model -library_name $::env(DESIGN_NAME) -cell_name $::env(DESIGN_NAME) \
  $::env(RESULTS_DIR)/$::env(DESIGN_NAME).lib

puts [exec cat $report_file]
