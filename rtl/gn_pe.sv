// ============================================================================
// gn_pe.sv : INT8/FP8 processing element with stationary and drain
// ============================================================================

module gn_pe
  import gn_pkg::*;
#(
    localparam int unsigned ByteBits = 8
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // wavefront from above
    input  logic                       wave_valid_i,
    input  logic                       wave_is_mode_i,
    input  logic                       wave_fp8_i,
    input  logic                       wave_first_i,
    input  logic                       wave_last_i,
    input  gn_shape_e                  wave_shape_i,
    input  logic        [ByteBits-1:0] weight_i,
    output logic                       wave_valid_o,
    output logic                       wave_is_mode_o,
    output logic                       wave_fp8_o,
    output logic                       wave_first_o,
    output logic                       wave_last_o,
    output gn_shape_e                  wave_shape_o,
    output logic        [ByteBits-1:0] weight_o,
    // activation from the left
    input  logic        [ByteBits-1:0] act_i,
    output logic        [ByteBits-1:0] act_o,
    // partial sum from the left
    input  logic signed [ AccBits-1:0] psum_i,
    output logic signed [ AccBits-1:0] acc_o,
    // stationary shadow chain
    input  logic                       stat_shift_i,
    input  logic        [ByteBits-1:0] stat_i,
    output logic        [ByteBits-1:0] stat_o,
    // capture and drain chain
    input  logic                       drain_shift_i,
    input  logic                       drain_load_i,
    input  logic signed [ AccBits-1:0] drain_i,
    output logic signed [ AccBits-1:0] drain_o
);

  localparam int unsigned ProdBits = 2 * ByteBits;
  localparam int unsigned ExpBits = 4;
  localparam int unsigned ShiftBits = 5;
  localparam int unsigned SigBits = 4;

  typedef logic [ByteBits-1:0] byte_t;
  typedef logic signed [ByteBits-1:0] operand_t;
  typedef logic [ExpBits-1:0] exp_t;
  typedef logic signed [AccBits-1:0] acc_t;
  typedef logic [ShiftBits-1:0] shift_t;

  // ==========================================================================
  // Operand decode
  // ==========================================================================

  // FP8 codes become a signed significand and an exponent of at least 1, so
  // the product is sig * sig * 2^(exp + exp - 2) in units of 2^-18.
  function automatic operand_t fp8_significand(input byte_t code);
    logic               sign;
    exp_t               exponent;
    logic [SigBits-1:0] magnitude;
    sign      = code[7];
    exponent  = code[6:3];
    magnitude = {exponent != '0, code[2:0]};

    // NaN counts as zero
    if (code[6:0] == 7'h7f) magnitude = '0;

    fp8_significand = sign ? -operand_t'({4'b0, magnitude}) : operand_t'({4'b0, magnitude});
  endfunction

  function automatic exp_t fp8_exponent(input exp_t field);
    fp8_exponent = (field == '0) ? exp_t'(1) : field;
  endfunction

  byte_t stat_q;
  byte_t shadow_q;
  byte_t act_operand;
  operand_t weight_operand;
  operand_t act_signed;
  shift_t shift_d;

  always_comb begin
    if (!wave_is_mode_i) act_operand = act_i;
    else if (wave_first_i) act_operand = shadow_q;
    else act_operand = stat_q;

    if (wave_fp8_i) begin
      weight_operand = fp8_significand(weight_i);
      act_signed = fp8_significand(act_operand);
      shift_d = shift_t'(fp8_exponent(weight_i[6:3])) + shift_t'(fp8_exponent(act_operand[6:3])) -
          shift_t'(2);
    end else begin
      weight_operand = operand_t'(weight_i);
      act_signed     = operand_t'(act_operand);
      shift_d        = '0;
    end
  end

  // ==========================================================================
  // Stage 1: multiply and exponent add
  // ==========================================================================

  logic                       mul_valid_q;
  logic                       mul_is_mode_q;
  logic                       mul_first_q;
  logic                       mul_last_q;
  logic signed [ProdBits-1:0] mul_q;
  shift_t                     mul_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q   <= 1'b0;
      mul_is_mode_q <= 1'b0;
      mul_first_q   <= 1'b0;
      mul_last_q    <= 1'b0;
    end else begin
      mul_valid_q   <= wave_valid_i;
      mul_is_mode_q <= wave_is_mode_i;
      mul_first_q   <= wave_first_i;
      mul_last_q    <= wave_last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    mul_q       <= weight_operand * act_signed;
    mul_shift_q <= shift_d;
  end

  // ==========================================================================
  // Stage 2: align and accumulate
  // ==========================================================================

  acc_t acc_q;
  acc_t cap_q;
  acc_t drain_q;
  logic capture;
  acc_t addend;
  acc_t acc_base;
  acc_t acc_next;

  always_comb begin
    addend = acc_t'(mul_q) <<< mul_shift_q;
    if (mul_is_mode_q) acc_base = psum_i;
    else if (mul_first_q) acc_base = '0;
    else acc_base = acc_q;
    acc_next = acc_base + addend;
  end

  always_ff @(posedge clk_i) begin
    if (mul_valid_q) acc_q <= acc_next;
  end

  // capture register, moved into the drain chain once the previous tile has left it
  assign capture = mul_valid_q && !mul_is_mode_q && mul_last_q;

  always_ff @(posedge clk_i) begin
    if (capture) cap_q <= acc_next;
  end

  // The load may meet the capture of the grid's last PE, which then goes
  // straight into the drain register.
  always_ff @(posedge clk_i) begin
    if (drain_load_i) drain_q <= capture ? acc_next : cap_q;
    else if (drain_shift_i) drain_q <= drain_i;
  end

  // ==========================================================================
  // Stationary operand
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (stat_shift_i) shadow_q <= stat_i;
  end

  always_ff @(posedge clk_i) begin
    if (wave_valid_i && wave_is_mode_i && wave_first_i) stat_q <= shadow_q;
  end

  // ==========================================================================
  // Operand forwarding
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wave_valid_o   <= 1'b0;
      wave_is_mode_o <= 1'b0;
      wave_fp8_o     <= 1'b0;
      wave_first_o   <= 1'b0;
      wave_last_o    <= 1'b0;
      wave_shape_o   <= ShapeFull;
    end else begin
      wave_valid_o   <= wave_valid_i;
      wave_is_mode_o <= wave_is_mode_i;
      wave_fp8_o     <= wave_fp8_i;
      wave_first_o   <= wave_first_i;
      wave_last_o    <= wave_last_i;
      wave_shape_o   <= wave_shape_i;
    end
  end

  always_ff @(posedge clk_i) begin
    weight_o <= weight_i;
    act_o    <= act_i;
  end

  assign acc_o   = acc_q;
  assign drain_o = drain_q;
  assign stat_o  = shadow_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Every OS tile captures into every PE, so a load never moves a value left
  // from an earlier tile.
  logic cap_fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cap_fresh_q <= 1'b0;
    else if (capture) cap_fresh_q <= 1'b1;
    else if (drain_load_i) cap_fresh_q <= 1'b0;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_load_i |-> cap_fresh_q || capture);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(drain_load_i && drain_shift_i));

  // the shadow chain is still while a swap reads it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(wave_valid_i && wave_is_mode_i && wave_first_i && stat_shift_i));
`endif

endmodule
