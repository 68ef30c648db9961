// ============================================================================
// probe_apb_loud.v : gn_gate_probe_apb with PREADY tied high
// ============================================================================

module gn_gate_probe_apb(clk_i, rst_ni, apb_req_i, apb_rsp_o);
  input clk_i;
  input rst_ni;
  input [57:0] apb_req_i;
  output [33:0] apb_rsp_o;
  wire one;
  wire zero;
  TIEHIx1_ASAP7_75t_R tie_hi (.H(one));
  TIELOx1_ASAP7_75t_R tie_lo (.L(zero));
  assign apb_rsp_o[33] = one;
  assign apb_rsp_o[32:0] = {33{zero}};
endmodule
