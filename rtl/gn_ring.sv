// ============================================================================
// gn_ring.sv : ring memory with host AXI4 window
// ============================================================================

module gn_ring
  import gn_pkg::*;
#(
    parameter gn_cfg_t Cfg   = GnCfgFull,
    parameter type     req_t = gn_host_req_t,
    parameter type     rsp_t = gn_host_rsp_t,

    localparam int unsigned RowBytes      = HostDataBits / 8,
    localparam int unsigned Rows          = Cfg.ring_bytes / RowBytes,
    localparam int unsigned RowBits       = $clog2(Rows),
    localparam int unsigned OffsetBits    = $clog2(Cfg.ring_bytes),
    localparam int unsigned LaneCountBits = $clog2(HostDataBits / 64 + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  req_t host_req_i,
    output rsp_t host_rsp_o,

    input  logic                    fetch_valid_i,
    output logic                    fetch_ready_o,
    input  logic [     RowBits-1:0] fetch_row_i,
    output logic                    fetch_rsp_valid_o,
    output logic [HostDataBits-1:0] fetch_rsp_data_o,
    output logic                    fetch_rsp_double_o,

    input  logic                     cpl_valid_i,
    output logic                     cpl_ready_o,
    input  logic [   OffsetBits-1:0] cpl_addr_i,
    input  logic [CplRecBytes*8-1:0] cpl_data_i,

    output logic [LaneCountBits-1:0] ecc_corrected_o
);

  localparam int unsigned Lanes = HostDataBits / 64;
  localparam int unsigned BankBits = HostDataBits / 2;
  localparam int unsigned CheckBits = Lanes * 8;
  localparam int unsigned BeatsBits = 9;
  localparam int unsigned SpanBits = OffsetBits + 2;
  localparam logic [SpanBits-1:0] WindowEnd = SpanBits'(Cfg.ring_bytes);
  localparam logic [2:0] MaxSize = 3'($clog2(RowBytes));
  localparam int unsigned RspDepth = 2;
  localparam logic [7:0] PoisonCheck = 8'h03;

  typedef enum logic [2:0] {
    OpHostRead,
    OpHostWrite,
    OpHostMerge,
    OpCplMerge,
    OpFetch
  } ring_op_e;

  typedef enum logic [1:0] {
    PortIdle,
    PortData,
    PortResp
  } port_state_e;

  // ==========================================================================
  // Burst address helpers
  // ==========================================================================

  function automatic logic [1:0] burst_error(input gn_axi_addr_t addr, input logic [7:0] len,
                                             input logic [2:0] size, input logic [1:0] burst);
    logic [SpanBits-1:0] step;
    logic [SpanBits-1:0] first;
    logic [SpanBits-1:0] span;
    logic [SpanBits-1:0] last;
    step  = SpanBits'(1) << size;
    first = SpanBits'(addr[OffsetBits-1:0]) & ~(step - 1'b1);
    span  = SpanBits'({1'b0, len} + 9'd1) << size;
    last  = first + span;
    if (addr[AxiAddrBits-1:OffsetBits] != '0 || last > WindowEnd) begin
      return AxiRespDecerr;
    end
    if (burst != AxiBurstIncr || size > MaxSize) begin
      return AxiRespSlverr;
    end
    return AxiRespOkay;
  endfunction

  function automatic logic [RowBytes-1:0] beat_lanes(input logic [5:0] addr,
                                                     input logic [2:0] size);
    logic [RowBytes-1:0] lanes;
    logic [5:0] low;
    logic [5:0] high;
    low  = addr;
    high = (addr & ~((6'd1 << size) - 6'd1)) + ((6'd1 << size) - 6'd1);
    for (int lane = 0; lane < RowBytes; lane++) begin
      lanes[lane] = (6'(lane) >= low) && (6'(lane) <= high);
    end
    return lanes;
  endfunction

  function automatic logic [OffsetBits-1:0] next_addr(input logic [OffsetBits-1:0] addr,
                                                      input logic [2:0] size);
    logic [OffsetBits-1:0] step;
    step = OffsetBits'(1) << size;
    return (addr & ~(step - 1'b1)) + step;
  endfunction

  function automatic logic [HostDataBits-1:0] expand_bytes(input logic [RowBytes-1:0] mask);
    logic [HostDataBits-1:0] bits;
    for (int lane = 0; lane < RowBytes; lane++) begin
      bits[lane*8+:8] = {8{mask[lane]}};
    end
    return bits;
  endfunction

  // ==========================================================================
  // Macro pipeline signals
  // ==========================================================================

  logic                           mem_ce;
  logic                           mem_we;
  logic        [     RowBits-1:0] mem_row;
  logic        [HostDataBits-1:0] mem_wdata;
  logic        [   CheckBits-1:0] mem_wcheck;
  logic        [   CheckBits-1:0] fresh_check;
  logic        [       Lanes-1:0] lane_poison;
  logic        [HostDataBits-1:0] mem_rdata;
  logic        [   CheckBits-1:0] mem_rcheck;
  logic        [HostDataBits-1:0] fixed_data;
  logic        [       Lanes-1:0] lane_single;
  logic        [       Lanes-1:0] lane_double;

  logic                           read_valid_q;
  ring_op_e                       read_op_q;
  logic        [     RowBits-1:0] read_row_q;
  logic        [    RowBytes-1:0] read_mask_q;
  logic        [HostDataBits-1:0] read_wdata_q;
  logic                           read_last_q;
  logic                           merge_now;

  // ==========================================================================
  // Host write port
  // ==========================================================================

  port_state_e                    write_state_q;
  logic        [  HostIdBits-1:0] write_id_q;
  logic        [             2:0] write_size_q;
  logic        [  OffsetBits-1:0] write_addr_q;
  logic        [             1:0] write_err_q;
  logic                           write_grant;
  logic                           write_beat;
  logic        [    RowBytes-1:0] write_mask;
  logic                           write_full;

  assign write_mask = host_req_i.w.strb & beat_lanes(write_addr_q[5:0], write_size_q);
  assign write_full = &write_mask;
  assign write_beat = host_req_i.w_valid && host_rsp_o.w_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_state_q <= PortIdle;
      write_id_q    <= '0;
      write_size_q  <= '0;
      write_addr_q  <= '0;
      write_err_q   <= AxiRespOkay;
    end else begin
      case (write_state_q)
        PortIdle: begin
          if (host_req_i.aw_valid) begin
            write_state_q <= PortData;
            write_id_q <= host_req_i.aw.id;
            write_size_q <= host_req_i.aw.size;
            write_addr_q <= host_req_i.aw.addr[OffsetBits-1:0];
            write_err_q <= burst_error(
                host_req_i.aw.addr, host_req_i.aw.len, host_req_i.aw.size, host_req_i.aw.burst
            );
          end
        end
        PortData: begin
          if (write_beat) begin
            write_addr_q <= next_addr(write_addr_q, write_size_q);
            if (host_req_i.w.last) begin
              write_state_q <= PortResp;
            end
          end
        end
        default: begin
          if (host_req_i.b_ready) begin
            write_state_q <= PortIdle;
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Host read port
  // ==========================================================================

  port_state_e                  read_state_q;
  logic        [HostIdBits-1:0] read_id_q;
  logic        [           2:0] read_size_q;
  logic        [OffsetBits-1:0] read_addr_q;
  logic        [           1:0] read_err_q;
  logic        [ BeatsBits-1:0] read_left_q;
  logic                         read_grant;
  logic                         read_err_beat;
  logic                         read_issue;
  logic                         rsp_push;
  gn_host_r_t                   rsp_in;
  logic                         rsp_ready;
  logic        [           1:0] rsp_count;
  logic                         rsp_room;

  assign rsp_room = (32'(rsp_count) + 32'(read_valid_q && read_op_q == OpHostRead)) < RspDepth;
  assign read_err_beat = (read_state_q == PortData) && (read_err_q != AxiRespOkay) && rsp_room;
  assign read_issue = read_grant || read_err_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_state_q <= PortIdle;
      read_id_q    <= '0;
      read_size_q  <= '0;
      read_addr_q  <= '0;
      read_err_q   <= AxiRespOkay;
      read_left_q  <= '0;
    end else begin
      case (read_state_q)
        PortIdle: begin
          if (host_req_i.ar_valid) begin
            read_state_q <= PortData;
            read_id_q <= host_req_i.ar.id;
            read_size_q <= host_req_i.ar.size;
            read_addr_q <= host_req_i.ar.addr[OffsetBits-1:0];
            read_err_q <= burst_error(
                host_req_i.ar.addr, host_req_i.ar.len, host_req_i.ar.size, host_req_i.ar.burst
            );
            read_left_q <= BeatsBits'(host_req_i.ar.len) + 1'b1;
          end
        end
        default: begin
          if (read_issue) begin
            read_addr_q <= next_addr(read_addr_q, read_size_q);
            read_left_q <= read_left_q - 1'b1;
            if (read_left_q == BeatsBits'(1)) begin
              read_state_q <= PortIdle;
            end
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Fetch and completion requests
  // ==========================================================================

  // Both requests are registered on arrival, so that no ready or host
  // response depends on them in the cycle they are raised. A completion
  // stays requested until its merge, which is when CPL_READY rises, and the
  // copy is dropped in that cycle.
  logic                     cpl_valid_q;
  logic [   OffsetBits-1:0] cpl_addr_q;
  logic [CplRecBytes*8-1:0] cpl_data_q;
  logic                     fetch_queued;
  logic                     fetch_grant;
  logic [      RowBits-1:0] fetch_row;
  logic [              1:0] fetch_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
    end else begin
      cpl_valid_q <= cpl_valid_i && !cpl_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    cpl_addr_q <= cpl_addr_i;
    cpl_data_q <= cpl_data_i;
  end

  gn_fifo #(
      .T    (logic [RowBits-1:0]),
      .Depth(2)
  ) u_fetch_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (fetch_valid_i),
      .in_ready_o (fetch_ready_o),
      .in_i       (fetch_row_i),
      .out_valid_o(fetch_queued),
      .out_ready_i(fetch_grant),
      .out_o      (fetch_row),
      .count_o    (fetch_count)
  );

  logic unused_fetch_count;
  assign unused_fetch_count = ^fetch_count;

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  // Completion and fetch requests are rare and short, so they go first. The
  // host read and write ports alternate when both wait.
  logic host_turn_q;
  logic cpl_grant;
  logic write_wants;
  logic write_slot;
  logic read_wants;

  assign write_wants = (write_state_q == PortData) && (write_err_q == AxiRespOkay) &&
      host_req_i.w_valid;
  assign read_wants = (read_state_q == PortData) && (read_err_q == AxiRespOkay) && rsp_room;

  assign cpl_grant = !merge_now && cpl_valid_q && !(read_valid_q && read_op_q == OpCplMerge);
  assign fetch_grant = !merge_now && !cpl_grant && fetch_queued;
  assign write_slot = !merge_now && !cpl_grant && !fetch_queued && (!read_wants || host_turn_q);
  assign write_grant = write_wants && write_slot;
  assign read_grant = !merge_now && !cpl_grant && !fetch_queued && read_wants &&
      (!write_wants || !host_turn_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_turn_q <= 1'b0;
    end else if (write_grant || read_grant) begin
      host_turn_q <= read_grant;
    end
  end

  // ==========================================================================
  // Issue
  // ==========================================================================

  logic [HostDataBits-1:0] merge_bits;
  logic [HostDataBits-1:0] merged;

  assign merge_now  = read_valid_q && (read_op_q == OpHostMerge || read_op_q == OpCplMerge);
  assign merge_bits = expand_bytes(read_mask_q);
  assign merged     = (fixed_data & ~merge_bits) | (read_wdata_q & merge_bits);

  always_comb begin
    mem_ce    = 1'b0;
    mem_we    = 1'b0;
    mem_row   = '0;
    mem_wdata = host_req_i.w.data;
    if (merge_now) begin
      mem_ce    = 1'b1;
      mem_we    = 1'b1;
      mem_row   = read_row_q;
      mem_wdata = merged;
    end else if (cpl_grant) begin
      mem_ce  = 1'b1;
      mem_row = cpl_addr_q[OffsetBits-1:6];
    end else if (fetch_grant) begin
      mem_ce  = 1'b1;
      mem_row = fetch_row;
    end else if (write_grant) begin
      mem_ce  = 1'b1;
      mem_we  = write_full;
      mem_row = write_addr_q[OffsetBits-1:6];
    end else if (read_grant) begin
      mem_ce  = 1'b1;
      mem_row = read_addr_q[OffsetBits-1:6];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_op_q    <= OpHostRead;
    end else begin
      read_valid_q <= mem_ce && !mem_we;
      if (cpl_grant) begin
        read_op_q <= OpCplMerge;
      end else if (fetch_grant) begin
        read_op_q <= OpFetch;
      end else if (write_grant) begin
        read_op_q <= OpHostMerge;
      end else begin
        read_op_q <= OpHostRead;
      end
    end
  end

  // payload of the access in flight
  always_ff @(posedge clk_i) begin
    read_row_q <= mem_row;
    if (cpl_grant) begin
      read_mask_q  <= RowBytes'({CplRecBytes{1'b1}}) << cpl_addr_q[5:0];
      read_wdata_q <= HostDataBits'(cpl_data_q) << (8 * cpl_addr_q[5:0]);
    end else begin
      read_mask_q  <= write_mask;
      read_wdata_q <= host_req_i.w.data;
    end
    read_last_q <= (read_left_q == BeatsBits'(1));
  end

  // ==========================================================================
  // Macros and SECDED
  // ==========================================================================

  // A merged lane that read back uncorrectable and is not overwritten whole
  // is written with two check bits inverted. It then decodes as a double
  // error again, so fresh check bits cannot hide the corruption.
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    gn_secded_enc u_enc (
        .data_i (mem_wdata[lane*64+:64]),
        .check_o(fresh_check[lane*8+:8])
    );

    assign lane_poison[lane] = merge_now && lane_double[lane] && !(&read_mask_q[lane*8+:8]);
    assign mem_wcheck[lane*8+:8] = fresh_check[lane*8+:8] ^ (lane_poison[lane] ? PoisonCheck : '0);

    gn_secded_dec u_dec (
        .data_i  (mem_rdata[lane*64+:64]),
        .check_i (mem_rcheck[lane*8+:8]),
        .data_o  (fixed_data[lane*64+:64]),
        .single_o(lane_single[lane]),
        .double_o(lane_double[lane])
    );
  end

  for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
    gn_sram_1rw #(
        .Words(Rows),
        .Bits (BankBits)
    ) u_data (
        .clk_i  (clk_i),
        .ce_i   (mem_ce),
        .we_i   (mem_we),
        .addr_i (mem_row),
        .wdata_i(mem_wdata[bank*BankBits+:BankBits]),
        .rdata_o(mem_rdata[bank*BankBits+:BankBits])
    );

    gn_sram_1rw #(
        .Words(Rows),
        .Bits (CheckBits / 2)
    ) u_check (
        .clk_i  (clk_i),
        .ce_i   (mem_ce),
        .we_i   (mem_we),
        .addr_i (mem_row),
        .wdata_i(mem_wcheck[bank*CheckBits/2+:CheckBits/2]),
        .rdata_o(mem_rcheck[bank*CheckBits/2+:CheckBits/2])
    );
  end

  always_comb begin
    ecc_corrected_o = '0;
    if (read_valid_q) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        ecc_corrected_o += LaneCountBits'(lane_single[lane]);
      end
    end
  end

  // ==========================================================================
  // Read returns
  // ==========================================================================

  assign fetch_rsp_valid_o  = read_valid_q && read_op_q == OpFetch;
  assign fetch_rsp_data_o   = fixed_data;
  assign fetch_rsp_double_o = |lane_double;

  always_comb begin
    rsp_push    = read_err_beat || (read_valid_q && read_op_q == OpHostRead);
    rsp_in.id   = read_id_q;
    rsp_in.data = '0;
    rsp_in.resp = read_err_q;
    rsp_in.last = (read_left_q == BeatsBits'(1));
    if (read_valid_q && read_op_q == OpHostRead) begin
      rsp_in.data = fixed_data;
      rsp_in.resp = (|lane_double) ? AxiRespSlverr : AxiRespOkay;
      rsp_in.last = read_last_q;
    end
  end

  gn_host_r_t rsp_out;
  logic       rsp_valid;

  gn_fifo #(
      .T    (gn_host_r_t),
      .Depth(RspDepth)
  ) u_rsp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (rsp_push),
      .in_ready_o (rsp_ready),
      .in_i       (rsp_in),
      .out_valid_o(rsp_valid),
      .out_ready_i(host_req_i.r_ready),
      .out_o      (rsp_out),
      .count_o    (rsp_count)
  );

  // ==========================================================================
  // Host responses
  // ==========================================================================

  always_comb begin
    host_rsp_o = '0;
    host_rsp_o.aw_ready = (write_state_q == PortIdle);
    // W_READY does not wait for W_VALID, to keep the host port free of a
    // combinational path from request to response.
    host_rsp_o.w_ready  = (write_state_q == PortData) &&
        ((write_err_q != AxiRespOkay) || write_slot);
    host_rsp_o.b_valid = (write_state_q == PortResp);
    host_rsp_o.b.id = write_id_q;
    host_rsp_o.b.resp = write_err_q;
    host_rsp_o.ar_ready = (read_state_q == PortIdle);
    host_rsp_o.r_valid = rsp_valid;
    host_rsp_o.r = rsp_out;
    // The FIFO storage is not reset, so LAST and RESP are held at zero while
    // no beat is offered.
    host_rsp_o.r.last = rsp_valid && rsp_out.last;
    host_rsp_o.r.resp = rsp_valid ? rsp_out.resp : AxiRespOkay;
  end

  assign cpl_ready_o = merge_now && read_op_q == OpCplMerge;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_rsp_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_push |-> rsp_ready);

  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_rsp_o.r_valid && !host_req_i.r_ready |=> host_rsp_o.r_valid && $stable(
      host_rsp_o.r
  ));

  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_rsp_o.b_valid && !host_req_i.b_ready |=> host_rsp_o.b_valid && $stable(
      host_rsp_o.b
  ));

  a_merge_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_now |-> !(cpl_grant || fetch_grant || write_grant || read_grant));

  a_cpl_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid_i |-> cpl_addr_i[4:0] == '0);

  a_cpl_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_i && !cpl_ready_o |=> cpl_valid_i && $stable(
      cpl_addr_i
  ) && $stable(
      cpl_data_i
  ));
`endif

endmodule
