// ============================================================================
// gn_vec_cvt.sv : FP32 to output format converter
// ============================================================================

module gn_vec_cvt
  import gn_pkg::*;
  import gn_vec_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         en_i,
    input  logic         valid_i,
    input  gn_ofmt_e     ofmt_i,
    input  gn_fp32_t     value_i,
    input  gn_vec_side_t side_i,
    // a finite value that overflows BF16 gives the largest finite value
    input  logic         sat_i,
    output logic         valid_o,
    output gn_fp32_t     code_o
);

  localparam int unsigned KeepBits = 9;
  localparam int unsigned ShiftBits = 5;
  localparam int unsigned E4m3ManBits = 3;
  localparam int unsigned E4m3ExpBits = 4;
  localparam int E4m3Bias = 7;
  localparam int E4m3MinExp = 1 - E4m3Bias;
  localparam int E4m3MaxExp = 8;
  localparam int Int8MaxExp = 7;
  localparam int E4m3NormShift = int'(ManBits) - int'(E4m3ManBits);
  localparam int E4m3SubShift = E4m3NormShift + E4m3MinExp;

  localparam logic [KeepBits:0] Int8PosLimit = 127;
  localparam logic [KeepBits:0] Int8NegLimit = 128;
  localparam logic [KeepBits-1:0] E4m3KeepLimit = 16;

  // ==========================================================================
  // Stage valids
  // ==========================================================================

  logic [CvtStages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (en_i) begin
      valid_q <= {valid_q[CvtStages-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[CvtStages-1];

  // ==========================================================================
  // Stage 1: align to the output LSB
  // ==========================================================================

  // Both narrow formats keep at most nine integer bits after a right shift of
  // the significand. Shifts of 31 and more leave only sticky bits.
  gn_exp_t                        unbiased;
  gn_exp_t                        shift_full;
  logic         [  ShiftBits-1:0] shift;
  logic         [  KeepBits+31:0] shifted;

  gn_ofmt_e                       shr_ofmt_q;
  gn_fp32_t                       shr_value_q;
  gn_vec_side_t                   shr_side_q;
  logic                           shr_sat_q;
  logic                           shr_nan_q;
  logic                           shr_inf_q;
  logic                           shr_saturate_q;
  logic         [   KeepBits-1:0] shr_keep_q;
  logic                           shr_guard_q;
  logic                           shr_sticky_q;
  logic         [E4m3ExpBits-1:0] shr_e4m3_exp_q;

  assign unbiased = gn_exp_t'(fp32_exponent(value_i[30:23])) - gn_exp_t'(ExpBias);

  always_comb begin
    if (ofmt_i == OfmtInt8) begin
      shift_full = gn_exp_t'(ManBits) - unbiased;
    end else if (unbiased >= gn_exp_t'(E4m3MinExp)) begin
      shift_full = gn_exp_t'(E4m3NormShift);
    end else begin
      shift_full = gn_exp_t'(E4m3SubShift) - unbiased;
    end
    shift = (shift_full > gn_exp_t'(31)) ? ShiftBits'(31) : ShiftBits'(shift_full);
  end

  assign shifted = (KeepBits + 32)'({fp32_significand(value_i[30:0]), 32'b0} >> shift);

  always_ff @(posedge clk_i) begin
    if (en_i && valid_i) begin
      shr_ofmt_q <= ofmt_i;
      shr_value_q <= value_i;
      shr_side_q <= side_i;
      shr_sat_q <= sat_i;
      shr_nan_q <= fp32_is_nan(value_i[30:0]);
      shr_inf_q <= fp32_is_inf(value_i[30:0]);
      shr_saturate_q <= (ofmt_i == OfmtInt8) ? unbiased > gn_exp_t'(Int8MaxExp) :
          unbiased > gn_exp_t'(E4m3MaxExp);
      shr_keep_q <= shifted[32+:KeepBits];
      shr_guard_q <= shifted[31];
      shr_sticky_q <= shifted[30:0] != '0;
      shr_e4m3_exp_q <= (unbiased >= gn_exp_t'(E4m3MinExp)) ?
          E4m3ExpBits'(unbiased + gn_exp_t'(E4m3Bias)) : '0;
    end
  end

  // ==========================================================================
  // Stage 2: round and saturate
  // ==========================================================================

  logic                  round_up;
  logic     [KeepBits:0] int_mag;
  logic     [       7:0] e4m3_mag;
  logic     [      15:0] bf16;
  logic                  bf16_tie_up;
  logic                  bf16_up;
  logic     [      15:0] bf16_rounded;
  logic     [       7:0] e4m3;
  logic     [       7:0] int8;
  gn_fp32_t              code_q;

  assign round_up = shr_guard_q && (shr_sticky_q || shr_keep_q[0]);
  assign int_mag  = {1'b0, shr_keep_q} + (KeepBits + 1)'(round_up);
  assign e4m3_mag = {1'b0, shr_e4m3_exp_q, shr_keep_q[E4m3ManBits-1:0]} + 8'(round_up);

  // A BF16 tie goes to the side of the exact value, to even when exact
  always_comb begin
    case (shr_side_q)
      SideAbove: bf16_tie_up = 1'b1;
      SideBelow: bf16_tie_up = 1'b0;
      SideExact: bf16_tie_up = shr_value_q[16];
      default:   bf16_tie_up = shr_value_q[16];
    endcase
  end

  assign bf16_up = shr_value_q[15] && (shr_value_q[14:0] != '0 || bf16_tie_up);
  assign bf16_rounded = shr_value_q[31:16] + 16'(bf16_up);

  always_comb begin
    if (shr_nan_q) begin
      bf16 = Bf16CanonNan;
    end else if (shr_sat_q && !shr_inf_q && bf16_rounded[14:7] == 8'hFF) begin
      bf16 = {shr_value_q[31], Bf16MaxMag};
    end else begin
      bf16 = bf16_rounded;
    end

    if (shr_nan_q) begin
      e4m3 = {1'b0, E4m3NanMag};
    end else if (shr_inf_q || shr_saturate_q || e4m3_mag > {1'b0, E4m3MaxMag}) begin
      e4m3 = {shr_value_q[31], E4m3MaxMag};
    end else begin
      e4m3 = {shr_value_q[31], e4m3_mag[6:0]};
    end

    if (shr_nan_q) begin
      int8 = '0;
    end else if (shr_value_q[31]) begin
      int8 = (shr_inf_q || shr_saturate_q || int_mag > Int8NegLimit) ? Int8Min : 8'(-int_mag);
    end else begin
      int8 = (shr_inf_q || shr_saturate_q || int_mag > Int8PosLimit) ? Int8Max : int_mag[7:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[0]) begin
      unique case (shr_ofmt_q)
        OfmtBf16: code_q <= 32'(bf16);
        OfmtFp8:  code_q <= 32'(e4m3);
        OfmtInt8: code_q <= 32'(int8);
        OfmtFp32: code_q <= shr_value_q;
      endcase
    end
  end

  assign code_o = code_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  side_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> side_i inside {SideExact, SideAbove, SideBelow});

  keep_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[0] && !shr_saturate_q && shr_ofmt_q == OfmtInt8 |-> !shr_keep_q[KeepBits-1]);

  e4m3_keep_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[0] && shr_ofmt_q == OfmtFp8 |-> shr_keep_q < E4m3KeepLimit);

  e4m3_no_nan_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[0] && shr_ofmt_q == OfmtFp8 && !shr_nan_q |-> e4m3[6:0] != E4m3NanMag);
`endif

endmodule
