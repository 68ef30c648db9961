// ============================================================================
// gn_vec_sfu.sv : lane special-function unit, EXP, EXPW and RECIP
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
    output gn_fp32_t   y_o,
    output gn_wide_t   wide_o
);

  localparam int unsigned FracBits = 23;
  localparam int unsigned TBits = ExpTBits;
  localparam int unsigned IndexBits = FracBits - TBits;
  localparam int unsigned Log2eBits = 32;
  localparam int unsigned MulBits = SigBits + Log2eBits;
  localparam int unsigned TotalBits = MulBits - SigBits;
  localparam int unsigned KeptBits = TotalBits + 1;
  localparam int unsigned ShiftBits = 6;

  // shift of the kept product bits that gives T with 23 fraction bits
  localparam int unsigned ShiftBase = 158 - (MulBits - KeptBits);

  // |x| above 128, and |x| of 288 or more for the lower clamp of EXPW
  localparam logic [Fp32Bits-2:0] ExpLimit = 31'h4300_0000;
  localparam logic [Fp32Bits-2:0] ExpwLimit = 31'h438F_FFFF;

  if (ExpFracBits != RecipFracBits || ExpTBits != RecipTBits) begin : g_format_check
    $error("EXP and RECIP share one fixed-point format");
  end

  // ==========================================================================
  // Side band
  // ==========================================================================

  // cls holds the special result, if any, and scale the ldexp exponent.
  // EXPW runs as EXP from the decompose stage on.
  typedef struct packed {
    gn_sfu_op_e   op;
    logic         wide;
    gn_fp_class_t cls;
    gn_exp_t      scale;
  } side_t;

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
      .b_i    ((op_i != SfuRecip) ? {~b_i[31], b_i[30:0]} : Fp32NegZero),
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
  // Decompose: |x| log2(e) for EXP, the normalized fraction for RECIP
  // ==========================================================================

  gn_fp_kind_t                 x_kind;
  logic                        x_beyond;
  logic        [  SigBits-1:0] x_sig;
  logic        [  MulBits-1:0] x_prod;
  logic        [  ExpBits-1:0] x_field;
  logic        [  LzcBits-1:0] x_lead;
  logic        [  SigBits-1:0] x_norm;
  gn_exp_t                     x_exp;
  side_t                       classify;

  logic                        dec_valid_q;
  side_t                       dec_side_q;
  logic                        dec_sign_q;
  logic        [ KeptBits-1:0] dec_prod_q;
  logic        [ShiftBits-1:0] dec_shift_q;
  logic        [ FracBits-1:0] dec_frac_q;

  assign x_kind = fp32_kind(sub_result[30:0]);
  assign x_beyond = sub_result[30:0] > ((sub_op == SfuExpw && sub_result[31]) ? ExpwLimit : ExpLimit);
  assign x_sig = fp32_significand(sub_result[30:0]);
  assign x_field = fp32_exponent(sub_result[30:23]);
  assign x_prod = MulBits'(x_sig) * MulBits'(ExpLog2e);

  // |x| = m 2^e with subnormals normalized
  assign x_lead = lead_zeros({x_sig, {(64 - SigBits) {1'b1}}});
  assign x_norm = x_sig << x_lead;
  assign x_exp = gn_exp_t'(x_field) - gn_exp_t'(ExpBias) - gn_exp_t'(x_lead);

  always_comb begin
    classify = '0;
    classify.op = (sub_op == SfuRecip) ? SfuRecip : SfuExp;
    classify.wide = sub_op == SfuExpw;
    if (sub_op != SfuRecip) begin
      classify.cls.nan = x_kind.nan;
      classify.cls.infinite = !x_kind.nan && x_beyond && !sub_result[31];
      classify.cls.zero = !x_kind.nan && x_beyond && sub_result[31];
    end else begin
      classify.cls.sign = sub_result[31];
      classify.cls.nan = x_kind.nan;
      classify.cls.infinite = x_kind.zero;
      classify.cls.zero = x_kind.infinite;
      classify.scale = -x_exp;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
    end else begin
      dec_valid_q <= sub_valid;
    end
  end

  // T = floor(sig E_LOG2E / 2^(158 - k)) keeps the top KeptBits of the
  // product, shifted by up to KeptBits places. EXPW from -288 to -256 has
  // the field 135 and no shift. A field below 102 leaves nothing.
  always_ff @(posedge clk_i) begin
    if (sub_valid) begin
      dec_side_q <= classify;
      dec_sign_q <= sub_result[31];
      dec_prod_q <= x_prod[MulBits-1-:KeptBits];
      dec_shift_q <= (x_field < ExpBits'(ShiftBase - KeptBits)) ? ShiftBits'(KeptBits) :
          ShiftBits'(ExpBits'(ShiftBase) - x_field);
      dec_frac_q <= x_norm[FracBits-1:0];
    end
  end

  // ==========================================================================
  // Reduce: T, then n, j and t
  // ==========================================================================

  logic        [ KeptBits-1:0] total_shifted;
  logic        [TotalBits-1:0] total_mag;
  logic signed [  TotalBits:0] total;
  logic        [ FracBits-1:0] fraction;

  logic                        red_valid_q;
  side_t                       red_side_q;
  logic        [IndexBits-1:0] red_index_q;
  logic        [    TBits-1:0] red_t_q;

  assign total_shifted = dec_prod_q >> dec_shift_q;
  assign total_mag = total_shifted[TotalBits-1:0];
  assign total = dec_sign_q ? -$signed({1'b0, total_mag}) : $signed({1'b0, total_mag});
  assign fraction = (dec_side_q.op == SfuExp) ? total[FracBits-1:0] : dec_frac_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      red_valid_q <= 1'b0;
    end else begin
      red_valid_q <= dec_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_valid_q) begin
      red_side_q <= dec_side_q;
      if (dec_side_q.op == SfuExp) red_side_q.scale <= gn_exp_t'(total >>> FracBits);
      red_index_q <= fraction[FracBits-1-:IndexBits];
      red_t_q     <= fraction[TBits-1:0];
    end
  end

  // ==========================================================================
  // Table read
  // ==========================================================================

  logic                        tab_valid_q;
  side_t                       tab_side_q;
  logic        [SfuC0Bits-1:0] tab_c0_q;
  logic signed [SfuC1Bits-1:0] tab_c1_q;
  logic        [SfuC2Bits-1:0] tab_c2_q;
  logic        [    TBits-1:0] tab_t_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tab_valid_q <= 1'b0;
    end else begin
      tab_valid_q <= red_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (red_valid_q) begin
      tab_side_q <= red_side_q;
      tab_t_q    <= red_t_q;
      if (red_side_q.op == SfuExp) begin
        tab_c0_q <= ExpC0[red_index_q];
        tab_c1_q <= ExpC1[red_index_q];
        tab_c2_q <= ExpC2[red_index_q];
      end else begin
        tab_c0_q <= RecipC0[red_index_q];
        tab_c1_q <= RecipC1[red_index_q];
        tab_c2_q <= RecipC2[red_index_q];
      end
    end
  end

  // ==========================================================================
  // Quadratic, fix and ldexp
  // ==========================================================================

  gn_vec_sfu_poly #(
      .TBits   (TBits),
      .C0Bits  (SfuC0Bits),
      .C1Bits  (SfuC1Bits),
      .C2Bits  (SfuC2Bits),
      .FracBits(ExpFracBits)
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
      .wide_o (wide_o)
  );

  logic unused_bits;
  assign unused_bits = ^{
    x_norm[SigBits-1],
    x_prod[MulBits-KeptBits-1:0],
    total_shifted[TotalBits],
    total[TotalBits],
    tab_side_q.op,
    tab_side_q.wide
  };

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  sub_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sub_unit_valid == sub_valid);

  // |x| up to 128 gives |T| below 2^31, and EXPW uses all 32 bits
  total_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_valid_q && dec_side_q.op == SfuExp && !dec_side_q.wide
      && !(dec_side_q.cls.nan || dec_side_q.cls.infinite || dec_side_q.cls.zero)
      |-> !total_mag[TotalBits-1]);

  // |x| below 288 gives |T| below 2^32
  total_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_valid_q && dec_side_q.op == SfuExp
      && !(dec_side_q.cls.nan || dec_side_q.cls.infinite || dec_side_q.cls.zero)
      |-> !total_shifted[TotalBits]);

  // EXPW above its clamp has n of -416 or more
  expw_scale_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      red_valid_q && red_side_q.wide && !(red_side_q.cls.nan || red_side_q.cls.zero)
      |-> red_side_q.scale >= gn_exp_t'(-416));

  op_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> op_i inside {SfuExp, SfuRecip, SfuExpw});

  latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##SfuLatency valid_o);
`endif

endmodule
