// ============================================================================
// gn_pu_vec_pkg.sv : VECTOR element formats and buffer windows
// ============================================================================

package gn_pu_vec_pkg;
  import gn_pkg::*;
  import gn_seq_pkg::*;

  localparam int unsigned WindowBits = 512;

  // ==========================================================================
  // Element formats
  // ==========================================================================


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

  // 16 elements of four bytes take two banks, narrower ones one
  function automatic logic [BufBanks-1:0] bank_mask(input logic [2:0] bank,
                                                    input logic [1:0] elem_log2);
    return (elem_log2 == 2'd2) ? (BufBanks'(2'b11) << bank) : (BufBanks'(1'b1) << bank);
  endfunction

endpackage
