// ============================================================================
// gn_seq_walk.sv : epilogue vector loop over tiles, rows and columns
// ============================================================================

module gn_seq_walk
  import gn_pkg::*;
  import gn_seq_pkg::*;
#(
    parameter gn_cfg_t Cfg = GnCfgFull,

    localparam int unsigned Lanes = Cfg.vec_lanes
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           start_i,
    input  logic                           stop_i,
    input  gn_seq_job_t                    job_i,
    input  logic                           advance_i,
    output logic                           valid_o,
    output logic        [ SeqTileBits-1:0] tile_o,
    output logic        [  SeqRowBits-1:0] row_o,
    output logic        [SeqOctetBits-1:0] vector_o,
    output logic        [    SeqNBits-1:0] col_o,
    output logic        [             4:0] cols_valid_o,
    output logic                           tile_end_o,
    output logic                           item_end_o,
    output logic        [ BufAddrBits-1:0] resid_addr_o,
    output gn_laddr_t                      y_addr_o
);

  localparam int unsigned LaneIdxBits = $clog2(Lanes);

  logic      [   SeqNBits-1:0] tile_col_q;
  logic      [     SeqNBits:0] tile_next;
  logic      [     SeqNBits:0] tile_limit;
  logic      [     SeqNBits:0] remaining;
  logic                        row_end;
  logic      [BufAddrBits-1:0] resid_row_q;
  gn_laddr_t                   y_row_q;
  logic      [            1:0] rsize_log2;

  // ==========================================================================
  // Loop position
  // ==========================================================================

  assign col_o = tile_col_q + SeqNBits'({vector_o, LaneIdxBits'(0)});
  assign tile_next = (SeqNBits + 1)'(tile_col_q) + (SeqNBits + 1)'(job_i.tile_cols);
  assign tile_limit = (tile_next > (SeqNBits + 1)'(job_i.ns))
                      ? (SeqNBits + 1)'(job_i.ns) : tile_next;
  assign remaining = tile_limit - (SeqNBits + 1)'(col_o);
  assign row_end = remaining <= (SeqNBits + 1)'(Lanes);

  assign cols_valid_o = row_end ? 5'(remaining) : 5'(Lanes);
  assign tile_end_o = row_end && (row_o == job_i.m - 1'b1);
  assign item_end_o = tile_end_o && (tile_o == job_i.tiles - 1'b1);

  assign rsize_log2 = job_i.residual_bf16 ? 2'd1 : 2'd2;
  assign resid_addr_o = resid_row_q + BufAddrBits'(col_o << rsize_log2);
  assign y_addr_o = y_row_q + (gn_laddr_t'(col_o) << job_i.osize_log2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o     <= 1'b0;
      tile_o      <= '0;
      row_o       <= '0;
      vector_o    <= '0;
      tile_col_q  <= '0;
      resid_row_q <= '0;
      y_row_q     <= '0;
    end else if (start_i) begin
      valid_o     <= 1'b1;
      tile_o      <= '0;
      row_o       <= '0;
      vector_o    <= '0;
      tile_col_q  <= '0;
      resid_row_q <= job_i.r_base;
      y_row_q     <= job_i.y_addr;
    end else if (stop_i) begin
      valid_o <= 1'b0;
    end else if (advance_i && valid_o) begin
      if (!row_end) begin
        vector_o <= vector_o + 1'b1;
      end else begin
        vector_o <= '0;
        if (row_o != job_i.m - 1'b1) begin
          row_o       <= row_o + 1'b1;
          resid_row_q <= resid_row_q + job_i.r_row_bytes;
          y_row_q     <= y_row_q + job_i.y_stride;
        end else begin
          row_o       <= '0;
          resid_row_q <= job_i.r_base;
          y_row_q     <= job_i.y_addr;
          tile_o      <= tile_o + 1'b1;
          tile_col_q  <= tile_col_q + SeqNBits'(job_i.tile_cols);
          if (tile_o == job_i.tiles - 1'b1) begin
            valid_o <= 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_cols_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> cols_valid_o != '0);
`endif

endmodule
