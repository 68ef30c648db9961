// ============================================================================
// gn_array_combiner.sv : IS row group adder and row deskew
// ============================================================================

module gn_array_combiner
  import gn_pkg::*;
#(
    parameter gn_pkg::gn_cfg_t Cfg        = gn_pkg::GnCfgFull,
    parameter type             step_ctl_t = gn_pkg::gn_step_ctl_t,
    parameter int unsigned     LineLen    = 2 * Cfg.array_dim + 3
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic        [      LineLen-1:0]              line_valid_i,
    input  step_ctl_t   [      LineLen-1:0]              line_ctl_i,
    input  logic signed [Cfg.array_dim-1:0][AccBits-1:0] row_acc_i,
    output logic signed [Cfg.array_dim-1:0][AccBits-1:0] sum_o
);

  localparam int unsigned Dim = Cfg.array_dim;
  localparam int unsigned Quarter = Dim / 4;
  localparam int unsigned Half = Dim / 2;

  // Row m of a step leaves the last column Dim + m + 2 cycles after accept.
  localparam int unsigned EdgeTap = Dim + 1;

  typedef logic signed [AccBits-1:0] acc_t;

  // ==========================================================================
  // Owner of each edge row
  // ==========================================================================

  logic [Dim-1:0] row_half;
  logic [Dim-1:0] row_quarter;

  for (genvar row = 0; row < Dim; row++) begin : gen_owner
    localparam int unsigned HalfTap = EdgeTap + row % Half;
    localparam int unsigned QuarterTap = EdgeTap + row % Quarter;
    assign row_half[row] = line_valid_i[HalfTap] && line_ctl_i[HalfTap].is_mode &&
        line_ctl_i[HalfTap].shape == ShapeHalf;
    assign row_quarter[row] = line_valid_i[QuarterTap] && line_ctl_i[QuarterTap].is_mode &&
        line_ctl_i[QuarterTap].shape == ShapeQuarter;
  end

  // ==========================================================================
  // Stage 1: upper half onto lower half
  // ==========================================================================

  acc_t [Dim-1:0] pair_q;
  logic [Dim-1:0] pair_quarter_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned row = 0; row < Dim; row++) begin
      if (row < Half && (row_half[row] || row_quarter[row]))
        pair_q[row] <= row_acc_i[row] + row_acc_i[row+Half];
      else pair_q[row] <= row_acc_i[row];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pair_quarter_q <= '0;
    else pair_quarter_q <= row_quarter;
  end

  // ==========================================================================
  // Stage 2: second quarter onto first quarter
  // ==========================================================================

  acc_t [Dim-1:0] sum_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned row = 0; row < Dim; row++) begin
      if (row < Quarter && pair_quarter_q[row]) sum_q[row] <= pair_q[row] + pair_q[row+Quarter];
      else sum_q[row] <= pair_q[row];
    end
  end

  // ==========================================================================
  // Row deskew
  // ==========================================================================

  // Row m arrives m cycles after row 0 and is held Dim - 1 - m cycles.
  assign sum_o[Dim-1] = sum_q[Dim-1];

  for (genvar row = 0; row < Dim - 1; row++) begin : gen_deskew
    localparam int unsigned Depth = Dim - 1 - row;
    acc_t [Depth-1:0] delay_q;

    always_ff @(posedge clk_i) begin
      delay_q[0] <= sum_q[row];
      for (int unsigned stage = 1; stage < Depth; stage++) delay_q[stage] <= delay_q[stage-1];
    end

    assign sum_o[row] = delay_q[Depth-1];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // one step owns an edge row at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni) (row_half & row_quarter) == '0);
`endif

endmodule
