// ============================================================================
// gn_dma_wr.sv : write coalescer, burst builder and B tracker
// ============================================================================

module gn_dma_wr #(
    parameter gn_pkg::gn_cfg_t Cfg     = gn_pkg::GnCfgFull,
    parameter type             req_t   = gn_pkg::gn_hbm_wr_req_t,
    parameter type             rsp_t   = gn_pkg::gn_hbm_wr_rsp_t,
    parameter type             piece_t = gn_pkg::gn_wr_piece_t,
    parameter type             aw_t    = gn_dma_pkg::gn_dma_aw_t,
    parameter type             wbeat_t = gn_dma_pkg::gn_dma_wbeat_t
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic              stop_i,
    input  logic              flush_i,
    input  logic              piece_valid_i,
    output logic              piece_ready_o,
    input  piece_t            piece_i,
    output req_t              wr_req_o,
    input  rsp_t              wr_rsp_i,
    output logic              done_o,
    output logic              err_valid_o,
    output gn_pkg::gn_err_e   err_code_o,
    output gn_pkg::gn_laddr_t err_addr_o,
    output logic              idle_o,
    output logic              quiet_o,
    output logic              beat_o
);

  import gn_pkg::*;
  import gn_dma_pkg::*;

  localparam int unsigned MaxBursts = Cfg.max_outstanding;
  localparam int unsigned OutBits = $clog2(MaxBursts + 1);
  localparam int unsigned WideBits = 2 * HbmDataBits;
  localparam int unsigned WideStrb = 2 * HbmStrbBits;
  localparam int unsigned TotalBits = 16;
  // six beats keep the queue under the 4,096-bit array size that synthesis maps to macros
  localparam int unsigned WBeatDepth = BurstBeats + 2;
  localparam int unsigned BurstDepth = 4;
  localparam int unsigned DoneDepth = 4;
  localparam int unsigned AxiSize = $clog2(BeatBytes);

  typedef logic [BeatAddrBits-1:0] beat_addr_t;

  // ==========================================================================
  // Piece register and fragment split
  // ==========================================================================

  logic                         piece_valid_q;
  piece_t                       piece_q;
  logic                         second_q;
  logic       [  BeatShift-1:0] offset;
  logic       [  BeatShift+1:0] span_end;
  logic                         span;
  logic       [   WideBits-1:0] wide_data;
  logic       [   WideStrb-1:0] wide_strb;
  logic       [HbmStrbBits-1:0] piece_mask;
  logic                         piece_load;

  logic                         frag_valid;
  logic                         frag_take;
  beat_addr_t                   frag_addr;
  logic       [HbmDataBits-1:0] frag_data;
  logic       [HbmStrbBits-1:0] frag_strb;
  logic                         frag_last;
  logic                         frag_empty;
  logic                         frag_final;

  assign offset = piece_q.addr[BeatShift-1:0];
  assign span_end = (BeatShift + 2)'(offset) + (BeatShift + 2)'(piece_q.nbytes);
  assign span = (span_end > (BeatShift + 2)'(BeatBytes));
  assign piece_mask = (piece_q.nbytes >= 7'(BeatBytes)) ? '1
                      : ~({HbmStrbBits{1'b1}} << piece_q.nbytes[BeatShift-1:0]);
  assign wide_data = WideBits'(piece_q.data) << {offset, 3'b000};
  assign wide_strb = WideStrb'(piece_mask) << offset;

  assign frag_valid = piece_valid_q && !stop_i;
  assign frag_addr = piece_q.addr[LocalAddrBits-1:BeatShift] + beat_addr_t'(second_q);
  assign frag_data = second_q ? wide_data[HbmDataBits+:HbmDataBits] : wide_data[HbmDataBits-1:0];
  assign frag_strb = second_q ? wide_strb[HbmStrbBits+:HbmStrbBits] : wide_strb[HbmStrbBits-1:0];
  assign frag_final = second_q || !span;
  assign frag_last = piece_q.last && frag_final;
  assign frag_empty = (piece_q.nbytes == '0);

  assign piece_ready_o = stop_i || !piece_valid_q || (frag_take && frag_final);
  assign piece_load = piece_valid_i && piece_ready_o && !stop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      piece_valid_q <= 1'b0;
      second_q      <= 1'b0;
    end else if (clear_i || stop_i) begin
      piece_valid_q <= 1'b0;
      second_q      <= 1'b0;
    end else if (piece_load) begin
      piece_valid_q <= 1'b1;
      second_q      <= 1'b0;
    end else if (frag_take) begin
      piece_valid_q <= !frag_final;
      second_q      <= !frag_final;
    end
  end

  always_ff @(posedge clk_i) begin
    if (piece_load) begin
      piece_q <= piece_i;
    end
  end

  // ==========================================================================
  // Beat coalescer
  // ==========================================================================

  logic                         cur_valid_q;
  beat_addr_t                   cur_addr_q;
  logic       [HbmDataBits-1:0] cur_data_q;
  logic       [HbmStrbBits-1:0] cur_strb_q;
  logic                         same;
  logic       [HbmDataBits-1:0] merged_data;
  logic       [HbmStrbBits-1:0] merged_strb;

  logic                         emit_valid;
  logic                         emit_ready;
  logic                         emit_beat;
  beat_addr_t                   emit_addr;
  logic       [HbmDataBits-1:0] emit_data;
  logic       [HbmStrbBits-1:0] emit_strb;
  logic                         emit_end;
  logic                         cur_clear;
  logic                         cur_load;

  assign same        = cur_valid_q && (frag_addr == cur_addr_q);
  assign merged_strb = (same ? cur_strb_q : '0) | frag_strb;

  always_comb begin
    for (int unsigned lane = 0; lane < HbmStrbBits; lane++) begin
      merged_data[lane*8+:8] = frag_strb[lane] ? frag_data[lane*8+:8] : cur_data_q[lane*8+:8];
    end
  end

  always_comb begin
    emit_valid = 1'b0;
    emit_beat  = 1'b1;
    emit_addr  = cur_addr_q;
    emit_data  = cur_data_q;
    emit_strb  = cur_strb_q;
    emit_end   = 1'b0;
    frag_take  = 1'b0;
    cur_clear  = 1'b0;
    cur_load   = 1'b0;

    if (stop_i) begin
      // nothing leaves the coalescer after a stop
    end else if (!frag_valid) begin
      if (flush_i && cur_valid_q) begin
        emit_valid = 1'b1;
        cur_clear  = emit_ready;
      end
    end else if (frag_empty) begin
      if (cur_valid_q) begin
        emit_valid = 1'b1;
        emit_end   = frag_last;
        frag_take  = emit_ready;
        cur_clear  = emit_ready;
      end else if (frag_last) begin
        emit_valid = 1'b1;
        emit_beat  = 1'b0;
        emit_end   = 1'b1;
        frag_take  = emit_ready;
      end else begin
        frag_take = 1'b1;
      end
    end else if (cur_valid_q && !same) begin
      // The older beat goes now. A fragment that leaves a beat open takes its place in the
      // same cycle, and one that would leave a second beat waits a cycle.
      emit_valid = 1'b1;
      cur_clear  = emit_ready;
      if (!(&frag_strb) && !frag_last) begin
        frag_take = emit_ready;
        cur_load  = emit_ready;
      end
    end else if ((&merged_strb) || frag_last) begin
      emit_valid = 1'b1;
      emit_addr  = frag_addr;
      emit_data  = merged_data;
      emit_strb  = merged_strb;
      emit_end   = frag_last;
      frag_take  = emit_ready;
      cur_clear  = emit_ready;
    end else begin
      frag_take = 1'b1;
      cur_load  = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
    end else if (clear_i || stop_i) begin
      cur_valid_q <= 1'b0;
    end else if (cur_load) begin
      cur_valid_q <= 1'b1;
    end else if (cur_clear) begin
      cur_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cur_load) begin
      cur_addr_q <= frag_addr;
      cur_data_q <= merged_data;
      cur_strb_q <= merged_strb;
    end
  end

  // ==========================================================================
  // Burst builder
  // ==========================================================================

  logic                         open_q;
  beat_addr_t                   open_start_q;
  logic       [BeatIdxBits-1:0] open_len_q;
  beat_addr_t                   open_next;
  logic                         open_full;
  logic                         extend;
  beat_addr_t                   new_start;
  logic       [BeatIdxBits-1:0] new_len;
  logic       [BeatIdxBits-1:0] new_last_beat;
  logic                         new_close;

  logic                         aw_push;
  aw_t                          aw_in;
  logic                         aw_fifo_ready;
  logic                         len_fifo_ready;
  logic                         wbeat_push;
  logic                         wbeat_fifo_ready;
  logic                         done_push;
  logic                         done_fifo_ready;
  logic       [  TotalBits-1:0] closed_q;
  logic       [  TotalBits-1:0] done_target;
  logic                         open_set;
  logic                         open_clear;

  assign open_next = open_start_q + beat_addr_t'(open_len_q) + 1'b1;
  assign open_full = (open_len_q == BeatIdxBits'(BurstBeats - 1))
                     || (open_start_q[BeatIdxBits-1:0] + open_len_q == '1);
  assign extend = open_q && !open_full && (emit_addr == open_next);
  assign new_start = extend ? open_start_q : emit_addr;
  assign new_len = extend ? open_len_q + 1'b1 : '0;
  assign new_last_beat = new_start[BeatIdxBits-1:0] + new_len;

  // a burst closes as soon as it can no longer grow
  assign new_close = (new_len == BeatIdxBits'(BurstBeats - 1)) || (new_last_beat == '1) || emit_end;

  always_comb begin
    emit_ready = 1'b0;
    aw_push    = 1'b0;
    aw_in      = '0;
    wbeat_push = 1'b0;
    done_push  = 1'b0;
    open_set   = 1'b0;
    open_clear = 1'b0;

    if (emit_valid && emit_beat && open_q && !extend) begin
      // The open burst closes and the beat opens the next in the same cycle, also when the beat
      // fills that burst at once. Such a burst stays open until the next cycle's AW, because one
      // cycle queues one AW. A final beat waits a cycle, because it closes the item.
      aw_push    = aw_fifo_ready && len_fifo_ready;
      aw_in.beat = open_start_q;
      aw_in.len  = open_len_q;
      emit_ready = aw_push && !emit_end && wbeat_fifo_ready;
      wbeat_push = emit_ready;
      open_set   = emit_ready;
      open_clear = aw_push && !emit_ready;
    end else if (emit_valid && emit_beat) begin
      emit_ready = wbeat_fifo_ready && (!new_close || (aw_fifo_ready && len_fifo_ready))
                   && (!emit_end || done_fifo_ready);
      wbeat_push = emit_ready;
      aw_push = emit_ready && new_close;
      aw_in.beat = new_start;
      aw_in.len = new_len;
      done_push = emit_ready && emit_end;
      open_set = emit_ready && !new_close;
      open_clear = emit_ready && new_close;
    end else if (emit_valid) begin
      emit_ready = done_fifo_ready && (!open_q || (aw_fifo_ready && len_fifo_ready));
      aw_push    = emit_ready && open_q;
      aw_in.beat = open_start_q;
      aw_in.len  = open_len_q;
      done_push  = emit_ready;
      open_clear = emit_ready;
    end else if ((flush_i || open_full) && open_q && !stop_i) begin
      aw_push    = aw_fifo_ready && len_fifo_ready;
      aw_in.beat = open_start_q;
      aw_in.len  = open_len_q;
      open_clear = aw_push;
    end
  end

  assign done_target = closed_q + TotalBits'(aw_push);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      open_start_q <= '0;
      open_len_q   <= '0;
      closed_q     <= '0;
    end else if (clear_i) begin
      open_q   <= 1'b0;
      closed_q <= '0;
    end else begin
      if (stop_i) begin
        open_q <= 1'b0;
      end else if (open_set) begin
        open_q       <= 1'b1;
        open_start_q <= new_start;
        open_len_q   <= new_len;
      end else if (open_clear) begin
        open_q <= 1'b0;
      end
      if (aw_push) begin
        closed_q <= closed_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Burst, beat and length queues
  // ==========================================================================

  aw_t                      aw_head;
  logic                     aw_head_valid;
  logic                     aw_fire;
  wbeat_t                   wbeat_in;
  wbeat_t                   wbeat_head;
  logic                     wbeat_head_valid;
  logic   [BeatIdxBits-1:0] len_head;
  logic                     len_head_valid;
  logic                     w_valid;
  logic                     w_fire;
  logic                     w_last;
  logic   [BeatIdxBits-1:0] w_index_q;
  logic                     wbeat_clear;

  assign wbeat_in.data = emit_data;
  assign wbeat_in.strb = emit_strb;

  gn_fifo #(
      .T    (aw_t),
      .Depth(BurstDepth)
  ) u_aw_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (aw_push),
      .in_ready_o (aw_fifo_ready),
      .in_i       (aw_in),
      .out_valid_o(aw_head_valid),
      .out_ready_i(aw_fire),
      .out_o      (aw_head),
      .count_o    ()
  );

  gn_fifo #(
      .T    (logic [BeatIdxBits-1:0]),
      .Depth(BurstDepth)
  ) u_len_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (aw_push),
      .in_ready_o (len_fifo_ready),
      .in_i       (aw_in.len),
      .out_valid_o(len_head_valid),
      .out_ready_i(w_fire && w_last),
      .out_o      (len_head),
      .count_o    ()
  );

  // beats of a burst still open are dropped once every committed beat has left
  assign wbeat_clear = clear_i || (stop_i && !len_head_valid);

  gn_fifo #(
      .T    (wbeat_t),
      .Depth(WBeatDepth)
  ) u_wbeat_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (wbeat_clear),
      .in_valid_i (wbeat_push),
      .in_ready_o (wbeat_fifo_ready),
      .in_i       (wbeat_in),
      .out_valid_o(wbeat_head_valid),
      .out_ready_i(w_fire),
      .out_o      (wbeat_head),
      .count_o    ()
  );

  // ==========================================================================
  // AW and W channels
  // ==========================================================================

  logic [OutBits-1:0] outstanding_q;
  logic               b_fire;
  logic               aw_room;

  assign aw_room = (outstanding_q != OutBits'(MaxBursts));
  assign aw_fire = aw_head_valid && aw_room && wr_rsp_i.aw_ready;
  assign w_valid = wbeat_head_valid && len_head_valid;
  assign w_last  = (w_index_q == len_head);
  assign w_fire  = w_valid && wr_rsp_i.w_ready;
  assign b_fire  = wr_rsp_i.b_valid;

  always_comb begin
    wr_req_o          = '0;
    wr_req_o.aw.id    = '0;
    wr_req_o.aw.addr  = AxiAddrBits'({aw_head.beat, BeatShift'(0)});
    wr_req_o.aw.len   = 8'(aw_head.len);
    wr_req_o.aw.size  = 3'(AxiSize);
    wr_req_o.aw.burst = AxiBurstIncr;
    wr_req_o.aw_valid = aw_head_valid && aw_room;
    wr_req_o.w.data   = wbeat_head.data;
    wr_req_o.w.strb   = wbeat_head.strb;
    wr_req_o.w.last   = w_last;
    wr_req_o.w_valid  = w_valid;
    wr_req_o.b_ready  = rst_ni;
  end

  assign beat_o = w_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_index_q <= '0;
    end else if (clear_i) begin
      w_index_q <= '0;
    end else if (w_fire) begin
      w_index_q <= w_last ? '0 : w_index_q + 1'b1;
    end
  end

  // ==========================================================================
  // B tracking
  // ==========================================================================

  beat_addr_t                 b_beat;
  logic       [TotalBits-1:0] b_count_q;
  logic       [TotalBits-1:0] done_head;
  logic                       done_head_valid;
  logic                       done_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      b_count_q     <= '0;
    end else if (clear_i) begin
      outstanding_q <= '0;
      b_count_q     <= '0;
    end else begin
      if (aw_fire && !b_fire) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (b_fire && !aw_fire) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
      if (b_fire) begin
        b_count_q <= b_count_q + 1'b1;
      end
    end
  end

  gn_fifo #(
      .T    (beat_addr_t),
      .Depth(MaxBursts)
  ) u_b_addr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (aw_fire),
      .in_ready_o (),
      .in_i       (aw_head.beat),
      .out_valid_o(),
      .out_ready_i(b_fire),
      .out_o      (b_beat),
      .count_o    ()
  );

  assign err_valid_o = b_fire && wr_rsp_i.b.resp[1] && !stop_i;
  assign err_code_o  = (wr_rsp_i.b.resp == AxiRespDecerr) ? ErrWrDecerr : ErrWrSlverr;
  assign err_addr_o  = {b_beat, BeatShift'(0)};

  // ==========================================================================
  // Work item completion
  // ==========================================================================

  gn_fifo #(
      .T    (logic [TotalBits-1:0]),
      .Depth(DoneDepth)
  ) u_done_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (done_push),
      .in_ready_o (done_fifo_ready),
      .in_i       (done_target),
      .out_valid_o(done_head_valid),
      .out_ready_i(done_pop),
      .out_o      (done_head),
      .count_o    ()
  );

  assign done_pop = done_head_valid && (b_count_q == done_head);
  assign done_o   = done_pop;

  assign quiet_o  = !aw_head_valid && !len_head_valid && (outstanding_q == '0);
  assign idle_o   = quiet_o && !piece_valid_q && !cur_valid_q && !open_q && !wbeat_head_valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic aw_stall;
  logic w_stall;

  assign aw_stall = wr_req_o.aw_valid && !wr_rsp_i.aw_ready && !clear_i;
  assign w_stall  = wr_req_o.w_valid && !wr_rsp_i.w_ready && !clear_i;

  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_stall |=> wr_req_o.aw_valid);

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_stall |=> $stable(wr_req_o.aw));

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_stall |=> wr_req_o.w_valid);

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_stall |=> $stable(wr_req_o.w));

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> outstanding_q != '0);

  a_burst_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_push |-> 32'(aw_in.beat[BeatIdxBits-1:0]) + 32'(aw_in.len) < BurstBeats);

  a_beat_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wbeat_push |-> emit_strb != '0);

  a_piece_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    piece_valid_i && piece_ready_o |-> piece_i.nbytes <= 7'(BeatBytes));

  a_commit_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) len_head_valid |-> wbeat_head_valid);
`endif

endmodule
