// ============================================================================
// gn_pu_coll_walk.sv : flit walk of one collective stream
// ============================================================================

module gn_pu_coll_walk
  import gn_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic                          start_i,
    input  logic                          step_i,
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
    output logic                          valid_o,
    output logic      [    LinkLanes-1:0] mask_o,
    output logic                          last_o,
    output logic                          block_last_o,
    output logic                          chunk_end_o,
    output logic      [LinkBlockBits-1:0] block_o,
    output gn_laddr_t                     addr_o
);

  localparam int unsigned ColBits = 18;
  localparam int unsigned ChunkLanes = 32;

  typedef logic [ColBits-1:0] col_t;

  logic                          valid_q;
  logic      [             15:0] row_q;
  col_t                          col_q;
  logic                          par_q;
  gn_laddr_t                     row_addr_q;
  gn_laddr_t                     block_addr_q;
  logic      [LinkBlockBits-1:0] block_q;

  // ==========================================================================
  // First flit of a block
  // ==========================================================================

  col_t                          lanes;
  col_t                          first_col_row0;
  col_t                          first_col_row1;
  logic                          row0_has;
  logic                          row1_has;
  logic                          block_empty;

  assign lanes = ColBits'(lanes_i);
  assign first_col_row0 = (split_i && row_par_i != dir_i) ? col_t'(ChunkLanes) : '0;
  assign first_col_row1 = (split_i && (row_par_i ^ stride_par_i) != dir_i) ? col_t'(ChunkLanes) : '0;
  assign row0_has = first_col_row0 < lanes;
  assign row1_has = first_col_row1 < lanes && rows_i > 16'd1;
  assign block_empty = !row0_has && !row1_has;

  // ==========================================================================
  // Next flit
  // ==========================================================================

  col_t col_step;
  logic chunk_cross;
  logic row_stay;
  logic par_next;
  col_t first_col_next;
  logic next_row_has;
  logic next_row_in;
  logic skip_row_in;
  logic stream_end;
  logic block_end;

  assign col_step = col_q + col_t'(LinkLanes);
  assign chunk_cross = split_i && col_step[4:0] == '0;
  assign row_stay = chunk_cross ? (col_step + col_t'(ChunkLanes)) < lanes : col_step < lanes;
  assign par_next = par_q ^ stride_par_i;
  assign first_col_next = (split_i && par_next != dir_i) ? col_t'(ChunkLanes) : '0;
  assign next_row_has = first_col_next < lanes;
  assign next_row_in = 17'(row_q) + 17'd1 < 17'(rows_i);
  assign skip_row_in = 17'(row_q) + 17'd2 < 17'(rows_i);
  assign block_end = !row_stay && !(next_row_in && next_row_has) && !(!next_row_has && skip_row_in);
  assign stream_end = block_end && 5'(block_q) + 5'd1 >= 5'(blocks_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= 1'b0;
      row_q        <= '0;
      col_q        <= '0;
      par_q        <= 1'b0;
      row_addr_q   <= '0;
      block_addr_q <= '0;
      block_q      <= '0;
    end else if (clear_i) begin
      valid_q      <= 1'b0;
    end else if (start_i) begin
      valid_q      <= blocks_i != '0 && !block_empty;
      row_q        <= row0_has ? 16'd0 : 16'd1;
      col_q        <= row0_has ? first_col_row0 : first_col_row1;
      par_q        <= row0_has ? row_par_i : row_par_i ^ stride_par_i;
      row_addr_q   <= row0_has ? dst_base_i : dst_base_i + dst_stride_i;
      block_addr_q <= dst_base_i;
      block_q      <= '0;
    end else if (step_i && valid_q) begin
      if (row_stay) begin
        col_q <= chunk_cross ? col_step + col_t'(ChunkLanes) : col_step;
      end else if (!block_end && next_row_has) begin
        row_q      <= row_q + 16'd1;
        col_q      <= first_col_next;
        par_q      <= par_next;
        row_addr_q <= row_addr_q + dst_stride_i;
      end else if (!block_end) begin
        // the next row holds no chunk of this direction, so its successor does
        row_q      <= row_q + 16'd2;
        col_q      <= '0;
        row_addr_q <= row_addr_q + (dst_stride_i << 1);
      end else if (stream_end) begin
        valid_q <= 1'b0;
      end else begin
        block_q <= block_q + 1'b1;
        block_addr_q <= block_addr_q + dst_step_i;
        row_q <= row0_has ? 16'd0 : 16'd1;
        col_q <= row0_has ? first_col_row0 : first_col_row1;
        par_q <= row0_has ? row_par_i : row_par_i ^ stride_par_i;
        row_addr_q   <= row0_has ? block_addr_q + dst_step_i
                                 : block_addr_q + dst_step_i + dst_stride_i;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  col_t remaining;

  assign remaining = lanes - col_q;
  assign valid_o = valid_q;
  assign mask_o = (remaining >= col_t'(LinkLanes)) ? '1 : ~(8'hFF << remaining[2:0]);
  assign last_o = stream_end;
  assign block_last_o = block_end;
  assign chunk_end_o = !row_stay || chunk_cross;
  assign block_o = block_q;
  assign addr_o = row_addr_q + (gn_laddr_t'(col_q) << osize_log2_i);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_col_in_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q |-> col_q < lanes);

  a_row_in_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q |-> row_q < rows_i);
`endif

endmodule
