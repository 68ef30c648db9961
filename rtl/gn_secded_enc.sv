// ============================================================================
// gn_secded_enc.sv : (72,64) Hsiao SECDED encoder
// ============================================================================

module gn_secded_enc #(
    localparam int unsigned DataBits  = 64,
    localparam int unsigned CheckBits = 8
) (
    input  logic [ DataBits-1:0] data_i,
    output logic [CheckBits-1:0] check_o
);

  // ==========================================================================
  // Parity-check matrix
  // ==========================================================================

  // Data columns are the 56 weight-3 bytes in ascending order followed by the
  // eight rotations of 8'h1f, which gives every check bit 26 data inputs.
  function automatic logic [DataBits-1:0][CheckBits-1:0] hsiao_columns();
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

  localparam logic [DataBits-1:0][CheckBits-1:0] Columns = hsiao_columns();

  function automatic bit columns_usable(input logic [DataBits-1:0][CheckBits-1:0] columns);
    for (int first = 0; first < DataBits; first++) begin
      if ($countones(columns[first]) % 2 == 0 || $countones(columns[first]) == 1) return 1'b0;
      for (int second = first + 1; second < DataBits; second++) begin
        if (columns[first] == columns[second]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Check bits
  // ==========================================================================

  always_comb begin
    for (int row = 0; row < CheckBits; row++) begin
      check_o[row] = 1'b0;
      for (int column = 0; column < DataBits; column++) begin
        check_o[row] ^= data_i[column] & Columns[column][row];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  if (!columns_usable(Columns)) begin : gen_bad_columns
    $error("gn_secded_enc: parity-check columns are not distinct odd weights above one");
  end

endmodule
