// ============================================================================
// gn_link_pair_fv.sv : two routers on one link, credit conservation
// ============================================================================

// Router A port E faces router B port W through one repeater flop each way.
// Configurations, local sources and sinks are free, and a commit is taken
// only while both routers have ended, as the distributor does. Streams may
// name any port, so flits sent to an edge port stay on that port. The flits
// carry one bit per lane, because the data never steers flow control.
module gn_link_pair_fv
  import gn_pkg::*;
#(
    localparam int unsigned LaneWidth = 1
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  cfg_valid_i,
    input gn_link_cfg_t               [1:0]      cfg_i,
    input logic                                  clear_i,
    input logic                       [1:0][1:0] src_valid_i,
    input gn_link_pair_fv_pkg::flit_t [1:0][1:0] src_flit_i,
    input logic                       [1:0][1:0] sink_ready_i
);

  localparam int unsigned Depth = LinkCreditDepth;
  localparam int unsigned East = 1;
  localparam int unsigned West = 3;

  typedef gn_link_pair_fv_pkg::flit_t flit_t;
  typedef gn_link_pair_fv_pkg::req_t req_t;

  req_t         [1:0][3:0] req_in;
  gn_link_rsp_t [1:0][3:0] rsp_in;
  req_t         [1:0][3:0] req_out;
  gn_link_rsp_t [1:0][3:0] rsp_out;
  logic         [1:0]      ended;
  logic         [1:0]      clear;

  // the engine reset reaches both routers together, only after both ended
  assign clear = {2{clear_i}};

  // ==========================================================================
  // Routers and channels
  // ==========================================================================

  for (genvar r = 0; r < 2; r++) begin : gen_router
    logic  [LinkCommitBits-1:0] unused_count;
    logic  [               1:0] unused_src_ready;
    logic  [               1:0] unused_sink_valid;
    flit_t [               1:0] unused_sink_flit;

    gn_link #(
        .req_t    (req_t),
        .rsp_t    (gn_link_rsp_t),
        .flit_t   (flit_t),
        .LaneWidth(LaneWidth)
    ) u_link (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .clear_i      (clear[r]),
        .link_req_i   (req_in[r]),
        .link_rsp_o   (rsp_out[r]),
        .link_req_o   (req_out[r]),
        .link_rsp_i   (rsp_in[r]),
        .cfg_valid_i  (cfg_valid_i),
        .cfg_i        (cfg_i[r]),
        .ended_o      (ended[r]),
        .ended_count_o(unused_count),
        .src_valid_i  (src_valid_i[r]),
        .src_flit_i   (src_flit_i[r]),
        .src_ready_o  (unused_src_ready),
        .sink_valid_o (unused_sink_valid),
        .sink_flit_o  (unused_sink_flit),
        .sink_ready_i (sink_ready_i[r])
    );
  end

  gn_link_repeater #(
      .req_t(req_t),
      .rsp_t(gn_link_rsp_t)
  ) u_a_to_b (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (req_out[0][East]),
      .req_o (req_in[1][West]),
      .rsp_i (rsp_out[1][West]),
      .rsp_o (rsp_in[0][East])
  );

  gn_link_repeater #(
      .req_t(req_t),
      .rsp_t(gn_link_rsp_t)
  ) u_b_to_a (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (req_out[1][West]),
      .req_o (req_in[0][East]),
      .rsp_i (rsp_out[0][East]),
      .rsp_o (rsp_in[1][West])
  );

  always_comb begin
    for (int port = 0; port < 4; port++) begin
      if (port != East) begin
        req_in[0][port] = '0;
        rsp_in[0][port] = '0;
      end
      if (port != West) begin
        req_in[1][port] = '0;
        rsp_in[1][port] = '0;
      end
    end
  end

  // ==========================================================================
  // Credit accounting per channel
  // ==========================================================================

  // counter, flits in the sender's stage and output registers, on the wire
  // and in the receiver's buffer, and credits in the receiver's register and
  // on the wire
  int unsigned held_a_to_b;
  int unsigned held_b_to_a;

  always_comb begin
    held_a_to_b = int'(gen_router[0].u_link.gen_credit[East].u_credit.count_q) +
        int'(gen_router[0].u_link.out_valid_q[East]) + int'(u_a_to_b.valid_q) +
        int'(gen_router[1].u_link.gen_in[West].u_inbuf.count) +
        int'(gen_router[1].u_link.gen_in[West].u_inbuf.credit_q) + int'(u_a_to_b.credit_q);
    held_b_to_a = int'(gen_router[1].u_link.gen_credit[West].u_credit.count_q) +
        int'(gen_router[1].u_link.out_valid_q[West]) + int'(u_b_to_a.valid_q) +
        int'(gen_router[0].u_link.gen_in[East].u_inbuf.count) +
        int'(gen_router[0].u_link.gen_in[East].u_inbuf.credit_q) + int'(u_b_to_a.credit_q);
    for (int s = 0; s < LinkStreams; s++) begin
      held_a_to_b += int'(gen_router[0].u_link.link_valid[s] &&
                          gen_router[0].u_link.out_sel[s][East]);
      held_b_to_a += int'(gen_router[1].u_link.link_valid[s] &&
                          gen_router[1].u_link.out_sel[s][West]);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    p_reset_first : assume (rst_ni == started_q);
    p_commit_after_end : assume (!cfg_valid_i || (&ended));
    p_clear_after_end : assume (!clear_i || (&ended));
  end

  always_comb begin
    if (rst_ni) begin
      p_conserved_a_to_b : assert (held_a_to_b == Depth);
      p_conserved_b_to_a : assert (held_b_to_a == Depth);
      p_no_overflow_b :
      assert (!req_in[1][West].valid || gen_router[1].u_link.gen_in[West].u_inbuf.count < Depth);
      p_no_overflow_a :
      assert (!req_in[0][East].valid || gen_router[0].u_link.gen_in[East].u_inbuf.count < Depth);
      p_ended_a :
      assert (!ended[0] || gen_router[0].u_link.gen_credit[East].u_credit.count_q == Depth);
      p_ended_b :
      assert (!ended[1] || gen_router[1].u_link.gen_credit[West].u_credit.count_q == Depth);
    end
  end
`endif

endmodule
