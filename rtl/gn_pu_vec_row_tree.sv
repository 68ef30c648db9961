// ============================================================================
// gn_pu_vec_row_tree.sv : fixed-order sum of the row partials
// ============================================================================

module gn_pu_vec_row_tree
  import gn_vec_pkg::*;
#(
    parameter int unsigned Lanes    = 16,
    parameter int unsigned Partials = 128,
    parameter int unsigned RowBits  = 4
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              flush_i,
    // partials of one row, read in place
    input  logic                              in_full_i,
    input  logic [Partials-1:0][Fp32Bits-1:0] in_partial_i,
    input  logic [ RowBits-1:0]               in_row_i,
    output logic                              in_release_o,
    // one cycle per row, taken as it comes
    output logic                              out_valid_o,
    output logic [Fp32Bits-1:0]               out_sum_o,
    output logic [ RowBits-1:0]               out_row_o,
    output logic                              busy_o
);

  localparam int unsigned Levels = $clog2(Partials);

  // ==========================================================================
  // Levels
  // ==========================================================================

  // Level l combines partial p with p + w for w = 64 >> l, each level with
  // enough adders to take a row in four cycles, so rows follow each other
  // through the levels.
  logic [  Levels:0]                             full;
  logic [  Levels:0]                             release_row;
  logic [  Levels:0][Partials-1:0][Fp32Bits-1:0] value;
  logic [  Levels:0][ RowBits-1:0]               row;
  logic [Levels-1:0]                             level_busy;

  assign full[0]             = in_full_i;
  assign value[0]            = in_partial_i;
  assign row[0]              = in_row_i;
  assign in_release_o        = release_row[0];
  assign release_row[Levels] = full[Levels];

  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Width = Partials >> (level + 1);
    localparam int unsigned Adders = (Width < Lanes) ? ((Width < 4) ? 1 : Width / 4) : Lanes;

    logic [Width-1:0][Fp32Bits-1:0] level_value;

    gn_pu_vec_row_level #(
        .Width  (Width),
        .Adders (Adders),
        .RowBits(RowBits)
    ) u_level (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .flush_i      (flush_i),
        .in_full_i    (full[level]),
        .in_value_i   (value[level][2*Width-1:0]),
        .in_row_i     (row[level]),
        .in_release_o (release_row[level]),
        .out_full_o   (full[level+1]),
        .out_value_o  (level_value),
        .out_row_o    (row[level+1]),
        .out_release_i(release_row[level+1]),
        .busy_o       (level_busy[level])
    );

    assign value[level+1] = (Partials * Fp32Bits)'(level_value);
  end

  assign out_valid_o = full[Levels];
  assign out_sum_o   = value[Levels][0];
  assign out_row_o   = row[Levels];
  assign busy_o      = level_busy != '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_result_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |=> !out_valid_o);
`endif

endmodule
