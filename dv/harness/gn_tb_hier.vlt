`verilator_config
// ============================================================================
// gn_tb_hier.vlt : hierarchical build settings for GnCfgFull
// ============================================================================

// Verilate the PE once as its own block, because the flat GnCfgFull build
// does not fit in the memory of a shared host. Blocks with type parameters
// (gn_pu, gn_array, gn_array_grid) stop Verilator 5.052 with an internal
// error in the generated hier_params module.
hier_block -module "gn_pe"
