// ============================================================================
// gn_bankbuf.sv : banked SECDED buffer with fixed-priority row ports
// ============================================================================

module gn_bankbuf
  import gn_pkg::*;
#(
    parameter gn_cfg_t     Cfg      = GnCfgFull,
    parameter int unsigned NumPorts = 2,
    parameter int unsigned Bytes    = Cfg.abuf_bytes,

    localparam int unsigned Banks        = 8,
    localparam int unsigned WordBits     = 256,
    localparam int unsigned LanesPerBank = WordBits / LaneBits,
    localparam int unsigned Lanes        = Banks * LanesPerBank,
    localparam int unsigned RowBits      = Banks * WordBits,
    localparam int unsigned Rows         = Bytes / (RowBits / 8),
    localparam int unsigned RowIdBits    = $clog2(Rows)
) (
    input logic clk_i,
    input logic rst_ni,

    // requests
    input  logic [NumPorts-1:0]                req_valid_i,
    output logic [NumPorts-1:0]                req_ready_o,
    input  logic [NumPorts-1:0]                req_write_i,
    input  logic [NumPorts-1:0][RowIdBits-1:0] req_row_i,
    input  logic [NumPorts-1:0][    Banks-1:0] req_banks_i,
    input  logic [NumPorts-1:0][    Lanes-1:0] req_lanes_i,
    input  logic [NumPorts-1:0][  RowBits-1:0] req_wdata_i,

    // read responses, three cycles after the grant
    output logic [NumPorts-1:0]              rsp_valid_o,
    output logic [NumPorts-1:0][RowBits-1:0] rsp_rdata_o,
    output logic [NumPorts-1:0]              rsp_single_o,
    output logic [NumPorts-1:0]              rsp_double_o,

    output logic ecc_corrected_o
);

  localparam int unsigned CheckBits = 8;
  localparam int unsigned WordCheckBits = LanesPerBank * CheckBits;
  localparam logic [LanesPerBank-1:0] WholeWord = '1;

  // ==========================================================================
  // Grant
  // ==========================================================================

  // Requests claim banks in port order. A bank is busy while a read-modify-
  // write of the previous cycle writes it back.
  logic [   Banks-1:0] s1_valid_q;
  logic [   Banks-1:0] s1_rmw_q;
  logic [NumPorts-1:0] grant;

  always_comb begin
    logic [Banks-1:0] free;
    free = ~(s1_valid_q & s1_rmw_q);
    for (int port = 0; port < NumPorts; port++) begin
      grant[port] = req_valid_i[port] && ((req_banks_i[port] & ~free) == '0);
      if (grant[port]) begin
        free &= ~req_banks_i[port];
      end
    end
  end

  assign req_ready_o = grant;

  // ==========================================================================
  // Bank commands
  // ==========================================================================

  logic [Banks-1:0]                   bank_take;
  logic [Banks-1:0]                   bank_write;
  logic [Banks-1:0]                   bank_rmw;
  logic [Banks-1:0][   RowIdBits-1:0] bank_row;
  logic [Banks-1:0][LanesPerBank-1:0] bank_lanes;
  logic [Banks-1:0][    WordBits-1:0] bank_wdata;

  // one-hot selection, since granted requests never share a bank
  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      bank_take[bank]  = 1'b0;
      bank_write[bank] = 1'b0;
      bank_row[bank]   = '0;
      bank_lanes[bank] = '0;
      bank_wdata[bank] = '0;
      for (int port = 0; port < NumPorts; port++) begin
        if (grant[port] && req_banks_i[port][bank]) begin
          bank_take[bank] = 1'b1;
          bank_write[bank] |= req_write_i[port];
          bank_row[bank] |= req_row_i[port];
          bank_lanes[bank] |= req_lanes_i[port][bank*LanesPerBank+:LanesPerBank];
          bank_wdata[bank] |= req_wdata_i[port][bank*WordBits+:WordBits];
        end
      end
      bank_rmw[bank] = bank_write[bank] && (bank_lanes[bank] != WholeWord);
    end
  end

  logic [Banks-1:0]                   s1_write_q;
  logic [Banks-1:0][   RowIdBits-1:0] s1_row_q;
  logic [Banks-1:0][LanesPerBank-1:0] s1_lanes_q;
  logic [Banks-1:0][    WordBits-1:0] s1_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= '0;
      s1_write_q <= '0;
      s1_rmw_q   <= '0;
    end else begin
      s1_valid_q <= bank_take;
      s1_write_q <= bank_write;
      s1_rmw_q   <= bank_rmw;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < Banks; bank++) begin
      if (bank_take[bank]) begin
        s1_row_q[bank]   <= bank_row[bank];
        s1_lanes_q[bank] <= bank_lanes[bank];
        s1_wdata_q[bank] <= bank_wdata[bank];
      end
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  logic [Banks-1:0]                    s2_read_q;
  logic [Banks-1:0]                    s2_rmw_q;
  logic [Banks-1:0][    RowIdBits-1:0] s2_row_q;
  logic [Banks-1:0][ LanesPerBank-1:0] s2_lanes_q;
  logic [Banks-1:0][     WordBits-1:0] s2_wdata_q;
  logic [Banks-1:0][WordCheckBits-1:0] s2_wcheck_q;
  logic [Banks-1:0][     WordBits-1:0] raw_data;
  logic [Banks-1:0][WordCheckBits-1:0] raw_check;
  logic [Banks-1:0][     WordBits-1:0] corrected;
  logic [Banks-1:0][ LanesPerBank-1:0] lane_single;
  logic [Banks-1:0][ LanesPerBank-1:0] lane_double;

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
    logic [WordCheckBits-1:0] s1_check;
    logic                     ce;
    logic                     we;
    logic [    RowIdBits-1:0] address;
    logic [     WordBits-1:0] wdata;
    logic [WordCheckBits-1:0] wcheck;

    // encode
    for (genvar lane = 0; lane < LanesPerBank; lane++) begin : gen_encode
      gn_secded_enc u_enc (
          .data_i (s1_wdata_q[bank][lane*LaneBits+:LaneBits]),
          .check_o(s1_check[lane*CheckBits+:CheckBits])
      );
    end

    // Lanes that a partial write leaves alone go back with their stored check
    // bits, so an error in them stays visible to the next read.
    always_comb begin
      if (s2_rmw_q[bank]) begin
        ce      = 1'b1;
        we      = 1'b1;
        address = s2_row_q[bank];
        for (int lane = 0; lane < LanesPerBank; lane++) begin
          if (s2_lanes_q[bank][lane]) begin
            wdata[lane*LaneBits+:LaneBits]    = s2_wdata_q[bank][lane*LaneBits+:LaneBits];
            wcheck[lane*CheckBits+:CheckBits] = s2_wcheck_q[bank][lane*CheckBits+:CheckBits];
          end else begin
            wdata[lane*LaneBits+:LaneBits]    = raw_data[bank][lane*LaneBits+:LaneBits];
            wcheck[lane*CheckBits+:CheckBits] = raw_check[bank][lane*CheckBits+:CheckBits];
          end
        end
      end else begin
        ce      = s1_valid_q[bank];
        we      = s1_write_q[bank] && !s1_rmw_q[bank];
        address = s1_row_q[bank];
        wdata   = s1_wdata_q[bank];
        wcheck  = s1_check;
      end
    end

    gn_sram_1rw #(
        .Words(Rows),
        .Bits (WordBits)
    ) u_data (
        .clk_i  (clk_i),
        .ce_i   (ce),
        .we_i   (we),
        .addr_i (address),
        .wdata_i(wdata),
        .rdata_o(raw_data[bank])
    );

    gn_sram_1rw #(
        .Words(Rows),
        .Bits (WordCheckBits)
    ) u_check (
        .clk_i  (clk_i),
        .ce_i   (ce),
        .we_i   (we),
        .addr_i (address),
        .wdata_i(wcheck),
        .rdata_o(raw_check[bank])
    );

    // decode
    for (genvar lane = 0; lane < LanesPerBank; lane++) begin : gen_decode
      gn_secded_dec u_dec (
          .data_i  (raw_data[bank][lane*LaneBits+:LaneBits]),
          .check_i (raw_check[bank][lane*CheckBits+:CheckBits]),
          .data_o  (corrected[bank][lane*LaneBits+:LaneBits]),
          .single_o(lane_single[bank][lane]),
          .double_o(lane_double[bank][lane])
      );
    end

    always_ff @(posedge clk_i) begin
      if (s1_rmw_q[bank]) begin
        s2_row_q[bank]    <= s1_row_q[bank];
        s2_lanes_q[bank]  <= s1_lanes_q[bank];
        s2_wdata_q[bank]  <= s1_wdata_q[bank];
        s2_wcheck_q[bank] <= s1_check;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_read_q <= '0;
      s2_rmw_q  <= '0;
    end else begin
      s2_read_q <= s1_valid_q & ~s1_write_q;
      s2_rmw_q  <= s1_valid_q & s1_rmw_q;
    end
  end

  // ==========================================================================
  // Read responses
  // ==========================================================================

  logic [NumPorts-1:0]            s1_port_read_q;
  logic [NumPorts-1:0]            s2_port_read_q;
  logic [NumPorts-1:0]            rsp_valid_q;
  logic [NumPorts-1:0][Banks-1:0] s1_port_banks_q;
  logic [NumPorts-1:0][Banks-1:0] s2_port_banks_q;
  logic [NumPorts-1:0][Banks-1:0] rsp_banks_q;
  logic [   Banks-1:0]            bank_single;
  logic [   Banks-1:0]            bank_double;
  logic [   Banks-1:0]            rsp_single_q;
  logic [   Banks-1:0]            rsp_double_q;
  logic [ RowBits-1:0]            rsp_rdata_q;

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      bank_single[bank] = s2_read_q[bank] && (|lane_single[bank]);
      bank_double[bank] = s2_read_q[bank] && (|lane_double[bank]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_port_read_q <= '0;
      s2_port_read_q <= '0;
      rsp_valid_q    <= '0;
      rsp_single_q   <= '0;
      rsp_double_q   <= '0;
    end else begin
      s1_port_read_q <= grant & ~req_write_i;
      s2_port_read_q <= s1_port_read_q;
      rsp_valid_q    <= s2_port_read_q;
      rsp_single_q   <= bank_single;
      rsp_double_q   <= bank_double;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_port_banks_q <= req_banks_i;
    s2_port_banks_q <= s1_port_banks_q;
    rsp_banks_q     <= s2_port_banks_q;
    for (int bank = 0; bank < Banks; bank++) begin
      if (s2_read_q[bank]) begin
        rsp_rdata_q[bank*WordBits+:WordBits] <= corrected[bank];
      end
    end
  end

  // Every port sees the same data register and picks out its own banks.
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      rsp_valid_o[port]  = rsp_valid_q[port];
      rsp_rdata_o[port]  = rsp_rdata_q;
      rsp_single_o[port] = rsp_valid_q[port] && ((rsp_single_q & rsp_banks_q[port]) != '0);
      rsp_double_o[port] = rsp_valid_q[port] && ((rsp_double_q & rsp_banks_q[port]) != '0);
    end
  end

  assign ecc_corrected_o = |rsp_single_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Build per-port and per-bank terms outside the generate loops. A local
  // inside each loop copy was shared between the copies in simulation.
  logic [NumPorts-1:0]               req_stall;
  logic [   Banks-1:0][NumPorts-1:0] bank_claims;

  assign req_stall = req_valid_i & ~req_ready_o;

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      for (int port = 0; port < NumPorts; port++) begin
        bank_claims[bank][port] = grant[port] && req_banks_i[port][bank];
      end
    end
  end

  if (Rows * RowBits / 8 != Bytes) begin : gen_bad_size
    $error("gn_bankbuf: %0d bytes is not a whole number of %0d-byte rows", Bytes, RowBits / 8);
  end

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port_checks
    a_req_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_stall[port] |=> req_valid_i[port]);

    a_req_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_stall[port] |=> $stable(
        {
          req_write_i[port],
          req_row_i[port],
          req_banks_i[port],
          req_lanes_i[port],
          req_wdata_i[port]
        }
    ));

    a_req_has_banks :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[port] |-> req_banks_i[port] != '0);

    a_read_latency :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant[port] && !req_write_i[port] |-> ##3 rsp_valid_o[port]);
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank_checks
    a_one_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_claims[bank]));

    a_rmw_holds_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        s1_valid_q[bank] && s1_rmw_q[bank] |-> bank_claims[bank] == '0);
  end
`endif

endmodule
