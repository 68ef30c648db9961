// ============================================================================
// gn_perf.sv : performance and ECC counters
// ============================================================================

module gn_perf
  import gn_pkg::*;
#(
    parameter gn_cfg_t Cfg    = GnCfgFull,
    parameter type     perf_t = gn_pu_perf_t,

    localparam int unsigned NumPu        = Cfg.num_pu,
    localparam int unsigned Counters     = 2 + 4 * NumPu,
    localparam int unsigned IdxBits      = $clog2(Counters),
    localparam int unsigned RingLanes    = HostDataBits / 64,
    localparam int unsigned RingLaneBits = $clog2(RingLanes + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     retire_i,
    input logic                     busy_i,
    input perf_t [       NumPu-1:0] pu_i,
    input logic  [RingLaneBits-1:0] ring_corrected_i,

    input  logic               read_i,
    input  logic [IdxBits-1:0] read_idx_i,
    input  logic               read_high_i,
    output logic [       31:0] read_data_o,

    output logic [31:0] ecc_corrected_o
);

  localparam int unsigned MacPerStep = Cfg.array_dim * Cfg.array_dim;
  localparam int unsigned EccStepBits = $clog2(RingLanes + 96 * NumPu + 1);

  logic [   Counters-1:0][63:0] count_q;
  logic [   Counters-1:0][63:0] step;
  perf_t [      NumPu-1:0]       pu_q;
  logic [           31:0]       high_q;
  logic [           31:0]       ecc_q;
  logic [EccStepBits-1:0]       ecc_step;

  // ==========================================================================
  // Increments
  // ==========================================================================

  // The PU events are registered here because they arrive late from the
  // tiles, which delays every PU count by one cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pu_q <= '0;
    end else begin
      pu_q <= pu_i;
    end
  end

  always_comb begin
    step = '0;
    step[0] = 64'(retire_i);
    step[1] = 64'(busy_i);
    ecc_step = EccStepBits'(ring_corrected_i);
    for (int pu = 0; pu < NumPu; pu++) begin
      step[2+4*pu] = 64'(pu_q[pu].busy);
      step[3+4*pu] = 64'(32'(pu_q[pu].rd_beat[0]) + 32'(pu_q[pu].rd_beat[1])) * BeatBytes;
      step[4+4*pu] = 64'(pu_q[pu].wr_beat) * BeatBytes;
      step[5+4*pu] = pu_q[pu].step ? 64'(MacPerStep) : 64'd0;
      ecc_step += EccStepBits'(pu_q[pu].ecc_corrected);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      ecc_q   <= '0;
    end else begin
      for (int counter = 0; counter < Counters; counter++) begin
        count_q[counter] <= count_q[counter] + step[counter];
      end
      ecc_q <= (33'(ecc_q) + 33'(ecc_step) > 33'hFFFF_FFFF) ? '1 : ecc_q + 32'(ecc_step);
    end
  end

  // ==========================================================================
  // Register read with high-word latch
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_q <= '0;
    end else if (read_i && !read_high_i) begin
      high_q <= count_q[read_idx_i][63:32];
    end
  end

  assign read_data_o = read_high_i ? high_q : count_q[read_idx_i][31:0];
  assign ecc_corrected_o = ecc_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> 32'(read_idx_i) < Counters);
`endif

endmodule
