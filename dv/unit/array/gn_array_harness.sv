// ============================================================================
// gn_array_harness.sv : flat-port testbench wrapper around gn_array
// ============================================================================

module gn_array_harness
  import gn_pkg::*;
#(
    parameter int unsigned Dim = 32
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // steps
    input  logic               step_valid_i,
    output logic               step_ready_o,
    output logic               step_take_o,
    input  logic [        1:0] step_shape_i,
    input  logic               step_is_mode_i,
    input  logic               step_fp8_i,
    input  logic               step_first_i,
    input  logic               step_last_i,
    input  logic [       15:0] step_tag_i,
    input  logic [4*Dim*8-1:0] w_i,
    input  logic [  Dim*8-1:0] a_i,
    // stationary load
    input  logic               stat_valid_i,
    output logic               stat_ready_o,
    input  logic [  Dim*8-1:0] stat_i,
    // results
    output logic               res_valid_o,
    input  logic               res_ready_i,
    output logic               res_is_mode_o,
    output logic [        5:0] res_row_o,
    output logic [        7:0] res_col_base_o,
    output logic [       15:0] res_tag_o,
    output logic [ Dim*64-1:0] res_o,
    output logic [    Dim-1:0] res_mask_o,
    output logic               idle_o
);

  localparam gn_cfg_t Cfg = (Dim == 8) ? GnCfgLayout : GnCfgDual;

  gn_step_ctl_t step_ctl;
  gn_res_ctl_t  res_ctl;

  assign step_ctl.shape   = gn_shape_e'(step_shape_i);
  assign step_ctl.is_mode = step_is_mode_i;
  assign step_ctl.fp8     = step_fp8_i;
  assign step_ctl.first   = step_first_i;
  assign step_ctl.last    = step_last_i;
  assign step_ctl.tag     = step_tag_i;

  // a step leaves the array's skid, which the spacing checks time from
  assign step_take_o      = u_array.step_fire;

  assign res_is_mode_o    = res_ctl.is_mode;
  assign res_row_o        = res_ctl.row;
  assign res_col_base_o   = res_ctl.col_base;
  assign res_tag_o        = res_ctl.tag;

  gn_array #(
      .Cfg(Cfg)
  ) u_array (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .step_valid_i(step_valid_i),
      .step_ready_o(step_ready_o),
      .open_next_i (1'b1),
      .step_ctl_i  (step_ctl),
      .w_i         (w_i),
      .a_i         (a_i),
      .stat_valid_i(stat_valid_i),
      .stat_ready_o(stat_ready_o),
      .stat_i      (stat_i),
      .res_valid_o (res_valid_o),
      .res_ready_i (res_ready_i),
      .res_ctl_o   (res_ctl),
      .res_o       (res_o),
      .res_mask_o  (res_mask_o),
      .idle_o      (idle_o)
  );

endmodule
