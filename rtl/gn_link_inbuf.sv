// ============================================================================
// gn_link_inbuf.sv : link input buffer and credit return
// ============================================================================

module gn_link_inbuf
  import gn_pkg::*;
#(
    parameter type req_t  = gn_link_req_t,
    parameter type rsp_t  = gn_link_rsp_t,
    parameter type flit_t = gn_link_flit_t,

    localparam int unsigned CountBits = $clog2(LinkCreditDepth + 1)
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  req_t  link_req_i,
    output rsp_t  link_rsp_o,
    output logic  head_valid_o,
    output flit_t head_o,
    input  logic  pop_i,
    output logic  empty_o
);

  logic                 in_ready;
  logic [CountBits-1:0] count;
  logic                 credit_q;

  // ==========================================================================
  // Buffer
  // ==========================================================================

  // The sender holds a credit for every free entry, so in_ready is never low
  // while a flit arrives. It is left unused to keep the push unconditional.
  gn_fifo #(
      .T    (flit_t),
      .Depth(LinkCreditDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (link_req_i.valid),
      .in_ready_o (in_ready),
      .in_i       (link_req_i.flit),
      .out_valid_o(head_valid_o),
      .out_ready_i(pop_i),
      .out_o      (head_o),
      .count_o    (count)
  );

  assign empty_o = count == '0;

  // ==========================================================================
  // Credit return
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= pop_i && head_valid_o;
    end
  end

  always_comb begin
    link_rsp_o        = '0;
    link_rsp_o.credit = credit_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_flit_into_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_req_i.valid |-> in_ready);

  a_pop_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o);
`endif

endmodule
