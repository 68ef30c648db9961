// ============================================================================
// gn_pu_vec_row.sv : VECTOR row operator passes
// ============================================================================

module gn_pu_vec_row
  import gn_pkg::*;
  import gn_seq_pkg::*;
  import gn_vec_pkg::Fp32Bits;
  import gn_vec_pkg::FmaStages;
  import gn_vec_pkg::RsqrtLatency;
  import gn_vec_pkg::SfuLatency;
  import gn_pu_vec_row_pkg::*;
#(
    parameter gn_cfg_t Cfg     = GnCfgFull,
    parameter type     piece_t = gn_wr_piece_t,

    localparam int unsigned Lanes = Cfg.vec_lanes
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         clear_i,
    input  logic                                         stop_i,
    // item settings, fixed while the item runs
    input  gn_vfmt_e                                     in_fmt_i,
    input  gn_vfmt_e                                     out_fmt_i,
    input  logic                                         len_en_i,
    input  logic      [              15:0]               cols_i,
    input  logic      [              31:0]               eps_i,
    input  logic      [              31:0]               out_scale_i,
    input  logic      [   BufAddrBits-1:0]               len_base_i,
    input  logic      [              15:0]               row_bytes_i,
    input  logic      [              31:0]               y_stride_i,
    // units of whole rows
    input  logic                                         unit_valid_i,
    output logic                                         unit_ready_o,
    input  logic                                         unit_slot_i,
    input  logic      [              15:0]               unit_row_i,
    input  logic      [               4:0]               unit_rows_i,
    input  logic                                         unit_last_i,
    input  gn_laddr_t                                    unit_y_addr_i,
    output logic                                         read_done_o,
    output logic                                         busy_o,
    output logic                                         ecc_error_o,
    // activation buffer: lengths and P
    output logic                                         abuf_req_valid_o,
    input  logic                                         abuf_req_ready_i,
    output logic      [    BufRowBits-1:0]               abuf_req_row_o,
    output logic      [      BufBanks-1:0]               abuf_req_banks_o,
    input  logic                                         abuf_rsp_valid_i,
    input  logic      [BufRowDataBits-1:0]               abuf_rsp_rdata_i,
    input  logic                                         abuf_rsp_double_i,
    // accumulator buffer port 0: X
    output logic                                         acc_req_valid_o,
    input  logic                                         acc_req_ready_i,
    output logic      [    BufRowBits-1:0]               acc_req_row_o,
    output logic      [      BufBanks-1:0]               acc_req_banks_o,
    input  logic                                         acc_rsp_valid_i,
    input  logic      [BufRowDataBits-1:0]               acc_rsp_rdata_i,
    input  logic                                         acc_rsp_double_i,
    // shared special-function unit of lane 0
    output logic                                         sfu_valid_o,
    output logic      [      Fp32Bits-1:0]               sfu_a_o,
    input  logic                                         sfu_valid_i,
    input  logic      [      Fp32Bits-1:0]               sfu_y_i,
    // lanes
    output logic                                         vec_valid_o,
    input  logic                                         vec_ready_i,
    output logic      [         Lanes-1:0][LaneBits-1:0] vec_acc_o,
    output logic      [         Lanes-1:0]               vec_mask_o,
    output logic      [         Lanes-1:0][        31:0] vec_wscale_o,
    output logic      [         Lanes-1:0][        31:0] vec_resid_o,
    output logic      [              63:0]               vec_tag_o,
    output gn_ofmt_e                                     vec_ofmt_o,
    output logic                                         vec_residual_o,
    output logic      [              31:0]               vec_xscale_o,
    output logic      [              31:0]               vec_oscale_o,
    input  logic                                         vec_out_valid_i,
    output logic                                         vec_out_ready_o,
    input  logic      [   HbmDataBits-1:0]               vec_out_bytes_i,
    input  logic      [              63:0]               vec_out_tag_i,
    // write coalescer
    output logic                                         wr_valid_o,
    input  logic                                         wr_ready_i,
    output piece_t                                       wr_piece_o
);

  localparam int unsigned Streams = 2;
  localparam int unsigned StreamX = 0;
  localparam int unsigned StreamAb = 1;
  localparam int unsigned RspDepth = 8;
  localparam int unsigned RspBits = $clog2(RspDepth + 1);
  localparam int unsigned OffsetDepth = 4;
  localparam int unsigned OrderDepth = 8;
  localparam int unsigned MaxRows = 16;
  localparam int unsigned RowBits = $clog2(MaxRows);
  localparam int unsigned Accs = 8;
  localparam int unsigned GroupBits = 12;
  localparam int unsigned DropCycles = SfuLatency + FmaStages + RsqrtLatency + 48;
  localparam logic [BufAddrBits-1:0] SlotBytes = BufAddrBits'(32768);

  typedef enum logic [1:0] {
    KindHead,
    KindReduce,
    KindOutput
  } kind_e;

  typedef struct packed {
    kind_e              kind;
    logic [RowBits-1:0] row;
    logic [15:0]        index;
    logic [4:0]         lanes;
    logic               row_end;
    logic               unit_end;
    logic               last;
    logic [3:0]         len_word;
    gn_laddr_t          y_addr;
    logic [16:0]        count;
    logic [31:0]        gain;
  } order_t;

  typedef struct packed {
    logic                  double_error;
    logic [WindowBits-1:0] window;
  } rsp_t;

  logic [1:0] x_log2;
  logic [1:0] y_log2;
  logic [GroupBits-1:0] groups;

  assign x_log2 = size_log2(in_fmt_i);
  assign y_log2 = size_log2(out_fmt_i);
  assign groups = GroupBits'((17'(cols_i) + 17'd15) >> 4);

  // ==========================================================================
  // Unit, pass and group counters
  // ==========================================================================

  // Pass 0 reads each row's length and sums its squares, pass 1 streams the
  // row through the lanes with RSQRT of the row as the X scale.
  logic                                       unit_active_q;
  logic                                       slot_q;
  logic      [                    15:0]       first_row_q;
  logic      [             RowBits-1:0]       last_row_q;
  logic                                       unit_last_q;
  logic                                       pass_q;
  logic                                       head_q;
  logic      [             RowBits-1:0]       row_q;
  logic      [           GroupBits-1:0]       group_q;
  logic      [         BufAddrBits-1:0]       x_row_q;
  gn_laddr_t                                  y_row_q;
  gn_laddr_t                                  y_first_q;
  logic                                       acc_row_busy_q;
  logic      [             MaxRows-1:0]       gain_ready_q;
  logic      [             MaxRows-1:0][31:0] gain_q;
  logic      [             MaxRows-1:0][16:0] count_q;
  logic      [             MaxRows-1:0][31:0] recip_q;
  logic      [$clog2(DropCycles+1)-1:0]       drop_q;

  logic      [             Streams-1:0]       needed;
  logic      [             Streams-1:0]       granted_q;
  logic      [             Streams-1:0]       held_q;
  logic      [             Streams-1:0]       req_valid;
  logic      [             Streams-1:0]       grant;
  logic      [             Streams-1:0]       credit_ok;
  logic                                       gate;
  logic                                       order_ready;
  logic                                       issue_done;
  logic                                       row_done;
  logic      [                    15:0]       group_index;
  logic      [           GroupBits-1:0]       group_left;
  logic      [                     4:0]       group_lanes;
  logic                                       group_final;
  logic      [         BufAddrBits-1:0]       x_addr;
  logic      [         BufAddrBits-1:0]       ab_addr;
  logic      [         BufAddrBits-1:0]       len_addr;
  logic                                       acc_take;
  logic                                       gain_set;
  logic      [             RowBits-1:0]       gain_row;
  logic      [                    31:0]       gain_value;
  order_t                                     order_in;

  assign group_index = 16'(group_q) << 4;
  assign group_left = GroupBits'((17'(cols_i) - 17'(group_index) + 17'd15) >> 4);
  assign group_lanes = (17'(cols_i) - 17'(group_index) >= 17'd16) ? 5'd16
                       : 5'(17'(cols_i) - 17'(group_index));
  assign group_final = group_q == groups - 1'b1;
  assign row_done = !head_q && group_final;

  assign x_addr = (slot_q ? SlotBytes : '0) + x_row_q + (BufAddrBits'(group_index) << x_log2);
  assign len_addr = len_base_i + (BufAddrBits'(first_row_q + 16'(row_q)) << 2);
  assign ab_addr = head_q ? len_addr : BufAddrBits'(group_index) << 2;

  always_comb begin
    needed = '0;
    if (head_q) begin
      needed[StreamAb] = len_en_i;
    end else begin
      needed[StreamX]  = 1'b1;
      needed[StreamAb] = pass_q;
    end
  end

  // A row's sums start only once the previous row has left the accumulator
  // staging, and its output pass only once its RSQRT is back.
  always_comb begin
    gate = 1'b1;
    if (!pass_q && !head_q && group_q == '0) gate = !acc_row_busy_q;
    if (pass_q && group_q == '0) gate = gain_ready_q[row_q];
  end

  assign req_valid  = held_q | ((unit_active_q && !stop_i && order_ready && gate)
                                ? (needed & ~granted_q & credit_ok) : '0);
  assign grant = req_valid & {abuf_req_ready_i, acc_req_ready_i};
  assign issue_done = unit_active_q && !stop_i && order_ready && gate
                      && ((needed & ~(granted_q | grant)) == '0);

  // 16 elements of four bytes take two banks, narrower ones one
  function automatic logic [BufBanks-1:0] bank_mask(input logic [2:0] bank,
                                                    input logic [1:0] elem_log2);
    return (elem_log2 == 2'd2) ? (BufBanks'(2'b11) << bank) : (BufBanks'(1'b1) << bank);
  endfunction

  assign acc_req_valid_o = req_valid[StreamX];
  assign acc_req_row_o = x_addr[BufAddrBits-1-:BufRowBits];
  assign acc_req_banks_o = bank_mask(x_addr[7:5], x_log2);
  assign abuf_req_valid_o = req_valid[StreamAb];
  assign abuf_req_row_o = ab_addr[BufAddrBits-1-:BufRowBits];
  assign abuf_req_banks_o = bank_mask(ab_addr[7:5], head_q ? 2'd0 : 2'd2);

  assign order_in = '{
          kind: head_q ? KindHead : (pass_q ? KindOutput : KindReduce),
          row: row_q,
          index: group_index,
          lanes: group_lanes,
          row_end: group_final,
          unit_end: pass_q && group_final && row_q == last_row_q,
          last: pass_q && group_final && row_q == last_row_q && unit_last_q,
          len_word: len_addr[5:2],
          y_addr: y_row_q + (gn_laddr_t'(group_index) << y_log2),
          count: count_q[row_q],
          gain: gain_q[row_q]
      };

  assign unit_ready_o = !unit_active_q && !stop_i && drop_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (clear_i) begin
      held_q <= '0;
    end else begin
      held_q <= req_valid & ~{abuf_req_ready_i, acc_req_ready_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_active_q <= 1'b0;
      slot_q        <= 1'b0;
      first_row_q   <= '0;
      last_row_q    <= '0;
      unit_last_q   <= 1'b0;
      pass_q        <= 1'b0;
      head_q        <= 1'b0;
      row_q         <= '0;
      group_q       <= '0;
      x_row_q       <= '0;
      y_row_q       <= '0;
      y_first_q     <= '0;
      granted_q     <= '0;
    end else if (clear_i || stop_i) begin
      unit_active_q <= 1'b0;
      granted_q     <= '0;
    end else if (unit_valid_i && unit_ready_o) begin
      unit_active_q <= 1'b1;
      slot_q        <= unit_slot_i;
      first_row_q   <= unit_row_i;
      last_row_q    <= RowBits'(unit_rows_i - 1'b1);
      unit_last_q   <= unit_last_i;
      pass_q        <= 1'b0;
      head_q        <= 1'b1;
      row_q         <= '0;
      group_q       <= '0;
      x_row_q       <= '0;
      y_first_q     <= unit_y_addr_i;
      granted_q     <= '0;
    end else if (issue_done) begin
      granted_q <= '0;
      if (head_q) begin
        head_q <= 1'b0;
      end else if (!group_final) begin
        group_q <= group_q + 1'b1;
      end else begin
        group_q <= '0;
        if (row_q != last_row_q) begin
          row_q   <= row_q + 1'b1;
          x_row_q <= x_row_q + BufAddrBits'(row_bytes_i);
          y_row_q <= y_row_q + y_stride_i;
          head_q  <= !pass_q;
        end else if (!pass_q) begin
          pass_q  <= 1'b1;
          row_q   <= '0;
          x_row_q <= '0;
          y_row_q <= y_first_q;
        end else begin
          unit_active_q <= 1'b0;
        end
      end
    end else begin
      granted_q <= granted_q | grant;
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  logic [Streams-1:0][               3:0] offset_head;
  logic [Streams-1:0]                     offset_ready;
  logic [Streams-1:0]                     offset_valid;
  logic [Streams-1:0][               3:0] offset_in;
  logic [Streams-1:0][               2:0] offset_count;
  logic [Streams-1:0]                     rsp_valid;
  logic [Streams-1:0][BufRowDataBits-1:0] rsp_rdata;
  logic [Streams-1:0]                     rsp_double;
  logic [Streams-1:0]                     fifo_ready;
  logic [Streams-1:0]                     fifo_push;
  logic [Streams-1:0]                     fifo_pop;
  logic [Streams-1:0]                     fifo_valid;
  rsp_t [Streams-1:0]                     fifo_in;
  rsp_t [Streams-1:0]                     fifo_out;
  logic [Streams-1:0][       RspBits-1:0] fifo_count;
  logic [Streams-1:0][               2:0] in_flight_q;

  assign offset_in[StreamX] = x_addr[7:4];
  assign offset_in[StreamAb] = {ab_addr[7:6], 2'b00};
  assign rsp_valid = {abuf_rsp_valid_i, acc_rsp_valid_i};
  assign rsp_rdata = {abuf_rsp_rdata_i, acc_rsp_rdata_i};
  assign rsp_double = {abuf_rsp_double_i, acc_rsp_double_i};

  for (genvar stream = 0; stream < Streams; stream++) begin : g_stream
    logic [BufRowDataBits+WindowBits-1:0] padded;

    gn_fifo #(
        .T    (logic [3:0]),
        .Depth(OffsetDepth)
    ) u_offset (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (1'b0),
        .in_valid_i (grant[stream]),
        .in_ready_o (offset_ready[stream]),
        .in_i       (offset_in[stream]),
        .out_valid_o(offset_valid[stream]),
        .out_ready_i(rsp_valid[stream]),
        .out_o      (offset_head[stream]),
        .count_o    (offset_count[stream])
    );

    assign padded = {{WindowBits{1'b0}}, rsp_rdata[stream]};
    assign fifo_in[stream] = '{
            double_error: rsp_double[stream],
            window: WindowBits'(padded >> {offset_head[stream], 7'b0})
        };
    assign fifo_push[stream] = rsp_valid[stream] && !stop_i && !clear_i;

    gn_fifo #(
        .T    (rsp_t),
        .Depth(RspDepth)
    ) u_rsp (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (stop_i || clear_i),
        .in_valid_i (fifo_push[stream]),
        .in_ready_o (fifo_ready[stream]),
        .in_i       (fifo_in[stream]),
        .out_valid_o(fifo_valid[stream]),
        .out_ready_i(fifo_pop[stream]),
        .out_o      (fifo_out[stream]),
        .count_o    (fifo_count[stream])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_flight_q[stream] <= '0;
      end else begin
        in_flight_q[stream] <= in_flight_q[stream] + 3'(grant[stream]) - 3'(rsp_valid[stream]);
      end
    end

    assign credit_ok[stream] = 32'(fifo_count[stream]) + 32'(in_flight_q[stream]) < RspDepth;
  end

  assign ecc_error_o = |(rsp_valid & rsp_double) && !stop_i;

  // ==========================================================================
  // Join
  // ==========================================================================

  logic                         order_valid;
  logic                         order_pop;
  order_t                       order_head;
  logic   [          3:0]       order_count;
  logic                         join_fire;
  logic   [         31:0]       len_value;
  logic   [         16:0]       head_count;
  logic   [         16:0]       row_count;
  logic   [         16:0]       valid_left;
  logic   [          4:0]       valid_lanes;
  logic   [    Lanes-1:0][31:0] join_x;
  logic   [    Lanes-1:0][31:0] reduce_x;
  logic   [GroupBits-1:0]       join_group;

  gn_fifo #(
      .T    (order_t),
      .Depth(OrderDepth)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (stop_i || clear_i),
      .in_valid_i (issue_done),
      .in_ready_o (order_ready),
      .in_i       (order_in),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_o      (order_head),
      .count_o    (order_count)
  );

  always_comb begin
    join_fire = 1'b0;
    if (order_valid && !stop_i) begin
      case (order_head.kind)
        KindHead:   join_fire = fifo_valid[StreamAb] || !len_en_i;
        KindReduce: join_fire = fifo_valid[StreamX];
        default:    join_fire = fifo_valid[StreamX] && fifo_valid[StreamAb] && vec_ready_i;
      endcase
    end
  end

  assign order_pop = join_fire;
  assign fifo_pop[StreamX] = join_fire && order_head.kind != KindHead;
  assign fifo_pop[StreamAb] = join_fire && (order_head.kind == KindOutput
                                            || (order_head.kind == KindHead && len_en_i));

  assign len_value = fifo_out[StreamAb].window[{order_head.len_word, 5'b0}+:32];
  assign head_count = !len_en_i ? 17'(cols_i)
                      : ((len_value >= 32'(cols_i)) ? 17'(cols_i) : 17'(len_value));
  assign row_count = order_head.kind == KindOutput ? order_head.count : count_q[order_head.row];

  // lanes past the valid length enter as +0 and are written as +0
  assign valid_left = row_count - 17'(order_head.index);
  assign valid_lanes = (row_count <= 17'(order_head.index)) ? 5'd0
                       : ((valid_left >= 17'(order_head.lanes)) ? order_head.lanes : 5'(valid_left));
  assign join_group = GroupBits'(order_head.index >> 4);

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      join_x[lane]   = widen(fifo_out[StreamX].window, in_fmt_i, lane);
      reduce_x[lane] = (5'(lane) < valid_lanes) ? join_x[lane] : '0;
    end
  end

  // ==========================================================================
  // Row lengths and RECIP of the length
  // ==========================================================================

  logic               recip_valid;
  logic [RowBits-1:0] recip_row;

  assign sfu_valid_o = join_fire && order_head.kind == KindHead;
  assign sfu_a_o     = count_to_fp32(head_count);

  gn_vec_delay #(
      .data_t(logic [RowBits-1:0]),
      .Depth (SfuLatency)
  ) u_recip_row (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sfu_valid_o),
      .data_i (order_head.row),
      .valid_o(recip_valid),
      .data_o (recip_row)
  );

  always_ff @(posedge clk_i) begin
    if (sfu_valid_o) begin
      count_q[order_head.row] <= head_count;
    end
    if (sfu_valid_i) begin
      recip_q[recip_row] <= sfu_y_i;
    end
  end

  // ==========================================================================
  // Sum of squares, tree and scalar step
  // ==========================================================================

  logic                                acc_valid;
  logic [Accs*Lanes-1:0][Fp32Bits-1:0] acc_partial;
  logic [   RowBits-1:0]               acc_row;
  logic                                acc_busy;
  logic                                tree_release;
  logic                                tree_valid;
  logic [  Fp32Bits-1:0]               tree_sum;
  logic [   RowBits-1:0]               tree_row;
  logic                                tree_busy;
  logic [      Accs-1:0]               unused_accs;
  logic                                flush;

  assign flush = stop_i || clear_i;

  always_comb begin
    for (int unsigned acc = 0; acc < Accs; acc++) begin
      unused_accs[acc] = groups < GroupBits'(Accs) && GroupBits'(acc) >= groups;
    end
  end

  gn_pu_vec_row_acc #(
      .Lanes  (Lanes),
      .Accs   (Accs),
      .RowBits(RowBits)
  ) u_acc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .in_valid_i   (join_fire && order_head.kind == KindReduce),
      .in_x_i       (reduce_x),
      .in_acc_i     (join_group[2:0]),
      .in_first_i   (join_group < GroupBits'(Accs)),
      .in_final_i   (join_group + GroupBits'(Accs) >= groups),
      .in_row_end_i (order_head.row_end),
      .in_unused_i  (unused_accs),
      .in_row_i     (order_head.row),
      .row_valid_o  (acc_valid),
      .row_ready_i  (tree_release),
      .row_partial_o(acc_partial),
      .row_o        (acc_row),
      .busy_o       (acc_busy)
  );

  assign acc_take = tree_release;

  gn_pu_vec_row_tree #(
      .Lanes   (Lanes),
      .Partials(Accs * Lanes),
      .RowBits (RowBits)
  ) u_tree (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .in_full_i   (acc_valid),
      .in_release_o(tree_release),
      .in_partial_i(acc_partial),
      .in_row_i    (acc_row),
      .out_valid_o (tree_valid),
      .out_sum_o   (tree_sum),
      .out_row_o   (tree_row),
      .busy_o      (tree_busy)
  );

  // v = fma(Q, RECIP(nf), EPS), then g = RSQRT(v) on lane 0
  logic               var_valid;
  logic [       31:0] var_value;
  logic [RowBits-1:0] var_row;
  logic               rsqrt_valid;
  logic [RowBits-1:0] rsqrt_row;
  logic               var_row_valid;
  logic               rsqrt_row_valid;

  gn_vec_fma u_var (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .valid_i (tree_valid),
      .a_i     (tree_sum),
      .b_i     (recip_q[tree_row]),
      .c_i     (eps_i),
      .valid_o (var_valid),
      .result_o(var_value)
  );

  gn_vec_delay #(
      .data_t(logic [RowBits-1:0]),
      .Depth (FmaStages)
  ) u_var_row (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(tree_valid),
      .data_i (tree_row),
      .valid_o(var_row_valid),
      .data_o (var_row)
  );

  gn_vec_rsqrt u_rsqrt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(var_valid),
      .a_i    (var_value),
      .valid_o(rsqrt_valid),
      .y_o    (gain_value)
  );

  gn_vec_delay #(
      .data_t(logic [RowBits-1:0]),
      .Depth (RsqrtLatency)
  ) u_rsqrt_row (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(var_valid),
      .data_i (var_row),
      .valid_o(rsqrt_row_valid),
      .data_o (rsqrt_row)
  );

  assign gain_set = rsqrt_valid && drop_q == '0 && !flush;
  assign gain_row = rsqrt_row;

  // Results of a stopped unit may still be in the scalar step, so they are
  // dropped for the longest path through it, counted from the first cycle
  // of the stop.
  logic flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_row_busy_q <= 1'b0;
      gain_ready_q   <= '0;
      drop_q         <= '0;
    end else if (flush) begin
      acc_row_busy_q <= 1'b0;
      gain_ready_q   <= '0;
      if (!flush_q) begin
        drop_q <= ($clog2(DropCycles + 1))'(DropCycles);
      end else if (drop_q != '0) begin
        drop_q <= drop_q - 1'b1;
      end
    end else begin
      if (drop_q != '0) begin
        drop_q <= drop_q - 1'b1;
      end
      if (issue_done && !pass_q && !head_q && group_q == '0) begin
        acc_row_busy_q <= 1'b1;
      end else if (acc_take) begin
        acc_row_busy_q <= 1'b0;
      end
      for (int unsigned row = 0; row < MaxRows; row++) begin
        if (gain_set && gain_row == RowBits'(row)) begin
          gain_ready_q[row] <= 1'b1;
        end else if (issue_done && pass_q && group_q == '0 && row_q == RowBits'(row)) begin
          gain_ready_q[row] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (gain_set) begin
      gain_q[gain_row] <= gain_value;
    end
  end

  // ==========================================================================
  // Output pass
  // ==========================================================================

  logic [63:0] join_tag;

  assign join_tag = {
    13'b0,
    order_head.last,
    valid_lanes,
    order_head.lanes,
    8'(order_head.lanes) << y_log2,
    order_head.y_addr
  };

  assign vec_valid_o = join_fire && order_head.kind == KindOutput;
  assign vec_tag_o = join_tag;
  assign vec_ofmt_o = gn_ofmt_e'(out_fmt_i);
  assign vec_residual_o = 1'b0;
  assign vec_xscale_o = order_head.gain;
  assign vec_oscale_o = out_scale_i;
  assign read_done_o = join_fire && order_head.unit_end;

  // y = (x (x) g) (x) P[i], the X-scale product and then the weight scale
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      vec_acc_o[lane]    = LaneBits'(join_x[lane]);
      vec_mask_o[lane]   = 5'(lane) < order_head.lanes;
      vec_wscale_o[lane] = fifo_out[StreamAb].window[32*lane+:32];
      vec_resid_o[lane]  = '0;
    end
  end

  logic [            4:0] out_valid_lanes;
  logic [HbmDataBits-1:0] out_keep;
  logic [            5:0] lanes_in_flight_q;

  assign out_valid_lanes = vec_out_tag_i[49:45];

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < HbmDataBits / 8; byte_index++) begin
      out_keep[8*byte_index+:8] = {8{(7'(byte_index) >> y_log2) < 7'(out_valid_lanes)}};
    end
  end

  assign wr_valid_o = vec_out_valid_i && !stop_i;
  assign vec_out_ready_o = wr_ready_i || stop_i;
  assign wr_piece_o = '{
          addr: vec_out_tag_i[31:0],
          nbytes: vec_out_tag_i[38:32],
          data: vec_out_bytes_i & out_keep,
          last: vec_out_tag_i[50]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_in_flight_q <= '0;
    end else begin
      lanes_in_flight_q <= lanes_in_flight_q + 6'(vec_valid_o && vec_ready_i)
                           - 6'(vec_out_valid_i && vec_out_ready_o);
    end
  end

  assign busy_o = unit_active_q || held_q != '0 || order_valid || fifo_valid != '0
                  || in_flight_q != '0 || lanes_in_flight_q != '0 || acc_busy || tree_busy
                  || drop_q != '0 || acc_row_busy_q || gain_ready_q != '0;

  logic unused_row;
  assign unused_row = ^{order_count, offset_valid, offset_ready, offset_count, fifo_ready,
                        vec_out_tag_i[63:51], vec_out_tag_i[44:39], x_addr[3:0], ab_addr[4:0],
                        fifo_out[StreamX].double_error, fifo_out[StreamAb].double_error,
                        group_left, row_done, recip_valid};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rsp_valid & ~offset_valid) == '0);

  a_response_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fifo_push & ~fifo_ready) == '0);

  a_offset_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant & ~offset_ready) == '0);

  a_lanes_ready_when_joined :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vec_valid_o |-> vec_ready_i);

  a_sfu_result_tagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sfu_valid_i == recip_valid);

  a_recip_before_tree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_valid |-> !(recip_valid && recip_row == tree_row));

  a_piece_fits_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o |-> wr_piece_o.nbytes <= 7'(BeatBytes) && wr_piece_o.nbytes != '0);

  a_no_lane_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lanes_in_flight_q != '1);

  a_scalar_rows_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      var_row_valid == var_valid && rsqrt_row_valid == rsqrt_valid);
`endif

endmodule
