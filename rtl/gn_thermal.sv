// ============================================================================
// gn_thermal.sv : per-PU thermal levels and issue gate
// ============================================================================

module gn_thermal
  import gn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input gn_temp_t      temp_i,
    input gn_therm_cfg_t cfg_i,

    output gn_therm_state_t state_o,
    output logic            open_o,
    output logic            open_next_o,
    output logic            throttle_next_o,
    output logic            critical_o
);

  localparam int unsigned Levels = 3;
  localparam int unsigned PhaseBits = $clog2(ThermWindow);

  // ==========================================================================
  // Sample and threshold stage
  // ==========================================================================

  logic          [TempCodeBits-1:0] code_q;
  logic                             seen_q;
  gn_therm_cfg_t                    cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_q <= '0;
      seen_q <= 1'b0;
    end else if (temp_i.valid) begin
      code_q <= temp_i.code;
      seen_q <= 1'b1;
    end
  end

  // The register outputs cross the die, so every tile stages them once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= cfg_i;
    end
  end

  // ==========================================================================
  // Compare stage
  // ==========================================================================

  gn_therm_level_t [      Levels-1:0] levels;
  logic            [      Levels-1:0] at_set_q;
  logic            [      Levels-1:0] at_release_q;
  logic            [      Levels-1:0] enabled_q;
  logic                               seen_compare_q;
  logic            [TempCodeBits-1:0] code_compare_q;

  assign levels = {cfg_q.critical, cfg_q.throttle, cfg_q.warn};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_set_q       <= '0;
      at_release_q   <= '0;
      enabled_q      <= '0;
      seen_compare_q <= 1'b0;
      code_compare_q <= '0;
    end else begin
      for (int level = 0; level < Levels; level++) begin
        at_set_q[level]     <= ThermSetBits'(code_q) >= levels[level].set_code;
        at_release_q[level] <= code_q >= levels[level].release_code;
        enabled_q[level]    <= !levels[level].set_code[ThermSetBits-1];
      end
      seen_compare_q <= seen_q;
      code_compare_q <= code_q;
    end
  end

  // ==========================================================================
  // Flag stage
  // ==========================================================================

  logic [      Levels-1:0] flags_q;
  logic [      Levels-1:0] flags_d;
  logic                    change_q;
  logic                    seen_state_q;
  logic [TempCodeBits-1:0] code_state_q;

  assign flags_d = {Levels{seen_compare_q}} & enabled_q & (at_set_q | (flags_q & at_release_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q      <= '0;
      change_q     <= 1'b0;
      seen_state_q <= 1'b0;
      code_state_q <= '0;
    end else begin
      flags_q      <= flags_d;
      change_q     <= flags_d != flags_q;
      seen_state_q <= seen_compare_q;
      code_state_q <= code_compare_q;
    end
  end

  assign state_o.flags = '{warn: flags_q[0], throttle: flags_q[1], critical: flags_q[2]};
  assign state_o.change = change_q;
  assign state_o.seen = seen_state_q;
  assign state_o.code = code_state_q;
  assign critical_o = flags_q[2];

  // ==========================================================================
  // Window phase and gate
  // ==========================================================================

  logic [PhaseBits-1:0] phase_q;
  logic [PhaseBits-1:0] phase_next;
  logic                 open_q;

  assign phase_next = phase_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_next;
    end
  end

  // gate of the next cycle, from the next flags and the staged duty
  assign open_next_o = !flags_d[2] && (!flags_d[1] || ThermDutyBits'(phase_next) < cfg_q.duty);
  assign throttle_next_o = flags_d[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b1;
    end else begin
      open_q <= open_next_o;
    end
  end

  assign open_o = open_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_critical_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) critical_o |-> !open_o);

  a_throttle_duty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_o.flags.throttle && !critical_o && open_o |-> ThermDutyBits'(phase_q) < $past(
      cfg_q.duty
  ));

  a_flags_need_reading :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seen_state_q |-> flags_q == '0);

  a_change_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) change_q == (flags_q != $past(flags_q)));
`endif

endmodule
