// ============================================================================
// gn_link_repeater.sv : repeater flops of one link between tiles
// ============================================================================

// Only the valid and credit bits are reset. The flit data bits are not, so a
// flit in flight when rst_ni falls is dropped with its valid bit.
module gn_link_repeater #(
    parameter type req_t = gn_pkg::gn_link_req_t,
    parameter type rsp_t = gn_pkg::gn_link_rsp_t
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  req_t req_i,
    output req_t req_o,
    input  rsp_t rsp_i,
    output rsp_t rsp_o
);

  logic valid_q;
  logic credit_q;
  req_t data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      credit_q <= 1'b0;
    end else begin
      valid_q  <= req_i.valid;
      credit_q <= rsp_i.credit;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= req_i;
  end

  always_comb begin
    req_o        = data_q;
    req_o.valid  = valid_q;
    rsp_o        = '0;
    rsp_o.credit = credit_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_quiet_after_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !req_o.valid && !rsp_o.credit);
`endif

endmodule
