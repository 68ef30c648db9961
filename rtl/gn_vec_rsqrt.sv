// ============================================================================
// gn_vec_rsqrt.sv : pipelined FP32 reciprocal square root
// ============================================================================

module gn_vec_rsqrt
  import gn_vec_pkg::*;
  import gn_vec_tab_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     valid_i,
    input  gn_fp32_t a_i,
    output logic     valid_o,
    output gn_fp32_t y_o
);

  localparam int unsigned IndexBits = ManBits - RsqrtTBits + 1;

  // ==========================================================================
  // Side band
  // ==========================================================================

  typedef struct packed {
    gn_fp_class_t cls;
    gn_exp_t      scale;
  } side_t;

  // ==========================================================================
  // Decompose: x = m 2^(2e + p)
  // ==========================================================================

  gn_fp_kind_t               in_kind;
  logic        [LzcBits-1:0] in_lead;
  logic        [SigBits-1:0] in_norm;
  gn_exp_t                   in_exp;

  logic                      dec_valid_q;
  side_t                     dec_side_q;
  logic                      dec_odd_q;
  logic        [ManBits-1:0] dec_frac_q;

  assign in_kind = fp32_kind(a_i[30:0]);
  assign in_lead = lead_zeros({fp32_significand(a_i[30:0]), {(64 - SigBits) {1'b1}}});
  assign in_norm = fp32_significand(a_i[30:0]) << in_lead;
  assign in_exp  = gn_exp_t'(fp32_exponent(a_i[30:23])) - gn_exp_t'(ExpBias) - gn_exp_t'(in_lead);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
    end else begin
      dec_valid_q <= valid_i;
    end
  end

  // NaN and negative nonzero give NaN, ±0 gives ±inf, +inf gives +0
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      dec_side_q.cls.nan      <= in_kind.nan || (a_i[31] && !in_kind.zero);
      dec_side_q.cls.infinite <= in_kind.zero;
      dec_side_q.cls.zero     <= in_kind.infinite && !a_i[31];
      dec_side_q.cls.sign     <= a_i[31] && in_kind.zero;
      dec_side_q.scale        <= -(in_exp >>> 1);
      dec_odd_q               <= in_exp[0];
      dec_frac_q              <= in_norm[ManBits-1:0];
    end
  end

  // ==========================================================================
  // Table read, j = 64p + the top fraction bits
  // ==========================================================================

  logic        [  IndexBits-1:0] index;

  logic                          tab_valid_q;
  side_t                         tab_side_q;
  logic        [RsqrtC0Bits-1:0] tab_c0_q;
  logic signed [RsqrtC1Bits-1:0] tab_c1_q;
  logic        [RsqrtC2Bits-1:0] tab_c2_q;
  logic        [ RsqrtTBits-1:0] tab_t_q;

  assign index = {dec_odd_q, dec_frac_q[ManBits-1-:IndexBits-1]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tab_valid_q <= 1'b0;
    end else begin
      tab_valid_q <= dec_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_valid_q) begin
      tab_side_q <= dec_side_q;
      tab_c0_q   <= RsqrtC0[index];
      tab_c1_q   <= RsqrtC1[index];
      tab_c2_q   <= RsqrtC2[index];
      tab_t_q    <= dec_frac_q[RsqrtTBits-1:0];
    end
  end

  // ==========================================================================
  // Quadratic, fix and ldexp
  // ==========================================================================

  gn_wide_t unused_wide;

  gn_vec_sfu_poly #(
      .TBits   (RsqrtTBits),
      .C0Bits  (RsqrtC0Bits),
      .C1Bits  (RsqrtC1Bits),
      .C2Bits  (RsqrtC2Bits),
      .FracBits(RsqrtFracBits)
  ) u_poly (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(tab_valid_q),
      .c0_i   (tab_c0_q),
      .c1_i   (tab_c1_q),
      .c2_i   (tab_c2_q),
      .t_i    (tab_t_q),
      .cls_i  (tab_side_q.cls),
      .scale_i(tab_side_q.scale),
      .valid_o(valid_o),
      .y_o    (y_o),
      .wide_o (unused_wide)
  );

  logic unused_bits;
  assign unused_bits = in_norm[SigBits-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##RsqrtLatency valid_o);
`endif

endmodule
