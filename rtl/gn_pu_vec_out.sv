// ============================================================================
// gn_pu_vec_out.sv : VECTOR results to write pieces
// ============================================================================

module gn_pu_vec_out
  import gn_pkg::*;
#(
    parameter type piece_t = gn_wr_piece_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic                          stop_i,
    input  gn_ylayout_e                   y_layout_i,
    input  logic        [            1:0] y_log2_i,
    // converted lanes
    input  logic                          vec_out_valid_i,
    output logic                          vec_out_ready_o,
    input  logic        [HbmDataBits-1:0] vec_out_bytes_i,
    input  logic        [           63:0] vec_out_tag_i,
    // write coalescer
    output logic                          wr_valid_o,
    input  logic                          wr_ready_i,
    output piece_t                        wr_piece_o,
    output logic                          busy_o
);

  // ==========================================================================
  // Input queue
  // ==========================================================================

  // The lanes' results enter a two-entry queue and the pieces leave from a
  // register, so neither handshake nor the item settings reach an output in
  // the same cycle.
  typedef struct packed {
    logic [HbmDataBits-1:0] bytes;
    logic [63:0]            tag;
  } result_t;

  result_t    in_result;
  result_t    result;
  logic       result_valid;
  logic       result_pop;
  logic [1:0] unused_count;
  logic       flush;

  assign flush     = stop_i || clear_i;
  assign in_result = '{bytes: vec_out_bytes_i, tag: vec_out_tag_i};

  gn_fifo #(
      .T    (result_t),
      .Depth(2)
  ) u_result (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush),
      .in_valid_i (vec_out_valid_i),
      .in_ready_o (vec_out_ready_o),
      .in_i       (in_result),
      .out_valid_o(result_valid),
      .out_ready_i(result_pop),
      .out_o      (result),
      .count_o    (unused_count)
  );

  // ==========================================================================
  // Tag fields
  // ==========================================================================

  gn_laddr_t       tag_addr;
  logic      [6:0] tag_bytes;
  logic      [4:0] tag_lanes;
  logic      [4:0] tag_valid_lanes;
  logic            tag_last;

  assign tag_addr        = result.tag[31:0];
  assign tag_bytes       = result.tag[38:32];
  assign tag_lanes       = result.tag[44:40];
  assign tag_valid_lanes = result.tag[49:45];
  assign tag_last        = result.tag[50];

  // ==========================================================================
  // Lanes past the valid length
  // ==========================================================================

  logic [HbmDataBits-1:0] keep;
  logic [HbmDataBits-1:0] data;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < HbmDataBits / 8; byte_index++) begin
      keep[8*byte_index+:8] = {8{(7'(byte_index) >> y_log2_i) < 7'(tag_valid_lanes)}};
    end
  end

  assign data = result.bytes & keep;

  // ==========================================================================
  // Pieces
  // ==========================================================================

  // A column entry leaves one byte per piece, so a group takes 16 pieces and
  // two of them share a beat in the coalescer.
  logic       column;
  logic [3:0] column_byte_q;
  logic       column_end;
  logic       piece_valid_q;
  logic       piece_load;
  piece_t     piece;

  assign column     = y_layout_i == YLayoutColumn;
  assign column_end = column_byte_q == 4'(tag_lanes - 5'd1);
  assign piece_load = result_valid && !flush && (!piece_valid_q || wr_ready_i);
  assign result_pop = piece_load && (!column || column_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_byte_q <= '0;
    end else if (flush) begin
      column_byte_q <= '0;
    end else if (column && piece_load) begin
      column_byte_q <= column_end ? '0 : column_byte_q + 1'b1;
    end
  end

  always_comb begin
    piece = '{addr: tag_addr, nbytes: tag_bytes, data: data, last: tag_last};
    if (column) begin
      piece.addr   = tag_addr + {23'd0, column_byte_q, 5'd0};
      piece.nbytes = 7'd1;
      piece.data   = HbmDataBits'(data[{2'd0, column_byte_q, 3'd0}+:8]);
      piece.last   = tag_last && column_end;
    end
  end

  // ==========================================================================
  // Piece register
  // ==========================================================================

  // A piece is held across a stop until the write engine takes it, which a
  // stopped engine does at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      piece_valid_q <= 1'b0;
    end else if (clear_i) begin
      piece_valid_q <= 1'b0;
    end else if (piece_load) begin
      piece_valid_q <= 1'b1;
    end else if (wr_ready_i) begin
      piece_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_piece_o <= '0;
    end else if (piece_load) begin
      wr_piece_o <= piece;
    end
  end

  assign wr_valid_o = piece_valid_q;
  assign busy_o     = result_valid || piece_valid_q;

  logic unused_tag;
  assign unused_tag = ^{result.tag[63:51], result.tag[39], unused_count};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_piece_fits_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o |-> wr_piece_o.nbytes <= 7'(BeatBytes) && wr_piece_o.nbytes != '0);

  // heads shorter than 32 elements give column groups of fewer lanes
  a_column_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid && column |-> tag_lanes inside {[5'd1 : 5'd16]});

  a_piece_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o && !wr_ready_i && !clear_i |=> wr_valid_o && $stable(
      wr_piece_o
  ));
`endif

endmodule
