// ============================================================================
// gn_pu_vec_attn_comb.sv : attention combine into the running output
// ============================================================================

module gn_pu_vec_attn_comb
  import gn_pkg::*;
  import gn_vec_pkg::*;
  import gn_pu_vec_attn_pkg::*;
#(
    parameter type tag_t = logic
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            valid_i,
    input  tag_t                            tag_i,
    input  gn_attn_update_t                 update_i,
    input  gn_attn_score_t  [AttnLanes-1:0] pv_i,
    input  gn_fp32_t        [AttnLanes-1:0] out_i,
    output logic                            valid_o,
    output logic                            write_o,
    output tag_t                            tag_o,
    output gn_fp32_t        [AttnLanes-1:0] out_o
);

  typedef struct packed {
    tag_t            tag;
    gn_attn_update_t update;
  } side_t;

  // ==========================================================================
  // Input stage
  // ==========================================================================

  logic                           in_valid_q;
  side_t                          in_side_q;
  gn_attn_score_t [AttnLanes-1:0] in_pv_q;
  gn_fp32_t       [AttnLanes-1:0] in_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      in_side_q <= '{tag: tag_i, update: update_i};
      in_pv_q   <= pv_i;
      in_out_q  <= out_i;
    end
  end

  // ==========================================================================
  // Side band over the converter and the FMA
  // ==========================================================================

  logic  cvt_side_valid;
  side_t cvt_side;
  logic  fma_side_valid;
  side_t fma_side;

  gn_vec_delay #(
      .data_t(side_t),
      .Depth (Fix2fStages)
  ) u_cvt_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_q),
      .data_i (in_side_q),
      .valid_o(cvt_side_valid),
      .data_o (cvt_side)
  );

  gn_vec_delay #(
      .data_t(side_t),
      .Depth (FmaStages)
  ) u_fma_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cvt_side_valid),
      .data_i (cvt_side),
      .valid_o(fma_side_valid),
      .data_o (fma_side)
  );

  // ==========================================================================
  // Lanes
  // ==========================================================================

  logic [AttnLanes-1:0] lane_valid;

  for (genvar l = 0; l < AttnLanes; l++) begin : g_lane
    logic     pv_valid;
    gn_fp32_t pv;
    logic     old_valid;
    gn_fp32_t old;
    gn_fp32_t fma_a;
    gn_fp32_t fma_b;
    gn_fp32_t fma_c;

    gn_vec_fix2f #(
        .LsbExpBits(AttnLsbExpBits)
    ) u_fix2f (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .en_i     (1'b1),
        .valid_i  (in_valid_q),
        .fixed_i  (in_pv_q[l]),
        .lsb_exp_i(AttnLsbExpBits'(AttnScoreLsbExp)),
        .valid_o  (pv_valid),
        .value_o  (pv)
    );

    gn_vec_delay #(
        .data_t(gn_fp32_t),
        .Depth (Fix2fStages)
    ) u_old (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(in_valid_q),
        .data_i (in_out_q[l]),
        .valid_o(old_valid),
        .data_o (old)
    );

    // only one of alpha and beta applies, and a first block is PV x 1 + 0
    always_comb begin
      unique case (cvt_side.update.sel)
        AttnAlpha: begin
          fma_a = old;
          fma_b = cvt_side.update.factor;
          fma_c = pv;
        end
        AttnBeta: begin
          fma_a = pv;
          fma_b = cvt_side.update.factor;
          fma_c = old;
        end
        AttnFirst: begin
          fma_a = pv;
          fma_b = Fp32One;
          fma_c = '0;
        end
        AttnKeep: begin
          fma_a = old;
          fma_b = Fp32One;
          fma_c = '0;
        end
      endcase
    end

    gn_vec_side_t unused_side;

    gn_vec_fma u_fma (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (1'b1),
        .valid_i (pv_valid),
        .a_i     (fma_a),
        .b_i     (fma_b),
        .c_i     (fma_c),
        .valid_o (lane_valid[l]),
        .result_o(out_o[l]),
        .side_o  (unused_side)
    );

`ifndef SYNTHESIS
    old_aligned_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pv_valid == old_valid);
`endif
  end

  assign valid_o = fma_side_valid;
  assign write_o = fma_side_valid && fma_side.update.sel != AttnKeep;
  assign tag_o   = fma_side.tag;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  lanes_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_valid == {AttnLanes{fma_side_valid}});

  side_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cvt_side_valid == g_lane[0].pv_valid);
`endif

endmodule
