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
    output piece_t                        wr_piece_o
);

  // ==========================================================================
  // Tag fields
  // ==========================================================================

  gn_laddr_t       tag_addr;
  logic      [6:0] tag_bytes;
  logic      [4:0] tag_lanes;
  logic      [4:0] tag_valid_lanes;
  logic            tag_last;

  assign tag_addr        = vec_out_tag_i[31:0];
  assign tag_bytes       = vec_out_tag_i[38:32];
  assign tag_lanes       = vec_out_tag_i[44:40];
  assign tag_valid_lanes = vec_out_tag_i[49:45];
  assign tag_last        = vec_out_tag_i[50];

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

  assign data = vec_out_bytes_i & keep;

  // ==========================================================================
  // Pieces
  // ==========================================================================

  // A column entry leaves one byte per piece, so a group takes 16 pieces and
  // two of them share a beat in the coalescer.
  logic       column;
  logic [3:0] column_byte_q;
  logic       column_end;

  assign column     = y_layout_i == YLayoutColumn;
  assign column_end = column_byte_q == 4'(tag_lanes - 5'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_byte_q <= '0;
    end else if (stop_i || clear_i) begin
      column_byte_q <= '0;
    end else if (column && wr_valid_o && wr_ready_i) begin
      column_byte_q <= column_end ? '0 : column_byte_q + 1'b1;
    end
  end

  assign wr_valid_o      = vec_out_valid_i && !stop_i;
  assign vec_out_ready_o = (wr_ready_i && (!column || column_end)) || stop_i;

  always_comb begin
    wr_piece_o = '{addr: tag_addr, nbytes: tag_bytes, data: data, last: tag_last};
    if (column) begin
      wr_piece_o.addr   = tag_addr + {23'd0, column_byte_q, 5'd0};
      wr_piece_o.nbytes = 7'd1;
      wr_piece_o.data   = HbmDataBits'(data[{2'd0, column_byte_q, 3'd0}+:8]);
      wr_piece_o.last   = tag_last && column_end;
    end
  end

  logic unused_tag;
  assign unused_tag = ^{vec_out_tag_i[63:51], vec_out_tag_i[39]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_piece_fits_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o |-> wr_piece_o.nbytes <= 7'(BeatBytes) && wr_piece_o.nbytes != '0);

  a_column_sixteen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o && column |-> tag_lanes == 5'd16);

  a_piece_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o && !wr_ready_i && !stop_i && !clear_i |=> wr_valid_o && $stable(
      wr_piece_o
  ));
`endif

endmodule
