// ============================================================================
// gn_fifo.sv : flop FIFO with synchronous clear
// ============================================================================

module gn_fifo #(
    parameter type         T     = logic [7:0],
    parameter int unsigned Depth = 2,

    localparam int unsigned PtrBits   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  T                     in_i,
    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output T                     out_o,
    output logic [CountBits-1:0] count_o
);

  localparam logic [PtrBits-1:0] LastSlot = PtrBits'(Depth - 1);
  localparam logic [CountBits-1:0] Full = CountBits'(Depth);

  T                     storage     [Depth];
  logic [  PtrBits-1:0] write_ptr_q;
  logic [  PtrBits-1:0] read_ptr_q;
  logic [CountBits-1:0] count_q;
  logic                 push;
  logic                 pop;

  assign in_ready_o  = (count_q != Full);
  assign out_valid_o = (count_q != '0);
  assign out_o       = storage[read_ptr_q];
  assign count_o     = count_q;

  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // ==========================================================================
  // Pointers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (clear_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LastSlot) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (push && !clear_i) begin
      storage[write_ptr_q] <= in_i;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic in_stall;
  logic out_stall;

  assign in_stall  = in_valid_i && !in_ready_o && !clear_i;
  assign out_stall = out_valid_o && !out_ready_i && !clear_i;

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_q < Full);

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0);

  a_in_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_stall |=> in_valid_i || clear_i);

  a_in_payload_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_stall |=> $stable(in_i) || clear_i);

  a_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stall |=> out_valid_o);

  a_out_payload_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stall |=> $stable(out_o));
`endif

endmodule
