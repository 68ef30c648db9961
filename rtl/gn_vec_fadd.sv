// ============================================================================
// gn_vec_fadd.sv : pipelined FP32 adder
// ============================================================================

module gn_vec_fadd
  import gn_vec_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     valid_i,
    input  gn_fp32_t a_i,
    input  gn_fp32_t b_i,
    output logic     valid_o,
    output gn_fp32_t sum_o
);

  // Frame: hidden bit and fraction, then guard, round and sticky bits. The sum
  // adds a carry bit on top.
  localparam int unsigned FrameBits = SigBits + 3;
  localparam int unsigned AlignBits = SigBits + FrameBits;
  localparam int unsigned ShiftBits = 5;

  // ==========================================================================
  // Stage valids
  // ==========================================================================

  logic [FaddStages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[FaddStages-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[FaddStages-1];

  // ==========================================================================
  // Stage 1: order by magnitude
  // ==========================================================================

  typedef struct packed {
    logic nan;
    logic infinite;
    logic inf_sign;
  } special_t;

  logic                     a_nan;
  logic                     b_nan;
  logic                     a_inf;
  logic                     b_inf;
  special_t                 in_special;
  logic                     a_larger;
  logic     [  ExpBits-1:0] big_exp;
  logic     [  ExpBits-1:0] small_exp;
  logic     [  ExpBits-1:0] exp_diff;

  special_t                 swap_special_q;
  logic                     swap_subtract_q;
  logic                     swap_sign_q;
  logic     [  SigBits-1:0] swap_big_q;
  logic     [  SigBits-1:0] swap_small_q;
  logic     [ShiftBits-1:0] swap_shift_q;
  logic     [  ExpBits-1:0] swap_exp_q;

  assign a_nan = fp32_is_nan(a_i[30:0]);
  assign b_nan = fp32_is_nan(b_i[30:0]);
  assign a_inf = fp32_is_inf(a_i[30:0]);
  assign b_inf = fp32_is_inf(b_i[30:0]);
  assign in_special.nan = a_nan || b_nan || (a_inf && b_inf && a_i[31] != b_i[31]);
  assign in_special.infinite = a_inf || b_inf;
  assign in_special.inf_sign = a_inf ? a_i[31] : b_i[31];

  // magnitudes order as their bit patterns, subnormals included
  assign a_larger = a_i[30:0] >= b_i[30:0];
  assign big_exp = fp32_exponent(a_larger ? a_i[30:23] : b_i[30:23]);
  assign small_exp = fp32_exponent(a_larger ? b_i[30:23] : a_i[30:23]);
  assign exp_diff = big_exp - small_exp;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      swap_special_q <= in_special;
      swap_subtract_q <= a_i[31] != b_i[31];
      swap_sign_q <= a_larger ? a_i[31] : b_i[31];
      swap_big_q <= fp32_significand(a_larger ? a_i[30:0] : b_i[30:0]);
      swap_small_q <= fp32_significand(a_larger ? b_i[30:0] : a_i[30:0]);
      swap_shift_q    <= (exp_diff > ExpBits'(FrameBits)) ? ShiftBits'(FrameBits) :
          ShiftBits'(exp_diff);
      swap_exp_q <= big_exp;
    end
  end

  // ==========================================================================
  // Stage 2: align and add
  // ==========================================================================

  logic     [AlignBits-1:0] small_wide;
  logic     [FrameBits-1:0] small_frame;
  logic     [FrameBits-1:0] big_frame;

  special_t                 sum_special_q;
  logic                     sum_sign_q;
  logic                     sum_subtract_q;
  logic     [  FrameBits:0] sum_q;
  logic     [  ExpBits-1:0] sum_exp_q;

  assign small_wide = {swap_small_q, FrameBits'(0)} >> swap_shift_q;
  assign small_frame = {
    small_wide[AlignBits-1-:FrameBits-1], small_wide[AlignBits-FrameBits:0] != '0
  };
  assign big_frame = {swap_big_q, 3'b000};

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      sum_special_q <= swap_special_q;
      sum_sign_q <= swap_sign_q;
      sum_subtract_q <= swap_subtract_q;
      sum_q          <= swap_subtract_q ? {1'b0, big_frame - small_frame} :
          {1'b0, big_frame} + {1'b0, small_frame};
      sum_exp_q <= swap_exp_q;
    end
  end

  // ==========================================================================
  // Stage 3: normalize, round and pack
  // ==========================================================================

  // The left shift stops at the exponent of the smallest normal, which leaves
  // a subnormal result with its exponent field at zero.
  logic                           sum_zero;
  logic     [        LzcBits-1:0] sum_lead;
  logic                           sum_carry;
  logic                           sum_subnormal;
  logic     [        LzcBits-1:0] sum_shift;
  logic                           norm_sign;
  logic                           norm_overflow;
  logic     [      FrameBits-1:0] norm_frame;
  logic     [        ExpBits-1:0] norm_exp;
  logic                           round_up;
  logic     [ExpBits+ManBits-1:0] rounded;

  gn_fp32_t                       sum_result_q;

  assign sum_zero = sum_q == '0;
  assign sum_carry = sum_q[FrameBits];
  assign sum_lead = lead_zeros({sum_q[FrameBits-1:0], {(64 - FrameBits) {1'b1}}});
  assign sum_subnormal = gn_exp_t'(sum_lead) >= gn_exp_t'(sum_exp_q);
  assign sum_shift = sum_subnormal ? LzcBits'(sum_exp_q - 8'd1) : sum_lead;
  assign norm_sign = sum_zero ? sum_sign_q && !sum_subtract_q : sum_sign_q;
  assign norm_overflow = sum_carry && sum_exp_q >= ExpAllOnes - 8'd1;

  always_comb begin
    if (sum_carry) begin
      norm_frame = {sum_q[FrameBits:2], sum_q[1] || sum_q[0]};
      norm_exp   = sum_exp_q + 8'd1;
    end else begin
      norm_frame = sum_q[FrameBits-1:0] << sum_shift;
      norm_exp   = sum_subnormal ? '0 : sum_exp_q - ExpBits'(sum_lead);
    end
  end

  assign round_up = norm_frame[2] && (norm_frame[1] || norm_frame[0] || norm_frame[3]);
  assign rounded  = {norm_exp, norm_frame[FrameBits-2-:ManBits]} + (ExpBits + ManBits)'(round_up);

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      if (sum_special_q.nan) begin
        sum_result_q <= Fp32CanonNan;
      end else if (sum_special_q.infinite) begin
        sum_result_q <= {sum_special_q.inf_sign, ExpAllOnes, ManBits'(0)};
      end else if (norm_overflow) begin
        sum_result_q <= {norm_sign, ExpAllOnes, ManBits'(0)};
      end else if (sum_zero) begin
        sum_result_q <= {norm_sign, 31'(0)};
      end else begin
        sum_result_q <= {norm_sign, rounded};
      end
    end
  end

  assign sum_o = sum_result_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  normalized_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[1] && !sum_zero && norm_exp != '0 |-> norm_frame[FrameBits-1]);

  canonical_nan_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && fp32_is_nan(
      sum_o[30:0]
  ) |-> sum_o == Fp32CanonNan);
`endif

endmodule
