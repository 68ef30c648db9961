// ============================================================================
// gn_pu_vec_row_pkg.sv : row operator element widening
// ============================================================================

package gn_pu_vec_row_pkg;
  import gn_pkg::*;

  localparam int unsigned WindowBits = 512;
  localparam int unsigned RowLanes = 16;
  localparam int unsigned RowMax = 16;
  localparam int unsigned RowIndexBits = $clog2(RowMax);
  localparam int unsigned RowGroupBits = 12;

  // valid lanes field of the lane tag
  localparam int unsigned TagValidLsb = 45;
  localparam int unsigned TagValidBits = 5;

  // ==========================================================================
  // Softmax groups
  // ==========================================================================

  typedef enum logic [1:0] {
    StepMax,
    StepSum,
    StepOut,
    StepRecip
  } soft_step_e;

  typedef struct packed {
    soft_step_e              step;
    logic [RowIndexBits-1:0] row;
    logic                    row_start;
    logic [RowGroupBits-1:0] group;
    logic                    row_end;
    logic [TagValidBits-1:0] valid_lanes;
    logic [RowLanes-1:0]     mask;
    logic [63:0]             lane_tag;
    logic [31:0]             gain;
  } soft_tag_t;

  typedef struct packed {
    logic [31:0] value;
    logic [31:0] residual;
  } pair_t;

  localparam pair_t PairIdentity = '{value: 32'hFF80_0000, residual: 32'h0000_0000};
  localparam pair_t PairNan = '{value: 32'h7FC0_0000, residual: 32'h7FC0_0000};

  // FP32 bits as an unsigned key, -0 below +0
  function automatic logic [31:0] order_key(input logic [31:0] value);
    return value ^ {1'b1, {31{value[31]}}};
  endfunction

  function automatic logic is_nan(input logic [30:0] magnitude);
    return magnitude[30:23] == 8'hFF && magnitude[22:0] != '0;
  endfunction

  // pairs compare as the products they stand for, a NaN value wins
  function automatic pair_t pair_max(input pair_t a, input pair_t b);
    logic [63:0] key_a;
    logic [63:0] key_b;
    key_a = {order_key(a.value), order_key(a.residual)};
    key_b = {order_key(b.value), order_key(b.residual)};
    if (is_nan(a.value[30:0]) || is_nan(b.value[30:0])) return PairNan;
    return (key_b > key_a) ? b : a;
  endfunction

  function automatic logic [1:0] size_log2(input gn_vfmt_e fmt);
    case (fmt)
      VfmtFp32: return 2'd2;
      VfmtBf16: return 2'd1;
      default:  return 2'd0;
    endcase
  endfunction

  function automatic logic [31:0] int8_to_fp32(input logic [7:0] code);
    logic [ 7:0] magnitude;
    logic [ 2:0] top;
    logic [22:0] fraction;
    magnitude = code[7] ? (~code + 8'd1) : code;
    top = '0;
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      if (magnitude[bit_index]) top = 3'(bit_index);
    end
    fraction = 23'({magnitude, 23'b0} >> top);
    if (magnitude == '0) return 32'h0000_0000;
    return {code[7], 8'(8'd127 + 8'(top)), fraction};
  endfunction

  // 0x80 decodes to -0 and both NaN codes to the canonical NaN
  function automatic logic [31:0] fp8_to_fp32(input logic [7:0] code);
    logic [ 3:0] exponent;
    logic [ 2:0] mantissa;
    logic [ 1:0] top;
    logic [22:0] fraction;
    exponent = code[6:3];
    mantissa = code[2:0];
    top = '0;
    for (int unsigned bit_index = 0; bit_index < 3; bit_index++) begin
      if (mantissa[bit_index]) top = 2'(bit_index);
    end
    fraction = 23'({mantissa, 23'b0} >> top);
    if (exponent == 4'hF && mantissa == 3'h7) return 32'h7FC0_0000;
    if (exponent != '0) return {code[7], 8'(8'd120 + 8'(exponent)), mantissa, 20'b0};
    if (mantissa == '0) return {code[7], 31'b0};
    return {code[7], 8'(8'd118 + 8'(top)), fraction};
  endfunction

  function automatic logic [31:0] widen(input logic [WindowBits-1:0] window, input gn_vfmt_e fmt,
                                        input int unsigned lane);
    case (fmt)
      VfmtFp32: return window[32*lane+:32];
      VfmtBf16: return {window[16*lane+:16], 16'b0};
      VfmtFp8:  return fp8_to_fp32(window[8*lane+:8]);
      default:  return int8_to_fp32(window[8*lane+:8]);
    endcase
  endfunction

  // a valid length of at most 65,535 is exact in FP32
  function automatic logic [31:0] count_to_fp32(input logic [16:0] count);
    logic [ 4:0] top;
    logic [22:0] fraction;
    top = '0;
    for (int unsigned bit_index = 0; bit_index < 17; bit_index++) begin
      if (count[bit_index]) top = 5'(bit_index);
    end
    fraction = 23'({count, 23'b0} >> top);
    if (count == '0) return 32'h0000_0000;
    return {1'b0, 8'(8'd127 + 8'(top)), fraction};
  endfunction

  // ==========================================================================
  // Moved operands
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  // offset of a wide value handed to the lanes moved, 0 for a special
  function automatic gn_vec_pkg::gn_vec_dexp_t wide_offset(input gn_vec_pkg::gn_wide_t value);
    if (value.cls.nan || value.cls.infinite || value.cls.zero) return '0;
    return gn_vec_pkg::dexp_saturate((gn_vec_pkg::ExpCalcBits + 1)'($signed(value.exponent)));
  endfunction

  // fp32_to_wide gives a special the exponent 0, so it adds nothing
  function automatic gn_vec_pkg::gn_vec_dexp_t pair_offset(input gn_vec_pkg::gn_wide_t a,
                                                           input gn_vec_pkg::gn_wide_t b);
    logic signed [gn_vec_pkg::ExpCalcBits:0] sum;
    sum = (gn_vec_pkg::ExpCalcBits + 1)'($signed(a.exponent)) +
        (gn_vec_pkg::ExpCalcBits + 1)'($signed(b.exponent));
    return gn_vec_pkg::dexp_saturate(sum);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // a finite nonzero moved operand has the exponent field of 1.0
  function automatic logic is_moved(input logic [30:0] magnitude);
    return magnitude[30:23] == 8'd127 || magnitude[30:23] == 8'hFF || magnitude == '0;
  endfunction

endpackage
