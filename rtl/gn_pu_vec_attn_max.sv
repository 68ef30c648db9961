// ============================================================================
// gn_pu_vec_attn_max.sv : attention block maximum on the score writes
// ============================================================================

module gn_pu_vec_attn_max
  import gn_pkg::*;
  import gn_pu_vec_attn_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              clear_i,
    input  logic                              valid_i,
    input  logic                              first_i,
    input  logic                              last_i,
    input  logic           [AttnSlotBits-1:0] slot_i,
    input  gn_attn_token_t                    token_i,
    input  gn_attn_score_t [   AttnHeads-1:0] score_i,
    input  gn_attn_token_t [   AttnHeads-1:0] length_i,
    output logic           [   AttnSlots-1:0] done_o,
    output gn_attn_score_t [   AttnHeads-1:0] max_o   [AttnSlots],
    output logic           [   AttnHeads-1:0] any_o   [AttnSlots]
);

  // ==========================================================================
  // Input stage
  // ==========================================================================

  logic                              in_valid_q;
  logic                              in_first_q;
  logic                              in_last_q;
  logic           [AttnSlotBits-1:0] in_slot_q;
  logic           [   AttnHeads-1:0] in_keep_q;
  gn_attn_score_t [   AttnHeads-1:0] in_score_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_last_q  <= 1'b0;
      in_slot_q  <= '0;
      in_keep_q  <= '0;
    end else if (clear_i) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_last_q  <= 1'b0;
    end else begin
      in_valid_q <= valid_i;
      in_first_q <= valid_i && first_i;
      in_last_q  <= valid_i && last_i;
      if (valid_i) begin
        in_slot_q <= slot_i;
        for (int unsigned h = 0; h < AttnHeads; h++) begin
          in_keep_q[h] <= token_i < length_i[h];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      in_score_q <= score_i;
    end
  end

  // ==========================================================================
  // Running maximum of the open block
  // ==========================================================================

  gn_attn_score_t [AttnHeads-1:0] run_max_q;
  logic           [AttnHeads-1:0] run_any_q;
  gn_attn_score_t [AttnHeads-1:0] next_max;
  logic           [AttnHeads-1:0] next_any;

  always_comb begin
    for (int unsigned h = 0; h < AttnHeads; h++) begin
      next_any[h] = in_keep_q[h] || (run_any_q[h] && !in_first_q);
      if (in_keep_q[h] && (in_first_q || !run_any_q[h] || in_score_q[h] > run_max_q[h])) begin
        next_max[h] = in_score_q[h];
      end else begin
        next_max[h] = run_max_q[h];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_any_q <= '0;
      run_max_q <= '0;
    end else if (in_valid_q) begin
      run_any_q <= next_any;
      run_max_q <= next_max;
    end
  end

  // ==========================================================================
  // Results per score slot
  // ==========================================================================

  logic [AttnSlots-1:0] done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      for (int unsigned s = 0; s < AttnSlots; s++) begin
        max_o[s] <= '0;
        any_o[s] <= '0;
      end
    end else begin
      done_q <= '0;
      if (in_last_q) begin
        done_q[in_slot_q] <= 1'b1;
        max_o[in_slot_q]  <= next_max;
        any_o[in_slot_q]  <= next_any;
      end
    end
  end

  assign done_o = done_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (clear_i) begin
      open_q <= 1'b0;
    end else if (valid_i) begin
      open_q <= !last_i;
    end
  end

  block_framed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      valid_i |-> first_i == !open_q);

  slot_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      valid_i && !first_i && in_valid_q |-> slot_i == in_slot_q);

  done_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(done_o));
`endif

endmodule
