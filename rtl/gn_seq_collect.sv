// ============================================================================
// gn_seq_collect.sv : array results into the accumulator buffer
// ============================================================================

module gn_seq_collect
  import gn_pkg::*;
  import gn_seq_pkg::*;
#(
    parameter gn_cfg_t Cfg = GnCfgFull,

    localparam int unsigned Dim   = Cfg.array_dim,
    localparam int unsigned Ports = BufBanks
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               start_i,
    input  logic                                               stop_i,
    input  gn_seq_job_t                                        job_i,
    input  logic                                               res_valid_i,
    output logic                                               res_ready_o,
    input  gn_res_ctl_t                                        res_ctl_i,
    input  logic        [Dim*LaneBits-1:0]                     res_i,
    output logic        [       Ports-1:0]                     acc_req_valid_o,
    input  logic        [       Ports-1:0]                     acc_req_ready_i,
    output logic        [       Ports-1:0][    BufRowBits-1:0] acc_req_row_o,
    output logic        [       Ports-1:0][      BufBanks-1:0] acc_req_banks_o,
    output logic        [       Ports-1:0][      BufLanes-1:0] acc_req_lanes_o,
    output logic        [       Ports-1:0][BufRowDataBits-1:0] acc_req_wdata_o,
    output logic        [       Ports-1:0]                     acc_req_write_o,
    input  logic        [       Ports-1:0]                     acc_rsp_valid_i,
    input  logic        [       Ports-1:0][BufRowDataBits-1:0] acc_rsp_rdata_i,
    input  logic        [       Ports-1:0]                     acc_rsp_double_i,
    output logic                                               ecc_error_o,
    output logic                                               tile_done_o,
    input  logic                                               slot_free_i,
    output logic                                               busy_o
);

  localparam int unsigned BeatBits = $clog2(Dim);
  localparam int unsigned SlotBits = $clog2(AccSlots);
  localparam int unsigned WordLanes = BufWordBits / LaneBits;
  localparam int unsigned WordBits = BufWordBits;
  localparam int unsigned GroupBits = (Dim > BufBanks) ? $clog2(Dim / BufBanks) : 1;
  localparam int unsigned DimLog2 = $clog2(Dim);
  localparam int unsigned BeatWords = Dim / WordLanes;

  // a slot row holds 32 columns of one logical row, word w at bank (w + m) mod 8
  function automatic logic [BufRowBits-1:0] slot_row(
      input logic [SlotBits-1:0] slot, input logic [SeqRowBits-1:0] row, input logic [1:0] part,
      input logic [1:0] parts_log2);
    return BufRowBits'(AccResultRow) + BufRowBits'({slot, 5'b0})
           + ((8'(row) << parts_log2) + 8'(part));
  endfunction

  logic [SlotBits:0] slots_used_q;
  logic              os_tile_done;
  logic              is_tile_done;
  logic [ Ports-1:0] held_q;
  logic              os_held_q;
  logic              os_path;
  logic              holding;
  logic              clear;

  // A stalled write stays asserted until taken, also across a stop, so the position and
  // the array result behind it are kept until then.
  assign holding = |held_q;
  assign clear   = start_i || (stop_i && !holding);

  // ==========================================================================
  // Output-stationary drain beats
  // ==========================================================================

  logic [      BeatBits-1:0] beat_q;
  logic [      SlotBits-1:0] slot_q;
  logic                      slot_ok;
  logic                      row_used;
  logic                      os_beat;
  logic                      os_fire;
  logic [BufRowDataBits-1:0] rotated;
  logic [      BufBanks-1:0] beat_banks;
  logic [               2:0] beat_word;

  assign os_beat   = res_valid_i && !res_ctl_i.is_mode && !stop_i;
  assign slot_ok   = slots_used_q != (SlotBits + 1)'(AccSlots);
  assign row_used  = res_ctl_i.row < job_i.m;

  // a drain beat carries D/4 words, placed from word (column mod 32) / 4 of the slot row
  assign beat_word = 3'(res_ctl_i.col_base >> 2);

  always_comb begin
    for (int unsigned w = 0; w < BufBanks; w++) begin
      logic [2:0] source;
      source = 3'(w) - res_ctl_i.row[2:0] - beat_word;
      beat_banks[w] = 32'(source) < BeatWords;
      rotated[w*WordBits+:WordBits] = res_i[(32'(source)&(BeatWords-1))*WordBits+:WordBits];
    end
  end

  assign os_fire      = os_beat && slot_ok && (!row_used || acc_req_ready_i[0]);
  assign os_tile_done = os_fire && beat_q == BeatBits'(Dim - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      slot_q <= '0;
    end else if (clear) begin
      beat_q <= '0;
      slot_q <= '0;
    end else begin
      if (os_fire) begin
        beat_q <= beat_q + 1'b1;
      end
      if (os_tile_done) begin
        slot_q <= slot_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Input-stationary transpose, four columns per block
  // ==========================================================================

  typedef struct packed {
    logic [SeqTileBits-1:0] tile;
    logic [1:0]             group;
    logic [2:0]             word;
    logic                   tile_end;
    logic                   acc;
    logic                   fin;
  } block_t;

  logic   [          1:0][Dim-1:0][WordBits-1:0] block_q;
  block_t [          1:0]                        block_info_q;
  logic   [          1:0]                        block_full_q;
  logic                                          fill_q;
  logic                                          drain_q;
  logic   [GroupBits-1:0]                        drain_group_q;
  logic                                          is_result;
  logic   [ SeqNBits-1:0]                        column;
  logic                                          block_end;
  logic                                          drain_valid;
  logic                                          drain_step;
  logic                                          drain_last;
  logic   [          7:0]                        column_in_tile;
  block_t                                        drain_info;
  logic   [          1:0]                        old_ready_q;
  logic                                          read_turn;

  assign is_result      = res_valid_i && res_ctl_i.is_mode && !stop_i;
  assign column         = res_ctl_i.tag[TagAccBit-1:0];
  assign column_in_tile = 8'(column) & (job_i.tile_cols - 1'b1);
  assign block_end      = column[1:0] == 2'd3 || column == job_i.ns - 1'b1;

  always_ff @(posedge clk_i) begin
    if (is_result) begin
      for (int unsigned m = 0; m < Dim; m++) begin
        block_q[fill_q][m][column[1:0]*LaneBits+:LaneBits] <= res_i[m*LaneBits+:LaneBits];
      end
    end
    if (is_result && block_end) begin
      block_info_q[fill_q] <= '{
          tile: SeqTileBits'(column >> (DimLog2 + 32'(job_i.groups_log2))),
          group: column_in_tile[6:5],
          word: column_in_tile[4:2],
          tile_end: column_in_tile == job_i.tile_cols - 1'b1 || column == job_i.ns - 1'b1,
          acc: res_ctl_i.tag[TagAccBit],
          fin: res_ctl_i.tag[TagFinBit]
      };
    end
  end

  assign drain_info = block_info_q[drain_q];
  assign drain_valid = block_full_q[drain_q] && (!drain_info.acc || old_ready_q[drain_q])
                       && !stop_i && !read_turn;
  assign drain_last = 8'({drain_group_q, 3'b111}) >= 8'(job_i.m - 1'b1);

  // port p writes bank p, which holds the word of row m with (word + m) mod 8 = p
  logic [Ports-1:0][SeqRowBits-1:0] drain_row;

  always_comb begin
    drain_step = drain_valid;
    for (int unsigned p = 0; p < Ports; p++) begin
      drain_row[p] = SeqRowBits'({drain_group_q, 3'(p) - drain_info.word});
      if (drain_valid && drain_row[p] < job_i.m && !acc_req_ready_i[p]) begin
        drain_step = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_full_q  <= '0;
      fill_q        <= 1'b0;
      drain_q       <= 1'b0;
      drain_group_q <= '0;
    end else if (clear) begin
      block_full_q  <= '0;
      fill_q        <= 1'b0;
      drain_q       <= 1'b0;
      drain_group_q <= '0;
    end else begin
      if (drain_step) begin
        if (drain_last) begin
          block_full_q[drain_q] <= 1'b0;
          drain_q               <= !drain_q;
          drain_group_q         <= '0;
        end else begin
          drain_group_q <= drain_group_q + 1'b1;
        end
      end
      if (is_result && block_end) begin
        block_full_q[fill_q] <= 1'b1;
        fill_q               <= !fill_q;
      end
    end
  end

  assign is_tile_done = drain_step && drain_last && drain_info.tile_end && drain_info.fin;

  // ==========================================================================
  // Lane reads of accumulating passes
  // ==========================================================================

  localparam int unsigned ReadDelay = 3;

  typedef struct packed {
    logic                 block;
    logic [GroupBits-1:0] group;
    logic [2:0]           word;
    logic                 last;
  } lane_read_t;

  logic       [          1:0][       Dim-1:0][WordBits-1:0] old_q;
  logic                                                     read_active_q;
  logic                                                     read_block_q;
  logic       [GroupBits-1:0]                               read_group_q;
  logic       [ SlotBits-1:0]                               read_slot_q;
  logic       [          1:0]                               read_part_q;
  logic       [          2:0]                               read_word_q;
  logic       [    Ports-1:0]                               write_held_q;
  logic       [    Ports-1:0][SeqRowBits-1:0]               read_row;
  logic       [    Ports-1:0][SeqRowBits-1:0]               back_row;
  logic       [ReadDelay-1:0]                               back_valid_q;
  lane_read_t [ReadDelay-1:0]                               back_q;
  lane_read_t                                               back;
  logic                                                     read_arm;
  logic                                                     read_step;
  logic                                                     read_last;
  logic                                                     back_valid;

  // The old lanes of a block are read from its first column on, so they are back before
  // the block is full. Reads go ahead of the drain, which has two blocks of slack.
  assign read_arm  = is_result && res_ctl_i.tag[TagAccBit] && column[1:0] == 2'd0;
  assign read_turn = read_active_q && !(|write_held_q);
  assign read_last = 8'({read_group_q, 3'b111}) >= 8'(job_i.m - 1'b1);

  always_comb begin
    read_step = read_turn && !stop_i;
    for (int unsigned p = 0; p < Ports; p++) begin
      read_row[p] = SeqRowBits'({read_group_q, 3'(p) - read_word_q});
      if (read_row[p] < job_i.m && !acc_req_ready_i[p]) begin
        read_step = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_active_q <= 1'b0;
      read_block_q  <= 1'b0;
      read_group_q  <= '0;
      read_slot_q   <= '0;
      read_part_q   <= '0;
      read_word_q   <= '0;
    end else if (clear) begin
      read_active_q <= 1'b0;
      read_group_q  <= '0;
    end else if (read_arm) begin
      read_active_q <= 1'b1;
      read_block_q  <= fill_q;
      read_group_q  <= '0;
      read_slot_q   <= SlotBits'(column >> (DimLog2 + 32'(job_i.groups_log2)));
      read_part_q   <= column_in_tile[6:5];
      read_word_q   <= column_in_tile[4:2];
    end else if (read_step) begin
      read_group_q <= read_group_q + 1'b1;
      if (read_last) begin
        read_active_q <= 1'b0;
      end
    end
  end

  // read data returns a fixed three cycles after the grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_valid_q <= '0;
    end else if (clear) begin
      back_valid_q <= '0;
    end else begin
      back_valid_q <= {back_valid_q[ReadDelay-2:0], read_step};
    end
  end

  always_ff @(posedge clk_i) begin
    back_q[0] <= '{
        block: read_block_q,
        group: read_group_q,
        word: read_word_q,
        last: read_last
    };
    for (int unsigned stage = 1; stage < ReadDelay; stage++) begin
      back_q[stage] <= back_q[stage-1];
    end
  end

  assign back       = back_q[ReadDelay-1];
  assign back_valid = back_valid_q[ReadDelay-1];

  always_comb begin
    for (int unsigned p = 0; p < Ports; p++) begin
      back_row[p] = SeqRowBits'({back.group, 3'(p) - back.word});
    end
  end

  always_ff @(posedge clk_i) begin
    if (back_valid) begin
      for (int unsigned p = 0; p < Ports; p++) begin
        if (back_row[p] < job_i.m) begin
          old_q[back.block][back_row[p][$clog2(Dim)-1:0]] <=
              acc_rsp_rdata_i[p][p*WordBits+:WordBits];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_ready_q <= '0;
    end else if (clear) begin
      old_ready_q <= '0;
    end else begin
      if (drain_step && drain_last && drain_info.acc) begin
        old_ready_q[drain_q] <= 1'b0;
      end
      if (read_arm) begin
        old_ready_q[fill_q] <= 1'b0;
      end
      if (back_valid && back.last) begin
        old_ready_q[back.block] <= 1'b1;
      end
    end
  end

  always_comb begin
    ecc_error_o = 1'b0;
    for (int unsigned p = 0; p < Ports; p++) begin
      if (back_valid && back_row[p] < job_i.m && acc_rsp_double_i[p]) begin
        ecc_error_o = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Buffer ports
  // ==========================================================================

  typedef logic [WordLanes-1:0][LaneBits-1:0] word_lanes_t;

  word_lanes_t [Ports-1:0]               drain_partial;
  word_lanes_t [Ports-1:0]               drain_old;
  logic        [Ports-1:0][WordBits-1:0] drain_word;

  // 64-bit lane sums of a later pass
  always_comb begin
    for (int unsigned p = 0; p < Ports; p++) begin
      drain_partial[p] = word_lanes_t'(block_q[drain_q][drain_row[p][$clog2(Dim)-1:0]]);
      drain_old[p] = '0;
      if (drain_info.acc) begin
        drain_old[p] = word_lanes_t'(old_q[drain_q][drain_row[p][$clog2(Dim)-1:0]]);
      end
      for (int unsigned l = 0; l < WordLanes; l++) begin
        drain_word[p][l*LaneBits+:LaneBits] = drain_partial[p][l] + drain_old[p][l];
      end
    end
  end

  always_comb begin
    acc_req_valid_o = '0;
    acc_req_row_o   = '0;
    acc_req_banks_o = '0;
    acc_req_lanes_o = '1;
    acc_req_write_o = '1;
    for (int unsigned p = 0; p < Ports; p++) begin
      acc_req_wdata_o[p] = '0;
    end
    if (os_path) begin
      acc_req_valid_o[0] = held_q[0] || (slot_ok && row_used);
      acc_req_row_o[0] =
          slot_row(slot_q, res_ctl_i.row, 2'(res_ctl_i.col_base >> 5), job_i.acc_rows_log2);
      acc_req_banks_o[0] = beat_banks;
      acc_req_wdata_o[0] = rotated;
    end else if (read_turn) begin
      for (int unsigned p = 0; p < Ports; p++) begin
        acc_req_valid_o[p] = held_q[p] || (!stop_i && read_row[p] < job_i.m);
        acc_req_write_o[p] = 1'b0;
        acc_req_row_o[p]   = slot_row(read_slot_q, read_row[p], read_part_q, job_i.acc_rows_log2);
        acc_req_banks_o[p] = BufBanks'(1) << p;
      end
    end else begin
      for (int unsigned p = 0; p < Ports; p++) begin
        acc_req_valid_o[p] = held_q[p] || (drain_valid && drain_row[p] < job_i.m);
        acc_req_row_o[p] = slot_row(SlotBits'(drain_info.tile), drain_row[p], drain_info.group,
                                    job_i.acc_rows_log2);
        acc_req_banks_o[p] = BufBanks'(1) << p;
        acc_req_wdata_o[p][p*WordBits+:WordBits] = drain_word[p];
      end
    end
  end

  assign res_ready_o = (stop_i && !holding) || res_ctl_i.is_mode
                       || (slot_ok && (!row_used || acc_req_ready_i[0]));

  assign os_path = os_beat || os_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      write_held_q <= '0;
      os_held_q    <= 1'b0;
    end else begin
      held_q       <= acc_req_valid_o & ~acc_req_ready_i;
      write_held_q <= acc_req_valid_o & ~acc_req_ready_i & acc_req_write_o;
      os_held_q    <= os_path && acc_req_valid_o[0] && !acc_req_ready_i[0];
    end
  end

  // ==========================================================================
  // Slots
  // ==========================================================================

  assign tile_done_o = os_tile_done || is_tile_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_used_q <= '0;
    end else if (clear) begin
      slots_used_q <= '0;
    end else begin
      case ({
        tile_done_o, slot_free_i
      })
        2'b10:   slots_used_q <= slots_used_q + 1'b1;
        2'b01:   slots_used_q <= slots_used_q - 1'b1;
        default: slots_used_q <= slots_used_q;
      endcase
    end
  end

  assign busy_o = beat_q != '0 || (|block_full_q) || holding || read_active_q || (|back_valid_q);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [15:0] tile_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_q <= '0;
    end else if (start_i || stop_i) begin
      tile_q <= '0;
    end else if (os_tile_done) begin
      tile_q <= tile_q + 1'b1;
    end
  end

  a_tiles_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) os_beat |-> res_ctl_i.tag == tile_q);

  a_is_block_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_result |-> !block_full_q[fill_q] || (drain_step && drain_last && drain_q == fill_q));

  a_lane_read_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_arm |-> !read_active_q);

  a_lane_read_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni) back_valid |-> acc_rsp_valid_i[back.word]
                   || back_row[back.word] >= job_i.m);

  a_old_lanes_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_arm |-> !old_ready_q[fill_q]
                   || (drain_step && drain_last && drain_q == fill_q));

  a_is_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_result |-> slot_ok);

  a_slot_free_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_free_i |-> slots_used_q != '0 || tile_done_o);

  for (genvar p = 0; p < Ports; p++) begin : gen_hold_checks
    a_write_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        acc_req_valid_o[p] && !acc_req_ready_i[p] |=> acc_req_valid_o[p] && $stable(
        acc_req_row_o[p]
    ) && $stable(
        acc_req_wdata_o[p]
    ));
  end

  a_word_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) WordLanes == 4);
`endif

endmodule
