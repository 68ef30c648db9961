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

    input  logic                      disp_valid_i,
    output logic                      disp_ready_o,
    input  work_t                     disp_work_i,
    input  logic          [MaxPu-1:0] disp_pus_i,
    input  gn_coll_plan_t             disp_plan_i,
    input  logic                      clear_i,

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

    output logic                              link_cfg_valid_o,
    output gn_link_cfg_t [         NumPu-1:0] link_cfg_o,
    input  logic         [         NumPu-1:0] link_ended_i,
    output logic                              commit_o,
    output logic         [     EntryBits-1:0] commit_id_o,
    output logic         [LinkCommitBits-1:0] commit_num_o,

    input logic [NumPu-1:0] evt_valid_i,
    input evt_t [NumPu-1:0] evt_i,

    output gn_cmd_evt_t [Entries-1:0] evt_o,
    output logic                      idle_o
);

  // ==========================================================================
  // Registered cancel, ready and router state
  // ==========================================================================

  // The command processor sends the cancel one cycle ahead, so that it is
  // registered here and reaches the PUs and the drop in the same cycle.
  logic                      cancel_q;
  logic          [     31:0] cancel_seq_q;
  logic          [NumPu-1:0] ready_q;
  logic          [NumPu-1:0] ended_q;

  // ==========================================================================
  // Held command and per-PU push
  // ==========================================================================

  logic                      held_q;
  work_t                     work_q;
  logic          [NumPu-1:0] left_q;
  logic                      coll_q;
  gn_coll_plan_t             plan_q;
  logic                      planned_q;
  logic          [NumPu-1:0] push;
  logic          [NumPu-1:0] left_next;
  logic                      drop;
  logic                      commit;
  logic signed   [     31:0] seq_distance;
  logic                      disp_coll;

  // Wrap-safe age test, because at most a few commands separate the two
  assign seq_distance = signed'(work_q.seq - cancel_seq_q);
  assign drop = held_q && cancel_q && (seq_distance >= 0);

  assign disp_coll = (disp_work_i.opcode == OpReduce) || (disp_work_i.opcode == OpBroadcast) ||
      (disp_work_i.opcode == OpShift) || (disp_work_i.opcode == OpGemm && disp_work_i.gemm.gather);

  // A collective goes to every queue in one cycle, and only once every router
  // has ended the previous one, so a drop before it leaves nothing behind.
  // The commit is decided on the ready and ended of the previous cycle. A
  // PU's ready comes from its queue count, so it can fall only by a push of
  // this distributor, and a ready that was high and took no push is high
  // again now. A router's ended is low in the cycle after the commit.
  assign commit = held_q && coll_q && planned_q && !drop && (&ready_q) && (&ended_q);

  // A cancelled command is never pushed in the cancel cycle, so every item a
  // PU must cancel is already in its queue when the cancel arrives.
  always_comb begin
    if (drop || !held_q) push = '0;
    else if (coll_q) push = commit ? left_q : '0;
    else push = left_q & work_ready_i;
  end
  assign left_next = left_q & ~push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_q     <= 1'b0;
      cancel_seq_q <= '0;
      ready_q      <= '0;
      ended_q      <= '0;
    end else begin
      cancel_q <= cancel_i;
      if (cancel_i) cancel_seq_q <= cancel_seq_i;
      ready_q <= work_ready_i & ~push;
      ended_q <= commit ? '0 : link_ended_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q    <= 1'b0;
      left_q    <= '0;
      coll_q    <= 1'b0;
      planned_q <= 1'b0;
    end else if (drop) begin
      held_q    <= 1'b0;
      left_q    <= '0;
      planned_q <= 1'b0;
    end else if (held_q) begin
      left_q    <= left_next;
      held_q    <= (left_next != '0);
      planned_q <= 1'b1;
    end else if (disp_valid_i) begin
      held_q    <= 1'b1;
      left_q    <= disp_pus_i[NumPu-1:0];
      coll_q    <= disp_coll;
      planned_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!held_q && disp_valid_i) begin
      work_q <= disp_work_i;
      plan_q <= disp_plan_i;
    end
  end

  // ==========================================================================
  // Router streams and commit number
  // ==========================================================================

  gn_link_stream_t [         NumPu-1:0][LinkStreams-1:0] streams;
  gn_link_stream_t [         NumPu-1:0][LinkStreams-1:0] streams_q;
  logic            [         NumPu-1:0]                  member;
  logic            [         NumPu-1:0]                  member_q;
  logic            [         NumPu-1:0]                  root;
  logic            [         NumPu-1:0]                  root_q;
  logic            [LinkCommitBits-1:0]                  commit_count_q;
  gn_link_op_e                                           link_op;
  logic            [LinkCommitBits-1:0]                  commit_number;

  // The number counts this commit, so the first collective after a reset
  // carries 1 while every router has ended 0.
  assign commit_number = commit_count_q + 1'b1;

  for (genvar pu = 0; pu < NumPu; pu++) begin : gen_link
    gn_dist_link #(
        .Cfg(Cfg),
        .Pu (pu)
    ) u_link (
        .opcode_i(work_q.opcode),
        .plan_i  (plan_q),
        .steps_i (work_q.coll.steps),
        .stream_o(streams[pu]),
        .member_o(member[pu]),
        .root_o  (root[pu])
    );
  end

  // streams settle in the cycle after the command is taken
  always_ff @(posedge clk_i) begin
    if (held_q && !planned_q) begin
      streams_q <= streams;
      member_q  <= member;
      root_q    <= root;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_count_q <= '0;
    end else if (clear_i) begin
      commit_count_q <= '0;
    end else if (commit) begin
      commit_count_q <= commit_count_q + 1'b1;
    end
  end

  always_comb begin
    case (work_q.opcode)
      OpReduce:    link_op = LinkOpReduce;
      OpBroadcast: link_op = LinkOpBcast;
      default:     link_op = LinkOpShift;
    endcase
  end

  always_comb begin
    for (int pu = 0; pu < NumPu; pu++) begin
      work_o[pu] = work_q;
      link_cfg_o[pu] = '{op: link_op, commit: commit_number, stream: streams_q[pu]};
      if (coll_q) begin
        work_o[pu].coll.link   = link_cfg_o[pu];
        work_o[pu].coll.member = member_q[pu];
        work_o[pu].coll.root   = root_q[pu];
      end
      // a gathering GEMM gives every non-member a forward-only SHIFT item
      if (coll_q && work_q.opcode == OpGemm && !member_q[pu]) begin
        work_o[pu].opcode = OpShift;
      end
    end
  end

  assign link_cfg_valid_o = commit;
  assign commit_o = commit;
  assign commit_id_o = work_q.cmd_id;
  assign commit_num_o = commit_number;

  assign disp_ready_o = !held_q;
  assign work_valid_o = (held_q && !drop && (!coll_q || commit)) ? left_q : '0;
  assign cancel_o = {NumPu{cancel_q}};
  assign cancel_seq_o = cancel_seq_q;
  assign idle_o = !held_q && !cancel_q;

  assign drop_valid_o = drop;
  assign drop_id_o = work_q.cmd_id;
  assign drop_mask_o = MaxPu'(left_q);

  // ==========================================================================
  // Event gathering per in-flight entry
  // ==========================================================================

  // The error fields come from the lowest PU with a code other than link
  // poison, or else from the lowest PU with link poison. Each field is an
  // AND-OR of one-hot picks, so that no chain runs through the PUs.
  logic        [            NumPu-1:0]                      error_pus;
  logic        [            NumPu-1:0]                      poison_pus;
  logic        [            NumPu-1:0]                      unsupported_pus;
  logic        [            NumPu-1:0]                      cancelled_pus;
  logic        [          Entries-1:0][          NumPu-1:0] match;
  logic        [          Entries-1:0][          NumPu-1:0] pick;
  logic        [          Entries-1:0][          NumPu-1:0] first;
  logic        [  $bits(gn_err_e)-1:0][          NumPu-1:0] code_bits;
  logic        [$bits(gn_laddr_t)-1:0][          NumPu-1:0] addr_bits;
  logic        [                  7:0][          NumPu-1:0] pu_bits;
  logic        [          Entries-1:0][$bits(gn_err_e)-1:0] code_pick;
  gn_laddr_t   [          Entries-1:0]                      addr_pick;
  logic        [          Entries-1:0][                7:0] pu_pick;
  gn_cmd_evt_t [          Entries-1:0]                      gather;

  function automatic logic [NumPu-1:0] lowest_one(input logic [NumPu-1:0] bits);
    logic [NumPu-1:0] below;
    below = bits << 1;
    for (int unsigned span = 1; span < NumPu; span *= 2) begin
      below |= below << span;
    end
    return bits & ~below;
  endfunction

  always_comb begin
    for (int pu = 0; pu < NumPu; pu++) begin
      error_pus[pu]       = evt_valid_i[pu] && evt_i[pu].error;
      poison_pus[pu]      = evt_i[pu].err_code == ErrLinkPoison;
      unsupported_pus[pu] = evt_valid_i[pu] && evt_i[pu].unsupported;
      cancelled_pus[pu]   = evt_valid_i[pu] && evt_i[pu].cancelled;
      for (int bit_index = 0; bit_index < $bits(gn_err_e); bit_index++) begin
        code_bits[bit_index][pu] = evt_i[pu].err_code[bit_index];
      end
      for (int bit_index = 0; bit_index < $bits(gn_laddr_t); bit_index++) begin
        addr_bits[bit_index][pu] = evt_i[pu].err_addr[bit_index];
      end
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        pu_bits[bit_index][pu] = 1'(unsigned'(pu) >> bit_index);
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      for (int pu = 0; pu < NumPu; pu++) begin
        match[entry][pu] = evt_valid_i[pu] && evt_i[pu].cmd_id == EntryBits'(entry);
      end
      gather[entry] = '0;
      gather[entry].hits[NumPu-1:0] = match[entry];
      gather[entry].errors[NumPu-1:0] = match[entry] & error_pus;
      gather[entry].poisons[NumPu-1:0] = match[entry] & error_pus & poison_pus;
      gather[entry].unsupported = (match[entry] & unsupported_pus) != '0;
      gather[entry].cancelled = (match[entry] & cancelled_pus) != '0;
      pick[entry] = ((match[entry] & error_pus & ~poison_pus) != '0) ?
          (match[entry] & error_pus & ~poison_pus) : (match[entry] & error_pus & poison_pus);
      first[entry] = lowest_one(pick[entry]);
      for (int bit_index = 0; bit_index < $bits(gn_err_e); bit_index++) begin
        code_pick[entry][bit_index] = (first[entry] & code_bits[bit_index]) != '0;
      end
      for (int bit_index = 0; bit_index < $bits(gn_laddr_t); bit_index++) begin
        addr_pick[entry][bit_index] = (first[entry] & addr_bits[bit_index]) != '0;
      end
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        pu_pick[entry][bit_index] = (first[entry] & pu_bits[bit_index]) != '0;
      end
      gather[entry].err_code = gn_err_e'(code_pick[entry]);
      gather[entry].err_addr = addr_pick[entry];
      gather[entry].err_pu   = (pick[entry] == '0) ? PuNone : pu_pick[entry];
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

  // a waiting push stays offered until taken or dropped by a cancel that covers it
  logic [NumPu-1:0] stalled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stalled_q <= '0;
    else stalled_q <= work_valid_o & ~work_ready_i;
  end

  a_work_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stalled_q != '0 |-> held_q && (drop || (work_valid_o & stalled_q) == stalled_q));

  a_commit_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q && coll_q |-> work_valid_o == '0 || (commit && work_valid_o == left_q &&
      left_q == NumPu'((33'd1 << NumPu) - 1)));

  a_commit_ended :
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_cfg_valid_o |-> &link_ended_i);

  a_commit_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |-> &work_ready_i);

  a_pu_set_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      disp_valid_i |-> (disp_pus_i & ~MaxPu'((33'd1 << NumPu) - 1)) == '0);
`endif

endmodule
