// ============================================================================
// gn_link_stage.sv : one router stream with its lane adders
// ============================================================================

module gn_link_stage
  import gn_pkg::*;
#(
    parameter type         flit_t    = gn_link_flit_t,
    parameter int unsigned LaneWidth = LaneBits
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              load_i,
    input  gn_link_role_e                     role_i,
    input  logic          [LinkBlockBits-1:0] blocks_i,
    input  gn_link_op_e                       op_i,
    input  logic                              epoch_i,
    input  logic                              stream_bit_i,
    input  logic                              in_valid_i,
    input  flit_t                             in_flit_i,
    output logic                              in_take_o,
    input  logic                              local_valid_i,
    input  flit_t                             local_flit_i,
    output logic                              local_take_o,
    output logic                              out_request_o,
    input  logic                              out_grant_i,
    output logic                              link_valid_o,
    output flit_t                             link_flit_o,
    output logic                              sink_valid_o,
    input  logic                              sink_ready_i,
    output flit_t                             sink_flit_o,
    output logic                              ended_o
);

  // ==========================================================================
  // Role decode
  // ==========================================================================

  logic uses_in;
  logic uses_local;
  logic uses_out;
  logic uses_sink;
  logic adds;

  always_comb begin
    uses_in    = 1'b0;
    uses_local = 1'b0;
    uses_out   = 1'b0;
    uses_sink  = 1'b0;
    case (role_i)
      LinkRoleSource: begin
        uses_local = 1'b1;
        uses_out   = 1'b1;
      end
      LinkRoleForward: begin
        uses_in  = 1'b1;
        uses_out = 1'b1;
      end
      LinkRoleAdd: begin
        uses_in    = 1'b1;
        uses_local = 1'b1;
        uses_out   = 1'b1;
      end
      LinkRoleCopy: begin
        uses_in   = 1'b1;
        uses_out  = 1'b1;
        uses_sink = 1'b1;
      end
      LinkRoleSink: begin
        uses_in   = 1'b1;
        uses_sink = 1'b1;
      end
      LinkRoleAddSink: begin
        uses_in    = 1'b1;
        uses_local = 1'b1;
        uses_sink  = 1'b1;
      end
      LinkRoleLoop: begin
        uses_local = 1'b1;
        uses_sink  = 1'b1;
      end
      default: ;
    endcase
  end

  assign adds = uses_in && uses_local;

  // ==========================================================================
  // Move condition
  // ==========================================================================

  logic [LinkBlockBits-1:0] blocks_done_q;
  logic                     link_valid_q;
  logic                     sink_valid_q;
  logic                     running;
  logic                     sink_free;
  logic                     operands_ready;
  logic                     move;

  assign running = blocks_done_q != blocks_i;
  assign sink_free = !sink_valid_q || sink_ready_i;
  assign operands_ready = running && (!uses_in || in_valid_i) &&
      (!uses_local || local_valid_i) && (!uses_sink || sink_free);

  assign out_request_o = operands_ready && uses_out;
  assign move = operands_ready && (!uses_out || out_grant_i);
  assign in_take_o = move && uses_in;
  assign local_take_o = move && uses_local;

  // ==========================================================================
  // Lane adders
  // ==========================================================================

  flit_t result;

  always_comb begin
    result        = uses_in ? in_flit_i : local_flit_i;
    result.poison = (uses_in && in_flit_i.poison) || (uses_local && local_flit_i.poison);
    if (adds) begin
      for (int lane = 0; lane < LinkLanes; lane++) begin
        result.data[lane*LaneWidth+:LaneWidth] = in_flit_i.data[lane*LaneWidth+:LaneWidth] +
            local_flit_i.data[lane*LaneWidth+:LaneWidth];
      end
    end
    result.op     = op_i;
    result.epoch  = epoch_i;
    result.stream = stream_bit_i;
  end

  // ==========================================================================
  // Stage register
  // ==========================================================================

  flit_t stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocks_done_q <= '0;
      link_valid_q  <= 1'b0;
      sink_valid_q  <= 1'b0;
    end else if (load_i) begin
      blocks_done_q <= '0;
      link_valid_q  <= 1'b0;
      sink_valid_q  <= 1'b0;
    end else begin
      if (move && result.last) begin
        blocks_done_q <= blocks_done_q + 1'b1;
      end
      link_valid_q <= move && uses_out;
      if (move && uses_sink) begin
        sink_valid_q <= 1'b1;
      end else if (sink_ready_i) begin
        sink_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (move) begin
      stage_q <= result;
    end
  end

  assign link_valid_o = link_valid_q;
  assign link_flit_o  = stage_q;
  assign sink_valid_o = sink_valid_q;
  assign sink_flit_o  = stage_q;
  assign ended_o      = !running && !link_valid_q && !sink_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_add_mask_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) move && adds |->
      local_flit_i.lane_mask == in_flit_i.lane_mask && local_flit_i.last == in_flit_i.last);

  a_no_load_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> ended_o);

  a_grant_only_on_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_grant_i |-> out_request_o);

  a_sink_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sink_valid_q && !sink_ready_i && !load_i |=> sink_valid_q && $stable(
      stage_q
  ));
`endif

endmodule
