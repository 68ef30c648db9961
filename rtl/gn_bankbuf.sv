// ============================================================================
// gn_bankbuf.sv : banked SECDED buffer with arbitrated row ports
// ============================================================================

module gn_bankbuf
  import gn_pkg::*;
#(
    parameter gn_cfg_t     Cfg           = GnCfgFull,
    parameter int unsigned NumPorts      = 2,
    parameter int unsigned PriorityPorts = 0,
    parameter int unsigned Bytes         = Cfg.abuf_bytes,

    localparam int unsigned Banks        = 8,
    localparam int unsigned WordBits     = 256,
    localparam int unsigned LanesPerBank = WordBits / LaneBits,
    localparam int unsigned Lanes        = Banks * LanesPerBank,
    localparam int unsigned RowBits      = Banks * WordBits,
    localparam int unsigned Rows         = Bytes / (RowBits / 8),
    localparam int unsigned RowIdBits    = $clog2(Rows),
    localparam int unsigned CountBits    = $clog2(Lanes + 1)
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

    // corrected lanes, three cycles after the grant
    output logic [CountBits-1:0] ecc_count_o
);

  localparam int unsigned CheckBits = 8;
  localparam int unsigned WordCheckBits = LanesPerBank * CheckBits;
  localparam int unsigned RoundRobin = NumPorts - PriorityPorts;
  localparam int unsigned AgeRows = (RoundRobin > 0) ? RoundRobin : 1;
  localparam int unsigned ScrubSlots = 4;
  localparam int unsigned ScrubBound = 3;
  localparam int unsigned ScrubPtrBits = $clog2(ScrubSlots);
  localparam logic [LanesPerBank-1:0] WholeWord = '1;

  // ==========================================================================
  // Request entries
  // ==========================================================================

  // A request is taken whenever the entry of its port is empty, which keeps
  // req_ready_o off the request of the same cycle. It is granted in the cycle
  // it is taken if its banks are free, and otherwise waits in the entry.
  logic [NumPorts-1:0]                entry_valid_q;
  logic [NumPorts-1:0]                entry_write_q;
  logic [NumPorts-1:0][RowIdBits-1:0] entry_row_q;
  logic [NumPorts-1:0][    Banks-1:0] entry_banks_q;
  logic [NumPorts-1:0][    Lanes-1:0] entry_lanes_q;
  logic [NumPorts-1:0][  RowBits-1:0] entry_wdata_q;

  // requests in arbitration, from the entry or else from the port
  logic [NumPorts-1:0]                arb_valid;
  logic [NumPorts-1:0]                arb_write;
  logic [NumPorts-1:0]                arb_rmw;
  logic [NumPorts-1:0][RowIdBits-1:0] arb_row;
  logic [NumPorts-1:0][    Banks-1:0] arb_banks;
  logic [NumPorts-1:0][    Lanes-1:0] arb_lanes;
  logic [NumPorts-1:0][  RowBits-1:0] arb_wdata;

  logic [   Banks-1:0]                s1_valid_q;
  logic [   Banks-1:0]                s1_rmw_q;
  logic [   Banks-1:0]                busy;
  logic                               write_back;

  assign busy       = s1_valid_q & s1_rmw_q;
  assign write_back = busy != '0;

  // A priority port is held back while any bank writes back a
  // read-modify-write, so a priority request that is taken is granted in
  // the same cycle unless an earlier priority port asks for its banks.
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      req_ready_o[port] = !entry_valid_q[port] && (port >= int'(PriorityPorts) || !write_back);
    end
  end

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      arb_valid[port] = entry_valid_q[port] || (req_valid_i[port] && req_ready_o[port]);
      if (entry_valid_q[port]) begin
        arb_write[port] = entry_write_q[port];
        arb_row[port]   = entry_row_q[port];
        arb_banks[port] = entry_banks_q[port];
        arb_lanes[port] = entry_lanes_q[port];
        arb_wdata[port] = entry_wdata_q[port];
      end else begin
        arb_write[port] = req_write_i[port];
        arb_row[port]   = req_row_i[port];
        arb_banks[port] = req_banks_i[port];
        arb_lanes[port] = req_lanes_i[port];
        arb_wdata[port] = req_wdata_i[port];
      end
      arb_rmw[port] = 1'b0;
      for (int bank = 0; bank < Banks; bank++) begin
        logic [LanesPerBank-1:0] word_lanes;
        word_lanes = arb_lanes[port][bank*LanesPerBank+:LanesPerBank];
        if (arb_banks[port][bank] && word_lanes != WholeWord) begin
          arb_rmw[port] = arb_write[port];
        end
      end
    end
  end

  // ==========================================================================
  // Grant
  // ==========================================================================

  // Priority ports go first in port order, and a priority port claims its
  // banks whenever it asks. A queued scrub then takes its bank if that is
  // still free. Round-robin requests follow in port order. The oldest of them
  // claims its banks from every other, and each claims its banks from younger
  // ones of its own row, so no request overtakes an older one of its row. A
  // request waiting in its entry is older than one at a port, and requests
  // taken in the same cycle rank in port order. No read-modify-write is granted in a cycle that has a
  // write-back and a priority request, so the next cycle has no write-back.
  logic [   Banks-1:0]              scrub_waiting;
  logic [   Banks-1:0]              scrub_grant;
  logic [NumPorts-1:0]              grant;
  logic                             hold_rmw;
  logic [ AgeRows-1:0][AgeRows-1:0] older;
  logic [ AgeRows-1:0][AgeRows-1:0] age_q;
  logic [ AgeRows-1:0]              oldest;

  always_comb begin
    hold_rmw = 1'b0;
    for (int port = 0; port < int'(PriorityPorts); port++) begin
      if ((req_valid_i[port] || entry_valid_q[port]) && write_back) begin
        hold_rmw = 1'b1;
      end
    end
  end

  // older[first][second]: the request of round-robin port first ranks ahead
  always_comb begin
    older  = '0;
    oldest = '0;
    for (int first = 0; first < int'(RoundRobin); first++) begin
      for (int second = 0; second < int'(RoundRobin); second++) begin
        logic first_held;
        logic second_held;
        first_held  = entry_valid_q[int'(PriorityPorts)+first];
        second_held = entry_valid_q[int'(PriorityPorts)+second];
        if (first == second) begin
          older[first][second] = 1'b0;
        end else if (first_held && second_held) begin
          older[first][second] = age_q[first][second];
        end else if (first_held || second_held) begin
          older[first][second] = first_held;
        end else begin
          older[first][second] = first < second;
        end
      end
    end

    for (int index = 0; index < int'(RoundRobin); index++) begin
      oldest[index] = 1'b1;
      for (int other = 0; other < int'(RoundRobin); other++) begin
        if (older[other][index] && arb_valid[int'(PriorityPorts)+other]) begin
          oldest[index] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    logic [Banks-1:0] taken;
    taken = busy;
    grant = '0;

    for (int port = 0; port < int'(PriorityPorts); port++) begin
      if (arb_valid[port]) begin
        grant[port] = (arb_banks[port] & taken) == '0 && !(hold_rmw && arb_rmw[port]);
        taken |= arb_banks[port];
      end else if (req_valid_i[port]) begin
        taken |= req_banks_i[port];
      end
    end

    scrub_grant = hold_rmw ? '0 : scrub_waiting & ~taken;
    taken |= scrub_waiting;

    for (int index = 0; index < int'(RoundRobin); index++) begin
      logic [Banks-1:0] claimed;
      int               port;
      port    = int'(PriorityPorts) + index;
      claimed = taken;
      for (int other = 0; other < int'(RoundRobin); other++) begin
        int other_port;
        other_port = int'(PriorityPorts) + other;
        if (older[other][index] && arb_valid[other_port]
            && (oldest[other] || arb_row[other_port] == arb_row[port])) begin
          claimed |= arb_banks[other_port];
        end
      end
      grant[port] = arb_valid[port] && (arb_banks[port] & claimed) == '0
                    && !(hold_rmw && arb_rmw[port]);
      if (grant[port]) begin
        taken |= arb_banks[port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      age_q         <= '0;
    end else begin
      entry_valid_q <= arb_valid & ~grant;
      age_q         <= older;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < NumPorts; port++) begin
      if (!entry_valid_q[port]) begin
        entry_write_q[port] <= req_write_i[port];
        entry_row_q[port]   <= req_row_i[port];
        entry_banks_q[port] <= req_banks_i[port];
        entry_lanes_q[port] <= req_lanes_i[port];
        entry_wdata_q[port] <= req_wdata_i[port];
      end
    end
  end

  // ==========================================================================
  // Bank commands
  // ==========================================================================

  logic [Banks-1:0]                   bank_take;
  logic [Banks-1:0]                   bank_write;
  logic [Banks-1:0]                   bank_rmw;
  logic [Banks-1:0]                   bank_round_robin;
  logic [Banks-1:0][   RowIdBits-1:0] bank_row;
  logic [Banks-1:0][LanesPerBank-1:0] bank_lanes;
  logic [Banks-1:0][    WordBits-1:0] bank_wdata;
  logic [Banks-1:0][   RowIdBits-1:0] scrub_row;

  // A scrub is a read-modify-write that replaces no lane. Granted requests and
  // scrubs never share a bank, so the selection is one-hot.
  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      bank_take[bank] = scrub_grant[bank];
      bank_write[bank] = scrub_grant[bank];
      bank_row[bank] = scrub_grant[bank] ? scrub_row[bank] : '0;
      bank_lanes[bank] = '0;
      bank_wdata[bank] = '0;
      bank_round_robin[bank] = 1'b0;
      for (int port = 0; port < NumPorts; port++) begin
        if (grant[port] && arb_banks[port][bank]) begin
          bank_take[bank] = 1'b1;
          bank_round_robin[bank] = port >= int'(PriorityPorts);
          bank_write[bank] |= arb_write[port];
          bank_row[bank] |= arb_row[port];
          bank_lanes[bank] |= arb_lanes[port][bank*LanesPerBank+:LanesPerBank];
          bank_wdata[bank] |= arb_wdata[port][bank*WordBits+:WordBits];
        end
      end
      bank_rmw[bank] = bank_write[bank] && (bank_lanes[bank] != WholeWord);
    end
  end

  logic [Banks-1:0]                   s1_write_q;
  logic [Banks-1:0]                   s1_scrub_q;
  logic [Banks-1:0]                   s1_round_robin_q;
  logic [Banks-1:0][   RowIdBits-1:0] s1_row_q;
  logic [Banks-1:0][LanesPerBank-1:0] s1_lanes_q;
  logic [Banks-1:0][    WordBits-1:0] s1_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= '0;
      s1_write_q <= '0;
      s1_rmw_q    <= '0;
      s1_scrub_q  <= '0;
      s1_round_robin_q <= '0;
    end else begin
      s1_valid_q  <= bank_take;
      s1_write_q  <= bank_write;
      s1_rmw_q    <= bank_rmw;
      s1_scrub_q  <= scrub_grant;
      s1_round_robin_q <= bank_round_robin;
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
  logic [Banks-1:0]                    s2_scrub_q;
  logic [Banks-1:0]                    s2_round_robin_q;
  logic [Banks-1:0][    RowIdBits-1:0] s2_row_q;
  logic [Banks-1:0][ LanesPerBank-1:0] s2_lanes_q;
  logic [Banks-1:0][     WordBits-1:0] s2_wdata_q;
  logic [Banks-1:0][WordCheckBits-1:0] s2_wcheck_q;
  logic [Banks-1:0][     WordBits-1:0] raw_data;
  logic [Banks-1:0][WordCheckBits-1:0] raw_check;
  logic [Banks-1:0][     WordBits-1:0] corrected;
  logic [Banks-1:0][WordCheckBits-1:0] corrected_check;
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

    // Lanes that a read-modify-write leaves alone go back corrected, which
    // scrubs a single-bit error. A lane with a double-bit error goes back as
    // stored, so the next read still reports it.
    always_comb begin
      if (s2_rmw_q[bank]) begin
        ce      = 1'b1;
        we      = 1'b1;
        address = s2_row_q[bank];
        for (int lane = 0; lane < LanesPerBank; lane++) begin
          if (s2_lanes_q[bank][lane]) begin
            wdata[lane*LaneBits+:LaneBits]    = s2_wdata_q[bank][lane*LaneBits+:LaneBits];
            wcheck[lane*CheckBits+:CheckBits] = s2_wcheck_q[bank][lane*CheckBits+:CheckBits];
          end else if (lane_double[bank][lane]) begin
            wdata[lane*LaneBits+:LaneBits]    = raw_data[bank][lane*LaneBits+:LaneBits];
            wcheck[lane*CheckBits+:CheckBits] = raw_check[bank][lane*CheckBits+:CheckBits];
          end else begin
            wdata[lane*LaneBits+:LaneBits]    = corrected[bank][lane*LaneBits+:LaneBits];
            wcheck[lane*CheckBits+:CheckBits] = corrected_check[bank][lane*CheckBits+:CheckBits];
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

    // decode and re-encode the corrected lanes
    for (genvar lane = 0; lane < LanesPerBank; lane++) begin : gen_decode
      gn_secded_dec u_dec (
          .data_i  (raw_data[bank][lane*LaneBits+:LaneBits]),
          .check_i (raw_check[bank][lane*CheckBits+:CheckBits]),
          .data_o  (corrected[bank][lane*LaneBits+:LaneBits]),
          .single_o(lane_single[bank][lane]),
          .double_o(lane_double[bank][lane])
      );

      gn_secded_enc u_fix (
          .data_i (corrected[bank][lane*LaneBits+:LaneBits]),
          .check_o(corrected_check[bank][lane*CheckBits+:CheckBits])
      );
    end

    always_ff @(posedge clk_i) begin
      if (s1_valid_q[bank]) begin
        s2_row_q[bank] <= s1_row_q[bank];
      end
      if (s1_rmw_q[bank]) begin
        s2_lanes_q[bank]  <= s1_lanes_q[bank];
        s2_wdata_q[bank]  <= s1_wdata_q[bank];
        s2_wcheck_q[bank] <= s1_check;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_read_q   <= '0;
      s2_rmw_q    <= '0;
      s2_scrub_q  <= '0;
      s2_round_robin_q <= '0;
    end else begin
      s2_read_q   <= s1_valid_q & ~s1_write_q;
      s2_rmw_q    <= s1_valid_q & s1_rmw_q;
      s2_scrub_q  <= s1_valid_q & s1_scrub_q;
      s2_round_robin_q <= s1_valid_q & s1_round_robin_q;
    end
  end

  // ==========================================================================
  // Corrected-lane count and scrub queue
  // ==========================================================================

  // A client read or read-modify-write counts every lane it finds corrected,
  // unless a scrub of the same row is queued or in its read cycle, because
  // the read that queued the scrub has counted those lanes. A round-robin read
  // that counts a lane queues a scrub of its row. A priority read queues none,
  // because a priority port reads only to accumulate and its write replaces
  // the word. Round-robin ports wait behind a queued scrub, so at most three
  // reads of a bank can queue one while it waits. A scrub counts nothing.
  logic [    Banks-1:0][LanesPerBank-1:0]                lane_counted;
  logic [    Banks-1:0]                                  row_pending;
  logic [    Banks-1:0]                                  scrub_push;
  logic [    Banks-1:0][  ScrubSlots-1:0]                slot_valid_q;
  logic [    Banks-1:0][  ScrubSlots-1:0][RowIdBits-1:0] slot_row_q;
  logic [    Banks-1:0][ScrubPtrBits-1:0]                slot_head_q;
  logic [    Banks-1:0][ScrubPtrBits-1:0]                slot_tail_q;
  logic [CountBits-1:0]                                  count;
  logic [CountBits-1:0]                                  ecc_count_q;

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      row_pending[bank] = s1_valid_q[bank] && s1_scrub_q[bank] && (s1_row_q[bank] == s2_row_q[bank]);
      for (int slot = 0; slot < ScrubSlots; slot++) begin
        if (slot_valid_q[bank][slot] && (slot_row_q[bank][slot] == s2_row_q[bank])) begin
          row_pending[bank] = 1'b1;
        end
      end

      lane_counted[bank] = '0;
      if (s2_read_q[bank] && !row_pending[bank]) begin
        lane_counted[bank] = lane_single[bank];
      end else if (s2_rmw_q[bank] && !s2_scrub_q[bank] && !row_pending[bank]) begin
        lane_counted[bank] = lane_single[bank] & ~s2_lanes_q[bank];
      end
      scrub_push[bank]    = s2_read_q[bank] && s2_round_robin_q[bank] && (lane_counted[bank] != '0);

      scrub_waiting[bank] = slot_valid_q[bank][slot_head_q[bank]];
      scrub_row[bank]     = slot_row_q[bank][slot_head_q[bank]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_head_q  <= '0;
      slot_tail_q  <= '0;
    end else begin
      for (int bank = 0; bank < Banks; bank++) begin
        if (scrub_grant[bank]) begin
          slot_valid_q[bank][slot_head_q[bank]] <= 1'b0;
          slot_head_q[bank] <= slot_head_q[bank] + 1'b1;
        end
        if (scrub_push[bank] && !slot_valid_q[bank][slot_tail_q[bank]]) begin
          slot_valid_q[bank][slot_tail_q[bank]] <= 1'b1;
          slot_tail_q[bank] <= slot_tail_q[bank] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < Banks; bank++) begin
      if (scrub_push[bank] && !slot_valid_q[bank][slot_tail_q[bank]]) begin
        slot_row_q[bank][slot_tail_q[bank]] <= s2_row_q[bank];
      end
    end
  end

  always_comb begin
    count = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      for (int lane = 0; lane < LanesPerBank; lane++) begin
        count += CountBits'(lane_counted[bank][lane]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_count_q <= '0;
    end else begin
      ecc_count_q <= count;
    end
  end

  assign ecc_count_o = ecc_count_q;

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
      s1_port_read_q <= grant & ~arb_write;
      s2_port_read_q <= s1_port_read_q;
      rsp_valid_q    <= s2_port_read_q;
      rsp_single_q   <= bank_single;
      rsp_double_q   <= bank_double;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_port_banks_q <= arb_banks;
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

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam int WaitBound = 2 * RoundRobin - 1;

  // Build per-port and per-bank terms outside the generate loops. A local
  // inside each loop copy was shared between the copies in simulation.
  logic [NumPorts-1:0]               req_stall;
  logic [NumPorts-1:0][   Banks-1:0] claim_banks;
  logic [   Banks-1:0][NumPorts-1:0] bank_claims;
  logic [   Banks-1:0]               urgent_taken;
  logic [   Banks-1:0]               s1_urgent_q;

  assign req_stall = req_valid_i & ~req_ready_o;

  // banks that each port asks for in this cycle, from its entry or its request
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      claim_banks[port] = '0;
      if (arb_valid[port]) begin
        claim_banks[port] = arb_banks[port];
      end else if (req_valid_i[port]) begin
        claim_banks[port] = req_banks_i[port];
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      for (int port = 0; port < NumPorts; port++) begin
        bank_claims[bank][port] = grant[port] && arb_banks[port][bank];
      end
    end
  end

  // banks that a priority port or a queued scrub holds or claims in this cycle
  always_comb begin
    urgent_taken = scrub_waiting;
    for (int port = 0; port < int'(PriorityPorts); port++) begin
      urgent_taken |= claim_banks[port];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_urgent_q <= '0;
    end else begin
      s1_urgent_q <= (urgent_taken & bank_take) & bank_rmw;
    end
  end

  if (Rows * RowBits / 8 != Bytes) begin : gen_bad_size
    $error("gn_bankbuf: %0d bytes is not a whole number of %0d-byte rows", Bytes, RowBits / 8);
  end

  if (PriorityPorts > NumPorts) begin : gen_bad_priority
    $error("gn_bankbuf: %0d priority ports of %0d", PriorityPorts, NumPorts);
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
        grant[port] && !arb_write[port] |-> ##3 rsp_valid_o[port]);

  end

  // A priority request that is taken with no earlier priority port asking
  // for its banks is granted in that cycle, and a priority port waits at
  // most one cycle in a row otherwise.
  if (PriorityPorts > 0) begin : gen_priority_checks
    logic [PriorityPorts-1:0] higher_overlap;
    logic [PriorityPorts-1:0] priority_wait;
    logic [PriorityPorts-1:0] waited_q;

    always_comb begin
      for (int port = 0; port < int'(PriorityPorts); port++) begin
        higher_overlap[port] = 1'b0;
        for (int other = 0; other < port; other++) begin
          if ((claim_banks[other] & claim_banks[port]) != '0) begin
            higher_overlap[port] = 1'b1;
          end
        end
        priority_wait[port] = (req_stall[port] && !entry_valid_q[port])
                              || (entry_valid_q[port] && !grant[port]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waited_q <= '0;
      end else begin
        waited_q <= priority_wait & ~higher_overlap;
      end
    end

    for (genvar port = 0; port < PriorityPorts; port++) begin : gen_port
      a_priority_same_cycle :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          req_valid_i[port] && req_ready_o[port] && !higher_overlap[port] |-> grant[port]);

      a_priority_wait :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          priority_wait[port] && !higher_overlap[port] |-> !waited_q[port]);
    end
  end

  // A round-robin request is granted within its bound of cycles that are not
  // excused. A cycle is excused when a priority port or a queued scrub holds
  // or claims a bank that the request or an older one asks for, or when
  // read-modify-writes are held back for a priority port.
  if (RoundRobin > 0) begin : gen_round_robin_checks
    logic [RoundRobin-1:0][31:0] wait_q;
    logic [RoundRobin-1:0]       rr_wait;
    logic [RoundRobin-1:0]       excused;
    logic [RoundRobin-1:0]       order_broken;

    always_comb begin
      for (int index = 0; index < int'(RoundRobin); index++) begin
        logic [Banks-1:0] chain;
        chain = arb_banks[int'(PriorityPorts)+index];
        for (int other = 0; other < int'(RoundRobin); other++) begin
          if (older[other][index] && arb_valid[int'(PriorityPorts)+other]) begin
            chain |= arb_banks[int'(PriorityPorts)+other];
          end
        end
        // two requests in arbitration rank one way round
        order_broken[index] = 1'b0;
        for (int other = 0; other < int'(RoundRobin); other++) begin
          if (other != index && arb_valid[int'(PriorityPorts)+index]
              && arb_valid[int'(PriorityPorts)+other]
              && older[other][index] == older[index][other]) begin
            order_broken[index] = 1'b1;
          end
        end
        rr_wait[index] = arb_valid[int'(PriorityPorts)+index] && !grant[int'(PriorityPorts)+index];
        excused[index] = hold_rmw || (chain & (urgent_taken | (busy & s1_urgent_q))) != '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else begin
        for (int index = 0; index < int'(RoundRobin); index++) begin
          if (!rr_wait[index]) begin
            wait_q[index] <= '0;
          end else if (!excused[index]) begin
            wait_q[index] <= wait_q[index] + 1;
          end
        end
      end
    end

    for (genvar index = 0; index < RoundRobin; index++) begin : gen_port
      a_round_robin_wait :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          rr_wait[index] && !excused[index] |-> wait_q[index] < 32'(WaitBound));

      a_age_order :
      assert property (@(posedge clk_i) disable iff (!rst_ni) (order_broken[index] == 1'b0));
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank_checks
    a_one_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {bank_claims[bank], scrub_grant[bank]}
    ));

    a_rmw_holds_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        s1_valid_q[bank] && s1_rmw_q[bank] |-> bank_claims[bank] == '0 && !scrub_grant[bank]);

    a_scrub_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        scrub_push[bank] |-> !slot_valid_q[bank][slot_tail_q[bank]]);

    a_scrub_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
        slot_valid_q[bank]
    ) <= ScrubBound);
  end
`endif

endmodule
