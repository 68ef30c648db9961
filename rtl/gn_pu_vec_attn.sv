// ============================================================================
// gn_pu_vec_attn.sv : attention block step of the vector core
// ============================================================================

module gn_pu_vec_attn
  import gn_pkg::*;
  import gn_vec_pkg::*;
  import gn_pu_vec_attn_pkg::*;
#(
    parameter type tag_t = logic [15:0]
) (
    input logic clk_i,
    input logic rst_ni,

    // command
    input logic                           clear_i,
    input gn_fp32_t                       scale_i,
    input gn_fp32_t                       v_scale_i,
    input gn_fp32_t                       out_scale_i,
    input gn_ofmt_e                       ofmt_i,
    input gn_attn_token_t [AttnHeads-1:0] length_i,

    // score writes
    input  logic                              score_valid_i,
    input  logic                              score_first_i,
    input  logic                              score_last_i,
    input  logic           [AttnSlotBits-1:0] score_slot_i,
    input  gn_attn_token_t                    score_token_i,
    input  gn_attn_score_t [   AttnHeads-1:0] score_i,
    output logic           [   AttnSlots-1:0] score_done_o,

    // P pass
    output logic                              pass_ready_o,
    output logic                              pass_space_o,
    input  logic                              pass_valid_i,
    input  logic                              pass_first_i,
    input  logic                              pass_last_i,
    input  logic           [AttnSlotBits-1:0] pass_slot_i,
    input  gn_attn_token_t                    pass_token_i,
    input  gn_attn_score_t [   AttnLanes-1:0] pass_score_i,
    output logic                              p_valid_o,
    output logic                              p_last_o,
    output gn_attn_p_t     [   AttnLanes-1:0] p_o,

    // P words in the activation buffer
    input  gn_attn_row_t                                    p_base_row_i,
    output logic                                            p_req_valid_o,
    input  logic                                            p_req_ready_i,
    output gn_attn_row_t                                    p_req_row_o,
    output logic           [              AttnBufBanks-1:0] p_req_banks_o,
    output logic           [AttnBufBanks*AttnBankLanes-1:0] p_req_lanes_o,
    output logic           [ AttnBufBanks*AttnBankBits-1:0] p_req_wdata_o,
    output logic           [                 AttnSlots-1:0] p_free_o,
    output gn_attn_count_t [                 AttnSlots-1:0] p_words_o,
    input  logic           [                 AttnSlots-1:0] p_release_i,
    input  logic                                            p_read_i,
    input  logic           [              AttnSlotBits-1:0] p_read_slot_i,
    input  gn_attn_word_t                                   p_read_word_i,

    // combine
    output logic           [   AttnSlots-1:0] update_valid_o,
    input  logic           [   AttnSlots-1:0] update_release_i,
    input  logic                              comb_valid_i,
    input  logic           [AttnSlotBits-1:0] comb_slot_i,
    input  gn_attn_head_t                     comb_head_i,
    input  tag_t                              comb_tag_i,
    input  gn_attn_score_t [   AttnLanes-1:0] comb_pv_i,
    input  gn_fp32_t       [   AttnLanes-1:0] comb_out_i,
    output logic                              comb_valid_o,
    output logic                              comb_write_o,
    output tag_t                              comb_tag_o,
    output gn_fp32_t       [   AttnLanes-1:0] comb_out_o,

    // final pass
    output logic                          state_idle_o,
    input  logic                          final_start_i,
    output logic                          final_ready_o,
    input  logic                          final_valid_i,
    input  gn_attn_head_t                 final_head_i,
    input  tag_t                          final_tag_i,
    input  gn_fp32_t      [AttnLanes-1:0] final_out_i,
    output logic                          final_valid_o,
    output tag_t                          final_tag_o,
    output gn_fp32_t      [AttnLanes-1:0] final_code_o
);

  // ==========================================================================
  // Block maximum on the score writes
  // ==========================================================================

  gn_attn_score_t [AttnHeads-1:0] block_max[AttnSlots];
  logic           [AttnHeads-1:0] block_any[AttnSlots];

  gn_pu_vec_attn_max u_max (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_i),
      .valid_i (score_valid_i),
      .first_i (score_first_i),
      .last_i  (score_last_i),
      .slot_i  (score_slot_i),
      .token_i (score_token_i),
      .score_i (score_i),
      .length_i(length_i),
      .done_o  (score_done_o),
      .max_o   (block_max),
      .any_o   (block_any)
  );

  // ==========================================================================
  // P pass
  // ==========================================================================

  logic [AttnLanes-1:0] keep;

  // lane l holds head l mod 8 of token pass_token_i + l / 8
  always_comb begin
    for (int unsigned l = 0; l < AttnLanes; l++) begin
      keep[l] = pass_token_i + gn_attn_token_t'(l / AttnHeads) < length_i[l%AttnHeads];
    end
  end

  // Issues still in flight at a clear carry the old generation and are
  // dropped at the outputs, so an aborted block never steps the next command.
  logic                          gen_q;
  logic                          p_valid;
  logic                          p_gen;
  logic                          sum_valid;
  logic                          sum_gen;
  logic                          sum_live;
  gn_attn_psum_t [AttnHeads-1:0] sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= 1'b0;
    end else if (clear_i) begin
      gen_q <= !gen_q;
    end
  end

  gn_pu_vec_attn_p u_p (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .scale_i    (scale_i),
      .valid_i    (pass_valid_i),
      .gen_i      (gen_q),
      .first_i    (pass_first_i),
      .last_i     (pass_last_i),
      .max_i      (block_max[pass_slot_i]),
      .score_i    (pass_score_i),
      .keep_i     (keep),
      .valid_o    (p_valid),
      .gen_o      (p_gen),
      .last_o     (p_last_o),
      .p_o        (p_o),
      .sum_valid_o(sum_valid),
      .sum_gen_o  (sum_gen),
      .sum_o      (sum)
  );

  assign p_valid_o = p_valid && p_gen == gen_q;

  gn_pu_vec_attn_pword u_pword (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .base_row_i   (p_base_row_i),
      .issue_i      (pass_valid_i),
      .issue_first_i(pass_first_i),
      .issue_last_i (pass_last_i),
      .issue_slot_i (pass_slot_i),
      .space_o      (pass_space_o),
      .p_valid_i    (p_valid_o),
      .p_last_i     (p_last_o),
      .p_i          (p_o),
      .req_valid_o  (p_req_valid_o),
      .req_ready_i  (p_req_ready_i),
      .req_row_o    (p_req_row_o),
      .req_banks_o  (p_req_banks_o),
      .req_lanes_o  (p_req_lanes_o),
      .req_wdata_o  (p_req_wdata_o),
      .free_o       (p_free_o),
      .words_o      (p_words_o),
      .release_i    (p_release_i),
      .read_i       (p_read_i),
      .read_slot_i  (p_read_slot_i),
      .read_word_i  (p_read_word_i)
  );
  assign sum_live = sum_valid && sum_gen == gen_q;

  // ==========================================================================
  // Step request of the passed block
  // ==========================================================================

  // One block at a time is between its first pass issue and its step, so the
  // sums never overtake a step that waits for its factor slot.
  logic                              open_q;
  gn_attn_score_t [   AttnHeads-1:0] pass_max_q;
  logic           [   AttnHeads-1:0] pass_any_q;
  logic                              step_q;
  logic           [AttnSlotBits-1:0] step_slot_q;
  logic                              step_ready;
  logic                              step_accept;
  gn_attn_psum_t  [   AttnHeads-1:0] step_sum_q;

  assign pass_ready_o = !open_q;
  logic step_busy;

  assign state_idle_o = !step_busy;

  assign step_ready   = !step_busy && !update_valid_o[step_slot_q];
  assign step_accept  = step_q && step_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      step_q      <= 1'b0;
      step_slot_q <= '0;
      pass_any_q  <= '0;
    end else if (clear_i) begin
      open_q <= 1'b0;
      step_q <= 1'b0;
    end else begin
      if (pass_valid_i && pass_first_i) begin
        open_q      <= 1'b1;
        step_slot_q <= pass_slot_i;
        pass_any_q  <= block_any[pass_slot_i];
      end else if (step_accept) begin
        open_q <= 1'b0;
      end
      if (sum_live) begin
        step_q <= 1'b1;
      end else if (step_accept) begin
        step_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_valid_i && pass_first_i) begin
      pass_max_q <= block_max[pass_slot_i];
    end
    if (sum_live) begin
      step_sum_q <= sum;
    end
  end

  // ==========================================================================
  // Head state
  // ==========================================================================

  gn_attn_update_t [AttnHeads-1:0] update   [AttnSlots];
  logic            [AttnHeads-1:0] empty;
  gn_fp32_t        [AttnHeads-1:0] head_sum;

  gn_pu_vec_attn_state u_state (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .scale_i       (scale_i),
      .step_valid_i  (step_accept),
      .busy_o        (step_busy),
      .step_slot_i   (step_slot_q),
      .max_i         (pass_max_q),
      .any_i         (pass_any_q),
      .sum_i         (step_sum_q),
      .release_i     (update_release_i),
      .update_valid_o(update_valid_o),
      .update_o      (update),
      .empty_o       (empty),
      .l_o           (head_sum)
  );

  // ==========================================================================
  // Combine
  // ==========================================================================

  gn_pu_vec_attn_comb #(
      .tag_t(tag_t)
  ) u_comb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (comb_valid_i),
      .tag_i   (comb_tag_i),
      .update_i(update[comb_slot_i][comb_head_i]),
      .pv_i    (comb_pv_i),
      .out_i   (comb_out_i),
      .valid_o (comb_valid_o),
      .write_o (comb_write_o),
      .tag_o   (comb_tag_o),
      .out_o   (comb_out_o)
  );

  // ==========================================================================
  // Final pass
  // ==========================================================================

  gn_pu_vec_attn_out #(
      .tag_t(tag_t)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ofmt_i     (ofmt_i),
      .v_scale_i  (v_scale_i),
      .out_scale_i(out_scale_i),
      .start_i    (final_start_i),
      .empty_i    (empty),
      .l_i        (head_sum),
      .ready_o    (final_ready_o),
      .valid_i    (final_valid_i),
      .head_i     (final_head_i),
      .tag_i      (final_tag_i),
      .out_i      (final_out_i),
      .valid_o    (final_valid_o),
      .tag_o      (final_tag_o),
      .code_o     (final_code_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [AttnSlots-1:0] max_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_held_q <= '0;
    end else if (clear_i) begin
      max_held_q <= '0;
    end else begin
      max_held_q <= (max_held_q | score_done_o)
          & ~((pass_valid_i && pass_first_i) ? AttnSlots'(1) << pass_slot_i : '0);
    end
  end

  pass_after_scores_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      pass_valid_i && pass_first_i |-> max_held_q[pass_slot_i] || score_done_o[pass_slot_i]);

  score_slot_released_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      score_valid_i && score_first_i |-> !max_held_q[score_slot_i]);

  pass_first_when_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      pass_valid_i && pass_first_i |-> pass_ready_o);

  pass_inside_block_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      pass_valid_i && !pass_first_i |-> open_q && pass_slot_i == step_slot_q);

  sum_not_lost_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) sum_live |-> !step_q);

  combine_after_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      comb_valid_i |-> update_valid_o[comb_slot_i]);

  final_after_steps_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      final_start_i |-> state_idle_o && !open_q);
`endif

endmodule
