// ============================================================================
// gn_attn_desc_tb.sv : attention descriptors through the DMA address generator
// ============================================================================

module gn_attn_desc_tb
  import gn_pkg::*;
  import gn_dma_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        start_i,
    input  logic      [            7:0]                 heads_i,
    input  logic                                        len_en_i,
    input  logic      [           15:0]                 ctx_i,
    input  gn_laddr_t                                   q_addr_i,
    input  logic      [           31:0]                 q_stride_i,
    input  gn_laddr_t                                   k_addr_i,
    input  gn_laddr_t                                   v_addr_i,
    input  gn_laddr_t                                   len_addr_i,
    input  logic      [BufAddrBits-1:0]                 q_land_i,
    input  logic      [BufAddrBits-1:0]                 len_land_i,
    input  logic                                        burst_ready_i,
    input  logic                                        pair_ready_i,
    input  logic      [ WgtSeqBits-1:0]                 wf_rd_seq_i,
    input  logic      [            1:0]                 land_done_i,
    input  logic      [            1:0][ResTagBits-1:0] land_done_tag_i,
    output logic                                        busy_o,
    output logic                                        idle_o,
    output logic                                        res_done_o,
    output logic                                        burst_valid_o,
    output gn_laddr_t                                   burst_addr_o,
    output logic      [BeatIdxBits-1:0]                 burst_len_o,
    output logic                                        burst_weight_o,
    output logic      [ WgtSeqBits-1:0]                 burst_seq_o,
    output logic      [    RotBits-1:0]                 burst_rot_o,
    output logic                                        burst_accbuf_o,
    output logic      [BufAddrBits-1:0]                 burst_land_o,
    output logic      [ ResTagBits-1:0]                 burst_tag_o,
    output logic                                        pair_valid_o,
    output gn_laddr_t                                   pair_addr_o,
    output logic      [BeatIdxBits-1:0]                 pair_len_o,
    output logic      [BufAddrBits-1:0]                 pair_land_o,
    output logic      [ ResTagBits-1:0]                 pair_tag_o
);

  gn_rd_desc_t   desc;
  logic          desc_valid;
  logic          desc_ready;
  gn_dma_burst_t burst;
  gn_dma_burst_t pair;
  logic          unused_flush;

  gn_seq_attn_desc u_desc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .start_i     (start_i),
      .heads_i     (heads_i),
      .len_en_i    (len_en_i),
      .ctx_i       (ctx_i),
      .q_addr_i    (q_addr_i),
      .q_stride_i  (q_stride_i),
      .k_addr_i    (k_addr_i),
      .v_addr_i    (v_addr_i),
      .len_addr_i  (len_addr_i),
      .q_land_i    (q_land_i),
      .len_land_i  (len_land_i),
      .desc_valid_o(desc_valid),
      .desc_ready_i(desc_ready),
      .desc_o      (desc),
      .busy_o      (busy_o)
  );

  gn_dma_agen u_agen (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (1'b0),
      .stop_i         (1'b0),
      .desc_valid_i   (desc_valid),
      .desc_ready_o   (desc_ready),
      .desc_i         (desc),
      .burst_valid_o  (burst_valid_o),
      .burst_ready_i  (burst_ready_i),
      .burst_o        (burst),
      .pair_valid_o   (pair_valid_o),
      .pair_ready_i   (pair_ready_i),
      .pair_o         (pair),
      .wr_idle_i      (1'b1),
      .wr_flush_o     (unused_flush),
      .wf_rd_seq_i    (wf_rd_seq_i),
      .land_done_i    (land_done_i),
      .land_done_tag_i(land_done_tag_i),
      .res_done_o     (res_done_o),
      .idle_o         (idle_o)
  );

  assign burst_addr_o   = burst.addr;
  assign burst_len_o    = burst.len;
  assign burst_weight_o = burst.cls == RdClassWeight;
  assign burst_seq_o    = burst.seq;
  assign burst_rot_o    = burst.rot;
  assign burst_accbuf_o = burst.dest == LandAccbuf;
  assign burst_land_o   = burst.land_addr;
  assign burst_tag_o    = burst.tag;
  assign pair_addr_o    = pair.addr;
  assign pair_len_o     = pair.len;
  assign pair_land_o    = pair.land_addr;
  assign pair_tag_o     = pair.tag;

  // a pair is reserved and lands like its burst
  logic unused_pair;
  assign unused_pair = ^{pair.cls, pair.seq, pair.rot, pair.dest};

endmodule
