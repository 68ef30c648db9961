// ============================================================================
// gn_secded_dec.sv : (72,64) Hsiao SECDED decoder and corrector
// ============================================================================

module gn_secded_dec #(
    localparam int unsigned DataBits  = 64,
    localparam int unsigned CheckBits = 8
) (
    input  logic [ DataBits-1:0] data_i,
    input  logic [CheckBits-1:0] check_i,
    output logic [ DataBits-1:0] data_o,
    output logic                 single_o,
    output logic                 double_o
);

  // ==========================================================================
  // Parity-check matrix
  // ==========================================================================

  // Same column order as gn_secded_enc. Both copies must change together.
  function automatic logic [DataBits-1:0][CheckBits-1:0] parity_columns();
    logic [DataBits-1:0][CheckBits-1:0] columns;
    int unsigned next;
    columns = '0;
    next = 0;
    for (int value = 0; value < 256; value++) begin
      if ($countones(value[CheckBits-1:0]) == 3) begin
        columns[next] = value[CheckBits-1:0];
        next++;
      end
    end
    for (int shift = 0; shift < CheckBits; shift++) begin
      columns[56+shift] = CheckBits'((16'h1f1f >> (CheckBits - shift)) & 16'hff);
    end
    return columns;
  endfunction

  localparam logic [DataBits-1:0][CheckBits-1:0] Columns = parity_columns();

  // ==========================================================================
  // Syndrome
  // ==========================================================================

  logic [CheckBits-1:0] recomputed;
  logic [CheckBits-1:0] syndrome;

  gn_secded_enc u_enc (
      .data_i (data_i),
      .check_o(recomputed)
  );

  assign syndrome = recomputed ^ check_i;

  // ==========================================================================
  // Correction
  // ==========================================================================

  logic [DataBits-1:0] flip;
  logic                odd_weight;
  logic                check_hit;

  always_comb begin
    for (int column = 0; column < DataBits; column++) begin
      flip[column] = (syndrome == Columns[column]);
    end
  end

  assign odd_weight = ^syndrome;
  assign check_hit  = ($countones(syndrome) == 1);

  // An odd syndrome that names no column comes from three or more flips and
  // is reported as uncorrectable.
  assign data_o     = data_i ^ flip;
  assign single_o   = odd_weight && ((|flip) || check_hit);
  assign double_o   = (syndrome != '0) && !single_o;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  always_comb begin
    a_flags_exclusive : assert (!(single_o && double_o));
  end
`endif

endmodule
