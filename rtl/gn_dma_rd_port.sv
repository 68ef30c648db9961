// ============================================================================
// gn_dma_rd_port.sv : read engine of one HBM read port
// ============================================================================

module gn_dma_rd_port #(
    parameter gn_pkg::gn_cfg_t Cfg        = gn_pkg::GnCfgFull,
    parameter type             req_t      = gn_pkg::gn_hbm_rd_req_t,
    parameter type             rsp_t      = gn_pkg::gn_hbm_rd_rsp_t,
    parameter type             r_t        = gn_pkg::gn_hbm_r_t,
    parameter type             burst_t    = gn_dma_pkg::gn_dma_burst_t,
    parameter type             res_info_t = gn_dma_pkg::gn_dma_res_info_t,
    parameter type             wgt_info_t = gn_dma_pkg::gn_dma_wgt_info_t,
    parameter type             wslot_t    = gn_dma_pkg::gn_dma_wslot_t,
    parameter int unsigned     QueueDepth = 8,

    localparam int unsigned BankBits  = $clog2(gn_pkg::BeatBytes / 2),
    localparam int unsigned NumBanks  = 8,
    localparam int unsigned NumLanes  = 4 * NumBanks,
    localparam int unsigned RowBits   = 8,
    localparam int unsigned WordBits  = NumBanks * 256,
    localparam int unsigned SpaceBits = $clog2(QueueDepth + 1)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           clear_i,
    input  logic                                           stop_i,
    input  logic                                           open_next_i,
    input  logic                                           throttle_next_i,
    input  logic                                           pack_i,
    input  logic              [                       1:0] burst_valid_i,
    output logic              [             SpaceBits-1:0] burst_space_o,
    input  burst_t            [                       1:0] burst_i,
    output req_t                                           rd_req_o,
    input  rsp_t                                           rd_rsp_i,
    output logic                                           abuf_valid_o,
    input  logic                                           abuf_ready_i,
    output logic                                           accbuf_valid_o,
    input  logic                                           accbuf_ready_i,
    output logic              [               RowBits-1:0] land_row_o,
    output logic              [              NumBanks-1:0] land_banks_o,
    output logic              [              NumLanes-1:0] land_lanes_o,
    output logic              [              WordBits-1:0] land_wdata_o,
    output logic                                           land_done_o,
    output logic              [gn_dma_pkg::ResTagBits-1:0] land_done_tag_o,
    output logic                                           wslot_valid_o,
    input  logic                                           wslot_ready_i,
    output wslot_t                                         wslot_o,
    output logic                                           err_valid_o,
    output gn_pkg::gn_err_e                                err_code_o,
    output gn_pkg::gn_laddr_t                              err_addr_o,
    output logic                                           idle_o,
    output logic                                           beat_o
);

  import gn_pkg::*;
  import gn_dma_pkg::*;

  localparam int unsigned IdBits = $clog2(Cfg.max_outstanding);
  localparam int unsigned CountBits = $clog2(Cfg.max_outstanding + 1);
  localparam int unsigned AxiSize = $clog2(BeatBytes);

  // ==========================================================================
  // AR queue and issue register
  // ==========================================================================

  localparam int unsigned QueuePtrBits = $clog2(QueueDepth);
  localparam int unsigned PaceBits = 3;
  localparam logic [PaceBits-1:0] PaceBeats = 3'd2;

  burst_t                        queue_q       [QueueDepth];
  logic       [QueuePtrBits-1:0] queue_wr_q;
  logic       [QueuePtrBits-1:0] queue_rd_q;
  logic       [   SpaceBits-1:0] queue_count_q;
  logic       [             1:0] queue_push;
  burst_t                        queue_head;
  logic                          queue_valid;
  logic                          queue_pop;
  logic                          ar_valid_q;
  gn_hbm_ax_t                    ar_q;
  logic                          ar_free;
  logic                          alloc_ready;
  logic       [      IdBits-1:0] alloc_id;
  res_info_t                     alloc_res;
  wgt_info_t                     alloc_wgt;
  logic       [   CountBits-1:0] outstanding;

  // The generator can hand over two bursts in one cycle, first in [0]. A stop
  // drops the bursts that have not been issued.
  assign queue_push    = 2'(burst_valid_i[0]) + 2'(burst_valid_i[1]);
  assign queue_valid   = queue_count_q != '0;
  assign queue_head    = queue_q[queue_rd_q];
  assign burst_space_o = SpaceBits'(QueueDepth) - queue_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wr_q    <= '0;
      queue_rd_q    <= '0;
      queue_count_q <= '0;
    end else if (clear_i || stop_i) begin
      queue_wr_q    <= '0;
      queue_rd_q    <= '0;
      queue_count_q <= '0;
    end else begin
      queue_wr_q    <= queue_wr_q + QueuePtrBits'(queue_push);
      queue_rd_q    <= queue_rd_q + QueuePtrBits'(queue_pop);
      queue_count_q <= queue_count_q + SpaceBits'(queue_push) - SpaceBits'(queue_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (burst_valid_i[0]) begin
      queue_q[queue_wr_q] <= burst_i[0];
    end
    if (burst_valid_i[1]) begin
      queue_q[queue_wr_q+1'b1] <= burst_i[1];
    end
  end

  // Requests leave for at most two beats of data per cycle, twice the rate at
  // which the data returns. The latency window still fills quickly at the start
  // of a stream, but IDs freed in a bunch go out spread in time. Back-to-back
  // ARs would come due together and leave the port idle later.
  logic [PaceBits-1:0] pace_q;
  logic                pace_ok;
  logic                gate_ok;

  assign pace_ok   = pace_q <= PaceBeats;
  assign ar_free   = !ar_valid_q || rd_rsp_i.ar_ready;
  assign queue_pop = queue_valid && ar_free && !stop_i && alloc_ready && pace_ok && gate_ok;

  // ==========================================================================
  // Thermal read allowance
  // ==========================================================================

  // An AR popped now raises ARVALID in the next cycle, which is the cycle that
  // the gate and the allowance apply to, so the register holds the allowance
  // of the next cycle and the gate comes one cycle ahead.
  localparam int unsigned AllowBits = $clog2(gn_pkg::ThermAllow + 1);
  localparam logic [AllowBits-1:0] AllowFull = AllowBits'(gn_pkg::ThermAllow);

  logic [AllowBits-1:0] allow_q;
  logic [  AllowBits:0] allow_sum;
  logic [AllowBits-1:0] pop_beats;

  assign pop_beats = AllowBits'(queue_head.len) + 1'b1;
  assign gate_ok = open_next_i && pop_beats <= allow_q;
  assign allow_sum = (AllowBits + 1)'(allow_q) + (AllowBits + 1)'(open_next_i)
                     - (queue_pop ? (AllowBits + 1)'(pop_beats) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allow_q <= AllowFull;
    end else if (clear_i || !throttle_next_i) begin
      allow_q <= AllowFull;
    end else begin
      allow_q <= (allow_sum > (AllowBits + 1)'(AllowFull)) ? AllowFull : AllowBits'(allow_sum);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pace_q <= '0;
    end else if (clear_i) begin
      pace_q <= '0;
    end else begin
      pace_q <= ((pace_q > PaceBeats) ? pace_q - PaceBeats : '0)
                + (queue_pop ? PaceBits'(queue_head.len) + 1'b1 : '0);
    end
  end

  always_comb begin
    alloc_res           = '0;
    alloc_res.addr      = queue_head.addr;
    alloc_res.dest      = queue_head.dest;
    alloc_res.land_addr = queue_head.land_addr;
    alloc_res.tag       = queue_head.tag;
    alloc_wgt           = '0;
    alloc_wgt.addr      = queue_head.addr;
    alloc_wgt.seq       = queue_head.seq;
    alloc_wgt.rot       = queue_head.rot;
  end

  // an AR already presented stays until accepted, even after a stop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (clear_i) begin
      ar_valid_q <= 1'b0;
    end else if (queue_pop) begin
      ar_valid_q <= 1'b1;
    end else if (rd_rsp_i.ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      ar_q                <= '0;
      ar_q.id[IdBits-1:0] <= alloc_id;
      ar_q.addr           <= AxiAddrBits'(queue_head.addr);
      ar_q.len            <= 8'(queue_head.len);
      ar_q.size           <= 3'(AxiSize);
      ar_q.burst          <= AxiBurstIncr;
    end
  end

  // ==========================================================================
  // Tracker
  // ==========================================================================

  r_t                          head;
  logic                        head_take;
  logic                        head_weight;
  logic                        head_error;
  logic                        head_discard;
  logic                        ret_known;
  logic      [BeatIdxBits-1:0] ret_beat;
  res_info_t                   ret_res;
  wgt_info_t                   ret_wgt;

  gn_dma_rd_track #(
      .Cfg       (Cfg),
      .res_info_t(res_info_t),
      .wgt_info_t(wgt_info_t)
  ) u_track (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .alloc_valid_i(queue_valid && ar_free && !stop_i && pace_ok && gate_ok),
      .alloc_ready_o(alloc_ready),
      .alloc_cls_i  (queue_head.cls),
      .alloc_res_i  (alloc_res),
      .alloc_wgt_i  (alloc_wgt),
      .alloc_id_o   (alloc_id),
      .ret_valid_i  (head_take),
      .ret_id_i     (head.id[IdBits-1:0]),
      .ret_last_i   (head.last),
      .ret_known_o  (ret_known),
      .ret_beat_o   (ret_beat),
      .ret_res_o    (ret_res),
      .ret_wgt_o    (ret_wgt),
      .outstanding_o(outstanding)
  );

  // ==========================================================================
  // R skid buffers, one per class
  // ==========================================================================

  r_t         weight_head;
  r_t         reserved_head;
  logic       weight_valid;
  logic       reserved_valid;
  logic       weight_pop;
  logic       reserved_pop;
  logic       weight_room;
  logic       reserved_room;
  logic [1:0] weight_count;
  logic       in_weight;
  logic       r_ready;

  // RREADY follows the class of the beat on the port, so only a blocked class waits
  assign in_weight = (rd_rsp_i.r.id == '0);
  assign r_ready   = rst_ni && (in_weight ? weight_room : reserved_room);

  gn_fifo #(
      .T    (r_t),
      .Depth(2)
  ) u_weight_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (rd_rsp_i.r_valid && in_weight && rst_ni),
      .in_ready_o (weight_room),
      .in_i       (rd_rsp_i.r),
      .out_valid_o(weight_valid),
      .out_ready_i(weight_pop),
      .out_o      (weight_head),
      .count_o    (weight_count)
  );

  gn_fifo #(
      .T    (r_t),
      .Depth(2)
  ) u_reserved_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (rd_rsp_i.r_valid && !in_weight && rst_ni),
      .in_ready_o (reserved_room),
      .in_i       (rd_rsp_i.r),
      .out_valid_o(reserved_valid),
      .out_ready_i(reserved_pop),
      .out_o      (reserved_head),
      .count_o    ()
  );

  always_comb begin
    rd_req_o          = '0;
    rd_req_o.ar       = ar_q;
    rd_req_o.ar_valid = ar_valid_q;
    rd_req_o.r_ready  = r_ready;
  end

  assign beat_o = rd_rsp_i.r_valid && r_ready;

  // ==========================================================================
  // Beat routing
  // ==========================================================================

  logic                       land_valid_q;
  gn_land_e                   land_dest_q;
  logic     [BufAddrBits-1:0] land_addr_q;
  logic     [HbmDataBits-1:0] land_data_q;
  logic                       land_last_q;
  logic     [ ResTagBits-1:0] land_tag_q;
  logic                       land_accept;
  logic                       land_free;
  logic                       land_load;

  logic     [            1:0] slot_full_q;
  logic                       fill_q;
  logic                       drain_q;
  wslot_t   [            1:0] slot_q;
  logic                       slot_write;

  logic                       weight_ok;
  logic                       reserved_ok;
  logic                       pick_weight;

  assign land_accept = land_valid_q && ((land_dest_q == LandAbuf) ? abuf_ready_i : accbuf_ready_i);
  assign land_free = !land_valid_q || land_accept;

  assign weight_ok = weight_valid && (stop_i || weight_head.resp[1] || !slot_full_q[fill_q]);
  assign reserved_ok = reserved_valid && (stop_i || reserved_head.resp[1] || land_free);

  // one beat per cycle reaches the tracker, and a full weight queue goes first
  assign pick_weight = weight_ok && (!reserved_ok || (weight_count == 2'd2));
  assign head = pick_weight ? weight_head : reserved_head;
  assign head_take = weight_ok || reserved_ok;
  assign weight_pop = head_take && pick_weight;
  assign reserved_pop = head_take && !pick_weight;

  assign head_weight = pick_weight;
  assign head_error = head.resp[1];
  assign head_discard = stop_i || head_error;

  assign land_load = head_take && !head_discard && !head_weight;
  assign slot_write = head_take && !head_discard && head_weight;

  // ==========================================================================
  // Errors
  // ==========================================================================

  assign err_valid_o = head_take && head_error && !stop_i;
  assign err_code_o = (head.resp == AxiRespDecerr) ? ErrRdDecerr : ErrRdSlverr;
  assign err_addr_o = head_weight ? ret_wgt.addr : ret_res.addr;

  // ==========================================================================
  // Reserved landing
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_valid_q <= 1'b0;
    end else if (clear_i) begin
      land_valid_q <= 1'b0;
    end else if (land_load) begin
      land_valid_q <= 1'b1;
    end else if (land_accept) begin
      land_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (land_load) begin
      land_dest_q <= ret_res.dest;
      land_addr_q <= ret_res.land_addr + (BufAddrBits'(ret_beat) << BeatShift);
      land_data_q <= head.data;
      land_last_q <= head.last;
      land_tag_q  <= ret_res.tag;
    end
  end

  // the beat is replicated across the row and the bank mask picks two banks
  assign abuf_valid_o    = land_valid_q && (land_dest_q == LandAbuf);
  assign accbuf_valid_o  = land_valid_q && (land_dest_q == LandAccbuf);
  assign land_row_o      = land_addr_q[BufAddrBits-1-:RowBits];
  assign land_banks_o    = NumBanks'(2'b11) << land_addr_q[BankBits+:3];
  assign land_lanes_o    = NumLanes'(8'hFF) << {land_addr_q[BeatShift+:2], 3'b000};
  assign land_wdata_o    = {(WordBits / HbmDataBits) {land_data_q}};
  assign land_done_o     = land_accept && land_last_q;
  assign land_done_tag_o = land_tag_q;

  // ==========================================================================
  // Weight burst assembly
  // ==========================================================================

  // A collective read packs the beats of the port into slots in arrival
  // order, whatever their bursts. A part-filled slot is closed once the port
  // has nothing outstanding, because the stream may need its beats before
  // any more are issued.
  logic [BeatIdxBits-1:0] pack_fill_q;
  logic [BeatIdxBits-1:0] slot_beat;
  logic                   slot_close;
  logic                   pack_flush;

  assign slot_beat = pack_i ? pack_fill_q : ret_beat;
  assign slot_close = slot_write && (pack_i ? (pack_fill_q == BeatIdxBits'(BurstBeats - 1)) : head.last);
  assign pack_flush = pack_i && !slot_write && !slot_full_q[fill_q] && (pack_fill_q != '0)
                      && (outstanding == '0) && !weight_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_full_q <= '0;
      fill_q      <= 1'b0;
      drain_q     <= 1'b0;
      pack_fill_q <= '0;
    end else if (clear_i || stop_i) begin
      slot_full_q <= '0;
      fill_q      <= 1'b0;
      drain_q     <= 1'b0;
      pack_fill_q <= '0;
    end else begin
      if (slot_close || pack_flush) begin
        slot_full_q[fill_q] <= 1'b1;
        fill_q              <= !fill_q;
      end
      if (slot_close || pack_flush) begin
        pack_fill_q <= '0;
      end else if (slot_write && pack_i) begin
        pack_fill_q <= pack_fill_q + 1'b1;
      end
      if (wslot_valid_o && wslot_ready_i) begin
        slot_full_q[drain_q] <= 1'b0;
        drain_q              <= !drain_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_write) begin
      for (int unsigned beat = 0; beat < BurstBeats; beat++) begin
        if (slot_beat == BeatIdxBits'(beat)) begin
          slot_q[fill_q].data[beat*HbmDataBits+:HbmDataBits] <= head.data;
        end
      end
    end
    if (slot_close) begin
      slot_q[fill_q].seq   <= pack_i ? '0 : ret_wgt.seq;
      slot_q[fill_q].rot   <= pack_i ? '0 : ret_wgt.rot;
      slot_q[fill_q].count <= (BeatIdxBits + 1)'(slot_beat) + 1'b1;
    end else if (pack_flush) begin
      slot_q[fill_q].seq   <= '0;
      slot_q[fill_q].rot   <= '0;
      slot_q[fill_q].count <= (BeatIdxBits + 1)'(pack_fill_q);
    end
  end

  assign wslot_valid_o = slot_full_q[drain_q] && !stop_i;
  assign wslot_o = slot_q[drain_q];

  assign idle_o = !queue_valid && !ar_valid_q && (outstanding == '0) && !weight_valid
                  && !reserved_valid && !land_valid_q && (slot_full_q == '0) && (pack_fill_q == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic       ar_stall;
  logic       land_stall;
  logic       slot_hold;
  logic [2:0] stop_age_q;

  assign ar_stall   = ar_valid_q && !rd_rsp_i.ar_ready && !clear_i;
  assign land_stall = land_valid_q && !land_accept && !clear_i;
  assign slot_hold  = wslot_valid_o && !wslot_ready_i && !stop_i && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_age_q <= '0;
    end else if (!stop_i) begin
      stop_age_q <= '0;
    end else if (stop_age_q != 3'd4) begin
      stop_age_q <= stop_age_q + 1'b1;
    end
  end

  if (QueueDepth < 2 || (QueueDepth & (QueueDepth - 1)) != 0) begin : gen_bad_queue
    $error("gn_dma_rd_port: queue depth %0d is not a power of two", QueueDepth);
  end

  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_stall |=> ar_valid_q);

  a_ar_in_allowance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_pop |-> open_next_i && pop_beats <= allow_q);

  a_allowance_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) allow_q <= AllowFull);

  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i && !stop_i |-> SpaceBits'(queue_push) <= burst_space_o);

  a_queue_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_valid_i[1] |-> burst_valid_i[0]);

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_stall |=> $stable(ar_q));

  a_land_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) land_stall |=> land_valid_q);

  a_land_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) land_stall |=> $stable(land_addr_q));

  a_land_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) land_stall |=> $stable(land_data_q));

  a_wslot_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_hold |=> stop_i || $stable(wslot_o));

  a_beat_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_take |-> ret_known);

  a_skid_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!weight_valid || (weight_head.id == '0)) && (!reserved_valid || (reserved_head.id != '0)));

  a_weight_four_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_write && head.last && !pack_i |-> ret_beat == BeatIdxBits'(BurstBeats - 1));

  a_pack_weight_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pack_i && head_take |-> head_weight);

  // discard mode empties both two-beat skid buffers within four cycles
  a_discard_rready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_age_q == 3'd4 |-> r_ready);
`endif

endmodule
