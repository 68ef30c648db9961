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
  localparam int unsigned TBits = SigBits + 1;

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
  gn_vec_fadd u_sub (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .a_i    (a_i),
      .b_i    ((op_i == SfuExp) ? {~b_i[31], b_i[30:0]} : Fp32NegZero),
      .valid_o(sub_unit_valid),
      .sum_o  (sub_result)
  );

  gn_vec_delay #(
      .data_t(gn_sfu_op_e),
      .Depth (FaddStages)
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
  // Scale stage 1: x E_SCALE, exact
  // ==========================================================================

  // EXP arguments that reach the result are normal or zero, so the product
  // has its leading bit at 47 or 46. A subnormal x gives |t| far below 0.5
  // and k = 0 whatever the alignment.
  localparam logic [SigBits-1:0] ScaleSig = {1'b1, ExpScale[ManBits-1:0]};
  localparam gn_exp_t ScaleExp = gn_exp_t'(ExpScale[30:23]);

  logic    [ SigBits-1:0] x_sig;
  gn_exp_t                x_exp_field;

  logic                   prod_valid_q;
  side_t                  prod_side_q;
  logic                   prod_sign_q;
  logic    [ProdBits-1:0] prod_q;
  gn_exp_t                prod_exp_q;

  assign x_sig = fp32_significand(sub_result[30:0]);
  assign x_exp_field = gn_exp_t'(fp32_exponent(sub_result[30:23]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= sub_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sub_valid) begin
      prod_side_q <= classify;
      prod_sign_q <= sub_result[31];
      prod_q      <= ProdBits'(x_sig) * ProdBits'(ScaleSig);
      prod_exp_q  <= x_exp_field + ScaleExp - gn_exp_t'(ExpBias - 1);
    end
  end

  // ==========================================================================
  // Scale stage 2: t = x (x) E_SCALE, RECIP u
  // ==========================================================================

  logic                             t_high;
  logic     [          SigBits-1:0] t_trunc;
  logic                             t_round_up;
  logic     [            SigBits:0] t_rounded;

  logic     [ManBits-IndexBits-1:0] m_low;
  logic     [          LzcBits-1:0] m_lead;
  logic     [ManBits-IndexBits-1:0] m_low_norm;
  gn_fp32_t                         recip_u;

  logic                             t_valid_q;
  side_t                            t_side_q;
  gn_fp32_t                         t_work_q;
  logic                             t_sign_q;
  logic     [          SigBits-1:0] t_sig_q;
  gn_exp_t                          t_exp_q;

  assign t_high = prod_q[ProdBits-1];
  assign t_trunc = t_high ? prod_q[ProdBits-1-:SigBits] : prod_q[ProdBits-2-:SigBits];
  assign t_round_up = t_high ?
      prod_q[SigBits-1] && (prod_q[SigBits-2:0] != '0 || t_trunc[0]) :
      prod_q[SigBits-2] && (prod_q[SigBits-3:0] != '0 || t_trunc[0]);
  assign t_rounded = {1'b0, t_trunc} + (SigBits + 1)'(t_round_up);

  // RECIP: j is the top six fraction bits of m, u the rest, exact
  assign m_low = prod_side_q.hold[ManBits-IndexBits-1:0];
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
      t_valid_q <= 1'b0;
    end else begin
      t_valid_q <= prod_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prod_valid_q) begin
      t_side_q <= prod_side_q;
      if (prod_side_q.op == SfuRecip) t_side_q.index <= prod_side_q.hold[ManBits-1-:IndexBits];
      t_work_q <= recip_u;
      t_sign_q <= prod_sign_q;
      t_sig_q  <= t_rounded[SigBits] ? t_rounded[SigBits:1] : t_rounded[SigBits-1:0];
      t_exp_q  <= prod_exp_q - gn_exp_t'(!t_high) + gn_exp_t'(t_rounded[SigBits]);
    end
  end

  // ==========================================================================
  // Scale stage 3: k = rint(t), -k and the first FMA operands
  // ==========================================================================

  // t_exp_q is the biased exponent of t, so t has ExpBias + ManBits - t_exp_q
  // fraction bits. Only |t| below 2^14 reaches the result, larger values are
  // out of range and overridden.
  gn_exp_t                 frac_full;
  logic      [        4:0] frac_bits;
  logic      [  TBits-1:0] low_mask;
  logic      [  TBits-1:0] guard_mask;
  logic                    k_guard;
  logic                    k_sticky;
  logic                    k_lsb;
  logic                    k_inc;
  logic      [  TBits-1:0] k_rounded;
  logic      [SigBits-1:0] t_int;
  gn_fp32_t                k_neg;

  logic                    ops_valid_q;
  side_t                   ops_side_q;
  operands_t               ops_q;
  logic                    ops_k_sign_q;
  logic      [IntBits-1:0] ops_k_mag_q;

  assign frac_full = gn_exp_t'(ExpBias + ManBits) - t_exp_q;
  assign frac_bits = (frac_full < 0) ? '0 :
      (frac_full > gn_exp_t'(TBits)) ? 5'(TBits) : 5'(frac_full);
  assign low_mask = ~({TBits{1'b1}} << frac_bits);
  assign guard_mask = low_mask ^ (low_mask >> 1);
  assign k_guard = ({1'b0, t_sig_q} & guard_mask) != '0;
  assign k_sticky = ({1'b0, t_sig_q} & (low_mask >> 1)) != '0;
  assign k_lsb = ({1'b0, t_sig_q} & (guard_mask << 1)) != '0;
  assign k_inc = k_guard && (k_sticky || k_lsb);

  // k rounded in place gives -k as FP32 without a normalizing shift
  assign k_rounded = ({1'b0, t_sig_q} & ~low_mask) + (TBits'(k_inc) << frac_bits);
  assign t_int = t_sig_q >> frac_bits;
  assign k_neg = (k_rounded == '0) ? {~t_sign_q, 31'(0)} :
      k_rounded[TBits-1] ? {~t_sign_q, t_exp_q[ExpBits-1:0] + 8'd1, k_rounded[TBits-2:1]} :
      {~t_sign_q, t_exp_q[ExpBits-1:0], k_rounded[ManBits-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ops_valid_q <= 1'b0;
    end else begin
      ops_valid_q <= t_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t_valid_q) begin
      ops_side_q   <= t_side_q;
      ops_k_sign_q <= t_sign_q;
      ops_k_mag_q  <= IntBits'(t_int) + IntBits'(k_inc);
      if (t_side_q.op == SfuExp) begin
        ops_side_q.hold <= k_neg;
        ops_q           <= '{a: k_neg, b: ExpLn2Hi, c: t_side_q.hold};
      end else begin
        ops_q <= '{a: RecipSlope[t_side_q.index], b: t_work_q, c: RecipBase[t_side_q.index]};
      end
    end
  end

  // EXP: j = k mod 64 and q = (k - j) / 64 ride beside the first FMA
  logic signed [IntBits:0] k_int;
  side_t                   fma1_side_in;

  assign k_int = ops_k_sign_q ? -$signed({1'b0, ops_k_mag_q}) : $signed({1'b0, ops_k_mag_q});

  always_comb begin
    fma1_side_in = ops_side_q;
    if (ops_side_q.op == SfuExp) begin
      fma1_side_in.index = k_int[IndexBits-1:0];
      fma1_side_in.scale = gn_exp_t'(k_int >>> IndexBits);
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
      .data_i (fma1_side_in),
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
  assign unused_bits = ^{
    x_norm[SigBits-1], t_int[SigBits-1:IntBits], m_low_norm[ManBits-IndexBits-1], table_side.index
  };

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
  k_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t_valid_q && t_side_q.op == SfuExp
      && !(t_side_q.cls.nan || t_side_q.cls.infinite || t_side_q.cls.zero)
      |-> t_int[SigBits-1:IntBits-2] == '0);

  // ldexp takes a normal value in [0.5, 4) from both functions
  result_normal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_valid && !special
      |-> scale_value[30:23] inside {[ExpBits'(ExpBias - 1) : ExpBits'(ExpBias + 1)]});

  latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##SfuStages valid_o);
`endif

endmodule
