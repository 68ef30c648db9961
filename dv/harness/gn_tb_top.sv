// ============================================================================
// gn_tb_top.sv : testbench wrapper selecting the gn_top configuration
// ============================================================================

`ifdef GN_TB_FULL
`define GN_TB_CFG gn_pkg::GnCfgFull
`else
`define GN_TB_CFG gn_pkg::GnCfgDual
`endif

module gn_tb_top
  import gn_pkg::*;
#(
    parameter gn_cfg_t Cfg = `GN_TB_CFG
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  gn_apb_req_t                       apb_req_i,
    output gn_apb_rsp_t                       apb_rsp_o,
    input  gn_host_req_t                      host_req_i,
    output gn_host_rsp_t                      host_rsp_o,
    output gn_msi_req_t                       msi_req_o,
    input  gn_msi_rsp_t                       msi_rsp_i,
    output gn_hbm_rd_req_t [2*Cfg.num_pu-1:0] hbm_rd_req_o,
    input  gn_hbm_rd_rsp_t [2*Cfg.num_pu-1:0] hbm_rd_rsp_i,
    output gn_hbm_wr_req_t [  Cfg.num_pu-1:0] hbm_wr_req_o,
    input  gn_hbm_wr_rsp_t [  Cfg.num_pu-1:0] hbm_wr_rsp_i,
    input  gn_temp_t       [  Cfg.num_pu-1:0] temp_i
);

  gn_top #(
      .Cfg(Cfg)
  ) u_top (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .apb_req_i   (apb_req_i),
      .apb_rsp_o   (apb_rsp_o),
      .host_req_i  (host_req_i),
      .host_rsp_o  (host_rsp_o),
      .msi_req_o   (msi_req_o),
      .msi_rsp_i   (msi_rsp_i),
      .hbm_rd_req_o(hbm_rd_req_o),
      .hbm_rd_rsp_i(hbm_rd_rsp_i),
      .hbm_wr_req_o(hbm_wr_req_o),
      .hbm_wr_rsp_i(hbm_wr_rsp_i),
      .temp_i      (temp_i)
  );

endmodule

`undef GN_TB_CFG
