// ============================================================================
// gn_cmd_eng.sv : engine reset sequence of the command processor
// ============================================================================

module gn_cmd_eng
  import gn_cmd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic          eng_reset_i,
    input  logic          quiet_i,
    output gn_eng_state_e state_o
);

  gn_eng_state_e       state_q;
  logic          [1:0] settle_q;

  // at least three drain cycles before quiet counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= EngIdle;
      settle_q <= '0;
    end else begin
      case (state_q)
        EngIdle: begin
          settle_q <= '0;
          if (eng_reset_i) state_q <= EngCancel;
        end
        EngCancel: state_q <= EngDrain;
        EngDrain: begin
          if (settle_q != 2'd3) settle_q <= settle_q + 2'd1;
          if (quiet_i && settle_q == 2'd3) state_q <= EngClear;
        end
        default:   state_q <= EngIdle;
      endcase
    end
  end

  assign state_o = state_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_clear_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == EngClear |-> $past(
      state_q
  ) == EngDrain && $past(
      quiet_i
  ) && $past(
      settle_q
  ) == 2'd3);

  a_clear_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == EngClear |=> state_q == EngIdle);
`endif

endmodule
