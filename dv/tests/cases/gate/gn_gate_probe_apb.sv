// ============================================================================
// gn_gate_probe_apb.sv : APB response port read by the reset check self-test
// ============================================================================

module gn_gate_probe_apb
  import gn_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  gn_apb_req_t apb_req_i,
    output gn_apb_rsp_t apb_rsp_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_rsp_o <= '0;
    end else begin
      apb_rsp_o.pready  <= apb_req_i.psel;
      apb_rsp_o.prdata  <= '0;
      apb_rsp_o.pslverr <= 1'b0;
    end
  end

endmodule
