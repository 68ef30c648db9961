// ============================================================================
// gn_cmd_coll.sv : collective start tracking and error merge
// ============================================================================

module gn_cmd_coll
  import gn_pkg::*;
  import gn_cmd_pkg::*;
#(
    parameter gn_cfg_t Cfg = GnCfgFull,

    localparam int unsigned NumPu = Cfg.num_pu
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input gn_cmd_entry_t [Entries-1:0] entries_i,
    input gn_cmd_evt_t   [Entries-1:0] evt_i,
    input logic          [  NumPu-1:0] coll_active_i,
    input logic          [Entries-1:0] watchdog_fire_i,

    output logic      [Entries-1:0][MaxPu-1:0] reached_o,
    output logic      [Entries-1:0]            started_o,
    output logic      [Entries-1:0]            merge_take_o,
    output logic      [Entries-1:0][      1:0] merge_rank_o,
    output gn_err_e   [Entries-1:0]            merge_code_o,
    output gn_laddr_t [Entries-1:0]            merge_addr_o,
    output logic      [Entries-1:0][      7:0] merge_pu_o
);

  // ==========================================================================
  // Start of the watchdog
  // ==========================================================================

  // Collective items leave every PU in commit order, so the count of finished
  // collective items of a PU is one below the commit number of the one it
  // runs.
  logic [NumPu-1:0]                     finished;
  logic [NumPu-1:0][LinkCommitBits-1:0] done_q;

  always_comb begin
    finished = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (entries_i[entry].valid && entries_i[entry].coll) begin
        finished |= evt_i[entry].hits[NumPu-1:0];
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      reached_o[entry] = entries_i[entry].reached | ~entries_i[entry].pending;
      for (int pu = 0; pu < NumPu; pu++) begin
        if (entries_i[entry].committed && coll_active_i[pu] &&
            done_q[pu] + 1'b1 == entries_i[entry].commit) begin
          reached_o[entry][pu] = 1'b1;
        end
      end
      started_o[entry] = entries_i[entry].committed &&
          ((entries_i[entry].members & ~reached_o[entry]) == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else if (clear_i) begin
      done_q <= '0;
    end else begin
      for (int pu = 0; pu < NumPu; pu++) begin
        if (finished[pu]) done_q[pu] <= done_q[pu] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Best error report
  // ==========================================================================

  logic [Entries-1:0][1:0] report_rank;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      merge_take_o[entry] = 1'b0;
      merge_rank_o[entry] = entries_i[entry].err_rank;
      merge_code_o[entry] = entries_i[entry].err_code;
      merge_addr_o[entry] = entries_i[entry].err_addr;
      merge_pu_o[entry]   = entries_i[entry].fail_pu;
      report_rank[entry]  = (evt_i[entry].err_code == ErrLinkPoison) ? RankPoison : RankPu;
      if (evt_i[entry].errors != '0 && (report_rank[entry] < merge_rank_o[entry] ||
          (report_rank[entry] == merge_rank_o[entry] && evt_i[entry].err_pu < merge_pu_o[entry])))
      begin
        merge_take_o[entry] = 1'b1;
        merge_rank_o[entry] = report_rank[entry];
        merge_code_o[entry] = evt_i[entry].err_code;
        merge_addr_o[entry] = evt_i[entry].err_addr;
        merge_pu_o[entry]   = evt_i[entry].err_pu;
      end
      if (watchdog_fire_i[entry] && RankWatchdog < merge_rank_o[entry]) begin
        merge_take_o[entry] = 1'b1;
        merge_rank_o[entry] = RankWatchdog;
        merge_code_o[entry] = ErrWatchdog;
        merge_addr_o[entry] = '0;
        merge_pu_o[entry]   = PuNone;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_checks
    a_started_committed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        started_o[entry] |-> entries_i[entry].coll);
  end
`endif

endmodule
