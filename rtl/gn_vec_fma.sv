// ============================================================================
// gn_vec_fma.sv : pipelined FP32 fused multiply-add
// ============================================================================

module gn_vec_fma
  import gn_vec_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         en_i,
    input  logic         valid_i,
    input  gn_fp32_t     a_i,
    input  gn_fp32_t     b_i,
    input  gn_fp32_t     c_i,
    output logic         valid_o,
    output gn_fp32_t     result_o,
    output gn_vec_side_t side_o
);

  // Sum layout: carry at the top, the 48-bit significand, two guard bits and
  // a sticky bit at the bottom.
  localparam int unsigned SumBits = ProdBits + 4;
  localparam int unsigned AlignBits = 2 * SumBits;
  localparam int unsigned GuardBit = SumBits - SigBits - 1;

  // ==========================================================================
  // Stage valids
  // ==========================================================================

  logic [FmaStages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (en_i) begin
      valid_q <= {valid_q[FmaStages-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[FmaStages-1];

  // ==========================================================================
  // Special results
  // ==========================================================================

  // Specials are decided at the input and replace the datapath result in the
  // last stage.
  typedef struct packed {
    logic nan;
    logic infinite;
    logic inf_sign;
  } special_t;

  typedef struct packed {
    logic prod_sign;
    logic add_sign;
    logic prod_zero;
  } operand_t;

  gn_fp_kind_t a_kind;
  gn_fp_kind_t b_kind;
  logic        c_nan;
  logic        c_inf;
  logic        prod_inf;
  special_t    in_special;
  operand_t    in_operand;

  assign a_kind = fp32_kind(a_i[30:0]);
  assign b_kind = fp32_kind(b_i[30:0]);
  assign c_nan = fp32_is_nan(c_i[30:0]);
  assign c_inf = fp32_is_inf(c_i[30:0]);
  assign prod_inf = (a_kind.infinite || b_kind.infinite) && !a_kind.zero && !b_kind.zero;

  assign in_operand.prod_sign = a_i[31] ^ b_i[31];
  assign in_operand.add_sign = c_i[31];
  assign in_operand.prod_zero = a_kind.zero || b_kind.zero;

  assign in_special.nan = a_kind.nan || b_kind.nan || c_nan
      || (a_kind.infinite && b_kind.zero) || (a_kind.zero && b_kind.infinite)
      || (prod_inf && c_inf && in_operand.prod_sign != c_i[31]);
  assign in_special.infinite = prod_inf || c_inf;
  assign in_special.inf_sign = prod_inf ? in_operand.prod_sign : c_i[31];

  // ==========================================================================
  // Stage 1: significand product
  // ==========================================================================

  special_t                mul_special_q;
  operand_t                mul_operand_q;
  logic     [ProdBits-1:0] mul_prod_q;
  gn_exp_t                 mul_exp_q;
  logic     [ SigBits-1:0] mul_add_sig_q;
  logic     [ ExpBits-1:0] mul_add_exp_q;

  logic     [ProdBits-1:0] a_sig;
  logic     [ProdBits-1:0] b_sig;
  gn_exp_t                 a_exp;
  gn_exp_t                 b_exp;

  assign a_sig = ProdBits'(fp32_significand(a_i[30:0]));
  assign b_sig = ProdBits'(fp32_significand(b_i[30:0]));
  assign a_exp = gn_exp_t'(fp32_exponent(a_i[30:23]));
  assign b_exp = gn_exp_t'(fp32_exponent(b_i[30:23]));

  always_ff @(posedge clk_i) begin
    if (en_i && valid_i) begin
      mul_special_q <= in_special;
      mul_operand_q <= in_operand;
      mul_prod_q    <= a_sig * b_sig;
      mul_exp_q     <= a_exp + b_exp - gn_exp_t'(ExpBias - 1);
      mul_add_sig_q <= fp32_significand(c_i[30:0]);
      mul_add_exp_q <= fp32_exponent(c_i[30:23]);
    end
  end

  // ==========================================================================
  // Stage 2: normalize product
  // ==========================================================================

  logic     [ LzcBits-1:0] norm_shift;

  special_t                norm_special_q;
  operand_t                norm_operand_q;
  logic     [ProdBits-1:0] norm_prod_q;
  gn_exp_t                 norm_exp_q;
  logic     [ SigBits-1:0] norm_add_sig_q;
  logic     [ ExpBits-1:0] norm_add_exp_q;

  assign norm_shift = lead_zeros({mul_prod_q, {(64 - ProdBits) {1'b1}}});

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[0]) begin
      norm_special_q <= mul_special_q;
      norm_operand_q <= mul_operand_q;
      norm_prod_q    <= mul_prod_q << norm_shift;
      norm_exp_q     <= mul_exp_q - gn_exp_t'(norm_shift);
      norm_add_sig_q <= mul_add_sig_q;
      norm_add_exp_q <= mul_add_exp_q;
    end
  end

  // ==========================================================================
  // Stage 3: order by exponent
  // ==========================================================================

  logic                    add_larger;
  gn_exp_t                 add_exp;
  gn_exp_t                 exp_diff;

  special_t                swap_special_q;
  logic                    swap_subtract_q;
  logic                    swap_zero_sign_q;
  logic                    swap_big_sign_q;
  logic     [ProdBits-1:0] swap_big_q;
  logic     [ProdBits-1:0] swap_small_q;
  logic     [         5:0] swap_shift_q;
  gn_exp_t                 swap_exp_q;

  // Every exponent here is that of bit 47 of a 48-bit significand. A zero
  // product always counts as the smaller operand.
  assign add_exp = gn_exp_t'(norm_add_exp_q);
  assign add_larger = norm_operand_q.prod_zero || add_exp > norm_exp_q;
  assign exp_diff = add_larger ? add_exp - norm_exp_q : norm_exp_q - add_exp;

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[1]) begin
      swap_special_q <= norm_special_q;
      swap_subtract_q <= norm_operand_q.prod_sign != norm_operand_q.add_sign;
      swap_zero_sign_q <= norm_operand_q.prod_sign && norm_operand_q.add_sign;
      swap_big_sign_q <= add_larger ? norm_operand_q.add_sign : norm_operand_q.prod_sign;
      swap_big_q <= add_larger ? {norm_add_sig_q, SigBits'(0)} : norm_prod_q;
      swap_small_q <= add_larger ? norm_prod_q : {norm_add_sig_q, SigBits'(0)};
      swap_shift_q     <= (norm_operand_q.prod_zero || exp_diff > gn_exp_t'(SumBits)) ?
          6'(SumBits) : 6'(exp_diff);
      swap_exp_q <= add_larger ? add_exp : norm_exp_q;
    end
  end

  // ==========================================================================
  // Stage 4: align the smaller operand
  // ==========================================================================

  logic     [AlignBits-1:0] small_wide;

  special_t                 align_special_q;
  logic                     align_subtract_q;
  logic                     align_zero_sign_q;
  logic                     align_big_sign_q;
  logic     [  SumBits-1:0] align_big_q;
  logic     [  SumBits-1:0] align_small_q;
  gn_exp_t                  align_exp_q;

  assign small_wide = {1'b0, swap_small_q, 3'b000, SumBits'(0)} >> swap_shift_q;

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[2]) begin
      align_special_q <= swap_special_q;
      align_subtract_q <= swap_subtract_q;
      align_zero_sign_q <= swap_zero_sign_q;
      align_big_sign_q <= swap_big_sign_q;
      align_big_q <= {1'b0, swap_big_q, 3'b000};
      align_small_q <= {
        small_wide[AlignBits-1-:SumBits-1], small_wide[SumBits] || small_wide[SumBits-1:0] != '0
      };
      align_exp_q <= swap_exp_q;
    end
  end

  // ==========================================================================
  // Stage 5: add or subtract
  // ==========================================================================

  logic                   subtract;
  logic     [  SumBits:0] big_minus_small;
  logic     [SumBits-1:0] small_minus_big;
  logic     [SumBits-1:0] sum;
  logic                   flip;

  special_t               sum_special_q;
  logic                   sum_sign_q;
  logic                   sum_zero_sign_q;
  logic     [SumBits-1:0] sum_q;
  gn_exp_t                sum_exp_q;

  assign subtract = align_subtract_q;
  assign big_minus_small = {1'b0, align_big_q} - {1'b0, align_small_q};
  assign small_minus_big = align_small_q - align_big_q;
  assign flip = subtract && big_minus_small[SumBits];
  assign sum = !subtract ? align_big_q + align_small_q :
      flip ? small_minus_big : big_minus_small[SumBits-1:0];

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[3]) begin
      sum_special_q   <= align_special_q;
      sum_sign_q      <= align_big_sign_q ^ flip;
      sum_zero_sign_q <= align_zero_sign_q;
      sum_q           <= sum;
      sum_exp_q       <= align_exp_q;
    end
  end

  // ==========================================================================
  // Stage 6: normalize sum
  // ==========================================================================

  // The left shift stops at the exponent of the smallest normal, which leaves
  // a subnormal result with its exponent field at zero.
  logic     [LzcBits-1:0] sum_lead;
  logic                   sum_subnormal;
  logic     [LzcBits-1:0] sum_shift;
  gn_exp_t                sum_exp;

  special_t               fin_special_q;
  logic                   fin_sign_q;
  logic                   fin_zero_q;
  logic                   fin_zero_sign_q;
  logic                   fin_overflow_q;
  logic     [SumBits-1:0] fin_sum_q;
  logic     [ExpBits-1:0] fin_exp_q;

  assign sum_lead = lead_zeros({sum_q, {(64 - SumBits) {1'b1}}});
  assign sum_subnormal = gn_exp_t'(sum_lead) > sum_exp_q;
  assign sum_shift = sum_subnormal ? LzcBits'(sum_exp_q) : sum_lead;
  assign sum_exp = sum_exp_q + gn_exp_t'(1) - gn_exp_t'(sum_lead);

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[4]) begin
      fin_special_q   <= sum_special_q;
      fin_sign_q      <= sum_sign_q;
      fin_zero_q      <= sum_q == '0;
      fin_zero_sign_q <= sum_zero_sign_q;
      fin_overflow_q  <= !sum_subnormal && sum_exp >= gn_exp_t'(ExpAllOnes);
      fin_sum_q       <= sum_q << sum_shift;
      fin_exp_q       <= sum_subnormal ? '0 : sum_exp[ExpBits-1:0];
    end
  end

  // ==========================================================================
  // Stage 7: round and pack
  // ==========================================================================

  logic                               inexact;
  logic                               round_up;
  logic         [ExpBits+ManBits-1:0] rounded;
  gn_fp32_t                           result_q;
  gn_vec_side_t                       side_q;

  assign inexact = fin_sum_q[GuardBit:0] != '0;
  assign round_up = fin_sum_q[GuardBit] && (fin_sum_q[GuardBit-1:0] != '0 || fin_sum_q[GuardBit+1]);
  assign rounded = {fin_exp_q, fin_sum_q[SumBits-2-:ManBits]} + (ExpBits + ManBits)'(round_up);

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[5]) begin
      if (fin_special_q.nan) begin
        result_q <= Fp32CanonNan;
      end else if (fin_special_q.infinite) begin
        result_q <= {fin_special_q.inf_sign, ExpAllOnes, ManBits'(0)};
      end else if (fin_zero_q) begin
        result_q <= {fin_zero_sign_q, 31'(0)};
      end else if (fin_overflow_q) begin
        result_q <= {fin_sign_q, ExpAllOnes, ManBits'(0)};
      end else begin
        result_q <= {fin_sign_q, rounded};
      end

      if (fin_special_q.nan || fin_special_q.infinite || fin_zero_q) begin
        side_q <= SideExact;
      end else if (fin_overflow_q) begin
        side_q <= SideBelow;
      end else if (inexact) begin
        side_q <= round_up ? SideBelow : SideAbove;
      end else begin
        side_q <= SideExact;
      end
    end
  end

  assign result_o = result_q;
  assign side_o   = side_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  product_normalized_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[1] && !norm_operand_q.prod_zero |-> norm_prod_q[ProdBits-1]);

  sum_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[3] |-> !align_big_q[SumBits-1] && !align_small_q[SumBits-1]);

  sum_exp_positive_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[4] |-> sum_exp_q >= 1);

  canonical_nan_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && fp32_is_nan(
      result_o[30:0]
  ) |-> result_o == Fp32CanonNan);
`endif

endmodule
