// ============================================================================
// gn_dma_pkg.sv : stream DMA internal types
// ============================================================================

package gn_dma_pkg;

  import gn_pkg::*;

  localparam int unsigned WgtSeqBits = 7;
  localparam int unsigned RotBits = 3;
  localparam int unsigned ResTagBits = 2;
  localparam int unsigned BeatIdxBits = $clog2(BurstBeats);
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BeatAddrBits = LocalAddrBits - BeatShift;

  // one read burst from the address generator
  typedef struct packed {
    gn_laddr_t              addr;
    logic [BeatIdxBits-1:0] len;
    gn_rd_class_e           cls;
    logic [WgtSeqBits-1:0]  seq;
    logic [RotBits-1:0]     rot;
    gn_land_e               dest;
    logic [BufAddrBits-1:0] land_addr;
    logic [ResTagBits-1:0]  tag;
  } gn_dma_burst_t;

  // tracker payload of a reserved burst
  typedef struct packed {
    gn_laddr_t              addr;
    gn_land_e               dest;
    logic [BufAddrBits-1:0] land_addr;
    logic [ResTagBits-1:0]  tag;
  } gn_dma_res_info_t;

  // tracker payload of a weight burst
  typedef struct packed {
    gn_laddr_t             addr;
    logic [WgtSeqBits-1:0] seq;
    logic [RotBits-1:0]    rot;
  } gn_dma_wgt_info_t;

  // assembled weight burst for the weight FIFO, or up to four packed beats of a collective read
  typedef struct packed {
    logic [BeatIdxBits:0]              count;
    logic [WgtSeqBits-1:0]             seq;
    logic [RotBits-1:0]                rot;
    logic [BurstBeats*HbmDataBits-1:0] data;
  } gn_dma_wslot_t;

  // write burst header
  typedef struct packed {
    logic [BeatAddrBits-1:0] beat;
    logic [BeatIdxBits-1:0]  len;
  } gn_dma_aw_t;

  // write beat payload
  typedef struct packed {
    logic [HbmDataBits-1:0] data;
    logic [HbmStrbBits-1:0] strb;
  } gn_dma_wbeat_t;

endpackage
