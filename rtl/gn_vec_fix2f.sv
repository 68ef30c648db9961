// ============================================================================
// gn_vec_fix2f.sv : 64-bit fixed point to FP32 converter
// ============================================================================

module gn_vec_fix2f
  import gn_pkg::*;
  import gn_vec_pkg::*;
#(
    parameter int unsigned LsbExpBits = 8
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         en_i,
    input  logic                         valid_i,
    input  logic signed [  LaneBits-1:0] fixed_i,
    input  logic signed [LsbExpBits-1:0] lsb_exp_i,
    output logic                         valid_o,
    output gn_fp32_t                     value_o
);

  // Offsets outside this range would need subnormal or overflow handling.
  localparam int LsbExpMin = 1 - int'(ExpBias);
  localparam int LsbExpMax = int'(ExpBias) - int'(LaneBits);

  // ==========================================================================
  // Stage valids
  // ==========================================================================

  logic [Fix2fStages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (en_i) begin
      valid_q <= {valid_q[Fix2fStages-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Fix2fStages-1];

  // ==========================================================================
  // Stage 1: magnitude
  // ==========================================================================

  logic                  abs_sign_q;
  logic [  LaneBits-1:0] abs_mag_q;
  logic [LsbExpBits-1:0] abs_lsb_exp_q;

  always_ff @(posedge clk_i) begin
    if (en_i && valid_i) begin
      abs_sign_q    <= fixed_i[LaneBits-1];
      abs_mag_q     <= $unsigned(fixed_i[LaneBits-1] ? -fixed_i : fixed_i);
      abs_lsb_exp_q <= lsb_exp_i;
    end
  end

  // ==========================================================================
  // Stage 2: normalize
  // ==========================================================================

  logic    [ LzcBits-1:0] norm_shift;
  gn_exp_t                norm_exp;

  logic                   norm_sign_q;
  logic                   norm_zero_q;
  logic    [LaneBits-1:0] norm_mag_q;
  gn_exp_t                norm_exp_q;

  assign norm_shift = lead_zeros(abs_mag_q);
  assign norm_exp = gn_exp_t'(LaneBits - 1 + ExpBias) - gn_exp_t'(norm_shift) + gn_exp_t'($signed(
      abs_lsb_exp_q
  ));

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[0]) begin
      norm_sign_q <= abs_sign_q;
      norm_zero_q <= abs_mag_q == '0;
      norm_mag_q  <= abs_mag_q << norm_shift;
      norm_exp_q  <= norm_exp;
    end
  end

  // ==========================================================================
  // Stage 3: round and pack
  // ==========================================================================

  localparam int unsigned GuardBit = LaneBits - SigBits - 1;

  logic                           round_up;
  logic     [ExpBits+ManBits-1:0] rounded;
  gn_fp32_t                       value_q;

  assign round_up = norm_mag_q[GuardBit]
      && (norm_mag_q[GuardBit-1:0] != '0 || norm_mag_q[GuardBit+1]);
  assign rounded = {norm_exp_q[ExpBits-1:0], norm_mag_q[LaneBits-2-:ManBits]}
      + (ExpBits + ManBits)'(round_up);

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[1]) begin
      value_q <= norm_zero_q ? '0 : {norm_sign_q, rounded};
    end
  end

  assign value_o = value_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  lsb_exp_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> int'(lsb_exp_i) >= LsbExpMin && int'(lsb_exp_i) <= LsbExpMax);

  normalized_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[1] && !norm_zero_q |-> norm_mag_q[LaneBits-1]);

  exp_normal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[1] && !norm_zero_q |-> norm_exp_q >= 1 && norm_exp_q < gn_exp_t'(ExpAllOnes) - 1);

  no_special_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> value_o[30:23] != ExpAllOnes);
`endif

endmodule
