// ============================================================================
// gn_abuf.sv : activation buffer, banked with SECDED
// ============================================================================

module gn_abuf
  import gn_pkg::*;
#(
    parameter gn_cfg_t     Cfg           = GnCfgFull,
    parameter int unsigned NumPorts      = 2,
    parameter int unsigned PriorityPorts = 0,
    parameter int unsigned EccBits       = 1,

    localparam int unsigned Banks     = 8,
    localparam int unsigned Lanes     = Banks * 4,
    localparam int unsigned CountBits = $clog2(Lanes + 1),
    localparam int unsigned RowBits   = Banks * 256,
    localparam int unsigned RowIdBits = $clog2(Cfg.abuf_bytes / (RowBits / 8))
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [NumPorts-1:0]                req_valid_i,
    output logic [NumPorts-1:0]                req_ready_o,
    input  logic [NumPorts-1:0]                req_write_i,
    input  logic [NumPorts-1:0][RowIdBits-1:0] req_row_i,
    input  logic [NumPorts-1:0][    Banks-1:0] req_banks_i,
    input  logic [NumPorts-1:0][    Lanes-1:0] req_lanes_i,
    input  logic [NumPorts-1:0][  RowBits-1:0] req_wdata_i,

    output logic [NumPorts-1:0]              rsp_valid_o,
    output logic [NumPorts-1:0][RowBits-1:0] rsp_rdata_o,
    output logic [NumPorts-1:0]              rsp_single_o,
    output logic [NumPorts-1:0]              rsp_double_o,

    output logic [EccBits-1:0] ecc_corrected_o
);

  localparam int unsigned EccMax = 2 ** EccBits - 1;

  logic [CountBits-1:0] ecc_count;

  gn_bankbuf #(
      .Cfg          (Cfg),
      .NumPorts     (NumPorts),
      .PriorityPorts(PriorityPorts),
      .Bytes        (Cfg.abuf_bytes)
  ) u_bankbuf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (req_valid_i),
      .req_ready_o (req_ready_o),
      .req_write_i (req_write_i),
      .req_row_i   (req_row_i),
      .req_banks_i (req_banks_i),
      .req_lanes_i (req_lanes_i),
      .req_wdata_i (req_wdata_i),
      .rsp_valid_o (rsp_valid_o),
      .rsp_rdata_o (rsp_rdata_o),
      .rsp_single_o(rsp_single_o),
      .rsp_double_o(rsp_double_o),
      .ecc_count_o (ecc_count)
  );

  // count of corrected lanes, saturated to the port width
  if (EccBits >= CountBits) begin : gen_count
    assign ecc_corrected_o = EccBits'(ecc_count);
  end else begin : gen_saturate
    assign ecc_corrected_o = (32'(ecc_count) > EccMax) ? EccBits'(EccMax) : EccBits'(ecc_count);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  if (NumPorts < 1) begin : gen_no_ports
    $error("%m: at least one client port is needed");
  end

endmodule
