// ============================================================================
// gn_regs.sv : APB4 register file
// ============================================================================

module gn_regs
  import gn_pkg::*;
#(
    parameter gn_cfg_t Cfg   = GnCfgFull,
    parameter type     req_t = gn_apb_req_t,
    parameter type     rsp_t = gn_apb_rsp_t,

    localparam int unsigned NumPu    = Cfg.num_pu,
    localparam int unsigned PerfBits = PerfIndexBits,
    localparam int unsigned SemBits  = $clog2(Cfg.num_sem),
    localparam int unsigned ErrBits  = $clog2(Cfg.errlog_depth + 1),
    localparam int unsigned Causes   = 5,
    localparam int unsigned PerfBase = 2 + 4 * NumPu,
    localparam int unsigned PerfCounters = PerfBase + PerfBlockCount + 4 * NumPu
) (
    input logic clk_i,
    input logic rst_ni,

    input  req_t apb_req_i,
    output rsp_t apb_rsp_o,

    output logic                enable_o,
    output logic                halt_o,
    output logic                eng_reset_o,
    output logic                clear_error_o,
    output logic [        31:0] cmd_base_o,
    output logic [        31:0] cmd_size_o,
    output logic [        31:0] cmd_tail_o,
    output logic [        31:0] cpl_base_o,
    output logic [        31:0] cpl_size_o,
    output logic [        31:0] cpl_head_o,
    output logic [        63:0] msi_addr_o,
    output logic [        31:0] msi_data_o,
    output logic [  Causes-1:0] irq_mask_o,
    output logic [        31:0] coal_count_o,
    output logic [        31:0] coal_timer_o,
    output logic [        31:0] watchdog_o,
    output logic                irq_clear_o,
    output logic [  Causes-1:0] irq_clear_bits_o,
    output logic                err_pop_o,
    output logic                sem_write_o,
    output logic [ SemBits-1:0] sem_idx_o,
    output logic [        31:0] sem_value_o,
    output logic [        31:0] sem_keep_o,
    output gn_therm_cfg_t       therm_cfg_o,

    input logic                                busy_i,
    input logic                                err_halt_i,
    input logic                                eng_active_i,
    input logic                                idle_i,
    input logic        [            7:0]       inflight_i,
    input logic        [            7:0]       cmd_head_i,
    input logic        [            9:0]       cpl_tail_i,
    input logic        [     Causes-1:0]       irq_status_i,
    input logic        [    ErrBits-1:0]       err_count_i,
    input logic        [           31:0]       err_overflow_i,
    input gn_err_rec_t                         err_oldest_i,
    input logic        [           31:0]       ecc_corrected_i,
    input logic        [Cfg.num_sem-1:0][31:0] sem_i,
    input logic        [PerfCounters-1:0][63:0] perf_count_i,
    input gn_therm_state_t [NumPu-1:0]         therm_state_i
);

  localparam logic [31:0] ConfigValue = {
    8'(Cfg.mesh_width), 8'(Cfg.vec_lanes), 8'(Cfg.array_dim), 8'(Cfg.num_pu)
  };
  localparam logic [ApbAddrBits-1:0] SemEnd = RegSemBase + ApbAddrBits'(4 * Cfg.num_sem);
  localparam logic [ApbAddrBits-1:0] PerfEnd = RegPerfBase + ApbAddrBits'(8 * perf_index_end(NumPu));
  localparam logic [ApbAddrBits-1:0] CodeEnd = RegThermCode + ApbAddrBits'(4 * NumPu);
  localparam logic [31:0] ThermLevelMask = 32'h03FF_07FF;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      result[byte_index*8+:8] = strb[byte_index] ? data[byte_index*8+:8] : old[byte_index*8+:8];
    end
    return result;
  endfunction

  // counter slots of the performance unit: base group, then 120 to 123, then
  // 128 and up
  function automatic int unsigned perf_slot(input logic [PerfBits-1:0] index);
    if (32'(index) < PerfBase) return 32'(index);
    if (32'(index) < PerfPuBase) return PerfBase + 32'(index) - PerfBlockBase;
    return PerfBase + PerfBlockCount + 32'(index) - PerfPuBase;
  endfunction

  // ==========================================================================
  // Access phases
  // ==========================================================================

  logic                   setup;
  logic                   setup_write;
  logic                   write;
  logic [ApbAddrBits-1:0] addr;
  logic [           31:0] wdata;
  logic [            3:0] strb;
  logic                   is_sem;
  logic                   is_perf;
  logic                   is_code;
  logic [$clog2(NumPu)-1:0] code_pu;
  logic [      SemBits-1:0] sem_number;
  logic [     PerfBits-1:0] perf_number;

  assign setup   = apb_req_i.psel && !apb_req_i.penable;
  assign setup_write = setup && apb_req_i.pwrite;
  assign write   = apb_req_i.psel && apb_req_i.penable && apb_req_i.pwrite;
  assign addr    = apb_req_i.paddr;
  assign wdata   = apb_req_i.pwdata;
  assign strb    = apb_req_i.pstrb;
  assign is_sem  = (addr >= RegSemBase) && (addr < SemEnd) && (addr[1:0] == 2'b00);
  assign is_perf = (addr >= RegPerfBase) && (addr < PerfEnd) && (addr[1:0] == 2'b00)
                   && perf_mapped(perf_number, NumPu);
  assign is_code = (addr >= RegThermCode) && (addr < CodeEnd) && (addr[1:0] == 2'b00);
  assign code_pu = ($clog2(NumPu))'((addr - RegThermCode) >> 2);
  assign sem_number = SemBits'((addr - RegSemBase) >> 2);
  assign perf_number = PerfBits'((addr - RegPerfBase) >> 3);

  // ==========================================================================
  // Writable registers
  // ==========================================================================

  logic [31:0] ctrl_q;
  logic [31:0] cmd_base_q;
  logic [31:0] cmd_size_q;
  logic [31:0] cmd_tail_q;
  logic [31:0] cpl_base_q;
  logic [31:0] cpl_size_q;
  logic [31:0] cpl_head_q;
  logic [31:0] msi_lo_q;
  logic [31:0] msi_hi_q;
  logic [31:0] msi_data_q;
  logic [31:0] irq_mask_q;
  logic [31:0] coal_count_q;
  logic [31:0] coal_timer_q;
  logic [31:0] watchdog_q;
  logic [31:0] therm_warn_q;
  logic [31:0] therm_throt_q;
  logic [31:0] therm_crit_q;
  logic [ThermDutyBits-1:0] therm_duty_q;
  logic [31:0] duty_written;

  // clamp of bits [4:0] of the written duty to 1 to 16
  assign duty_written = merge(32'(therm_duty_q), wdata, strb);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q       <= '0;
      cmd_base_q   <= '0;
      cmd_size_q   <= '0;
      cmd_tail_q   <= '0;
      cpl_base_q   <= '0;
      cpl_size_q   <= '0;
      cpl_head_q   <= '0;
      msi_lo_q     <= '0;
      msi_hi_q     <= '0;
      msi_data_q   <= '0;
      irq_mask_q   <= '0;
      coal_count_q <= 32'd1;
      coal_timer_q <= '0;
      watchdog_q   <= '0;
      therm_warn_q  <= 32'h01E0_01F4;
      therm_throt_q <= 32'h0208_021C;
      therm_crit_q  <= 32'h0230_0244;
      therm_duty_q  <= ThermDutyBits'(8);
    end else if (write) begin
      case (addr)
        RegCtrl:         ctrl_q <= merge(ctrl_q, wdata, strb) & 32'h3;
        RegCmdBase:      cmd_base_q <= merge(cmd_base_q, wdata, strb);
        RegCmdSize:      cmd_size_q <= merge(cmd_size_q, wdata, strb);
        RegCmdTail:      cmd_tail_q <= merge(cmd_tail_q, wdata, strb);
        RegCplBase:      cpl_base_q <= merge(cpl_base_q, wdata, strb);
        RegCplSize:      cpl_size_q <= merge(cpl_size_q, wdata, strb);
        RegCplHead:      cpl_head_q <= merge(cpl_head_q, wdata, strb);
        RegMsiAddrLo:    msi_lo_q <= merge(msi_lo_q, wdata, strb);
        RegMsiAddrHi:    msi_hi_q <= merge(msi_hi_q, wdata, strb);
        RegMsiData:      msi_data_q <= merge(msi_data_q, wdata, strb);
        RegIrqMask:      irq_mask_q <= merge(irq_mask_q, wdata, strb) & 32'((1 << Causes) - 1);
        RegIrqCoalCount: coal_count_q <= merge(coal_count_q, wdata, strb);
        RegIrqCoalTimer: coal_timer_q <= merge(coal_timer_q, wdata, strb);
        RegWatchdog:     watchdog_q <= merge(watchdog_q, wdata, strb);
        RegThermWarn:    therm_warn_q <= merge(therm_warn_q, wdata, strb) & ThermLevelMask;
        RegThermThrot:   therm_throt_q <= merge(therm_throt_q, wdata, strb) & ThermLevelMask;
        RegThermCrit:    therm_crit_q <= merge(therm_crit_q, wdata, strb) & ThermLevelMask;
        RegThermDuty: begin
          if (duty_written[4:0] == 5'd0) begin
            therm_duty_q <= ThermDutyBits'(1);
          end else if (duty_written[4:0] > 5'(ThermWindow)) begin
            therm_duty_q <= ThermDutyBits'(ThermWindow);
          end else begin
            therm_duty_q <= duty_written[4:0];
          end
        end
        default:         ;
      endcase
    end
  end

  assign enable_o = ctrl_q[CtrlEnable];
  assign halt_o = ctrl_q[CtrlHalt];
  assign cmd_base_o = cmd_base_q;
  assign cmd_size_o = cmd_size_q;
  assign cmd_tail_o = cmd_tail_q;
  assign cpl_base_o = cpl_base_q;
  assign cpl_size_o = cpl_size_q;
  assign cpl_head_o = cpl_head_q;
  assign msi_addr_o = {msi_hi_q, msi_lo_q};
  assign msi_data_o = msi_data_q;
  assign irq_mask_o = irq_mask_q[Causes-1:0];
  assign coal_count_o = coal_count_q;
  assign coal_timer_o = coal_timer_q;
  assign watchdog_o = watchdog_q;

  assign therm_cfg_o.warn.release_code = therm_warn_q[16+:TempCodeBits];
  assign therm_cfg_o.warn.set_code = therm_warn_q[ThermSetBits-1:0];
  assign therm_cfg_o.throttle.release_code = therm_throt_q[16+:TempCodeBits];
  assign therm_cfg_o.throttle.set_code = therm_throt_q[ThermSetBits-1:0];
  assign therm_cfg_o.critical.release_code = therm_crit_q[16+:TempCodeBits];
  assign therm_cfg_o.critical.set_code = therm_crit_q[ThermSetBits-1:0];
  assign therm_cfg_o.duty = therm_duty_q;

  // bits outside the fields are masked to zero on write
  logic unused_therm;
  assign unused_therm = ^{therm_warn_q[31:26], therm_warn_q[15:11], therm_throt_q[31:26],
                          therm_throt_q[15:11], therm_crit_q[31:26], therm_crit_q[15:11]};

  // ==========================================================================
  // Write strobes
  // ==========================================================================

  // The strobes are decoded in the setup phase and registered, so they are
  // high in the access phase that the bus protocol places right after it.
  // No request input then reaches an output of this unit.
  logic                eng_reset_q;
  logic                clear_error_q;
  logic                irq_clear_q;
  logic [  Causes-1:0] irq_clear_bits_q;
  logic                err_pop_q;
  logic                sem_write_q;
  logic [ SemBits-1:0] sem_idx_q;
  logic [        31:0] sem_value_q;
  logic [        31:0] sem_keep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_reset_q      <= 1'b0;
      clear_error_q    <= 1'b0;
      irq_clear_q      <= 1'b0;
      irq_clear_bits_q <= '0;
      err_pop_q        <= 1'b0;
      sem_write_q      <= 1'b0;
      sem_idx_q        <= '0;
      sem_value_q      <= '0;
      sem_keep_q       <= '0;
    end else begin
      eng_reset_q      <= setup_write && addr == RegCtrl && strb[0] && wdata[CtrlEngReset];
      clear_error_q    <= setup_write && addr == RegCtrl && strb[0] && wdata[CtrlClearError];
      irq_clear_q      <= setup_write && addr == RegIrqStatus;
      irq_clear_bits_q <= Causes'(merge('0, wdata, strb));
      err_pop_q        <= setup_write && addr == RegErrPop;
      sem_write_q      <= setup_write && is_sem;
      sem_idx_q        <= sem_number;
      sem_value_q      <= merge('0, wdata, strb);
      sem_keep_q       <= ~merge('0, '1, strb);
    end
  end

  // The command processor starts an engine reset only from idle, which is
  // the case in which CTRL.ENG_RESET reads 0.
  assign eng_reset_o = eng_reset_q;
  assign clear_error_o = clear_error_q;
  assign irq_clear_o = irq_clear_q;
  assign irq_clear_bits_o = irq_clear_bits_q;
  assign err_pop_o = err_pop_q;

  // The merge with the counter's value of the access phase is left to the
  // parent, because the counter can change in the setup phase.
  assign sem_write_o = sem_write_q;
  assign sem_idx_o = sem_idx_q;
  assign sem_value_o = sem_value_q;
  assign sem_keep_o = sem_keep_q;

  // ==========================================================================
  // Counter read with high-word latch
  // ==========================================================================

  // one latch for every counter, as the register map states
  logic                            perf_read;
  logic [$clog2(PerfCounters)-1:0] perf_index;
  logic [                    31:0] perf_high_q;

  assign perf_read = setup && !apb_req_i.pwrite && is_perf;
  assign perf_index = ($clog2(PerfCounters))'(perf_slot(perf_number));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_high_q <= '0;
    end else if (perf_read && !addr[2]) begin
      perf_high_q <= perf_count_i[perf_index][63:32];
    end
  end

  // ==========================================================================
  // Read data, sampled in the setup phase
  // ==========================================================================

  logic [31:0] rdata;
  logic        mapped;
  logic [31:0] state_warn;
  logic [31:0] state_throt;
  logic [31:0] state_crit;

  always_comb begin
    state_warn  = '0;
    state_throt = '0;
    state_crit  = '0;
    for (int pu = 0; pu < NumPu; pu++) begin
      state_warn[pu]  = therm_state_i[pu].flags.warn;
      state_throt[pu] = therm_state_i[pu].flags.throttle;
      state_crit[pu]  = therm_state_i[pu].flags.critical;
    end
  end
  logic [31:0] rdata_q;
  logic        slverr_q;

  always_comb begin
    rdata  = '0;
    mapped = 1'b1;
    case (addr)
      RegId:           rdata = GnIdValue;
      RegVersion:      rdata = GnVersionValue;
      RegConfig:       rdata = ConfigValue;
      RegCtrl:         rdata = {ctrl_q[31:3], eng_active_i, ctrl_q[1:0]};
      RegStatus:       rdata = {16'd0, inflight_i, 4'd0, idle_i, eng_active_i, err_halt_i, busy_i};
      RegCmdBase:      rdata = cmd_base_q;
      RegCmdSize:      rdata = cmd_size_q;
      RegCmdTail:      rdata = cmd_tail_q;
      RegCmdHead:      rdata = 32'(cmd_head_i);
      RegCplBase:      rdata = cpl_base_q;
      RegCplSize:      rdata = cpl_size_q;
      RegCplTail:      rdata = 32'(cpl_tail_i);
      RegCplHead:      rdata = cpl_head_q;
      RegMsiAddrLo:    rdata = msi_lo_q;
      RegMsiAddrHi:    rdata = msi_hi_q;
      RegMsiData:      rdata = msi_data_q;
      RegIrqStatus:    rdata = 32'(irq_status_i);
      RegIrqMask:      rdata = irq_mask_q;
      RegIrqCoalCount: rdata = coal_count_q;
      RegIrqCoalTimer: rdata = coal_timer_q;
      RegWatchdog:     rdata = watchdog_q;
      RegErrCount:     rdata = 32'(err_count_i);
      RegErrOverflow:  rdata = err_overflow_i;
      RegErrPop:       rdata = '0;
      RegErrRec0:      rdata = {8'd0, err_oldest_i.pu, err_oldest_i.opcode, err_oldest_i.code};
      RegErrRec1:      rdata = err_oldest_i.seq;
      RegErrRec2:      rdata = err_oldest_i.addr[31:0];
      RegErrRec3:      rdata = err_oldest_i.addr[63:32];
      RegEccCorrected: rdata = ecc_corrected_i;
      RegThermWarn:    rdata = therm_warn_q;
      RegThermThrot:   rdata = therm_throt_q;
      RegThermCrit:    rdata = therm_crit_q;
      RegThermDuty:    rdata = 32'(therm_duty_q);
      RegThermWarnSt:  rdata = state_warn;
      RegThermThrotSt: rdata = state_throt;
      RegThermCritSt:  rdata = state_crit;
      default: begin
        if (is_code) begin
          rdata = {therm_state_i[code_pu].seen, 21'd0, therm_state_i[code_pu].code};
        end else if (is_sem) begin
          rdata = sem_i[sem_number];
        end else if (is_perf) begin
          rdata = addr[2] ? perf_high_q : perf_count_i[perf_index][31:0];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q  <= '0;
      slverr_q <= 1'b0;
    end else if (setup) begin
      rdata_q  <= apb_req_i.pwrite ? '0 : rdata;
      slverr_q <= !mapped;
    end
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = 1'b1;
    apb_rsp_o.prdata  = rdata_q;
    // PSLVERR is sampled only in the access cycle, so it comes straight from
    // the flop and no request input reaches a response output
    apb_rsp_o.pslverr = slverr_q;
  end

  logic unused_inputs;
  assign unused_inputs = ^{apb_req_i.pprot, err_oldest_i.rsvd, duty_written[31:5]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_access_follows_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && apb_req_i.penable |-> $past(
      apb_req_i.psel
  ));

  a_duty_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      therm_duty_q >= ThermDutyBits'(1) && therm_duty_q <= ThermDutyBits'(ThermWindow));

  a_perf_read_mapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      perf_read |-> perf_mapped(perf_number, NumPu));

  a_strobe_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eng_reset_q || clear_error_q || irq_clear_q || err_pop_q || sem_write_q |->
      apb_req_i.psel && apb_req_i.penable && apb_req_i.pwrite);

  a_stable_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && apb_req_i.penable |-> $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ));
`endif

endmodule
