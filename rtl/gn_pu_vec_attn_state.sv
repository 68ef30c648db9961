// ============================================================================
// gn_pu_vec_attn_state.sv : attention head state and block scalar step
// ============================================================================

module gn_pu_vec_attn_state
  import gn_pkg::*;
  import gn_vec_pkg::*;
  import gn_pu_vec_attn_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  gn_fp32_t                           scale_i,
    input  logic                               step_valid_i,
    output logic                               busy_o,
    input  logic            [AttnSlotBits-1:0] step_slot_i,
    input  gn_attn_score_t  [   AttnHeads-1:0] max_i,
    input  logic            [   AttnHeads-1:0] any_i,
    input  gn_attn_psum_t   [   AttnHeads-1:0] sum_i,
    input  logic            [   AttnSlots-1:0] release_i,
    output logic            [   AttnSlots-1:0] update_valid_o,
    output gn_attn_update_t [   AttnHeads-1:0] update_o      [AttnSlots],
    output logic            [   AttnHeads-1:0] empty_o,
    output gn_fp32_t        [   AttnHeads-1:0] l_o
);

  localparam int unsigned FactorDepth = Fix2fStages + FmulStages + SfuLatency;
  localparam int unsigned LDepth = FmulStages + SfuLatency;

  // Steps still in flight at a clear carry the old generation and are
  // dropped, so an aborted command never marks a slot of the next one.
  typedef struct packed {
    logic          gen;
    gn_attn_head_t head;
    gn_attn_sel_e  sel;
    logic          last;
  } tag_t;

  // ==========================================================================
  // Step acceptance
  // ==========================================================================

  logic                              busy_q;
  logic                              gen_q;
  logic           [AttnSlotBits-1:0] slot_q;
  logic           [   AttnSlots-1:0] full_q;
  gn_attn_score_t [   AttnHeads-1:0] step_max_q;
  logic           [   AttnHeads-1:0] step_any_q;
  gn_attn_psum_t  [   AttnHeads-1:0] step_sum_q;
  logic                              issue_q;
  gn_attn_head_t                     issue_head_q;
  logic                              step_accept;
  logic                              done;

  assign step_accept = step_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      gen_q        <= 1'b0;
      slot_q       <= '0;
      issue_q      <= 1'b0;
      issue_head_q <= '0;
    end else if (clear_i) begin
      busy_q       <= 1'b0;
      gen_q        <= !gen_q;
      issue_q      <= 1'b0;
      issue_head_q <= '0;
    end else begin
      if (step_accept) begin
        busy_q       <= 1'b1;
        slot_q       <= step_slot_i;
        issue_q      <= 1'b1;
        issue_head_q <= '0;
      end else if (issue_q) begin
        issue_head_q <= issue_head_q + 1'b1;
        if (issue_head_q == gn_attn_head_t'(AttnHeads - 1)) begin
          issue_q <= 1'b0;
        end
      end
      if (done) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_accept) begin
      step_max_q <= max_i;
      step_any_q <= any_i;
      step_sum_q <= sum_i;
    end
  end

  // ==========================================================================
  // Command scale, taken at the clear
  // ==========================================================================

  gn_fp32_t scale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_q <= '0;
    end else if (clear_i) begin
      scale_q <= scale_i;
    end
  end

  // ==========================================================================
  // Head state
  // ==========================================================================

  gn_attn_score_t [AttnHeads-1:0] m_q;
  logic           [AttnHeads-1:0] empty_q;
  gn_fp32_t       [AttnHeads-1:0] l_q;

  // ==========================================================================
  // Stage 1: operands of the head
  // ==========================================================================

  logic                           op_valid_q;
  gn_attn_head_t                  op_head_q;
  logic                           op_last_q;
  gn_attn_score_t                 op_block_max_q;
  gn_attn_score_t                 op_max_q;
  logic                           op_any_q;
  logic                           op_empty_q;
  gn_attn_psum_t                  op_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
      op_head_q  <= '0;
      op_last_q  <= 1'b0;
    end else begin
      op_valid_q <= issue_q && !clear_i;
      op_head_q  <= issue_head_q;
      op_last_q  <= issue_head_q == gn_attn_head_t'(AttnHeads - 1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_q) begin
      op_block_max_q <= step_max_q[issue_head_q];
      op_max_q       <= m_q[issue_head_q];
      op_any_q       <= step_any_q[issue_head_q];
      op_empty_q     <= empty_q[issue_head_q];
      op_sum_q       <= step_sum_q[issue_head_q];
    end
  end

  // ==========================================================================
  // Stage 2: choose the factor, update the maximum
  // ==========================================================================

  logic           grows;
  gn_attn_sel_e   sel;
  logic           sel_valid_q;
  tag_t           sel_tag_q;
  gn_attn_score_t sel_diff_q;
  gn_attn_psum_t  sel_sum_q;

  assign grows = op_block_max_q >= op_max_q;

  always_comb begin
    if (!op_any_q) begin
      sel = AttnKeep;
    end else if (op_empty_q) begin
      sel = AttnFirst;
    end else if (grows) begin
      sel = AttnAlpha;
    end else begin
      sel = AttnBeta;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
      m_q         <= '0;
      empty_q     <= '1;
    end else if (clear_i) begin
      sel_valid_q <= 1'b0;
      empty_q     <= '1;
    end else begin
      sel_valid_q <= op_valid_q;
      if (op_valid_q && (sel == AttnFirst || sel == AttnAlpha)) begin
        m_q[op_head_q] <= op_block_max_q;
      end
      if (op_valid_q && op_any_q) begin
        empty_q[op_head_q] <= 1'b0;
      end
    end
  end

  // both differences are at most zero
  always_ff @(posedge clk_i) begin
    if (op_valid_q) begin
      sel_tag_q <= '{gen: gen_q, head: op_head_q, sel: sel, last: op_last_q};
      sel_diff_q <= (sel == AttnAlpha) ? op_max_q - op_block_max_q :
          (sel == AttnBeta) ? op_block_max_q - op_max_q : '0;
      sel_sum_q <= op_sum_q;
    end
  end

  // ==========================================================================
  // Factor: EXP(FP32(difference) x SCALE)
  // ==========================================================================

  logic     diff_valid;
  gn_fp32_t diff_value;
  logic     scaled_valid;
  gn_fp32_t scaled;
  logic     factor_valid;
  gn_fp32_t factor;

  gn_vec_fix2f #(
      .LsbExpBits(AttnLsbExpBits)
  ) u_diff_fix2f (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (1'b1),
      .valid_i  (sel_valid_q),
      .fixed_i  (sel_diff_q),
      .lsb_exp_i(AttnLsbExpBits'(AttnScoreLsbExp)),
      .valid_o  (diff_valid),
      .value_o  (diff_value)
  );

  gn_vec_side_t unused_scale_side;

  gn_vec_fmul u_scale (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .en_i        (1'b1),
      .valid_i     (diff_valid),
      .a_i         (diff_value),
      .b_i         (scale_q),
      .exp_offset_i('0),
      .side_i      (SideExact),
      .sat_i       (1'b0),
      .valid_o     (scaled_valid),
      .product_o   (scaled),
      .side_o      (unused_scale_side)
  );

  gn_wide_t unused_wide;

  gn_vec_sfu u_exp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(scaled_valid),
      .op_i   (SfuExp),
      .a_i    (scaled),
      .b_i    ('0),
      .valid_o(factor_valid),
      .y_o    (factor),
      .wide_o (unused_wide)
  );

  // ==========================================================================
  // Block sum L
  // ==========================================================================

  logic     sum_fixed_valid;
  gn_fp32_t sum_fixed;
  logic     block_sum_valid;
  gn_fp32_t block_sum;

  gn_vec_fix2f #(
      .LsbExpBits(AttnLsbExpBits)
  ) u_sum_fix2f (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (1'b1),
      .valid_i  (sel_valid_q),
      .fixed_i  (LaneBits'(sel_sum_q)),
      .lsb_exp_i(AttnLsbExpBits'(AttnPLsbExp)),
      .valid_o  (sum_fixed_valid),
      .value_o  (sum_fixed)
  );

  gn_vec_delay #(
      .data_t(gn_fp32_t),
      .Depth (LDepth)
  ) u_sum_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sum_fixed_valid),
      .data_i (sum_fixed),
      .valid_o(block_sum_valid),
      .data_o (block_sum)
  );

  logic tag_valid;
  tag_t tag;

  gn_vec_delay #(
      .data_t(tag_t),
      .Depth (FactorDepth)
  ) u_tag_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sel_valid_q),
      .data_i (sel_tag_q),
      .valid_o(tag_valid),
      .data_o (tag)
  );

  // ==========================================================================
  // l update, one rounding
  // ==========================================================================

  gn_fp32_t fma_a;
  gn_fp32_t fma_b;
  gn_fp32_t fma_c;
  logic     l_valid;
  gn_fp32_t l_next;
  logic     l_tag_valid;
  tag_t     l_tag;

  always_comb begin
    unique case (tag.sel)
      AttnAlpha: begin
        fma_a = l_q[tag.head];
        fma_b = factor;
        fma_c = block_sum;
      end
      AttnBeta: begin
        fma_a = block_sum;
        fma_b = factor;
        fma_c = l_q[tag.head];
      end
      AttnFirst, AttnKeep: begin
        fma_a = block_sum;
        fma_b = Fp32One;
        fma_c = '0;
      end
    endcase
  end

  gn_vec_side_t unused_fma_side;

  gn_vec_fma u_fma (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .valid_i (factor_valid),
      .a_i     (fma_a),
      .b_i     (fma_b),
      .c_i     (fma_c),
      .valid_o (l_valid),
      .result_o(l_next),
      .side_o  (unused_fma_side)
  );

  gn_vec_delay #(
      .data_t(tag_t),
      .Depth (FmaStages)
  ) u_l_tag_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(tag_valid),
      .data_i (tag),
      .valid_o(l_tag_valid),
      .data_o (l_tag)
  );

  logic tag_live;
  logic l_live;

  assign tag_live = tag_valid && tag.gen == gen_q;
  assign l_live   = l_valid && l_tag.gen == gen_q;
  assign done     = l_live && l_tag.last;

  // ==========================================================================
  // Results
  // ==========================================================================

  gn_attn_update_t [AttnHeads-1:0] update_q[AttnSlots];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l_q    <= '0;
      full_q <= '0;
      for (int unsigned s = 0; s < AttnSlots; s++) begin
        update_q[s] <= '0;
      end
    end else if (clear_i) begin
      full_q <= '0;
    end else begin
      if (tag_live) begin
        update_q[slot_q][tag.head] <= '{sel: tag.sel, factor: factor};
      end
      if (l_live && l_tag.sel != AttnKeep) begin
        l_q[l_tag.head] <= l_next;
      end
      full_q <= (full_q & ~release_i) | (done ? AttnSlots'(1) << slot_q : '0);
    end
  end

  assign update_valid_o = full_q;
  assign update_o       = update_q;
  assign busy_o         = busy_q;
  assign empty_o        = empty_q;
  assign l_o            = l_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  step_when_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      step_valid_i |-> !busy_q && !full_q[step_slot_i]);

  release_only_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) (release_i & ~full_q) == '0);

  no_overwrite_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) tag_live |-> !full_q[slot_q]);

  factor_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) factor_valid == tag_valid);

  l_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) l_valid == l_tag_valid);

  sum_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_sum_valid == tag_valid);

  factor_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_valid && tag.sel inside {AttnAlpha, AttnBeta} |-> factor[31] == 1'b0
      && factor[30:0] <= Fp32One[30:0]);

  l_finite_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      l_valid && l_tag.sel != AttnKeep |-> l_next[31] == 1'b0 && l_next[30:23] != ExpAllOnes);
`endif

endmodule
