// ============================================================================
// gn_vec_lane.sv : one FP32 epilogue lane
// ============================================================================

module gn_vec_lane
  import gn_pkg::*;
  import gn_vec_pkg::*;
#(
    parameter int unsigned LsbExpBits = 8
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          en_i,
    input  logic                          valid_i,
    input  logic signed  [  LaneBits-1:0] acc_i,
    input  logic signed  [LsbExpBits-1:0] lsb_exp_i,
    input  gn_fp32_t                      wscale_i,
    input  gn_fp32_t                      resid_i,
    input  logic                          residual_i,
    // acc_i[31:0] is an FP32 value that passes the fixed-point converter
    input  logic                          direct_i,
    // sampled XscaleStage, OscaleStage and CvtStage cycles after the lane input
    input  gn_fp32_t                      xscale_i,
    input  gn_fp32_t                      oscale_i,
    input  gn_ofmt_e                      ofmt_i,
    // added to the output-scale product exponent, sampled with the lane input
    input  gn_vec_dexp_t                  dexp_i,
    // side of the exact value of a wide result, sampled with the lane input
    input  gn_vec_side_t                  side_i,
    input  logic                          wide_i,
    output logic                          valid_o,
    output gn_fp32_t                      code_o
);

  // ==========================================================================
  // Weight scale and addend delay
  // ==========================================================================

  // Without a residual the addend is -0, which turns the FMA into a single
  // rounded multiply for every input, signed zeros included.
  typedef struct packed {
    gn_fp32_t wscale;
    gn_fp32_t addend;
  } operand_t;

  logic     [FmaStage-1:0] operand_valid_q;
  operand_t                operand_q       [FmaStage];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_valid_q <= '0;
    end else if (en_i) begin
      operand_valid_q <= {operand_valid_q[FmaStage-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      operand_q[0] <= '{wscale: wscale_i, addend: residual_i ? resid_i : Fp32NegZero};
      for (int unsigned stage = 1; stage < FmaStage; stage++) begin
        operand_q[stage] <= operand_q[stage-1];
      end
    end
  end

  // ==========================================================================
  // Exponent offset and side delay
  // ==========================================================================

  typedef struct packed {
    gn_vec_dexp_t dexp;
    gn_vec_side_t side;
  } offset_t;

  offset_t offset_q      [OscaleStage];
  logic    wide_q        [   CvtStage];
  offset_t oscale_offset;
  logic    oscale_wide;
  logic    cvt_wide;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      offset_q[0] <= '{dexp: dexp_i, side: side_i};
      wide_q[0]   <= wide_i;
      for (int unsigned stage = 1; stage < OscaleStage; stage++) begin
        offset_q[stage] <= offset_q[stage-1];
      end
      for (int unsigned stage = 1; stage < CvtStage; stage++) begin
        wide_q[stage] <= wide_q[stage-1];
      end
    end
  end

  assign oscale_offset = offset_q[OscaleStage-1];
  assign oscale_wide   = wide_q[OscaleStage-1];
  assign cvt_wide      = wide_q[CvtStage-1];

  // ==========================================================================
  // Datapath
  // ==========================================================================

  logic         fixed_valid;
  gn_fp32_t     fixed_value;
  logic         xscaled_valid;
  gn_fp32_t     xscaled_value;
  logic         fma_valid;
  gn_fp32_t     fma_value;
  gn_vec_side_t fma_side;
  gn_vec_side_t oscale_side;
  logic         oscaled_valid;
  gn_fp32_t     oscaled_value;
  gn_vec_side_t oscaled_side;
  gn_vec_side_t cvt_side;
  gn_vec_side_t xscaled_side;

  // ==========================================================================
  // FP32 bypass of the converter
  // ==========================================================================

  typedef struct packed {
    logic     direct;
    gn_fp32_t value;
  } bypass_t;

  bypass_t bypass_q[Fix2fStages];
  logic    fix2f_valid;
  gn_fp32_t fix2f_value;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      bypass_q[0] <= '{direct: direct_i, value: acc_i[Fp32Bits-1:0]};
      for (int unsigned stage = 1; stage < Fix2fStages; stage++) begin
        bypass_q[stage] <= bypass_q[stage-1];
      end
    end
  end

  assign fixed_valid = fix2f_valid;
  assign fixed_value = bypass_q[Fix2fStages-1].direct ? bypass_q[Fix2fStages-1].value : fix2f_value;

  gn_vec_fix2f #(
      .LsbExpBits(LsbExpBits)
  ) u_fix2f (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (en_i),
      .valid_i  (valid_i),
      .fixed_i  (acc_i),
      .lsb_exp_i(lsb_exp_i),
      .valid_o  (fix2f_valid),
      .value_o  (fix2f_value)
  );

  gn_vec_fmul u_xscale (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .en_i        (en_i),
      .valid_i     (fixed_valid),
      .a_i         (fixed_value),
      .b_i         (xscale_i),
      .exp_offset_i('0),
      .side_i      (SideExact),
      .sat_i       (1'b0),
      .valid_o     (xscaled_valid),
      .product_o   (xscaled_value),
      .side_o      (xscaled_side)
  );

  gn_vec_fma u_fma (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .valid_i (xscaled_valid),
      .a_i     (xscaled_value),
      .b_i     (operand_q[FmaStage-1].wscale),
      .c_i     (operand_q[FmaStage-1].addend),
      .valid_o (fma_valid),
      .result_o(fma_value),
      .side_o  (fma_side)
  );

  // Side of a wide result at the output roundings
  // A wide product or sum rounded in the FMA takes its side from there, and
  // a wide value rounded upstream brings its own. Anything else is exact.
  assign oscale_side = !oscale_wide ? SideExact :
      (fma_side != SideExact) ? fma_side : oscale_offset.side;
  assign cvt_side = cvt_wide ? oscaled_side : SideExact;

  gn_vec_fmul u_oscale (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .en_i        (en_i),
      .valid_i     (fma_valid),
      .a_i         (fma_value),
      .b_i         (oscale_i),
      .exp_offset_i(oscale_offset.dexp),
      .side_i      (oscale_side),
      .sat_i       (oscale_wide),
      .valid_o     (oscaled_valid),
      .product_o   (oscaled_value),
      .side_o      (oscaled_side)
  );

  gn_vec_cvt u_cvt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en_i),
      .valid_i(oscaled_valid),
      .ofmt_i (ofmt_i),
      .value_i(oscaled_value),
      .side_i (cvt_side),
      .sat_i  (cvt_wide),
      .valid_o(valid_o),
      .code_o (code_o)
  );

  logic unused_side;
  assign unused_side = ^xscaled_side;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  fma_operands_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xscaled_valid == operand_valid_q[FmaStage-1]);

  // A wide value rounded upstream must reach the output roundings unchanged
  wide_single_rounding_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fma_valid && oscale_wide && fma_side != SideExact |-> oscale_offset.side == SideExact);
`endif

endmodule
