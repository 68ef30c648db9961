# ============================================================================
# gn_gate_flat.tcl : flat netlist with Liberty cell functions for Verilator
# ============================================================================

# Verilator cannot read the UDP tables of the ASAP7 cell models, so each
# cell is given the function of its Liberty file instead. The RAM macros stay
# instances of their simulation models.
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
