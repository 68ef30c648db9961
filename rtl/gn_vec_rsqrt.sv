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

  localparam int unsigned IndexBits = 6;
  localparam int unsigned LowBits = ManBits - IndexBits + 1;

  // ==========================================================================
  // Side band
  // ==========================================================================

  typedef struct packed {
    gn_fp_class_t cls;
    gn_exp_t      scale;
    gn_fp32_t     hold;
  } side_t;

  typedef struct packed {
    gn_fp32_t a;
    gn_fp32_t b;
    gn_fp32_t c;
  } operands_t;

  // ==========================================================================
  // Stage 1: classify, normalize, x = m 2^(2e)
  // ==========================================================================

  gn_fp_kind_t               in_kind;
  logic        [LzcBits-1:0] in_lead;
  logic        [SigBits-1:0] in_norm;
  gn_exp_t                   in_exp;
  logic                      in_odd;

  logic                      dec_valid_q;
  side_t                     dec_q;

  assign in_kind = fp32_kind(a_i[30:0]);
  assign in_lead = lead_zeros({fp32_significand(a_i[30:0]), {(64 - SigBits) {1'b1}}});
  assign in_norm = fp32_significand(a_i[30:0]) << in_lead;
  assign in_exp  = gn_exp_t'(fp32_exponent(a_i[30:23])) - gn_exp_t'(ExpBias) - gn_exp_t'(in_lead);
  assign in_odd  = in_exp[0];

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
      dec_q.cls.nan      <= in_kind.nan || (a_i[31] && !in_kind.zero);
      dec_q.cls.infinite <= in_kind.zero;
      dec_q.cls.zero     <= in_kind.infinite && !a_i[31];
      dec_q.cls.sign     <= a_i[31] && in_kind.zero;
      dec_q.scale        <= -(in_exp >>> 1);
      dec_q.hold         <= {1'b0, ExpBits'(ExpBias) + ExpBits'(in_odd), in_norm[ManBits-1:0]};
    end
  end

  // ==========================================================================
  // Stage 2: index, u and the table operands
  // ==========================================================================

  // For m in [2, 4) the index gains bit 5 and u is twice the fraction rest
  logic                      m_odd;
  logic      [  LowBits-1:0] m_low;
  logic      [  LzcBits-1:0] m_lead;
  logic      [  LowBits-1:0] m_low_norm;
  logic      [IndexBits-1:0] index;
  gn_fp32_t                  rsqrt_u;

  logic                      ops_valid_q;
  side_t                     ops_side_q;
  operands_t                 ops_q;

  assign m_odd = dec_q.hold[30:23] != ExpBits'(ExpBias);
  assign m_low = dec_q.hold[LowBits-1:0];
  assign m_lead = lead_zeros({m_low, {(64 - LowBits) {1'b1}}});
  assign m_low_norm = m_low << m_lead;
  assign index = {m_odd, dec_q.hold[ManBits-1-:IndexBits-1]};
  assign rsqrt_u = (m_low == '0) ? '0 : {
    1'b0,
    ExpBits'(ExpBias - IndexBits) + ExpBits'(m_odd) - ExpBits'(m_lead),
    m_low_norm[LowBits-2:0],
    (IndexBits)'(0)
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ops_valid_q <= 1'b0;
    end else begin
      ops_valid_q <= dec_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_valid_q) begin
      ops_side_q <= dec_q;
      ops_q      <= '{a: RsqrtSlope[index], b: rsqrt_u, c: RsqrtBase[index]};
    end
  end

  // ==========================================================================
  // y = fma(S1[j], u, S0[j])
  // ==========================================================================

  logic     seed_valid;
  logic     seed_unit_valid;
  gn_fp32_t seed_result;
  side_t    seed_side;

  gn_vec_fma u_seed (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .valid_i (ops_valid_q),
      .a_i     (ops_q.a),
      .b_i     (ops_q.b),
      .c_i     (ops_q.c),
      .valid_o (seed_unit_valid),
      .result_o(seed_result)
  );

  gn_vec_delay #(
      .data_t(side_t),
      .Depth (FmaStages)
  ) u_seed_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ops_valid_q),
      .data_i (ops_side_q),
      .valid_o(seed_valid),
      .data_o (seed_side)
  );

  // ==========================================================================
  // p = m (x) y
  // ==========================================================================

  logic     prod_valid;
  logic     prod_unit_valid;
  gn_fp32_t prod_result;
  side_t    prod_side;
  side_t    prod_side_in;

  always_comb begin
    prod_side_in      = seed_side;
    prod_side_in.hold = seed_result;
  end

  gn_vec_fmul u_prod (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (1'b1),
      .valid_i  (seed_valid),
      .a_i      (seed_side.hold),
      .b_i      (seed_result),
      .valid_o  (prod_unit_valid),
      .product_o(prod_result)
  );

  gn_vec_delay #(
      .data_t(side_t),
      .Depth (FmulStages)
  ) u_prod_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(seed_valid),
      .data_i (prod_side_in),
      .valid_o(prod_valid),
      .data_o (prod_side)
  );

  // ==========================================================================
  // h = fma(-p, y, 1)
  // ==========================================================================

  logic     resid_valid;
  logic     resid_unit_valid;
  gn_fp32_t resid_result;
  side_t    resid_side;

  gn_vec_fma u_resid (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .valid_i (prod_valid),
      .a_i     ({~prod_result[31], prod_result[30:0]}),
      .b_i     (prod_side.hold),
      .c_i     (Fp32One),
      .valid_o (resid_unit_valid),
      .result_o(resid_result)
  );

  gn_vec_delay #(
      .data_t(side_t),
      .Depth (FmaStages)
  ) u_resid_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(prod_valid),
      .data_i (prod_side),
      .valid_o(resid_valid),
      .data_o (resid_side)
  );

  // ==========================================================================
  // y = fma(y (x) 0.5, h, y)
  // ==========================================================================

  // y is normal and near 1 here, so halving it is exact as an exponent
  // decrement.
  logic     step_valid;
  logic     step_unit_valid;
  gn_fp32_t step_result;
  side_t    step_side;
  gn_fp32_t half_y;

  assign half_y = {resid_side.hold[31], resid_side.hold[30:23] - 8'd1, resid_side.hold[22:0]};

  gn_vec_fma u_step (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .valid_i (resid_valid),
      .a_i     (half_y),
      .b_i     (resid_result),
      .c_i     (resid_side.hold),
      .valid_o (step_unit_valid),
      .result_o(step_result)
  );

  gn_vec_delay #(
      .data_t(side_t),
      .Depth (FmaStages)
  ) u_step_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(resid_valid),
      .data_i (resid_side),
      .valid_o(step_valid),
      .data_o (step_side)
  );

  // ==========================================================================
  // Result: ldexp(y, -e), or the special value
  // ==========================================================================

  logic     special;
  gn_fp32_t scale_value;

  assign special = step_side.cls.nan || step_side.cls.infinite || step_side.cls.zero;

  always_comb begin
    if (step_side.cls.nan) begin
      scale_value = Fp32CanonNan;
    end else if (step_side.cls.infinite) begin
      scale_value = {step_side.cls.sign, ExpAllOnes, ManBits'(0)};
    end else if (step_side.cls.zero) begin
      scale_value = '0;
    end else begin
      scale_value = step_result;
    end
  end

  logic unused_bits;
  assign unused_bits = ^{in_norm[SigBits-1], m_low_norm[LowBits-1], step_side.hold};

  gn_vec_ldexp u_ldexp (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (step_valid),
      .value_i (scale_value),
      .scale_i (special ? '0 : step_side.scale),
      .valid_o (valid_o),
      .result_o(y_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  units_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seed_unit_valid == seed_valid && prod_unit_valid == prod_valid
      && resid_unit_valid == resid_valid && step_unit_valid == step_valid);

  half_exact_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resid_valid && !(resid_side.cls.nan || resid_side.cls.infinite || resid_side.cls.zero)
      |-> resid_side.hold[30:23] inside {[ExpBits'(ExpBias - 2) : ExpBits'(ExpBias)]});

  latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##RsqrtStages valid_o);
`endif

endmodule
