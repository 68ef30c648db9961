// ============================================================================
// gn_top.sv : near-memory decode block top level
// ============================================================================

module gn_top
  import gn_pkg::*;
#(
    parameter gn_cfg_t Cfg        = GnCfgFull,
    parameter type     apb_req_t  = gn_apb_req_t,
    parameter type     apb_rsp_t  = gn_apb_rsp_t,
    parameter type     host_req_t = gn_host_req_t,
    parameter type     host_rsp_t = gn_host_rsp_t,
    parameter type     msi_req_t  = gn_msi_req_t,
    parameter type     msi_rsp_t  = gn_msi_rsp_t,
    parameter type     rd_req_t   = gn_hbm_rd_req_t,
    parameter type     rd_rsp_t   = gn_hbm_rd_rsp_t,
    parameter type     wr_req_t   = gn_hbm_wr_req_t,
    parameter type     wr_rsp_t   = gn_hbm_wr_rsp_t,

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

    output rd_req_t  [2*NumPu-1:0] hbm_rd_req_o,
    input  rd_rsp_t  [2*NumPu-1:0] hbm_rd_rsp_i,
    output wr_req_t  [  NumPu-1:0] hbm_wr_req_o,
    input  wr_rsp_t  [  NumPu-1:0] hbm_wr_rsp_i,
    input  gn_temp_t [  NumPu-1:0] temp_i
);

  localparam int unsigned MeshWidth = Cfg.mesh_width;
  localparam int unsigned MeshRows = NumPu / MeshWidth;

  // PU at the far end of link N, E, S or W, or -1 on the mesh edge
  function automatic int mesh_neighbour(int pu, int port);
    int row;
    int column;
    row    = pu / int'(MeshWidth);
    column = pu % int'(MeshWidth);
    case (port)
      0:       return (row > 0) ? pu - int'(MeshWidth) : -1;
      1:       return (column < int'(MeshWidth) - 1) ? pu + 1 : -1;
      2:       return (row < int'(MeshRows) - 1) ? pu + int'(MeshWidth) : -1;
      default: return (column > 0) ? pu - 1 : -1;
    endcase
  endfunction

  // The control and every tile register rst_n once at their entry, so all of
  // them leave reset in the same cycle. The repeaters take rst_n itself and
  // leave reset one cycle earlier, while the tiles still hold their links quiet.
  logic rst_n;

  gn_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ==========================================================================
  // Control
  // ==========================================================================

  logic         [NumPu-1:0]       work_valid;
  logic         [NumPu-1:0]       work_ready;
  gn_work_t     [NumPu-1:0]       work;
  logic         [NumPu-1:0]       cancel;
  logic         [NumPu-1:0][31:0] cancel_seq;
  logic         [NumPu-1:0]       evt_valid;
  gn_pu_evt_t   [NumPu-1:0]       evt;
  logic         [NumPu-1:0]       idle;
  logic         [NumPu-1:0]       clear;
  gn_pu_perf_t  [NumPu-1:0]       perf;
  gn_therm_cfg_t                 therm_cfg;
  gn_therm_state_t [NumPu-1:0]   therm_state;
  logic                           link_cfg_valid;
  gn_link_cfg_t [NumPu-1:0]       link_cfg;
  logic         [NumPu-1:0]       link_ended;
  logic         [NumPu-1:0]       coll_active;

  gn_ctl #(
      .Cfg       (Cfg),
      .apb_req_t (apb_req_t),
      .apb_rsp_t (apb_rsp_t),
      .host_req_t(host_req_t),
      .host_rsp_t(host_rsp_t),
      .msi_req_t (msi_req_t),
      .msi_rsp_t (msi_rsp_t),
      .work_t    (gn_work_t),
      .evt_t     (gn_pu_evt_t),
      .perf_t    (gn_pu_perf_t)
  ) u_ctl (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .apb_req_i   (apb_req_i),
      .apb_rsp_o   (apb_rsp_o),
      .host_req_i  (host_req_i),
      .host_rsp_o  (host_rsp_o),
      .msi_req_o   (msi_req_o),
      .msi_rsp_i   (msi_rsp_i),
      .work_valid_o(work_valid),
      .work_ready_i(work_ready),
      .work_o      (work),
      .cancel_o    (cancel),
      .cancel_seq_o(cancel_seq),
      .evt_valid_i (evt_valid),
      .evt_i       (evt),
      .idle_i      (idle),
      .clear_o     (clear),
      .perf_i      (perf),
      .therm_cfg_o (therm_cfg),
      .therm_state_i(therm_state),

      .link_cfg_valid_o(link_cfg_valid),
      .link_cfg_o      (link_cfg),
      .link_ended_i    (link_ended),
      .coll_active_i   (coll_active)
  );

  // ==========================================================================
  // Processing units
  // ==========================================================================

  gn_link_req_t [NumPu-1:0][3:0] link_req_out;
  gn_link_rsp_t [NumPu-1:0][3:0] link_rsp_out;
  gn_link_req_t [NumPu-1:0][3:0] link_req_in;
  gn_link_rsp_t [NumPu-1:0][3:0] link_rsp_in;

  // The tiles take the package's HBM structs, so the top's port types must be
  // the same structs.
  localparam bit RdTypesMatch = type(rd_req_t) == type(gn_hbm_rd_req_t) &&
      type(rd_rsp_t) == type(gn_hbm_rd_rsp_t);
  localparam bit WrTypesMatch = type(wr_req_t) == type(gn_hbm_wr_req_t) &&
      type(wr_rsp_t) == type(gn_hbm_wr_rsp_t);

  if (!RdTypesMatch || !WrTypesMatch) begin : gen_hbm_type_error
    $error("gn_top: HBM port types must be the gn_pkg structs of gn_pu_tile");
  end

  for (genvar pu = 0; pu < NumPu; pu++) begin : gen_pu
    gn_pu_tile #(
        .Cfg(Cfg)
    ) u_tile (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .clear_i     (clear[pu]),
        .work_valid_i(work_valid[pu]),
        .work_ready_o(work_ready[pu]),
        .work_i      (work[pu]),
        .cancel_i    (cancel[pu]),
        .cancel_seq_i(cancel_seq[pu]),
        .evt_valid_o (evt_valid[pu]),
        .evt_o       (evt[pu]),
        .idle_o      (idle[pu]),
        .hbm_rd_req_o(hbm_rd_req_o[2*pu+:2]),
        .hbm_rd_rsp_i(hbm_rd_rsp_i[2*pu+:2]),
        .hbm_wr_req_o(hbm_wr_req_o[pu]),
        .hbm_wr_rsp_i(hbm_wr_rsp_i[pu]),
        .temp_i      (temp_i[pu]),
        .therm_cfg_i  (therm_cfg),
        .therm_state_o(therm_state[pu]),
        .perf_o      (perf[pu]),

        .link_req_i      (link_req_in[pu]),
        .link_rsp_o      (link_rsp_out[pu]),
        .link_req_o      (link_req_out[pu]),
        .link_rsp_i      (link_rsp_in[pu]),
        .link_cfg_valid_i(link_cfg_valid),
        .link_cfg_i      (link_cfg[pu]),
        .link_ended_o    (link_ended[pu]),
        .coll_active_o   (coll_active[pu])
    );
  end

  // ==========================================================================
  // Link mesh
  // ==========================================================================

  // Every channel passes one repeater flop between the tiles. Ports on the
  // mesh edge see no flit and no credit.
  for (genvar pu = 0; pu < NumPu; pu++) begin : gen_mesh
    for (genvar port = 0; port < 4; port++) begin : gen_port
      localparam int Neighbour = mesh_neighbour(pu, port);
      localparam int Facing = (port + 2) % 4;

      if (Neighbour < 0) begin : gen_edge
        assign link_req_in[pu][port] = '0;
        assign link_rsp_in[pu][port] = '0;

        logic unused_edge;
        assign unused_edge = ^{link_req_out[pu][port], link_rsp_out[pu][port]};
      end else begin : gen_channel
        gn_link_repeater #(
            .req_t(gn_link_req_t),
            .rsp_t(gn_link_rsp_t)
        ) u_repeater (
            .clk_i (clk_i),
            .rst_ni(rst_n),
            .req_i (link_req_out[pu][port]),
            .req_o (link_req_in[Neighbour][Facing]),
            .rsp_i (link_rsp_out[Neighbour][Facing]),
            .rsp_o (link_rsp_in[pu][port])
        );
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_n |-> !host_rsp_o.aw_ready && !host_rsp_o.ar_ready &&
      !host_rsp_o.w_ready && !apb_rsp_o.pready && !msi_req_o.aw_valid);
`endif

endmodule
