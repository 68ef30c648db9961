// ============================================================================
// gn_pu_vec_attn_pword.sv : attention P words and their slot flags
// ============================================================================

module gn_pu_vec_attn_pword
  import gn_pkg::*;
  import gn_pu_vec_attn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input gn_attn_row_t base_row_i,

    // pass issues and the P values they return
    input  logic                          issue_i,
    input  logic                          issue_first_i,
    input  logic                          issue_last_i,
    input  logic       [AttnSlotBits-1:0] issue_slot_i,
    output logic                          space_o,
    input  logic                          p_valid_i,
    input  logic                          p_last_i,
    input  gn_attn_p_t [   AttnLanes-1:0] p_i,

    // activation buffer writes of whole words
    output logic                                          req_valid_o,
    input  logic                                          req_ready_i,
    output gn_attn_row_t                                  req_row_o,
    output logic         [              AttnBufBanks-1:0] req_banks_o,
    output logic         [AttnBufBanks*AttnBankLanes-1:0] req_lanes_o,
    output logic         [ AttnBufBanks*AttnBankBits-1:0] req_wdata_o,

    // array reads of P
    output logic           [   AttnSlots-1:0] free_o,
    output gn_attn_count_t [   AttnSlots-1:0] words_o,
    input  logic           [   AttnSlots-1:0] release_i,
    input  logic                              read_i,
    input  logic           [AttnSlotBits-1:0] read_slot_i,
    input  gn_attn_word_t                     read_word_i
);

  localparam int unsigned GroupCredits = 2;
  localparam int unsigned CreditBits = 2;
  localparam int unsigned IssueBits = $clog2(AttnWordIssues);

  typedef logic [AttnBankBits-1:0] word_t;

  typedef struct packed {
    logic [AttnSlotBits-1:0] slot;
    gn_attn_word_t           word;
    word_t [AttnHeads-1:0]   data;
  } group_t;

  // ==========================================================================
  // Credits: groups between the issue that ends them and their last write
  // ==========================================================================

  // A group ends at every 16th issue of a block and at its last issue. The
  // pass holds its issues while two groups are outstanding, so the queue of
  // two groups below never overflows however slowly the writes are granted.
  logic [CreditBits-1:0] groups_q;
  logic [ IssueBits-1:0] issue_count_q;
  logic                  issue_ends;
  logic                  group_written;

  assign issue_ends = issue_i && (issue_last_i
      || (issue_first_i ? IssueBits'(0) : issue_count_q) == IssueBits'(AttnWordIssues - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      groups_q      <= '0;
      issue_count_q <= '0;
    end else if (clear_i) begin
      groups_q      <= '0;
      issue_count_q <= '0;
    end else begin
      groups_q <= groups_q + CreditBits'(issue_ends) - CreditBits'(group_written);
      if (issue_i) begin
        issue_count_q <= issue_last_i ? '0 : (issue_first_i ? IssueBits'(1) : issue_count_q + 1'b1);
      end
    end
  end

  assign space_o = groups_q < CreditBits'(GroupCredits);

  // ==========================================================================
  // Word assembly, two tokens of every head per P issue
  // ==========================================================================

  logic          [   IssueBits-1:0] fill_q;
  gn_attn_word_t                    fill_word_q;
  logic          [AttnSlotBits-1:0] done_slot_q;
  gn_attn_word_t                    done_word_q;
  word_t         [   AttnHeads-1:0] fill_data_q;
  logic                             fill_done;
  group_t                           fill_group;
  logic          [AttnSlotBits-1:0] open_slot_q;

  // the slot of the open pass block, P values come back in issue order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_slot_q <= '0;
    end else if (issue_i && issue_first_i) begin
      open_slot_q <= issue_slot_i;
    end
  end

  assign fill_done = p_valid_i && (p_last_i || fill_q == IssueBits'(AttnWordIssues - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q      <= '0;
      fill_word_q <= '0;
      done_slot_q <= '0;
      done_word_q <= '0;
    end else if (clear_i) begin
      fill_q      <= '0;
      fill_word_q <= '0;
    end else if (p_valid_i) begin
      if (fill_done) begin
        fill_q      <= '0;
        fill_word_q <= p_last_i ? '0 : fill_word_q + 1'b1;
        done_slot_q <= open_slot_q;
        done_word_q <= fill_word_q;
      end else begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  // a word cut short by the end of the block is padded with P = 0
  always_ff @(posedge clk_i) begin
    if (p_valid_i) begin
      for (int unsigned h = 0; h < AttnHeads; h++) begin
        for (int unsigned t = 0; t < AttnWordIssues; t++) begin
          if (IssueBits'(t) == fill_q) begin
            for (int unsigned k = 0; k < AttnTokensPerIssue; k++) begin
              fill_data_q[h][(t*AttnTokensPerIssue+k)*Fp8Bits+:Fp8Bits] <= p_i[k*AttnHeads+h];
            end
          end else if (IssueBits'(t) > fill_q && fill_done) begin
            fill_data_q[h][t*AttnTokensPerIssue*Fp8Bits+:AttnTokensPerIssue*Fp8Bits] <= '0;
          end
        end
      end
    end
  end

  logic fill_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_ready_q <= 1'b0;
    end else begin
      fill_ready_q <= fill_done && !clear_i;
    end
  end

  assign fill_group = '{slot: done_slot_q, word: done_word_q, data: fill_data_q};

  // ==========================================================================
  // Group queue and writes, one head per grant
  // ==========================================================================

  group_t        [GroupCredits-1:0] group_q;
  logic          [GroupCredits-1:0] group_valid_q;
  logic                             head_q;
  logic                             tail_q;
  gn_attn_head_t                    write_head_q;
  group_t                           out_group;
  logic                             write_done;

  assign out_group     = group_q[head_q];
  assign write_done    = req_valid_o && req_ready_i;
  assign group_written = write_done && write_head_q == gn_attn_head_t'(AttnHeads - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= '0;
      head_q        <= 1'b0;
      tail_q        <= 1'b0;
      write_head_q  <= '0;
    end else if (clear_i) begin
      group_valid_q <= '0;
      head_q        <= 1'b0;
      tail_q        <= 1'b0;
      write_head_q  <= '0;
    end else begin
      if (fill_ready_q) begin
        group_valid_q[tail_q] <= 1'b1;
        tail_q                <= !tail_q;
      end
      if (write_done) begin
        write_head_q <= write_head_q + 1'b1;
        if (group_written) begin
          group_valid_q[head_q] <= 1'b0;
          head_q                <= !head_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_ready_q) begin
      group_q[tail_q] <= fill_group;
    end
  end

  gn_attn_row_t base_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_row_q <= '0;
    end else if (clear_i) begin
      base_row_q <= base_row_i;
    end
  end

  assign req_valid_o = group_valid_q[head_q];
  assign req_row_o   = base_row_q + gn_attn_row_t'({out_group.slot, write_head_q});
  assign req_banks_o = AttnBufBanks'(1) << out_group.word;

  always_comb begin
    req_lanes_o = '0;
    req_wdata_o = '0;
    for (int unsigned b = 0; b < AttnBufBanks; b++) begin
      if (gn_attn_word_t'(b) == out_group.word) begin
        req_lanes_o[b*AttnBankLanes+:AttnBankLanes] = '1;
        req_wdata_o[b*AttnBankBits+:AttnBankBits]   = out_group.data[write_head_q];
      end
    end
  end

  // ==========================================================================
  // Slot flags
  // ==========================================================================

  logic           [AttnSlots-1:0]                busy_q;
  gn_attn_count_t [AttnSlots-1:0][AttnHeads-1:0] written_q;
  gn_attn_count_t [AttnSlots-1:0]                words_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      written_q <= '0;
      words_q   <= '0;
    end else if (clear_i) begin
      busy_q    <= '0;
      written_q <= '0;
      words_q   <= '0;
    end else begin
      for (int unsigned s = 0; s < AttnSlots; s++) begin
        if (release_i[s]) begin
          busy_q[s]    <= 1'b0;
          written_q[s] <= '0;
          words_q[s]   <= '0;
        end else if (issue_i && issue_first_i && issue_slot_i == AttnSlotBits'(s)) begin
          busy_q[s] <= 1'b1;
        end
      end
      if (write_done) begin
        written_q[out_group.slot][write_head_q] <= written_q[out_group.slot][write_head_q] + 1'b1;
        if (group_written) begin
          words_q[out_group.slot] <= words_q[out_group.slot] + 1'b1;
        end
      end
    end
  end

  assign free_o  = ~busy_q;
  assign words_o = words_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  claim_free_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      issue_i && issue_first_i |-> !busy_q[issue_slot_i]);

  issue_with_space_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) issue_i |-> space_o);

  groups_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      groups_q <= CreditBits'(GroupCredits));

  queue_not_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      fill_ready_q |-> !group_valid_q[tail_q]);

  no_read_before_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      read_i |-> busy_q[read_slot_i] && words_q[read_slot_i] > gn_attn_count_t'(read_word_i));

  no_write_to_released_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      write_done |-> busy_q[out_group.slot] && !release_i[out_group.slot]);

  release_only_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) (release_i & ~busy_q) == '0);

  heads_in_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      write_done |-> written_q[out_group.slot][write_head_q] == words_q[out_group.slot]);

  req_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_row_o
  ) && $stable(
      req_banks_o
  ));
`endif

endmodule
