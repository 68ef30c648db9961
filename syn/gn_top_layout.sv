// ============================================================================
// gn_top_layout.sv : two-PU 8x8 build for layout
// ============================================================================

module gn_top_layout
  import gn_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  gn_apb_req_t                                 apb_req_i,
    output gn_apb_rsp_t                                 apb_rsp_o,
    input  gn_host_req_t                                host_req_i,
    output gn_host_rsp_t                                host_rsp_o,
    output gn_msi_req_t                                 msi_req_o,
    input  gn_msi_rsp_t                                 msi_rsp_i,
    output gn_hbm_rd_req_t [2*GnCfgLayout.num_pu-1:0]   hbm_rd_req_o,
    input  gn_hbm_rd_rsp_t [2*GnCfgLayout.num_pu-1:0]   hbm_rd_rsp_i,
    output gn_hbm_wr_req_t [GnCfgLayout.num_pu-1:0]     hbm_wr_req_o,
    input  gn_hbm_wr_rsp_t [GnCfgLayout.num_pu-1:0]     hbm_wr_rsp_i,
    input  gn_temp_t       [GnCfgLayout.num_pu-1:0]     temp_i
);

  gn_top #(
      .Cfg(GnCfgLayout)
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
