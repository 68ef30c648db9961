// ============================================================================
// gn_pu_vec_attn_pkg.sv : attention block step widths and types
// ============================================================================

package gn_pu_vec_attn_pkg;

  import gn_pkg::*;
  import gn_vec_pkg::*;

  // ==========================================================================
  // Group shape
  // ==========================================================================

  localparam int unsigned AttnHeads = 8;
  localparam int unsigned AttnHeadBits = $clog2(AttnHeads);
  localparam int unsigned AttnLanes = 16;
  localparam int unsigned AttnTokensPerIssue = AttnLanes / AttnHeads;
  localparam int unsigned AttnDim = 128;
  localparam int unsigned AttnBlockBits = 8;
  localparam int unsigned AttnBlock = 1 << AttnBlockBits;
  localparam int unsigned AttnSlots = 2;
  localparam int unsigned AttnSlotBits = 1;

  localparam int unsigned Fp8Bits = 8;
  localparam int unsigned Fp8ManBits = 3;
  localparam int unsigned Fp8ExpBits = 4;

  // P words of 32 tokens, one activation buffer bank each
  localparam int unsigned AttnBufBanks = 8;
  localparam int unsigned AttnBufRowBits = 8;
  localparam int unsigned AttnBankBits = 256;
  localparam int unsigned AttnBankLanes = 4;
  localparam int unsigned AttnWordTokens = AttnBankBits / Fp8Bits;
  localparam int unsigned AttnWords = AttnBlock / AttnWordTokens;
  localparam int unsigned AttnWordBits = $clog2(AttnWords);
  localparam int unsigned AttnWordCountBits = AttnWordBits + 1;
  localparam int unsigned AttnWordIssues = AttnWordTokens / AttnTokensPerIssue;

  // token indices and valid lengths, CTX up to 32768
  localparam int unsigned AttnTokenBits = 16;

  // ==========================================================================
  // Fixed-point scales
  // ==========================================================================

  localparam int unsigned AttnLsbExpBits = 8;
  localparam int AttnScoreLsbExp = -18;
  localparam int AttnPLsbExp = -9;

  // 0x78 is 256, that is 2^17 units of 2^-9
  localparam int unsigned AttnPUnitBits = 18;
  localparam int unsigned AttnPSumBits = AttnPUnitBits + AttnBlockBits;

  // the token of the block maximum gets 256
  localparam logic [Fp8Bits-1:0] AttnPMax = 8'h78;

  // e x 256 moves the binary exponent up by eight
  localparam logic [ExpBits-1:0] AttnPExpShift = 8'd8;

  typedef logic signed [LaneBits-1:0] gn_attn_score_t;
  typedef logic [Fp8Bits-1:0] gn_attn_p_t;
  typedef logic [AttnPUnitBits-1:0] gn_attn_punit_t;
  typedef logic [AttnPSumBits-1:0] gn_attn_psum_t;
  typedef logic [AttnHeadBits-1:0] gn_attn_head_t;
  typedef logic [AttnTokenBits-1:0] gn_attn_token_t;
  typedef logic [AttnBufRowBits-1:0] gn_attn_row_t;
  typedef logic [AttnWordBits-1:0] gn_attn_word_t;
  typedef logic [AttnWordCountBits-1:0] gn_attn_count_t;

  // ==========================================================================
  // State update of one head in one block
  // ==========================================================================

  typedef enum logic [1:0] {
    AttnKeep,
    AttnFirst,
    AttnAlpha,
    AttnBeta
  } gn_attn_sel_e;

  typedef struct packed {
    gn_attn_sel_e sel;
    gn_fp32_t     factor;
  } gn_attn_update_t;

  // value of an E4M3 code of P in units of 2^-9, P has no sign
  function automatic gn_attn_punit_t attn_p_units(input logic [Fp8Bits-2:0] code);
    logic [Fp8ExpBits-1:0] exponent;
    logic [Fp8ManBits-1:0] mantissa;
    exponent = code[Fp8ManBits+:Fp8ExpBits];
    mantissa = code[Fp8ManBits-1:0];
    if (exponent == '0) begin
      return gn_attn_punit_t'(mantissa);
    end
    return gn_attn_punit_t'({1'b1, mantissa}) << (exponent - 1'b1);
  endfunction

endpackage
