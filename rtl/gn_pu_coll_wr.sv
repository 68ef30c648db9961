// ============================================================================
// gn_pu_coll_wr.sv : collective result assembly into write pieces
// ============================================================================

module gn_pu_coll_wr
  import gn_pkg::*;
#(
    parameter type piece_t = gn_wr_piece_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic                          start_i,
    input  logic      [             15:0] rows_i,
    input  logic      [             15:0] lanes_i,
    input  logic      [LinkBlockBits-1:0] blocks_i,
    input  logic                          split_i,
    input  logic                          dir_i,
    input  logic                          row_par_i,
    input  logic                          stride_par_i,
    input  gn_laddr_t                     dst_base_i,
    input  logic      [             31:0] dst_stride_i,
    input  logic      [             31:0] dst_step_i,
    input  logic      [              1:0] osize_log2_i,
    input  logic                          in_valid_i,
    output logic                          in_ready_o,
    input  logic      [    LinkLanes-1:0] in_mask_i,
    input  logic      [  HbmDataBits-1:0] in_bytes_i,
    input  logic                          in_poison_i,
    output logic                          in_last_o,
    output logic                          pending_o,
    output gn_laddr_t                     pending_addr_o,
    output logic                          piece_valid_o,
    input  logic                          piece_ready_i,
    output piece_t                        piece_o
);

  localparam int unsigned FillBits = $clog2(BeatBytes) + 1;

  // ==========================================================================
  // Destination walk
  // ==========================================================================

  logic                          walk_valid;
  logic      [    LinkLanes-1:0] walk_mask;
  logic                          walk_last;
  logic                          walk_block_last;
  logic                          walk_chunk_end;
  gn_laddr_t                     walk_addr;
  logic      [LinkBlockBits-1:0] walk_block;
  logic                          take;

  gn_pu_coll_walk u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .start_i     (start_i),
      .step_i      (take),
      .rows_i      (rows_i),
      .lanes_i     (lanes_i),
      .blocks_i    (blocks_i),
      .split_i     (split_i),
      .dir_i       (dir_i),
      .row_par_i   (row_par_i),
      .stride_par_i(stride_par_i),
      .dst_base_i  (dst_base_i),
      .dst_stride_i(dst_stride_i),
      .dst_step_i  (dst_step_i),
      .osize_log2_i(osize_log2_i),
      .valid_o     (walk_valid),
      .mask_o      (walk_mask),
      .last_o      (walk_last),
      .block_last_o(walk_block_last),
      .chunk_end_o (walk_chunk_end),
      .block_o     (walk_block),
      .addr_o      (walk_addr)
  );

  // ==========================================================================
  // Assembly register
  // ==========================================================================

  logic      [   FillBits-1:0] fill_q;
  logic      [HbmDataBits-1:0] data_q;
  gn_laddr_t                   addr_q;
  logic                        poison_q;

  logic                        fifo_ready;
  logic      [   FillBits-1:0] in_lanes;
  logic      [   FillBits-1:0] in_nbytes;
  logic      [   FillBits-1:0] new_fill;
  logic      [HbmDataBits-1:0] in_kept;
  logic      [HbmDataBits-1:0] merged;
  logic                        complete;
  logic                        piece_due;
  logic      [   FillBits-1:0] full_bytes;
  logic                        piece_poison;
  logic                        push;
  piece_t                      piece;

  // A flit that only adds to the assembly register needs no room in the queue.
  // Without this, the direction that waits for the other's lower piece holds
  // the converter lanes on every flit and halves the rate of both directions.
  assign in_ready_o = fifo_ready || !piece_due;
  assign take = in_valid_i && in_ready_o;
  assign in_last_o = walk_last;

  always_comb begin
    in_lanes = '0;
    for (int unsigned lane = 0; lane < LinkLanes; lane++) begin
      in_lanes = in_lanes + FillBits'(in_mask_i[lane]);
    end
  end

  assign in_nbytes = in_lanes << osize_log2_i;
  assign new_fill  = fill_q + in_nbytes;
  assign in_kept   = in_bytes_i & ~({HbmDataBits{1'b1}} << {in_nbytes, 3'b000});

  // every flit of a chunk before its last is full, so the fill is a multiple of 8 bytes
  always_comb begin
    merged = data_q;
    for (int unsigned slot = 0; slot < BeatBytes / 8; slot++) begin
      if (fill_q[FillBits-1:3] == (FillBits - 3)'(slot)) begin
        merged = data_q | (in_kept << (64 * slot));
      end
    end
  end

  assign complete = new_fill >= FillBits'(BeatBytes) || walk_chunk_end || walk_block_last;

  // every flit but a chunk's last is full, so the piece is known before the mask
  assign full_bytes = FillBits'(LinkLanes) << osize_log2_i;
  assign piece_due  = fill_q + full_bytes >= FillBits'(BeatBytes) || walk_chunk_end || walk_block_last;
  assign piece_poison = poison_q || in_poison_i;

  // A poisoned piece writes nothing. The stream's final piece still goes out
  // empty, because its last flag closes the write and counts its responses.
  assign push = take && complete && (!piece_poison || walk_last);
  assign piece = '{
          addr: (fill_q == '0) ? walk_addr : addr_q,
          nbytes: piece_poison ? '0 : new_fill,
          data: merged,
          last: walk_last
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q   <= '0;
      poison_q <= 1'b0;
      addr_q   <= '0;
    end else if (clear_i || start_i) begin
      fill_q   <= '0;
      poison_q <= 1'b0;
    end else if (take) begin
      if (complete) begin
        fill_q   <= '0;
        poison_q <= 1'b0;
      end else begin
        fill_q   <= new_fill;
        poison_q <= piece_poison;
        if (fill_q == '0) begin
          addr_q <= walk_addr;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      data_q <= complete ? '0 : merged;
    end else if (start_i) begin
      data_q <= '0;
    end
  end

  // ==========================================================================
  // Piece queue
  // ==========================================================================

  logic [2:0] piece_count;

  gn_fifo #(
      .T    (piece_t),
      .Depth(4)
  ) u_pieces (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (push),
      .in_ready_o (fifo_ready),
      .in_i       (piece),
      .out_valid_o(piece_valid_o),
      .out_ready_i(piece_ready_i),
      .out_o      (piece_o),
      .count_o    (piece_count)
  );

  // lowest destination address still to leave this writer
  assign pending_o = piece_valid_o || fill_q != '0 || walk_valid;
  assign pending_addr_o = piece_valid_o ? piece_o.addr : (fill_q != '0 ? addr_q : walk_addr);

  logic unused_walk;
  assign unused_walk = ^{walk_mask, walk_block, piece_count};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_flit_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> walk_valid);

  a_mask_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> in_mask_i == walk_mask);

  a_piece_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && complete |-> piece_due && fifo_ready);

  a_piece_in_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> new_fill <= FillBits'(BeatBytes));
`endif

endmodule
