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
  // Stage valids
  // ==========================================================================

  logic [LdexpStages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LdexpStages-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[LdexpStages-1];

  // ==========================================================================
  // Stage 1: scale and denormalize
  // ==========================================================================

  gn_fp_kind_t                  in_kind;
  gn_exp_t                      exp_sum;
  logic                         tiny;
  gn_exp_t                      tiny_shift_full;
  logic         [          4:0] tiny_shift;
  logic         [ShiftBits-1:0] tiny_wide;

  gn_fp_class_t                 den_class_q;
  logic         [  DenBits-1:0] den_sig_q;
  logic         [  ExpBits-1:0] den_exp_q;
  logic                         den_overflow_q;

  // A zero, infinite or NaN value passes unchanged. A subnormal value is not
  // expected (see the assertion below).
  assign in_kind = fp32_kind(value_i[30:0]);
  assign exp_sum = gn_exp_t'(value_i[30:23]) + scale_i;
  assign tiny = exp_sum < gn_exp_t'(1);
  assign tiny_shift_full = gn_exp_t'(1) - exp_sum;
  assign tiny_shift = (tiny_shift_full > gn_exp_t'(DenBits)) ? 5'(DenBits) : 5'(tiny_shift_full);
  assign tiny_wide = {fp32_significand(value_i[30:0]), DenBits'(0)} >> tiny_shift;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      den_class_q <= '{
          sign: value_i[31],
          nan: in_kind.nan,
          infinite : in_kind.infinite,
          zero: in_kind.zero
      };
      den_overflow_q <= exp_sum >= gn_exp_t'(ExpAllOnes);
      if (tiny) begin
        den_sig_q <= {tiny_wide[ShiftBits-1-:DenBits-1], tiny_wide[ShiftBits-DenBits:0] != '0};
        den_exp_q <= '0;
      end else begin
        den_sig_q <= {fp32_significand(value_i[30:0]), 2'b00};
        den_exp_q <= exp_sum[ExpBits-1:0];
      end
    end
  end

  // ==========================================================================
  // Stage 2: round and pack
  // ==========================================================================

  logic                           round_up;
  logic     [ExpBits+ManBits-1:0] rounded;
  gn_fp32_t                       result_q;

  assign round_up = den_sig_q[1] && (den_sig_q[0] || den_sig_q[2]);
  assign rounded  = {den_exp_q, den_sig_q[DenBits-2-:ManBits]} + (ExpBits + ManBits)'(round_up);

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      if (den_class_q.nan) begin
        result_q <= Fp32CanonNan;
      end else if (den_class_q.infinite || (den_overflow_q && !den_class_q.zero)) begin
        result_q <= {den_class_q.sign, ExpAllOnes, ManBits'(0)};
      end else if (den_class_q.zero) begin
        result_q <= {den_class_q.sign, 31'(0)};
      end else begin
        result_q <= {den_class_q.sign, rounded};
      end
    end
  end

  assign result_o = result_q;

  // the hidden bit is carried by the exponent field
  logic unused_hidden;
  assign unused_hidden = den_sig_q[DenBits-1];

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
