// ============================================================================
// gn_link_legal.sv : legal router configurations for mutant proofs
// ============================================================================

module gn_link_legal
  import gn_pkg::*;
(
    input  logic         cfg_valid_i,
    input  gn_link_cfg_t cfg_i,
    output logic         legal_o
);

  // Stream 2 takes no sink role
  assign legal_o = !cfg_valid_i || !(cfg_i.stream[LinkStreams-1].role inside {
      LinkRoleCopy, LinkRoleSink, LinkRoleAddSink, LinkRoleLoop});

endmodule
