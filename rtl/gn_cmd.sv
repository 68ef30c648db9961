// ============================================================================
// gn_cmd.sv : command processor with in-flight table
// ============================================================================

module gn_cmd
  import gn_pkg::*;
  import gn_cmd_pkg::*;
#(
    parameter gn_cfg_t Cfg    = GnCfgFull,
    parameter type     work_t = gn_work_t,

    localparam int unsigned NumPu      = Cfg.num_pu,
    localparam int unsigned RowBytes   = HostDataBits / 8,
    localparam int unsigned RowBits    = $clog2(Cfg.ring_bytes / RowBytes),
    localparam int unsigned OffsetBits = $clog2(Cfg.ring_bytes),
    localparam int unsigned SemBits    = $clog2(Cfg.num_sem)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  enable_i,
    input logic                  halt_i,
    input logic                  eng_reset_i,
    input logic                  clear_error_i,
    input logic [OffsetBits-1:0] cmd_base_i,
    input logic [           7:0] cmd_size_i,
    input logic [           7:0] cmd_tail_i,
    input logic [OffsetBits-1:0] cpl_base_i,
    input logic [           9:0] cpl_size_i,
    input logic [           9:0] cpl_head_i,
    input logic [          31:0] watchdog_i,

    input  logic                         sem_write_i,
    input  logic [    SemBits-1:0]       sem_idx_i,
    input  logic [           31:0]       sem_value_i,
    output logic [Cfg.num_sem-1:0][31:0] sem_o,

    output logic       busy_o,
    output logic       err_halt_o,
    output logic       eng_reset_o,
    output logic       idle_o,
    output logic [7:0] inflight_o,
    output logic [7:0] cmd_head_o,
    output logic [9:0] cpl_tail_o,

    output logic                    fetch_valid_o,
    input  logic                    fetch_ready_i,
    output logic [     RowBits-1:0] fetch_row_o,
    input  logic                    fetch_rsp_valid_i,
    input  logic [HostDataBits-1:0] fetch_rsp_data_i,
    input  logic                    fetch_rsp_double_i,

    output logic                     cpl_valid_o,
    input  logic                     cpl_ready_i,
    output logic [   OffsetBits-1:0] cpl_addr_o,
    output logic [CplRecBytes*8-1:0] cpl_data_o,

    output logic                               disp_valid_o,
    input  logic                               disp_ready_i,
    output work_t                              disp_work_o,
    output logic          [         MaxPu-1:0] disp_pus_o,
    output gn_coll_plan_t                      disp_plan_o,
    input  logic                               commit_i,
    input  logic          [     EntryBits-1:0] commit_id_i,
    input  logic          [LinkCommitBits-1:0] commit_num_i,
    input  logic          [         NumPu-1:0] coll_active_i,
    input  logic          [         NumPu-1:0] link_ended_i,
    output logic                               cancel_o,
    output logic          [              31:0] cancel_seq_o,
    input  logic                               drop_valid_i,
    input  logic          [     EntryBits-1:0] drop_id_i,
    input  logic          [         MaxPu-1:0] drop_mask_i,
    input  gn_cmd_evt_t   [       Entries-1:0] evt_i,
    input  logic                               dist_idle_i,
    input  logic          [         NumPu-1:0] pu_idle_i,
    output logic                               pu_clear_o,

    output gn_status_e  retire_status_o,
    output logic        retire_irq_o,
    output logic        error_o,
    output gn_err_rec_t error_rec_o,
    output logic        cpl_full_o
);

  localparam logic [EntryBits:0] TableFull = (EntryBits + 1)'(Entries);
  localparam logic [MaxPu-1:0] ValidPus = MaxPu'((33'd1 << NumPu) - 1);

  // ==========================================================================
  // State
  // ==========================================================================

  gn_cmd_entry_t [  Entries-1:0] entries_q;
  logic          [EntryBits-1:0] head_id_q;
  logic          [EntryBits-1:0] tail_id_q;
  logic          [  EntryBits:0] count_q;
  logic          [         31:0] seq_q;
  logic                          err_halt_q;
  logic                          abort_rest_q;
  logic                          cancel_q;
  logic                          error_q;
  gn_err_rec_t                   error_rec_q;
  logic                          log_wait_q;
  logic          [EntryBits-1:0] log_id_q;
  gn_eng_state_e                 eng_q;
  logic                          signal_q;
  logic          [  SemBits-1:0] signal_idx_q;
  logic          [         31:0] signal_amount_q;

  // ==========================================================================
  // Fetch and decode
  // ==========================================================================

  logic                          fetch_allow;
  logic                          cmd_valid;
  logic                          cmd_ready;
  gn_cmd_dec_t                   cmd;
  logic                          fetch_busy;
  logic                          head_load;

  assign fetch_allow = enable_i && !halt_i && !err_halt_q && !abort_rest_q && (eng_q == EngIdle) &&
      (count_q < TableFull);

  gn_cmd_fetch #(
      .Cfg(Cfg)
  ) u_fetch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .allow_i           (fetch_allow),
      .cmd_base_i        (cmd_base_i),
      .cmd_size_i        (cmd_size_i),
      .cmd_tail_i        (cmd_tail_i),
      .head_load_i       (head_load),
      .head_o            (cmd_head_o),
      .fetch_valid_o     (fetch_valid_o),
      .fetch_ready_i     (fetch_ready_i),
      .fetch_row_o       (fetch_row_o),
      .fetch_rsp_valid_i (fetch_rsp_valid_i),
      .fetch_rsp_data_i  (fetch_rsp_data_i),
      .fetch_rsp_double_i(fetch_rsp_double_i),
      .cmd_valid_o       (cmd_valid),
      .cmd_ready_i       (cmd_ready),
      .cmd_o             (cmd),
      .discard_i         (eng_q != EngIdle),
      .busy_o            (fetch_busy)
  );

  // ==========================================================================
  // Semaphores
  // ==========================================================================

  logic               sem_add;
  logic [SemBits-1:0] sem_add_idx;
  logic [       31:0] sem_add_amount;
  logic               sem_clear;

  gn_cmd_sem #(
      .Cfg(Cfg)
  ) u_sem (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (sem_clear),
      .host_write_i(sem_write_i),
      .host_idx_i  (sem_idx_i),
      .host_value_i(sem_value_i),
      .add_i       (sem_add),
      .add_idx_i   (sem_add_idx),
      .add_amount_i(sem_add_amount),
      .value_o     (sem_o)
  );

  // ==========================================================================
  // Failure detection
  // ==========================================================================

  logic [  Entries-1:0] fail_detect;
  logic [  Entries-1:0] wd_expire;
  logic [  Entries-1:0] late_detect;
  logic [  Entries-1:0] fail_pending;
  logic [  Entries-1:0] cancel_on_live;
  logic                 abort_now;
  logic [EntryBits-1:0] abort_id;
  logic [  Entries-1:0] younger;
  logic [    MaxPu-1:0] busy_pus;
  logic                 failed_open;

  function automatic logic live_status(input gn_status_e status);
    return status == StatusOk || status == StatusUnsupported;
  endfunction

  // A failure is first taken into its entry and aborts one cycle later, so
  // the watchdog compares and the event decode stay off the abort path.
  // A command that has failed on a PU report still gets its watchdog, which
  // cancels the items that have not finished. It goes through the abort
  // again as a late failure that pushes no second record.
  always_comb begin
    busy_pus = '0;
    failed_open = 1'b0;
    for (int entry = 0; entry < Entries; entry++) begin
      wd_expire[entry] = entries_q[entry].valid && entries_q[entry].running &&
          !entries_q[entry].wd_fired && (entries_q[entry].pending != '0) && (watchdog_i != '0) &&
          (entries_q[entry].watchdog >= watchdog_i);
      late_detect[entry] = entries_q[entry].valid &&
          (entries_q[entry].status == StatusFailed) && !entries_q[entry].fail &&
          (eng_q == EngIdle) && wd_expire[entry];
      fail_detect[entry] = entries_q[entry].valid && live_status(entries_q[entry].status) &&
          !entries_q[entry].fail && (eng_q == EngIdle) &&
          ((evt_i[entry].errors != '0) || wd_expire[entry]);
      fail_pending[entry] = entries_q[entry].fail;
      cancel_on_live[entry] = entries_q[entry].valid && evt_i[entry].cancelled &&
          live_status(entries_q[entry].status) && (eng_q == EngIdle);
      // a barrier waits for whole commands, not only their items on its PUs
      if (entries_q[entry].valid && entries_q[entry].pending != '0) begin
        busy_pus |= entries_q[entry].pus;
      end
      // a failed command whose items still run can expire later
      if (entries_q[entry].valid && entries_q[entry].status == StatusFailed &&
          entries_q[entry].pending != '0) begin
        failed_open = 1'b1;
      end
    end
  end

  // oldest failing entry, counted from the retire head
  always_comb begin
    abort_now = (fail_pending != '0) && (eng_q == EngIdle);
    abort_id  = head_id_q;
    for (int age = Entries - 1; age >= 0; age--) begin
      if (fail_pending[head_id_q+EntryBits'(age)]) begin
        abort_id = head_id_q + EntryBits'(age);
      end
    end
    for (int entry = 0; entry < Entries; entry++) begin
      younger[entry] = entries_q[entry].valid &&
          (EntryBits'(entry) - head_id_q > abort_id - head_id_q);
    end
  end

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  logic       wait_ok;
  logic       barrier_ok;
  logic       allocate;
  logic       dispatch_work;
  logic       illegal_now;
  logic       sem_add_dispatch;
  gn_status_e alloc_status;
  logic       alloc_running;

  assign wait_ok = !cmd.wait_en || (sem_o[cmd.wait_idx] >= cmd.wait_value);
  assign barrier_ok = (busy_pus & cmd.pu_set) == '0;

  always_comb begin
    allocate = 1'b0;
    dispatch_work = 1'b0;
    illegal_now = 1'b0;
    sem_add_dispatch = 1'b0;
    alloc_status = StatusOk;
    alloc_running = 1'b0;
    if (cmd_valid && eng_q == EngIdle && !abort_now) begin
      if (abort_rest_q) begin
        allocate = 1'b1;
        alloc_status = StatusAborted;
      end else if (failed_open) begin
        // Commands fetched after CLEAR_ERROR wait until the failed command
        // has no item left, so that its watchdog cannot cancel them.
        allocate = 1'b0;
      end else if (cmd.kind == KindIllegal) begin
        allocate = 1'b1;
        illegal_now = 1'b1;
        alloc_status = StatusFailed;
      end else if (wait_ok) begin
        case (cmd.kind)
          KindWork: begin
            allocate = disp_ready_i;
            dispatch_work = 1'b1;
            alloc_running = 1'b1;
          end
          KindColl: begin
            allocate = disp_ready_i;
            dispatch_work = 1'b1;
          end
          KindBarrier: allocate = barrier_ok;
          KindSemAdd: begin
            allocate = barrier_ok && !signal_q;
            sem_add_dispatch = allocate;
          end
          KindSemWait: allocate = (sem_o[cmd.sem_idx] >= cmd.sem_value);
          KindUnsupported: begin
            allocate = 1'b1;
            alloc_status = StatusUnsupported;
          end
          default: allocate = 1'b1;
        endcase
      end
    end
  end

  // The offer does not wait for the ready, which the distributor decodes
  // from its hold register alone.
  assign cmd_ready = allocate;
  assign disp_valid_o = dispatch_work;
  assign disp_pus_o = cmd.pu_set;

  always_comb begin
    disp_work_o          = '0;
    disp_work_o.cmd_id   = tail_id_q;
    disp_work_o.seq      = seq_q;
    disp_work_o.opcode   = cmd.opcode;
    disp_work_o.dataflow = cmd.dataflow;
    disp_work_o.gemm     = cmd.gemm;
    disp_work_o.coll     = cmd.coll;
    disp_work_o.vec      = cmd.vec;
  end

  assign disp_plan_o = cmd.plan;

  assign sem_add = signal_q || sem_add_dispatch;
  assign sem_add_idx = signal_q ? signal_idx_q : cmd.sem_idx;
  assign sem_add_amount = signal_q ? signal_amount_q : cmd.sem_value;

  // ==========================================================================
  // Retire
  // ==========================================================================

  logic          head_done;
  gn_cmd_entry_t head_entry;
  logic          retire;
  logic          retire_busy;

  assign head_entry = entries_q[head_id_q];
  assign head_done  = head_entry.valid && (head_entry.pending == '0) && !head_entry.fail;

  gn_cmd_retire #(
      .Cfg(Cfg)
  ) u_retire (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .head_valid_i(head_done),
      .head_i      (head_entry),
      .hold_i      (eng_q != EngIdle),
      .cpl_base_i  (cpl_base_i),
      .cpl_size_i  (cpl_size_i),
      .cpl_head_i  (cpl_head_i),
      .cpl_valid_o (cpl_valid_o),
      .cpl_ready_i (cpl_ready_i),
      .cpl_addr_o  (cpl_addr_o),
      .cpl_data_o  (cpl_data_o),
      .retire_o    (retire),
      .cpl_tail_o  (cpl_tail_o),
      .full_o      (cpl_full_o),
      .busy_o      (retire_busy)
  );

  // The completion pulse is the handshake of the record port, so gn_ctl forms
  // it from cpl_valid_o and cpl_ready_i. These fields hold while the record waits.
  assign retire_irq_o = head_entry.irq;
  assign retire_status_o = head_entry.status;

  // ==========================================================================
  // Collective progress
  // ==========================================================================

  logic      [Entries-1:0][MaxPu-1:0] reached_next;
  logic      [Entries-1:0]            all_reached;
  logic      [Entries-1:0]            merge_take;
  logic      [Entries-1:0][      1:0] merge_rank;
  gn_err_e   [Entries-1:0]            merge_code;
  gn_laddr_t [Entries-1:0]            merge_addr;
  logic      [Entries-1:0][      7:0] merge_pu;

  gn_cmd_coll #(
      .Cfg(Cfg)
  ) u_coll (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (eng_q == EngClear),
      .entries_i      (entries_q),
      .evt_i          (evt_i),
      .coll_active_i  (coll_active_i),
      .watchdog_fire_i((fail_detect | late_detect) & wd_expire),
      .reached_o      (reached_next),
      .started_o      (all_reached),
      .merge_take_o   (merge_take),
      .merge_rank_o   (merge_rank),
      .merge_code_o   (merge_code),
      .merge_addr_o   (merge_addr),
      .merge_pu_o     (merge_pu)
  );

  // ==========================================================================
  // In-flight table
  // ==========================================================================

  logic table_clear;

  assign table_clear = (eng_q == EngClear);
  assign head_load   = table_clear;
  assign sem_clear   = table_clear;
  assign pu_clear_o  = table_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
      head_id_q <= '0;
      tail_id_q <= '0;
      count_q   <= '0;
      seq_q     <= '0;
    end else if (table_clear) begin
      entries_q <= '0;
      head_id_q <= '0;
      tail_id_q <= '0;
      count_q   <= '0;
      seq_q     <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (entries_q[entry].valid) begin
          // events and dropped pushes
          entries_q[entry].pending <= entries_q[entry].pending & ~evt_i[entry].hits &
              ~((drop_valid_i && drop_id_i == EntryBits'(entry)) ? drop_mask_i : '0);
          entries_q[entry].err_pu_mask <= entries_q[entry].err_pu_mask | evt_i[entry].errors;
          entries_q[entry].poison_pu_mask <= entries_q[entry].poison_pu_mask | evt_i[entry].poisons;
          if (evt_i[entry].unsupported && entries_q[entry].status == StatusOk) begin
            entries_q[entry].status <= StatusUnsupported;
          end

          // Work of a live command was cancelled by a PU, so it must not
          // retire OK. Only a PU fault gets here.
          if (cancel_on_live[entry]) begin
            entries_q[entry].status <= StatusAborted;
          end

          // counters
          if (entries_q[entry].cycles != '1) begin
            entries_q[entry].cycles <= entries_q[entry].cycles + 32'd1;
          end
          if (entries_q[entry].running && entries_q[entry].pending != '0 &&
              entries_q[entry].watchdog != '1) begin
            entries_q[entry].watchdog <= entries_q[entry].watchdog + 32'd1;
          end

          // collective start of the watchdog
          if (entries_q[entry].coll) begin
            entries_q[entry].reached <= reached_next[entry];
            if (all_reached[entry]) entries_q[entry].running <= 1'b1;
          end
          if (commit_i && commit_id_i == EntryBits'(entry)) begin
            entries_q[entry].committed <= 1'b1;
            entries_q[entry].commit    <= commit_num_i;
          end

          // The error fields come from the best report, by rank and then PU,
          // and are fixed only when every item is in.
          if (entries_q[entry].status != StatusAborted && merge_take[entry]) begin
            entries_q[entry].err_rank <= merge_rank[entry];
            entries_q[entry].err_code <= merge_code[entry];
            entries_q[entry].err_addr <= merge_addr[entry];
            entries_q[entry].fail_pu  <= merge_pu[entry];
          end
          if (late_detect[entry]) begin
            entries_q[entry].fail     <= 1'b1;
            entries_q[entry].late     <= 1'b1;
            entries_q[entry].wd_fired <= 1'b1;
          end

          // first failure
          if (fail_detect[entry]) begin
            entries_q[entry].fail     <= 1'b1;
            entries_q[entry].wd_fired <= wd_expire[entry];
          end

          // abort
          if (abort_now && EntryBits'(entry) == abort_id) begin
            entries_q[entry].status <= StatusFailed;
            entries_q[entry].fail   <= 1'b0;
          end else if (abort_now && younger[entry] && entries_q[entry].status != StatusFailed) begin
            entries_q[entry].status   <= StatusAborted;
            entries_q[entry].fail     <= 1'b0;
            entries_q[entry].err_code <= ErrNone;
            entries_q[entry].err_addr <= '0;
          end
        end
      end

      if (retire) begin
        entries_q[head_id_q].valid <= 1'b0;
        head_id_q <= head_id_q + 1'b1;
      end

      if (allocate) begin
        entries_q[tail_id_q] <= '{
            valid: 1'b1,
            running: alloc_running,
            pus: dispatch_work ? cmd.pu_set : '0,
            pending: dispatch_work ? cmd.pu_set : '0,
            opcode: cmd.opcode,
            irq: cmd.irq,
            tag: cmd.tag,
            seq: seq_q,
            signal_en: cmd.signal_en,
            signal_idx: cmd.signal_idx,
            signal_amount: cmd.signal_amount,
            status: alloc_status,
            err_code: illegal_now ? cmd.err_code : ErrNone,
            err_pu_mask: '0,
            poison_pu_mask: '0,
            err_addr: '0,
            fail: 1'b0,
            fail_pu: PuNone,
            cycles: 32'd0,
            watchdog: 32'd0,
            coll: cmd.kind == KindColl,
            gather: cmd.kind == KindColl && cmd.opcode == OpGemm && cmd.gemm.gather,
            members: cmd.plan.members,
            committed: 1'b0,
            commit: '0,
            reached: '0,
            err_rank: RankNone,
            wd_fired: 1'b0,
            late: 1'b0
        };
        tail_id_q <= tail_id_q + 1'b1;
        seq_q <= seq_q + 32'd1;
      end

      count_q <= count_q + (EntryBits + 1)'(allocate) - (EntryBits + 1)'(retire);
    end
  end

  // ==========================================================================
  // Error halt, cancel and error record
  // ==========================================================================

  logic        log_new;
  logic        log_push;
  logic [ 7:0] log_pu;
  logic        cancel_self;
  logic        cancel_next;
  logic [31:0] cancel_seq_next;
  logic        log_retire;

  assign log_retire = retire && (head_id_q == log_id_q);

  // a watchdog expiry also cancels the items of its own command
  assign cancel_self = entries_q[abort_id].wd_fired;

  // A PU error leaves the other items of the failed command running, so
  // its cancel starts at the next command. The watchdog also stops the
  // items of the command that ran out of time, failed or not. The
  // distributor registers the cancel on its way to the PUs.
  assign cancel_next = abort_now || (eng_q == EngCancel);
  assign cancel_seq_next = abort_now ? entries_q[abort_id].seq + 32'(!cancel_self) :
      ((count_q != '0) ? entries_q[head_id_q].seq : seq_q);

  // The record waits for every item of its command, because its fields are
  // merged from every PU's report, and for a collective until it retires. A
  // newer failure or an engine reset pushes a waiting record at once, so the
  // log keeps the order of the failures.
  assign log_new = (abort_now && !entries_q[abort_id].late) || illegal_now;
  assign log_push = log_wait_q && (log_new || (entries_q[log_id_q].coll ? log_retire :
      (entries_q[log_id_q].pending == '0)) || (eng_q != EngIdle));
  assign log_pu = entries_q[log_id_q].fail_pu;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_halt_q      <= 1'b0;
      abort_rest_q    <= 1'b0;
      cancel_q        <= 1'b0;
      error_q         <= 1'b0;
      error_rec_q     <= '0;
      log_wait_q      <= 1'b0;
      log_id_q        <= '0;
      signal_q        <= 1'b0;
      signal_idx_q    <= '0;
      signal_amount_q <= '0;
    end else begin
      cancel_q <= cancel_next;
      error_q  <= log_push;
      signal_q <= 1'b0;

      if (clear_error_i) begin
        err_halt_q <= 1'b0;
      end
      if (abort_rest_q && !fetch_busy && !abort_now && !illegal_now) begin
        abort_rest_q <= 1'b0;
      end

      // halt
      if (abort_now) begin
        if (!entries_q[abort_id].late) begin
          err_halt_q   <= 1'b1;
          abort_rest_q <= 1'b1;
        end
      end else if (illegal_now) begin
        err_halt_q   <= 1'b1;
        abort_rest_q <= 1'b1;
      end

      // error record
      if (log_push) begin
        error_rec_q        <= '0;
        error_rec_q.code   <= entries_q[log_id_q].err_code;
        error_rec_q.opcode <= entries_q[log_id_q].opcode;
        error_rec_q.pu     <= log_pu;
        error_rec_q.seq    <= entries_q[log_id_q].seq;
        error_rec_q.addr   <= 64'(entries_q[log_id_q].err_addr);
      end
      if (log_new) begin
        log_wait_q <= 1'b1;
        log_id_q   <= (abort_now && !entries_q[abort_id].late) ? abort_id : tail_id_q;
      end else if (log_push) begin
        log_wait_q <= 1'b0;
      end

      if (retire && head_entry.status == StatusOk && head_entry.signal_en) begin
        signal_q        <= 1'b1;
        signal_idx_q    <= head_entry.signal_idx;
        signal_amount_q <= head_entry.signal_amount;
      end

      if (table_clear) begin
        err_halt_q   <= 1'b0;
        abort_rest_q <= 1'b0;
        log_wait_q   <= 1'b0;
        signal_q     <= 1'b0;
      end
    end
  end

  assign cancel_o = cancel_next;
  assign cancel_seq_o = cancel_seq_next;
  assign error_o = error_q;
  assign error_rec_o = error_rec_q;

  // ==========================================================================
  // Engine reset
  // ==========================================================================

  logic quiet;

  // the routers are reset with the PUs, so every committed collective must
  // have ended on every router first
  assign quiet = (&pu_idle_i) && (&link_ended_i) && dist_idle_i && !fetch_busy && !retire_busy &&
      !cancel_q;

  gn_cmd_eng u_eng (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .eng_reset_i(eng_reset_i),
      .quiet_i    (quiet),
      .state_o    (eng_q)
  );

  // ==========================================================================
  // Status
  // ==========================================================================

  assign busy_o      = (count_q != '0);
  assign err_halt_o  = err_halt_q;
  assign eng_reset_o = (eng_q != EngIdle);
  // the ring is empty when CMD_TAIL meets the head, which gn_ctl compares
  assign idle_o      = (count_q == '0) && !fetch_busy && (eng_q == EngIdle);
  assign inflight_o  = 8'(count_q);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_overfill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) allocate |-> count_q < TableFull);

  a_alloc_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) allocate |-> !entries_q[tail_id_q].valid);

  a_retire_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire |-> head_entry.valid && head_entry.pending == '0);

  a_event_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni || eng_q != EngIdle)
      (evt_i[head_id_q].hits & ~entries_q[head_id_q].pending) == '0);

  // Failures of two commands can abort in consecutive cycles, so cancels can
  // come back to back. Each one belongs to one abort or one engine reset.
  a_cancel_per_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cancel_q == $past(
      abort_now || eng_q == EngCancel
  ));

  a_abort_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_now |=> !abort_now || abort_id != $past(
      abort_id
  ));

  a_dispatch_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      disp_valid_o |-> !err_halt_q && !abort_rest_q && disp_pus_o != '0 &&
      (disp_pus_o & ~ValidPus) == '0);

  a_vector_legal_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      disp_valid_o && cmd.opcode == OpVector |-> cmd.kind == KindWork && cmd.vec.rows != '0 &&
      cmd.vec.cols != '0);

  a_cancel_only_dead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cancel_on_live == '0);

  a_abort_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_now |-> entries_q[abort_id].valid && (entries_q[abort_id].late || live_status(
      entries_q[abort_id].status
  )));

  a_commit_collective :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_i |-> entries_q[commit_id_i].valid && entries_q[commit_id_i].coll &&
      !entries_q[commit_id_i].committed);

  function automatic logic [7:0] lowest_pu(input logic [MaxPu-1:0] mask);
    for (int pu = 0; pu < MaxPu; pu++) begin
      if (mask[pu]) return 8'(pu);
    end
    return PuNone;
  endfunction

  // the merged record names the lowest PU with an error of its own
  a_record_lowest_pu :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_done && head_entry.status == StatusFailed && head_entry.err_rank == RankPu |->
      head_entry.fail_pu == lowest_pu(
      head_entry.err_pu_mask & ~head_entry.poison_pu_mask
  ));

  a_log_entry_failed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      log_wait_q |-> entries_q[log_id_q].valid && entries_q[log_id_q].status == StatusFailed);
`endif

endmodule
