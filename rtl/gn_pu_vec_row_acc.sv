// ============================================================================
// gn_pu_vec_row_acc.sv : per-lane row accumulators
// ============================================================================

module gn_pu_vec_row_acc
  import gn_vec_pkg::*;
#(
    parameter int unsigned Lanes   = 16,
    parameter int unsigned Accs    = 8,
    parameter int unsigned RowBits = 4,
    parameter int unsigned ReadCycles = 3,

    localparam int unsigned AccBits = $clog2(Accs),
    localparam int unsigned Latency = FmaStages + 1
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                flush_i,
    // groups in, lanes past the valid length already +0
    input  logic                                in_valid_i,
    input  logic                                in_square_i,
    input  logic [     Lanes-1:0][Fp32Bits-1:0] in_x_i,
    input  logic [   AccBits-1:0]               in_acc_i,
    input  logic                                in_first_i,
    input  logic                                in_final_i,
    input  logic                                in_row_end_i,
    input  logic [      Accs-1:0]               in_unused_i,
    input  logic [   RowBits-1:0]               in_row_i,
    // partials of one row, held until released and read
    output logic                                row_valid_o,
    input  logic                                row_ready_i,
    output logic [Accs*Lanes-1:0][Fp32Bits-1:0] row_partial_o,
    output logic [   RowBits-1:0]               row_o,
    output logic                                busy_o
);

  typedef struct packed {
    logic [AccBits-1:0] acc;
    logic               final_op;
    logic               row_end;
    logic [Accs-1:0]    unused;
    logic [RowBits-1:0] row;
  } tag_t;

  // ==========================================================================
  // Sum of squares or plain sum per accumulator
  // ==========================================================================

  // A group reuses its accumulator eight groups later, after the FMA result
  // is back, so the accumulators never wait on their own result. Groups are
  // taken into flops first, because the multipliers of the FMAs fill the
  // cycle behind them.
  logic                                           in_valid_q;
  tag_t                                           in_tag_q;
  logic                                           in_square_q;
  logic                                           in_first_q;
  logic [  Lanes-1:0][Fp32Bits-1:0]               in_x_q;
  logic                                           done_valid;
  tag_t                                           done_tag;
  logic [  Lanes-1:0]                             fma_valid;
  logic [  Lanes-1:0][Fp32Bits-1:0]               fma_result;
  logic [   Accs-1:0][   Lanes-1:0][Fp32Bits-1:0] acc_q;
  logic [   Accs-1:0][   Lanes-1:0][Fp32Bits-1:0] stage_q;
  logic                                           stage_full_q;
  logic [RowBits-1:0]                             stage_row_q;
  logic                                           dropping;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      in_tag_q <= '{
          acc: in_acc_i,
          final_op: in_final_i,
          row_end: in_row_end_i,
          unused: in_unused_i,
          row: in_row_i
      };
      in_square_q <= in_square_i;
      in_first_q <= in_first_i;
      in_x_q <= in_x_i;
    end
  end

  gn_vec_delay #(
      .data_t(tag_t),
      .Depth (FmaStages)
  ) u_tag (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_q),
      .data_i (in_tag_q),
      .valid_o(done_valid),
      .data_o (done_tag)
  );

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    gn_vec_side_t unused_side;

    gn_vec_fma u_square (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (1'b1),
        .valid_i (in_valid_q),
        .a_i     (in_x_q[lane]),
        .b_i     (in_square_q ? in_x_q[lane] : Fp32One),
        .c_i     (in_first_q ? '0 : acc_q[in_tag_q.acc][lane]),
        .valid_o (fma_valid[lane]),
        .result_o(fma_result[lane]),
        .side_o  (unused_side)
    );
  end

  // ==========================================================================
  // Row staging
  // ==========================================================================

  // Results of a flushed row are still in the input flops and the FMAs, so
  // they are dropped until the pipeline is empty.
  logic [Latency-1:0] flushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushed_q <= '0;
    end else begin
      flushed_q <= {flushed_q[Latency-2:0], flush_i};
    end
  end

  assign dropping = flush_i || flushed_q != '0;

  always_ff @(posedge clk_i) begin
    if (done_valid) begin
      acc_q[done_tag.acc] <= fma_result;
    end
    if (done_valid && done_tag.final_op) begin
      stage_q[done_tag.acc] <= fma_result;
    end
    if (done_valid && done_tag.row_end) begin
      for (int unsigned index = 0; index < Accs; index++) begin
        if (done_tag.unused[index]) stage_q[index] <= '0;
      end
    end
  end

  // A finished row moves to the held file, which the tree reads, so the
  // staging file takes the next row while the tree works on this one. The
  // tree releases a row from a flop in its second read cycle, before its last
  // read, so the held file is rewritten only ReadCycles after the release.
  logic                                held_full_q;
  logic [   RowBits-1:0]               held_row_q;
  logic [Accs*Lanes-1:0][Fp32Bits-1:0] held_q;
  logic [ReadCycles-1:0]               reading_q;
  logic                                copy;

  assign copy = stage_full_q && !held_full_q && reading_q == '0 && !dropping;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_full_q <= 1'b0;
      stage_row_q  <= '0;
      held_full_q  <= 1'b0;
      held_row_q   <= '0;
      reading_q    <= '0;
    end else if (dropping) begin
      stage_full_q <= 1'b0;
      held_full_q  <= 1'b0;
      reading_q    <= '0;
    end else begin
      reading_q <= {reading_q[ReadCycles-2:0], row_ready_i};
      if (done_valid && done_tag.row_end) begin
        stage_full_q <= 1'b1;
        stage_row_q  <= done_tag.row;
      end else if (copy) begin
        stage_full_q <= 1'b0;
      end
      if (copy) begin
        held_full_q <= 1'b1;
        held_row_q  <= stage_row_q;
      end else if (row_ready_i) begin
        held_full_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (copy) begin
      for (int unsigned index = 0; index < Accs; index++) begin
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          held_q[index*Lanes+lane] <= stage_q[index][lane];
        end
      end
    end
  end

  assign row_partial_o = held_q;
  // a flush clears the held row, and the tree starts on none in that cycle
  assign row_valid_o   = held_full_q;
  assign row_o         = held_row_q;

  logic [3:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 4'(in_valid_i) - 4'(done_valid);
    end
  end

  assign busy_o = in_flight_q != '0 || stage_full_q || held_full_q || reading_q != '0;

  logic unused_acc;
  assign unused_acc = ^{fma_valid};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    if (FmaStages >= Accs) $error("an accumulator would be read before its result is back");
  end

  a_lanes_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fma_valid == {Lanes{done_valid}});

  a_stage_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid && done_tag.final_op && !dropping |-> !stage_full_q || copy);

  a_release_once_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_ready_i |-> held_full_q);
`endif

endmodule
