// ============================================================================
// gn_pu_vec_act.sv : SiLU and GELU ahead of the lanes
// ============================================================================

module gn_pu_vec_act
  import gn_vec_pkg::*;
  import gn_vec_tab_pkg::*;
#(
    parameter int unsigned Lanes   = 16,
    parameter int unsigned TagBits = 64
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     flush_i,
    // item settings, fixed while the item runs
    input  logic                                     gelu_i,
    input  logic                                     mul_i,
    // groups in
    input  logic                                     in_valid_i,
    output logic                                     in_ready_o,
    input  logic         [  Lanes-1:0][Fp32Bits-1:0] in_x_i,
    input  logic         [  Lanes-1:0][Fp32Bits-1:0] in_x2_i,
    input  logic         [  Lanes-1:0]               in_mask_i,
    input  logic         [TagBits-1:0]               in_tag_i,
    // lane operands out
    output logic                                     out_valid_o,
    input  logic                                     out_ready_i,
    output logic         [  Lanes-1:0][Fp32Bits-1:0] out_acc_o,
    output logic         [  Lanes-1:0][Fp32Bits-1:0] out_wscale_o,
    output gn_vec_dexp_t [  Lanes-1:0]               out_dexp_o,
    output gn_vec_side_t [  Lanes-1:0]               out_side_o,
    output logic         [  Lanes-1:0]               out_mask_o,
    output logic         [TagBits-1:0]               out_tag_o,
    output logic                                     busy_o,
    // special-function units lent to the row operators while no group runs
    input  logic                                     share_valid_i,
    input  gn_sfu_op_e                               share_op_i,
    input  logic         [  Lanes-1:0][Fp32Bits-1:0] share_a_i,
    input  logic         [  Lanes-1:0][Fp32Bits-1:0] share_b_i,
    output logic                                     share_valid_o,
    output logic         [  Lanes-1:0][Fp32Bits-1:0] share_y_o,
    output gn_wide_t     [  Lanes-1:0]               share_wide_o
);

  // The special-function unit takes one argument per cycle and cannot stall.
  // A RECIP enters it a fixed time after the EXP of its group, so a group is
  // taken only when its EXP will not meet a RECIP, and never in two cycles in
  // a row, which also bounds the exponentials waiting for their reciprocal.
  localparam int unsigned FrontStages = 2 * FmulStages + FmaStages;
  localparam int unsigned RecipDelay = SfuLatency + FaddStages;
  localparam int unsigned ChainStages = 1 + 2 * SfuLatency + FaddStages + WmulStages;
  localparam int unsigned SiluIssue = 3;
  localparam int unsigned CtxDepth = ChainStages / SiluIssue + 4;
  localparam int unsigned ExpDepth = (RecipDelay + 1) / 2;
  localparam int unsigned CountBits = $clog2(ChainStages + FrontStages + 2);

  typedef logic [Lanes-1:0][Fp32Bits-1:0] vector_t;
  typedef gn_wide_t [Lanes-1:0] wide_vector_t;

  typedef struct packed {
    vector_t            x;
    vector_t            x2;
    logic [Lanes-1:0]   mask;
    logic [TagBits-1:0] tag;
  } ctx_t;

  typedef struct packed {
    logic [Lanes-1:0] negative;
    wide_vector_t     value;
  } exp_t;

  typedef struct packed {
    logic             recip;
    logic [Lanes-1:0] negative;
  } kind_t;

  typedef struct packed {
    wide_vector_t       x2;
    logic [Lanes-1:0]   x_zero;
    logic [Lanes-1:0]   mask;
    logic [TagBits-1:0] tag;
  } side_t;

  // ==========================================================================
  // Issue and flush
  // ==========================================================================

  logic                             issue;
  logic                             flushing_q;
  logic                             dropping;
  logic    [        RecipDelay-1:0] issued_q;
  logic    [         CountBits-1:0] chain_count_q;
  logic                             chain_done;
  logic                             ctx_ready;
  logic                             ctx_valid;
  logic                             sig_valid;
  logic                             in_valid_q;
  vector_t                          in_x_q;
  ctx_t                             ctx_head;
  logic                             out_pop;
  logic    [$clog2(CtxDepth+1)-1:0] ctx_count;
  logic    [$clog2(CtxDepth+1)-1:0] sig_count;
  logic    [$clog2(ExpDepth+1)-1:0] exp_count;
  logic                             sig_ready;

  assign in_ready_o = !flushing_q && ctx_ready && !issued_q[0] && !issued_q[RecipDelay-1];
  assign issue      = in_valid_i && in_ready_o;
  assign dropping   = flushing_q || flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q      <= '0;
      chain_count_q <= '0;
      flushing_q    <= 1'b0;
      in_valid_q    <= 1'b0;
    end else begin
      issued_q      <= {issued_q[RecipDelay-2:0], issue};
      chain_count_q <= chain_count_q + CountBits'(issue) - CountBits'(chain_done);
      in_valid_q    <= issue;
      if (flush_i) begin
        flushing_q <= 1'b1;
      end else if (chain_count_q == '0) begin
        flushing_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      in_x_q <= in_x_i;
    end
  end

  gn_fifo #(
      .T    (ctx_t),
      .Depth(CtxDepth)
  ) u_ctx (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (dropping),
      .in_valid_i (issue),
      .in_ready_o (ctx_ready),
      .in_i       ('{x: in_x_i, x2: in_x2_i, mask: in_mask_i, tag: in_tag_i}),
      .out_valid_o(ctx_valid),
      .out_ready_i(out_pop),
      .out_o      (ctx_head),
      .count_o    (ctx_count)
  );

  // ==========================================================================
  // GELU argument
  // ==========================================================================

  logic                front_valid;
  vector_t             front_x;
  logic    [Lanes-1:0] square_valid;
  vector_t             square;
  logic    [Lanes-1:0] poly_valid;
  vector_t             poly;
  logic    [Lanes-1:0] arg_valid;
  vector_t             arg;

  gn_vec_delay #(
      .data_t(vector_t),
      .Depth (FmulStages + FmaStages)
  ) u_front_x (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_q && gelu_i),
      .data_i (in_x_q),
      .valid_o(front_valid),
      .data_o (front_x)
  );

  // ==========================================================================
  // Sigmoid chain
  // ==========================================================================

  logic                     exp_in;
  logic                     recip_in;
  logic                     recip_take;
  logic                     kind_valid;
  kind_t                    kind;
  logic         [Lanes-1:0] sfu_valid;
  vector_t                  sfu_y;
  wide_vector_t             sfu_wide;
  vector_t                  sfu_a;
  vector_t                  sfu_own;
  logic         [Lanes-1:0] one_valid;
  vector_t                  one_plus;
  logic                     exp_ready;
  logic                     exp_valid;
  exp_t                     exp_head;
  logic         [Lanes-1:0] sig_unit_valid;
  logic                     done_dropped;
  wide_vector_t             sig;
  logic         [Lanes-1:0] negative;
  vector_t                  z;
  gn_vec_side_t [Lanes-1:0] unused_square_side;
  gn_vec_side_t [Lanes-1:0] unused_poly_side;
  gn_vec_side_t [Lanes-1:0] unused_arg_side;
  gn_vec_side_t [Lanes-1:0] unused_sig_side;

  assign exp_in   = gelu_i ? arg_valid[0] : (in_valid_q && !gelu_i);
  assign recip_in = one_valid[0];

  gn_vec_delay #(
      .data_t(kind_t),
      .Depth (SfuLatency)
  ) u_kind (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(exp_in || recip_in),
      .data_i ('{recip: recip_in, negative: negative}),
      .valid_o(kind_valid),
      .data_o (kind)
  );

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    gn_vec_fmul u_square (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .en_i        (1'b1),
        .valid_i     (in_valid_q && gelu_i),
        .a_i         (in_x_q[lane]),
        .b_i         (in_x_q[lane]),
        .exp_offset_i('0),
        .side_i      (SideExact),
        .sat_i       (1'b0),
        .valid_o     (square_valid[lane]),
        .product_o   (square[lane]),
        .side_o      (unused_square_side[lane])
    );

    gn_vec_fma u_poly (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (1'b1),
        .valid_i (square_valid[lane]),
        .a_i     (GeluC2),
        .b_i     (square[lane]),
        .c_i     (GeluC1),
        .valid_o (poly_valid[lane]),
        .result_o(poly[lane]),
        .side_o  (unused_poly_side[lane])
    );

    gn_vec_fmul u_arg (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .en_i        (1'b1),
        .valid_i     (front_valid),
        .a_i         (front_x[lane]),
        .b_i         (poly[lane]),
        .exp_offset_i('0),
        .side_i      (SideExact),
        .sat_i       (1'b0),
        .valid_o     (arg_valid[lane]),
        .product_o   (arg[lane]),
        .side_o      (unused_arg_side[lane])
    );

    // SIGMOID takes v itself for z >= 0, -0 included
    assign z[lane]        = gelu_i ? arg[lane] : in_x_q[lane];
    assign negative[lane] = z[lane][31] && z[lane][30:0] != '0;

    // a shared argument takes the place of the activation's
    assign sfu_a[lane]    = share_valid_i ? share_a_i[lane] : sfu_own[lane];
    assign sfu_own[lane]  = recip_in ? one_plus[lane] : {1'b1, z[lane][30:0]};

    gn_vec_sfu u_sfu (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(exp_in || recip_in || share_valid_i),
        .op_i   (share_valid_i ? share_op_i : (recip_in ? SfuRecip : SfuExpw)),
        .a_i    (sfu_a[lane]),
        .b_i    (share_valid_i ? share_b_i[lane] : '0),
        .valid_o(sfu_valid[lane]),
        .y_o    (sfu_y[lane]),
        .wide_o (sfu_wide[lane])
    );

    // EXPW below 2^-126 reaches the adder through ldexp, which still gives 1

    gn_vec_fadd u_one (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(kind_valid && !kind.recip),
        .a_i    (Fp32One),
        .b_i    (sfu_y[lane]),
        .valid_o(one_valid[lane]),
        .sum_o  (one_plus[lane])
    );

    gn_vec_wmul u_sig (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .en_i     (1'b1),
        .valid_i  (recip_take),
        .a_i      (sfu_y[lane]),
        .b_i      (exp_head.negative[lane] ? exp_head.value[lane] : WideOne),
        .valid_o  (sig_unit_valid[lane]),
        .product_o(sig[lane]),
        .side_o   (unused_sig_side[lane])
    );
  end

  // A flush holds until the chain count is zero, so a RECIP that leaves the
  // SFU while dropping belongs to a group issued before the flush, whose e
  // the flush has cleared from the queue or kept out of it. Such a group
  // forms no product and pops nothing, but it still reaches the count.
  assign recip_take = kind_valid && kind.recip && !dropping;

  // e waits in order for the reciprocal of its group
  gn_fifo #(
      .T    (exp_t),
      .Depth(ExpDepth)
  ) u_exp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (dropping),
      .in_valid_i (kind_valid && !kind.recip && !dropping),
      .in_ready_o (exp_ready),
      .in_i       ('{negative: kind.negative, value: sfu_wide}),
      .out_valid_o(exp_valid),
      .out_ready_i(recip_take),
      .out_o      (exp_head),
      .count_o    (exp_count)
  );

  // every group leaves the chain, dropped or not
  gn_vec_delay #(
      .data_t(logic),
      .Depth (WmulStages)
  ) u_done (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(kind_valid && kind.recip),
      .data_i (dropping),
      .valid_o(chain_done),
      .data_o (done_dropped)
  );

  // ==========================================================================
  // Shared special-function port
  // ==========================================================================

  logic share_tag;

  gn_vec_delay #(
      .data_t(logic),
      .Depth (SfuLatency)
  ) u_share (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(share_valid_i),
      .data_i (1'b0),
      .valid_o(share_valid_o),
      .data_o (share_tag)
  );

  assign share_y_o    = sfu_y;
  assign share_wide_o = sfu_wide;

  // ==========================================================================
  // Results and the wide activation
  // ==========================================================================

  localparam int unsigned OutStages = WmulStages + 1;

  wide_vector_t                 sig_head;
  logic                         advance;
  logic         [OutStages-1:0] out_valid_q;
  side_t                        side_q        [WmulStages];
  logic         [    Lanes-1:0] product_valid;
  wide_vector_t                 product;
  gn_vec_side_t [    Lanes-1:0] product_side;
  vector_t                      x_eff;
  vector_t                      x2_eff;
  wide_vector_t                 x2_wide;
  logic         [    Lanes-1:0] x_zero;

  gn_fifo #(
      .T    (wide_vector_t),
      .Depth(CtxDepth)
  ) u_sig (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (dropping),
      .in_valid_i (sig_unit_valid[0] && !dropping),
      .in_ready_o (sig_ready),
      .in_i       (sig),
      .out_valid_o(sig_valid),
      .out_ready_i(out_pop),
      .out_o      (sig_head),
      .count_o    (sig_count)
  );

  // The lanes take a group only when they are ready, and a flush empties the
  // output stages without handing anything on.
  assign advance = out_ready_i || flushing_q;
  assign out_pop = advance && ctx_valid && sig_valid && !dropping;

  // x = -inf gives -0, where x (x) SIGMOID(x) would be a NaN
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      x_eff[lane] = (ctx_head.x[lane] == Fp32NegInf) ? Fp32NegZero : ctx_head.x[lane];
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_x2
    assign x2_eff[lane] = mul_i ? ctx_head.x2[lane] : Fp32One;
    assign x_zero[lane] = x_eff[lane][30:0] == '0;
  end

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) x2_wide[lane] = fp32_to_wide(x2_eff[lane]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
    end else if (flush_i) begin
      out_valid_q <= '0;
    end else if (advance) begin
      out_valid_q <= {out_valid_q[OutStages-2:0], out_pop};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      side_q[0] <= '{x2: x2_wide, x_zero: x_zero, mask: ctx_head.mask, tag: ctx_head.tag};
      for (int unsigned stage = 1; stage < WmulStages; stage++) begin
        side_q[stage] <= side_q[stage-1];
      end
    end
  end

  // ==========================================================================
  // Moved operands
  // ==========================================================================

  // An f that is 0 only through the EXPW clamp is handed as 1.0 with the
  // lowest offset, so that an infinite x2 still gives the infinity and a
  // finite one the signed zero. SILU and GELU hand on the side of f, which
  // the lanes only scale by x2 = 1.0. MUL hands SideExact, because the lanes
  // round f (x)w x2 themselves and take the side from that rounding.
  side_t                    side_last;
  vector_t                  acc_q;
  vector_t                  wscale_q;
  gn_vec_dexp_t [Lanes-1:0] dexp_q;
  gn_vec_side_t [Lanes-1:0] value_side_q;
  side_t                    out_side_q;

  assign side_last = side_q[WmulStages-1];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_out
    gn_wide_t     f;
    gn_wide_t     scale;
    logic         clamp;
    gn_fp32_t     acc;
    gn_vec_dexp_t dexp;

    gn_vec_wmul u_product (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .en_i     (advance),
        .valid_i  (out_pop),
        .a_i      (x_eff[lane]),
        .b_i      (sig_head[lane]),
        .valid_o  (product_valid[lane]),
        .product_o(product[lane]),
        .side_o   (product_side[lane])
    );

    assign f = product[lane];
    assign scale = side_last.x2[lane];
    assign clamp = f.cls.zero && !side_last.x_zero[lane];
    assign acc = clamp ? {f.cls.sign, ExpBits'(ExpBias), ManBits'(0)} : wide_moved(f);
    assign dexp = clamp ? gn_vec_dexp_t'(DexpMin) : dexp_saturate(
        (ExpCalcBits + 1)'(gn_exp_t'(f.exponent) + gn_exp_t'(scale.exponent))
    );

    always_ff @(posedge clk_i) begin
      if (advance) begin
        acc_q[lane]    <= acc;
        wscale_q[lane] <= wide_moved(scale);
        dexp_q[lane]   <= dexp;
        value_side_q[lane] <= mul_i ? SideExact : product_side[lane];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) out_side_q <= side_last;
  end

  assign out_acc_o = acc_q;
  assign out_wscale_o = wscale_q;
  assign out_dexp_o = dexp_q;
  assign out_side_o = value_side_q;
  assign out_valid_o = out_valid_q[OutStages-1] && !flushing_q;
  assign out_mask_o = out_side_q.mask;
  assign out_tag_o = out_side_q.tag;
  assign busy_o = chain_count_q != '0 || ctx_valid || sig_valid || in_valid_q || out_valid_q != '0;

  logic unused_act;
  assign unused_act = ^{share_tag, arg_valid[Lanes-1:1], sfu_valid, one_valid[Lanes-1:1],
                        sig_unit_valid[Lanes-1:1], poly_valid[Lanes-1:1], product_valid, exp_ready,
                        exp_valid, exp_count, out_side_q.x2, out_side_q.x_zero};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_sfu_one_argument :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(exp_in && recip_in));

  a_sfu_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sfu_valid == {Lanes{kind_valid || share_valid_o}});

  a_share_while_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      share_valid_i |-> !(exp_in || recip_in) && !busy_o);

  a_front_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) front_valid == poly_valid[0]);

  a_exp_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kind_valid && !kind.recip && !dropping |-> exp_ready);

  // a RECIP into the sigmoid multiplier pairs with the e at the queue head
  a_recip_meets_exp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) recip_take |-> exp_valid);

  a_product_in_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sig_unit_valid[0] == (chain_done && !done_dropped));

  a_sig_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sig_unit_valid[0] && !dropping |-> sig_ready);

  a_sig_behind_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sig_count <= ctx_count);

  a_sig_has_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sig_valid && !dropping |-> ctx_valid);

  a_product_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q[WmulStages-1] |-> product_valid[0]);

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_check
    // finite nonzero operands reach the lanes with exponent 0
    a_acc_moved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid_q[OutStages-1] |-> acc_q[lane][30:0] == '0
        || acc_q[lane][30:23] inside {ExpBits'(ExpBias), ExpAllOnes});

    a_wscale_moved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid_q[OutStages-1] |-> wscale_q[lane][30:0] == '0
        || wscale_q[lane][30:23] inside {ExpBits'(ExpBias), ExpAllOnes});
  end
`endif

endmodule
