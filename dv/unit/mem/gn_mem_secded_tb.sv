// ============================================================================
// gn_mem_secded_tb.sv : SECDED encoder and decoder test harness
// ============================================================================

module gn_mem_secded_tb (
    input  logic [63:0] data_i,
    input  logic [71:0] flip_i,
    output logic [ 7:0] check_o,
    output logic [63:0] data_o,
    output logic        single_o,
    output logic        double_o
);

  logic [63:0] stored_data;
  logic [ 7:0] stored_check;

  gn_secded_enc u_enc (
      .data_i (data_i),
      .check_o(check_o)
  );

  assign stored_data  = data_i ^ flip_i[63:0];
  assign stored_check = check_o ^ flip_i[71:64];

  gn_secded_dec u_dec (
      .data_i  (stored_data),
      .check_i (stored_check),
      .data_o  (data_o),
      .single_o(single_o),
      .double_o(double_o)
  );

endmodule
