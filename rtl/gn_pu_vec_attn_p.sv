// ============================================================================
// gn_pu_vec_attn_p.sv : attention P values and their block sums
// ============================================================================

module gn_pu_vec_attn_p
  import gn_pkg::*;
  import gn_vec_pkg::*;
  import gn_pu_vec_attn_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  gn_fp32_t                       scale_i,
    input  logic                           valid_i,
    input  logic                           gen_i,
    input  logic                           first_i,
    input  logic                           last_i,
    input  gn_attn_score_t [AttnHeads-1:0] max_i,
    input  gn_attn_score_t [AttnLanes-1:0] score_i,
    input  logic           [AttnLanes-1:0] keep_i,
    output logic                           valid_o,
    output logic                           gen_o,
    output logic                           last_o,
    output gn_attn_p_t     [AttnLanes-1:0] p_o,
    output logic                           sum_valid_o,
    output logic                           sum_gen_o,
    output gn_attn_psum_t  [AttnHeads-1:0] sum_o
);

  localparam int unsigned SideDepth = Fix2fStages + FmulStages + SfuLatency + 1 + CvtStages;

  typedef struct packed {
    logic                 gen;
    logic                 first;
    logic                 last;
    logic [AttnLanes-1:0] keep;
  } side_t;

  // ==========================================================================
  // Input stage
  // ==========================================================================

  logic                           in_valid_q;
  side_t                          in_side_q;
  gn_attn_score_t [AttnLanes-1:0] in_score_q;
  gn_attn_score_t [AttnHeads-1:0] max_q;
  gn_fp32_t                       scale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_side_q  <= '0;
      max_q      <= '0;
      scale_q    <= '0;
    end else begin
      in_valid_q <= valid_i;
      if (valid_i) begin
        in_side_q <= '{gen: gen_i, first: first_i, last: last_i, keep: keep_i};
        if (first_i) begin
          max_q   <= max_i;
          scale_q <= scale_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      in_score_q <= score_i;
    end
  end

  // ==========================================================================
  // Subtract the block maximum
  // ==========================================================================

  // A masked lane computes exp(0), so its garbage score never reaches the
  // exponent shift below as an infinity.
  logic                           diff_valid_q;
  side_t                          diff_side_q;
  gn_attn_score_t [AttnLanes-1:0] diff_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_valid_q <= 1'b0;
      diff_side_q  <= '0;
    end else begin
      diff_valid_q <= in_valid_q;
      if (in_valid_q) begin
        diff_side_q <= in_side_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      for (int unsigned l = 0; l < AttnLanes; l++) begin
        diff_q[l] <= in_side_q.keep[l] ? in_score_q[l] - max_q[l%AttnHeads] : '0;
      end
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================

  logic       [AttnLanes-1:0] lane_valid;
  gn_attn_p_t [AttnLanes-1:0] lane_code;

  for (genvar l = 0; l < AttnLanes; l++) begin : g_lane
    logic     fixed_valid;
    gn_fp32_t fixed;
    logic     scaled_valid;
    gn_fp32_t scaled;
    logic     exp_valid;
    gn_fp32_t exp_value;
    logic     shift_valid_q;
    gn_fp32_t shifted_q;
    logic     cvt_valid;
    gn_fp32_t cvt_code;

    gn_vec_fix2f #(
        .LsbExpBits(AttnLsbExpBits)
    ) u_fix2f (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .en_i     (1'b1),
        .valid_i  (diff_valid_q),
        .fixed_i  (diff_q[l]),
        .lsb_exp_i(AttnLsbExpBits'(AttnScoreLsbExp)),
        .valid_o  (fixed_valid),
        .value_o  (fixed)
    );

    gn_vec_side_t unused_side;

    gn_vec_fmul u_scale (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .en_i        (1'b1),
        .valid_i     (fixed_valid),
        .a_i         (fixed),
        .b_i         (scale_q),
        .exp_offset_i('0),
        .side_i      (SideExact),
        .sat_i       (1'b0),
        .valid_o     (scaled_valid),
        .product_o   (scaled),
        .side_o      (unused_side)
    );

    gn_wide_t unused_wide;

    gn_vec_sfu u_exp (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(scaled_valid),
        .op_i   (SfuExp),
        .a_i    (scaled),
        .b_i    ('0),
        .valid_o(exp_valid),
        .y_o    (exp_value),
        .wide_o (unused_wide)
    );

    // e x 256, exact for a normal e. A subnormal e rounds to P = 0 anyway.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shift_valid_q <= 1'b0;
      end else begin
        shift_valid_q <= exp_valid;
      end
    end

    always_ff @(posedge clk_i) begin
      if (exp_valid) begin
        if (exp_value[30:23] == '0) begin
          shifted_q <= '0;
        end else begin
          shifted_q <= {exp_value[31], exp_value[30:23] + AttnPExpShift, exp_value[22:0]};
        end
      end
    end

    gn_vec_cvt u_cvt (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (1'b1),
        .valid_i(shift_valid_q),
        .ofmt_i (OfmtFp8),
        .value_i(shifted_q),
        .side_i (SideExact),
        .sat_i  (1'b0),
        .valid_o(cvt_valid),
        .code_o (cvt_code)
    );

    assign lane_valid[l] = cvt_valid;
    assign lane_code[l]  = cvt_code[Fp8Bits-1:0];

`ifndef SYNTHESIS
    code_is_byte_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cvt_valid |-> cvt_code[31:Fp8Bits] == '0);

    exp_not_above_one_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        exp_valid |-> exp_value[31] == 1'b0 && exp_value[30:0] <= Fp32One[30:0]);
`endif
  end

  // ==========================================================================
  // Side band
  // ==========================================================================

  logic  side_valid;
  side_t side;

  gn_vec_delay #(
      .data_t(side_t),
      .Depth (SideDepth)
  ) u_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(diff_valid_q),
      .data_i (diff_side_q),
      .valid_o(side_valid),
      .data_o (side)
  );

  // ==========================================================================
  // P codes
  // ==========================================================================

  logic                       out_valid_q;
  logic                       out_gen_q;
  logic                       out_first_q;
  logic                       out_last_q;
  gn_attn_p_t [AttnLanes-1:0] out_p_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_gen_q   <= 1'b0;
      out_first_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_p_q     <= '0;
    end else begin
      out_valid_q <= side_valid;
      out_first_q <= side_valid && side.first;
      out_last_q  <= side_valid && side.last;
      if (side_valid) begin
        out_gen_q <= side.gen;
        for (int unsigned l = 0; l < AttnLanes; l++) begin
          out_p_q[l] <= side.keep[l] ? lane_code[l] : '0;
        end
      end
    end
  end

  assign valid_o = out_valid_q;
  assign gen_o   = out_gen_q;
  assign last_o  = out_last_q;
  assign p_o     = out_p_q;

  // ==========================================================================
  // Exact P sums per head
  // ==========================================================================

  gn_attn_psum_t [AttnHeads-1:0] sum_q;
  gn_attn_psum_t [AttnHeads-1:0] sum_next;
  logic                          sum_valid_q;
  logic                          sum_gen_q;

  always_comb begin
    for (int unsigned h = 0; h < AttnHeads; h++) begin
      sum_next[h] = out_first_q ? '0 : sum_q[h];
      for (int unsigned t = 0; t < AttnTokensPerIssue; t++) begin
        sum_next[h] = sum_next[h] +
            gn_attn_psum_t'(attn_p_units(out_p_q[t*AttnHeads+h][Fp8Bits-2:0]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q       <= '0;
      sum_valid_q <= 1'b0;
      sum_gen_q   <= 1'b0;
    end else begin
      sum_valid_q <= out_valid_q && out_last_q;
      sum_gen_q   <= out_gen_q;
      if (out_valid_q) begin
        sum_q <= sum_next;
      end
    end
  end

  assign sum_valid_o = sum_valid_q;
  assign sum_gen_o   = sum_gen_q;
  assign sum_o       = sum_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  lanes_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_valid == {AttnLanes{side_valid}});

  for (genvar l = 0; l < AttnLanes; l++) begin : g_lane_check
    diff_not_positive_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) diff_valid_q |-> diff_q[l] <= 0);

    p_in_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_q |-> out_p_q[l] <= AttnPMax);
  end
`endif

endmodule
