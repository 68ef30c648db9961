// ============================================================================
// probe_nomodel.v : gn_gate_probe with a cell that has no model
// ============================================================================

module gn_gate_probe(clk_i, rst_ni, in_valid_i, in_data_i, out_valid_o, out_data_o);
  input clk_i;
  input rst_ni;
  input in_valid_i;
  input [1:0] in_data_i;
  output out_valid_o;
  output [1:0] out_data_o;
  wire valid_n;
  wire [1:0] data_n;
  wire one;
  TIEHIx1_ASAP7_75t_R tie (.H(one));
  NOR2x1_ASAP7_75t_R valid_nor (.A(in_valid_i), .B(out_valid_o), .Y(valid_n));
  DFFASRHQNx9_ASAP7_75t_R valid_q (.CLK(clk_i), .D(valid_n), .RESETN(one), .SETN(rst_ni), .QN(out_valid_o));
  INVx1_ASAP7_75t_R data_inv_0 (.A(in_data_i[0]), .Y(data_n[0]));
  INVx1_ASAP7_75t_R data_inv_1 (.A(in_data_i[1]), .Y(data_n[1]));
  DFFHQNx1_ASAP7_75t_R data_q_0 (.CLK(clk_i), .D(data_n[0]), .QN(out_data_o[0]));
  DFFHQNx1_ASAP7_75t_R data_q_1 (.CLK(clk_i), .D(data_n[1]), .QN(out_data_o[1]));
endmodule
