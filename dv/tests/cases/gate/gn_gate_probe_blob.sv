// ============================================================================
// gn_gate_probe_blob.sv : probe with an output the rule cannot class
// ============================================================================

module gn_gate_probe_blob (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    output logic out_blob_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_blob_o <= 1'b0;
    end else begin
      out_blob_o <= in_valid_i;
    end
  end

endmodule
