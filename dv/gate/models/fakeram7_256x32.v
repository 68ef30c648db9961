// ============================================================================
// fakeram7_256x32.v : simulation model of the 256 x 32 RAM macro
// ============================================================================

// Behaves as the model in gn_sram_1rw: a write leaves rd_out alone and an
// idle cycle holds it. The ORFS model merges writes into the old word and
// drops rd_out to X when idle, which no design reading the macro can pass.
module fakeram7_256x32 (
    output reg [31:0] rd_out,
    input      [7:0] addr_in,
    input              we_in,
    input      [31:0] wd_in,
    input              clk,
    input              ce_in
);

  reg     [31:0] mem[0:255];
  integer         word;

  // An unknown enable, or an unknown write or address while enabled, leaves
  // every word and the read data unknown.
  always @(posedge clk) begin
    if (ce_in !== 1'b0 && (ce_in !== 1'b1 || ^{we_in, addr_in} === 1'bx)) begin
      for (word = 0; word < 256; word = word + 1) mem[word] <= {32{1'bx}};
      rd_out <= {32{1'bx}};
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
