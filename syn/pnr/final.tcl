# ============================================================================
# final.tcl : slack per corner, routing and port delays of a laid-out unit
# ============================================================================

# Sourced by the flow's final report step after extraction, so the timing
# below uses the extracted parasitics. The report is written under a
# temporary name and renamed last, so a run that stops early leaves none.
set report_file $::env(REPORTS_DIR)/6_gn_pnr.txt
set report_part $::env(REPORTS_DIR)/6_gn_pnr.part
file delete -force $report_file $report_part
set out [open $report_part w]

set block [ord::get_db_block]

proc slack_ps { value } {
  if { $value > 1e29 || $value < -1e29 } {
    return none
  }
  return [format "%.1f" [sta::time_sta_ui $value]]
}

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------

set cells  0
set macros 0
set area   0.0
set dbu    [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [string match CORE_SPACER* [$master getType]] || [string match CORE_WELLTAP* [$master getType]] ||
       [string match ENDCAP* [$master getType]] } {
    continue
  }
  if { [$master isBlock] } {
    incr macros
  } else {
    incr cells
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
puts $out [format "cells %d macros %d area_um2 %.1f" $cells $macros $area]

# ----------------------------------------------------------------------------
# Slack per corner
# ----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  if { $scene == "NULL" } {
    error "final.tcl: no corner $corner"
  }
  set line "corner $corner"
  foreach check { setup hold } min_max { max min } {
    set worst [sta::worst_slack_scene $scene $min_max]
    set total [sta::total_negative_slack_scene_cmd $scene $min_max]
    append line " ${check}_wns [slack_ps $worst] ${check}_tns [slack_ps $total]"
  }
  puts $out $line

  foreach check { setup hold } min_max { max min } {
    set path [lindex [find_timing_paths -path_delay $min_max -corner $corner -sort_by_slack \
      -group_path_count 1] 0]
    if { $path == "" } {
      puts $out "worst $corner $check none"
      continue
    }
    set start [get_full_name [get_property $path startpoint]]
    set end   [get_full_name [get_property $path endpoint]]
    puts $out "worst $corner $check [slack_ps [sta::time_ui_sta [get_property $path slack]]] $start -> $end"
  }
}

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------

set nets     0
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in { POWER GROUND } } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $out "nets $nets unrouted $unrouted"

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

# The constraints as the flow holds them now, one line per port bit and
# bound, from which every data port must have a minimum and a maximum delay.
set sdc_file [file tempfile sdc_path]
close $sdc_file
write_sdc -no_timestamp $sdc_path
set sdc [open $sdc_path]
while { [gets $sdc line] >= 0 } {
  if { [regexp {^set_(input|output)_delay (-?[0-9.]+) -clock \[get_clocks \{core_clock\}\] -(min|max) -add_delay \[get_ports \{(.+)\}\]$} \
      $line whole direction value bound port] } {
    lappend delay($direction,$bound,$port) $value
  }
}
close $sdc
file delete $sdc_path

set clocks {}
foreach clock [all_clocks] {
  puts $out [format "clock %s %.1f" [get_name $clock] [sta::time_sta_ui [$clock period]]]
  foreach source [get_property $clock sources] {
    lappend clocks [get_full_name $source]
  }
}

set ports   0
set missing 0
set values  {}
foreach bterm [$block getBTerms] {
  if { [$bterm getSigType] in { POWER GROUND } } {
    continue
  }
  set name [$bterm getName]
  if { [lsearch -exact $clocks $name] >= 0 } {
    continue
  }
  incr ports
  set direction [expr { [$bterm getIoType] == "INPUT" ? "input" : "output" }]
  set complete 1
  foreach bound { min max } {
    if { ![info exists delay($direction,$bound,$name)] || [llength $delay($direction,$bound,$name)] != 1 } {
      set complete 0
    } else {
      lappend values "$direction $bound [expr { double($delay($direction,$bound,$name)) }]"
    }
  }
  if { !$complete } {
    incr missing
    if { $missing <= 10 } {
      puts $out "port_missing $name"
    }
  }
}
puts $out "ports $ports missing $missing"
foreach value [lsort -unique $values] {
  puts $out "port_delay $value"
}

puts $out "done"
close $out
file rename -force $report_part $report_file
