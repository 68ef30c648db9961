// ============================================================================
// gn_vec_fmul.sv : pipelined FP32 multiplier
// ============================================================================

module gn_vec_fmul
  import gn_vec_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         en_i,
    input  logic         valid_i,
    input  gn_fp32_t     a_i,
    input  gn_fp32_t     b_i,
    input  gn_vec_dexp_t exp_offset_i,
    input  gn_vec_side_t side_i,
    // a finite product that overflows gives the largest finite value
    input  logic         sat_i,
    output logic         valid_o,
    output gn_fp32_t     product_o,
    output gn_vec_side_t side_o
);

  localparam int unsigned ShiftBits = 2 * ProdBits;

  // ==========================================================================
  // Stage valids
  // ==========================================================================

  logic [FmulStages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (en_i) begin
      valid_q <= {valid_q[FmulStages-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[FmulStages-1];

  // ==========================================================================
  // Stage 1: significand product
  // ==========================================================================

  gn_fp_kind_t                 a_kind;
  gn_fp_kind_t                 b_kind;
  gn_fp_class_t                in_class;
  logic         [ProdBits-1:0] a_sig;
  logic         [ProdBits-1:0] b_sig;
  gn_exp_t                     a_exp;
  gn_exp_t                     b_exp;

  gn_fp_class_t                mul_class_q;
  gn_vec_side_t                mul_side_q;
  logic                        mul_sat_q;
  logic         [ProdBits-1:0] mul_prod_q;
  gn_exp_t                     mul_exp_q;

  assign a_kind = fp32_kind(a_i[30:0]);
  assign b_kind = fp32_kind(b_i[30:0]);
  assign a_sig = ProdBits'(fp32_significand(a_i[30:0]));
  assign b_sig = ProdBits'(fp32_significand(b_i[30:0]));
  assign a_exp = gn_exp_t'(fp32_exponent(a_i[30:23]));
  assign b_exp = gn_exp_t'(fp32_exponent(b_i[30:23]));

  assign in_class.sign = a_i[31] ^ b_i[31];
  assign in_class.nan = a_kind.nan || b_kind.nan || (a_kind.infinite && b_kind.zero)
      || (a_kind.zero && b_kind.infinite);
  assign in_class.infinite = a_kind.infinite || b_kind.infinite;
  assign in_class.zero = a_kind.zero || b_kind.zero;

  // mul_exp_q is the biased exponent of product bit 47, offset included
  always_ff @(posedge clk_i) begin
    if (en_i && valid_i) begin
      mul_class_q <= in_class;
      mul_side_q  <= side_i;
      mul_sat_q   <= sat_i;
      mul_prod_q  <= a_sig * b_sig;
      mul_exp_q   <= a_exp + b_exp + gn_exp_t'(exp_offset_i) - gn_exp_t'(ExpBias - 1);
    end
  end

  // ==========================================================================
  // Stage 2: normalize
  // ==========================================================================

  logic         [ LzcBits-1:0] norm_shift;

  gn_fp_class_t                norm_class_q;
  gn_vec_side_t                norm_side_q;
  logic                        norm_sat_q;
  logic         [ProdBits-1:0] norm_prod_q;
  gn_exp_t                     norm_exp_q;

  assign norm_shift = lead_zeros({mul_prod_q, {(64 - ProdBits) {1'b1}}});

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[0]) begin
      norm_class_q <= mul_class_q;
      norm_side_q  <= mul_side_q;
      norm_sat_q   <= mul_sat_q;
      norm_prod_q  <= mul_prod_q << norm_shift;
      norm_exp_q   <= mul_exp_q - gn_exp_t'(norm_shift);
    end
  end

  // ==========================================================================
  // Stage 3: denormalize tiny results
  // ==========================================================================

  logic                         tiny;
  gn_exp_t                      tiny_shift_full;
  logic         [          5:0] tiny_shift;
  logic         [ShiftBits-1:0] tiny_wide;

  gn_fp_class_t                 den_class_q;
  gn_vec_side_t                 den_side_q;
  logic                         den_sat_q;
  logic         [ ProdBits-1:0] den_prod_q;
  logic         [  ExpBits-1:0] den_exp_q;
  logic                         den_overflow_q;

  assign tiny = norm_exp_q < gn_exp_t'(1);
  assign tiny_shift_full = gn_exp_t'(1) - norm_exp_q;
  assign tiny_shift = (tiny_shift_full > gn_exp_t'(ProdBits)) ? 6'(ProdBits) : 6'(tiny_shift_full);
  assign tiny_wide = {norm_prod_q, {ProdBits{1'b0}}} >> tiny_shift;

  // A zero with a large offset has a large exponent too, so only a nonzero
  // product overflows.
  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[1]) begin
      den_class_q    <= norm_class_q;
      den_side_q     <= norm_side_q;
      den_sat_q      <= norm_sat_q;
      den_overflow_q <= norm_exp_q >= gn_exp_t'(ExpAllOnes) && !norm_class_q.zero;
      if (tiny) begin
        den_prod_q <= {
          tiny_wide[ShiftBits-1-:ProdBits-1], tiny_wide[ProdBits] || tiny_wide[ProdBits-1:0] != '0
        };
        den_exp_q <= '0;
      end else begin
        den_prod_q <= norm_prod_q;
        den_exp_q  <= norm_exp_q[ExpBits-1:0];
      end
    end
  end

  // ==========================================================================
  // Stage 4: round and pack
  // ==========================================================================

  localparam int unsigned GuardBit = ProdBits - SigBits - 1;

  // An exact tie goes to the side of the exact operand value, which makes
  // the rounding of a wide result one rounding of that value.
  logic                               tie_up;
  logic                               inexact;
  logic                               round_up;
  logic         [ExpBits+ManBits-1:0] rounded;
  logic                               overflow;
  logic                               saturate;
  gn_fp32_t                           product_q;
  gn_vec_side_t                       side_q;

  always_comb begin
    case (den_side_q)
      SideAbove: tie_up = 1'b1;
      SideBelow: tie_up = 1'b0;
      SideExact: tie_up = den_prod_q[GuardBit+1];
      default:   tie_up = den_prod_q[GuardBit+1];
    endcase
  end

  assign inexact  = den_prod_q[GuardBit:0] != '0;
  assign round_up = den_prod_q[GuardBit] && (den_prod_q[GuardBit-1:0] != '0 || tie_up);
  assign rounded  = {den_exp_q, den_prod_q[ProdBits-2-:ManBits]} + (ExpBits + ManBits)'(round_up);

  // Rounding can carry into the all-ones exponent as well
  assign overflow = den_overflow_q || rounded[ExpBits+ManBits-1-:ExpBits] == ExpAllOnes;
  assign saturate = den_sat_q && overflow;

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[2]) begin
      if (den_class_q.nan) begin
        product_q <= Fp32CanonNan;
      end else if (den_class_q.infinite) begin
        product_q <= {den_class_q.sign, ExpAllOnes, ManBits'(0)};
      end else if (den_class_q.zero) begin
        product_q <= {den_class_q.sign, 31'(0)};
      end else if (saturate) begin
        product_q <= {den_class_q.sign, Fp32MaxMag};
      end else if (den_overflow_q) begin
        product_q <= {den_class_q.sign, ExpAllOnes, ManBits'(0)};
      end else begin
        product_q <= {den_class_q.sign, rounded};
      end

      if (den_class_q.nan) begin
        side_q <= SideExact;
      end else if (den_class_q.infinite || den_class_q.zero) begin
        side_q <= den_side_q;
      end else if (saturate) begin
        side_q <= SideAbove;
      end else if (den_overflow_q) begin
        side_q <= SideBelow;
      end else if (inexact) begin
        side_q <= round_up ? SideBelow : SideAbove;
      end else begin
        side_q <= den_side_q;
      end
    end
  end

  assign product_o = product_q;
  assign side_o    = side_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  side_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> side_i inside {SideExact, SideAbove, SideBelow});

  normalized_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[1] && !norm_class_q.zero |-> norm_prod_q[ProdBits-1]);

  canonical_nan_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && fp32_is_nan(
      product_o[30:0]
  ) |-> product_o == Fp32CanonNan);

  // exponent range of stages 1 and 2 with the offset
  localparam int ExpSumMax = 2 * (int'(ExpAllOnes) - 1) - (int'(ExpBias) - 1) + DexpMax;
  localparam int ExpSumMin = 2 - (int'(ExpBias) - 1) + DexpMin - int'(ProdBits);
  localparam int ExpCalcMax = 2 ** (ExpCalcBits - 1) - 1;

  if (ExpSumMax > ExpCalcMax || ExpSumMin < -ExpCalcMax - 1) begin : gen_exp_range_check
    $error("gn_exp_t cannot hold the product exponent with its offset");
  end
`endif

endmodule
