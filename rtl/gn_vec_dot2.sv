// ============================================================================
// gn_vec_dot2.sv : exact difference of two products, rounded once
// ============================================================================

module gn_vec_dot2
  import gn_vec_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         en_i,
    input  logic         valid_i,
    input  gn_fp32_t     a_i,
    input  gn_fp32_t     b_i,
    input  gn_fp32_t     c_i,
    input  gn_fp32_t     d_i,
    output logic         valid_o,
    output gn_wide_t     result_o,
    output gn_vec_side_t side_o
);

  localparam int unsigned Stages = FmulStages + FmaStages;

  // Sum layout: carry at the top, the 48-bit significand, two guard bits and
  // a sticky bit at the bottom.
  localparam int unsigned SumBits = ProdBits + 4;
  localparam int unsigned AlignBits = 2 * SumBits;
  localparam int unsigned GuardBit = SumBits - SigBits - 1;

  // range of a finite nonzero result
  localparam int DotExpMin = 2 * (Fp32ExpMin - int'(ManBits));
  localparam int DotExpMax = 2 * (int'(ExpBias) + 1);

  // ==========================================================================
  // Stage valids
  // ==========================================================================

  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (en_i) begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Stages-1];

  // ==========================================================================
  // Special results
  // ==========================================================================

  // The left term is a x b and the right term -(c x d). Specials are decided
  // at the input and replace the datapath result in the last stage.
  typedef struct packed {
    logic nan;
    logic infinite;
    logic inf_sign;
    logic zero_sign;
  } special_t;

  typedef struct packed {
    logic left_sign;
    logic left_zero;
    logic right_sign;
    logic right_zero;
  } terms_t;

  gn_fp_kind_t a_kind;
  gn_fp_kind_t b_kind;
  gn_fp_kind_t c_kind;
  gn_fp_kind_t d_kind;
  logic        left_inf;
  logic        right_inf;
  terms_t      in_terms;
  special_t    in_special;

  assign a_kind = fp32_kind(a_i[30:0]);
  assign b_kind = fp32_kind(b_i[30:0]);
  assign c_kind = fp32_kind(c_i[30:0]);
  assign d_kind = fp32_kind(d_i[30:0]);

  assign in_terms.left_sign = a_i[31] ^ b_i[31];
  assign in_terms.right_sign = !(c_i[31] ^ d_i[31]);
  assign in_terms.left_zero = a_kind.zero || b_kind.zero;
  assign in_terms.right_zero = c_kind.zero || d_kind.zero;

  assign left_inf = (a_kind.infinite || b_kind.infinite) && !in_terms.left_zero;
  assign right_inf = (c_kind.infinite || d_kind.infinite) && !in_terms.right_zero;

  assign in_special.nan = a_kind.nan || b_kind.nan || c_kind.nan || d_kind.nan
      || ((a_kind.infinite || b_kind.infinite) && in_terms.left_zero)
      || ((c_kind.infinite || d_kind.infinite) && in_terms.right_zero)
      || (left_inf && right_inf && in_terms.left_sign != in_terms.right_sign);
  assign in_special.infinite = left_inf || right_inf;
  assign in_special.inf_sign = left_inf ? in_terms.left_sign : in_terms.right_sign;
  assign in_special.zero_sign = in_terms.left_sign && in_terms.right_sign;

  // ==========================================================================
  // Stage 1: operands
  // ==========================================================================

  special_t               cap_special_q;
  terms_t                 cap_terms_q;
  logic     [SigBits-1:0] cap_a_q;
  logic     [SigBits-1:0] cap_b_q;
  logic     [SigBits-1:0] cap_c_q;
  logic     [SigBits-1:0] cap_d_q;
  gn_exp_t                cap_left_exp_q;
  gn_exp_t                cap_right_exp_q;

  gn_exp_t                a_exp;
  gn_exp_t                b_exp;
  gn_exp_t                c_exp;
  gn_exp_t                d_exp;

  assign a_exp = gn_exp_t'(fp32_exponent(a_i[30:23]));
  assign b_exp = gn_exp_t'(fp32_exponent(b_i[30:23]));
  assign c_exp = gn_exp_t'(fp32_exponent(c_i[30:23]));
  assign d_exp = gn_exp_t'(fp32_exponent(d_i[30:23]));

  // unbiased exponent of bit 47 of each product
  always_ff @(posedge clk_i) begin
    if (en_i && valid_i) begin
      cap_special_q   <= in_special;
      cap_terms_q     <= in_terms;
      cap_a_q         <= fp32_significand(a_i[30:0]);
      cap_b_q         <= fp32_significand(b_i[30:0]);
      cap_c_q         <= fp32_significand(c_i[30:0]);
      cap_d_q         <= fp32_significand(d_i[30:0]);
      cap_left_exp_q  <= a_exp + b_exp - gn_exp_t'(2 * ExpBias - 1);
      cap_right_exp_q <= c_exp + d_exp - gn_exp_t'(2 * ExpBias - 1);
    end
  end

  // ==========================================================================
  // Stage 2: significand products
  // ==========================================================================

  special_t                mul_special_q;
  terms_t                  mul_terms_q;
  logic     [ProdBits-1:0] mul_left_q;
  logic     [ProdBits-1:0] mul_right_q;
  gn_exp_t                 mul_left_exp_q;
  gn_exp_t                 mul_right_exp_q;

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[0]) begin
      mul_special_q   <= cap_special_q;
      mul_terms_q     <= cap_terms_q;
      mul_left_q      <= ProdBits'(cap_a_q) * ProdBits'(cap_b_q);
      mul_right_q     <= ProdBits'(cap_c_q) * ProdBits'(cap_d_q);
      mul_left_exp_q  <= cap_left_exp_q;
      mul_right_exp_q <= cap_right_exp_q;
    end
  end

  // ==========================================================================
  // Stage 3: normalize products
  // ==========================================================================

  // A product of a subnormal operand has leading zeros, which must go before
  // the products are ordered by exponent, or the smaller product can be the
  // one that is aligned into the sticky bit.
  typedef struct packed {
    logic [ProdBits-1:0] significand;
    logic [5:0]          shift;
  } normal_t;

  // leading zeros removed by halves, for a nonzero product
  function automatic normal_t normalize_product(input logic [ProdBits-1:0] value);
    normal_t result;
    result.significand = value;
    result.shift = '0;
    if (result.significand[ProdBits-1-:32] == '0) begin
      result.shift[5] = 1'b1;
      result.significand = result.significand << 32;
    end
    if (result.significand[ProdBits-1-:16] == '0) begin
      result.shift[4] = 1'b1;
      result.significand = result.significand << 16;
    end
    if (result.significand[ProdBits-1-:8] == '0) begin
      result.shift[3] = 1'b1;
      result.significand = result.significand << 8;
    end
    if (result.significand[ProdBits-1-:4] == '0) begin
      result.shift[2] = 1'b1;
      result.significand = result.significand << 4;
    end
    if (result.significand[ProdBits-1-:2] == '0) begin
      result.shift[1] = 1'b1;
      result.significand = result.significand << 2;
    end
    if (!result.significand[ProdBits-1]) begin
      result.shift[0] = 1'b1;
      result.significand = result.significand << 1;
    end
    return result;
  endfunction

  normal_t                 left_normal;
  normal_t                 right_normal;

  special_t                norm_special_q;
  terms_t                  norm_terms_q;
  logic     [ProdBits-1:0] norm_left_q;
  logic     [ProdBits-1:0] norm_right_q;
  gn_exp_t                 norm_left_exp_q;
  gn_exp_t                 norm_right_exp_q;

  assign left_normal  = normalize_product(mul_left_q);
  assign right_normal = normalize_product(mul_right_q);

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[1]) begin
      norm_special_q   <= mul_special_q;
      norm_terms_q     <= mul_terms_q;
      norm_left_q      <= left_normal.significand;
      norm_right_q     <= right_normal.significand;
      norm_left_exp_q  <= mul_left_exp_q - gn_exp_t'(left_normal.shift);
      norm_right_exp_q <= mul_right_exp_q - gn_exp_t'(right_normal.shift);
    end
  end

  // ==========================================================================
  // Stage 4: order by exponent
  // ==========================================================================

  // A zero product always counts as the smaller one. For equal exponents the
  // difference can come out negative, and stage 6 then negates it.
  logic                    left_big;
  logic                    small_zero;
  gn_exp_t                 exp_diff;

  special_t                swap_special_q;
  logic                    swap_subtract_q;
  logic                    swap_big_sign_q;
  logic     [ProdBits-1:0] swap_big_q;
  logic     [ProdBits-1:0] swap_small_q;
  logic     [         5:0] swap_shift_q;
  gn_exp_t                 swap_exp_q;

  assign left_big = norm_terms_q.right_zero
      || (!norm_terms_q.left_zero && norm_left_exp_q >= norm_right_exp_q);
  assign small_zero = left_big ? norm_terms_q.right_zero : norm_terms_q.left_zero;
  assign exp_diff = left_big ? norm_left_exp_q - norm_right_exp_q
      : norm_right_exp_q - norm_left_exp_q;

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[2]) begin
      swap_special_q  <= norm_special_q;
      swap_subtract_q <= norm_terms_q.left_sign != norm_terms_q.right_sign;
      swap_big_sign_q <= left_big ? norm_terms_q.left_sign : norm_terms_q.right_sign;
      swap_big_q      <= left_big ? norm_left_q : norm_right_q;
      swap_small_q    <= small_zero ? '0 : (left_big ? norm_right_q : norm_left_q);
      swap_shift_q    <= (small_zero || exp_diff > gn_exp_t'(SumBits)) ? 6'(SumBits) : 6'(exp_diff);
      swap_exp_q      <= left_big ? norm_left_exp_q : norm_right_exp_q;
    end
  end

  // ==========================================================================
  // Stage 5: align the smaller product
  // ==========================================================================

  logic     [AlignBits-1:0] small_wide;

  special_t                 align_special_q;
  logic                     align_subtract_q;
  logic                     align_big_sign_q;
  logic     [  SumBits-1:0] align_big_q;
  logic     [  SumBits-1:0] align_small_q;
  gn_exp_t                  align_exp_q;

  assign small_wide = {1'b0, swap_small_q, 3'b000, SumBits'(0)} >> swap_shift_q;

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[3]) begin
      align_special_q <= swap_special_q;
      align_subtract_q <= swap_subtract_q;
      align_big_sign_q <= swap_big_sign_q;
      align_big_q <= {1'b0, swap_big_q, 3'b000};
      align_small_q <= {
        small_wide[AlignBits-1-:SumBits-1], small_wide[SumBits] || small_wide[SumBits-1:0] != '0
      };
      align_exp_q <= swap_exp_q;
    end
  end

  // ==========================================================================
  // Stage 6: add or subtract
  // ==========================================================================

  logic     [  SumBits:0] big_minus_small;
  logic     [SumBits-1:0] small_minus_big;
  logic     [SumBits-1:0] sum;
  logic                   flip;

  special_t               sum_special_q;
  logic                   sum_sign_q;
  logic                   sum_inexact_q;
  logic     [SumBits-1:0] sum_q;
  gn_exp_t                sum_exp_q;

  assign big_minus_small = {1'b0, align_big_q} - {1'b0, align_small_q};
  assign small_minus_big = align_small_q - align_big_q;
  assign flip = align_subtract_q && big_minus_small[SumBits];
  assign sum = !align_subtract_q ? align_big_q + align_small_q
      : (flip ? small_minus_big : big_minus_small[SumBits-1:0]);

  // the sum's exponent is that of its carry bit
  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[4]) begin
      sum_special_q <= align_special_q;
      sum_sign_q    <= align_big_sign_q ^ flip;
      sum_inexact_q <= align_small_q[0];
      sum_q         <= sum;
      sum_exp_q     <= align_exp_q + gn_exp_t'(1);
    end
  end

  // ==========================================================================
  // Stage 7: normalize sum, steps of 32, 16 and 8
  // ==========================================================================

  logic     [SumBits-1:0] coarse;
  logic     [        2:0] coarse_shift;

  special_t               coarse_special_q;
  logic                   coarse_sign_q;
  logic                   coarse_zero_q;
  logic     [SumBits-1:0] coarse_q;
  gn_exp_t                coarse_exp_q;

  always_comb begin
    coarse = sum_q;
    coarse_shift = '0;
    if (coarse[SumBits-1-:32] == '0) begin
      coarse_shift[2] = 1'b1;
      coarse = coarse << 32;
    end
    if (coarse[SumBits-1-:16] == '0) begin
      coarse_shift[1] = 1'b1;
      coarse = coarse << 16;
    end
    if (coarse[SumBits-1-:8] == '0) begin
      coarse_shift[0] = 1'b1;
      coarse = coarse << 8;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[5]) begin
      coarse_special_q <= sum_special_q;
      coarse_sign_q    <= sum_sign_q;
      coarse_zero_q    <= sum_q == '0;
      coarse_q         <= coarse;
      coarse_exp_q     <= sum_exp_q - gn_exp_t'({coarse_shift, 3'b000});
    end
  end

  // ==========================================================================
  // Stage 8: normalize sum, steps of 4, 2 and 1
  // ==========================================================================

  logic     [SumBits-1:0] fine;
  logic     [        2:0] fine_shift;

  special_t               fine_special_q;
  logic                   fine_sign_q;
  logic                   fine_zero_q;
  logic     [SigBits-1:0] fine_kept_q;
  logic                   fine_guard_q;
  logic                   fine_sticky_q;
  gn_exp_t                fine_exp_q;

  always_comb begin
    fine = coarse_q;
    fine_shift = '0;
    if (fine[SumBits-1-:4] == '0) begin
      fine_shift[2] = 1'b1;
      fine = fine << 4;
    end
    if (fine[SumBits-1-:2] == '0) begin
      fine_shift[1] = 1'b1;
      fine = fine << 2;
    end
    if (!fine[SumBits-1]) begin
      fine_shift[0] = 1'b1;
      fine = fine << 1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[6]) begin
      fine_special_q <= coarse_special_q;
      fine_sign_q    <= coarse_sign_q;
      fine_zero_q    <= coarse_zero_q;
      fine_kept_q    <= fine[SumBits-1-:SigBits];
      fine_guard_q   <= fine[GuardBit];
      fine_sticky_q  <= fine[GuardBit-1:0] != '0;
      fine_exp_q     <= coarse_exp_q - gn_exp_t'(fine_shift);
    end
  end

  // ==========================================================================
  // Stage 9: round to 24 bits, ties to even
  // ==========================================================================

  logic                     round_up;
  gn_vec_side_t             side;

  special_t                 round_special_q;
  gn_vec_side_t             round_side_q;
  logic                     round_sign_q;
  logic                     round_zero_q;
  logic         [SigBits:0] round_sig_q;
  gn_exp_t                  round_exp_q;

  assign round_up = fine_guard_q && (fine_sticky_q || fine_kept_q[0]);

  always_comb begin
    if (fine_special_q.nan || fine_special_q.infinite || fine_zero_q
        || !(fine_guard_q || fine_sticky_q)) begin
      side = SideExact;
    end else begin
      side = round_up ? SideBelow : SideAbove;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[7]) begin
      round_special_q <= fine_special_q;
      round_side_q    <= side;
      round_sign_q    <= fine_sign_q;
      round_zero_q    <= fine_zero_q;
      round_sig_q     <= {1'b0, fine_kept_q} + (SigBits + 1)'(round_up);
      round_exp_q     <= fine_exp_q;
    end
  end

  // ==========================================================================
  // Stage 10: exponent after a carry of the rounding
  // ==========================================================================

  // A carry leaves the significand at 2^24 with its fraction bits clear
  special_t                   exp_special_q;
  gn_vec_side_t               exp_side_q;
  logic                       exp_sign_q;
  logic                       exp_zero_q;
  logic         [ManBits-1:0] exp_fraction_q;
  gn_wide_exp_t               exp_value_q;

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[8]) begin
      exp_special_q  <= round_special_q;
      exp_side_q     <= round_side_q;
      exp_sign_q     <= round_sign_q;
      exp_zero_q     <= round_zero_q;
      exp_fraction_q <= round_sig_q[ManBits-1:0];
      exp_value_q    <= gn_wide_exp_t'(round_exp_q + gn_exp_t'(round_sig_q[SigBits]));
    end
  end

  // ==========================================================================
  // Stage 11: pack
  // ==========================================================================

  gn_wide_t     packed_result;
  gn_wide_t     result_q;
  gn_vec_side_t side_q;

  always_comb begin
    packed_result = '{cls: '0, exponent: '0, fraction: '0};
    if (exp_special_q.nan) begin
      packed_result.cls.nan = 1'b1;
    end else if (exp_special_q.infinite) begin
      packed_result.cls.sign     = exp_special_q.inf_sign;
      packed_result.cls.infinite = 1'b1;
    end else if (exp_zero_q) begin
      packed_result.cls.sign = exp_special_q.zero_sign;
      packed_result.cls.zero = 1'b1;
    end else begin
      packed_result.cls.sign = exp_sign_q;
      packed_result.exponent = exp_value_q;
      packed_result.fraction = exp_fraction_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[9]) begin
      result_q <= packed_result;
      side_q   <= exp_side_q;
    end
  end

  assign result_o = result_q;
  assign side_o   = side_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  if (Stages != 11) begin : gen_stage_check
    $error("gn_vec_dot2 holds 11 stages, FmulStages + FmaStages is %0d", Stages);
  end

  products_normalized_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[2] |-> (norm_terms_q.left_zero || norm_left_q[ProdBits-1])
      && (norm_terms_q.right_zero || norm_right_q[ProdBits-1]));

  sum_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[4] |-> !align_big_q[SumBits-1] && !align_small_q[SumBits-1]);

  // bits below the window leave at most one bit of cancellation
  sticky_window_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[5] && sum_inexact_q |-> sum_q[SumBits-1-:3] != '0);

  sum_normalized_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[7] && !fine_zero_q |-> fine_kept_q[SigBits-1]);

  one_class_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> $onehot0(
      {result_o.cls.nan, result_o.cls.infinite, result_o.cls.zero}
  ));

  nan_positive_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && result_o.cls.nan |-> !result_o.cls.sign);

  exponent_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !result_o.cls.nan && !result_o.cls.infinite && !result_o.cls.zero |->
      int'(result_o.exponent) >= DotExpMin && int'(result_o.exponent) <= DotExpMax);
`endif

endmodule
