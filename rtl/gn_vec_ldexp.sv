// ============================================================================
// gn_vec_ldexp.sv : pipelined FP32 power-of-two scaling
// ============================================================================

module gn_vec_ldexp
  import gn_vec_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     valid_i,
    input  gn_fp32_t value_i,
    input  gn_exp_t  scale_i,
    output logic     valid_o,
    output gn_fp32_t result_o
);

  // Significand, guard bit and sticky bit
  localparam int unsigned DenBits = SigBits + 2;
  localparam int unsigned ShiftBits = SigBits + DenBits;

  // ==========================================================================
  // Scale, denormalize, round and pack
  // ==========================================================================

  gn_fp_kind_t                       in_kind;
  gn_exp_t                           exp_sum;
  logic                              tiny;
  logic                              overflow;
  gn_exp_t                           tiny_shift_full;
  logic        [                4:0] tiny_shift;
  logic        [      ShiftBits-1:0] tiny_wide;
  logic        [        DenBits-1:0] den_sig;
  logic        [        ExpBits-1:0] den_exp;
  logic                              round_up;
  logic        [ExpBits+ManBits-1:0] rounded;

  logic                              valid_q;
  gn_fp32_t                          result_q;

  // A zero, infinite or NaN value passes unchanged. A subnormal value is not
  // expected (see the assertion below).
  assign in_kind = fp32_kind(value_i[30:0]);
  assign exp_sum = gn_exp_t'(value_i[30:23]) + scale_i;
  assign tiny = exp_sum < gn_exp_t'(1);
  assign overflow = exp_sum >= gn_exp_t'(ExpAllOnes);
  assign tiny_shift_full = gn_exp_t'(1) - exp_sum;
  assign tiny_shift = (tiny_shift_full > gn_exp_t'(DenBits)) ? 5'(DenBits) : 5'(tiny_shift_full);
  assign tiny_wide = {fp32_significand(value_i[30:0]), DenBits'(0)} >> tiny_shift;

  always_comb begin
    if (tiny) begin
      den_sig = {tiny_wide[ShiftBits-1-:DenBits-1], tiny_wide[ShiftBits-DenBits:0] != '0};
      den_exp = '0;
    end else begin
      den_sig = {fp32_significand(value_i[30:0]), 2'b00};
      den_exp = exp_sum[ExpBits-1:0];
    end
  end

  assign round_up = den_sig[1] && (den_sig[0] || den_sig[2]);
  assign rounded  = {den_exp, den_sig[DenBits-2-:ManBits]} + (ExpBits + ManBits)'(round_up);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      if (in_kind.nan) begin
        result_q <= Fp32CanonNan;
      end else if (in_kind.infinite || (overflow && !in_kind.zero)) begin
        result_q <= {value_i[31], ExpAllOnes, ManBits'(0)};
      end else if (in_kind.zero) begin
        result_q <= {value_i[31], 31'(0)};
      end else begin
        result_q <= {value_i[31], rounded};
      end
    end
  end

  assign valid_o  = valid_q;
  assign result_o = result_q;

  // the hidden bit is carried by the exponent field
  logic unused_hidden;
  assign unused_hidden = den_sig[DenBits-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  no_subnormal_input_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> value_i[30:23] != '0 || value_i[22:0] == '0);

  canonical_nan_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && fp32_is_nan(
      result_o[30:0]
  ) |-> result_o == Fp32CanonNan);
`endif

endmodule
