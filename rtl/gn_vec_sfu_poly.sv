// ============================================================================
// gn_vec_sfu_poly.sv : segment quadratic, rounding and ldexp
// ============================================================================

module gn_vec_sfu_poly
  import gn_vec_pkg::*;
#(
    parameter int unsigned TBits    = 16,
    parameter int unsigned C0Bits   = 30,
    parameter int unsigned C1Bits   = 24,
    parameter int unsigned C2Bits   = 15,
    parameter int unsigned FracBits = 29
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      valid_i,
    input  logic         [C0Bits-1:0] c0_i,
    input  logic signed  [C1Bits-1:0] c1_i,
    input  logic         [C2Bits-1:0] c2_i,
    input  logic         [ TBits-1:0] t_i,
    input  gn_fp_class_t              cls_i,
    input  gn_exp_t                   scale_i,
    output logic                      valid_o,
    output gn_fp32_t                  y_o,
    output gn_wide_t                  wide_o
);

  localparam int unsigned ABits = C2Bits;
  localparam int unsigned BBits = ((C1Bits > ABits + 1) ? C1Bits : ABits + 1) + 1;
  localparam int unsigned FullBits = BBits + TBits + 1;
  localparam int unsigned StepBits = FullBits - TBits;
  localparam int unsigned YBits = FracBits + 1;
  localparam int unsigned DropBits = FracBits - ManBits;

  // cls holds the special result, if any, and scale the ldexp exponent
  typedef struct packed {
    gn_fp_class_t cls;
    gn_exp_t      scale;
  } side_t;

  // ==========================================================================
  // Stage valids
  // ==========================================================================

  logic [SfuPolyStages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[SfuPolyStages-2:0], valid_i};
    end
  end

  // ==========================================================================
  // a = floor(c2 t / 2^T)
  // ==========================================================================

  logic        [C2Bits+TBits-1:0] a_full;

  logic        [       ABits-1:0] a_q;
  logic signed [      C1Bits-1:0] a_c1_q;
  logic        [      C0Bits-1:0] a_c0_q;
  logic        [       TBits-1:0] a_t_q;

  assign a_full = (C2Bits + TBits)'(c2_i) * (C2Bits + TBits)'(t_i);

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      a_q    <= a_full[C2Bits+TBits-1:TBits];
      a_c1_q <= c1_i;
      a_c0_q <= c0_i;
      a_t_q  <= t_i;
    end
  end

  // ==========================================================================
  // b = c1 + a
  // ==========================================================================

  logic signed [ BBits-1:0] b_q;
  logic        [C0Bits-1:0] b_c0_q;
  logic        [ TBits-1:0] b_t_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      b_q    <= BBits'(a_c1_q) + BBits'($signed({1'b0, a_q}));
      b_c0_q <= a_c0_q;
      b_t_q  <= a_t_q;
    end
  end

  // ==========================================================================
  // floor(b t / 2^T), an arithmetic shift
  // ==========================================================================

  logic signed [FullBits-1:0] prod;

  logic signed [StepBits-1:0] step_q;
  logic        [  C0Bits-1:0] step_c0_q;

  assign prod = FullBits'(b_q) * FullBits'($signed({1'b0, b_t_q}));

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      step_q    <= prod[FullBits-1:TBits];
      step_c0_q <= b_c0_q;
    end
  end

  // ==========================================================================
  // y = c0 + step
  // ==========================================================================

  logic signed [  YBits:0] y_sum;

  logic        [YBits-1:0] y_q;

  assign y_sum = $signed({1'b0, step_c0_q}) + (YBits + 1)'(step_q);

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) y_q <= y_sum[YBits-1:0];
  end

  // ==========================================================================
  // fix(y): normalize by one place and round to 24 bits
  // ==========================================================================

  // y x 2^-FracBits lies in [0.5, 2), so the leading one is bit FracBits or
  // the one below it.
  logic                       y_top;
  logic [          YBits-1:0] y_norm;
  logic [        SigBits-1:0] y_sig;
  logic                       y_guard;
  logic                       y_sticky;
  logic                       y_round_up;
  logic [ExpBits+ManBits-1:0] y_packed;

  logic [ExpBits+ManBits-1:0] value_q;

  assign y_top = y_q[FracBits];
  assign y_norm = y_top ? y_q : {y_q[YBits-2:0], 1'b0};
  assign y_sig = y_norm[FracBits-:SigBits];
  assign y_guard = y_norm[DropBits-1];
  assign y_sticky = y_norm[DropBits-2:0] != '0;
  assign y_round_up = y_guard && (y_sticky || y_sig[0]);

  // a carry out of the fraction moves into the exponent
  assign y_packed = {ExpBits'(ExpBias - 1) + ExpBits'(y_top), y_sig[ManBits-1:0]}
      + (ExpBits + ManBits)'(y_round_up);

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) value_q <= y_packed;
  end

  // ==========================================================================
  // ldexp, or the special value
  // ==========================================================================

  logic     side_valid;
  side_t    side;
  logic     special;
  gn_fp32_t result;

  gn_vec_delay #(
      .data_t(side_t),
      .Depth (SfuPolyStages)
  ) u_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .data_i ('{cls: cls_i, scale: scale_i}),
      .valid_o(side_valid),
      .data_o (side)
  );

  assign special = side.cls.nan || side.cls.infinite || side.cls.zero;

  always_comb begin
    if (side.cls.nan) begin
      result = Fp32CanonNan;
    end else if (side.cls.infinite) begin
      result = {side.cls.sign, ExpAllOnes, ManBits'(0)};
    end else if (side.cls.zero) begin
      result = {side.cls.sign, 31'(0)};
    end else begin
      result = {side.cls.sign, value_q};
    end
  end

  gn_vec_ldexp u_ldexp (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (side_valid),
      .value_i (result),
      .scale_i (special ? '0 : side.scale),
      .valid_o (valid_o),
      .result_o(y_o)
  );

  // ==========================================================================
  // Wide result: the scale joins the exponent instead of ldexp
  // ==========================================================================

  gn_exp_t  wide_exp;
  gn_wide_t wide_q;

  assign wide_exp = gn_exp_t'(value_q[ExpBits+ManBits-1:ManBits]) - gn_exp_t'(ExpBias) + side.scale;

  always_ff @(posedge clk_i) begin
    if (side_valid) begin
      wide_q.cls      <= side.cls;
      wide_q.exponent <= special ? '0 : gn_wide_exp_t'(wide_exp);
      wide_q.fraction <= special ? '0 : value_q[ManBits-1:0];
    end
  end

  assign wide_o = wide_q;

  logic unused_bits;
  assign unused_bits = ^{a_full[TBits-1:0], prod[TBits-1:0], y_sig[SigBits-1]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  side_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) side_valid == valid_q[SfuPolyStages-1]);

  // every table keeps y within [2^(FracBits-1), 2^(FracBits+1))
  y_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[3] |-> y_q[YBits-1-:2] != 2'b00);

  sum_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[2] |-> !y_sum[YBits]);

  wide_exp_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      side_valid && !special |-> wide_exp >= gn_exp_t'(WideExpMin) && wide_exp <= gn_exp_t'(WideExpMax));
`endif

endmodule
