// ============================================================================
// gn_dma_coll_walk.sv : chunk walker of one collective read stream
// ============================================================================

module gn_dma_coll_walk #(
    parameter type         req_t  = gn_pkg::gn_coll_rd_t,
    parameter int unsigned Stream = 0,

    localparam int unsigned LaneCount = gn_pkg::LinkLanes
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            clear_i,
    input  logic                                            start_i,
    input  req_t                                            req_i,
    output logic                                            valid_o,
    input  logic                                            next_i,
    output gn_pkg::gn_laddr_t                               addr_o,
    output logic              [gn_dma_pkg::BeatIdxBits-1:0] len_o,
    output logic              [              LaneCount-1:0] mask_o,
    output logic                                            last_o,
    output logic                                            busy_o
);

  import gn_pkg::*;
  import gn_dma_pkg::*;

  localparam int unsigned RowBytesBits = gn_pkg::CollRowBytesBits;
  localparam int unsigned LeftBits = RowBytesBits + 1;
  localparam int unsigned ChunkBits = $clog2(BeatBytes * BurstBeats);
  localparam logic [LeftBits-1:0] ChunkSize = LeftBits'(BeatBytes * BurstBeats);
  localparam logic [LeftBits-1:0] PairSize = LeftBits'(2 * BeatBytes * BurstBeats);
  localparam logic StreamBit = 1'(Stream);

  typedef enum logic [1:0] {
    StIdle,
    StLoad,
    StRun
  } state_e;

  state_e                       state_q;
  logic                         split_q;
  logic                         multi_q;
  logic      [RowBytesBits-1:0] row_bytes_q;
  logic      [            16:0] rows_q;
  gn_laddr_t                    next_row_q;
  gn_laddr_t                    step_q;
  gn_laddr_t                    chunk_q;
  logic      [    LeftBits-1:0] left_q;

  // ==========================================================================
  // Request decode
  // ==========================================================================

  // With split, a row of one chunk belongs to one stream by its bit 8. An odd
  // stride then alternates the rows between the streams, so each walker steps
  // two rows at a time and never visits a row without a chunk of its own.
  logic                         start_multi;
  logic                         start_odd;
  logic                         start_enable;
  logic                         start_skip;
  gn_laddr_t                    start_row;
  gn_laddr_t                    start_step;
  logic      [            16:0] start_rows;

  always_comb begin
    start_multi  = req_i.split && (req_i.row_bytes > RowBytesBits'(BeatBytes * BurstBeats));
    start_odd    = req_i.stride[ChunkBits];
    start_skip   = req_i.base[ChunkBits] ^ StreamBit;
    start_enable = 1'b1;
    start_row    = req_i.base;
    start_step   = req_i.stride;
    start_rows   = 17'(req_i.rows);
    if (!req_i.split) begin
      start_enable = Stream == 0;
    end else if (!start_multi && !start_odd) begin
      start_enable = !start_skip;
    end else if (!start_multi) begin
      start_row  = req_i.base + (start_skip ? req_i.stride : '0);
      start_step = req_i.stride << 1;
      start_rows = (17'(req_i.rows) + 17'(!start_skip)) >> 1;
    end
  end

  // ==========================================================================
  // Current chunk
  // ==========================================================================

  logic [LeftBits-1:0] span;
  logic [LeftBits-1:0] advance;
  logic [LeftBits-1:0] bytes;
  logic                row_end;
  logic [LeftBits-1:0] bytes_less;

  // without split a chunk runs from a 64-byte aligned address to the next 256-byte boundary
  assign span = split_q ? ChunkSize : ChunkSize - LeftBits'(chunk_q[ChunkBits-1:0]);
  assign advance = split_q ? PairSize : span;
  assign bytes = (left_q < span) ? left_q : span;
  assign row_end = left_q <= advance;
  assign bytes_less = bytes - 1'b1;

  assign valid_o = state_q == StRun;
  assign addr_o = chunk_q;
  assign len_o = BeatIdxBits'(bytes_less >> $clog2(BeatBytes));
  assign last_o = row_end && (rows_q == '0);
  assign busy_o = state_q != StIdle;

  // lanes of the last beat that lie inside the row
  always_comb begin
    logic [2:0] tail;
    tail   = bytes[5:3];
    mask_o = (tail == '0) ? '1 : LaneCount'((1 << tail) - 1);
  end

  // ==========================================================================
  // Row and chunk stepping
  // ==========================================================================

  logic                     load_row;
  logic                     row_offset;
  gn_laddr_t                row_chunk;
  logic      [LeftBits-1:0] row_left;

  assign load_row   = (state_q == StLoad) || (valid_o && next_i && row_end && (rows_q != '0));
  assign row_offset = multi_q && (next_row_q[ChunkBits] ^ StreamBit);
  assign row_chunk  = next_row_q + (row_offset ? gn_laddr_t'(ChunkSize) : '0);
  assign row_left   = LeftBits'(row_bytes_q) - (row_offset ? ChunkSize : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      rows_q  <= '0;
    end else if (clear_i) begin
      state_q <= StIdle;
      rows_q  <= '0;
    end else if (start_i) begin
      state_q <= (start_enable && (start_rows != '0)) ? StLoad : StIdle;
      rows_q  <= start_rows;
    end else if (load_row) begin
      state_q <= StRun;
      rows_q  <= rows_q - 1'b1;
    end else if (valid_o && next_i && row_end) begin
      state_q <= StIdle;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      split_q     <= req_i.split;
      multi_q     <= start_multi;
      row_bytes_q <= req_i.row_bytes;
      next_row_q  <= start_row;
      step_q      <= start_step;
    end else if (load_row) begin
      next_row_q <= next_row_q + step_q;
      chunk_q    <= row_chunk;
      left_q     <= row_left;
    end else if (valid_o && next_i) begin
      chunk_q <= chunk_q + gn_laddr_t'(advance);
      left_q  <= left_q - advance;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);

  a_chunk_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> (chunk_q[$clog2(
      BeatBytes
  )-1:0] == '0) && (bytes != '0));

  a_chunk_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> 32'(chunk_q[ChunkBits-1:0]) + 32'(bytes) <= 32'(ChunkSize));

  a_split_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && split_q |-> chunk_q[ChunkBits] == StreamBit);
`endif

endmodule
