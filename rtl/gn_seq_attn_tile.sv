// ============================================================================
// gn_seq_attn_tile.sv : attention tile order and slot holds
// ============================================================================

module gn_seq_attn_tile #(
    localparam int unsigned CtxBits   = 16,
    localparam int unsigned Slots     = 2,
    localparam int unsigned BlockBits = 7,
    localparam int unsigned StepBits  = 9
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               clear_i,
    input logic               start_i,
    input logic [CtxBits-1:0] ctx_i,

    // tile to the feed
    output logic                 tile_valid_o,
    input  logic                 tile_ready_i,
    output logic                 tile_pv_o,
    output logic [BlockBits-1:0] tile_block_o,
    output logic                 tile_slot_o,
    output logic [ StepBits-1:0] tile_steps_o,
    output logic                 tile_last_o,

    // a score slot is free once the pass has read it, a PV slot once the combine has
    input  logic [Slots-1:0] score_release_i,
    input  logic [Slots-1:0] pv_release_i,
    output logic             busy_o
);

  localparam int unsigned BlockShift = 8;
  localparam logic [StepBits-1:0] FullSteps = 9'd256;

  // ==========================================================================
  // Order: QK(0), then QK(b) and PV(b - 1), then PV(NB - 1)
  // ==========================================================================

  logic                 active_q;
  logic                 pv_q;
  logic [BlockBits-1:0] block_q;
  logic [BlockBits-1:0] last_block_q;
  logic [ StepBits-1:0] last_steps_q;
  logic [    Slots-1:0] score_busy_q;
  logic [    Slots-1:0] pv_busy_q;
  logic                 tile_fire;
  logic                 held;
  logic                 final_tile;

  logic [  BlockBits:0] blocks;
  logic [   StepBits:0] last_tokens;

  assign blocks      = (BlockBits + 1)'((17'(ctx_i) + 17'd255) >> BlockShift);
  assign last_tokens = (StepBits + 1)'(17'(ctx_i) - (17'(blocks - 1'b1) << BlockShift));

  assign final_tile  = pv_q && block_q == last_block_q;
  assign held        = pv_q ? pv_busy_q[block_q[0]] : score_busy_q[block_q[0]];
  assign tile_fire   = tile_valid_o && tile_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      pv_q         <= 1'b0;
      block_q      <= '0;
      last_block_q <= '0;
      last_steps_q <= '0;
    end else if (clear_i) begin
      active_q <= 1'b0;
    end else if (start_i) begin
      active_q     <= 1'b1;
      pv_q         <= 1'b0;
      block_q      <= '0;
      last_block_q <= BlockBits'(blocks - 1'b1);
      last_steps_q <= StepBits'((last_tokens + 1'b1) >> 1) << 1;
    end else if (tile_fire) begin
      if (final_tile) begin
        active_q <= 1'b0;
      end else if (!pv_q && block_q == '0) begin
        pv_q    <= last_block_q == '0;
        block_q <= (last_block_q == '0) ? '0 : BlockBits'(1);
      end else if (!pv_q) begin
        pv_q    <= 1'b1;
        block_q <= block_q - 1'b1;
      end else if (block_q + 1'b1 == last_block_q) begin
        block_q <= last_block_q;
      end else begin
        pv_q    <= 1'b0;
        block_q <= block_q + BlockBits'(2'd2);
      end
    end
  end

  // ==========================================================================
  // Slot holds
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      score_busy_q <= '0;
      pv_busy_q    <= '0;
    end else if (clear_i || start_i) begin
      score_busy_q <= '0;
      pv_busy_q    <= '0;
    end else begin
      score_busy_q <= (score_busy_q & ~score_release_i)
          | ((tile_fire && !pv_q) ? Slots'(1) << block_q[0] : '0);
      pv_busy_q <= (pv_busy_q & ~pv_release_i)
          | ((tile_fire && pv_q) ? Slots'(1) << block_q[0] : '0);
    end
  end

  assign tile_valid_o = active_q && !held;
  assign tile_pv_o    = pv_q;
  assign tile_block_o = block_q;
  assign tile_slot_o  = block_q[0];
  assign tile_steps_o = (block_q == last_block_q) ? last_steps_q : FullSteps;
  assign tile_last_o  = final_tile;
  assign busy_o       = active_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_release_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i || start_i)
      (score_release_i & ~score_busy_q) == '0 && (pv_release_i & ~pv_busy_q) == '0);

  a_no_issue_to_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      tile_fire |-> !(pv_q ? pv_busy_q[block_q[0]] : score_busy_q[block_q[0]]));

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) start_i |-> !active_q);
`endif

endmodule
