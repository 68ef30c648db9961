// ============================================================================
// gn_seq.sv : array sequencer
// ============================================================================

module gn_seq
  import gn_pkg::*;
  import gn_seq_pkg::*;
#(
    parameter gn_cfg_t Cfg = GnCfgFull,

    localparam int unsigned Dim       = Cfg.array_dim,
    localparam int unsigned Lanes     = Cfg.vec_lanes,
    localparam int unsigned AccPorts  = BufBanks + 3,
    localparam int unsigned WfifoBits = WfifoMacros * BufWordBits
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  clear_i,
    input  logic                                                  work_valid_i,
    output logic                                                  work_ready_o,
    input  gn_work_t                                              work_i,
    input  logic                                                  work_cancelled_i,
    input  logic                                                  cancel_i,
    input  logic         [              31:0]                     cancel_seq_i,
    output logic                                                  evt_valid_o,
    output gn_pu_evt_t                                            evt_o,
    output logic                                                  busy_o,
    output logic                                                  perf_step_o,
    output logic                                                  wait_weight_o,
    input  logic                                                  thermal_i,
    input  logic                                                  open_i,
    output logic                                                  desc_valid_o,
    input  logic                                                  desc_ready_i,
    output gn_rd_desc_t                                           desc_o,
    input  logic                                                  res_done_i,
    input  logic                                                  wr_done_i,
    input  logic                                                  err_valid_i,
    input  logic                                                  gather_err_i,
    input  gn_err_e                                               gather_err_code_i,
    input  logic         [      BufRowBits:0]                     gather_words_i,
    input  logic                                                  gather_busy_i,
    output logic                                                  own_ready_o,
    output logic                                                  ended_o,
    input  gn_err_e                                               err_code_i,
    input  gn_laddr_t                                             err_addr_i,
    output logic                                                  abort_o,
    input  logic                                                  drained_i,
    output logic                                                  dma_clear_o,
    output logic                                                  wr_valid_o,
    input  logic                                                  wr_ready_i,
    output gn_wr_piece_t                                          wr_piece_o,
    input  logic         [     WfifoRows-1:0]                     wf_row_valid_i,
    output logic                                                  wf_rd_valid_o,
    input  logic                                                  wf_rd_ready_i,
    output logic         [   WfifoMacros-1:0][  WfifoRowBits-1:0] wf_rd_addr_o,
    input  logic                                                  wf_rdata_valid_i,
    input  logic         [     WfifoBits-1:0]                     wf_rdata_i,
    input  logic                                                  wf_rdata_double_i,
    output logic                                                  wf_release_o,
    output logic         [               3:0]                     wf_release_rows_o,
    output logic                                                  wf_clear_o,
    // the weight FIFO was cleared, also by the stop of a collective or VECTOR item
    input  logic                                                  wf_restart_i,
    output logic                                                  abuf_req_valid_o,
    input  logic                                                  abuf_req_ready_i,
    output logic         [    BufRowBits-1:0]                     abuf_req_row_o,
    output logic         [      BufBanks-1:0]                     abuf_req_banks_o,
    input  logic                                                  abuf_rsp_valid_i,
    input  logic         [BufRowDataBits-1:0]                     abuf_rsp_rdata_i,
    input  logic                                                  abuf_rsp_double_i,
    output logic         [      AccPorts-1:0]                     acc_req_valid_o,
    input  logic         [      AccPorts-1:0]                     acc_req_ready_i,
    output logic         [      AccPorts-1:0]                     acc_req_write_o,
    output logic         [      AccPorts-1:0][    BufRowBits-1:0] acc_req_row_o,
    output logic         [      AccPorts-1:0][      BufBanks-1:0] acc_req_banks_o,
    output logic         [      AccPorts-1:0][      BufLanes-1:0] acc_req_lanes_o,
    output logic         [      AccPorts-1:0][BufRowDataBits-1:0] acc_req_wdata_o,
    input  logic         [      AccPorts-1:0]                     acc_rsp_valid_i,
    input  logic         [      AccPorts-1:0][BufRowDataBits-1:0] acc_rsp_rdata_i,
    input  logic         [      AccPorts-1:0]                     acc_rsp_double_i,
    output logic                                                  step_valid_o,
    input  logic                                                  step_ready_i,
    output gn_step_ctl_t                                          step_ctl_o,
    output logic         [       4*Dim*8-1:0]                     step_w_o,
    output logic         [         Dim*8-1:0]                     step_a_o,
    output logic                                                  stat_valid_o,
    input  logic                                                  stat_ready_i,
    output logic         [         Dim*8-1:0]                     stat_o,
    input  logic                                                  res_valid_i,
    output logic                                                  res_ready_o,
    input  gn_res_ctl_t                                           res_ctl_i,
    input  logic         [  Dim*LaneBits-1:0]                     res_i,
    input  logic                                                  array_idle_i,
    output logic                                                  vec_valid_o,
    input  logic                                                  vec_ready_i,
    output logic         [         Lanes-1:0][      LaneBits-1:0] vec_acc_o,
    output logic         [         Lanes-1:0]                     vec_mask_o,
    output logic         [         Lanes-1:0][              31:0] vec_wscale_o,
    output logic         [         Lanes-1:0][              31:0] vec_resid_o,
    output logic         [              63:0]                     vec_tag_o,
    output gn_dtype_e                                             vec_dtype_o,
    output gn_ofmt_e                                              vec_ofmt_o,
    output logic                                                  vec_residual_o,
    output logic         [              31:0]                     vec_xscale_o,
    output logic         [              31:0]                     vec_oscale_o,
    input  logic                                                  vec_out_valid_i,
    output logic                                                  vec_out_ready_o,
    input  logic         [   HbmDataBits-1:0]                     vec_out_bytes_i,
    input  logic         [              63:0]                     vec_out_tag_i
);

  gn_seq_job_t job;
  logic        start;
  logic        operands_ready;
  logic        stop;
  logic        feed_busy;
  logic        collect_busy;
  logic        epi_busy;
  logic        epi_done;
  logic        feed_ecc;
  logic        epi_ecc;
  logic        collect_ecc;
  logic        tile_done;
  logic        slot_free;
  logic        item_clear;

  // ==========================================================================
  // Item control
  // ==========================================================================

  gn_seq_ctl #(
      .Cfg(Cfg)
  ) u_ctl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .work_valid_i    (work_valid_i),
      .work_ready_o    (work_ready_o),
      .work_i          (work_i),
      .work_cancelled_i(work_cancelled_i),
      .cancel_i        (cancel_i),
      .cancel_seq_i    (cancel_seq_i),
      .job_o           (job),
      .start_o         (start),
      .operands_ready_o(operands_ready),
      .stop_o          (stop),
      .feed_busy_i     (feed_busy),
      .collect_busy_i  (collect_busy),
      .epi_busy_i      (epi_busy),
      .epi_done_i      (epi_done),
      .array_idle_i    (array_idle_i),
      .ecc_error_i     (feed_ecc || epi_ecc || collect_ecc),
      .desc_valid_o    (desc_valid_o),
      .desc_ready_i    (desc_ready_i),
      .desc_o          (desc_o),
      .res_done_i      (res_done_i),
      .wr_done_i       (wr_done_i),
      .err_valid_i     (err_valid_i),
      .link_err_i      (gather_err_i),
      .link_err_code_i (gather_err_code_i),
      .evt_hold_i      (gather_busy_i),
      .own_ready_o     (own_ready_o),
      .ended_o         (ended_o),
      .thermal_i       (thermal_i),
      .err_code_i      (err_code_i),
      .err_addr_i      (err_addr_i),
      .abort_o         (abort_o),
      .drained_i       (drained_i),
      .wf_clear_o      (item_clear),
      .evt_valid_o     (evt_valid_o),
      .evt_o           (evt_o),
      .busy_o          (busy_o)
  );

  assign wf_clear_o  = item_clear || clear_i;
  assign dma_clear_o = item_clear || clear_i;

  // ==========================================================================
  // Array feed
  // ==========================================================================

  gn_seq_feed #(
      .Cfg(Cfg)
  ) u_feed (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start),
      .stop_i           (stop || clear_i),
      .job_i            (job),
      .slot_free_i      (slot_free),
      .gather_words_i   (gather_words_i),
      .busy_o           (feed_busy),
      .wait_weight_o    (wait_weight_o),
      .open_i           (open_i),
      .done_o           (),
      .ecc_error_o      (feed_ecc),
      .wf_row_valid_i   (wf_row_valid_i),
      .wf_rd_valid_o    (wf_rd_valid_o),
      .wf_rd_ready_i    (wf_rd_ready_i),
      .wf_rd_addr_o     (wf_rd_addr_o),
      .wf_rdata_valid_i (wf_rdata_valid_i),
      .wf_rdata_i       (wf_rdata_i),
      .wf_rdata_double_i(wf_rdata_double_i),
      .wf_release_o     (wf_release_o),
      .wf_release_rows_o(wf_release_rows_o),
      .wf_clear_i       (wf_clear_o || wf_restart_i),
      .abuf_req_valid_o (abuf_req_valid_o),
      .abuf_req_ready_i (abuf_req_ready_i),
      .abuf_req_row_o   (abuf_req_row_o),
      .abuf_req_banks_o (abuf_req_banks_o),
      .abuf_rsp_valid_i (abuf_rsp_valid_i),
      .abuf_rsp_rdata_i (abuf_rsp_rdata_i),
      .abuf_rsp_double_i(abuf_rsp_double_i),
      .step_valid_o     (step_valid_o),
      .step_ready_i     (step_ready_i),
      .step_ctl_o       (step_ctl_o),
      .step_w_o         (step_w_o),
      .step_a_o         (step_a_o),
      .stat_valid_o     (stat_valid_o),
      .stat_ready_i     (stat_ready_i),
      .stat_o           (stat_o)
  );

  assign perf_step_o = step_valid_o && step_ready_i;

  // ==========================================================================
  // Result collection
  // ==========================================================================

  gn_seq_collect #(
      .Cfg(Cfg)
  ) u_collect (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start),
      .stop_i          (stop || clear_i),
      .job_i           (job),
      .res_valid_i     (res_valid_i),
      .res_ready_o     (res_ready_o),
      .res_ctl_i       (res_ctl_i),
      .res_i           (res_i),
      .acc_req_valid_o (acc_req_valid_o[BufBanks-1:0]),
      .acc_req_ready_i (acc_req_ready_i[BufBanks-1:0]),
      .acc_req_row_o   (acc_req_row_o[BufBanks-1:0]),
      .acc_req_banks_o (acc_req_banks_o[BufBanks-1:0]),
      .acc_req_lanes_o (acc_req_lanes_o[BufBanks-1:0]),
      .acc_req_wdata_o (acc_req_wdata_o[BufBanks-1:0]),
      .acc_req_write_o (acc_req_write_o[BufBanks-1:0]),
      .acc_rsp_valid_i (acc_rsp_valid_i[BufBanks-1:0]),
      .acc_rsp_rdata_i (acc_rsp_rdata_i[BufBanks-1:0]),
      .acc_rsp_double_i(acc_rsp_double_i[BufBanks-1:0]),
      .ecc_error_o     (collect_ecc),
      .tile_done_o     (tile_done),
      .slot_free_i     (slot_free),
      .busy_o          (collect_busy)
  );

  assign acc_req_write_o[AccPorts-1:BufBanks] = '0;

  // ==========================================================================
  // Epilogue
  // ==========================================================================

  gn_seq_epi #(
      .Cfg(Cfg)
  ) u_epi (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start),
      .stop_i          (stop || clear_i),
      .job_i           (job),
      .operands_ready_i(operands_ready),
      .tile_done_i     (tile_done),
      .slot_free_o     (slot_free),
      .busy_o          (epi_busy),
      .done_o          (epi_done),
      .ecc_error_o     (epi_ecc),
      .rd_req_valid_o  (acc_req_valid_o[AccPorts-1:BufBanks]),
      .rd_req_ready_i  (acc_req_ready_i[AccPorts-1:BufBanks]),
      .rd_req_row_o    (acc_req_row_o[AccPorts-1:BufBanks]),
      .rd_req_banks_o  (acc_req_banks_o[AccPorts-1:BufBanks]),
      .rd_rsp_valid_i  (acc_rsp_valid_i[AccPorts-1:BufBanks]),
      .rd_rsp_rdata_i  (acc_rsp_rdata_i[AccPorts-1:BufBanks]),
      .rd_rsp_double_i (acc_rsp_double_i[AccPorts-1:BufBanks]),
      .vec_valid_o     (vec_valid_o),
      .vec_ready_i     (vec_ready_i),
      .vec_acc_o       (vec_acc_o),
      .vec_mask_o      (vec_mask_o),
      .vec_wscale_o    (vec_wscale_o),
      .vec_resid_o     (vec_resid_o),
      .vec_tag_o       (vec_tag_o),
      .vec_out_valid_i (vec_out_valid_i),
      .vec_out_ready_o (vec_out_ready_o),
      .vec_out_bytes_i (vec_out_bytes_i),
      .vec_out_tag_i   (vec_out_tag_i),
      .wr_valid_o      (wr_valid_o),
      .wr_ready_i      (wr_ready_i),
      .wr_piece_o      (wr_piece_o)
  );

  for (genvar p = BufBanks; p < AccPorts; p++) begin : gen_read_ports
    assign acc_req_lanes_o[p] = '0;
    assign acc_req_wdata_o[p] = '0;
  end

  assign vec_dtype_o    = job.fp8 ? DtFp8E4m3 : DtInt8;
  assign vec_ofmt_o     = job.out_fmt;
  assign vec_residual_o = job.residual_en;
  assign vec_xscale_o   = job.x_scale;
  assign vec_oscale_o   = job.out_scale;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_evt_single_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_valid_o |=> !evt_valid_o);

  a_clear_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> !busy_o);
`endif

endmodule
