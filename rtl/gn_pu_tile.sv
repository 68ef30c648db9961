// ============================================================================
// gn_pu_tile.sv : one PU tile as placed in the top level
// ============================================================================

// The tile is the simulator's hierarchical block, which Verilator 5.052
// cannot build with a type parameter, so its ports use the package structs
// and the configuration is its only parameter.
module gn_pu_tile
  import gn_pkg::*;
#(
    parameter gn_cfg_t Cfg = GnCfgFull
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  work_valid_i,
    output logic                  work_ready_o,
    input  gn_work_t              work_i,
    input  logic                  cancel_i,
    input  logic           [31:0] cancel_seq_i,
    output logic                  evt_valid_o,
    output gn_pu_evt_t            evt_o,
    output logic                  idle_o,
    output gn_hbm_rd_req_t [ 1:0] hbm_rd_req_o,
    input  gn_hbm_rd_rsp_t [ 1:0] hbm_rd_rsp_i,
    output gn_hbm_wr_req_t        hbm_wr_req_o,
    input  gn_hbm_wr_rsp_t        hbm_wr_rsp_i,
    input  gn_temp_t              temp_i,
    input  gn_therm_cfg_t         therm_cfg_i,
    output gn_therm_state_t       therm_state_o,
    output gn_pu_perf_t           perf_o,

    input  gn_link_req_t [3:0] link_req_i,
    output gn_link_rsp_t [3:0] link_rsp_o,
    output gn_link_req_t [3:0] link_req_o,
    input  gn_link_rsp_t [3:0] link_rsp_i,
    input  logic               link_cfg_valid_i,
    input  gn_link_cfg_t       link_cfg_i,
    output logic               link_ended_o,
    output logic               coll_active_o
);

  // ==========================================================================
  // Reset stage
  // ==========================================================================

  logic rst_n;

  gn_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ==========================================================================
  // Processing unit
  // ==========================================================================

  logic          [               1:0] link_src_valid;
  logic          [               1:0] link_src_ready;
  gn_link_flit_t [               1:0] link_src_flit;
  logic          [               1:0] link_sink_valid;
  logic          [               1:0] link_sink_ready;
  gn_link_flit_t [               1:0] link_sink_flit;
  logic          [LinkCommitBits-1:0] link_ended_count;
  logic                               therm_open;
  logic                               therm_open_next;
  logic                               therm_throttle_next;
  logic                               therm_critical;

  gn_pu #(
      .Cfg     (Cfg),
      .work_t  (gn_work_t),
      .evt_t   (gn_pu_evt_t),
      .perf_t  (gn_pu_perf_t),
      .rd_req_t(gn_hbm_rd_req_t),
      .rd_rsp_t(gn_hbm_rd_rsp_t),
      .wr_req_t(gn_hbm_wr_req_t),
      .wr_rsp_t(gn_hbm_wr_rsp_t)
  ) u_pu (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .work_valid_i(work_valid_i),
      .work_ready_o(work_ready_o),
      .work_i      (work_i),
      .cancel_i    (cancel_i),
      .cancel_seq_i(cancel_seq_i),
      .evt_valid_o (evt_valid_o),
      .evt_o       (evt_o),
      .idle_o      (idle_o),
      .hbm_rd_req_o(hbm_rd_req_o),
      .hbm_rd_rsp_i(hbm_rd_rsp_i),
      .hbm_wr_req_o(hbm_wr_req_o),
      .hbm_wr_rsp_i(hbm_wr_rsp_i),
      .perf_o      (perf_o),

      .therm_open_i         (therm_open),
      .therm_open_next_i    (therm_open_next),
      .therm_throttle_next_i(therm_throttle_next),
      .therm_critical_i     (therm_critical),
      .therm_throttle_i     (therm_state_o.flags.throttle),

      .link_src_valid_o  (link_src_valid),
      .link_src_ready_i  (link_src_ready),
      .link_src_flit_o   (link_src_flit),
      .link_sink_valid_i (link_sink_valid),
      .link_sink_ready_o (link_sink_ready),
      .link_sink_flit_i  (link_sink_flit),
      .link_ended_count_i(link_ended_count),
      .coll_active_o     (coll_active_o)
  );

  // ==========================================================================
  // Link router
  // ==========================================================================

  gn_link #(
      .req_t (gn_link_req_t),
      .rsp_t (gn_link_rsp_t),
      .flit_t(gn_link_flit_t)
  ) u_link (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .clear_i      (clear_i),
      .link_req_i   (link_req_i),
      .link_rsp_o   (link_rsp_o),
      .link_req_o   (link_req_o),
      .link_rsp_i   (link_rsp_i),
      .cfg_valid_i  (link_cfg_valid_i),
      .cfg_i        (link_cfg_i),
      .ended_o      (link_ended_o),
      .ended_count_o(link_ended_count),
      .src_valid_i  (link_src_valid),
      .src_flit_i   (link_src_flit),
      .src_ready_o  (link_src_ready),
      .sink_valid_o (link_sink_valid),
      .sink_flit_o  (link_sink_flit),
      .sink_ready_i (link_sink_ready)
  );

  // ==========================================================================
  // Thermal sensor
  // ==========================================================================

  // reset by rst_n only, a temperature outlives an engine reset
  gn_thermal u_thermal (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .temp_i         (temp_i),
      .cfg_i          (therm_cfg_i),
      .state_o        (therm_state_o),
      .open_o         (therm_open),
      .open_next_o    (therm_open_next),
      .throttle_next_o(therm_throttle_next),
      .critical_o     (therm_critical)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The flops start from any value until the first clock edge in reset, so
  // the check begins one cycle into reset.
  a_hbm_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_n ##1 !rst_n |-> !hbm_rd_req_o[0].ar_valid &&
      !hbm_rd_req_o[1].ar_valid && !hbm_wr_req_o.aw_valid && !hbm_wr_req_o.w_valid);

  a_evt_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_n ##1 !rst_n |-> !evt_valid_o);

  a_link_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_n ##1 !rst_n |-> !link_req_o[0].valid &&
      !link_req_o[1].valid && !link_req_o[2].valid && !link_req_o[3].valid &&
      !link_rsp_o[0].credit && !link_rsp_o[1].credit && !link_rsp_o[2].credit &&
      !link_rsp_o[3].credit);
`endif

endmodule
