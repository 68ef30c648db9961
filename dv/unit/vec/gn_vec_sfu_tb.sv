// ============================================================================
// gn_vec_sfu_tb.sv : special-function units and adder under test
// ============================================================================

module gn_vec_sfu_tb
  import gn_vec_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           sfu_valid_i,
    input  logic     [1:0] sfu_op_i,
    input  gn_fp32_t       sfu_a_i,
    input  gn_fp32_t       sfu_b_i,
    output logic           sfu_valid_o,
    output gn_fp32_t       sfu_y_o,
    output gn_wide_t       sfu_wide_o,
    input  logic           rsqrt_valid_i,
    input  gn_fp32_t       rsqrt_a_i,
    output logic           rsqrt_valid_o,
    output gn_fp32_t       rsqrt_y_o,
    input  logic           add_valid_i,
    input  gn_fp32_t       add_a_i,
    input  gn_fp32_t       add_b_i,
    output logic           add_valid_o,
    output gn_fp32_t       add_sum_o,
    output logic     [7:0] sfu_stages_o,
    output logic     [7:0] rsqrt_stages_o,
    output logic     [7:0] add_stages_o,
    output logic     [7:0] fmul_stages_o,
    output logic     [7:0] fma_stages_o,
    output logic     [7:0] cvt_stages_o
);

  gn_vec_sfu u_sfu (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sfu_valid_i),
      .op_i   (gn_sfu_op_e'(sfu_op_i)),
      .a_i    (sfu_a_i),
      .b_i    (sfu_b_i),
      .valid_o(sfu_valid_o),
      .y_o    (sfu_y_o),
      .wide_o (sfu_wide_o)
  );

  gn_vec_rsqrt u_rsqrt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rsqrt_valid_i),
      .a_i    (rsqrt_a_i),
      .valid_o(rsqrt_valid_o),
      .y_o    (rsqrt_y_o)
  );

  gn_vec_fadd u_fadd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(add_valid_i),
      .a_i    (add_a_i),
      .b_i    (add_b_i),
      .valid_o(add_valid_o),
      .sum_o  (add_sum_o)
  );

  assign sfu_stages_o   = 8'(SfuLatency);
  assign rsqrt_stages_o = 8'(RsqrtLatency);
  assign add_stages_o   = 8'(FaddStages);
  assign fmul_stages_o  = 8'(FmulStages);
  assign fma_stages_o   = 8'(FmaStages);
  assign cvt_stages_o   = 8'(CvtStages);

endmodule
