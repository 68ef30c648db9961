// ============================================================================
// gn_dma_agen.sv : 4-D read address generator and landing tags
// ============================================================================

module gn_dma_agen #(
    parameter gn_pkg::gn_cfg_t Cfg     = gn_pkg::GnCfgFull,
    parameter type             desc_t  = gn_pkg::gn_rd_desc_t,
    parameter type             burst_t = gn_dma_pkg::gn_dma_burst_t
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  logic                                                            clear_i,
    input  logic                                                            stop_i,
    input  logic                                                            desc_valid_i,
    output logic                                                            desc_ready_o,
    input  desc_t                                                           desc_i,
    output logic                                                            burst_valid_o,
    input  logic                                                            burst_ready_i,
    output burst_t                                                          burst_o,
    output logic                                                            pair_valid_o,
    input  logic                                                            pair_ready_i,
    output burst_t                                                          pair_o,
    input  logic                                                            wr_idle_i,
    output logic                                                            wr_flush_o,
    input  logic   [gn_dma_pkg::WgtSeqBits-1:0]                             wf_rd_seq_i,
    input  logic   [                       1:0]                             land_done_i,
    input  logic   [                       1:0][gn_dma_pkg::ResTagBits-1:0] land_done_tag_i,
    output logic                                                            res_done_o,
    output logic                                                            idle_o
);

  import gn_pkg::*;
  import gn_dma_pkg::*;

  localparam int unsigned BurstBytes = Cfg.burst_bytes;
  localparam int unsigned OffsetBits = $clog2(BurstBytes);
  localparam int unsigned SpanBits = OffsetBits + 1;
  localparam int unsigned CountBits = 16;
  localparam int unsigned ResTags = 2 ** ResTagBits;
  localparam int unsigned TagCountBits = 8;

  localparam logic [SpanBits-1:0] SpanFull = SpanBits'(BurstBytes);
  localparam logic [CountBits-1:0] TwoRows = 2;

  // ==========================================================================
  // Walk state
  // ==========================================================================

  logic                                             active_q;
  logic                                             item_first_q;
  gn_rd_class_e                                     cls_q;
  gn_land_e                                         dest_q;
  logic                                             last_q;
  logic         [            2:0]                   rot_step_q;
  logic         [   DescDims-1:0][   CountBits-1:0] count_q;
  logic         [   DescDims-1:1][            31:0] stride_q;
  logic         [   DescDims-1:1][ BufAddrBits-1:0] land_stride_q;

  gn_laddr_t                                        cur_q;
  gn_laddr_t                                        ptr1_q;
  gn_laddr_t                                        ptr2_q;
  gn_laddr_t                                        ptr3_q;
  logic         [BufAddrBits-1:0]                   land_cur_q;
  logic         [BufAddrBits-1:0]                   land1_q;
  logic         [BufAddrBits-1:0]                   land2_q;
  logic         [BufAddrBits-1:0]                   land3_q;
  logic         [  CountBits-1:0]                   remain_q;
  logic         [  CountBits-1:0]                   idx1_q;
  logic         [  CountBits-1:0]                   idx2_q;
  logic         [  CountBits-1:0]                   idx3_q;
  logic         [    RotBits-1:0]                   rot_q;
  logic         [ WgtSeqBits-1:0]                   wseq_q;
  logic         [ ResTagBits-1:0]                   tag_q;

  // landing tags of reserved descriptors
  logic         [    ResTags-1:0][TagCountBits-1:0] tag_count_q;
  logic         [    ResTags-1:0]                   tag_sealed_q;
  logic         [ ResTagBits-1:0]                   tag_head_q;
  logic         [ ResTagBits-1:0]                   tag_tail_q;
  logic         [   ResTagBits:0]                   tag_used_q;

  logic                                             start_ok;
  logic                                             load;
  logic                                             tag_room;
  logic                                             res_pending;
  logic         [ WgtSeqBits-1:0]                   row_distance;
  logic                                             row_free;
  logic                                             hold_ok;
  logic                                             emit;
  logic         [   SpanBits-1:0]                   to_boundary;
  logic         [   SpanBits-1:0]                   burst_bytes;
  logic                                             run_end;
  logic                                             pair_split;
  logic                                             pair_row;
  logic                                             pair_emit;
  logic         [  CountBits-1:0]                   rest_bytes;
  logic         [   SpanBits-1:0]                   next_room;
  logic                                             row_end;
  logic                                             row_next;
  logic         [            1:0]                   rows_done;
  logic                                             final_burst;
  logic                                             step1;
  logic                                             step1_pair;
  logic                                             step2;
  logic                                             step3;
  gn_laddr_t                                        next1;
  gn_laddr_t                                        next1_pair;
  gn_laddr_t                                        next2;
  gn_laddr_t                                        next3;
  logic         [BufAddrBits-1:0]                   land_next1;
  logic         [BufAddrBits-1:0]                   land_next1_pair;
  logic         [BufAddrBits-1:0]                   land_next2;
  logic         [BufAddrBits-1:0]                   land_next3;
  logic                                             retire;

  // ==========================================================================
  // Descriptor start and hold rule
  // ==========================================================================

  assign tag_room = (tag_used_q != (ResTagBits + 1)'(ResTags));
  assign start_ok = !item_first_q || wr_idle_i;
  assign load         = !active_q && desc_valid_i && !stop_i && start_ok
                        && ((desc_i.cls == RdClassWeight) || tag_room);
  assign desc_ready_o = load;

  // writes of earlier work items must have their B before this item reads
  assign wr_flush_o = !active_q && desc_valid_i && item_first_q && !stop_i;

  assign res_pending = |tag_count_q;
  assign row_distance = wseq_q - wf_rd_seq_i;
  assign row_free = !row_distance[WgtSeqBits-1];
  assign hold_ok = (cls_q == RdClassReserved) || !res_pending || row_free;

  // ==========================================================================
  // Burst cut
  // ==========================================================================

  assign to_boundary = SpanFull - SpanBits'(cur_q[OffsetBits-1:0]);
  assign burst_bytes = (CountBits'(to_boundary) < remain_q) ? to_boundary : SpanBits'(remain_q);
  assign run_end = (CountBits'(burst_bytes) == remain_q);

  assign burst_valid_o = active_q && !stop_i && hold_ok;
  assign emit = burst_valid_o && burst_ready_i;

  always_comb begin
    burst_o           = '0;
    burst_o.addr      = cur_q;
    burst_o.len       = BeatIdxBits'((burst_bytes >> $clog2(BeatBytes)) - 1'b1);
    burst_o.cls       = cls_q;
    burst_o.seq       = wseq_q;
    burst_o.rot       = rot_q;
    burst_o.dest      = dest_q;
    burst_o.land_addr = land_cur_q;
    burst_o.tag       = tag_q;
  end

  // ==========================================================================
  // Second reserved burst
  // ==========================================================================

  // A reserved burst can bring a second one along in the same cycle, so that rows shorter than
  // two bursts still reach both ports every cycle. The second burst is either the rest of the
  // current row past its 256-byte boundary or the whole next row of dimension 1.
  assign rest_bytes = remain_q - CountBits'(burst_bytes);
  assign next_room = SpanFull - SpanBits'(next1[OffsetBits-1:0]);
  assign pair_split = !run_end && (rest_bytes <= CountBits'(BurstBytes));
  assign pair_row = run_end && step1 && (count_q[0] <= CountBits'(next_room));

  assign pair_valid_o = burst_valid_o && (cls_q == RdClassReserved) && (pair_split || pair_row);
  assign pair_emit = emit && pair_valid_o && pair_ready_i;

  always_comb begin
    pair_o = burst_o;
    pair_o.addr = pair_split ? (cur_q + LocalAddrBits'(burst_bytes)) : next1;
    pair_o.len = pair_split ? BeatIdxBits'((rest_bytes >> $clog2(BeatBytes)) - 1'b1) :
        BeatIdxBits'((count_q[0] >> $clog2(BeatBytes)) - 1'b1);
    pair_o.land_addr = pair_split ? (land_cur_q + BufAddrBits'(burst_bytes)) : land_next1;
  end

  // ==========================================================================
  // Dimension walk
  // ==========================================================================

  assign step1           = (idx1_q + 1'b1) != count_q[1];
  assign step1_pair      = (idx1_q + TwoRows) != count_q[1];
  assign step2           = (idx2_q + 1'b1) != count_q[2];
  assign step3           = (idx3_q + 1'b1) != count_q[3];

  assign next1           = ptr1_q + stride_q[1];
  assign next1_pair      = ptr1_q + (stride_q[1] << 1);
  assign next2           = ptr2_q + stride_q[2];
  assign next3           = ptr3_q + stride_q[3];
  assign land_next1      = land1_q + land_stride_q[1];
  assign land_next1_pair = land1_q + (land_stride_q[1] << 1);
  assign land_next2      = land2_q + land_stride_q[2];
  assign land_next3      = land3_q + land_stride_q[3];

  // a paired next row ends row idx1 + 1, every other row end ends row idx1
  assign row_end         = run_end || pair_emit;
  assign rows_done       = (pair_emit && pair_row) ? 2'd2 : 2'd1;
  assign row_next        = (rows_done == 2'd2) ? step1_pair : step1;
  assign final_burst     = emit && row_end && !row_next && !step2 && !step3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      item_first_q  <= 1'b1;
      cls_q         <= RdClassReserved;
      dest_q        <= LandAbuf;
      last_q        <= 1'b0;
      rot_step_q    <= '0;
      count_q       <= '0;
      stride_q      <= '0;
      land_stride_q <= '0;
      cur_q         <= '0;
      ptr1_q        <= '0;
      ptr2_q        <= '0;
      ptr3_q        <= '0;
      land_cur_q    <= '0;
      land1_q       <= '0;
      land2_q       <= '0;
      land3_q       <= '0;
      remain_q      <= '0;
      idx1_q        <= '0;
      idx2_q        <= '0;
      idx3_q        <= '0;
      rot_q         <= '0;
      wseq_q        <= '0;
      tag_q         <= '0;
    end else if (clear_i) begin
      active_q     <= 1'b0;
      item_first_q <= 1'b1;
      wseq_q       <= '0;
    end else if (stop_i) begin
      active_q <= 1'b0;
    end else if (load) begin
      active_q     <= 1'b1;
      item_first_q <= 1'b0;
      cls_q        <= desc_i.cls;
      dest_q       <= desc_i.dest;
      last_q       <= desc_i.last;
      rot_step_q   <= desc_i.rot_step;
      count_q      <= desc_i.count;
      for (int unsigned dim = 1; dim < DescDims; dim++) begin
        stride_q[dim]      <= desc_i.stride[dim];
        land_stride_q[dim] <= desc_i.land_stride[dim];
      end
      cur_q      <= desc_i.base;
      ptr1_q     <= desc_i.base;
      ptr2_q     <= desc_i.base;
      ptr3_q     <= desc_i.base;
      land_cur_q <= desc_i.land_base;
      land1_q    <= desc_i.land_base;
      land2_q    <= desc_i.land_base;
      land3_q    <= desc_i.land_base;
      remain_q   <= desc_i.count[0];
      idx1_q     <= '0;
      idx2_q     <= '0;
      idx3_q     <= '0;
      rot_q      <= '0;
      tag_q      <= tag_tail_q;
    end else if (emit) begin
      if (cls_q == RdClassWeight) begin
        wseq_q <= wseq_q + 1'b1;
      end

      if (!row_end) begin
        cur_q      <= cur_q + LocalAddrBits'(burst_bytes);
        land_cur_q <= land_cur_q + BufAddrBits'(burst_bytes);
        remain_q   <= remain_q - CountBits'(burst_bytes);
      end else begin
        remain_q <= count_q[0];
        if (row_next && rows_done == 2'd2) begin
          idx1_q     <= idx1_q + TwoRows;
          ptr1_q     <= next1_pair;
          cur_q      <= next1_pair;
          land1_q    <= land_next1_pair;
          land_cur_q <= land_next1_pair;
          rot_q      <= rot_q + (rot_step_q << 1);
        end else if (row_next) begin
          idx1_q     <= idx1_q + 1'b1;
          ptr1_q     <= next1;
          cur_q      <= next1;
          land1_q    <= land_next1;
          land_cur_q <= land_next1;
          rot_q      <= rot_q + rot_step_q;
        end else if (step2) begin
          idx1_q     <= '0;
          idx2_q     <= idx2_q + 1'b1;
          ptr2_q     <= next2;
          ptr1_q     <= next2;
          cur_q      <= next2;
          land2_q    <= land_next2;
          land1_q    <= land_next2;
          land_cur_q <= land_next2;
          rot_q      <= '0;
        end else if (step3) begin
          idx1_q     <= '0;
          idx2_q     <= '0;
          idx3_q     <= idx3_q + 1'b1;
          ptr3_q     <= next3;
          ptr2_q     <= next3;
          ptr1_q     <= next3;
          cur_q      <= next3;
          land3_q    <= land_next3;
          land2_q    <= land_next3;
          land1_q    <= land_next3;
          land_cur_q <= land_next3;
          rot_q      <= '0;
        end else begin
          active_q     <= 1'b0;
          item_first_q <= last_q;
        end
      end
    end
  end

  // ==========================================================================
  // Reserved descriptor completion
  // ==========================================================================

  assign retire     = !stop_i && (tag_used_q != '0) && tag_sealed_q[tag_head_q]
                      && (tag_count_q[tag_head_q] == '0);
  assign res_done_o = retire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_count_q  <= '0;
      tag_sealed_q <= '0;
      tag_head_q   <= '0;
      tag_tail_q   <= '0;
      tag_used_q   <= '0;
    end else if (clear_i) begin
      tag_count_q  <= '0;
      tag_sealed_q <= '0;
      tag_head_q   <= '0;
      tag_tail_q   <= '0;
      tag_used_q   <= '0;
    end else if (!stop_i) begin
      for (int unsigned tag = 0; tag < ResTags; tag++) begin
        tag_count_q[tag] <= tag_count_q[tag]
            + TagCountBits'(emit && (cls_q == RdClassReserved) && (tag_q == ResTagBits'(tag)))
            + TagCountBits'(pair_emit && (tag_q == ResTagBits'(tag)))
            - TagCountBits'(land_done_i[0] && (land_done_tag_i[0] == ResTagBits'(tag)))
            - TagCountBits'(land_done_i[1] && (land_done_tag_i[1] == ResTagBits'(tag)));
      end

      if (final_burst && (cls_q == RdClassReserved)) begin
        tag_sealed_q[tag_q] <= 1'b1;
      end
      if (retire) begin
        tag_sealed_q[tag_head_q] <= 1'b0;
        tag_head_q               <= tag_head_q + 1'b1;
      end

      if (load && (desc_i.cls == RdClassReserved)) begin
        tag_tail_q <= tag_tail_q + 1'b1;
      end
      if ((load && (desc_i.cls == RdClassReserved)) && !retire) begin
        tag_used_q <= tag_used_q + 1'b1;
      end else if (retire && !(load && (desc_i.cls == RdClassReserved))) begin
        tag_used_q <= tag_used_q - 1'b1;
      end
    end
  end

  assign idle_o = !active_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic burst_stall;

  assign burst_stall = burst_valid_o && !burst_ready_i && !stop_i && !clear_i;

  a_burst_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_stall |=> burst_valid_o || stop_i);

  a_burst_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_stall |=> $stable(burst_o));

  a_burst_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_valid_o |-> (32'(cur_q[OffsetBits-1:0]) + 32'(burst_bytes)) <= BurstBytes);

  a_beat_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_valid_o |-> (cur_q[BeatShift-1:0] == '0) && (burst_bytes[BeatShift-1:0] == '0));

  a_burst_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_valid_o |-> burst_bytes != '0);

  a_weight_whole_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_valid_o && (cls_q == RdClassWeight) |-> burst_bytes == SpanFull);

  a_pair_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pair_valid_o |-> burst_valid_o && (cls_q == RdClassReserved));

  a_pair_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pair_valid_o |-> (32'(pair_o.addr[OffsetBits-1:0]) + ((32'(pair_o.len) + 1) << BeatShift))
                     <= BurstBytes);

  a_pair_beat_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pair_valid_o |-> pair_o.addr[BeatShift-1:0] == '0);

  a_pair_split_other_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pair_valid_o && pair_split |-> pair_o.addr[OffsetBits] != cur_q[OffsetBits]);

  a_pair_with_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pair_emit |-> emit);

  a_counts_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load |-> (desc_i.count[0] != '0) && (desc_i.count[1] != '0)
             && (desc_i.count[2] != '0) && (desc_i.count[3] != '0));

  a_tag_used_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_used_q <= (ResTagBits + 1)'(ResTags));
`endif

endmodule
