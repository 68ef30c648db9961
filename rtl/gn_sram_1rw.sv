// ============================================================================
// gn_sram_1rw.sv : single-port SRAM wrapper for ASAP7 fakeram macros
// ============================================================================

module gn_sram_1rw #(
    parameter int unsigned Words = 256,
    parameter int unsigned Bits  = 256,

    localparam int unsigned AddrBits = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                clk_i,
    input  logic                ce_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [    Bits-1:0] wdata_i,
    output logic [    Bits-1:0] rdata_o
);

  // ==========================================================================
  // Supported macro sizes
  // ==========================================================================

  localparam bit Is64x256 = (Words == 64) && (Bits == 256);
  localparam bit Is256x256 = (Words == 256) && (Bits == 256);
  localparam bit Is256x32 = (Words == 256) && (Bits == 32);

  if (!(Is64x256 || Is256x256 || Is256x32)) begin : gen_bad_size
    $error("gn_sram_1rw: no fakeram7 macro of %0d x %0d", Words, Bits);
  end

`ifdef SYNTHESIS

  // ==========================================================================
  // Macro
  // ==========================================================================

  if (Is64x256) begin : gen_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (Is256x256) begin : gen_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (Is256x32) begin : gen_256x32
    fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end

`else

  // ==========================================================================
  // Behavioural model
  // ==========================================================================

  // Contents are not reset. Testbenches reach mem by its hierarchical name to
  // inject bit errors.
  logic [Bits-1:0] mem[Words];

  always_ff @(posedge clk_i) begin
    if (ce_i && we_i) begin
      mem[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ce_i && !we_i) begin
      rdata_o <= mem[addr_i];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_known_control :
  assert property (@(posedge clk_i) !$isunknown(ce_i) && (!ce_i || !$isunknown({we_i, addr_i})));

`endif

endmodule
