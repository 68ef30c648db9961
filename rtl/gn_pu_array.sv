// ============================================================================
// gn_pu_array.sv : array of the PU without type parameters
// ============================================================================

// Synthesis keeps this module as a black box in the tile build and times it
// through its own model, which slang allows only for a module without type
// parameters.
module gn_pu_array
  import gn_pkg::*;
#(
    parameter gn_cfg_t Cfg = GnCfgFull
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // steps
    input  logic                                      step_valid_i,
    output logic                                      step_ready_o,
    input  logic                                      open_next_i,
    input  gn_step_ctl_t                              step_ctl_i,
    input  logic         [     4*Cfg.array_dim*8-1:0] w_i,
    input  logic         [       Cfg.array_dim*8-1:0] a_i,
    // stationary load
    input  logic                                      stat_valid_i,
    output logic                                      stat_ready_o,
    input  logic         [       Cfg.array_dim*8-1:0] stat_i,
    // results
    output logic                                      res_valid_o,
    input  logic                                      res_ready_i,
    output gn_res_ctl_t                               res_ctl_o,
    output logic         [Cfg.array_dim*LaneBits-1:0] res_o,
    output logic         [         Cfg.array_dim-1:0] res_mask_o,
    output logic                                      idle_o
);

  gn_array #(
      .Cfg       (Cfg),
      .step_ctl_t(gn_step_ctl_t),
      .res_ctl_t (gn_res_ctl_t)
  ) u_array (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .step_valid_i(step_valid_i),
      .step_ready_o(step_ready_o),
      .open_next_i (open_next_i),
      .step_ctl_i  (step_ctl_i),
      .w_i         (w_i),
      .a_i         (a_i),
      .stat_valid_i(stat_valid_i),
      .stat_ready_o(stat_ready_o),
      .stat_i      (stat_i),
      .res_valid_o (res_valid_o),
      .res_ready_i (res_ready_i),
      .res_ctl_o   (res_ctl_o),
      .res_o       (res_o),
      .res_mask_o  (res_mask_o),
      .idle_o      (idle_o)
  );

endmodule
