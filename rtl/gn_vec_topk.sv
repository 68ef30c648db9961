// ============================================================================
// gn_vec_topk.sv : streaming top-k of expert logit pairs
// ============================================================================

module gn_vec_topk
  import gn_vec_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    output logic                              ready_o,
    input  logic                              start_i,
    input  logic           [   TopkKBits-1:0] k_i,
    input  logic                              cand_valid_i,
    input  gn_topk_cand_t                     cand_i,
    input  logic                              end_i,
    output logic                              res_valid_o,
    input  logic                              res_ready_i,
    output logic           [   TopkKBits-1:0] res_k_o,
    output logic           [TopkRankBits-1:0] res_ranked_o,
    output gn_topk_entry_t [ TopkEntries-1:0] res_entry_o
);

  // ==========================================================================
  // Pair order
  // ==========================================================================

  // unsigned image of one word, -0 below +0
  function automatic logic [Fp32Bits-1:0] topk_word_key(input gn_fp32_t word);
    return word[31] ? ~word : {1'b1, word[30:0]};
  endfunction

  // a NaN s maps below every number
  function automatic logic [TopkKeyBits-1:0] topk_key(input gn_fp32_t s, input gn_fp32_t e);
    if (fp32_is_nan(s[30:0])) return '0;
    return {topk_word_key(s), topk_word_key(e)};
  endfunction

  // rank order, equal pairs to the lower index
  function automatic logic topk_above(input gn_topk_entry_t a, input gn_topk_entry_t b);
    logic [TopkKeyBits-1:0] a_key;
    logic [TopkKeyBits-1:0] b_key;
    a_key = topk_key(a.s, a.e);
    b_key = topk_key(b.s, b.e);
    return a_key > b_key || (a_key == b_key && a.index < b.index);
  endfunction

  // ==========================================================================
  // Input stage
  // ==========================================================================

  logic                           advance;
  logic                           head_full_q;
  logic                           next_full_q;

  logic                           in_start_q;
  logic                           in_cand_q;
  logic                           in_end_q;
  logic           [TopkKBits-1:0] in_k_q;
  gn_topk_entry_t                 in_entry_q;

  logic                           cand_ranked;

  // A row end waits here while both result registers are held, and every
  // input waits with it. The wait is taken from flops only, so that ready_o
  // has no path from res_ready_i.
  assign advance = !(in_end_q && head_full_q && next_full_q);
  assign ready_o = advance;

  assign cand_ranked = cand_valid_i && !cand_i.masked && cand_i.s != Fp32NegInf;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_start_q <= 1'b0;
      in_cand_q  <= 1'b0;
      in_end_q   <= 1'b0;
      in_k_q     <= '0;
    end else if (advance) begin
      in_start_q <= start_i;
      in_cand_q  <= cand_ranked;
      in_end_q   <= end_i;
      if (start_i) in_k_q <= k_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && cand_ranked) begin
      in_entry_q <= '{s: cand_i.s, e: cand_i.e, index: cand_i.index};
    end
  end

  // ==========================================================================
  // Sorted register file
  // ==========================================================================

  gn_topk_entry_t [TopkEntries-1:0] live_q;
  logic           [TopkEntries-1:0] live_valid_q;
  logic           [  TopkKBits-1:0] live_k_q;

  logic           [TopkEntries-1:0] base_valid;
  logic           [TopkEntries-1:0] above;
  gn_topk_entry_t [TopkEntries-1:0] live_next;
  logic           [TopkEntries-1:0] valid_next;
  logic           [  TopkKBits-1:0] k_next;

  // a row start empties the file for its own first candidate
  assign base_valid = in_start_q ? '0 : live_valid_q;
  assign k_next = in_start_q ? in_k_q : live_k_q;

  // compare and shift
  always_comb begin
    for (int unsigned j = 0; j < TopkEntries; j++) begin
      above[j] = !base_valid[j] || topk_above(in_entry_q, live_q[j]);
    end
    for (int unsigned j = 0; j < TopkEntries; j++) begin
      live_next[j]  = live_q[j];
      valid_next[j] = base_valid[j];
      if (in_cand_q && above[j]) begin
        if (j == 0 || !above[j-1]) begin
          live_next[j]  = in_entry_q;
          valid_next[j] = 1'b1;
        end else begin
          live_next[j]  = live_q[j-1];
          valid_next[j] = base_valid[j-1];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_valid_q <= '0;
      live_k_q     <= '0;
    end else if (advance) begin
      live_valid_q <= valid_next;
      live_k_q     <= k_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && in_cand_q) begin
      live_q <= live_next;
    end
  end

  // ==========================================================================
  // Result registers
  // ==========================================================================

  typedef struct packed {
    logic [TopkKBits-1:0]             k;
    logic [TopkRankBits-1:0]          ranked;
    gn_topk_entry_t [TopkEntries-1:0] entry;
  } result_t;

  logic    [TopkRankBits-1:0] filled;
  logic                       res_load;
  logic                       res_take;
  logic                       head_keep;
  result_t                    res_new;
  result_t                    head_q;
  result_t                    next_q;
  result_t                    head_next;
  result_t                    next_next;
  logic                       head_full_next;
  logic                       next_full_next;

  always_comb begin
    filled = '0;
    for (int unsigned j = 0; j < TopkEntries; j++) begin
      if (valid_next[j]) filled = TopkRankBits'(j + 1);
    end
  end

  assign res_new.k      = k_next;
  assign res_new.ranked = (k_next < filled) ? k_next : filled;
  assign res_new.entry  = live_next;

  assign res_load       = advance && in_end_q;
  assign res_take       = head_full_q && res_ready_i;
  assign head_keep      = head_full_q && !res_take;

  // two-entry queue, the head is presented
  always_comb begin
    head_next      = head_q;
    next_next      = next_q;
    head_full_next = head_full_q;
    next_full_next = next_full_q;
    if (head_keep) begin
      if (res_load) begin
        next_next      = res_new;
        next_full_next = 1'b1;
      end
    end else if (next_full_q) begin
      // no row end is taken while both entries are held
      head_next      = next_q;
      next_full_next = 1'b0;
    end else begin
      head_next      = res_new;
      head_full_next = res_load;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_full_q <= 1'b0;
      next_full_q <= 1'b0;
    end else begin
      head_full_q <= head_full_next;
      next_full_q <= next_full_next;
    end
  end

  always_ff @(posedge clk_i) begin
    head_q <= head_next;
    next_q <= next_next;
  end

  assign res_valid_o  = head_full_q;
  assign res_k_o      = head_q.k;
  assign res_ranked_o = head_q.ranked;
  assign res_entry_o  = head_q.entry;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  k_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i && ready_o |-> k_i != '0 && k_i <= TopkKBits'(TopkEntries));

  live_prefix_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (live_valid_q & (live_valid_q + 1'b1)) == '0);

  ready_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ready_o |-> in_end_q && head_full_q && next_full_q);

  load_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_load |-> !(head_full_q && next_full_q));

  queue_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_full_q |-> head_full_q);

  result_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid_o && !res_ready_i |=> res_valid_o && $stable(
      res_entry_o
  ) && $stable(
      res_ranked_o
  ));

  ranked_in_k_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_o |-> res_ranked_o <= res_k_o);

  for (genvar j = 1; j < TopkEntries; j++) begin : g_order
    live_sorted_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) live_valid_q[j] |-> topk_above(
        live_q[j-1], live_q[j]
    ));
  end
`endif

endmodule
