// ============================================================================
// gn_thermal_tb.sv : flat-port harness around gn_thermal
// ============================================================================

module gn_thermal_tb
  import gn_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        temp_valid_i,
    input  logic [ 9:0] temp_code_i,
    input  logic [10:0] warn_set_i,
    input  logic [ 9:0] warn_release_i,
    input  logic [10:0] throttle_set_i,
    input  logic [ 9:0] throttle_release_i,
    input  logic [10:0] critical_set_i,
    input  logic [ 9:0] critical_release_i,
    input  logic [ 4:0] duty_i,
    output logic [ 2:0] flags_o,
    output logic        change_o,
    output logic        seen_o,
    output logic [ 9:0] code_o,
    output logic        open_o,
    output logic        open_next_o,
    output logic        throttle_next_o,
    output logic        critical_o
);

  gn_temp_t        temp;
  gn_therm_cfg_t   cfg;
  gn_therm_state_t state;

  assign temp.valid = temp_valid_i;
  assign temp.code = temp_code_i;
  assign cfg.warn = '{release_code: warn_release_i, set_code: warn_set_i};
  assign cfg.throttle = '{release_code: throttle_release_i, set_code: throttle_set_i};
  assign cfg.critical = '{release_code: critical_release_i, set_code: critical_set_i};
  assign cfg.duty = duty_i;

  gn_thermal u_thermal (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .temp_i         (temp),
      .cfg_i          (cfg),
      .state_o        (state),
      .open_o         (open_o),
      .open_next_o    (open_next_o),
      .throttle_next_o(throttle_next_o),
      .critical_o     (critical_o)
  );

  assign flags_o  = {state.flags.critical, state.flags.throttle, state.flags.warn};
  assign change_o = state.change;
  assign seen_o   = state.seen;
  assign code_o   = state.code;

endmodule
