// ============================================================================
// gn_link_tb.sv : routers joined by repeater flops for the link test
// ============================================================================

// The channels are set up at run time from peer_i, so one build serves rings
// of any length and the 4x4 mesh. Entry {valid, router, port} of router r,
// port p names the router port at the other end of that link.
module gn_link_tb
  import gn_pkg::*;
#(
    parameter int unsigned Routers = 16
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          clear_i,
    input  logic          [Routers-1:0][3:0][        6:0] peer_i,
    input  logic                                          cfg_valid_i,
    input  gn_link_cfg_t  [Routers-1:0]                   cfg_i,
    input  logic          [Routers-1:0][1:0]              src_valid_i,
    input  gn_link_flit_t [Routers-1:0][1:0]              src_flit_i,
    output logic          [Routers-1:0][1:0]              src_ready_o,
    output logic          [Routers-1:0][1:0]              sink_valid_o,
    output gn_link_flit_t [Routers-1:0][1:0]              sink_flit_o,
    input  logic          [Routers-1:0][1:0]              sink_ready_i,
    output logic          [Routers-1:0]                   ended_o,
    output logic          [Routers-1:0][LinkCommitBits-1:0] ended_count_o,
    output logic          [Routers-1:0]                   buffers_empty_o,
    output logic          [Routers-1:0]                   credits_full_o,
    output logic                                          busy_o
);

  gn_link_req_t [Routers-1:0][3:0] router_req_out;
  gn_link_rsp_t [Routers-1:0][3:0] router_rsp_out;
  gn_link_req_t [Routers-1:0][3:0] router_req_in;
  gn_link_rsp_t [Routers-1:0][3:0] router_rsp_in;
  gn_link_req_t [Routers-1:0][3:0] wire_req;
  gn_link_rsp_t [Routers-1:0][3:0] wire_rsp;
  gn_link_rsp_t [Routers-1:0][3:0] peer_rsp;
  int unsigned                     sent     [Routers][4];
  int unsigned                     received [Routers][4];

  // ==========================================================================
  // Channels
  // ==========================================================================

  // Repeater (r, p) carries the flits that router r sends on port p and the
  // credits that come back for them.
  always_comb begin
    for (int r = 0; r < Routers; r++) begin
      for (int p = 0; p < 4; p++) begin
        router_req_in[r][p] = '0;
        peer_rsp[r][p]      = '0;
        if (peer_i[r][p][6]) begin
          router_req_in[r][p] = wire_req[peer_i[r][p][5:2]][peer_i[r][p][1:0]];
          peer_rsp[r][p]      = router_rsp_out[peer_i[r][p][5:2]][peer_i[r][p][1:0]];
        end
        router_rsp_in[r][p] = wire_rsp[r][p];
      end
    end
  end

  for (genvar r = 0; r < Routers; r++) begin : gen_router
    for (genvar p = 0; p < 4; p++) begin : gen_wire
      gn_link_repeater u_repeater (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .req_i (router_req_out[r][p]),
          .req_o (wire_req[r][p]),
          .rsp_i (peer_rsp[r][p]),
          .rsp_o (wire_rsp[r][p])
      );
    end

    gn_link u_link (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .clear_i      (clear_i),
        .link_req_i   (router_req_in[r]),
        .link_rsp_o   (router_rsp_out[r]),
        .link_req_o   (router_req_out[r]),
        .link_rsp_i   (router_rsp_in[r]),
        .cfg_valid_i  (cfg_valid_i),
        .cfg_i        (cfg_i[r]),
        .ended_o      (ended_o[r]),
        .ended_count_o(ended_count_o[r]),
        .src_valid_i  (src_valid_i[r]),
        .src_flit_i   (src_flit_i[r]),
        .src_ready_o  (src_ready_o[r]),
        .sink_valid_o (sink_valid_o[r]),
        .sink_flit_o  (sink_flit_o[r]),
        .sink_ready_i (sink_ready_i[r])
    );

    assign buffers_empty_o[r] = &u_link.buffer_empty;
    assign credits_full_o[r]  = &u_link.credit_full;

    for (genvar p = 0; p < 4; p++) begin : gen_account
      always_comb begin
        sent[r][p] = int'(u_link.gen_credit[p].u_credit.count_q) + int'(u_link.out_valid_q[p]) +
            int'(gen_wire[p].u_repeater.valid_q) + int'(gen_wire[p].u_repeater.credit_q);
        for (int s = 0; s < LinkStreams; s++) begin
          sent[r][p] += int'(u_link.link_valid[s] && u_link.out_sel[s][p]);
        end
        received[r][p] = int'(u_link.gen_in[p].u_inbuf.count) +
            int'(u_link.gen_in[p].u_inbuf.credit_q);
      end
    end
  end

  // ==========================================================================
  // Activity
  // ==========================================================================

  always_comb begin
    busy_o = 1'b0;
    for (int r = 0; r < Routers; r++) begin
      for (int p = 0; p < 4; p++) begin
        busy_o |= router_req_out[r][p].valid || wire_req[r][p].valid ||
            router_rsp_out[r][p].credit || wire_rsp[r][p].credit;
      end
    end
  end

  // ==========================================================================
  // Credit conservation
  // ==========================================================================

  // On every joined channel the sender's counter, the flits in its stage and
  // output registers and on the wire, the receiver's buffer and the credits
  // on their way back add up to the depth.
  logic [Routers-1:0][3:0] unbalanced;

  always_comb begin
    for (int r = 0; r < Routers; r++) begin
      for (int p = 0; p < 4; p++) begin
        unbalanced[r][p] = peer_i[r][p][6] && sent[r][p] +
            received[peer_i[r][p][5:2]][peer_i[r][p][1:0]] != LinkCreditDepth;
      end
    end
  end

  a_credits_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unbalanced == '0);

endmodule
