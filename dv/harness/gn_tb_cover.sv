// ============================================================================
// gn_tb_cover.sv : cover points counted in the coverage build
// ============================================================================

module gn_tb_cover
  import gn_pkg::*;
#(
    parameter gn_cfg_t Cfg = GnCfgDual,

    localparam int unsigned NumPu = Cfg.num_pu
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input gn_apb_req_t                      apb_req_i,
    input gn_apb_rsp_t                      apb_rsp_o,
    input gn_host_req_t                     host_req_i,
    input gn_host_rsp_t                     host_rsp_o,
    input gn_hbm_rd_req_t [2*NumPu-1:0]     hbm_rd_req_o,
    input gn_hbm_rd_rsp_t [2*NumPu-1:0]     hbm_rd_rsp_i,
    input gn_hbm_wr_req_t [  NumPu-1:0]     hbm_wr_req_o,
    input gn_hbm_wr_rsp_t [  NumPu-1:0]     hbm_wr_rsp_i,
    input logic           [  NumPu-1:0]     idle,
    input logic           [  NumPu-1:0]     evt_valid,
    input gn_pu_evt_t     [  NumPu-1:0]     evt,
    input gn_therm_state_t [ NumPu-1:0]     therm_state
);

  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  // ==========================================================================
  // Register and host ports (CP25)
  // ==========================================================================

  c_cp25_apb_pslverr: cover property (@(posedge clk_i)
    apb_req_i.psel && apb_req_i.penable && apb_rsp_o.pready && apb_rsp_o.pslverr);

  c_cp25_host_decerr: cover property (@(posedge clk_i)
    (host_rsp_o.r_valid && host_req_i.r_ready && host_rsp_o.r.resp == RespDecerr) ||
    (host_rsp_o.b_valid && host_req_i.b_ready && host_rsp_o.b.resp == RespDecerr));

  c_cp25_host_slverr: cover property (@(posedge clk_i)
    (host_rsp_o.r_valid && host_req_i.r_ready && host_rsp_o.r.resp == RespSlverr) ||
    (host_rsp_o.b_valid && host_req_i.b_ready && host_rsp_o.b.resp == RespSlverr));

  // ==========================================================================
  // HBM read ports (CP06, CP07, CP09, CP18)
  // ==========================================================================

  logic [2*NumPu-1:0][6:0] outstanding_q;
  logic [2*NumPu-1:0]      ar_taken;
  logic [2*NumPu-1:0]      r_last_taken;

  // Outstanding bursts per port
  for (genvar port = 0; port < 2 * NumPu; port++) begin : g_rd
    assign ar_taken[port]     = hbm_rd_req_o[port].ar_valid && hbm_rd_rsp_i[port].ar_ready;
    assign r_last_taken[port] = hbm_rd_rsp_i[port].r_valid && hbm_rd_req_o[port].r_ready &&
                                hbm_rd_rsp_i[port].r.last;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) outstanding_q[port] <= '0;
      else outstanding_q[port] <= outstanding_q[port] + 7'(ar_taken[port]) - 7'(r_last_taken[port]);
    end

    c_cp06_r_held: cover property (@(posedge clk_i) disable iff (!rst_ni)
      hbm_rd_rsp_i[port].r_valid && !hbm_rd_req_o[port].r_ready);

    c_cp07_outstanding_64: cover property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q[port] == 7'd64);

    c_cp09_read_decerr: cover property (@(posedge clk_i) disable iff (!rst_ni)
      hbm_rd_rsp_i[port].r_valid && hbm_rd_req_o[port].r_ready &&
      hbm_rd_rsp_i[port].r.resp == RespDecerr);
  end

  // The reset is sampled on the clock, so the counters still hold the traffic
  // that the falling edge cuts off.
  c_cp18_reset_with_reads: cover property (@(posedge clk_i)
    $fell(rst_ni) && outstanding_q != '0);

  // ==========================================================================
  // HBM write ports (CP09)
  // ==========================================================================

  for (genvar pu = 0; pu < NumPu; pu++) begin : g_wr
    c_cp09_write_error: cover property (@(posedge clk_i) disable iff (!rst_ni)
      hbm_wr_rsp_i[pu].b_valid && hbm_wr_req_o[pu].b_ready && hbm_wr_rsp_i[pu].b.resp[1]);
  end

  // ==========================================================================
  // PU events and thermal levels (CP11, CP17, CP43, CP45)
  // ==========================================================================

  for (genvar pu = 0; pu < NumPu; pu++) begin : g_pu
    c_cp11_unsupported: cover property (@(posedge clk_i) disable iff (!rst_ni)
      evt_valid[pu] && evt[pu].unsupported);

    c_cp17_cancelled: cover property (@(posedge clk_i) disable iff (!rst_ni)
      evt_valid[pu] && evt[pu].cancelled);

    c_cp43_warn_set: cover property (@(posedge clk_i) disable iff (!rst_ni)
      $rose(therm_state[pu].flags.warn));
    c_cp43_warn_release: cover property (@(posedge clk_i) disable iff (!rst_ni)
      $fell(therm_state[pu].flags.warn));
    c_cp43_throttle_set: cover property (@(posedge clk_i) disable iff (!rst_ni)
      $rose(therm_state[pu].flags.throttle));
    c_cp43_throttle_release: cover property (@(posedge clk_i) disable iff (!rst_ni)
      $fell(therm_state[pu].flags.throttle));
    c_cp43_critical_set: cover property (@(posedge clk_i) disable iff (!rst_ni)
      $rose(therm_state[pu].flags.critical));
    c_cp43_critical_release: cover property (@(posedge clk_i) disable iff (!rst_ni)
      $fell(therm_state[pu].flags.critical));

    c_cp45_critical_busy: cover property (@(posedge clk_i) disable iff (!rst_ni)
      $rose(therm_state[pu].flags.critical) && !idle[pu]);
    c_cp45_critical_idle: cover property (@(posedge clk_i) disable iff (!rst_ni)
      $rose(therm_state[pu].flags.critical) && idle[pu]);
  end

endmodule

bind gn_top gn_tb_cover #(
    .Cfg(Cfg)
) u_tb_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .apb_req_i   (apb_req_i),
    .apb_rsp_o   (apb_rsp_o),
    .host_req_i  (host_req_i),
    .host_rsp_o  (host_rsp_o),
    .hbm_rd_req_o(hbm_rd_req_o),
    .hbm_rd_rsp_i(hbm_rd_rsp_i),
    .hbm_wr_req_o(hbm_wr_req_o),
    .hbm_wr_rsp_i(hbm_wr_rsp_i),
    .idle        (idle),
    .evt_valid   (evt_valid),
    .evt         (evt),
    .therm_state (therm_state)
);
