// ============================================================================
// gn_vec_pkg.sv : vector lane formats, depths and helpers
// ============================================================================

package gn_vec_pkg;

  // ==========================================================================
  // Binary32 fields
  // ==========================================================================

  localparam int unsigned Fp32Bits = 32;
  localparam int unsigned ExpBits = 8;
  localparam int unsigned ManBits = 23;
  localparam int unsigned SigBits = ManBits + 1;
  localparam int unsigned ProdBits = 2 * SigBits;
  localparam int unsigned ExpCalcBits = 11;
  localparam int unsigned ExpBias = 127;
  localparam int unsigned LzcBits = 7;

  localparam logic [ExpBits-1:0] ExpAllOnes = '1;

  localparam logic [Fp32Bits-1:0] Fp32CanonNan = 32'h7FC0_0000;
  localparam logic [Fp32Bits-1:0] Fp32One = 32'h3F80_0000;
  localparam logic [Fp32Bits-1:0] Fp32NegZero = 32'h8000_0000;
  localparam logic [Fp32Bits-1:0] Fp32Half = 32'h3F00_0000;
  localparam logic [30:0] Fp32MaxMag = 31'h7F7F_FFFF;

  typedef logic [Fp32Bits-1:0] gn_fp32_t;
  typedef logic signed [ExpCalcBits-1:0] gn_exp_t;

  // special-value summary carried beside a datapath stage
  typedef struct packed {
    logic sign;
    logic nan;
    logic infinite;
    logic zero;
  } gn_fp_class_t;

  typedef struct packed {
    logic nan;
    logic infinite;
    logic zero;
  } gn_fp_kind_t;

  // ==========================================================================
  // Wide form of the activations
  // ==========================================================================

  // A wide value keeps 24 significant bits and an unbiased exponent that is
  // never denormalized. The stored exponent is 10 bits, and sums of two
  // exponents are formed in gn_exp_t before they are stored.
  localparam int unsigned WideExpBits = 10;
  localparam int unsigned WmulStages = 4;
  localparam int signed WideExpMin = -(2 ** (WideExpBits - 1));
  localparam int signed WideExpMax = 2 ** (WideExpBits - 1) - 1;
  localparam int signed Fp32ExpMin = 1 - int'(ExpBias);

  typedef logic signed [WideExpBits-1:0] gn_wide_exp_t;

  typedef struct packed {
    gn_fp_class_t       cls;
    gn_wide_exp_t       exponent;
    logic [ManBits-1:0] fraction;
  } gn_wide_t;

  localparam gn_wide_t WideOne = '{cls: '0, exponent: '0, fraction: '0};

  // Exponent offset of a wide result, added by the output-scale multiplier
  localparam int unsigned DexpBits = 10;
  localparam int signed DexpMin = -(2 ** (DexpBits - 1));
  localparam int signed DexpMax = 2 ** (DexpBits - 1) - 1;

  typedef logic signed [DexpBits-1:0] gn_vec_dexp_t;

  // Side of the exact value of a rounded wide result, by magnitude. The
  // output rounding takes a tie to that side.
  typedef enum logic [1:0] {
    SideExact = 2'b00,
    SideAbove = 2'b01,
    SideBelow = 2'b10
  } gn_vec_side_t;

  // ==========================================================================
  // Output codes
  // ==========================================================================

  localparam logic [15:0] Bf16CanonNan = 16'h7FC0;
  localparam logic [14:0] Bf16MaxMag = 15'h7F7F;
  localparam logic [6:0] E4m3MaxMag = 7'h7E;
  localparam logic [6:0] E4m3NanMag = 7'h7F;
  localparam logic [7:0] Int8Max = 8'h7F;
  localparam logic [7:0] Int8Min = 8'h80;

  // ==========================================================================
  // Pipeline depths
  // ==========================================================================

  localparam int unsigned Fix2fStages = 3;
  localparam int unsigned FmulStages = 4;
  localparam int unsigned FmaStages = 7;
  localparam int unsigned CvtStages = 2;

  localparam int unsigned XscaleStage = Fix2fStages;
  localparam int unsigned FmaStage = XscaleStage + FmulStages;
  localparam int unsigned OscaleStage = FmaStage + FmaStages;
  localparam int unsigned CvtStage = OscaleStage + FmulStages;
  localparam int unsigned LaneStages = CvtStage + CvtStages;

  // ==========================================================================
  // Special-function units
  // ==========================================================================

  // EXPW is EXP with the lower clamp at -288 and no ldexp rounding
  typedef enum logic [1:0] {
    SfuExp,
    SfuRecip,
    SfuExpw
  } gn_sfu_op_e;

  localparam int unsigned FaddStages = 3;
  localparam int unsigned LdexpStages = 1;

  // multiply by log2(e), shift to T, table read
  localparam int unsigned SfuReduceStages = 3;

  // c2 t, c1 + a, b t, c0 + b t, round
  localparam int unsigned SfuPolyStages = 5;

  // decompose, table read
  localparam int unsigned RsqrtReduceStages = 2;

  // input to result, one argument per cycle
  localparam int unsigned SfuLatency = FaddStages + SfuReduceStages + SfuPolyStages + LdexpStages;
  localparam int unsigned RsqrtLatency = RsqrtReduceStages + SfuPolyStages + LdexpStages;

  // ==========================================================================
  // Field helpers
  // ==========================================================================

  // helpers take the value without its sign bit
  function automatic logic fp32_is_nan(input logic [Fp32Bits-2:0] magnitude);
    return magnitude[30:23] == ExpAllOnes && magnitude[22:0] != '0;
  endfunction

  function automatic logic fp32_is_inf(input logic [Fp32Bits-2:0] magnitude);
    return magnitude[30:23] == ExpAllOnes && magnitude[22:0] == '0;
  endfunction

  function automatic logic fp32_is_zero(input logic [Fp32Bits-2:0] magnitude);
    return magnitude == '0;
  endfunction

  function automatic gn_fp_kind_t fp32_kind(input logic [Fp32Bits-2:0] magnitude);
    return
    '{
        nan: fp32_is_nan(magnitude),
        infinite : fp32_is_inf(magnitude),
        zero: fp32_is_zero(magnitude)
    }
    ;
  endfunction

  // significand with the hidden bit
  function automatic logic [SigBits-1:0] fp32_significand(input logic [Fp32Bits-2:0] magnitude);
    return {magnitude[30:23] != '0, magnitude[22:0]};
  endfunction

  // subnormals share the scale of exponent 1
  function automatic logic [ExpBits-1:0] fp32_exponent(input logic [ExpBits-1:0] field);
    return (field == '0) ? ExpBits'(1) : field;
  endfunction

  function automatic logic [LzcBits-1:0] lead_zeros(input logic [63:0] value);
    logic [LzcBits-1:0] count;
    count = LzcBits'(64);
    for (int unsigned i = 0; i < 64; i++) begin
      if (value[i]) count = LzcBits'(63 - i);
    end
    return count;
  endfunction

  // leading zeros of a significand, 24 for zero
  function automatic logic [LzcBits-1:0] significand_lead_zeros(input logic [SigBits-1:0] value);
    logic [LzcBits-1:0] count;
    count = LzcBits'(SigBits);
    for (int unsigned i = 0; i < SigBits; i++) begin
      if (value[i]) count = LzcBits'(SigBits - 1 - i);
    end
    return count;
  endfunction

  // FP32 value in the wide form, a subnormal normalized
  function automatic gn_wide_t fp32_to_wide(input gn_fp32_t value);
    gn_wide_t                  result;
    gn_fp_kind_t               kind;
    logic        [LzcBits-1:0] shift;
    logic        [SigBits-1:0] significand;
    kind = fp32_kind(value[30:0]);
    significand = fp32_significand(value[30:0]);
    shift = significand_lead_zeros(significand);
    significand = significand << shift;
    result.cls = '{
        sign: value[31] && !kind.nan,
        nan: kind.nan,
        infinite : kind.infinite,
        zero: kind.zero
    };
    result.exponent = gn_wide_exp_t
        '(gn_exp_t'(fp32_exponent(value[30:23])) - gn_exp_t'(ExpBias) - gn_exp_t'(shift));
    result.fraction = significand[ManBits-1:0];
    if (kind.nan || kind.infinite || kind.zero) begin
      result.exponent = '0;
      result.fraction = '0;
    end
    return result;
  endfunction

  // significand of a finite nonzero wide value at exponent 0, or its special
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic gn_fp32_t wide_moved(input gn_wide_t value);
    if (value.cls.nan) return Fp32CanonNan;
    if (value.cls.infinite) return {value.cls.sign, ExpAllOnes, ManBits'(0)};
    if (value.cls.zero) return {value.cls.sign, 31'(0)};
    return {value.cls.sign, ExpBits'(ExpBias), value.fraction};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // exponent offset of a finite nonzero wide value, saturated
  function automatic gn_vec_dexp_t dexp_saturate(input logic signed [ExpCalcBits:0] offset);
    if (offset < (ExpCalcBits + 1)'(DexpMin)) return gn_vec_dexp_t'(DexpMin);
    if (offset > (ExpCalcBits + 1)'(DexpMax)) return gn_vec_dexp_t'(DexpMax);
    return gn_vec_dexp_t'(offset);
  endfunction

  // ==========================================================================
  // Streaming top-k unit
  // ==========================================================================

  localparam int unsigned TopkEntries = 8;
  localparam int unsigned TopkKBits = 4;
  localparam int unsigned TopkRankBits = 4;
  localparam int unsigned TopkIndexBits = 6;
  localparam int unsigned TopkKeyBits = 2 * Fp32Bits;
  localparam int unsigned TopkLatency = 2;

  localparam logic [Fp32Bits-1:0] Fp32NegInf = 32'hFF80_0000;

  typedef struct packed {
    gn_fp32_t                 s;
    gn_fp32_t                 e;
    logic [TopkIndexBits-1:0] index;
    logic                     masked;
  } gn_topk_cand_t;

  typedef struct packed {
    gn_fp32_t                 s;
    gn_fp32_t                 e;
    logic [TopkIndexBits-1:0] index;
  } gn_topk_entry_t;

endpackage
