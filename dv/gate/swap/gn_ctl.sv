// ============================================================================
// gn_ctl.sv : stand-in that runs the synthesized gn_ctl netlist
// ============================================================================

module gn_ctl
  import gn_pkg::*;
  import gn_cmd_pkg::*;
#(
    parameter gn_cfg_t Cfg        = GnCfgFull,
    parameter type     apb_req_t  = gn_apb_req_t,
    parameter type     apb_rsp_t  = gn_apb_rsp_t,
    parameter type     host_req_t = gn_host_req_t,
    parameter type     host_rsp_t = gn_host_rsp_t,
    parameter type     msi_req_t  = gn_msi_req_t,
    parameter type     msi_rsp_t  = gn_msi_rsp_t,
    parameter type     work_t     = gn_work_t,
    parameter type     evt_t      = gn_pu_evt_t,
    parameter type     perf_t     = gn_pu_perf_t,

    localparam int unsigned NumPu = Cfg.num_pu
) (
    input logic clk_i,
    input logic rst_ni,

    input  apb_req_t  apb_req_i,
    output apb_rsp_t  apb_rsp_o,
    input  host_req_t host_req_i,
    output host_rsp_t host_rsp_o,
    output msi_req_t  msi_req_o,
    input  msi_rsp_t  msi_rsp_i,

    output logic            [NumPu-1:0]       work_valid_o,
    input  logic            [NumPu-1:0]       work_ready_i,
    output work_t           [NumPu-1:0]       work_o,
    output logic            [NumPu-1:0]       cancel_o,
    output logic            [NumPu-1:0][31:0] cancel_seq_o,
    input  logic            [NumPu-1:0]       evt_valid_i,
    input  evt_t            [NumPu-1:0]       evt_i,
    input  logic            [NumPu-1:0]       idle_i,
    output logic            [NumPu-1:0]       clear_o,
    input  perf_t           [NumPu-1:0]       perf_i,
    output gn_therm_cfg_t                     therm_cfg_o,
    input  gn_therm_state_t [NumPu-1:0]       therm_state_i,

    output logic                     link_cfg_valid_o,
    output gn_link_cfg_t [NumPu-1:0] link_cfg_o,
    input  logic         [NumPu-1:0] link_ended_i,
    input  logic         [NumPu-1:0] coll_active_i
);

  // The netlist was synthesized for the two-PU test build with the package
  // types, so any other build is refused at elaboration.
  localparam bit TypesMatch = type(apb_req_t) == type(gn_apb_req_t) &&
      type(apb_rsp_t) == type(gn_apb_rsp_t) && type(host_req_t) == type(gn_host_req_t) &&
      type(host_rsp_t) == type(gn_host_rsp_t) && type(msi_req_t) == type(gn_msi_req_t) &&
      type(msi_rsp_t) == type(gn_msi_rsp_t) && type(work_t) == type(gn_work_t) &&
      type(evt_t) == type(gn_pu_evt_t) && type(perf_t) == type(gn_pu_perf_t);

  if (Cfg != GnCfgDual || !TypesMatch) begin : gen_bad_build
    $error("gn_ctl: the netlist holds only GnCfgDual with the package types");
  end

  gn_gate_ctl u_netlist (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .host_req_i      (host_req_i),
      .host_rsp_o      (host_rsp_o),
      .msi_req_o       (msi_req_o),
      .msi_rsp_i       (msi_rsp_i),
      .work_valid_o    (work_valid_o),
      .work_ready_i    (work_ready_i),
      .work_o          (work_o),
      .cancel_o        (cancel_o),
      .cancel_seq_o    (cancel_seq_o),
      .evt_valid_i     (evt_valid_i),
      .evt_i           (evt_i),
      .idle_i          (idle_i),
      .clear_o         (clear_o),
      .perf_i          (perf_i),
      .therm_cfg_o     (therm_cfg_o),
      .therm_state_i   (therm_state_i),
      .link_cfg_valid_o(link_cfg_valid_o),
      .link_cfg_o      (link_cfg_o),
      .link_ended_i    (link_ended_i),
      .coll_active_i   (coll_active_i)
  );

endmodule
