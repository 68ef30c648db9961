// ============================================================================
// gn_dist.sv : work distribution to PU queues and event gathering
// ============================================================================

module gn_dist
  import gn_pkg::*;
  import gn_cmd_pkg::*;
#(
    parameter gn_cfg_t Cfg    = GnCfgFull,
    parameter type     work_t = gn_work_t,
    parameter type     evt_t  = gn_pu_evt_t,

    localparam int unsigned NumPu = Cfg.num_pu
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              disp_valid_i,
    output logic              disp_ready_o,
    input  work_t             disp_work_i,
    input  logic  [MaxPu-1:0] disp_pus_i,

    input  logic                 cancel_i,
    input  logic [         31:0] cancel_seq_i,
    output logic                 drop_valid_o,
    output logic [EntryBits-1:0] drop_id_o,
    output logic [    MaxPu-1:0] drop_mask_o,

    output logic  [NumPu-1:0] work_valid_o,
    input  logic  [NumPu-1:0] work_ready_i,
    output work_t [NumPu-1:0] work_o,
    output logic  [NumPu-1:0] cancel_o,
    output logic  [     31:0] cancel_seq_o,

    input logic [NumPu-1:0] evt_valid_i,
    input evt_t [NumPu-1:0] evt_i,

    output gn_cmd_evt_t [Entries-1:0] evt_o,
    output logic                      idle_o
);

  // ==========================================================================
  // Held command and per-PU push
  // ==========================================================================

  logic                    held_q;
  work_t                   work_q;
  logic        [NumPu-1:0] left_q;
  logic        [NumPu-1:0] push;
  logic        [NumPu-1:0] left_next;
  logic                    drop;
  logic signed [     31:0] seq_distance;

  // Wrap-safe age test, because at most a few commands separate the two
  assign seq_distance = signed'(work_q.seq - cancel_seq_i);
  assign drop = held_q && cancel_i && (seq_distance >= 0);

  // A cancelled command is never pushed in the cancel cycle, so every item a
  // PU must cancel is already in its queue when the cancel arrives.
  assign push = (drop || !held_q) ? '0 : (left_q & work_ready_i);
  assign left_next = left_q & ~push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      left_q <= '0;
    end else if (drop) begin
      held_q <= 1'b0;
      left_q <= '0;
    end else if (held_q) begin
      left_q <= left_next;
      held_q <= (left_next != '0);
    end else if (disp_valid_i) begin
      held_q <= 1'b1;
      left_q <= disp_pus_i[NumPu-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!held_q && disp_valid_i) begin
      work_q <= disp_work_i;
    end
  end

  assign disp_ready_o = !held_q;
  assign work_valid_o = (held_q && !drop) ? left_q : '0;
  assign work_o = {NumPu{work_q}};
  assign cancel_o = {NumPu{cancel_i}};
  assign cancel_seq_o = cancel_seq_i;
  assign idle_o = !held_q;

  assign drop_valid_o = drop;
  assign drop_id_o = work_q.cmd_id;
  assign drop_mask_o = MaxPu'(left_q);

  // ==========================================================================
  // Event gathering per in-flight entry
  // ==========================================================================

  gn_cmd_evt_t [Entries-1:0] gather;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      gather[entry] = '0;
      gather[entry].err_pu = PuNone;
      for (int pu = NumPu - 1; pu >= 0; pu--) begin
        if (evt_valid_i[pu] && evt_i[pu].cmd_id == EntryBits'(entry)) begin
          gather[entry].hits[pu] = 1'b1;
          if (evt_i[pu].unsupported) begin
            gather[entry].unsupported = 1'b1;
          end
          if (evt_i[pu].cancelled) begin
            gather[entry].cancelled = 1'b1;
          end
          if (evt_i[pu].error) begin
            gather[entry].errors[pu] = 1'b1;
            gather[entry].err_code = evt_i[pu].err_code;
            gather[entry].err_pu = 8'(pu);
            gather[entry].err_addr = evt_i[pu].err_addr;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_o <= '0;
    end else begin
      evt_o <= gather;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_push_only_left :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (push & ~left_q) == '0);

  a_work_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q && !drop |=> $stable(work_q));

  a_no_push_when_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop |-> work_valid_o == '0);

  a_work_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (work_valid_o & ~work_ready_i) != '0 && !cancel_i |=> held_q);

  a_pu_set_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      disp_valid_i |-> (disp_pus_i & ~MaxPu'((33'd1 << NumPu) - 1)) == '0);
`endif

endmodule
