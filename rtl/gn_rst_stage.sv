// ============================================================================
// gn_rst_stage.sv : reset stage at a block entry
// ============================================================================

// The input comes from a flop of the reset tree on the same clock, so one
// stage is enough and its recovery and removal are timed.
module gn_rst_stage (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= 1'b0;
    end else begin
      stage_q <= 1'b1;
    end
  end

  assign rst_no = stage_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no);

  a_release_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(rst_no) |-> $past(rst_ni));
`endif

endmodule
