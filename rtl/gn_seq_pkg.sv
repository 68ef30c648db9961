// ============================================================================
// gn_seq_pkg.sv : array sequencer job parameters
// ============================================================================

package gn_seq_pkg;

  import gn_pkg::*;

  localparam int unsigned SeqRowBits = 6;
  localparam int unsigned SeqKBits = 16;
  localparam int unsigned SeqNBits = 14;
  localparam int unsigned SeqTileBits = 9;
  localparam int unsigned SeqKtileBits = 10;
  localparam int unsigned SeqChunkBits = 9;
  localparam int unsigned SeqOctetBits = 13;
  localparam int unsigned SeqBlockBits = 13;
  localparam int unsigned WfifoRows = 64;
  localparam int unsigned WfifoMacros = 8;
  localparam int unsigned WfifoRowBits = $clog2(WfifoRows);
  localparam int unsigned BufBanks = 8;
  localparam int unsigned BufRowBits = 8;
  localparam int unsigned BufLanes = 32;
  localparam int unsigned BufWordBits = 256;
  localparam int unsigned BufRowDataBits = BufBanks * BufWordBits;
  localparam int unsigned ChunkBytes = 64;
  localparam int unsigned BlockBytes = 256;

  // accumulator buffer map: scales and residual below, result slots above
  localparam int unsigned AccSlots = 4;
  localparam int unsigned AccSlotRows = 32;
  localparam int unsigned AccResultRow = 128;

  // IS step tag above the column: the pass adds to its lanes, the pass is the tile's last
  localparam int unsigned TagAccBit = 14;
  localparam int unsigned TagFinBit = 15;

  // Sequence numbers wrap at 2^32, so order is taken from the signed difference. A cancel
  // reaches items at most 2^31 - 1 numbers after its own.
  function automatic logic seq_at_or_after(input logic [31:0] seq, input logic [31:0] from);
    return $signed(seq - from) >= 0;
  endfunction

  // per work item settings, fixed while the item runs
  typedef struct packed {
    gn_shape_e               shape;
    logic [2:0]              rows_log2;
    logic [2:0]              groups;
    logic [1:0]              groups_log2;
    logic [1:0]              acc_rows_log2;
    logic                    is_mode;
    logic                    fp8;
    gn_ofmt_e                out_fmt;
    logic                    residual_en;
    logic                    residual_bf16;
    logic [SeqRowBits-1:0]   m;
    logic [SeqKBits-1:0]     k;
    logic [SeqNBits-1:0]     ns;
    logic [SeqKBits-1:0]     span;
    logic [SeqKBits-1:0]     span_valid;
    logic [SeqBlockBits-1:0] blocks;
    logic [SeqChunkBits-1:0] chunks;
    logic                    stream_x;
    logic [SeqKBits:0]       x_row_bytes;
    logic                    gather;
    logic [7:0]              slice_chunks;
    logic [BufAddrBits:0]    slot_bytes;
    logic [SeqTileBits-1:0]  tiles;
    logic [SeqTileBits-1:0]  feed_tiles;
    logic [2:0]              feed_last_panels;
    logic                    ktiled;
    logic [SeqKtileBits-1:0] ktiles;
    logic [SeqBlockBits-1:0] tile_blocks;
    logic [SeqBlockBits-1:0] last_blocks;
    logic [1:0]              step_gap;
    logic [7:0]              tile_cols;
    logic [31:0]             x_scale;
    logic [31:0]             out_scale;
    gn_laddr_t               y_addr;
    logic [31:0]             y_stride;
    logic [BufAddrBits-1:0]  r_base;
    logic [BufAddrBits-1:0]  r_row_bytes;
    logic [1:0]              osize_log2;
  } gn_seq_job_t;

endpackage
