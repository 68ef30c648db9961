// ============================================================================
// gn_cmd_retire.sv : in-order completion record writer
// ============================================================================

module gn_cmd_retire
  import gn_pkg::*;
  import gn_cmd_pkg::*;
#(
    parameter gn_cfg_t Cfg = GnCfgFull,

    localparam int unsigned OffsetBits = $clog2(Cfg.ring_bytes)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic          head_valid_i,
    input gn_cmd_entry_t head_i,
    input logic          hold_i,

    input logic [OffsetBits-1:0] cpl_base_i,
    input logic [           9:0] cpl_size_i,
    input logic [           9:0] cpl_head_i,

    output logic                     cpl_valid_o,
    input  logic                     cpl_ready_i,
    output logic [   OffsetBits-1:0] cpl_addr_o,
    output logic [CplRecBytes*8-1:0] cpl_data_o,

    output logic       retire_o,
    output logic [9:0] cpl_tail_o,
    output logic       full_o,
    output logic       busy_o
);

  logic                         busy_q;
  logic        [           9:0] tail_q;
  logic                         phase_q;
  gn_cpl_rec_t                  record_q;
  logic        [OffsetBits-1:0] addr_q;
  logic                         full_q;
  logic        [           9:0] tail_next;
  logic                         wrap;
  logic                         full;
  logic        [     MaxPu-1:0] own_pus;

  assign wrap      = (tail_q + 10'd1 == cpl_size_i);
  assign tail_next = wrap ? 10'd0 : tail_q + 10'd1;
  assign full      = (tail_next == cpl_head_i);

  // A gathering GEMM lists the link poison reports only when no PU has an
  // error of its own, because whether a slice went out poisoned depends on
  // when the error came.
  assign own_pus   = head_i.err_pu_mask & ~head_i.poison_pu_mask;

  // ==========================================================================
  // Record write
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      tail_q  <= '0;
      phase_q <= 1'b1;
    end else if (busy_q) begin
      if (cpl_ready_i) begin
        busy_q <= 1'b0;
        tail_q <= tail_next;
        if (wrap) phase_q <= !phase_q;
      end
    end else if (head_valid_i && !hold_i && !full) begin
      busy_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!busy_q) begin
      addr_q <= OffsetBits'({cpl_base_i[OffsetBits-1:5], 5'd0} + (OffsetBits'(tail_q) << 5));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!busy_q) begin
      record_q             <= '0;
      record_q.tag         <= head_i.tag;
      record_q.seq         <= head_i.seq;
      record_q.opcode      <= head_i.opcode;
      record_q.status      <= head_i.status;
      record_q.phase       <= phase_q;
      record_q.err_code    <= head_i.err_code;
      record_q.err_pu_mask <= head_i.err_pu_mask;
      record_q.cycles      <= head_i.cycles;
      record_q.err_addr    <= 64'(head_i.err_addr);
      if (head_i.gather && own_pus != '0) begin
        record_q.err_pu_mask <= own_pus;
      end
      // reports that reach a cancelled command are dropped
      if (head_i.status == StatusAborted) begin
        record_q.err_code    <= ErrNone;
        record_q.err_pu_mask <= '0;
        record_q.err_addr    <= '0;
      end
    end
  end

  // The full flag goes to the interrupt one cycle late, and the address is
  // taken with the record, so that no input of the unit reaches an output.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= 1'b0;
    end else begin
      full_q <= head_valid_i && !busy_q && full;
    end
  end

  assign cpl_valid_o = busy_q;
  assign cpl_addr_o = addr_q;
  assign cpl_data_o = record_q;

  assign retire_o = busy_q && cpl_ready_i;
  assign cpl_tail_o = tail_q;
  assign full_o = full_q;
  assign busy_o = busy_q;

  logic unused_fields;
  assign unused_fields = ^{
    cpl_base_i[4:0],
    head_i.valid,
    head_i.running,
    head_i.pus,
    head_i.pending,
    head_i.irq,
    head_i.signal_en,
    head_i.signal_idx,
    head_i.signal_amount,
    head_i.fail,
    head_i.fail_pu,
    head_i.watchdog,
    head_i.coll,
    head_i.members,
    head_i.committed,
    head_i.commit,
    head_i.reached,
    head_i.err_rank,
    head_i.wd_fired,
    head_i.late
  };

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_record_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(
      cpl_data_o
  ) && $stable(
      cpl_addr_o
  ));

  a_head_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> head_valid_i);
`endif

endmodule
