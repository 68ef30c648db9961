// ============================================================================
// gn_array_skew.sv : step control line and operand edge skew
// ============================================================================

module gn_array_skew
  import gn_pkg::*;
#(
    parameter  gn_pkg::gn_cfg_t Cfg        = gn_pkg::GnCfgFull,
    parameter  type             step_ctl_t = gn_pkg::gn_step_ctl_t,
    parameter  int unsigned     LineLen    = 2 * Cfg.array_dim + 3,
    localparam int unsigned     MaxGroups  = 4,
    localparam int unsigned     ByteBits   = 8
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  step_i,
    input  step_ctl_t                                             step_ctl_i,
    input  logic      [MaxGroups*Cfg.array_dim-1:0][ByteBits-1:0] w_i,
    input  logic      [          Cfg.array_dim-1:0][ByteBits-1:0] a_i,
    output logic      [                LineLen-1:0]               line_valid_o,
    output step_ctl_t [                LineLen-1:0]               line_ctl_o,
    output logic      [MaxGroups*Cfg.array_dim-1:0][ByteBits-1:0] w_o,
    output logic      [          Cfg.array_dim-1:0][ByteBits-1:0] a_o
);

  localparam int unsigned Dim = Cfg.array_dim;

  // ==========================================================================
  // Control line
  // ==========================================================================

  // Tap i holds the step accepted i + 1 cycles ago.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_o <= '0;
      line_ctl_o   <= '0;
    end else begin
      line_valid_o <= {line_valid_o[LineLen-2:0], step_i};
      line_ctl_o   <= {line_ctl_o[LineLen-2:0], step_ctl_i};
    end
  end

  // ==========================================================================
  // Operand delay lines
  // ==========================================================================

  // Lane i of a group leaves after i + 1 cycles, in step with tap i.
  for (genvar lane = 0; lane < Dim; lane++) begin : gen_lane
    logic [lane:0][ByteBits-1:0] act_line_q;
    logic [MaxGroups-1:0][lane:0][ByteBits-1:0] weight_line_q;

    always_ff @(posedge clk_i) begin
      act_line_q[0] <= a_i[lane];
      for (int unsigned group = 0; group < MaxGroups; group++) begin
        weight_line_q[group][0] <= w_i[group*Dim+lane];
      end
      for (int unsigned stage = 1; stage <= lane; stage++) begin
        act_line_q[stage] <= act_line_q[stage-1];
        for (int unsigned group = 0; group < MaxGroups; group++) begin
          weight_line_q[group][stage] <= weight_line_q[group][stage-1];
        end
      end
    end

    assign a_o[lane] = act_line_q[lane];
    for (genvar group = 0; group < MaxGroups; group++) begin : gen_group
      assign w_o[group*Dim+lane] = weight_line_q[group][lane];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // only the three defined shapes enter the array
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_i |-> step_ctl_i.shape inside {ShapeQuarter, ShapeHalf, ShapeFull});
`endif

endmodule
