# ============================================================================
# reset_tree.tcl : delay budget of a block reset tree
# ============================================================================

# The staged reset of a block is one net to every clear before placement.
# This script times the tree that will replace it at the slow corner: the
# stage's inverter drives the first level, and every level is a BUFx4 with a
# fanout of 8, the last one driving 8 clear pins. Each level takes its input
# slew from the level before, so the last levels show the settled values.
# Run: sta -no_init -exit syn/reset_tree.tcl
set lib_dir  /opt/orfs/flow/platforms/asap7/lib/NLDM
set fanout   8
set levels   6
set driver   INVx3_ASAP7_75t_R
set buffer   BUFx4_ASAP7_75t_R
set leaf     DFFASRHQNx1_ASAP7_75t_R
set qn_slew  33

foreach lib {asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
             asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/$lib
}

# ----------------------------------------------------------------------------
# Spine netlist
# ----------------------------------------------------------------------------

# One branch per level is followed; the other seven loads of a level only add
# their input capacitance.
set netlist [file join [expr { [info exists ::env(TMPDIR)] ? $::env(TMPDIR) : "/tmp" }] \
  reset_tree_[pid].v]
set out [open $netlist w]
puts $out "module reset_tree (input clk, input root, output leaf);"
puts $out "  wire \[$levels:0\] n;"
puts $out "  wire one;"
puts $out "  TIEHIx1_ASAP7_75t_R tie (.H(one));"
puts $out "  $driver drv (.A(root), .Y(n\[0\]));"
for { set level 1 } { $level <= $levels } { incr level } {
  set in "n\[[expr { $level - 1 }]\]"
  for { set branch 0 } { $branch < $fanout } { incr branch } {
    set y [expr { $branch == 0 ? "n\[$level\]" : "" }]
    puts $out "  $buffer b${level}_$branch (.A($in), .Y($y));"
  }
}
for { set branch 0 } { $branch < $fanout } { incr branch } {
  set q [expr { $branch == 0 ? "leaf" : "" }]
  puts $out "  $leaf f$branch (.CLK(clk), .D(one), .RESETN(n\[$levels\]), .SETN(one), .QN($q));"
}
puts $out "endmodule"
close $out

read_verilog $netlist
link_design reset_tree
file delete $netlist
create_clock -name clk -period 2600 [get_ports clk]
set_input_delay 0 -clock clk [get_ports root]
set_input_transition $qn_slew [get_ports root]

# ----------------------------------------------------------------------------
# Delay and slew per level
# ----------------------------------------------------------------------------

# worst of rise and fall along the path to the first leaf
set arrivals {}
foreach through {-rise_through -fall_through} {
  set path [lindex [find_timing_paths -to [get_pins f0/RESETN] $through [get_pins drv/A] \
    -path_delay max -unconstrained] 0]
  foreach point [get_property $path points] {
    set name [get_full_name [get_property $point pin]]
    set arrival [get_property $point arrival]
    if { ![dict exists $arrivals $name] || $arrival > [dict get $arrivals $name] } {
      dict set arrivals $name $arrival
    }
  }
}

set last 0
puts [format "%-8s %10s %10s" stage delay_ps slew_ps]
for { set level 0 } { $level <= $levels } { incr level } {
  set pin [expr { $level == 0 ? "drv/Y" : "b${level}_0/Y" }]
  set arrival [dict get $arrivals $pin]
  puts [format "%-8s %10.1f %10.1f" [expr { $level == 0 ? "driver" : "level$level" }] \
    [expr { $arrival - $last }] [get_property [get_pins $pin] slew_max]]
  set last $arrival
}
