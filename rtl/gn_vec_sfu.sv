// ============================================================================
// gn_vec_sfu.sv : lane special-function unit, EXP and RECIP
// ============================================================================

module gn_vec_sfu
  import gn_vec_pkg::*;
  import gn_vec_tab_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       valid_i,
    input  gn_sfu_op_e op_i,
    input  gn_fp32_t   a_i,
    input  gn_fp32_t   b_i,
    output logic       valid_o,
    output gn_fp32_t   y_o
);

  localparam int unsigned IndexBits = 6;
  localparam int unsigned IntBits = 16;
  localparam int unsigned RoundShiftBits = 2 * SigBits + 2;

  // |x| above 128
  localparam logic [Fp32Bits-2:0] ExpLimit = 31'h4300_0000;

  // ==========================================================================
  // Side band
  // ==========================================================================

  // cls holds the special result, if any. scale is the ldexp exponent and
  // hold the operand that the next unit takes from an earlier stage.
  typedef struct packed {
    gn_sfu_op_e           op;
    gn_fp_class_t         cls;
    gn_exp_t              scale;
    logic [IndexBits-1:0] index;
    gn_fp32_t             hold;
  } side_t;

  typedef struct packed {
    side_t              side;
    gn_fp32_t           work;
    logic               k_sign;
    logic [IntBits-1:0] k_mag;
  } round_t;

  typedef struct packed {
    gn_fp32_t a;
    gn_fp32_t b;
    gn_fp32_t c;
  } operands_t;

  // ==========================================================================
  // Input stage: a (-) b
  // ==========================================================================

  logic       sub_valid;
  logic       sub_unit_valid;
  gn_sfu_op_e sub_op;
  gn_fp32_t   sub_result;

  // RECIP adds -0, which returns a unchanged with its sign
  gn_vec_fma u_sub (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .valid_i (valid_i),
      .a_i     (a_i),
      .b_i     (Fp32One),
      .c_i     ((op_i == SfuExp) ? {~b_i[31], b_i[30:0]} : Fp32NegZero),
      .valid_o (sub_unit_valid),
      .result_o(sub_result)
  );

  gn_vec_delay #(
      .data_t(gn_sfu_op_e),
      .Depth (FmaStages)
  ) u_sub_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .data_i (op_i),
      .valid_o(sub_valid),
      .data_o (sub_op)
  );

  // ==========================================================================
  // Classify and normalize
  // ==========================================================================

  gn_fp_kind_t               x_kind;
  logic                      x_beyond;
  logic        [LzcBits-1:0] x_lead;
  logic        [SigBits-1:0] x_norm;
  gn_exp_t                   x_exp;
  side_t                     classify;

  assign x_kind = fp32_kind(sub_result[30:0]);
  assign x_beyond = sub_result[30:0] > ExpLimit;

  // RECIP: |x| = m 2^e with subnormals normalized, scale = -e
  assign x_lead = lead_zeros({fp32_significand(sub_result[30:0]), {(64 - SigBits) {1'b1}}});
  assign x_norm = fp32_significand(sub_result[30:0]) << x_lead;
  assign x_exp = gn_exp_t'(fp32_exponent(
      sub_result[30:23]
  )) - gn_exp_t'(ExpBias) - gn_exp_t'(x_lead);

  always_comb begin
    classify = '0;
    classify.op = sub_op;
    if (sub_op == SfuExp) begin
      classify.cls.nan = x_kind.nan;
      classify.cls.infinite = !x_kind.nan && x_beyond && !sub_result[31];
      classify.cls.zero = !x_kind.nan && x_beyond && sub_result[31];
      classify.hold = sub_result;
    end else begin
      classify.cls.sign = sub_result[31];
      classify.cls.nan = x_kind.nan;
      classify.cls.infinite = x_kind.zero;
      classify.cls.zero = x_kind.infinite;
      classify.scale = -x_exp;
      classify.hold = {1'b0, ExpBits'(ExpBias), x_norm[ManBits-1:0]};
    end
  end

  // ==========================================================================
  // EXP: t = x (x) E_SCALE
  // ==========================================================================

  logic     scale_valid;
  logic     scale_unit_valid;
  gn_fp32_t scale_result;
  side_t    scale_side;

  gn_vec_fmul u_scale (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (1'b1),
      .valid_i  (sub_valid && sub_op == SfuExp),
      .a_i      (sub_result),
      .b_i      (ExpScale),
      .valid_o  (scale_unit_valid),
      .product_o(scale_result)
  );

  gn_vec_delay #(
      .data_t(side_t),
      .Depth (FmulStages)
  ) u_scale_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sub_valid),
      .data_i (classify),
      .valid_o(scale_valid),
      .data_o (scale_side)
  );

  // ==========================================================================
  // Round stage 1: k = rint(t), RECIP index and u
  // ==========================================================================

  logic                             t_inc;
  logic     [                  4:0] t_shift;
  gn_exp_t                          t_shift_full;
  logic     [   RoundShiftBits-1:0] t_wide;
  logic     [          SigBits-1:0] t_int;
  logic                             t_guard;
  logic                             t_sticky;

  logic     [ManBits-IndexBits-1:0] m_low;
  logic     [          LzcBits-1:0] m_lead;
  logic     [ManBits-IndexBits-1:0] m_low_norm;
  gn_fp32_t                         recip_u;

  logic                             round_valid_q;
  round_t                           round_q;

  // The integer part of t sits above bit SigBits + 1 of t_wide, then guard and
  // sticky bits. Only |t| below 2^14 reaches the result, larger values are
  // overridden as out of range.
  assign t_shift_full = gn_exp_t'(ExpBias + ManBits) - gn_exp_t'(fp32_exponent(
      scale_result[30:23]
  ));
  assign t_shift = (t_shift_full < 0) ? '0 :
      (t_shift_full > gn_exp_t'(SigBits + 2)) ? 5'(SigBits + 2) : 5'(t_shift_full);
  assign t_wide = {fp32_significand(scale_result[30:0]), (SigBits + 2)'(0)} >> t_shift;
  assign t_int = t_wide[RoundShiftBits-1-:SigBits];
  assign t_guard = t_wide[SigBits+1];
  assign t_sticky = t_wide[SigBits:0] != '0;
  assign t_inc = t_guard && (t_sticky || t_int[0]);

  // RECIP: j is the top six fraction bits of m, u the rest, exact
  assign m_low = scale_side.hold[ManBits-IndexBits-1:0];
  assign m_lead = lead_zeros({m_low, {(64 - ManBits + IndexBits) {1'b1}}});
  assign m_low_norm = m_low << m_lead;
  assign recip_u = (m_low == '0) ? '0 : {
    1'b0,
    ExpBits'(ExpBias - IndexBits - 1) - ExpBits'(m_lead),
    m_low_norm[ManBits-IndexBits-2:0],
    (IndexBits + 1)'(0)
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_valid_q <= 1'b0;
    end else begin
      round_valid_q <= scale_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scale_valid) begin
      round_q.side   <= scale_side;
      round_q.work   <= recip_u;
      round_q.k_sign <= scale_result[31];
      round_q.k_mag  <= IntBits'(t_int) + IntBits'(t_inc);
      if (scale_side.op == SfuRecip) begin
        round_q.side.index <= scale_side.hold[ManBits-1-:IndexBits];
      end
    end
  end

  // ==========================================================================
  // Round stage 2: -k as FP32, j and q, operands of the first FMA
  // ==========================================================================

  logic        [LzcBits-1:0] k_lead;
  logic        [IntBits-1:0] k_norm;
  gn_fp32_t                  k_neg;
  logic signed [  IntBits:0] k_int;

  logic                      ops_valid_q;
  side_t                     ops_side_q;
  operands_t                 ops_q;

  // k = 0 keeps the sign of t, so -k is -0 for t >= +0
  assign k_lead = lead_zeros({round_q.k_mag, {(64 - IntBits) {1'b1}}});
  assign k_norm = round_q.k_mag << k_lead;
  assign k_neg = (round_q.k_mag == '0) ? {~round_q.k_sign, 31'(0)} : {
    ~round_q.k_sign,
    ExpBits'(ExpBias + IntBits - 1) - ExpBits'(k_lead),
    k_norm[IntBits-2:0],
    (ManBits - IntBits + 1)'(0)
  };
  assign k_int = round_q.k_sign ? -$signed({1'b0, round_q.k_mag}) : $signed({1'b0, round_q.k_mag});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ops_valid_q <= 1'b0;
    end else begin
      ops_valid_q <= round_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (round_valid_q) begin
      ops_side_q <= round_q.side;
      if (round_q.side.op == SfuExp) begin
        ops_side_q.index <= k_int[IndexBits-1:0];
        ops_side_q.scale <= gn_exp_t'(k_int >>> IndexBits);
        ops_side_q.hold  <= k_neg;
        ops_q            <= '{a: k_neg, b: ExpLn2Hi, c: round_q.side.hold};
      end else begin
        ops_q <= '{
            a: RecipSlope[round_q.side.index],
            b: round_q.work,
            c: RecipBase[round_q.side.index]
        };
      end
    end
  end

  // ==========================================================================
  // FMA 1: r = fma(-k, E_LN2_HI, x) or y = fma(R1[j], u, R0[j])
  // ==========================================================================

  logic     fma1_valid;
  logic     fma1_unit_valid;
  gn_fp32_t fma1_result;
  side_t    fma1_side;

  gn_vec_fma u_fma1 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .valid_i (ops_valid_q),
      .a_i     (ops_q.a),
      .b_i     (ops_q.b),
      .c_i     (ops_q.c),
      .valid_o (fma1_unit_valid),
      .result_o(fma1_result)
  );

  gn_vec_delay #(
      .data_t(side_t),
      .Depth (FmaStages)
  ) u_fma1_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ops_valid_q),
      .data_i (ops_side_q),
      .valid_o(fma1_valid),
      .data_o (fma1_side)
  );

  // ==========================================================================
  // FMA 2: r = fma(-k, E_LN2_LO, r) or h = fma(-m, y, 1)
  // ==========================================================================

  logic     fma2_valid;
  logic     fma2_unit_valid;
  gn_fp32_t fma2_result;
  side_t    fma2_side;
  side_t    fma2_side_in;

  always_comb begin
    fma2_side_in      = fma1_side;
    fma2_side_in.hold = fma1_result;
  end

  gn_vec_fma u_fma2 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .valid_i (fma1_valid),
      .a_i     ((fma1_side.op == SfuExp) ? fma1_side.hold : {1'b1, fma1_side.hold[30:0]}),
      .b_i     ((fma1_side.op == SfuExp) ? ExpLn2Lo : fma1_result),
      .c_i     ((fma1_side.op == SfuExp) ? fma1_result : Fp32One),
      .valid_o (fma2_unit_valid),
      .result_o(fma2_result)
  );

  gn_vec_delay #(
      .data_t(side_t),
      .Depth (FmaStages)
  ) u_fma2_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(fma1_valid),
      .data_i (fma2_side_in),
      .valid_o(fma2_valid),
      .data_o (fma2_side)
  );

  // ==========================================================================
  // FMA 3: a = fma(r, E_C3, 0.5) or y = fma(y, h, y)
  // ==========================================================================

  logic     fma3_valid;
  logic     fma3_unit_valid;
  gn_fp32_t fma3_result;
  side_t    fma3_side;
  side_t    fma3_side_in;

  always_comb begin
    fma3_side_in      = fma2_side;
    fma3_side_in.hold = fma2_result;
  end

  gn_vec_fma u_fma3 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .valid_i (fma2_valid),
      .a_i     ((fma2_side.op == SfuExp) ? fma2_result : fma2_side.hold),
      .b_i     ((fma2_side.op == SfuExp) ? ExpC3 : fma2_result),
      .c_i     ((fma2_side.op == SfuExp) ? Fp32Half : fma2_side.hold),
      .valid_o (fma3_unit_valid),
      .result_o(fma3_result)
  );

  gn_vec_delay #(
      .data_t(side_t),
      .Depth (FmaStages)
  ) u_fma3_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(fma2_valid),
      .data_i (fma3_side_in),
      .valid_o(fma3_valid),
      .data_o (fma3_side)
  );

  // ==========================================================================
  // EXP tail: a = fma(a, r, 1), u = a (x) r, fma(T[j], u, T[j])
  // ==========================================================================

  // RECIP is complete after FMA 3 and rides in hold to the ldexp stage
  logic     fma4_valid;
  logic     fma4_unit_valid;
  gn_fp32_t fma4_result;
  side_t    fma4_side;
  side_t    fma4_side_in;

  always_comb begin
    fma4_side_in = fma3_side;
    if (fma3_side.op == SfuRecip) fma4_side_in.hold = fma3_result;
  end

  gn_vec_fma u_fma4 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .valid_i (fma3_valid && fma3_side.op == SfuExp),
      .a_i     (fma3_result),
      .b_i     (fma3_side.hold),
      .c_i     (Fp32One),
      .valid_o (fma4_unit_valid),
      .result_o(fma4_result)
  );

  gn_vec_delay #(
      .data_t(side_t),
      .Depth (FmaStages)
  ) u_fma4_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(fma3_valid),
      .data_i (fma4_side_in),
      .valid_o(fma4_valid),
      .data_o (fma4_side)
  );

  logic     poly_valid;
  logic     poly_unit_valid;
  gn_fp32_t poly_result;
  side_t    poly_side;
  side_t    poly_side_in;

  // T[j] is read here so that the table is off the path into the multiplier
  always_comb begin
    poly_side_in = fma4_side;
    if (fma4_side.op == SfuExp) poly_side_in.hold = Exp2Table[fma4_side.index];
  end

  gn_vec_fmul u_poly (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (1'b1),
      .valid_i  (fma4_valid && fma4_side.op == SfuExp),
      .a_i      (fma4_result),
      .b_i      (fma4_side.hold),
      .valid_o  (poly_unit_valid),
      .product_o(poly_result)
  );

  gn_vec_delay #(
      .data_t(side_t),
      .Depth (FmulStages)
  ) u_poly_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(fma4_valid),
      .data_i (poly_side_in),
      .valid_o(poly_valid),
      .data_o (poly_side)
  );

  logic     table_valid;
  logic     table_unit_valid;
  gn_fp32_t table_result;
  side_t    table_side;

  gn_vec_fma u_table (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .valid_i (poly_valid && poly_side.op == SfuExp),
      .a_i     (poly_side.hold),
      .b_i     (poly_result),
      .c_i     (poly_side.hold),
      .valid_o (table_unit_valid),
      .result_o(table_result)
  );

  gn_vec_delay #(
      .data_t(side_t),
      .Depth (FmaStages)
  ) u_table_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(poly_valid),
      .data_i (poly_side),
      .valid_o(table_valid),
      .data_o (table_side)
  );

  // ==========================================================================
  // Result: ldexp, or the special value
  // ==========================================================================

  logic     special;
  gn_fp32_t scale_value;
  gn_exp_t  scale_by;

  assign special = table_side.cls.nan || table_side.cls.infinite || table_side.cls.zero;

  always_comb begin
    scale_by = special ? '0 : table_side.scale;
    if (table_side.cls.nan) begin
      scale_value = Fp32CanonNan;
    end else if (table_side.cls.infinite) begin
      scale_value = {table_side.cls.sign, ExpAllOnes, ManBits'(0)};
    end else if (table_side.cls.zero) begin
      scale_value = {table_side.cls.sign, 31'(0)};
    end else if (table_side.op == SfuExp) begin
      scale_value = table_result;
    end else begin
      scale_value = {table_side.cls.sign, table_side.hold[30:0]};
    end
  end

  logic unused_bits;
  assign unused_bits = ^{x_norm[SigBits-1], t_int[SigBits-1:IntBits], m_low_norm[ManBits-IndexBits-1],
                         k_norm[IntBits-1], table_side.index};

  gn_vec_ldexp u_ldexp (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (table_valid),
      .value_i (scale_value),
      .scale_i (scale_by),
      .valid_o (valid_o),
      .result_o(y_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  sub_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sub_unit_valid == sub_valid);

  scale_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scale_unit_valid == (scale_valid && scale_side.op == SfuExp));

  fma_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fma1_unit_valid == fma1_valid && fma2_unit_valid == fma2_valid
      && fma3_unit_valid == fma3_valid);

  tail_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fma4_unit_valid == (fma4_valid && fma4_side.op == SfuExp)
      && poly_unit_valid == (poly_valid && poly_side.op == SfuExp)
      && table_unit_valid == (table_valid && table_side.op == SfuExp));

  // EXP k stays within the integer width for every argument in range
  round_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      round_valid_q && round_q.side.op == SfuExp
      && !(round_q.side.cls.nan || round_q.side.cls.infinite || round_q.side.cls.zero)
      |-> round_q.k_mag[IntBits-1-:2] == '0);

  // ldexp takes a normal value in [0.5, 4) from both functions
  result_normal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_valid && !special
      |-> scale_value[30:23] inside {[ExpBits'(ExpBias - 1) : ExpBits'(ExpBias + 1)]});

  latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##SfuStages valid_o);
`endif

endmodule
