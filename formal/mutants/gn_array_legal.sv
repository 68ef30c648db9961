// ============================================================================
// gn_array_legal.sv : legal array step order for mutant proofs
// ============================================================================

module gn_array_legal
  import gn_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         step_valid_i,
    input  logic         step_ready_o,
    input  gn_step_ctl_t step_ctl_i,
    output logic         legal_o
);

  logic fire;
  logic open_q;

  assign fire = step_valid_i && step_ready_o;

  // an OS tile is open from its first step until its last
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (fire) begin
      open_q <= !step_ctl_i.is_mode && !step_ctl_i.last;
    end
  end

  // OS steps after the first belong to the open tile
  assign legal_o = !step_valid_i || step_ctl_i.is_mode || step_ctl_i.first || open_q;

endmodule
