// ============================================================================
// gn_dma.sv : stream DMA with two read engines and one write engine
// ============================================================================

module gn_dma #(
    parameter gn_pkg::gn_cfg_t Cfg = gn_pkg::GnCfgFull,

    localparam int unsigned NumPorts = 2,
    localparam int unsigned NumBanks = 8,
    localparam int unsigned NumLanes = 4 * NumBanks,
    localparam int unsigned RowBits = 8,
    localparam int unsigned WordBits = NumBanks * 256,
    localparam int unsigned SeqBits = gn_dma_pkg::WgtSeqBits,
    localparam int unsigned RotBits = gn_dma_pkg::RotBits,
    localparam int unsigned WfRows = 2 ** (SeqBits - 1),
    localparam int unsigned WfRowBits = SeqBits - 1
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 clear_i,
    input  logic                                                 abort_i,
    input  logic                                                 open_next_i,
    input  logic                                                 throttle_next_i,
    input  logic                                                 desc_valid_i,
    output logic                                                 desc_ready_o,
    input  gn_pkg::gn_rd_desc_t                                  desc_i,
    output gn_pkg::gn_hbm_rd_req_t [ NumPorts-1:0]               rd_req_o,
    input  gn_pkg::gn_hbm_rd_rsp_t [ NumPorts-1:0]               rd_rsp_i,
    output gn_pkg::gn_hbm_wr_req_t                               wr_req_o,
    input  gn_pkg::gn_hbm_wr_rsp_t                               wr_rsp_i,
    output logic                   [ NumPorts-1:0]               abuf_req_valid_o,
    input  logic                   [ NumPorts-1:0]               abuf_req_ready_i,
    output logic                   [ NumPorts-1:0]               abuf_req_write_o,
    output logic                   [ NumPorts-1:0][ RowBits-1:0] abuf_req_row_o,
    output logic                   [ NumPorts-1:0][NumBanks-1:0] abuf_req_banks_o,
    output logic                   [ NumPorts-1:0][NumLanes-1:0] abuf_req_lanes_o,
    output logic                   [ NumPorts-1:0][WordBits-1:0] abuf_req_wdata_o,
    output logic                   [ NumPorts-1:0]               accbuf_req_valid_o,
    input  logic                   [ NumPorts-1:0]               accbuf_req_ready_i,
    output logic                   [ NumPorts-1:0]               accbuf_req_write_o,
    output logic                   [ NumPorts-1:0][ RowBits-1:0] accbuf_req_row_o,
    output logic                   [ NumPorts-1:0][NumBanks-1:0] accbuf_req_banks_o,
    output logic                   [ NumPorts-1:0][NumLanes-1:0] accbuf_req_lanes_o,
    output logic                   [ NumPorts-1:0][WordBits-1:0] accbuf_req_wdata_o,
    output logic                                                 res_done_o,
    output logic                                                 wf_wr_valid_o,
    input  logic                                                 wf_wr_ready_i,
    output logic                   [  SeqBits-1:0]               wf_wr_seq_o,
    output logic                   [  RotBits-1:0]               wf_wr_rot_o,
    output logic                   [ WordBits-1:0]               wf_wr_data_o,
    input  logic                   [  SeqBits-1:0]               wf_rd_seq_i,
    output logic                                                 wf_coll_o,
    input  logic                   [   WfRows-1:0]               wf_row_valid_i,
    output logic                                                 wf_coll_rd_valid_o,
    input  logic                                                 wf_coll_rd_ready_i,
    output logic                   [WfRowBits-1:0]               wf_coll_rd_row_o,
    input  logic                                                 wf_coll_rdata_valid_i,
    input  logic                   [ WordBits-1:0]               wf_rdata_i,
    input  logic                                                 wf_rdata_double_i,
    output logic                                                 wf_coll_release_o,
    output logic                   [WfRowBits-1:0]               wf_coll_release_row_o,
    input  logic                                                 coll_rd_valid_i,
    output logic                                                 coll_rd_ready_o,
    input  gn_pkg::gn_coll_rd_t                                  coll_rd_i,
    output logic                   [ NumPorts-1:0]               coll_flit_valid_o,
    input  logic                   [ NumPorts-1:0]               coll_flit_ready_i,
    output gn_pkg::gn_link_flit_t  [ NumPorts-1:0]               coll_flit_o,
    input  logic                                                 wr_valid_i,
    output logic                                                 wr_ready_o,
    input  gn_pkg::gn_wr_piece_t                                 wr_piece_i,
    output logic                                                 wr_done_o,
    output logic                                                 err_valid_o,
    output gn_pkg::gn_err_e                                      err_code_o,
    output gn_pkg::gn_laddr_t                                    err_addr_o,
    output logic                                                 drained_o,
    output logic                   [ NumPorts-1:0]               perf_rd_beat_o,
    output logic                                                 perf_wr_beat_o
);

  import gn_pkg::*;
  import gn_dma_pkg::*;

  localparam int unsigned PortBit = $clog2(Cfg.burst_bytes);

  logic                                        stop_q;

  logic                                        coll_active;
  logic                                        coll_idle;
  logic          [NumPorts-1:0]                coll_push;
  logic          [NumPorts-1:0]                coll_room;
  gn_dma_burst_t [NumPorts-1:0]                coll_burst;
  logic          [NumPorts-1:0][WfRowBits-2:0] coll_land_ptr;
  logic                                        coll_land;
  logic                                        coll_ecc_err;

  // ==========================================================================
  // Descriptor queue
  // ==========================================================================

  gn_rd_desc_t                                 desc_head;
  logic                                        desc_head_valid;
  logic                                        desc_pop;
  logic                                        desc_queue_ready;

  gn_fifo #(
      .T    (gn_rd_desc_t),
      .Depth(2)
  ) u_desc_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i || stop_q || abort_i),
      .in_valid_i (desc_valid_i && !stop_q && !coll_active),
      .in_ready_o (desc_queue_ready),
      .in_i       (desc_i),
      .out_valid_o(desc_head_valid),
      .out_ready_i(desc_pop),
      .out_o      (desc_head),
      .count_o    ()
  );

  // The queue empties in the cycle of the abort, in which a stopping item
  // withdraws the descriptor that waits for room. Descriptors that arrive
  // after a stop are taken and dropped. A collective read owns the ports and
  // the weight FIFO until its last flit, so descriptors wait for it.
  assign desc_ready_o = stop_q || (desc_queue_ready && !coll_active);

  // ==========================================================================
  // Address generator
  // ==========================================================================

  localparam int unsigned PortQueue = 8;
  localparam int unsigned SpaceBits = $clog2(PortQueue + 1);
  localparam logic [SpaceBits-1:0] PairSpace = 2;

  gn_dma_burst_t                                burst;
  logic                                         burst_valid;
  logic                                         burst_ready;
  logic                                         burst_port;
  gn_dma_burst_t                                pair;
  logic                                         pair_valid;
  logic                                         pair_ready;
  logic                                         pair_port;
  logic          [NumPorts-1:0][ SpaceBits-1:0] port_space;
  logic          [NumPorts-1:0][           1:0] port_push;
  gn_dma_burst_t [NumPorts-1:0][           1:0] port_burst;
  logic                                         wr_idle;
  logic                                         wr_quiet;
  logic                                         wr_flush;
  logic          [NumPorts-1:0]                 land_done;
  logic          [NumPorts-1:0][ResTagBits-1:0] land_done_tag;
  logic                                         agen_idle;

  gn_dma_agen #(
      .Cfg    (Cfg),
      .desc_t (gn_rd_desc_t),
      .burst_t(gn_dma_burst_t)
  ) u_agen (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .stop_i         (stop_q),
      .desc_valid_i   (desc_head_valid),
      .desc_ready_o   (desc_pop),
      .desc_i         (desc_head),
      .burst_valid_o  (burst_valid),
      .burst_ready_i  (burst_ready),
      .burst_o        (burst),
      .pair_valid_o   (pair_valid),
      .pair_ready_i   (pair_ready),
      .pair_o         (pair),
      .wr_idle_i      (wr_idle),
      .wr_flush_o     (wr_flush),
      .wf_rd_seq_i    (wf_rd_seq_i),
      .land_done_i    (land_done),
      .land_done_tag_i(land_done_tag),
      .res_done_o     (res_done_o),
      .idle_o         (agen_idle)
  );

  // ==========================================================================
  // Burst dispatch
  // ==========================================================================

  // Each port queue takes up to two bursts a cycle. The second burst of a pair
  // goes along only when its own queue has room after the first.
  assign burst_port = burst.addr[PortBit];
  assign pair_port = pair.addr[PortBit];
  assign burst_ready = port_space[burst_port] != '0;
  assign pair_ready  = (pair_port == burst_port) ? (port_space[pair_port] >= PairSpace)
                                                 : (port_space[pair_port] != '0);

  // collective bursts take the queues while no descriptor runs
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      logic first;
      logic second;
      first = burst_valid && burst_ready && (burst_port == 1'(port));
      second = burst_valid && burst_ready && pair_valid && pair_ready && (pair_port == 1'(port));
      port_push[port] = {first && second, first || second};
      port_burst[port][0] = first ? burst : pair;
      port_burst[port][1] = pair;
      if (coll_active) begin
        port_push[port] = {1'b0, coll_push[port]};
        port_burst[port][0] = coll_burst[port];
      end
    end
  end

  // ==========================================================================
  // Read engines
  // ==========================================================================

  gn_dma_wslot_t [NumPorts-1:0]               wslot;
  logic          [NumPorts-1:0]               wslot_valid;
  logic          [NumPorts-1:0]               wslot_ready;
  logic          [NumPorts-1:0]               port_err;
  gn_err_e       [NumPorts-1:0]               port_err_code;
  gn_laddr_t     [NumPorts-1:0]               port_err_addr;
  logic          [NumPorts-1:0]               port_idle;
  logic          [NumPorts-1:0]               rd_beat;
  logic          [NumPorts-1:0][ RowBits-1:0] land_row;
  logic          [NumPorts-1:0][NumBanks-1:0] land_banks;
  logic          [NumPorts-1:0][NumLanes-1:0] land_lanes;
  logic          [NumPorts-1:0][WordBits-1:0] land_wdata;

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    gn_dma_rd_port #(
        .Cfg       (Cfg),
        .req_t     (gn_hbm_rd_req_t),
        .rsp_t     (gn_hbm_rd_rsp_t),
        .burst_t   (gn_dma_burst_t),
        .QueueDepth(PortQueue)
    ) u_rd_port (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .clear_i        (clear_i),
        .stop_i         (stop_q),
        .open_next_i    (open_next_i),
        .throttle_next_i(throttle_next_i),
        .pack_i         (coll_active),
        .burst_valid_i  (port_push[port]),
        .burst_space_o  (port_space[port]),
        .burst_i        (port_burst[port]),
        .rd_req_o       (rd_req_o[port]),
        .rd_rsp_i       (rd_rsp_i[port]),
        .abuf_valid_o   (abuf_req_valid_o[port]),
        .abuf_ready_i   (abuf_req_ready_i[port]),
        .accbuf_valid_o (accbuf_req_valid_o[port]),
        .accbuf_ready_i (accbuf_req_ready_i[port]),
        .land_row_o     (land_row[port]),
        .land_banks_o   (land_banks[port]),
        .land_lanes_o   (land_lanes[port]),
        .land_wdata_o   (land_wdata[port]),
        .land_done_o    (land_done[port]),
        .land_done_tag_o(land_done_tag[port]),
        .wslot_valid_o  (wslot_valid[port]),
        .wslot_ready_i  (wslot_ready[port]),
        .wslot_o        (wslot[port]),
        .err_valid_o    (port_err[port]),
        .err_code_o     (port_err_code[port]),
        .err_addr_o     (port_err_addr[port]),
        .idle_o         (port_idle[port]),
        .beat_o         (rd_beat[port])
    );
  end

  assign abuf_req_write_o   = '1;
  assign abuf_req_row_o     = land_row;
  assign abuf_req_banks_o   = land_banks;
  assign abuf_req_lanes_o   = land_lanes;
  assign abuf_req_wdata_o   = land_wdata;
  assign accbuf_req_write_o = '1;
  assign accbuf_req_row_o   = land_row;
  assign accbuf_req_banks_o = land_banks;
  assign accbuf_req_lanes_o = land_lanes;
  assign accbuf_req_wdata_o = land_wdata;

  // ==========================================================================
  // Weight FIFO write stage
  // ==========================================================================

  logic                                         wf_valid_q;
  gn_dma_wslot_t                                wf_q;
  logic          [ NumPorts-1:0]                wf_ok;
  logic          [ NumPorts-1:0][  SeqBits-1:0] wf_distance;
  logic                                         wf_pick;
  logic                                         wf_load;
  logic          [ NumPorts-1:0][WfRowBits-1:0] wf_half_row;
  logic          [WfRowBits-1:0]                wf_row_pick;
  logic                                         wf_pick_last_q;

  // Stage only bursts whose row is free. A staged burst waiting for its row would block the
  // older rows that the consumer must read first. A collective read gives each port its own
  // half of the rows, filled in order, and the ports take turns.
  for (genvar port = 0; port < NumPorts; port++) begin : g_wf_ok
    assign wf_distance[port] = wslot[port].seq - wf_rd_seq_i;
    assign wf_half_row[port] = {1'(port), coll_land_ptr[port]};
    assign wf_ok[port]       = wslot_valid[port] && (coll_active ? !wf_row_valid_i[wf_half_row[port]]
                                                                 : !wf_distance[port][SeqBits-1]);
  end

  assign wf_pick = coll_active ? (wf_ok[1] && (!wf_ok[0] || !wf_pick_last_q))
                               : (wf_ok[1] && (!wf_ok[0] || (wf_distance[1] < wf_distance[0])));
  assign wf_load = (|wf_ok) && (!wf_valid_q || wf_wr_ready_i) && !stop_q;
  assign wf_row_pick = wf_half_row[wf_pick];
  assign coll_land = wf_load && coll_active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wf_pick_last_q <= 1'b0;
    end else if (clear_i) begin
      wf_pick_last_q <= 1'b0;
    end else if (coll_land) begin
      wf_pick_last_q <= wf_pick;
    end
  end

  assign wslot_ready[0] = wf_load && !wf_pick;
  assign wslot_ready[1] = wf_load && wf_pick;

  // a staged write is held across a stop until the FIFO takes it or both are cleared
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wf_valid_q <= 1'b0;
    end else if (clear_i) begin
      wf_valid_q <= 1'b0;
    end else if (wf_load) begin
      wf_valid_q <= 1'b1;
    end else if (wf_wr_ready_i) begin
      wf_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wf_load) begin
      wf_q <= wslot[wf_pick];
      if (coll_active) begin
        wf_q.seq <= {1'b0, wf_row_pick};
      end
    end
  end

  assign wf_wr_valid_o = wf_valid_q;
  assign wf_wr_seq_o = wf_q.seq;
  assign wf_wr_rot_o = wf_q.rot;
  assign wf_wr_data_o = wf_q.data;

  // ==========================================================================
  // Collective reads
  // ==========================================================================

  // a descriptor presented in the same cycle goes first
  assign coll_idle = !desc_valid_i && !desc_head_valid && agen_idle && (&port_idle) && !wf_valid_q;

  for (genvar port = 0; port < NumPorts; port++) begin : g_coll_room
    assign coll_room[port] = port_space[port] != '0;
  end

  gn_dma_coll #(
      .req_t  (gn_coll_rd_t),
      .flit_t (gn_link_flit_t),
      .burst_t(gn_dma_burst_t)
  ) u_coll (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .stop_i        (stop_q),
      .idle_i        (coll_idle),
      .req_valid_i   (coll_rd_valid_i),
      .req_ready_o   (coll_rd_ready_o),
      .req_i         (coll_rd_i),
      .active_o      (coll_active),
      .push_o        (coll_push),
      .room_i        (coll_room),
      .burst_o       (coll_burst),
      .land_ptr_o    (coll_land_ptr),
      .land_i        (coll_land),
      .land_row_i    (wf_row_pick),
      .land_count_i  (wslot[wf_pick].count),
      .row_valid_i   (wf_row_valid_i),
      .wr_fire_i     (wf_wr_valid_o && wf_wr_ready_i),
      .wr_row_i      (wf_wr_seq_o[WfRowBits-1:0]),
      .rd_valid_o    (wf_coll_rd_valid_o),
      .rd_ready_i    (wf_coll_rd_ready_i),
      .rd_row_o      (wf_coll_rd_row_o),
      .rdata_valid_i (wf_coll_rdata_valid_i),
      .rdata_i       (wf_rdata_i),
      .rdata_double_i(wf_rdata_double_i),
      .release_o     (wf_coll_release_o),
      .release_row_o (wf_coll_release_row_o),
      .ecc_err_o     (coll_ecc_err),
      .flit_valid_o  (coll_flit_valid_o),
      .flit_ready_i  (coll_flit_ready_i),
      .flit_o        (coll_flit_o)
  );

  assign wf_coll_o = coll_active;

  // ==========================================================================
  // Write engine
  // ==========================================================================

  logic      wr_err;
  logic      wr_beat;
  gn_err_e   wr_err_code;
  gn_laddr_t wr_err_addr;

  gn_dma_wr #(
      .Cfg    (Cfg),
      .req_t  (gn_hbm_wr_req_t),
      .rsp_t  (gn_hbm_wr_rsp_t),
      .piece_t(gn_wr_piece_t)
  ) u_wr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .stop_i       (stop_q),
      .flush_i      (wr_flush),
      .piece_valid_i(wr_valid_i),
      .piece_ready_o(wr_ready_o),
      .piece_i      (wr_piece_i),
      .wr_req_o     (wr_req_o),
      .wr_rsp_i     (wr_rsp_i),
      .done_o       (wr_done_o),
      .err_valid_o  (wr_err),
      .err_code_o   (wr_err_code),
      .err_addr_o   (wr_err_addr),
      .idle_o       (wr_idle),
      .quiet_o      (wr_quiet),
      .beat_o       (wr_beat)
  );

  // ==========================================================================
  // Errors, stop and drain
  // ==========================================================================

  logic      err_any;
  logic      err_valid_q;
  gn_err_e   err_code_q;
  gn_laddr_t err_addr_q;

  assign err_any = (|port_err) || wr_err || coll_ecc_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q      <= 1'b0;
      err_valid_q <= 1'b0;
      err_code_q  <= ErrNone;
      err_addr_q  <= '0;
    end else if (clear_i) begin
      stop_q      <= 1'b0;
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= err_any && !stop_q;
      if (abort_i || err_any) begin
        stop_q <= 1'b1;
      end
      if (err_any && !stop_q) begin
        if (port_err[0]) begin
          err_code_q <= port_err_code[0];
          err_addr_q <= port_err_addr[0];
        end else if (port_err[1]) begin
          err_code_q <= port_err_code[1];
          err_addr_q <= port_err_addr[1];
        end else if (coll_ecc_err) begin
          err_code_q <= ErrEccUncorr;
          err_addr_q <= '0;
        end else begin
          err_code_q <= wr_err_code;
          err_addr_q <= wr_err_addr;
        end
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_code_o = err_code_q;
  assign err_addr_o = err_addr_q;

  assign drained_o   = !desc_head_valid && agen_idle && (&port_idle) && (!wf_valid_q || stop_q)
                       && (stop_q ? wr_quiet : wr_idle) && (!coll_active || stop_q);

  // ==========================================================================
  // Counter strobes
  // ==========================================================================

  // the beat strobes leave through flops, so that no path runs from an HBM
  // response to them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_rd_beat_o <= '0;
      perf_wr_beat_o <= 1'b0;
    end else begin
      perf_rd_beat_o <= rd_beat;
      perf_wr_beat_o <= wr_beat;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic               wf_stall;
  logic [SeqBits-1:0] wf_distance_out;

  assign wf_stall        = wf_wr_valid_o && !wf_wr_ready_i && !clear_i;
  assign wf_distance_out = wf_wr_seq_o - wf_rd_seq_i;

  a_wf_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wf_stall |=> wf_wr_valid_o);

  // a waiting descriptor is withdrawn only with the abort or clear that empties the queue
  a_desc_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_valid_i && !desc_ready_o && !clear_i |=> desc_valid_i || abort_i || clear_i);

  a_desc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_valid_i && !desc_ready_o && !clear_i ##1 desc_valid_i |-> $stable(
      desc_i
  ));

  a_wf_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wf_stall |=> $stable(wf_q));

  a_wf_row_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wf_wr_valid_o && !coll_active |-> !wf_distance_out[SeqBits-1]);

  a_coll_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    coll_active && !stop_q |-> !desc_head_valid && agen_idle && !burst_valid);

  a_clear_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> drained_o);

  a_one_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid_o |=> !err_valid_o);
`endif

endmodule
