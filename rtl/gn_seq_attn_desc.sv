// ============================================================================
// gn_seq_attn_desc.sv : attention Q load and K/V stream descriptors
// ============================================================================

module gn_seq_attn_desc
  import gn_pkg::*;
#(
    parameter type desc_t = gn_rd_desc_t,

    localparam int unsigned HeadsBits  = 8,
    localparam int unsigned CtxBits    = 16,
    localparam int unsigned StrideBits = 32
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic                        start_i,
    input  logic      [  HeadsBits-1:0] heads_i,
    input  logic                        len_en_i,
    input  logic      [    CtxBits-1:0] ctx_i,
    input  gn_laddr_t                   q_addr_i,
    input  logic      [ StrideBits-1:0] q_stride_i,
    input  gn_laddr_t                   k_addr_i,
    input  gn_laddr_t                   v_addr_i,
    input  gn_laddr_t                   len_addr_i,
    input  logic      [BufAddrBits-1:0] q_land_i,
    input  logic      [BufAddrBits-1:0] len_land_i,
    output logic                        desc_valid_o,
    input  logic                        desc_ready_i,
    output desc_t                       desc_o,
    output logic                        busy_o
);

  localparam int unsigned BurstBytes = BurstBeats * BeatBytes;
  localparam int unsigned RowBytes = 128;
  localparam int unsigned BlockShift = 8;
  localparam int unsigned BlockBytesShift = 15;
  localparam int unsigned BlockBursts = 128;
  localparam int unsigned BlockBits = 8;
  localparam int unsigned LengthShift = 2;
  localparam int unsigned BeatShift = 6;

  typedef enum logic [2:0] {
    StIdle,
    StQ,
    StLen,
    StKFirst,
    StPairs,
    StKLast,
    StVPrev,
    StVLast
  } state_e;

  // ==========================================================================
  // Body, taken at the start
  // ==========================================================================

  state_e                      state_q;
  logic      [  HeadsBits-1:0] heads_q;
  logic                        len_en_q;
  gn_laddr_t                   q_addr_q;
  logic      [ StrideBits-1:0] q_stride_q;
  gn_laddr_t                   k_addr_q;
  gn_laddr_t                   v_addr_q;
  gn_laddr_t                   len_addr_q;
  logic      [BufAddrBits-1:0] q_land_q;
  logic      [BufAddrBits-1:0] len_land_q;
  logic      [  BlockBits-1:0] blocks_q;
  logic      [  BlockBits-1:0] last_bursts_q;

  // blocks of 256 tokens, and the bursts of two tokens in the last one
  logic      [    BlockBits:0] blocks;
  logic      [    BlockBits:0] last_tokens;

  assign blocks      = (BlockBits + 1)'((17'(ctx_i) + 17'd255) >> BlockShift);
  assign last_tokens = (BlockBits + 1)'(17'(ctx_i) - (17'(blocks - 1'b1) << BlockShift));

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      heads_q       <= heads_i;
      len_en_q      <= len_en_i;
      q_addr_q      <= q_addr_i;
      q_stride_q    <= q_stride_i;
      k_addr_q      <= k_addr_i;
      v_addr_q      <= v_addr_i;
      len_addr_q    <= len_addr_i;
      q_land_q      <= q_land_i;
      len_land_q    <= len_land_i;
      blocks_q      <= BlockBits'(blocks - 1'b1);
      last_bursts_q <= BlockBits'((last_tokens + 1'b1) >> 1);
    end
  end

  // ==========================================================================
  // Order: Q, lengths, K0, then K(b) and V(b - 1), then V(NB - 1)
  // ==========================================================================

  logic   desc_fire;
  logic   one_block;
  logic   two_blocks;
  state_e state_next;

  // blocks_q holds NB - 1
  assign desc_fire  = desc_valid_o && desc_ready_i;
  assign one_block  = blocks_q == '0;
  assign two_blocks = blocks_q == BlockBits'(1'b1);

  always_comb begin
    unique case (state_q)
      StQ:      state_next = len_en_q ? StLen : StKFirst;
      StLen:    state_next = StKFirst;
      StKFirst: state_next = one_block ? StVLast : (two_blocks ? StKLast : StPairs);
      StPairs:  state_next = StKLast;
      StKLast:  state_next = StVPrev;
      StVPrev:  state_next = StVLast;
      StVLast:  state_next = StIdle;
      StIdle:   state_next = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else if (clear_i) begin
      state_q <= StIdle;
    end else if (start_i) begin
      state_q <= StQ;
    end else if (desc_fire) begin
      state_q <= state_next;
    end
  end

  // ==========================================================================
  // Descriptors
  // ==========================================================================

  gn_laddr_t last_offset;
  gn_laddr_t prev_offset;
  logic [BlockBits-1:0] prev_block;

  assign last_offset = gn_laddr_t'(blocks_q) << BlockBytesShift;
  assign prev_block  = blocks_q - 1'b1;
  assign prev_offset = gn_laddr_t'(prev_block) << BlockBytesShift;

  always_comb begin
    desc_o           = '0;
    desc_o.count     = {16'd1, 16'd1, 16'd1, 16'd1};
    desc_o.cls       = RdClassWeight;
    desc_o.count[0]  = 16'(BurstBytes);
    desc_o.stride[1] = BurstBytes;
    desc_o.last      = state_q == StVLast;
    unique case (state_q)
      StQ: begin
        desc_o.base           = q_addr_q;
        desc_o.cls            = RdClassReserved;
        desc_o.dest           = LandAbuf;
        desc_o.count[0]       = 16'(RowBytes);
        desc_o.count[1]       = 16'(heads_q);
        desc_o.stride[1]      = q_stride_q;
        desc_o.land_base      = q_land_q;
        desc_o.land_stride[1] = BufAddrBits'(RowBytes);
      end
      StLen: begin
        desc_o.base = len_addr_q;
        desc_o.cls = RdClassReserved;
        desc_o.dest = LandAbuf;
        desc_o.count[0] = (((16'(heads_q) << LengthShift) + 16'd63) >> BeatShift) << BeatShift;
        desc_o.land_base = len_land_q;
      end
      StKFirst: begin
        desc_o.base     = k_addr_q;
        desc_o.count[1] = one_block ? 16'(last_bursts_q) : 16'(BlockBursts);
      end
      StPairs: begin
        desc_o.base      = k_addr_q + gn_laddr_t'(1 << BlockBytesShift);
        desc_o.count[1]  = 16'(BlockBursts);
        desc_o.count[2]  = 16'd2;
        desc_o.stride[2] = v_addr_q - k_addr_q - gn_laddr_t'(1 << BlockBytesShift);
        desc_o.count[3]  = 16'(prev_block);
        desc_o.stride[3] = 1 << BlockBytesShift;
      end
      StKLast: begin
        desc_o.base     = k_addr_q + last_offset;
        desc_o.count[1] = 16'(last_bursts_q);
      end
      StVPrev: begin
        desc_o.base     = v_addr_q + prev_offset;
        desc_o.count[1] = 16'(BlockBursts);
      end
      StVLast: begin
        desc_o.base     = v_addr_q + last_offset;
        desc_o.count[1] = 16'(last_bursts_q);
      end
      StIdle: begin
        desc_o.base = '0;
      end
    endcase
  end

  assign desc_valid_o = state_q != StIdle;
  assign busy_o       = state_q != StIdle;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_desc_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      desc_valid_o && !desc_ready_i |=> desc_valid_o && $stable(
      desc_o
  ));

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) start_i |-> state_q == StIdle);

  a_ctx_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      start_i |-> ctx_i != '0 && ctx_i <= 16'd32768);
`endif

endmodule
