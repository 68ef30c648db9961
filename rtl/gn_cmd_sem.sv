// ============================================================================
// gn_cmd_sem.sv : semaphore counters
// ============================================================================

module gn_cmd_sem
  import gn_pkg::*;
#(
    parameter gn_cfg_t Cfg = GnCfgFull,

    localparam int unsigned IdxBits = $clog2(Cfg.num_sem)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,

    input logic               host_write_i,
    input logic [IdxBits-1:0] host_idx_i,
    input logic [       31:0] host_value_i,

    input logic               add_i,
    input logic [IdxBits-1:0] add_idx_i,
    input logic [       31:0] add_amount_i,

    output logic [Cfg.num_sem-1:0][31:0] value_o
);

  logic [Cfg.num_sem-1:0][31:0] value_q;
  logic [           31:0]       add_base;
  logic [           31:0]       add_result;

  // A host write in the same cycle as an add to that counter is the base of
  // the add.
  assign add_base   = (host_write_i && host_idx_i == add_idx_i) ? host_value_i : value_q[add_idx_i];
  assign add_result = add_base + add_amount_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= '0;
    end else if (clear_i) begin
      value_q <= '0;
    end else begin
      if (host_write_i) begin
        value_q[host_idx_i] <= host_value_i;
      end
      if (add_i) begin
        value_q[add_idx_i] <= add_result;
      end
    end
  end

  assign value_o = value_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_known_add :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({add_i, host_write_i}));
`endif

endmodule
