# ============================================================================
# unit.tcl : one layout unit from the elaborated layout top
# ============================================================================

# Replaces the flow's canonicalize step. units.py has taken the unit's first
# instance from the elaboration of the layout top, so the unit keeps the
# parameters of the layout build. Its child units are cut out here: their
# instances are removed and their pins become ports of the unit.
yosys -import

file mkdir $::env(RESULTS_DIR)
read_rtlil $::env(PNR_HIER_DIR)/$::env(DESIGN_NAME).rtlil
hierarchy -top $::env(DESIGN_NAME)
flatten

# Child units
set cut [tee -q -s result.string select -list-mod pnr_cut__*]
if { $cut != "" } {
  expose -evert -sep __ $::env(DESIGN_NAME)/t:pnr_cut__*
  delete {*}$cut
}
# A child's clock pin is reached by the clock tree of the assembled block,
# not by a data port of this unit, so it is dropped here.
if { $cut != "" } {
  delete $::env(DESIGN_NAME)/w:*__clk_i
}
set left [tee -q -s result.string select -list $::env(DESIGN_NAME)/t:pnr_cut__*]
if { $left != "" } {
  error "unit.tcl: child units left in $::env(DESIGN_NAME): $left"
}

# Port names from the cut pins
set ports [tee -q -s result.string select -list $::env(DESIGN_NAME)/x:*]
yosys cd $::env(DESIGN_NAME)
foreach port $ports {
  set name [lindex [split $port /] end]
  regsub -all {[^A-Za-z0-9_]+} $name _ plain
  if { $plain != $name } {
    yosys rename $name $plain
  }
}
yosys cd ..

# Macros and standard cells as the flow reads them
source $::env(SCRIPTS_DIR)/synth_stdcells.tcl
hierarchy -check -top $::env(DESIGN_NAME)
opt_clean -purge

write_rtlil $::env(RESULTS_DIR)/1_1_yosys_canonicalize.rtlil
