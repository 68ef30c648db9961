// ============================================================================
// gn_errlog.sv : error record log with overflow count
// ============================================================================

module gn_errlog
  import gn_pkg::*;
#(
    parameter gn_cfg_t Cfg   = GnCfgFull,
    parameter type     rec_t = gn_err_rec_t,

    localparam int unsigned Depth     = Cfg.errlog_depth,
    localparam int unsigned PtrBits   = $clog2(Depth),
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic push_i,
    input rec_t rec_i,
    input logic pop_i,

    output rec_t                 oldest_o,
    output logic [CountBits-1:0] count_o,
    output logic [         31:0] overflow_o
);

  localparam logic [CountBits-1:0] Full = CountBits'(Depth);

  rec_t                 records_q   [Depth];
  logic [  PtrBits-1:0] read_ptr_q;
  logic [  PtrBits-1:0] write_ptr_q;
  logic [CountBits-1:0] count_q;
  logic [         31:0] overflow_q;
  logic                 push;
  logic                 pop;

  // A pop in the cycle a record arrives is applied first, so the record is
  // kept even when the log is full.
  assign pop  = pop_i && (count_q != '0);
  assign push = push_i && ((count_q != Full) || pop);

  // ==========================================================================
  // Pointers and overflow count
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
      overflow_q  <= '0;
    end else begin
      if (push) write_ptr_q <= write_ptr_q + 1'b1;
      if (pop) read_ptr_q <= read_ptr_q + 1'b1;
      count_q <= count_q + CountBits'(push) - CountBits'(pop);
      if (push_i && !push && overflow_q != '1) begin
        overflow_q <= overflow_q + 32'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) records_q[write_ptr_q] <= rec_i;
  end

  assign oldest_o   = (count_q != '0) ? records_q[read_ptr_q] : '0;
  assign count_o    = count_q;
  assign overflow_o = overflow_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  if ((1 << PtrBits) != Depth) begin : gen_depth_check
    $fatal(1, "gn_errlog: errlog_depth must be a power of two");
  end

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= Full);

  a_count_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> count_q == $past(
      count_q
  ) + CountBits'($past(
      push_i && (count_q != Full || pop_i)
  )) - CountBits'($past(
      pop_i && count_q != '0
  )));

  a_overflow_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i && count_q == Full && !pop_i && overflow_q != '1 |=> overflow_q == $past(
      overflow_q
  ) + 32'd1);

  a_overflow_only_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(push_i && count_q == Full && !pop_i) |=> $stable(
      overflow_q
  ));

  a_pointers_match_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_ptr_q - read_ptr_q == PtrBits'(count_q));
`endif

endmodule
