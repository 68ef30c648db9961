// ============================================================================
// gn_perf.sv : performance and ECC counters
// ============================================================================

module gn_perf
  import gn_pkg::*;
#(
    parameter gn_cfg_t Cfg    = GnCfgFull,
    parameter type     perf_t = gn_pu_perf_t,

    localparam int unsigned NumPu        = Cfg.num_pu,
    localparam int unsigned RingLanes    = HostDataBits / 64,
    localparam int unsigned RingLaneBits = $clog2(RingLanes + 1),
    // counter slots: base group, then 120 to 123, then 128 and up
    localparam int unsigned BaseCount    = 2 + 4 * NumPu,
    localparam int unsigned Counters     = BaseCount + PerfBlockCount + 4 * NumPu
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                          retire_i,
    input gn_status_e                    retire_status_i,
    input logic                          busy_i,
    input perf_t      [       NumPu-1:0] pu_i,
    input logic       [RingLaneBits-1:0] ring_corrected_i,

    output logic [Counters-1:0][63:0] count_o,
    output logic [        31:0]       ecc_corrected_o
);

  localparam int unsigned MacPerStep = Cfg.array_dim * Cfg.array_dim;
  localparam int unsigned EccStepBits = $clog2(RingLanes + 96 * NumPu + 1);

  logic       [   Counters-1:0][63:0] count_q;
  logic       [   Counters-1:0][63:0] step;
  perf_t      [      NumPu-1:0]       pu_q;
  logic                               retire_q;
  gn_status_e                         retire_status_q;
  logic       [           31:0]       ecc_q;
  logic       [EccStepBits-1:0]       ecc_step;
  logic                               any_throttle;
  logic                               any_critical;

  // ==========================================================================
  // Increments
  // ==========================================================================

  // The PU events are registered here because they arrive late from the
  // tiles, which delays every PU count by one cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pu_q            <= '0;
      retire_q        <= 1'b0;
      retire_status_q <= StatusOk;
    end else begin
      pu_q            <= pu_i;
      retire_q        <= retire_i;
      retire_status_q <= retire_status_i;
    end
  end

  always_comb begin
    for (int counter = 0; counter < Counters; counter++) begin
      step[counter] = '0;
    end
    step[0] = 64'(retire_i);
    step[1] = 64'(busy_i);
    ecc_step = EccStepBits'(ring_corrected_i);
    any_throttle = 1'b0;
    any_critical = 1'b0;
    for (int pu = 0; pu < NumPu; pu++) begin
      step[2+4*pu] = 64'(pu_q[pu].busy);
      step[3+4*pu] = 64'(32'(pu_q[pu].rd_beat[0]) + 32'(pu_q[pu].rd_beat[1])) * BeatBytes;
      step[4+4*pu] = 64'(pu_q[pu].wr_bytes);
      step[5+4*pu] = pu_q[pu].step ? 64'(MacPerStep) : 64'd0;
      step[BaseCount+PerfBlockCount+4*pu] = 64'(pu_q[pu].stall_weight);
      step[BaseCount+PerfBlockCount+4*pu+1] = 64'(pu_q[pu].stall_result);
      step[BaseCount+PerfBlockCount+4*pu+2] = 64'(pu_q[pu].throttle);
      step[BaseCount+PerfBlockCount+4*pu+3] = 64'(pu_q[pu].item_done);
      ecc_step += EccStepBits'(pu_q[pu].ecc_corrected);
      any_throttle |= pu_q[pu].throttle;
      any_critical |= pu_q[pu].critical;
    end
    step[BaseCount]   = 64'(retire_q && retire_status_q == StatusFailed);
    step[BaseCount+1] = 64'(retire_q && retire_status_q == StatusAborted);
    step[BaseCount+2] = 64'(any_throttle);
    step[BaseCount+3] = 64'(any_critical);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int counter = 0; counter < Counters; counter++) begin
        count_q[counter] <= '0;
      end
      ecc_q <= '0;
    end else begin
      for (int counter = 0; counter < Counters; counter++) begin
        count_q[counter] <= count_q[counter] + step[counter];
      end
      ecc_q <= (33'(ecc_q) + 33'(ecc_step) > 33'hFFFF_FFFF) ? '1 : ecc_q + 32'(ecc_step);
    end
  end

  assign count_o = count_q;
  assign ecc_corrected_o = ecc_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_failed_at_retire :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step[BaseCount] != '0 || step[BaseCount+1] != '0 |-> $past(
      retire_i
  ));
`endif

endmodule
