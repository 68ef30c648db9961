// ============================================================================
// gn_gate_probe.sv : sticky valid flag read by the reset check self-test
// ============================================================================

module gn_gate_probe (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       in_valid_i,
    input  logic [1:0] in_data_i,
    output logic       out_valid_o,
    output logic [1:0] out_data_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= out_valid_o || in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    out_data_o <= in_data_i;
  end

endmodule
