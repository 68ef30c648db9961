// ============================================================================
// gn_pu_vec_row_norm.sv : RMSNORM scalar step of the row engine
// ============================================================================

module gn_pu_vec_row_norm
  import gn_vec_pkg::*;
  import gn_pu_vec_row_pkg::*;
#(
    localparam int unsigned RowBits = RowIndexBits
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [        31:0] eps_i,
    // RECIP(nf) of each row from the special-function unit of lane 0
    input  logic                len_valid_i,
    input  logic [ RowBits-1:0] len_row_i,
    input  logic                sfu_valid_i,
    input  logic [Fp32Bits-1:0] sfu_y_i,
    // sum of squares of a row from the tree
    input  logic                tree_valid_i,
    input  logic [Fp32Bits-1:0] tree_sum_i,
    input  logic [ RowBits-1:0] tree_row_i,
    // RSQRT(v) of the row
    output logic                gain_valid_o,
    output logic [ RowBits-1:0] gain_row_o,
    output logic [Fp32Bits-1:0] gain_o
);

  // ==========================================================================
  // RECIP of the length
  // ==========================================================================

  logic                     recip_valid;
  logic [RowBits-1:0]       recip_row;
  logic [ RowMax-1:0][31:0] recip_q;

  gn_vec_delay #(
      .data_t(logic [RowBits-1:0]),
      .Depth (SfuLatency)
  ) u_recip_row (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(len_valid_i),
      .data_i (len_row_i),
      .valid_o(recip_valid),
      .data_o (recip_row)
  );

  always_ff @(posedge clk_i) begin
    if (sfu_valid_i) begin
      recip_q[recip_row] <= sfu_y_i;
    end
  end

  // ==========================================================================
  // Variance and RSQRT
  // ==========================================================================

  // v = fma(Q, RECIP(nf), EPS), then g = RSQRT(v) on lane 0
  logic               var_valid;
  logic [       31:0] var_value;
  logic [RowBits-1:0] var_row;
  logic               var_row_valid;
  logic               rsqrt_row_valid;
  logic [RowBits-1:0] tree_row;

  assign tree_row = tree_row_i;

  gn_vec_side_t unused_side;

  gn_vec_fma u_var (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .valid_i (tree_valid_i),
      .a_i     (tree_sum_i),
      .b_i     (recip_q[tree_row]),
      .c_i     (eps_i),
      .valid_o (var_valid),
      .result_o(var_value),
      .side_o  (unused_side)
  );

  gn_vec_delay #(
      .data_t(logic [RowBits-1:0]),
      .Depth (FmaStages)
  ) u_var_row (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(tree_valid_i),
      .data_i (tree_row),
      .valid_o(var_row_valid),
      .data_o (var_row)
  );

  gn_vec_rsqrt u_rsqrt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(var_valid),
      .a_i    (var_value),
      .valid_o(gain_valid_o),
      .y_o    (gain_o)
  );

  gn_vec_delay #(
      .data_t(logic [RowBits-1:0]),
      .Depth (RsqrtLatency)
  ) u_rsqrt_row (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(var_valid),
      .data_i (var_row),
      .valid_o(rsqrt_row_valid),
      .data_o (gain_row_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_sfu_result_tagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sfu_valid_i == recip_valid);

  a_recip_before_tree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_valid_i |-> !(recip_valid && recip_row == tree_row));

  a_scalar_rows_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      var_row_valid == var_valid && rsqrt_row_valid == gain_valid_o);
`endif

endmodule
