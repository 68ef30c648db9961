// ============================================================================
// gn_link.sv : per-PU link router with credit flow
// ============================================================================

module gn_link
  import gn_pkg::*;
#(
    parameter type req_t = gn_link_req_t,
    parameter type rsp_t = gn_link_rsp_t,
    parameter type flit_t = gn_link_flit_t,
    parameter int unsigned LaneWidth = LaneBits,

    localparam int unsigned Ports  = 4,
    localparam int unsigned Locals = 2
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              clear_i,
    input  req_t         [         Ports-1:0] link_req_i,
    output rsp_t         [         Ports-1:0] link_rsp_o,
    output req_t         [         Ports-1:0] link_req_o,
    input  rsp_t         [         Ports-1:0] link_rsp_i,
    input  logic                              cfg_valid_i,
    input  gn_link_cfg_t                      cfg_i,
    output logic                              ended_o,
    output logic         [LinkCommitBits-1:0] ended_count_o,
    input  logic         [        Locals-1:0] src_valid_i,
    input  flit_t        [        Locals-1:0] src_flit_i,
    output logic         [        Locals-1:0] src_ready_o,
    output logic         [        Locals-1:0] sink_valid_o,
    output flit_t        [        Locals-1:0] sink_flit_o,
    input  logic         [        Locals-1:0] sink_ready_i
);

  localparam int unsigned Streams = LinkStreams;
  localparam int unsigned SkidDepth = 2;
  localparam int unsigned PortBits = $clog2(Ports);
  localparam int unsigned LocalBits = $clog2(Locals);

  // ==========================================================================
  // Configuration
  // ==========================================================================

  gn_link_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else if (clear_i) begin
      cfg_q <= '0;
    end else if (cfg_valid_i) begin
      cfg_q <= cfg_i;
    end
  end

  // per stream ports, one-hot over N, E, S, W
  logic [Streams-1:0][   Ports-1:0] in_sel;
  logic [Streams-1:0][   Ports-1:0] out_sel;
  logic [Streams-1:0][PortBits-1:0] in_index;
  logic [  Ports-1:0]               in_used;
  logic [  Ports-1:0]               in_shared;
  logic [  Ports-1:0]               out_shared;

  always_comb begin
    in_used    = '0;
    in_shared  = '0;
    out_shared = '0;
    for (int s = 0; s < Streams; s++) begin
      in_sel[s]   = '0;
      out_sel[s]  = '0;
      in_index[s] = '0;
      if (cfg_q.stream[s].in_port != LinkPortNone) begin
        in_index[s]            = PortBits'(cfg_q.stream[s].in_port - 1'b1);
        in_sel[s][in_index[s]] = 1'b1;
      end
      if (cfg_q.stream[s].out_port != LinkPortNone) begin
        out_sel[s][PortBits'(cfg_q.stream[s].out_port-1'b1)] = 1'b1;
      end
    end
    for (int s = 0; s < Streams; s++) begin
      in_shared |= in_sel[s] & in_used;
      in_used |= in_sel[s];
    end
    for (int s = 0; s < Streams; s++) begin
      for (int t = 0; t < s; t++) begin
        out_shared |= out_sel[s] & out_sel[t];
      end
    end
  end

  // ==========================================================================
  // Input buffers
  // ==========================================================================

  logic  [Ports-1:0] head_valid;
  flit_t [Ports-1:0] head;
  logic  [Ports-1:0] pop;
  logic  [Ports-1:0] buffer_empty;

  for (genvar port = 0; port < Ports; port++) begin : gen_in
    gn_link_inbuf #(
        .req_t (req_t),
        .rsp_t (rsp_t),
        .flit_t(flit_t)
    ) u_inbuf (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .link_req_i  (link_req_i[port]),
        .link_rsp_o  (link_rsp_o[port]),
        .head_valid_o(head_valid[port]),
        .head_o      (head[port]),
        .pop_i       (pop[port]),
        .empty_o     (buffer_empty[port])
    );
  end

  // ==========================================================================
  // Output credits
  // ==========================================================================

  logic [Ports-1:0] credit_available;
  logic [Ports-1:0] credit_full;
  logic [Ports-1:0] spend;

  for (genvar port = 0; port < Ports; port++) begin : gen_credit
    logic [$clog2(LinkCreditDepth+1)-1:0] unused_count;

    gn_link_credit u_credit (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .spend_i    (spend[port]),
        .return_i   (link_rsp_i[port].credit),
        .available_o(credit_available[port]),
        .full_o     (credit_full[port]),
        .count_o    (unused_count)
    );
  end

  // ==========================================================================
  // Local source skid buffers
  // ==========================================================================

  // src_ready_o comes from the skid count alone, so the router has no path
  // from a local input to it. A flit that arrives at an empty skid goes on to
  // its streams in the same cycle and is kept only if they do not take it, so
  // the first flit of a stream loses no cycle.
  logic  [Locals-1:0] source_valid;
  flit_t [Locals-1:0] source_flit;
  logic  [Locals-1:0] source_used;
  logic  [Locals-1:0] source_release;
  logic  [Locals-1:0] skid_valid;
  logic  [Locals-1:0] skid_ready;
  logic  [Locals-1:0] skid_push;
  flit_t [Locals-1:0] skid_flit;

  // sources that the configuration reads
  always_comb begin
    source_used = '0;
    for (int s = 0; s < Locals; s++) begin
      if (cfg_q.stream[s].role inside {LinkRoleSource, LinkRoleAdd, LinkRoleAddSink,
                                       LinkRoleLoop}) begin
        source_used[(cfg_q.op==LinkOpBcast)?0 : s] = 1'b1;
      end
    end
  end

  for (genvar source = 0; source < Locals; source++) begin : gen_skid
    logic [1:0] unused_count;

    assign skid_push[source] = src_valid_i[source] && src_ready_o[source] &&
        (skid_valid[source] || !source_release[source]);

    gn_fifo #(
        .T    (flit_t),
        .Depth(SkidDepth)
    ) u_skid (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_i),
        .in_valid_i (skid_push[source]),
        .in_ready_o (skid_ready[source]),
        .in_i       (src_flit_i[source]),
        .out_valid_o(skid_valid[source]),
        .out_ready_i(source_release[source]),
        .out_o      (skid_flit[source]),
        .count_o    (unused_count)
    );

    assign src_ready_o[source] = source_used[source] && skid_ready[source];
    assign source_valid[source] = skid_valid[source] || (src_valid_i[source] && src_ready_o[source]);
    assign source_flit[source] = skid_valid[source] ? skid_flit[source] : src_flit_i[source];
  end

  // ==========================================================================
  // Streams
  // ==========================================================================

  logic  [Streams-1:0]                in_valid;
  flit_t [Streams-1:0]                in_flit;
  logic  [Streams-1:0]                in_take;
  logic  [Streams-1:0][LocalBits-1:0] local_index;
  logic  [Streams-1:0]                local_user;
  logic  [Streams-1:0]                local_valid;
  logic  [Streams-1:0]                local_take;
  logic  [Streams-1:0]                taken_q;
  logic  [Streams-1:0]                out_request;
  logic  [Streams-1:0]                out_grant;
  logic  [Streams-1:0]                stream_bit;
  logic  [Streams-1:0]                link_valid;
  flit_t [Streams-1:0]                link_flit;
  logic  [Streams-1:0]                stage_sink_valid;
  flit_t [Streams-1:0]                stage_sink_flit;
  logic  [Streams-1:0]                stage_sink_ready;
  logic  [Streams-1:0]                stream_ended;

  // Operands. Two streams share an input only in the two-PU REDUCE, where the
  // stream bit of the head flit names its stream.
  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      in_valid[s] = 1'b0;
      in_flit[s]  = '0;
      for (int port = 0; port < Ports; port++) begin
        if (in_sel[s][port]) begin
          in_valid[s] = head_valid[port] && (head[port].stream == (in_shared[port] && s[0]));
          in_flit[s]  = head[port];
        end
      end
      // a port shared against the rules goes to the lower streams alone
      if (s >= Locals && (in_sel[s] & (in_sel[0] | in_sel[1])) != '0) begin
        in_valid[s] = 1'b0;
      end
      stream_bit[s] = ((out_sel[s] & out_shared) != '0) && s[0];

      // BROADCAST at SRC_PU feeds both Source streams from source 0
      local_index[s] = (cfg_q.op == LinkOpBcast) ? '0 : LocalBits'(s);
      local_user[s]  = s < Locals && cfg_q.stream[s].role inside {LinkRoleSource, LinkRoleAdd,
          LinkRoleAddSink, LinkRoleLoop};
      local_valid[s] = local_user[s] && source_valid[local_index[s]] && !taken_q[s];
    end
  end

  always_comb begin
    pop = '0;
    for (int s = 0; s < Streams; s++) begin
      pop |= in_sel[s] & {Ports{in_take[s]}};
    end
  end

  // Local sources. A shared source is released once every stream reading it
  // has taken the flit.
  always_comb begin
    for (int source = 0; source < Locals; source++) begin
      logic all_taken;
      all_taken = 1'b1;
      for (int s = 0; s < Streams; s++) begin
        if (local_user[s] && local_index[s] == LocalBits'(source)) begin
          all_taken = all_taken && (taken_q[s] || local_take[s]);
        end
      end
      source_release[source] = source_valid[source] && source_used[source] && all_taken;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (clear_i || cfg_valid_i) begin
      taken_q <= '0;
    end else begin
      for (int s = 0; s < Streams; s++) begin
        if (source_release[local_index[s]]) begin
          taken_q[s] <= 1'b0;
        end else if (local_take[s]) begin
          taken_q[s] <= 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < Streams; s++) begin : gen_stream
    gn_link_stage #(
        .flit_t   (flit_t),
        .LaneWidth(LaneWidth)
    ) u_stage (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .load_i       (cfg_valid_i || clear_i),
        .role_i       (cfg_q.stream[s].role),
        .blocks_i     (cfg_q.stream[s].blocks),
        .op_i         (cfg_q.op),
        .epoch_i      (cfg_q.commit[0]),
        .stream_bit_i (stream_bit[s]),
        .in_valid_i   (in_valid[s]),
        .in_flit_i    (in_flit[s]),
        .in_take_o    (in_take[s]),
        .local_valid_i(local_valid[s]),
        .local_flit_i (source_flit[local_index[s]]),
        .local_take_o (local_take[s]),
        .out_request_o(out_request[s]),
        .out_grant_i  (out_grant[s]),
        .link_valid_o (link_valid[s]),
        .link_flit_o  (link_flit[s]),
        .sink_valid_o (stage_sink_valid[s]),
        .sink_ready_i (stage_sink_ready[s]),
        .sink_flit_o  (stage_sink_flit[s]),
        .ended_o      (stream_ended[s])
    );
  end

  // ==========================================================================
  // Output arbitration
  // ==========================================================================

  // Streams meet on one output only in the two-PU REDUCE, always streams 0
  // and 1. The stream granted last yields to the other. Stream 2 yields to
  // both, so that a configuration against the rules still sends one flit per
  // credit.
  logic [ Ports-1:0] last_grant_q;
  logic [Locals-1:0] beaten;

  always_comb begin
    for (int s = 0; s < Locals; s++) begin
      beaten[s] = out_request[1-s] && (out_sel[s] & out_sel[1-s]) != '0 &&
          (((out_sel[s] & last_grant_q) != '0) == (s == 0));
    end
    spend = '0;
    for (int s = 0; s < Streams; s++) begin
      out_grant[s] = out_request[s] && ((out_sel[s] & credit_available) != '0) &&
          !(s < Locals && beaten[s]);
      if (s >= Locals) begin
        for (int other = 0; other < Locals; other++) begin
          if (out_request[other] && (out_sel[s] & out_sel[other]) != '0) begin
            out_grant[s] = 1'b0;
          end
        end
      end
      spend |= out_sel[s] & {Ports{out_grant[s]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_grant_q <= '0;
    end else if (clear_i || cfg_valid_i) begin
      last_grant_q <= '0;
    end else begin
      for (int s = 0; s < Locals; s++) begin
        for (int port = 0; port < Ports; port++) begin
          if (out_grant[s] && out_sel[s][port] && out_shared[port]) begin
            last_grant_q[port] <= s[0] == 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Output registers
  // ==========================================================================

  logic  [Ports-1:0] out_valid_q;
  flit_t [Ports-1:0] out_flit_q;
  logic  [Ports-1:0] out_valid;
  flit_t [Ports-1:0] out_flit;

  always_comb begin
    out_valid = '0;
    out_flit  = '0;
    for (int port = 0; port < Ports; port++) begin
      for (int s = 0; s < Streams; s++) begin
        if (link_valid[s] && out_sel[s][port]) begin
          out_valid[port] = 1'b1;
          out_flit[port]  = out_flit[port] | link_flit[s];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= out_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < Ports; port++) begin
      if (out_valid[port]) begin
        out_flit_q[port] <= out_flit[port];
      end
    end
  end

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      link_req_o[port]       = '0;
      link_req_o[port].valid = out_valid_q[port];
      link_req_o[port].flit  = out_flit_q[port];
    end
  end

  // ==========================================================================
  // Local sinks
  // ==========================================================================

  always_comb begin
    for (int sink = 0; sink < Locals; sink++) begin
      sink_valid_o[sink]     = stage_sink_valid[sink];
      sink_flit_o[sink]      = stage_sink_flit[sink];
      stage_sink_ready[sink] = sink_ready_i[sink];
    end
    for (int s = Locals; s < Streams; s++) begin
      stage_sink_ready[s] = 1'b0;
    end
  end

  // ==========================================================================
  // End of collective
  // ==========================================================================

  logic                      ended_q;
  logic [LinkCommitBits-1:0] ended_count_q;
  logic                      ended;

  assign ended = (&stream_ended) && (&buffer_empty) && (&credit_full);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q       <= 1'b1;
      ended_count_q <= '0;
    end else if (clear_i) begin
      ended_q       <= 1'b1;
      ended_count_q <= '0;
    end else if (cfg_valid_i) begin
      ended_q <= 1'b0;
    end else begin
      ended_q <= ended;
      if (ended && !ended_q) begin
        ended_count_q <= ended_count_q + 1'b1;
      end
    end
  end

  assign ended_o       = ended_q;
  assign ended_count_o = ended_count_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [Streams-1:0] stream_sinks;
  logic [  Ports-1:0] flit_on_unused;
  logic [  Ports-1:0] flit_of_other_collective;

  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      stream_sinks[s] = cfg_q.stream[s].role inside {LinkRoleCopy, LinkRoleSink,
          LinkRoleAddSink, LinkRoleLoop};
    end
    for (int port = 0; port < Ports; port++) begin
      flit_on_unused[port] = link_req_i[port].valid && !in_used[port];
      flit_of_other_collective[port] = link_req_i[port].valid &&
          (link_req_i[port].flit.epoch != cfg_q.commit[0] || link_req_i[port].flit.op != cfg_q.op);
    end
  end

  a_commit_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_valid_i |-> ended_q);

  a_clear_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> ended_q &&
      (&buffer_empty) && (&credit_full));

  a_flit_on_used_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flit_on_unused == '0);

  a_flit_epoch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flit_of_other_collective == '0);

  a_forward_only_stream_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !stream_sinks[Streams-1] && !local_user[Streams-1]);

  a_sharing_only_streams_zero_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((in_sel[Streams-1] & in_shared) == '0) && ((out_sel[Streams-1] & out_shared) == '0));

  logic [Ports-1:0] pop_collision;
  logic [Ports-1:0] spend_collision;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      logic [Streams-1:0] takers;
      logic [Streams-1:0] senders;
      for (int s = 0; s < Streams; s++) begin
        takers[s]  = in_take[s] && in_sel[s][port];
        senders[s] = out_grant[s] && out_sel[s][port];
      end
      pop_collision[port]   = !$onehot0(takers);
      spend_collision[port] = !$onehot0(senders);
    end
  end

  a_one_pop_per_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_collision == '0);

  a_one_flit_per_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spend_collision == '0);

  a_ended_credits_home :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ended_q |-> (&credit_full) &&
      (&buffer_empty) && out_valid_q == '0);

  a_ended_rises_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i && !$past(
      clear_i
  ) && $rose(
      ended_q
  ) |-> ended_count_q == $past(
      ended_count_q
  ) + 1'b1);
`endif

endmodule
