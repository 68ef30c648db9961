// ============================================================================
// gn_irq.sv : interrupt causes, coalescing and MSI writer
// ============================================================================

module gn_irq
  import gn_pkg::*;
#(
    parameter type req_t = gn_msi_req_t,
    parameter type rsp_t = gn_msi_rsp_t,

    localparam int unsigned Causes = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input logic completion_i,
    input logic completion_irq_i,
    input logic error_i,
    input logic thermal_i,
    input logic cpl_full_i,

    input logic [      31:0] coal_count_i,
    input logic [      31:0] coal_timer_i,
    input logic [Causes-1:0] mask_i,
    input logic [      63:0] msi_addr_i,
    input logic [      31:0] msi_data_i,
    input logic              clear_i,
    input logic [Causes-1:0] clear_bits_i,
    input logic              coal_clear_i,

    output logic [Causes-1:0] status_o,

    output req_t msi_req_o,
    input  rsp_t msi_rsp_i
);

  typedef enum logic [1:0] {
    MsiIdle,
    MsiSend,
    MsiWaitB
  } msi_state_e;

  // ==========================================================================
  // Completion coalescing
  // ==========================================================================

  logic [31:0] uncounted_q;
  logic [31:0] timer_q;
  logic [31:0] uncounted_next;
  logic        by_count;
  logic        by_timer;
  logic        completion_set;
  logic [31:0] threshold;

  assign threshold = (coal_count_i == '0) ? 32'd1 : coal_count_i;
  assign uncounted_next = uncounted_q + 32'd1;
  assign by_count = completion_i && (completion_irq_i || uncounted_next >= threshold);
  assign by_timer       = (uncounted_q != '0) && (coal_timer_i != '0) &&
      (timer_q + 32'd1 >= coal_timer_i);
  assign completion_set = by_count || by_timer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uncounted_q <= '0;
      timer_q     <= '0;
    end else if (coal_clear_i || completion_set) begin
      uncounted_q <= '0;
      timer_q     <= '0;
    end else if (completion_i) begin
      uncounted_q <= uncounted_next;
      if (uncounted_q == '0) timer_q <= '0;
      else timer_q <= timer_q + 32'd1;
    end else if (uncounted_q != '0) begin
      timer_q <= timer_q + 32'd1;
    end
  end

  // ==========================================================================
  // Status register
  // ==========================================================================

  logic [Causes-1:0] status_q;
  logic [Causes-1:0] status_next;
  logic [Causes-1:0] set_bits;
  logic [Causes-1:0] masked_q;
  logic [Causes-1:0] masked_next;
  logic              msi_error;
  logic              msi_pending_q;

  always_comb begin
    set_bits = '0;
    set_bits[IrqCompletion] = completion_set;
    set_bits[IrqError] = error_i;
    set_bits[IrqThermal] = thermal_i;
    set_bits[IrqMsiError] = msi_error;
    set_bits[IrqCplFull] = cpl_full_i;
  end

  // a cause that is set in the cycle software clears it stays set
  assign status_next = (status_q & ~(clear_i ? clear_bits_i : '0)) | set_bits;
  assign masked_next = status_next & mask_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      masked_q <= '0;
    end else begin
      status_q <= status_next;
      masked_q <= masked_next;
    end
  end

  assign status_o = status_q;

  // ==========================================================================
  // MSI writer
  // ==========================================================================

  msi_state_e        state_q;
  logic              aw_done_q;
  logic              w_done_q;
  logic       [63:0] addr_q;
  logic       [31:0] data_q;
  logic              aw_fire;
  logic              w_fire;
  logic              start;

  assign start = (state_q == MsiIdle) && msi_pending_q;
  assign aw_fire = msi_req_o.aw_valid && msi_rsp_i.aw_ready;
  assign w_fire = msi_req_o.w_valid && msi_rsp_i.w_ready;
  assign msi_error = (state_q == MsiWaitB) && msi_rsp_i.b_valid &&
      (msi_rsp_i.b.resp != AxiRespOkay);

  // rises while an MSI is outstanding merge into one further MSI
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msi_pending_q <= 1'b0;
    end else if ((masked_next & ~masked_q) != '0) begin
      msi_pending_q <= 1'b1;
    end else if (start) begin
      msi_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= MsiIdle;
      aw_done_q <= 1'b0;
      w_done_q  <= 1'b0;
      addr_q    <= '0;
      data_q    <= '0;
    end else begin
      case (state_q)
        MsiIdle: begin
          if (start) begin
            state_q   <= MsiSend;
            aw_done_q <= 1'b0;
            w_done_q  <= 1'b0;
            addr_q    <= msi_addr_i;
            data_q    <= msi_data_i;
          end
        end
        MsiSend: begin
          if (aw_fire) aw_done_q <= 1'b1;
          if (w_fire) w_done_q <= 1'b1;
          if ((aw_done_q || aw_fire) && (w_done_q || w_fire)) state_q <= MsiWaitB;
        end
        default: begin
          if (msi_rsp_i.b_valid) state_q <= MsiIdle;
        end
      endcase
    end
  end

  always_comb begin
    msi_req_o          = '0;
    msi_req_o.aw.addr  = addr_q;
    msi_req_o.aw.size  = 3'd2;
    msi_req_o.aw.burst = AxiBurstIncr;
    msi_req_o.aw_valid = (state_q == MsiSend) && !aw_done_q;
    msi_req_o.w.data   = data_q;
    msi_req_o.w.strb   = '1;
    msi_req_o.w.last   = 1'b1;
    msi_req_o.w_valid  = (state_q == MsiSend) && !w_done_q;
    msi_req_o.b_ready  = (state_q == MsiWaitB);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      msi_req_o.aw_valid && !msi_rsp_i.aw_ready |=> msi_req_o.aw_valid && $stable(
      msi_req_o.aw
  ));

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      msi_req_o.w_valid && !msi_rsp_i.w_ready |=> msi_req_o.w_valid && $stable(
      msi_req_o.w
  ));

  a_one_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      msi_rsp_i.b_valid |-> state_q == MsiWaitB);
`endif

endmodule
