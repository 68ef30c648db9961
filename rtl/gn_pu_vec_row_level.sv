// ============================================================================
// gn_pu_vec_row_level.sv : one level of the row sum tree
// ============================================================================

module gn_pu_vec_row_level
  import gn_vec_pkg::*;
#(
    parameter int unsigned Width   = 64,
    parameter int unsigned Adders  = 16,
    parameter int unsigned RowBits = 4,

    localparam int unsigned Steps = Width / Adders
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             flush_i,
    // partials p and p + Width of the row above
    input  logic                             in_full_i,
    input  logic [2*Width-1:0][Fp32Bits-1:0] in_value_i,
    input  logic [RowBits-1:0]               in_row_i,
    output logic                             in_release_o,
    // partial p (first operand) combined with p + Width
    output logic                             out_full_o,
    output logic [  Width-1:0][Fp32Bits-1:0] out_value_o,
    output logic [RowBits-1:0]               out_row_o,
    input  logic                             out_release_i,
    output logic                             busy_o
);

  localparam int unsigned StepBits = (Steps > 1) ? $clog2(Steps) : 1;

  // The row above is released as soon as the writes of its next row, which
  // start a cycle later and land FaddStages cycles after that, can no longer
  // overtake this level's last read. The release leaves from a flop, so the
  // level above treats it as already free in the cycle in which it arrives.
  localparam int unsigned ReleaseStep = (Steps > FaddStages + 1) ? Steps - 1 - FaddStages : 0;

  typedef struct packed {
    logic [StepBits-1:0] step;
    logic                last;
  } tag_t;

  // ==========================================================================
  // Issue
  // ==========================================================================

  logic                  issuing_q;
  logic [  StepBits-1:0] step_q;
  logic [  StepBits-1:0] step;
  logic                  start;
  logic                  active;
  logic                  last_step;
  logic [FaddStages-1:0] pending_q;
  logic [FaddStages-1:0] flushed_q;
  logic                  out_full_q;
  logic                  out_free;
  logic [   RowBits-1:0] row_q;
  logic                  release_q;

  assign out_free     = !out_full_q || out_release_i;
  assign start        = !issuing_q && in_full_i && out_free && pending_q == '0 && !flush_i;
  assign active       = (issuing_q && !flush_i) || start;
  assign step         = issuing_q ? step_q : '0;
  assign last_step    = step == StepBits'(Steps - 1);
  assign in_release_o = release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issuing_q <= 1'b0;
      step_q    <= '0;
      row_q     <= '0;
      release_q <= 1'b0;
    end else if (flush_i) begin
      issuing_q <= 1'b0;
      release_q <= 1'b0;
    end else begin
      release_q <= active && step == StepBits'(ReleaseStep);
      if (active) begin
        issuing_q <= !last_step;
        step_q    <= step + 1'b1;
        if (start) begin
          row_q <= in_row_i;
        end
      end
    end
  end

  // ==========================================================================
  // Adders and result writes
  // ==========================================================================

  logic [Adders-1:0]               sum_valid;
  logic [Adders-1:0][Fp32Bits-1:0] sum;
  logic                            done_valid;
  tag_t                            done_tag;
  logic [ Width-1:0][Fp32Bits-1:0] out_q;

  for (genvar adder = 0; adder < Adders; adder++) begin : g_adder
    gn_vec_fadd u_add (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(active),
        .a_i    (in_value_i[32'(step)*Adders+adder]),
        .b_i    (in_value_i[32'(step)*Adders+adder+Width]),
        .valid_o(sum_valid[adder]),
        .sum_o  (sum[adder])
    );
  end

  gn_vec_delay #(
      .data_t(tag_t),
      .Depth (FaddStages)
  ) u_tag (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(active),
      .data_i ('{step: step, last: last_step}),
      .valid_o(done_valid),
      .data_o (done_tag)
  );

  always_ff @(posedge clk_i) begin
    if (done_valid) begin
      for (int unsigned adder = 0; adder < Adders; adder++) begin
        out_q[32'(done_tag.step)*Adders+adder] <= sum[adder];
      end
    end
  end

  // sums of a flushed row still land but do not fill the level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q  <= '0;
      flushed_q  <= '0;
      out_full_q <= 1'b0;
    end else begin
      pending_q <= {pending_q[FaddStages-2:0], active};
      flushed_q <= {flushed_q[FaddStages-2:0], flush_i};
      if (flush_i) begin
        out_full_q <= 1'b0;
      end else if (done_valid && done_tag.last && flushed_q == '0) begin
        out_full_q <= 1'b1;
      end else if (out_release_i) begin
        out_full_q <= 1'b0;
      end
    end
  end

  assign out_full_o  = out_full_q;
  assign out_value_o = out_q;
  assign out_row_o   = row_q;
  assign busy_o      = issuing_q || pending_q != '0 || out_full_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    if (Steps * Adders != Width) $error("the adders must divide the level");
  end

  a_adders_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_valid == {Adders{done_valid}});

  a_release_once_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_release_i |-> out_full_q);

  a_no_write_while_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid && flushed_q == '0 && !flush_i |-> !out_full_q);

  // the partials above must hold until the last step has read them
  a_input_held_while_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issuing_q && !flush_i |-> $stable(in_value_i));
`endif

endmodule
