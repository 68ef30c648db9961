// ============================================================================
// gn_link_credit.sv : credit counter of one link output channel
// ============================================================================

module gn_link_credit
  import gn_pkg::*;
#(
    localparam int unsigned CountBits = $clog2(LinkCreditDepth + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 spend_i,
    input  logic                 return_i,
    output logic                 available_o,
    output logic                 full_o,
    output logic [CountBits-1:0] count_o
);

  localparam logic [CountBits-1:0] Depth = CountBits'(LinkCreditDepth);

  logic [CountBits-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= Depth;
    end else if (spend_i && !return_i) begin
      count_q <= count_q - 1'b1;
    end else if (return_i && !spend_i) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign available_o = count_q != '0;
  assign full_o      = count_q == Depth;
  assign count_o     = count_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_spend_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spend_i |-> count_q != '0);

  a_return_to_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) return_i |-> count_q != Depth);

  a_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= Depth);
`endif

endmodule
