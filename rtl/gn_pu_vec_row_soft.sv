// ============================================================================
// gn_pu_vec_row_soft.sv : softmax datapath of the row engine
// ============================================================================

module gn_pu_vec_row_soft
  import gn_vec_pkg::*;
  import gn_pu_vec_row_pkg::*;
#(
    parameter int unsigned Lanes = RowLanes,

    localparam int unsigned RowBits = RowIndexBits
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              flush_i,
    input  logic         [Fp32Bits-1:0]       scale_i,
    // groups of the maximum, sum and output passes
    input  logic                              in_valid_i,
    input  logic         [   Lanes-1:0][31:0] in_x_i,
    input  soft_tag_t                         in_tag_i,
    output logic                              out_room_o,
    output logic                              hold_o,
    output logic         [  RowMax-1:0]       max_ready_o,
    // row sums in, RECIP(l) out
    input  logic                              sum_valid_i,
    input  logic         [Fp32Bits-1:0]       sum_i,
    input  logic         [ RowBits-1:0]       sum_row_i,
    output logic                              gain_valid_o,
    output logic         [Fp32Bits-1:0]       gain_o,
    output logic         [ RowBits-1:0]       gain_row_o,
    // special-function units of the activation unit
    output logic                              sfu_valid_o,
    output gn_sfu_op_e                        sfu_op_o,
    output logic         [   Lanes-1:0][31:0] sfu_a_o,
    output logic         [   Lanes-1:0][31:0] sfu_b_o,
    input  logic                              sfu_valid_i,
    input  logic         [   Lanes-1:0][31:0] sfu_y_i,
    input  gn_wide_t     [   Lanes-1:0]       sfu_wide_i,
    // EXP of the sum pass to the accumulators
    output logic                              acc_valid_o,
    output logic         [   Lanes-1:0][31:0] acc_x_o,
    output soft_tag_t                         acc_tag_o,
    // EXPW of the output pass to the lanes, moved
    output logic                              vec_valid_o,
    input  logic                              vec_ready_i,
    output logic         [   Lanes-1:0][31:0] vec_x_o,
    output gn_vec_dexp_t [   Lanes-1:0]       vec_dexp_o,
    output soft_tag_t                         vec_tag_o,
    output logic                              busy_o
);

  typedef soft_tag_t tag_t;

  localparam int unsigned Front = FmulStages + FmaStages;
  localparam int unsigned Levels = $clog2(Lanes);
  localparam int unsigned OutDepth = Front + 2 + SfuLatency + 4;
  localparam int unsigned OutBits = $clog2(OutDepth + 1);
  localparam int unsigned RecipDepth = 4;
  localparam int unsigned DropCycles = Front + 2 + SfuLatency + Levels + 2;
  localparam int unsigned DropBits = $clog2(DropCycles + 1);
  localparam int unsigned FlightBits = 6;
  localparam logic [31:0] Fp32PosInf = 32'h7F80_0000;

  typedef struct packed {
    tag_t                   tag;
    logic [Lanes-1:0][31:0] x;
  } front_t;

  typedef struct packed {
    tag_t                   tag;
    logic [Lanes-1:0][31:0] s;
  } mid_t;

  typedef struct packed {
    logic [RowBits-1:0] row;
    logic [31:0]        sum;
  } recip_t;

  typedef struct packed {
    tag_t                 tag;
    gn_wide_t [Lanes-1:0] e;
  } out_t;

  logic                dropping;
  logic [DropBits-1:0] drop_q;
  logic                flush_q;

  // Groups of a flushed unit are still in the FP32 units, so every result is
  // dropped for the longest path, counted from the first cycle of the flush.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
      drop_q  <= '0;
    end else begin
      flush_q <= flush_i;
      if (flush_i && !flush_q) begin
        drop_q <= DropBits'(DropCycles);
      end else if (drop_q != '0) begin
        drop_q <= drop_q - 1'b1;
      end
    end
  end

  assign dropping = flush_i || drop_q != '0;

  // ==========================================================================
  // Input stage
  // ==========================================================================

  // Groups and SCALE are taken into flops first, because the multipliers of
  // the scale products fill the cycle behind them. SCALE changes only between
  // items, long before the first group.
  logic                   in_valid_q;
  tag_t                   in_tag_q;
  logic [Lanes-1:0][31:0] in_x_q;
  logic [     31:0]       scale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    scale_q <= scale_i;
    if (in_valid_i) begin
      in_tag_q <= in_tag_i;
      in_x_q   <= in_x_i;
    end
  end

  // ==========================================================================
  // Scaled logits and differences
  // ==========================================================================

  // s = x (x) SCALE, then fma(x, SCALE, -s) for the maximum pass and
  // fma(x, SCALE, -m) for the two EXP passes
  logic                      mul_valid;
  front_t                    mul_side;
  logic   [ Lanes-1:0][31:0] product;
  logic   [ Lanes-1:0]       product_valid;
  logic                      fma_valid;
  mid_t                      fma_side;
  logic   [ Lanes-1:0][31:0] fma_result;
  logic   [ Lanes-1:0]       fma_unit_valid;
  pair_t  [RowMax-1:0]       max_q;
  logic   [RowMax-1:0]       max_ready_q;
  logic   [      31:0]       mul_max;

  gn_vec_delay #(
      .data_t(front_t),
      .Depth (FmulStages)
  ) u_front (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_q),
      .data_i ('{tag: in_tag_q, x: in_x_q}),
      .valid_o(mul_valid),
      .data_o (mul_side)
  );

  assign mul_max = max_q[mul_side.tag.row].value;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_front
    logic [31:0] offset;

    gn_vec_side_t unused_scale_side;

    gn_vec_fmul u_scale (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .en_i        (1'b1),
        .valid_i     (in_valid_q),
        .a_i         (in_x_q[lane]),
        .b_i         (scale_q),
        .exp_offset_i('0),
        .side_i      (SideExact),
        .sat_i       (1'b0),
        .valid_o     (product_valid[lane]),
        .product_o   (product[lane]),
        .side_o      (unused_scale_side)
    );

    assign offset = (mul_side.tag.step == StepMax) ? product[lane] : mul_max;

    gn_vec_side_t unused_residual_side;

    gn_vec_fma u_residual (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (1'b1),
        .valid_i (mul_valid),
        .a_i     (mul_side.x[lane]),
        .b_i     (scale_q),
        .c_i     ({~offset[31], offset[30:0]}),
        .valid_o (fma_unit_valid[lane]),
        .result_o(fma_result[lane]),
        .side_o  (unused_residual_side)
    );
  end

  gn_vec_delay #(
      .data_t(mid_t),
      .Depth (FmaStages)
  ) u_mid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mul_valid),
      .data_i ('{tag: mul_side.tag, s: product}),
      .valid_o(fma_valid),
      .data_o (fma_side)
  );

  // ==========================================================================
  // Row maximum
  // ==========================================================================

  // The pair order is total, so the lanes keep running maxima and combine
  // them in any order with the result of the fixed order.
  pair_t [  Lanes-1:0] pair;
  pair_t [  Lanes-1:0] running;
  pair_t [  Lanes-1:0] run_q;
  pair_t [  Lanes-1:0] snap_q;
  logic                snap_valid_q;
  logic  [RowBits-1:0] snap_row_q;
  logic                max_step;

  assign max_step = fma_valid && fma_side.tag.step == StepMax;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      pair[lane] = PairIdentity;
      if (5'(lane) < fma_side.tag.valid_lanes) begin
        pair[lane].value    = fma_side.s[lane];
        pair[lane].residual = (fma_side.s[lane][30:23] == 8'hFF) ? '0 : fma_result[lane];
      end
      running[lane] = pair_max(fma_side.tag.row_start ? PairIdentity : run_q[lane], pair[lane]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (max_step) begin
      run_q <= running;
    end
    if (max_step && fma_side.tag.row_end) begin
      snap_q     <= running;
      snap_row_q <= fma_side.tag.row;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_valid_q <= 1'b0;
    end else begin
      snap_valid_q <= max_step && fma_side.tag.row_end && !dropping;
    end
  end

  logic  [Levels:0]              level_valid;
  logic  [Levels:0][RowBits-1:0] level_row;
  pair_t [Levels:0][  Lanes-1:0] level_pair;

  assign level_valid[0] = snap_valid_q;
  assign level_row[0]   = snap_row_q;
  assign level_pair[0]  = snap_q;

  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Width = Lanes >> (level + 1);

    logic                valid_q;
    logic  [RowBits-1:0] row_q;
    pair_t [  Width-1:0] pair_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= level_valid[level] && !dropping;
      end
    end

    always_ff @(posedge clk_i) begin
      if (level_valid[level]) begin
        row_q <= level_row[level];
        for (int unsigned index = 0; index < Width; index++) begin
          pair_q[index] <= pair_max(level_pair[level][index], level_pair[level][index+Width]);
        end
      end
    end

    assign level_valid[level+1] = valid_q;
    assign level_row[level+1]   = row_q;
    assign level_pair[level+1]  = ($bits(pair_t) * Lanes)'(pair_q);
  end

  // the ready flag of a row drops when its output pass starts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_ready_q <= '0;
    end else if (flush_i) begin
      max_ready_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < RowMax; slot++) begin
        if (level_valid[Levels] && !dropping && level_row[Levels] == RowBits'(slot)) begin
          max_ready_q[slot] <= 1'b1;
        end else if (in_valid_i && in_tag_i.step == StepOut && in_tag_i.row_start
                     && in_tag_i.row == RowBits'(slot)) begin
          max_ready_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (level_valid[Levels] && !dropping) begin
      max_q[level_row[Levels]] <= level_pair[Levels][0];
    end
  end

  assign max_ready_o = max_ready_q;

  // ==========================================================================
  // EXP and RECIP arguments
  // ==========================================================================

  // An infinite maximum gives d = 0 at the elements equal to it and -inf at
  // the others, and a row whose maximum is -inf writes +0 everywhere.
  logic                                        exp_in;
  logic                                        recip_take;
  logic                                        recip_valid;
  recip_t                                      recip_head;
  logic       [$clog2(RecipDepth+1)-1:0]       recip_count;
  logic                                        recip_ready;
  pair_t                                       fma_max;
  logic                                        max_infinite;
  logic                                        sfu_valid_q;
  gn_sfu_op_e                                  sfu_op_q;
  logic       [               Lanes-1:0][31:0] sfu_a_q;
  logic       [               Lanes-1:0][31:0] sfu_b_q;
  tag_t                                        sfu_tag_q;
  tag_t                                        exp_tag;
  tag_t                                        recip_tag;

  assign fma_max      = max_q[fma_side.tag.row];
  assign max_infinite = fma_max.value[30:0] == Fp32PosInf[30:0];
  assign exp_in       = fma_valid && fma_side.tag.step != StepMax && !dropping;
  assign recip_take   = !exp_in && recip_valid && !dropping;

  always_comb begin
    recip_tag      = '0;
    recip_tag.step = StepRecip;
    recip_tag.row  = recip_head.row;
  end

  always_comb begin
    exp_tag = fma_side.tag;
    if (fma_max.value == Fp32NegInf) begin
      exp_tag.valid_lanes = '0;
      exp_tag.lane_tag[TagValidLsb+:TagValidBits] = '0;
    end
  end

  gn_fifo #(
      .T    (recip_t),
      .Depth(RecipDepth)
  ) u_recip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush_i),
      .in_valid_i (sum_valid_i && !dropping),
      .in_ready_o (recip_ready),
      .in_i       ('{row: sum_row_i, sum: sum_i}),
      .out_valid_o(recip_valid),
      .out_ready_i(recip_take),
      .out_o      (recip_head),
      .count_o    (recip_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sfu_valid_q <= 1'b0;
    end else begin
      sfu_valid_q <= exp_in || recip_take;
    end
  end

  always_ff @(posedge clk_i) begin
    // the sum pass keeps EXP, so l is the sum of the FP32 exponentials
    if (exp_in) begin
      sfu_op_q  <= (fma_side.tag.step == StepOut) ? SfuExpw : SfuExp;
      sfu_tag_q <= exp_tag;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (max_infinite) begin
          sfu_a_q[lane] <= (fma_side.s[lane] == fma_max.value) ? '0 : Fp32NegInf;
          sfu_b_q[lane] <= '0;
        end else begin
          sfu_a_q[lane] <= fma_result[lane];
          sfu_b_q[lane] <= fma_max.residual;
        end
      end
    end else if (recip_take) begin
      sfu_op_q  <= SfuRecip;
      sfu_tag_q <= recip_tag;
      sfu_a_q   <= {Lanes{recip_head.sum}};
      sfu_b_q   <= '0;
    end
  end

  assign sfu_valid_o = sfu_valid_q;
  assign sfu_op_o    = sfu_op_q;
  assign sfu_a_o     = sfu_a_q;
  assign sfu_b_o     = sfu_b_q;
  assign hold_o      = recip_valid;

  // ==========================================================================
  // Results
  // ==========================================================================

  logic                        done_valid;
  tag_t                        done_tag;
  logic                        gain_done;
  logic                        acc_valid_q;
  logic [     Lanes-1:0][31:0] acc_x_q;
  tag_t                        acc_tag_q;
  logic                        gain_valid_q;
  logic [          31:0]       gain_q;
  logic [   RowBits-1:0]       gain_row_q;
  logic                        out_push;
  logic                        out_ready;
  logic                        out_valid;
  out_t                        out_head;
  logic [   OutBits-1:0]       out_count;
  logic [   OutBits-1:0]       out_flight_q;
  logic [FlightBits-1:0]       in_flight_q;

  gn_vec_delay #(
      .data_t(tag_t),
      .Depth (SfuLatency)
  ) u_done (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sfu_valid_q),
      .data_i (sfu_tag_q),
      .valid_o(done_valid),
      .data_o (done_tag)
  );

  assign gain_done = done_valid && done_tag.step == StepRecip && !dropping;
  assign out_push  = done_valid && done_tag.step == StepOut && !dropping;

  // The sums and the gain leave from flops, so that neither the results of
  // the special-function units nor the flush reach an output.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q  <= 1'b0;
      gain_valid_q <= 1'b0;
    end else begin
      acc_valid_q  <= done_valid && done_tag.step == StepSum && !dropping;
      gain_valid_q <= gain_done;
    end
  end

  // lanes past the valid length enter the sum as +0
  always_ff @(posedge clk_i) begin
    if (done_valid && done_tag.step == StepSum) begin
      acc_tag_q <= done_tag;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        acc_x_q[lane] <= (5'(lane) < done_tag.valid_lanes) ? sfu_y_i[lane] : '0;
      end
    end
    if (gain_done) begin
      gain_q     <= sfu_y_i[0];
      gain_row_q <= done_tag.row;
    end
  end

  assign acc_valid_o  = acc_valid_q;
  assign acc_x_o      = acc_x_q;
  assign acc_tag_o    = acc_tag_q;
  assign gain_valid_o = gain_valid_q;
  assign gain_o       = gain_q;
  assign gain_row_o   = gain_row_q;

  gn_fifo #(
      .T    (out_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush_i),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_i       ('{tag: done_tag, e: sfu_wide_i}),
      .out_valid_o(out_valid),
      .out_ready_i(vec_ready_i && !flush_i),
      .out_o      (out_head),
      .count_o    (out_count)
  );

  // an output group is issued only with an entry for it when it comes back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_flight_q <= '0;
      in_flight_q  <= '0;
    end else if (flush_i) begin
      out_flight_q <= '0;
      in_flight_q  <= '0;
    end else begin
      out_flight_q <= out_flight_q + OutBits'(in_valid_i && in_tag_i.step == StepOut)
                      - OutBits'(out_push);
      in_flight_q  <= in_flight_q + FlightBits'(in_valid_i) + FlightBits'(recip_take)
                      - FlightBits'(done_valid && !dropping && done_tag.step != StepRecip)
                      - FlightBits'(max_step && !dropping) - FlightBits'(gain_done);
    end
  end

  assign out_room_o  = 32'(out_flight_q) + 32'(out_count) < OutDepth;
  // the lanes take a group in a cycle in which they are ready
  assign vec_valid_o = out_valid;
  assign vec_tag_o   = out_head.tag;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      vec_x_o[lane]    = wide_moved(out_head.e[lane]);
      vec_dexp_o[lane] = out_valid ? wide_offset(out_head.e[lane]) : '0;
    end
  end

  assign busy_o = in_flight_q != '0 || drop_q != '0 || snap_valid_q || level_valid != '0 || out_valid
                  || recip_valid || max_ready_q != '0 || acc_valid_q || gain_valid_q;

  logic unused_soft;
  assign unused_soft = ^{product_valid, fma_unit_valid, recip_count};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // a normal FP32 result of EXPW is its wide result
  function automatic logic wide_agrees(input logic [31:0] value, input gn_wide_t wide);
    if (value[30:23] == '0 || value[30:23] == 8'hFF) return 1'b1;
    return !wide.cls.nan && !wide.cls.infinite && !wide.cls.zero && wide.cls.sign == value[31]
           && 10'(wide.exponent) + 10'd127 == 10'(value[30:23]) && wide.fraction == value[22:0];
  endfunction

  logic [Lanes-1:0] lanes_agree;
  logic [Lanes-1:0] lanes_moved;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lanes_agree[lane] = wide_agrees(sfu_y_i[lane], sfu_wide_i[lane]);
      lanes_moved[lane] = is_moved(vec_x_o[lane][30:0]);
    end
  end

  a_wide_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> &lanes_agree);

  a_output_moved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vec_valid_o |-> &lanes_moved);

  a_front_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      product_valid == {Lanes{mul_valid}} && fma_unit_valid == {Lanes{fma_valid}});

  a_sfu_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sfu_valid_i == done_valid);

  a_recip_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_valid_i |-> recip_ready);

  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_ready);

  a_output_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vec_valid_o && !vec_ready_i && !flush_i |=> vec_valid_o && $stable(
      vec_tag_o
  ));

  a_scale_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_q || mul_valid |-> $stable(scale_q));

  a_out_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_tag_i.step == StepOut |-> out_room_o);

  a_maximum_before_exp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && (in_tag_i.step == StepSum || (in_tag_i.step == StepOut && in_tag_i.row_start))
      |-> max_ready_q[in_tag_i.row]);
`endif

endmodule
