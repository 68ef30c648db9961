// ============================================================================
// gn_vec_delay.sv : valid-qualified pipeline delay line
// ============================================================================

module gn_vec_delay #(
    parameter type         data_t = logic,
    parameter int unsigned Depth  = 1
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  valid_i,
    input  data_t data_i,
    output logic  valid_o,
    output data_t data_o
);

  logic  [Depth-1:0] valid_q;
  data_t             data_q  [Depth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= Depth'({valid_q, valid_i});
    end
  end

  // data registers load only under their valid, as in the FP32 units
  always_ff @(posedge clk_i) begin
    if (valid_i) data_q[0] <= data_i;
    for (int unsigned i = 1; i < Depth; i++) begin
      if (valid_q[i-1]) data_q[i] <= data_q[i-1];
    end
  end

  assign valid_o = valid_q[Depth-1];
  assign data_o  = data_q[Depth-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  if (Depth < 1) begin : gen_depth_check
    $error("gn_vec_delay needs a depth of at least one");
  end
`endif

endmodule
