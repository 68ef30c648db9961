# ============================================================================
# gn_gate_cells.tcl : netlist with Liberty cell functions for Verilator
# ============================================================================

# Verilator cannot read the UDP tables of the ASAP7 cell models, so each
# cell is replaced by the function of its Liberty file. The units that the
# flow kept as modules stay modules, and the RAM macros stay instances of
# their simulation models.
foreach lib $::env(GATE_LIBS) {
  yosys read_liberty -ignore_miss_func $lib
}
foreach model $::env(GATE_MACROS) {
  yosys read_verilog -lib $model
}
yosys read_verilog $::env(GATE_NETLIST)
yosys hierarchy -check -top $::env(GATE_TOP)
yosys flatten
yosys opt_clean

# A cell without a Liberty function would leave its outputs undriven
yosys check -assert
yosys tee -o $::env(GATE_OUT).stat stat
yosys write_verilog -noattr $::env(GATE_OUT)
