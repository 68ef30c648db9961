// ============================================================================
// probe_blob.v : gn_gate_probe_blob with a reset flop
// ============================================================================

module gn_gate_probe_blob(clk_i, rst_ni, in_valid_i, out_blob_o);
  input clk_i;
  input rst_ni;
  input in_valid_i;
  output out_blob_o;
  wire valid_n;
  wire one;
  TIEHIx1_ASAP7_75t_R tie (.H(one));
  INVx1_ASAP7_75t_R valid_inv (.A(in_valid_i), .Y(valid_n));
  DFFASRHQNx1_ASAP7_75t_R valid_q (.CLK(clk_i), .D(valid_n), .RESETN(one), .SETN(rst_ni), .QN(out_blob_o));
endmodule
