// ============================================================================
// gn_pu_vec_rsp.sv : one buffer read stream of the VECTOR pass
// ============================================================================

module gn_pu_vec_rsp
  import gn_pkg::*;
  import gn_seq_pkg::*;
#(
    parameter int unsigned Depth      = 8,
    parameter int unsigned WindowBits = 512,
    parameter int unsigned Held       = 0
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  logic                      stop_i,
    // requests
    input  logic                      grant_i,
    input  logic [               3:0] column_i,
    output logic                      credit_ok_o,
    // buffer responses
    input  logic                      rsp_valid_i,
    input  logic [BufRowDataBits-1:0] rsp_rdata_i,
    input  logic                      rsp_double_i,
    // windows in request order
    output logic                      out_valid_o,
    input  logic                      out_ready_i,
    output logic [    WindowBits-1:0] out_window_o,
    output logic                      busy_o
);

  localparam int unsigned OffsetDepth = 4;
  localparam int unsigned CountBits = $clog2(Depth + 1);

  typedef struct packed {
    logic                  double_error;
    logic [WindowBits-1:0] window;
  } rsp_t;

  // ==========================================================================
  // Column of each request
  // ==========================================================================

  // The window starts at the 16-byte column of the request, so the elements
  // of one group sit at the bottom.
  logic [3:0] column_head;
  logic       column_valid;
  logic       column_ready;
  logic [2:0] column_count;

  gn_fifo #(
      .T    (logic [3:0]),
      .Depth(OffsetDepth)
  ) u_column (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (grant_i),
      .in_ready_o (column_ready),
      .in_i       (column_i),
      .out_valid_o(column_valid),
      .out_ready_i(rsp_valid_i),
      .out_o      (column_head),
      .count_o    (column_count)
  );

  // ==========================================================================
  // Response FIFO
  // ==========================================================================

  logic [BufRowDataBits+WindowBits-1:0] padded;
  rsp_t                                 fifo_in;
  rsp_t                                 fifo_out;
  logic                                 fifo_push;
  logic                                 fifo_ready;
  logic [                CountBits-1:0] fifo_count;
  logic [                          2:0] in_flight_q;

  assign padded = {{WindowBits{1'b0}}, rsp_rdata_i};
  assign fifo_in = '{
          double_error: rsp_double_i,
          window: WindowBits'(padded >> {column_head, 7'b0})
      };
  assign fifo_push = rsp_valid_i && !stop_i && !clear_i;

  gn_fifo #(
      .T    (rsp_t),
      .Depth(Depth)
  ) u_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (stop_i || clear_i),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_ready),
      .in_i       (fifo_in),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_o      (fifo_out),
      .count_o    (fifo_count)
  );

  // reads in flight are never cleared, their responses are dropped during a stop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 3'(grant_i) - 3'(rsp_valid_i);
    end
  end

  // Held counts the requests that the sender keeps in registers ahead of
  // the grant, which the credit must leave room for.
  assign credit_ok_o  = 32'(fifo_count) + 32'(in_flight_q) + Held < Depth;
  assign out_window_o = fifo_out.window;
  assign busy_o       = out_valid_o || (in_flight_q != '0);

  logic unused_rsp;
  assign unused_rsp = ^{column_count, fifo_out.double_error};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> column_valid);

  a_response_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_push |-> fifo_ready);

  a_column_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> column_ready);
`endif

endmodule
