// ============================================================================
// gn_vec_wmul.sv : FP32 by wide product, rounded to 24 bits
// ============================================================================

module gn_vec_wmul
  import gn_vec_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         en_i,
    input  logic         valid_i,
    input  gn_fp32_t     a_i,
    input  gn_wide_t     b_i,
    output logic         valid_o,
    output gn_wide_t     product_o,
    output gn_vec_side_t side_o
);

  localparam int unsigned GuardBit = ProdBits - SigBits - 1;
  localparam int unsigned HalfBits = SigBits / 2;

  // ==========================================================================
  // Stage valids
  // ==========================================================================

  logic [WmulStages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (en_i) begin
      valid_q <= {valid_q[WmulStages-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[WmulStages-1];

  // ==========================================================================
  // Stage 1: significand product
  // ==========================================================================

  gn_fp_kind_t                         a_kind;
  gn_fp_kind_t                         b_kind;
  gn_fp_class_t                        in_class;
  logic         [         SigBits-1:0] a_sig;
  logic         [         SigBits-1:0] b_sig;
  gn_exp_t                             a_exp;
  gn_exp_t                             b_exp;

  logic         [         LzcBits-1:0] a_zeros;

  gn_fp_class_t                        mul_class_q;
  logic         [SigBits+HalfBits-1:0] mul_low_q;
  logic         [SigBits+HalfBits-1:0] mul_high_q;
  logic         [         LzcBits-1:0] mul_zeros_q;
  gn_exp_t                             mul_exp_q;

  assign a_kind = fp32_kind(a_i[30:0]);
  assign b_kind = '{nan: b_i.cls.nan, infinite : b_i.cls.infinite, zero: b_i.cls.zero};
  assign a_sig = fp32_significand(a_i[30:0]);
  assign b_sig = {1'b1, b_i.fraction};
  assign a_exp = gn_exp_t'(fp32_exponent(a_i[30:23])) - gn_exp_t'(ExpBias);
  assign b_exp = gn_exp_t'(b_i.exponent);

  assign in_class.sign = a_i[31] ^ b_i.cls.sign;
  assign in_class.nan = a_kind.nan || b_kind.nan || (a_kind.infinite && b_kind.zero)
      || (a_kind.zero && b_kind.infinite);
  assign in_class.infinite = a_kind.infinite || b_kind.infinite;
  assign in_class.zero = a_kind.zero || b_kind.zero;

  // The product is formed as two halves of b, which the next stage adds,
  // because one 24 by 24-bit multiplier does not fit the input budget. The
  // b significand is normalized, so the product has the leading zeros of a
  // or one more, and those of a are counted here.
  assign a_zeros = significand_lead_zeros(a_sig);

  // mul_exp_q is the unbiased exponent of product bit 47 after the shift by a_zeros
  always_ff @(posedge clk_i) begin
    if (en_i && valid_i) begin
      mul_class_q <= in_class;
      mul_low_q   <= a_sig * b_sig[HalfBits-1:0];
      mul_high_q  <= a_sig * b_sig[SigBits-1:HalfBits];
      mul_zeros_q <= a_zeros;
      mul_exp_q   <= a_exp + b_exp + gn_exp_t'(1) - gn_exp_t'(a_zeros);
    end
  end

  // ==========================================================================
  // Stage 2: normalize
  // ==========================================================================

  // A subnormal FP32 operand leaves up to 23 leading zeros
  logic         [ProdBits-1:0] mul_prod;
  logic         [ProdBits-1:0] moved;
  logic                        low_top;

  gn_fp_class_t                norm_class_q;
  logic         [ProdBits-1:0] norm_prod_q;
  gn_exp_t                     norm_exp_q;

  assign mul_prod = ProdBits'(mul_low_q) + (ProdBits'(mul_high_q) << HalfBits);
  assign moved    = mul_prod << mul_zeros_q;
  assign low_top  = !moved[ProdBits-1];

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[0]) begin
      norm_class_q <= mul_class_q;
      norm_prod_q  <= moved << low_top;
      norm_exp_q   <= mul_exp_q - gn_exp_t'(low_top);
    end
  end

  // ==========================================================================
  // Stage 3: round to 24 bits, never denormalized
  // ==========================================================================

  logic                       round_up;
  logic         [  SigBits:0] rounded;
  gn_vec_side_t               side;

  gn_fp_class_t               round_class_q;
  gn_vec_side_t               round_side_q;
  logic         [ManBits-1:0] round_frac_q;
  gn_exp_t                    round_exp_q;

  assign round_up = norm_prod_q[GuardBit]
      && (norm_prod_q[GuardBit-1:0] != '0 || norm_prod_q[GuardBit+1]);
  assign rounded = {1'b0, norm_prod_q[ProdBits-1-:SigBits]} + (SigBits + 1)'(round_up);

  always_comb begin
    if (norm_class_q.nan || norm_class_q.infinite || norm_class_q.zero
        || norm_prod_q[GuardBit:0] == '0) begin
      side = SideExact;
    end else begin
      side = round_up ? SideBelow : SideAbove;
    end
  end

  // a carry out leaves the fraction zero
  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[1]) begin
      round_class_q <= norm_class_q;
      round_side_q  <= side;
      round_frac_q  <= rounded[ManBits-1:0];
      round_exp_q   <= norm_exp_q + gn_exp_t'(rounded[SigBits]);
    end
  end

  // ==========================================================================
  // Stage 4: special values
  // ==========================================================================

  gn_wide_t     result;
  gn_wide_t     product_q;
  gn_vec_side_t side_q;

  always_comb begin
    result = '{cls: '0, exponent: gn_wide_exp_t'(round_exp_q), fraction: round_frac_q};
    if (round_class_q.nan) begin
      result = '0;
      result.cls.nan = 1'b1;
    end else if (round_class_q.infinite) begin
      result = '0;
      result.cls.infinite = 1'b1;
    end else if (round_class_q.zero) begin
      result = '0;
      result.cls.zero = 1'b1;
    end
    result.cls.sign = round_class_q.sign && !round_class_q.nan;
  end

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[2]) begin
      product_q <= result;
      side_q    <= round_side_q;
    end
  end

  assign product_o = product_q;
  assign side_o    = side_q;

  logic unused_bits;
  assign unused_bits = rounded[ManBits];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  normalized_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[1] && !norm_class_q.zero |-> norm_prod_q[ProdBits-1]);

  wide_operand_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> $onehot0(
      {b_i.cls.nan, b_i.cls.infinite, b_i.cls.zero}
  ));

  exponent_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[2] && !(round_class_q.nan || round_class_q.infinite || round_class_q.zero)
      |-> round_exp_q >= gn_exp_t'(WideExpMin) && round_exp_q <= gn_exp_t'(WideExpMax));

  one_class_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> $onehot0(
      {product_o.cls.nan, product_o.cls.infinite, product_o.cls.zero}
  ));
`endif

endmodule
