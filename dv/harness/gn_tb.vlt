`verilator_config
// ============================================================================
// gn_tb.vlt : testbench build settings for gn_tb_top
// ============================================================================

// Keep one class per PE and per PU, so that the generated C++ does not grow
// with the array size and the PU count.
no_inline -module "gn_pe"
no_inline -module "gn_pu"
