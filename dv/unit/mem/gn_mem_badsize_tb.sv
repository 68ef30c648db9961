// ============================================================================
// gn_mem_badsize_tb.sv : SRAM wrapper with a size no macro provides
// ============================================================================

module gn_mem_badsize_tb (
    input  logic        clk_i,
    input  logic        ce_i,
    input  logic        we_i,
    input  logic [ 6:0] addr_i,
    input  logic [39:0] wdata_i,
    output logic [39:0] rdata_o
);

  gn_sram_1rw #(
      .Words(100),
      .Bits (40)
  ) u_sram (
      .clk_i  (clk_i),
      .ce_i   (ce_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wdata_i),
      .rdata_o(rdata_o)
  );

endmodule
