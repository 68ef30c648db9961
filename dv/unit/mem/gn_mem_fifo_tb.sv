// ============================================================================
// gn_mem_fifo_tb.sv : flop FIFO test harness, depths five and one
// ============================================================================

module gn_mem_fifo_tb (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [1:0]       clear_i,
    input  logic [1:0]       in_valid_i,
    output logic [1:0]       in_ready_o,
    input  logic [1:0][31:0] in_i,
    output logic [1:0]       out_valid_o,
    input  logic [1:0]       out_ready_i,
    output logic [1:0][31:0] out_o,
    output logic [1:0][ 2:0] count_o
);

  logic [0:0] single_count;

  gn_fifo #(
      .T    (logic [31:0]),
      .Depth(5)
  ) u_five (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i[0]),
      .in_valid_i (in_valid_i[0]),
      .in_ready_o (in_ready_o[0]),
      .in_i       (in_i[0]),
      .out_valid_o(out_valid_o[0]),
      .out_ready_i(out_ready_i[0]),
      .out_o      (out_o[0]),
      .count_o    (count_o[0])
  );

  gn_fifo #(
      .T    (logic [31:0]),
      .Depth(1)
  ) u_one (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i[1]),
      .in_valid_i (in_valid_i[1]),
      .in_ready_o (in_ready_o[1]),
      .in_i       (in_i[1]),
      .out_valid_o(out_valid_o[1]),
      .out_ready_i(out_ready_i[1]),
      .out_o      (out_o[1]),
      .count_o    (single_count)
  );

  assign count_o[1] = {2'b00, single_count};

endmodule
