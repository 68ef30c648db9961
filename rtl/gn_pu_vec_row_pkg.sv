// ============================================================================
// gn_pu_vec_row_pkg.sv : row operator element widening
// ============================================================================

package gn_pu_vec_row_pkg;
  import gn_pkg::*;

  localparam int unsigned WindowBits = 512;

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

endpackage
