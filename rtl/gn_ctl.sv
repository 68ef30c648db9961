// ============================================================================
// gn_ctl.sv : block control, ring, registers and distribution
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

    output logic  [NumPu-1:0]       work_valid_o,
    input  logic  [NumPu-1:0]       work_ready_i,
    output work_t [NumPu-1:0]       work_o,
    output logic  [NumPu-1:0]       cancel_o,
    output logic  [NumPu-1:0][31:0] cancel_seq_o,
    input  logic  [NumPu-1:0]       evt_valid_i,
    input  evt_t  [NumPu-1:0]       evt_i,
    input  logic  [NumPu-1:0]       idle_i,
    output logic  [NumPu-1:0]       clear_o,
    input  perf_t [NumPu-1:0]       perf_i,
    output gn_therm_cfg_t           therm_cfg_o,
    input  gn_therm_state_t [NumPu-1:0] therm_state_i,

    output logic                     link_cfg_valid_o,
    output gn_link_cfg_t [NumPu-1:0] link_cfg_o,
    input  logic         [NumPu-1:0] link_ended_i,
    input  logic         [NumPu-1:0] coll_active_i
);

  localparam int unsigned OffsetBits = $clog2(Cfg.ring_bytes);
  localparam int unsigned RowBits = $clog2(Cfg.ring_bytes / (HostDataBits / 8));
  localparam int unsigned PerfCounters = 2 + 8 * NumPu + PerfBlockCount;
  localparam int unsigned SemBits = $clog2(Cfg.num_sem);
  localparam int unsigned ErrBits = $clog2(Cfg.errlog_depth + 1);
  localparam int unsigned Causes = 5;
  localparam int unsigned RingLaneBits = $clog2(HostDataBits / 64 + 1);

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
  // Registers
  // ==========================================================================

  apb_rsp_t                            apb_rsp;
  logic                                enable;
  logic                                halt;
  logic                                eng_reset;
  logic                                clear_error;
  logic        [           31:0]       cmd_base;
  logic        [           31:0]       cmd_size;
  logic        [           31:0]       cmd_tail;
  logic        [           31:0]       cpl_base;
  logic        [           31:0]       cpl_size;
  logic        [           31:0]       cpl_head;
  logic        [           63:0]       msi_addr;
  logic        [           31:0]       msi_data;
  logic        [     Causes-1:0]       irq_mask;
  logic        [           31:0]       coal_count;
  logic        [           31:0]       coal_timer;
  logic        [           31:0]       watchdog;
  logic                                irq_clear;
  logic        [     Causes-1:0]       irq_clear_bits;
  logic                                err_pop;
  logic                                sem_write;
  logic        [    SemBits-1:0]       sem_idx;
  logic        [           31:0]       sem_bits;
  logic        [           31:0]       sem_keep;
  logic        [           31:0]       sem_value;

  logic                                busy;
  logic                                err_halt;
  logic                                eng_active;
  logic                                idle;
  logic        [            7:0]       inflight;
  logic        [            7:0]       cmd_head;
  logic        [            9:0]       cpl_tail;
  logic        [     Causes-1:0]       irq_status;
  logic        [    ErrBits-1:0]       err_count;
  logic        [           31:0]       err_overflow;
  gn_err_rec_t                         err_oldest;
  logic        [           31:0]       ecc_corrected;
  logic        [Cfg.num_sem-1:0][31:0] sem;
  logic        [PerfCounters-1:0][63:0] perf_count;
  gn_therm_state_t [NumPu-1:0]         therm_state_q;
  logic                                thermal_change;

  // The tile outputs cross the die, so they are registered on arrival.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      therm_state_q <= '0;
    end else begin
      therm_state_q <= therm_state_i;
    end
  end

  always_comb begin
    thermal_change = 1'b0;
    for (int pu = 0; pu < NumPu; pu++) begin
      thermal_change |= therm_state_q[pu].change;
    end
  end

  gn_regs #(
      .Cfg  (Cfg),
      .req_t(apb_req_t),
      .rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp),
      .enable_o        (enable),
      .halt_o          (halt),
      .eng_reset_o     (eng_reset),
      .clear_error_o   (clear_error),
      .cmd_base_o      (cmd_base),
      .cmd_size_o      (cmd_size),
      .cmd_tail_o      (cmd_tail),
      .cpl_base_o      (cpl_base),
      .cpl_size_o      (cpl_size),
      .cpl_head_o      (cpl_head),
      .msi_addr_o      (msi_addr),
      .msi_data_o      (msi_data),
      .irq_mask_o      (irq_mask),
      .coal_count_o    (coal_count),
      .coal_timer_o    (coal_timer),
      .watchdog_o      (watchdog),
      .irq_clear_o     (irq_clear),
      .irq_clear_bits_o(irq_clear_bits),
      .err_pop_o       (err_pop),
      .sem_write_o     (sem_write),
      .sem_idx_o       (sem_idx),
      .sem_value_o     (sem_bits),
      .sem_keep_o      (sem_keep),
      .busy_i          (busy),
      .err_halt_i      (err_halt),
      .eng_active_i    (eng_active),
      .idle_i          (idle),
      .inflight_i      (inflight),
      .cmd_head_i      (cmd_head),
      .cpl_tail_i      (cpl_tail),
      .irq_status_i    (irq_status),
      .err_count_i     (err_count),
      .err_overflow_i  (err_overflow),
      .err_oldest_i    (err_oldest),
      .ecc_corrected_i (ecc_corrected),
      .sem_i           (sem),
      .perf_count_i    (perf_count),
      .therm_cfg_o     (therm_cfg_o),
      .therm_state_i   (therm_state_q)
  );

  // bytes of a host semaphore write that PSTRB leaves out keep their value
  assign sem_value = sem_bits | (sem[sem_idx] & sem_keep);

  // ==========================================================================
  // Ring memory
  // ==========================================================================

  host_rsp_t                     host_rsp;
  logic                          fetch_valid;
  logic                          fetch_ready;
  logic      [      RowBits-1:0] fetch_row;
  logic                          fetch_rsp_valid;
  logic      [ HostDataBits-1:0] fetch_rsp_data;
  logic                          fetch_rsp_double;
  logic                          cpl_valid;
  logic                          cpl_ready;
  logic      [   OffsetBits-1:0] cpl_addr;
  logic      [CplRecBytes*8-1:0] cpl_data;
  logic      [ RingLaneBits-1:0] ring_corrected;

  gn_ring #(
      .Cfg  (Cfg),
      .req_t(host_req_t),
      .rsp_t(host_rsp_t)
  ) u_ring (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .host_req_i        (host_req_i),
      .host_rsp_o        (host_rsp),
      .fetch_valid_i     (fetch_valid),
      .fetch_ready_o     (fetch_ready),
      .fetch_row_i       (fetch_row),
      .fetch_rsp_valid_o (fetch_rsp_valid),
      .fetch_rsp_data_o  (fetch_rsp_data),
      .fetch_rsp_double_o(fetch_rsp_double),
      .cpl_valid_i       (cpl_valid),
      .cpl_ready_o       (cpl_ready),
      .cpl_addr_i        (cpl_addr),
      .cpl_data_i        (cpl_data),
      .ecc_corrected_o   (ring_corrected)
  );

  // ==========================================================================
  // Command processor
  // ==========================================================================

  logic                               disp_valid;
  logic                               disp_ready;
  work_t                              disp_work;
  logic          [         MaxPu-1:0] disp_pus;
  gn_coll_plan_t                      disp_plan;
  logic                               commit;
  logic          [     EntryBits-1:0] commit_id;
  logic          [LinkCommitBits-1:0] commit_num;
  logic                               cancel;
  logic          [              31:0] cancel_seq;
  logic                               drop_valid;
  logic          [     EntryBits-1:0] drop_id;
  logic          [         MaxPu-1:0] drop_mask;
  gn_cmd_evt_t   [       Entries-1:0] evt;
  logic                               dist_idle;
  logic                               pu_clear;
  logic                               retire;
  gn_status_e                  retire_status;
  logic                               retire_irq;
  logic                               error;
  gn_err_rec_t                        error_rec;
  logic                               cpl_full;
  logic                               cmd_idle;

  gn_cmd #(
      .Cfg   (Cfg),
      .work_t(work_t)
  ) u_cmd (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .enable_i          (enable),
      .halt_i            (halt),
      .eng_reset_i       (eng_reset),
      .clear_error_i     (clear_error),
      .cmd_base_i        (cmd_base[OffsetBits-1:0]),
      .cmd_size_i        (cmd_size[7:0]),
      .cmd_tail_i        (cmd_tail[7:0]),
      .cpl_base_i        (cpl_base[OffsetBits-1:0]),
      .cpl_size_i        (cpl_size[9:0]),
      .cpl_head_i        (cpl_head[9:0]),
      .watchdog_i        (watchdog),
      .sem_write_i       (sem_write),
      .sem_idx_i         (sem_idx),
      .sem_value_i       (sem_value),
      .sem_o             (sem),
      .busy_o            (busy),
      .err_halt_o        (err_halt),
      .eng_reset_o       (eng_active),
      .idle_o            (cmd_idle),
      .inflight_o        (inflight),
      .cmd_head_o        (cmd_head),
      .cpl_tail_o        (cpl_tail),
      .fetch_valid_o     (fetch_valid),
      .fetch_ready_i     (fetch_ready),
      .fetch_row_o       (fetch_row),
      .fetch_rsp_valid_i (fetch_rsp_valid),
      .fetch_rsp_data_i  (fetch_rsp_data),
      .fetch_rsp_double_i(fetch_rsp_double),
      .cpl_valid_o       (cpl_valid),
      .cpl_ready_i       (cpl_ready),
      .cpl_addr_o        (cpl_addr),
      .cpl_data_o        (cpl_data),
      .disp_valid_o      (disp_valid),
      .disp_ready_i      (disp_ready),
      .disp_work_o       (disp_work),
      .disp_pus_o        (disp_pus),
      .disp_plan_o       (disp_plan),
      .commit_i          (commit),
      .commit_id_i       (commit_id),
      .commit_num_i      (commit_num),
      .coll_active_i     (coll_active_i),
      .link_ended_i      (link_ended_i),
      .cancel_o          (cancel),
      .cancel_seq_o      (cancel_seq),
      .drop_valid_i      (drop_valid),
      .drop_id_i         (drop_id),
      .drop_mask_i       (drop_mask),
      .evt_i             (evt),
      .dist_idle_i       (dist_idle),
      .pu_idle_i         (idle_i),
      .pu_clear_o        (pu_clear),
      .retire_status_o   (retire_status),
      .retire_irq_o      (retire_irq),
      .error_o           (error),
      .error_rec_o       (error_rec),
      .cpl_full_o        (cpl_full)
  );

  // ==========================================================================
  // Distributor
  // ==========================================================================

  logic [31:0] pu_cancel_seq;

  gn_dist #(
      .Cfg   (Cfg),
      .work_t(work_t),
      .evt_t (evt_t)
  ) u_dist (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .disp_valid_i    (disp_valid),
      .disp_ready_o    (disp_ready),
      .disp_work_i     (disp_work),
      .disp_pus_i      (disp_pus),
      .disp_plan_i     (disp_plan),
      .clear_i         (pu_clear),
      .cancel_i        (cancel),
      .cancel_seq_i    (cancel_seq),
      .drop_valid_o    (drop_valid),
      .drop_id_o       (drop_id),
      .drop_mask_o     (drop_mask),
      .work_valid_o    (work_valid_o),
      .work_ready_i    (work_ready_i),
      .work_o          (work_o),
      .cancel_o        (cancel_o),
      .cancel_seq_o    (pu_cancel_seq),
      .link_cfg_valid_o(link_cfg_valid_o),
      .link_cfg_o      (link_cfg_o),
      .link_ended_i    (link_ended_i),
      .commit_o        (commit),
      .commit_id_o     (commit_id),
      .commit_num_o    (commit_num),
      .evt_valid_i     (evt_valid_i),
      .evt_i           (evt_i),
      .evt_o           (evt),
      .idle_o          (dist_idle)
  );

  // A command retires when the ring takes its record, and the block is idle
  // once the ring holds no command either.
  assign retire = cpl_valid && cpl_ready;
  assign idle = cmd_idle && (cmd_head == cmd_tail[7:0]);

  assign cancel_seq_o = {NumPu{pu_cancel_seq}};
  assign clear_o = {NumPu{pu_clear}};

  // ==========================================================================
  // Error log, interrupts and counters
  // ==========================================================================

  gn_errlog #(
      .Cfg  (Cfg),
      .rec_t(gn_err_rec_t)
  ) u_errlog (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .push_i    (error),
      .rec_i     (error_rec),
      .pop_i     (err_pop),
      .oldest_o  (err_oldest),
      .count_o   (err_count),
      .overflow_o(err_overflow)
  );

  msi_req_t msi_req;

  gn_irq #(
      .req_t(msi_req_t),
      .rsp_t(msi_rsp_t)
  ) u_irq (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .completion_i    (retire),
      .completion_irq_i(retire_irq),
      .error_i         (error),
      .thermal_i       (thermal_change),
      .cpl_full_i      (cpl_full),
      .coal_count_i    (coal_count),
      .coal_timer_i    (coal_timer),
      .mask_i          (irq_mask),
      .msi_addr_i      (msi_addr),
      .msi_data_i      (msi_data),
      .clear_i         (irq_clear),
      .clear_bits_i    (irq_clear_bits),
      .coal_clear_i    (pu_clear),
      .status_o        (irq_status),
      .msi_req_o       (msi_req),
      .msi_rsp_i       (msi_rsp_i)
  );

  gn_perf #(
      .Cfg   (Cfg),
      .perf_t(perf_t)
  ) u_perf (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .retire_i        (retire),
      .retire_status_i (retire_status),
      .busy_i          (busy),
      .pu_i            (perf_i),
      .ring_corrected_i(ring_corrected),
      .count_o         (perf_count),
      .ecc_corrected_o (ecc_corrected)
  );

  logic unused_bits;
  assign unused_bits = ^{cmd_base[31:OffsetBits], cmd_size[31:8], cmd_tail[31:8],
                         cpl_base[31:OffsetBits], cpl_size[31:10], cpl_head[31:10]};

  // ==========================================================================
  // Ports held quiet in reset
  // ==========================================================================

  // Ready outputs are decoded from state that sits at its idle value during
  // reset, so they are gated with the staged reset.
  always_comb begin
    apb_rsp_o = apb_rsp;
    apb_rsp_o.pready = apb_rsp.pready && rst_n;
    host_rsp_o = host_rsp;
    host_rsp_o.aw_ready = host_rsp.aw_ready && rst_n;
    host_rsp_o.w_ready = host_rsp.w_ready && rst_n;
    host_rsp_o.ar_ready = host_rsp.ar_ready && rst_n;
    msi_req_o = msi_req;
    msi_req_o.b_ready = msi_req.b_ready && rst_n;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [NumPu-1:0]       stalled_q;
  logic [NumPu-1:0][31:0] stalled_seq_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q     <= '0;
      stalled_seq_q <= '0;
    end else begin
      stalled_q <= work_valid_o & ~work_ready_i;
      for (int pu = 0; pu < NumPu; pu++) begin
        if (work_valid_o[pu] && !work_ready_i[pu]) stalled_seq_q[pu] <= work_o[pu].seq;
      end
    end
  end

  // a waiting push is withdrawn only by a cancel on its port that covers it
  for (genvar pu = 0; pu < NumPu; pu++) begin : gen_work_checks
    a_work_held :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        stalled_q[pu] |-> work_valid_o[pu] ||
        (cancel_o[pu] && signed'(stalled_seq_q[pu] - cancel_seq_o[pu]) >= 0));
  end

  a_clear_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_n) clear_o != '0 |-> &idle_i);
`endif

endmodule
