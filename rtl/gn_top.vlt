`verilator_config
// ============================================================================
// gn_top.vlt : Verilator hierarchical blocks of gn_top
// ============================================================================

// Verilate the PU tile once for all its instances, because a flat 16-PU build
// does not fit in the memory of a shared host
hier_block -module "gn_pu_tile"

// a hierarchical run renames the block after its parameter values
lint_off -rule DECLFILENAME -file "*/gn_pu_tile.sv" -match "*MODULE name: 'gn_pu_tile_*"
