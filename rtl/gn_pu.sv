// ============================================================================
// gn_pu.sv : processing unit with work queue, buffers and array
// ============================================================================

module gn_pu
  import gn_pkg::*;
  import gn_seq_pkg::*;
#(
    parameter gn_cfg_t Cfg      = GnCfgFull,
    parameter type     work_t   = gn_work_t,
    parameter type     evt_t    = gn_pu_evt_t,
    parameter type     perf_t   = gn_pu_perf_t,
    parameter type     rd_req_t = gn_hbm_rd_req_t,
    parameter type     rd_rsp_t = gn_hbm_rd_rsp_t,
    parameter type     wr_req_t = gn_hbm_wr_req_t,
    parameter type     wr_rsp_t = gn_hbm_wr_rsp_t,

    localparam int unsigned Dim        = Cfg.array_dim,
    localparam int unsigned Lanes      = Cfg.vec_lanes,
    localparam int unsigned QueueDepth = Cfg.queue_depth
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           clear_i,
    input  logic           work_valid_i,
    output logic           work_ready_o,
    input  work_t          work_i,
    input  logic           cancel_i,
    input  logic    [31:0] cancel_seq_i,
    output logic           evt_valid_o,
    output evt_t           evt_o,
    output logic           idle_o,
    output rd_req_t [ 1:0] hbm_rd_req_o,
    input  rd_rsp_t [ 1:0] hbm_rd_rsp_i,
    output wr_req_t        hbm_wr_req_o,
    input  wr_rsp_t        hbm_wr_rsp_i,
    output perf_t          perf_o,

    input logic            therm_open_i,
    input logic            therm_open_next_i,
    input logic            therm_throttle_next_i,
    input logic            therm_critical_i,
    input logic            therm_throttle_i,

    output logic          [               1:0] link_src_valid_o,
    input  logic          [               1:0] link_src_ready_i,
    output gn_link_flit_t [               1:0] link_src_flit_o,
    input  logic          [               1:0] link_sink_valid_i,
    output logic          [               1:0] link_sink_ready_o,
    input  gn_link_flit_t [               1:0] link_sink_flit_i,
    input  logic          [LinkCommitBits-1:0] link_ended_count_i,
    output logic                               coll_active_o
);

  localparam int unsigned QueueBits = $clog2(QueueDepth);
  localparam int unsigned AbufPorts = 4;
  localparam int unsigned SeqAccPorts = BufBanks + 3;
  localparam int unsigned AccPorts = SeqAccPorts + 2;
  localparam int unsigned WfifoBits = WfifoMacros * BufWordBits;

  // ==========================================================================
  // Work queue
  // ==========================================================================

  work_t [QueueDepth-1:0] queue_q;
  logic  [QueueDepth-1:0] queue_cancelled_q;
  logic  [ QueueBits-1:0] head_q;
  logic  [ QueueBits-1:0] tail_q;
  logic  [   QueueBits:0] count_q;
  logic                   push;
  logic                   pop;
  logic                   seq_ready;

  logic                   head_coll;
  logic                   head_vec;
  logic                   coll_ready;
  logic                   coll_busy;
  logic                   vec_item_ready;
  logic                   vec_item_busy;
  logic                   seq_busy;
  logic                   seq_take;
  logic                   coll_take;
  logic                   vec_take;

  logic                   head_gather;
  logic                   gather_busy;
  logic                   gather_start;

  // Collective and VECTOR items have their own units, one item at a time across
  // all three. A gathering GEMM goes to the sequencer and the gather unit together.
  assign head_coll    = queue_q[head_q].opcode inside {OpReduce, OpBroadcast, OpShift};
  assign head_vec     = queue_q[head_q].opcode == OpVector;
  assign head_gather  = queue_q[head_q].opcode == OpGemm && queue_q[head_q].gemm.gather;
  assign seq_take     = count_q != '0 && !head_coll && !head_vec && !coll_busy && !vec_item_busy
                        && !gather_busy;
  assign gather_start = seq_take && seq_ready && head_gather;
  assign coll_take    = count_q != '0 && head_coll && !seq_busy && !vec_item_busy;
  assign vec_take     = count_q != '0 && head_vec && !seq_busy && !coll_busy && !gather_busy;
  assign work_ready_o = count_q != (QueueBits + 1)'(QueueDepth);
  assign push         = work_valid_i && work_ready_o;
  assign pop          = (seq_take && seq_ready) || (coll_take && coll_ready)
                        || (vec_take && vec_item_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      case ({
        push, pop
      })
        2'b10:   count_q <= count_q + 1'b1;
        2'b01:   count_q <= count_q - 1'b1;
        default: count_q <= count_q;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[tail_q] <= work_i;
    end
  end

  // a cancel marks queued items, which then leave the queue with a cancelled event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_cancelled_q <= '0;
    end else begin
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        if (push && tail_q == QueueBits'(i)) begin
          queue_cancelled_q[i] <= cancel_i && seq_at_or_after(work_i.seq, cancel_seq_i);
        end else if (cancel_i && seq_at_or_after(queue_q[i].seq, cancel_seq_i)) begin
          queue_cancelled_q[i] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  gn_rd_desc_t                                         desc;
  logic                                                desc_valid;
  logic                                                desc_ready;
  logic                                                res_done;
  logic                                                wr_done;
  logic                                                err_valid;
  gn_err_e                                             err_code;
  gn_laddr_t                                           err_addr;
  logic                                                abort;
  logic                                                drained;
  logic                                                dma_clear;
  logic                                                wr_valid;
  logic                                                wr_ready;
  gn_wr_piece_t                                        wr_piece;
  logic                                                perf_step;
  logic                                                wait_weight;

  logic         [   WfifoRows-1:0]                     wf_row_valid;
  logic                                                wf_rd_valid;
  logic                                                wf_rd_ready;
  logic         [ WfifoMacros-1:0][  WfifoRowBits-1:0] wf_rd_addr;
  logic                                                wf_rdata_valid;
  logic         [   WfifoBits-1:0]                     wf_rdata;
  logic         [             5:0]                     wf_rdata_single;
  logic                                                wf_rdata_double;
  logic                                                wf_release;
  logic         [             3:0]                     wf_release_rows;
  logic                                                wf_clear;
  logic                                                wf_wr_valid;
  logic                                                wf_wr_ready;
  logic         [  WfifoRowBits:0]                     wf_wr_seq;
  logic         [             2:0]                     wf_wr_rot;
  logic         [   WfifoBits-1:0]                     wf_wr_data;
  logic         [  WfifoRowBits:0]                     wf_rd_seq;

  logic         [   AbufPorts-1:0]                     ab_req_valid;
  logic         [   AbufPorts-1:0]                     ab_req_ready;
  logic         [   AbufPorts-1:0]                     ab_req_write;
  logic         [   AbufPorts-1:0][    BufRowBits-1:0] ab_req_row;
  logic         [   AbufPorts-1:0][      BufBanks-1:0] ab_req_banks;
  logic         [   AbufPorts-1:0][      BufLanes-1:0] ab_req_lanes;
  logic         [   AbufPorts-1:0][BufRowDataBits-1:0] ab_req_wdata;
  logic         [   AbufPorts-1:0]                     ab_rsp_valid;
  logic         [   AbufPorts-1:0][BufRowDataBits-1:0] ab_rsp_rdata;
  logic         [   AbufPorts-1:0]                     ab_rsp_single;
  logic         [   AbufPorts-1:0]                     ab_rsp_double;
  logic         [             5:0]                     ab_corrected;

  logic         [    AccPorts-1:0]                     acc_req_valid;
  logic         [    AccPorts-1:0]                     acc_req_ready;
  logic         [    AccPorts-1:0]                     acc_req_write;
  logic         [    AccPorts-1:0][    BufRowBits-1:0] acc_req_row;
  logic         [    AccPorts-1:0][      BufBanks-1:0] acc_req_banks;
  logic         [    AccPorts-1:0][      BufLanes-1:0] acc_req_lanes;
  logic         [    AccPorts-1:0][BufRowDataBits-1:0] acc_req_wdata;
  logic         [    AccPorts-1:0]                     acc_rsp_valid;
  logic         [    AccPorts-1:0][BufRowDataBits-1:0] acc_rsp_rdata;
  logic         [    AccPorts-1:0]                     acc_rsp_single;
  logic         [    AccPorts-1:0]                     acc_rsp_double;
  logic         [             5:0]                     acc_corrected;

  logic                                                step_valid;
  logic                                                step_ready;
  gn_step_ctl_t                                        step_ctl;
  logic         [     4*Dim*8-1:0]                     step_w;
  logic         [       Dim*8-1:0]                     step_a;
  logic                                                stat_valid;
  logic                                                stat_ready;
  logic         [       Dim*8-1:0]                     stat;
  logic                                                res_valid;
  logic                                                res_ready;
  gn_res_ctl_t                                         res_ctl;
  logic         [Dim*LaneBits-1:0]                     res;
  logic         [         Dim-1:0]                     res_mask;
  logic                                                array_idle;

  logic                                                vec_valid;
  logic                                                vec_ready;
  logic         [       Lanes-1:0][      LaneBits-1:0] vec_acc;
  logic         [       Lanes-1:0]                     vec_mask;
  logic         [       Lanes-1:0][              31:0] vec_wscale;
  gn_vec_pkg::gn_vec_dexp_t [Lanes-1:0]                vec_dexp;
  gn_vec_pkg::gn_vec_side_t [Lanes-1:0]                vec_side;
  logic                                                vec_wide;
  logic         [       Lanes-1:0][              31:0] vec_resid;
  logic         [            63:0]                     vec_tag;
  gn_dtype_e                                           vec_dtype;
  gn_ofmt_e                                            vec_ofmt;
  logic                                                vec_residual;
  logic                                                vec_direct;
  logic         [            31:0]                     vec_xscale;
  logic         [            31:0]                     vec_oscale;
  logic                                                vec_out_valid;
  logic                                                vec_out_ready;
  logic         [       Lanes-1:0][              31:0] vec_out_data;
  logic         [ HbmDataBits-1:0]                     vec_out_bytes;
  logic         [       Lanes-1:0]                     vec_out_mask;
  logic         [            63:0]                     vec_out_tag;

  logic         [ SeqAccPorts-1:0]                     seq_acc_req_valid;
  logic         [ SeqAccPorts-1:0]                     seq_acc_req_ready;
  logic         [ SeqAccPorts-1:0]                     seq_acc_req_write;
  logic         [ SeqAccPorts-1:0][    BufRowBits-1:0] seq_acc_req_row;
  logic         [ SeqAccPorts-1:0][      BufBanks-1:0] seq_acc_req_banks;
  logic         [ SeqAccPorts-1:0][      BufLanes-1:0] seq_acc_req_lanes;
  logic         [ SeqAccPorts-1:0][BufRowDataBits-1:0] seq_acc_req_wdata;
  logic         [ SeqAccPorts-1:0]                     seq_acc_rsp_valid;
  logic         [ SeqAccPorts-1:0][BufRowDataBits-1:0] seq_acc_rsp_rdata;
  logic         [ SeqAccPorts-1:0]                     seq_acc_rsp_double;

  logic                                                seq_evt_valid;
  logic                                                seq_desc_valid;
  gn_rd_desc_t                                         seq_desc;
  logic                                                seq_ab_req_valid;
  logic         [    BufRowBits-1:0]                   seq_ab_req_row;
  logic         [      BufBanks-1:0]                   seq_ab_req_banks;
  evt_t                                                seq_evt;
  logic                                                seq_abort;
  logic                                                seq_dma_clear;
  logic                                                seq_wf_clear;
  logic                                                seq_wr_valid;
  gn_wr_piece_t                                        seq_wr_piece;
  logic                                                seq_vec_valid;
  logic         [       Lanes-1:0][      LaneBits-1:0] seq_vec_acc;
  logic         [       Lanes-1:0]                     seq_vec_mask;
  logic         [       Lanes-1:0][              31:0] seq_vec_wscale;
  logic         [       Lanes-1:0][              31:0] seq_vec_resid;
  logic         [            63:0]                     seq_vec_tag;
  gn_dtype_e                                           seq_vec_dtype;
  gn_ofmt_e                                            seq_vec_ofmt;
  logic                                                seq_vec_residual;
  logic         [            31:0]                     seq_vec_xscale;
  logic         [            31:0]                     seq_vec_oscale;
  logic                                                seq_vec_out_ready;

  logic                                               vec_evt_valid;
  evt_t                                               vec_evt;
  logic                                               vec_desc_valid;
  gn_rd_desc_t                                        vec_desc;
  logic                                               vec_abort;
  logic                                               vec_dma_clear;
  logic                                               vec_wr_valid;
  gn_wr_piece_t                                       vec_wr_piece;
  logic                                               vec_ab_req_valid;
  logic         [    BufRowBits-1:0]                  vec_ab_req_row;
  logic         [      BufBanks-1:0]                  vec_ab_req_banks;
  logic         [               1:0]                  vec_acc_req_valid;
  logic         [               1:0][BufRowBits-1:0]  vec_acc_req_row;
  logic         [               1:0][  BufBanks-1:0]  vec_acc_req_banks;
  logic                                               item_vec_valid;
  logic         [         Lanes-1:0][LaneBits-1:0]    item_vec_acc;
  logic         [         Lanes-1:0]                  item_vec_mask;
  logic         [         Lanes-1:0][        31:0]    item_vec_wscale;
  gn_vec_pkg::gn_vec_dexp_t [Lanes-1:0]               item_vec_dexp;
  gn_vec_pkg::gn_vec_side_t [Lanes-1:0]               item_vec_side;
  logic                                               item_vec_wide;
  logic         [         Lanes-1:0][        31:0]    item_vec_resid;
  logic         [              63:0]                  item_vec_tag;
  gn_ofmt_e                                           item_vec_ofmt;
  logic                                               item_vec_residual;
  logic         [              31:0]                  item_vec_xscale;
  logic         [              31:0]                  item_vec_oscale;
  logic                                               item_vec_out_ready;
  logic                  gather_failed;
  gn_err_e               gather_err_code;
  logic [BufRowBits:0]   gather_words;
  logic                  own_ready;
  logic                  seq_ended;

  gn_seq #(
      .Cfg(Cfg)
  ) u_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .work_valid_i     (seq_take),
      .work_ready_o     (seq_ready),
      .work_i           (queue_q[head_q]),
      .work_cancelled_i (queue_cancelled_q[head_q]),
      .cancel_i         (cancel_i),
      .cancel_seq_i     (cancel_seq_i),
      .evt_valid_o      (seq_evt_valid),
      .evt_o            (seq_evt),
      .busy_o           (seq_busy),
      .perf_step_o      (perf_step),
      .wait_weight_o    (wait_weight),
      .thermal_i        (therm_critical_i),
      .open_i           (therm_open_i),
      .desc_valid_o     (seq_desc_valid),
      .desc_ready_i     (desc_ready),
      .desc_o           (seq_desc),
      .res_done_i       (res_done && !vec_item_busy),
      .wr_done_i        (wr_done),
      .err_valid_i      (err_valid),
      .gather_err_i     (gather_failed),
      .gather_err_code_i(gather_err_code),
      .gather_words_i   (gather_words),
      .gather_busy_i    (gather_busy),
      .own_ready_o      (own_ready),
      .ended_o          (seq_ended),
      .err_code_i       (err_code),
      .err_addr_i       (err_addr),
      .abort_o          (seq_abort),
      .drained_i        (drained),
      .dma_clear_o      (seq_dma_clear),
      .wr_valid_o       (seq_wr_valid),
      .wr_ready_i       (wr_ready),
      .wr_piece_o       (seq_wr_piece),
      .wf_row_valid_i   (wf_row_valid),
      .wf_rd_valid_o    (wf_rd_valid),
      .wf_rd_ready_i    (wf_rd_ready),
      .wf_rd_addr_o     (wf_rd_addr),
      .wf_rdata_valid_i (wf_rdata_valid),
      .wf_rdata_i       (wf_rdata),
      .wf_rdata_double_i(wf_rdata_double),
      .wf_release_o     (wf_release),
      .wf_release_rows_o(wf_release_rows),
      .wf_clear_o       (seq_wf_clear),
      .wf_restart_i     (wf_clear),
      .abuf_req_valid_o (seq_ab_req_valid),
      .abuf_req_ready_i (ab_req_ready[2]),
      .abuf_req_row_o   (seq_ab_req_row),
      .abuf_req_banks_o (seq_ab_req_banks),
      .abuf_rsp_valid_i (ab_rsp_valid[2] && !vec_item_busy),
      .abuf_rsp_rdata_i (ab_rsp_rdata[2]),
      .abuf_rsp_double_i(ab_rsp_double[2]),
      .acc_req_valid_o  (seq_acc_req_valid),
      .acc_req_ready_i  (seq_acc_req_ready),
      .acc_req_write_o  (seq_acc_req_write),
      .acc_req_row_o    (seq_acc_req_row),
      .acc_req_banks_o  (seq_acc_req_banks),
      .acc_req_lanes_o  (seq_acc_req_lanes),
      .acc_req_wdata_o  (seq_acc_req_wdata),
      .acc_rsp_valid_i  (seq_acc_rsp_valid),
      .acc_rsp_rdata_i  (seq_acc_rsp_rdata),
      .acc_rsp_double_i (seq_acc_rsp_double),
      .step_valid_o     (step_valid),
      .step_ready_i     (step_ready),
      .step_ctl_o       (step_ctl),
      .step_w_o         (step_w),
      .step_a_o         (step_a),
      .stat_valid_o     (stat_valid),
      .stat_ready_i     (stat_ready),
      .stat_o           (stat),
      .res_valid_i      (res_valid),
      .res_ready_o      (res_ready),
      .res_ctl_i        (res_ctl),
      .res_i            (res),
      .array_idle_i     (array_idle),
      .vec_valid_o      (seq_vec_valid),
      .vec_ready_i      (vec_ready),
      .vec_acc_o        (seq_vec_acc),
      .vec_mask_o       (seq_vec_mask),
      .vec_wscale_o     (seq_vec_wscale),
      .vec_resid_o      (seq_vec_resid),
      .vec_tag_o        (seq_vec_tag),
      .vec_dtype_o      (seq_vec_dtype),
      .vec_ofmt_o       (seq_vec_ofmt),
      .vec_residual_o   (seq_vec_residual),
      .vec_xscale_o     (seq_vec_xscale),
      .vec_oscale_o     (seq_vec_oscale),
      .vec_out_valid_i  (vec_out_valid && !coll_busy && !vec_item_busy),
      .vec_out_ready_o  (seq_vec_out_ready),
      .vec_out_bytes_i  (vec_out_bytes),
      .vec_out_tag_i    (vec_out_tag)
  );

  // ==========================================================================
  // Stream DMA
  // ==========================================================================

  logic          [             1:0] dma_ab_valid;
  logic          [             1:0] dma_acc_valid;
  logic          [             1:0] perf_rd_beat;
  logic                             perf_wr_beat;

  logic                             wf_coll;
  logic                             wf_coll_rd_valid;
  logic                             wf_coll_rd_ready;
  logic          [WfifoRowBits-1:0] wf_coll_rd_row;
  logic                             wf_coll_rdata_valid;
  logic                             wf_coll_release;
  logic          [WfifoRowBits-1:0] wf_coll_release_row;
  logic                             dma_coll_rd_valid;
  logic                             dma_coll_rd_ready;
  gn_coll_rd_t                      dma_coll_rd;
  logic          [             1:0] dma_flit_valid;
  logic          [             1:0] dma_flit_ready;
  gn_link_flit_t [             1:0] dma_flit;

  gn_dma #(
      .Cfg(Cfg)
  ) u_dma (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .clear_i              (dma_clear),
      .abort_i              (abort),
      .open_next_i       (therm_open_next_i),
      .throttle_next_i   (therm_throttle_next_i),
      .desc_valid_i         (desc_valid),
      .desc_ready_o         (desc_ready),
      .desc_i               (desc),
      .rd_req_o             (hbm_rd_req_o),
      .rd_rsp_i             (hbm_rd_rsp_i),
      .wr_req_o             (hbm_wr_req_o),
      .wr_rsp_i             (hbm_wr_rsp_i),
      .abuf_req_valid_o     (dma_ab_valid),
      .abuf_req_ready_i     (ab_req_ready[1:0]),
      .abuf_req_write_o     (ab_req_write[1:0]),
      .abuf_req_row_o       (ab_req_row[1:0]),
      .abuf_req_banks_o     (ab_req_banks[1:0]),
      .abuf_req_lanes_o     (ab_req_lanes[1:0]),
      .abuf_req_wdata_o     (ab_req_wdata[1:0]),
      .accbuf_req_valid_o   (dma_acc_valid),
      .accbuf_req_ready_i   (acc_req_ready[BufBanks+:2]),
      .accbuf_req_write_o   (acc_req_write[BufBanks+:2]),
      .accbuf_req_row_o     (acc_req_row[BufBanks+:2]),
      .accbuf_req_banks_o   (acc_req_banks[BufBanks+:2]),
      .accbuf_req_lanes_o   (acc_req_lanes[BufBanks+:2]),
      .accbuf_req_wdata_o   (acc_req_wdata[BufBanks+:2]),
      .res_done_o           (res_done),
      .wf_wr_valid_o        (wf_wr_valid),
      .wf_wr_ready_i        (wf_wr_ready),
      .wf_wr_seq_o          (wf_wr_seq),
      .wf_wr_rot_o          (wf_wr_rot),
      .wf_wr_data_o         (wf_wr_data),
      .wf_rd_seq_i          (wf_rd_seq),
      .wf_coll_o            (wf_coll),
      .wf_row_valid_i       (wf_row_valid),
      .wf_coll_rd_valid_o   (wf_coll_rd_valid),
      .wf_coll_rd_ready_i   (wf_coll_rd_ready),
      .wf_coll_rd_row_o     (wf_coll_rd_row),
      .wf_coll_rdata_valid_i(wf_coll_rdata_valid),
      .wf_rdata_i           (wf_rdata),
      .wf_rdata_double_i    (wf_rdata_double),
      .wf_coll_release_o    (wf_coll_release),
      .wf_coll_release_row_o(wf_coll_release_row),
      .coll_rd_valid_i      (dma_coll_rd_valid),
      .coll_rd_ready_o      (dma_coll_rd_ready),
      .coll_rd_i            (dma_coll_rd),
      .coll_flit_valid_o    (dma_flit_valid),
      .coll_flit_ready_i    (dma_flit_ready),
      .coll_flit_o          (dma_flit),
      .wr_valid_i           (wr_valid),
      .wr_ready_o           (wr_ready),
      .wr_piece_i           (wr_piece),
      .wr_done_o            (wr_done),
      .err_valid_o          (err_valid),
      .err_code_o           (err_code),
      .err_addr_o           (err_addr),
      .drained_o            (drained),
      .perf_rd_beat_o       (perf_rd_beat),
      .perf_wr_beat_o       (perf_wr_beat)
  );

  assign ab_req_valid[1:0] = dma_ab_valid;
  assign acc_req_valid[BufBanks+:2] = dma_acc_valid;

  // ==========================================================================
  // Buffer client map
  // ==========================================================================

  // activation buffer: 0 and 1 DMA landing, 2 array feed, 3 SHIFT slots
  assign ab_req_write[2] = 1'b0;
  assign ab_req_lanes[2] = '0;
  assign ab_req_wdata[2] = '0;

  // accumulator buffer: 0 to 7 array results, 8 and 9 DMA landing, 10 to 12 epilogue reads
  assign acc_req_valid[BufBanks-1:0] = seq_acc_req_valid[BufBanks-1:0];
  assign acc_req_write[BufBanks-1:0] = seq_acc_req_write[BufBanks-1:0];
  assign acc_req_row[BufBanks-1:0] = seq_acc_req_row[BufBanks-1:0];
  assign acc_req_banks[BufBanks-1:0] = seq_acc_req_banks[BufBanks-1:0];
  assign acc_req_lanes[BufBanks-1:0] = seq_acc_req_lanes[BufBanks-1:0];
  assign acc_req_wdata[BufBanks-1:0] = seq_acc_req_wdata[BufBanks-1:0];
  assign acc_req_valid[AccPorts-1] = seq_acc_req_valid[SeqAccPorts-1];
  assign acc_req_write[AccPorts-1] = seq_acc_req_write[SeqAccPorts-1];
  assign acc_req_row[AccPorts-1] = seq_acc_req_row[SeqAccPorts-1];
  assign acc_req_banks[AccPorts-1] = seq_acc_req_banks[SeqAccPorts-1];
  assign acc_req_lanes[AccPorts-1] = seq_acc_req_lanes[SeqAccPorts-1];
  assign acc_req_wdata[AccPorts-1] = seq_acc_req_wdata[SeqAccPorts-1];

  // ports 10 and 11 read the VECTOR sources while a VECTOR item runs, and the
  // epilogue results and weight scales otherwise
  for (genvar port = 0; port < 2; port++) begin : g_acc_read
    localparam int unsigned AccPort = AccPorts - 3 + port;
    localparam int unsigned SeqPort = SeqAccPorts - 3 + port;

    assign acc_req_valid[AccPort] = vec_item_busy ? vec_acc_req_valid[port]
                                    : seq_acc_req_valid[SeqPort];
    assign acc_req_write[AccPort] = vec_item_busy ? 1'b0 : seq_acc_req_write[SeqPort];
    assign acc_req_row[AccPort]   = vec_item_busy ? vec_acc_req_row[port] : seq_acc_req_row[SeqPort];
    assign acc_req_banks[AccPort] = vec_item_busy ? vec_acc_req_banks[port]
                                    : seq_acc_req_banks[SeqPort];
    assign acc_req_lanes[AccPort] = vec_item_busy ? '1 : seq_acc_req_lanes[SeqPort];
    assign acc_req_wdata[AccPort] = vec_item_busy ? '0 : seq_acc_req_wdata[SeqPort];
  end

  // activation buffer port 2 likewise carries the VECTOR lengths and per-channel scales
  assign ab_req_valid[2] = vec_item_busy ? vec_ab_req_valid : seq_ab_req_valid;
  assign ab_req_row[2]   = vec_item_busy ? vec_ab_req_row : seq_ab_req_row;
  assign ab_req_banks[2] = vec_item_busy ? vec_ab_req_banks : seq_ab_req_banks;

  assign desc_valid = vec_item_busy ? vec_desc_valid : seq_desc_valid;
  assign desc       = vec_item_busy ? vec_desc : seq_desc;

  assign seq_acc_req_ready = {acc_req_ready[AccPorts-1-:3], acc_req_ready[BufBanks-1:0]};
  // read ports 10 and 11 answer the VECTOR unit while its item runs
  assign seq_acc_rsp_valid = {
    acc_rsp_valid[AccPorts-1],
    acc_rsp_valid[AccPorts-3+:2] & {2{!vec_item_busy}},
    acc_rsp_valid[BufBanks-1:0]
  };
  assign seq_acc_rsp_rdata = {acc_rsp_rdata[AccPorts-1-:3], acc_rsp_rdata[BufBanks-1:0]};
  assign seq_acc_rsp_double = {acc_rsp_double[AccPorts-1-:3], acc_rsp_double[BufBanks-1:0]};

  // ==========================================================================
  // Buffers
  // ==========================================================================

  gn_wfifo #(
      .Cfg    (Cfg),
      .EccBits(6)
  ) u_wfifo (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (wf_clear),
      .wr_valid_i        (wf_wr_valid),
      .wr_ready_o        (wf_wr_ready),
      .wr_seq_i          (wf_wr_seq),
      .wr_rot_i          (wf_wr_rot),
      .wr_data_i         (wf_wr_data),
      .rd_seq_o          (wf_rd_seq),
      .row_valid_o       (wf_row_valid),
      .rd_valid_i        (wf_rd_valid),
      .rd_ready_o        (wf_rd_ready),
      .rd_addr_i         (wf_rd_addr),
      .rdata_valid_o     (wf_rdata_valid),
      .rdata_o           (wf_rdata),
      .rdata_single_o    (wf_rdata_single),
      .rdata_double_o    (wf_rdata_double),
      .release_i         (wf_release),
      .release_rows_i    (wf_release_rows),
      .coll_i            (wf_coll),
      .coll_rd_valid_i   (wf_coll_rd_valid),
      .coll_rd_ready_o   (wf_coll_rd_ready),
      .coll_rd_row_i     (wf_coll_rd_row),
      .coll_rdata_valid_o(wf_coll_rdata_valid),
      .coll_release_i    (wf_coll_release),
      .coll_release_row_i(wf_coll_release_row)
  );

  gn_abuf #(
      .Cfg          (Cfg),
      .NumPorts     (AbufPorts),
      .PriorityPorts(0),
      .EccBits      (6)
  ) u_abuf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (ab_req_valid),
      .req_ready_o    (ab_req_ready),
      .req_write_i    (ab_req_write),
      .req_row_i      (ab_req_row),
      .req_banks_i    (ab_req_banks),
      .req_lanes_i    (ab_req_lanes),
      .req_wdata_i    (ab_req_wdata),
      .rsp_valid_o    (ab_rsp_valid),
      .rsp_rdata_o    (ab_rsp_rdata),
      .rsp_single_o   (ab_rsp_single),
      .rsp_double_o   (ab_rsp_double),
      .ecc_corrected_o(ab_corrected)
  );

  gn_accbuf #(
      .Cfg          (Cfg),
      .NumPorts     (AccPorts),
      .PriorityPorts(BufBanks),
      .EccBits      (6)
  ) u_accbuf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (acc_req_valid),
      .req_ready_o    (acc_req_ready),
      .req_write_i    (acc_req_write),
      .req_row_i      (acc_req_row),
      .req_banks_i    (acc_req_banks),
      .req_lanes_i    (acc_req_lanes),
      .req_wdata_i    (acc_req_wdata),
      .rsp_valid_o    (acc_rsp_valid),
      .rsp_rdata_o    (acc_rsp_rdata),
      .rsp_single_o   (acc_rsp_single),
      .rsp_double_o   (acc_rsp_double),
      .ecc_corrected_o(acc_corrected)
  );

  // ==========================================================================
  // Array and vector core
  // ==========================================================================

  gn_pu_array #(
      .Cfg(Cfg)
  ) u_array (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .step_valid_i(step_valid),
      .step_ready_o(step_ready),
      .open_next_i (therm_open_next_i),
      .step_ctl_i  (step_ctl),
      .w_i         (step_w),
      .a_i         (step_a),
      .stat_valid_i(stat_valid),
      .stat_ready_o(stat_ready),
      .stat_i      (stat),
      .res_valid_o (res_valid),
      .res_ready_i (res_ready),
      .res_ctl_o   (res_ctl),
      .res_o       (res),
      .res_mask_o  (res_mask),
      .idle_o      (array_idle)
  );

  gn_vec #(
      .Cfg(Cfg)
  ) u_vec (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (vec_valid),
      .in_ready_o    (vec_ready),
      .in_acc_i      (vec_acc),
      .in_mask_i     (vec_mask),
      .in_wscale_i   (vec_wscale),
      .in_dexp_i     (vec_dexp),
      .in_side_i     (vec_side),
      .in_wide_i     (vec_wide),
      .in_resid_i    (vec_resid),
      .in_tag_i      (vec_tag),
      .cfg_dtype_i   (vec_dtype),
      .cfg_ofmt_i    (vec_ofmt),
      .cfg_residual_i(vec_residual),
      .cfg_direct_i  (vec_direct),
      .cfg_xscale_i  (vec_xscale),
      .cfg_oscale_i  (vec_oscale),
      .out_valid_o   (vec_out_valid),
      .out_ready_i   (vec_out_ready),
      .out_data_o    (vec_out_data),
      .out_bytes_o   (vec_out_bytes),
      .out_mask_o    (vec_out_mask),
      .out_tag_o     (vec_out_tag)
  );

  // ==========================================================================
  // Collective block reads
  // ==========================================================================

  logic                coll_rd_valid;
  logic                coll_rd_ready;
  gn_coll_rd_t         coll_rd;
  logic          [1:0] coll_flit_valid;
  logic          [1:0] coll_flit_ready;
  gn_link_flit_t [1:0] coll_flit;

  assign coll_rd_ready     = dma_coll_rd_ready;
  assign coll_flit_valid   = dma_flit_valid;
  assign coll_flit         = dma_flit;
  assign dma_coll_rd_valid = coll_rd_valid;
  assign dma_coll_rd       = coll_rd;
  assign dma_flit_ready    = coll_flit_ready;

  logic unused_coll_rd;
  assign unused_coll_rd = ^{coll_rd_valid, coll_rd, coll_flit_ready};

  // ==========================================================================
  // Collective unit
  // ==========================================================================

  logic                                   coll_evt_valid;
  logic          [                   1:0] coll_src_valid;
  gn_link_flit_t [                   1:0] coll_src_flit;
  logic          [                   1:0] coll_sink_ready;
  logic                                   coll_ab_valid;
  logic                                   coll_ab_write;
  logic          [        BufRowBits-1:0] coll_ab_row;
  logic          [          BufBanks-1:0] coll_ab_banks;
  logic          [          BufLanes-1:0] coll_ab_lanes;
  logic          [    BufRowDataBits-1:0] coll_ab_wdata;
  evt_t                                   coll_evt;
  logic                                   coll_abort;
  logic                                   coll_dma_clear;
  logic                                   coll_wr_valid;
  gn_wr_piece_t                           coll_wr_piece;
  logic                                   coll_vec_valid;
  logic         [Lanes-1:0][LaneBits-1:0] coll_vec_acc;
  logic         [Lanes-1:0]               coll_vec_mask;
  logic         [     63:0]               coll_vec_tag;
  gn_dtype_e                              coll_vec_dtype;
  gn_ofmt_e                               coll_vec_ofmt;
  logic         [     31:0]               coll_vec_scale;
  logic         [     31:0]               coll_vec_oscale;
  logic                                   coll_vec_out_ready;

  gn_pu_coll #(
      .Cfg(Cfg)
  ) u_coll (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .work_valid_i      (coll_take),
      .work_ready_o      (coll_ready),
      .work_i            (queue_q[head_q]),
      .work_cancelled_i  (queue_cancelled_q[head_q]),
      .cancel_i          (cancel_i),
      .cancel_seq_i      (cancel_seq_i),
      .thermal_i         (therm_critical_i),
      .evt_valid_o       (coll_evt_valid),
      .evt_o             (coll_evt),
      .busy_o            (coll_busy),
      .coll_rd_valid_o   (coll_rd_valid),
      .coll_rd_ready_i   (coll_rd_ready),
      .coll_rd_o         (coll_rd),
      .flit_valid_i      (coll_flit_valid),
      .flit_ready_o      (coll_flit_ready),
      .flit_i            (coll_flit),
      .link_src_valid_o  (coll_src_valid),
      .link_src_ready_i  (link_src_ready_i),
      .link_src_flit_o   (coll_src_flit),
      .link_sink_valid_i (link_sink_valid_i),
      .link_sink_ready_o (coll_sink_ready),
      .link_sink_flit_i  (link_sink_flit_i),
      .link_ended_count_i(link_ended_count_i),
      .vec_valid_o       (coll_vec_valid),
      .vec_ready_i       (vec_ready),
      .vec_acc_o         (coll_vec_acc),
      .vec_mask_o        (coll_vec_mask),
      .vec_tag_o         (coll_vec_tag),
      .vec_dtype_o       (coll_vec_dtype),
      .vec_ofmt_o        (coll_vec_ofmt),
      .vec_scale_o       (coll_vec_scale),
      .vec_oscale_o      (coll_vec_oscale),
      .vec_out_valid_i   (vec_out_valid && coll_busy),
      .vec_out_ready_o   (coll_vec_out_ready),
      .vec_out_data_i    (vec_out_data),
      .vec_out_tag_i     (vec_out_tag),
      .wr_valid_o        (coll_wr_valid),
      .wr_ready_i        (wr_ready),
      .wr_piece_o        (coll_wr_piece),
      .wr_done_i         (wr_done),
      .err_valid_i       (err_valid),
      .err_code_i        (err_code),
      .err_addr_i        (err_addr),
      .abort_o           (coll_abort),
      .drained_i         (drained),
      .dma_clear_o       (coll_dma_clear),
      .abuf_req_valid_o  (coll_ab_valid),
      .abuf_req_ready_i  (ab_req_ready[3] && !gather_busy),
      .abuf_req_write_o  (coll_ab_write),
      .abuf_req_row_o    (coll_ab_row),
      .abuf_req_banks_o  (coll_ab_banks),
      .abuf_req_lanes_o  (coll_ab_lanes),
      .abuf_req_wdata_o  (coll_ab_wdata),
      .abuf_rsp_valid_i  (ab_rsp_valid[3] && !gather_busy),
      .abuf_rsp_rdata_i  (ab_rsp_rdata[3]),
      .abuf_rsp_double_i (ab_rsp_double[3])
  );

  // ==========================================================================
  // Gather unit of a gathering GEMM
  // ==========================================================================

  logic                                   gather_src_valid;
  gn_link_flit_t                          gather_src_flit;
  logic                                   gather_sink_ready;
  logic                                   gather_ab_valid;
  logic                                   gather_ab_write;
  logic          [        BufRowBits-1:0] gather_ab_row;
  logic          [          BufBanks-1:0] gather_ab_banks;
  logic          [          BufLanes-1:0] gather_ab_lanes;
  logic          [    BufRowDataBits-1:0] gather_ab_wdata;

  gn_pu_gather #(
      .Cfg(Cfg)
  ) u_gather (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .start_i          (gather_start),
      .start_cancelled_i(queue_cancelled_q[head_q]
                         || (cancel_i && seq_at_or_after(queue_q[head_q].seq, cancel_seq_i))),
      .seq_i            (queue_q[head_q].seq),
      .rows_i           (queue_q[head_q].coll.rows),
      .width_i          (queue_q[head_q].coll.width),
      .steps_i          (queue_q[head_q].coll.steps),
      .cancel_i         (cancel_i),
      .cancel_seq_i     (cancel_seq_i),
      .own_ready_i      (own_ready),
      .stop_i           (seq_abort),
      .seq_event_i      (seq_ended),
      .evt_taken_i      (seq_evt_valid),
      .words_o          (gather_words),
      .failed_o         (gather_failed),
      .err_code_o       (gather_err_code),
      .busy_o           (gather_busy),
      .src_valid_o      (gather_src_valid),
      .src_ready_i      (link_src_ready_i[0]),
      .src_flit_o       (gather_src_flit),
      .sink_valid_i     (link_sink_valid_i[1]),
      .sink_ready_o     (gather_sink_ready),
      .sink_flit_i      (link_sink_flit_i[1]),
      .req_valid_o      (gather_ab_valid),
      .req_ready_i      (ab_req_ready[3] && gather_busy),
      .req_write_o      (gather_ab_write),
      .req_row_o        (gather_ab_row),
      .req_banks_o      (gather_ab_banks),
      .req_lanes_o      (gather_ab_lanes),
      .req_wdata_o      (gather_ab_wdata),
      .rsp_valid_i      (ab_rsp_valid[3] && gather_busy),
      .rsp_rdata_i      (ab_rsp_rdata[3]),
      .rsp_double_i     (ab_rsp_double[3])
  );

  // the router's local ports and buffer port 3 follow the gather unit's busy flag
  always_comb begin
    link_src_valid_o  = coll_src_valid;
    link_src_flit_o   = coll_src_flit;
    link_sink_ready_o = coll_sink_ready;
    ab_req_valid[3]   = coll_ab_valid;
    ab_req_write[3]   = coll_ab_write;
    ab_req_row[3]     = coll_ab_row;
    ab_req_banks[3]   = coll_ab_banks;
    ab_req_lanes[3]   = coll_ab_lanes;
    ab_req_wdata[3]   = coll_ab_wdata;
    if (gather_busy) begin
      link_src_valid_o   = {1'b0, gather_src_valid};
      link_src_flit_o[0] = gather_src_flit;
      link_sink_ready_o  = {gather_sink_ready, 1'b0};
      ab_req_valid[3]    = gather_ab_valid;
      ab_req_write[3]    = gather_ab_write;
      ab_req_row[3]      = gather_ab_row;
      ab_req_banks[3]    = gather_ab_banks;
      ab_req_lanes[3]    = gather_ab_lanes;
      ab_req_wdata[3]    = gather_ab_wdata;
    end
  end

  assign coll_active_o = coll_busy || gather_busy;

  // ==========================================================================
  // VECTOR items
  // ==========================================================================


  gn_pu_vec #(
      .Cfg(Cfg)
  ) u_pu_vec (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .work_valid_i     (vec_take),
      .work_ready_o     (vec_item_ready),
      .work_i           (queue_q[head_q]),
      .work_cancelled_i (queue_cancelled_q[head_q]),
      .cancel_i         (cancel_i),
      .cancel_seq_i     (cancel_seq_i),
      .evt_valid_o      (vec_evt_valid),
      .evt_o            (vec_evt),
      .busy_o           (vec_item_busy),
      .thermal_i        (therm_critical_i),
      .desc_valid_o     (vec_desc_valid),
      .desc_ready_i     (desc_ready),
      .desc_o           (vec_desc),
      .res_done_i       (res_done),
      .wr_done_i        (wr_done),
      .err_valid_i      (err_valid),
      .err_code_i       (err_code),
      .err_addr_i       (err_addr),
      .abort_o          (vec_abort),
      .drained_i        (drained),
      .dma_clear_o      (vec_dma_clear),
      .wr_valid_o       (vec_wr_valid),
      .wr_ready_i       (wr_ready),
      .wr_piece_o       (vec_wr_piece),
      .abuf_req_valid_o (vec_ab_req_valid),
      .abuf_req_ready_i (ab_req_ready[2]),
      .abuf_req_row_o   (vec_ab_req_row),
      .abuf_req_banks_o (vec_ab_req_banks),
      .abuf_rsp_valid_i (ab_rsp_valid[2] && vec_item_busy),
      .abuf_rsp_rdata_i (ab_rsp_rdata[2]),
      .abuf_rsp_double_i(ab_rsp_double[2]),
      .acc_req_valid_o  (vec_acc_req_valid),
      .acc_req_ready_i  (acc_req_ready[AccPorts-3+:2]),
      .acc_req_row_o    (vec_acc_req_row),
      .acc_req_banks_o  (vec_acc_req_banks),
      .acc_rsp_valid_i  (acc_rsp_valid[AccPorts-3+:2] & {2{vec_item_busy}}),
      .acc_rsp_rdata_i  (acc_rsp_rdata[AccPorts-3+:2]),
      .acc_rsp_double_i (acc_rsp_double[AccPorts-3+:2]),
      .vec_valid_o      (item_vec_valid),
      .vec_ready_i      (vec_ready),
      .vec_acc_o        (item_vec_acc),
      .vec_mask_o       (item_vec_mask),
      .vec_wscale_o     (item_vec_wscale),
      .vec_resid_o      (item_vec_resid),
      .vec_tag_o        (item_vec_tag),
      .vec_ofmt_o       (item_vec_ofmt),
      .vec_residual_o   (item_vec_residual),
      .vec_xscale_o     (item_vec_xscale),
      .vec_oscale_o     (item_vec_oscale),
      .vec_dexp_o       (item_vec_dexp),
      .vec_side_o       (item_vec_side),
      .vec_wide_o       (item_vec_wide),
      .vec_out_valid_i  (vec_out_valid && vec_item_busy),
      .vec_out_ready_o  (item_vec_out_ready),
      .vec_out_bytes_i  (vec_out_bytes),
      .vec_out_tag_i    (vec_out_tag)
  );

  // ==========================================================================
  // Sequencer and collective muxes
  // ==========================================================================

  // One item runs at a time, so each mux follows the busy flags. A gather error
  // that came after the GEMM part had ended still fails the item.
  always_comb begin
    evt_o = coll_evt_valid ? coll_evt : (vec_evt_valid ? vec_evt : seq_evt);
    if (!coll_evt_valid && !vec_evt_valid && gather_failed && !seq_evt.error
        && !seq_evt.cancelled && !seq_evt.unsupported) begin
      evt_o.error    = 1'b1;
      evt_o.err_code = gather_err_code;
      evt_o.err_addr = '0;
    end
  end

  assign evt_valid_o = seq_evt_valid || coll_evt_valid || vec_evt_valid;
  assign abort = seq_abort || coll_abort || vec_abort;
  assign dma_clear = seq_dma_clear || coll_dma_clear || vec_dma_clear;
  // A VECTOR stop clears the DMA, whose weight sequence restarts at zero, so
  // the weight FIFO's read sequence must restart with it.
  assign wf_clear = seq_wf_clear || coll_dma_clear || vec_dma_clear;
  assign wr_valid = coll_busy ? coll_wr_valid : (vec_item_busy ? vec_wr_valid : seq_wr_valid);
  assign wr_piece = coll_busy ? coll_wr_piece : (vec_item_busy ? vec_wr_piece : seq_wr_piece);

  // The collective path converts with a unit weight scale and no residual, so
  // y = f1. VECTOR items send FP32 values past the fixed-point converter.
  always_comb begin
    if (coll_busy) begin
      vec_valid = coll_vec_valid;
      vec_acc   = coll_vec_acc;
      vec_mask  = coll_vec_mask;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        vec_wscale[lane] = 32'h3F80_0000;
      end
      vec_dexp      = '0;
      vec_side      = {Lanes{gn_vec_pkg::SideExact}};
      vec_wide      = 1'b0;
      vec_resid     = '0;
      vec_tag       = coll_vec_tag;
      vec_dtype     = coll_vec_dtype;
      vec_ofmt      = coll_vec_ofmt;
      vec_residual  = 1'b0;
      vec_direct    = 1'b0;
      vec_xscale    = coll_vec_scale;
      vec_oscale    = coll_vec_oscale;
      vec_out_ready = coll_vec_out_ready;
    end else if (vec_item_busy) begin
      vec_valid     = item_vec_valid;
      vec_acc       = item_vec_acc;
      vec_mask      = item_vec_mask;
      vec_wscale    = item_vec_wscale;
      vec_dexp      = item_vec_dexp;
      vec_side      = item_vec_side;
      vec_wide      = item_vec_wide;
      vec_resid     = item_vec_resid;
      vec_tag       = item_vec_tag;
      vec_dtype     = DtInt8;
      vec_ofmt      = item_vec_ofmt;
      vec_residual  = item_vec_residual;
      vec_direct    = 1'b1;
      vec_xscale    = item_vec_xscale;
      vec_oscale    = item_vec_oscale;
      vec_out_ready = item_vec_out_ready;
    end else begin
      vec_valid     = seq_vec_valid;
      vec_acc       = seq_vec_acc;
      vec_mask      = seq_vec_mask;
      vec_wscale    = seq_vec_wscale;
      vec_dexp      = '0;
      vec_side      = {Lanes{gn_vec_pkg::SideExact}};
      vec_wide      = 1'b0;
      vec_resid     = seq_vec_resid;
      vec_tag       = seq_vec_tag;
      vec_dtype     = seq_vec_dtype;
      vec_ofmt      = seq_vec_ofmt;
      vec_residual  = seq_vec_residual;
      vec_direct    = 1'b0;
      vec_xscale    = seq_vec_xscale;
      vec_oscale    = seq_vec_oscale;
      vec_out_ready = seq_vec_out_ready;
    end
  end

  // ==========================================================================
  // Status and counters
  // ==========================================================================

  assign idle_o = count_q == '0 && !seq_busy && !coll_busy && !vec_item_busy && !gather_busy && drained;

  // Strobed bytes of the W beat, registered in every cycle. The DMA's beat
  // strobe comes from a flop of the same cycle, so it picks them.
  logic [6:0] wr_bytes_q;
  logic [6:0] wr_bytes;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_bytes_q <= '0;
    end else begin
      wr_bytes_q <= 7'($countones(hbm_wr_req_o.w.strb));
    end
  end

  assign wr_bytes = perf_wr_beat ? wr_bytes_q : 7'd0;

  assign perf_o = '{
          busy: seq_busy || coll_busy || vec_item_busy,
          rd_beat: perf_rd_beat,
          wr_bytes: wr_bytes,
          step: perf_step,
          stall_weight: seq_busy && therm_open_i && wait_weight,
          stall_result: seq_busy && therm_open_i && step_valid && !step_ready,
          item_done: evt_valid_o && !evt_o.error && !evt_o.unsupported && !evt_o.cancelled,
          throttle: therm_throttle_i,
          critical: therm_critical_i,
          ecc_corrected: 7'(ab_corrected) + 7'(acc_corrected) + 7'(wf_rdata_single)
      };

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_queue_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= (QueueBits + 1)'(QueueDepth));

  // a waiting offer is withdrawn only by a cancel that covers it
  logic [31:0] stalled_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stalled_seq_q <= '0;
    else if (work_valid_i && !work_ready_o) stalled_seq_q <= work_i.seq;
  end

  a_work_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      work_valid_i && !work_ready_o |=> work_valid_i ||
      (cancel_i && seq_at_or_after(stalled_seq_q, cancel_seq_i)));

  a_clear_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> idle_o);

  a_one_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(perf_o.stall_weight && perf_o.stall_result)
      && !(perf_o.step && (perf_o.stall_weight || perf_o.stall_result)));

  a_step_in_open_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) perf_step |-> therm_open_i);

  a_one_unit_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0({seq_busy, coll_busy, vec_item_busy}));

  a_one_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0({seq_evt_valid, coll_evt_valid, vec_evt_valid}));

  a_no_ar_raised_when_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (hbm_rd_req_o[0].ar_valid && !$past(hbm_rd_req_o[0].ar_valid && !hbm_rd_rsp_i[0].ar_ready))
      |-> therm_open_i);

  // The vector lanes change hands only when they are empty, because a result
  // goes to the unit that owns the lanes when it comes out.
  logic [1:0] lanes_owner;
  logic [1:0] lanes_owner_q;
  logic [6:0] lanes_flight_q;

  assign lanes_owner = coll_busy ? 2'd2 : (vec_item_busy ? 2'd1 : 2'd0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_owner_q  <= '0;
      lanes_flight_q <= '0;
    end else begin
      lanes_owner_q  <= lanes_owner;
      lanes_flight_q <= lanes_flight_q + 7'(vec_valid && vec_ready)
                        - 7'(vec_out_valid && vec_out_ready);
    end
  end

  a_lanes_handed_over_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lanes_owner != lanes_owner_q |-> lanes_flight_q == '0);

  a_lanes_result_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vec_out_valid |-> lanes_flight_q != '0);
`endif

endmodule
