// ============================================================================
// gn_ctl_tb.sv : flat-port wrapper of gn_ctl for the C++ testbench
// ============================================================================

module gn_ctl_tb
  import gn_pkg::*;
#(
    parameter int unsigned NumPu = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [15:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    input  logic         aw_valid_i,
    output logic         aw_ready_o,
    input  logic [  7:0] aw_id_i,
    input  logic [ 63:0] aw_addr_i,
    input  logic [  7:0] aw_len_i,
    input  logic [  2:0] aw_size_i,
    input  logic [  1:0] aw_burst_i,
    input  logic         w_valid_i,
    output logic         w_ready_o,
    input  logic [511:0] w_data_i,
    input  logic [ 63:0] w_strb_i,
    input  logic         w_last_i,
    output logic         b_valid_o,
    input  logic         b_ready_i,
    output logic [  7:0] b_id_o,
    output logic [  1:0] b_resp_o,
    input  logic         ar_valid_i,
    output logic         ar_ready_o,
    input  logic [  7:0] ar_id_i,
    input  logic [ 63:0] ar_addr_i,
    input  logic [  7:0] ar_len_i,
    input  logic [  2:0] ar_size_i,
    input  logic [  1:0] ar_burst_i,
    output logic         r_valid_o,
    input  logic         r_ready_i,
    output logic [  7:0] r_id_o,
    output logic [511:0] r_data_o,
    output logic [  1:0] r_resp_o,
    output logic         r_last_o,

    output logic        msi_aw_valid_o,
    input  logic        msi_aw_ready_i,
    output logic [63:0] msi_aw_addr_o,
    output logic [ 2:0] msi_aw_size_o,
    output logic        msi_w_valid_o,
    input  logic        msi_w_ready_i,
    output logic [31:0] msi_w_data_o,
    input  logic        msi_b_valid_i,
    output logic        msi_b_ready_o,
    input  logic [ 1:0] msi_b_resp_i,

    output logic [NumPu-1:0]       work_valid_o,
    input  logic [NumPu-1:0]       work_ready_i,
    output logic [NumPu-1:0][ 7:0] work_id_o,
    output logic [NumPu-1:0][ 7:0] work_opcode_o,
    output logic [NumPu-1:0][31:0] work_seq_o,
    output logic [NumPu-1:0][31:0] work_n_o,
    output logic [NumPu-1:0][31:0] work_k_o,
    output logic [NumPu-1:0][31:0] work_y_addr_o,
    output logic [NumPu-1:0]       cancel_o,
    output logic [NumPu-1:0][31:0] cancel_seq_o,
    input  logic [NumPu-1:0]       evt_valid_i,
    input  logic [NumPu-1:0][ 7:0] evt_id_i,
    input  logic [NumPu-1:0]       evt_error_i,
    input  logic [NumPu-1:0][ 7:0] evt_code_i,
    input  logic [NumPu-1:0]       evt_unsupported_i,
    input  logic [NumPu-1:0]       evt_cancelled_i,
    input  logic [NumPu-1:0][31:0] evt_addr_i,
    input  logic [NumPu-1:0]       idle_i,
    output logic [NumPu-1:0]       clear_o,
    input  logic [NumPu-1:0]       perf_busy_i,
    input  logic [NumPu-1:0][ 1:0] perf_rd_beat_i,
    input  logic [NumPu-1:0]       perf_wr_beat_i,
    input  logic [NumPu-1:0]       perf_step_i,
    input  logic [NumPu-1:0]       perf_ecc_i,

    output logic [NumPu-1:0][    $bits(gn_coll_t)-1:0] work_coll_o,
    output logic [NumPu-1:0][     $bits(gn_vec_t)-1:0] work_vec_o,
    output logic                                       link_cfg_valid_o,
    output logic [NumPu-1:0][$bits(gn_link_cfg_t)-1:0] link_cfg_o,
    input  logic [NumPu-1:0]                           link_ended_i,
    input  logic [NumPu-1:0]                           coll_active_i
);

  localparam gn_cfg_t TbCfg = '{
      num_pu: NumPu,
      array_dim: 32,
      vec_lanes: 16,
      wfifo_bytes: 16384,
      abuf_bytes: 65536,
      accbuf_bytes: 65536,
      max_outstanding: 64,
      burst_bytes: 256,
      mesh_width: (NumPu == 16) ? 4 : 2,
      ring_bytes: 16384,
      num_sem: 32,
      queue_depth: 4,
      max_inflight: 16,
      errlog_depth: 16,
      max_k: 16384
  };

  logic rst_n;

  gn_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ==========================================================================
  // Port structs
  // ==========================================================================

  gn_apb_req_t              apb_req;
  gn_apb_rsp_t              apb_rsp;
  gn_host_req_t             host_req;
  gn_host_rsp_t             host_rsp;
  gn_msi_req_t              msi_req;
  gn_msi_rsp_t              msi_rsp;
  gn_work_t     [NumPu-1:0] work;
  gn_pu_evt_t   [NumPu-1:0] evt;
  gn_pu_perf_t  [NumPu-1:0] perf;
  gn_link_cfg_t [NumPu-1:0] link_cfg;

  always_comb begin
    apb_req           = '0;
    apb_req.psel      = psel_i;
    apb_req.penable   = penable_i;
    apb_req.pwrite    = pwrite_i;
    apb_req.paddr     = paddr_i;
    apb_req.pwdata    = pwdata_i;
    apb_req.pstrb     = pstrb_i;

    host_req          = '0;
    host_req.aw_valid = aw_valid_i;
    host_req.aw.id    = aw_id_i;
    host_req.aw.addr  = aw_addr_i;
    host_req.aw.len   = aw_len_i;
    host_req.aw.size  = aw_size_i;
    host_req.aw.burst = aw_burst_i;
    host_req.w_valid  = w_valid_i;
    host_req.w.data   = w_data_i;
    host_req.w.strb   = w_strb_i;
    host_req.w.last   = w_last_i;
    host_req.b_ready  = b_ready_i;
    host_req.ar_valid = ar_valid_i;
    host_req.ar.id    = ar_id_i;
    host_req.ar.addr  = ar_addr_i;
    host_req.ar.len   = ar_len_i;
    host_req.ar.size  = ar_size_i;
    host_req.ar.burst = ar_burst_i;
    host_req.r_ready  = r_ready_i;

    msi_rsp           = '0;
    msi_rsp.aw_ready  = msi_aw_ready_i;
    msi_rsp.w_ready   = msi_w_ready_i;
    msi_rsp.b_valid   = msi_b_valid_i;
    msi_rsp.b.resp    = msi_b_resp_i;

    for (int pu = 0; pu < NumPu; pu++) begin
      evt[pu]                = '0;
      evt[pu].cmd_id         = evt_id_i[pu][InflightBits-1:0];
      evt[pu].error          = evt_error_i[pu];
      evt[pu].err_code       = gn_err_e'(evt_code_i[pu]);
      evt[pu].unsupported    = evt_unsupported_i[pu];
      evt[pu].cancelled      = evt_cancelled_i[pu];
      evt[pu].err_addr       = evt_addr_i[pu];
      perf[pu]               = '0;
      perf[pu].busy          = perf_busy_i[pu];
      perf[pu].rd_beat       = perf_rd_beat_i[pu];
      perf[pu].wr_bytes      = perf_wr_beat_i[pu] ? 7'd64 : 7'd0;
      perf[pu].step          = perf_step_i[pu];
      perf[pu].ecc_corrected = perf_ecc_i[pu];
    end
  end

  gn_ctl #(
      .Cfg(TbCfg)
  ) u_ctl (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .apb_req_i   (apb_req),
      .apb_rsp_o   (apb_rsp),
      .host_req_i  (host_req),
      .host_rsp_o  (host_rsp),
      .msi_req_o   (msi_req),
      .msi_rsp_i   (msi_rsp),
      .work_valid_o(work_valid_o),
      .work_ready_i(work_ready_i),
      .work_o      (work),
      .cancel_o    (cancel_o),
      .cancel_seq_o(cancel_seq_o),
      .evt_valid_i (evt_valid_i),
      .evt_i       (evt),
      .idle_i      (idle_i),
      .clear_o     (clear_o),
      .perf_i      (perf),
      .therm_cfg_o (),
      .therm_state_i('0),

      .link_cfg_valid_o(link_cfg_valid_o),
      .link_cfg_o      (link_cfg),
      .link_ended_i    (link_ended_i),
      .coll_active_i   (coll_active_i)
  );

  // ==========================================================================
  // Flat outputs
  // ==========================================================================

  always_comb begin
    prdata_o       = apb_rsp.prdata;
    pready_o       = apb_rsp.pready;
    pslverr_o      = apb_rsp.pslverr;

    aw_ready_o     = host_rsp.aw_ready;
    w_ready_o      = host_rsp.w_ready;
    b_valid_o      = host_rsp.b_valid;
    b_id_o         = host_rsp.b.id;
    b_resp_o       = host_rsp.b.resp;
    ar_ready_o     = host_rsp.ar_ready;
    r_valid_o      = host_rsp.r_valid;
    r_id_o         = host_rsp.r.id;
    r_data_o       = host_rsp.r.data;
    r_resp_o       = host_rsp.r.resp;
    r_last_o       = host_rsp.r.last;

    msi_aw_valid_o = msi_req.aw_valid;
    msi_aw_addr_o  = msi_req.aw.addr;
    msi_aw_size_o  = msi_req.aw.size;
    msi_w_valid_o  = msi_req.w_valid;
    msi_w_data_o   = msi_req.w.data;
    msi_b_ready_o  = msi_req.b_ready;

    for (int pu = 0; pu < NumPu; pu++) begin
      work_id_o[pu]     = 8'(work[pu].cmd_id);
      work_opcode_o[pu] = work[pu].opcode;
      work_seq_o[pu]    = work[pu].seq;
      work_n_o[pu]      = work[pu].gemm.n;
      work_k_o[pu]      = 32'(work[pu].gemm.k);
      work_y_addr_o[pu] = work[pu].gemm.y_addr;
      work_coll_o[pu]   = work[pu].coll;
      work_vec_o[pu]    = work[pu].vec;
      link_cfg_o[pu]    = link_cfg[pu];
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{msi_req.aw, msi_req.w, work};

endmodule
