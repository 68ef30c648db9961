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
  import gn_vec_pkg::gn_sfu_op_e;
  import gn_vec_pkg::gn_vec_dexp_t;
  import gn_vec_pkg::gn_wide_t;
  import gn_vec_pkg::fp32_to_wide;
  import gn_vec_pkg::wide_moved;
  import gn_pu_vec_row_pkg::*;
#(
    parameter gn_cfg_t Cfg     = GnCfgFull,
    parameter type     piece_t = gn_wr_piece_t,

    localparam int unsigned Lanes = Cfg.vec_lanes
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            clear_i,
    input  logic                                            stop_i,
    // item settings, fixed while the item runs
    input  logic                                            softmax_i,
    input  logic         [              31:0]               scale_i,
    input  gn_vfmt_e                                        in_fmt_i,
    input  gn_vfmt_e                                        out_fmt_i,
    input  logic                                            len_en_i,
    input  logic         [              15:0]               cols_i,
    input  logic         [              31:0]               eps_i,
    input  logic         [              31:0]               out_scale_i,
    input  logic         [   BufAddrBits-1:0]               len_base_i,
    input  logic         [              15:0]               row_bytes_i,
    input  logic         [              31:0]               y_stride_i,
    // units of whole rows
    input  logic                                            unit_valid_i,
    output logic                                            unit_ready_o,
    input  logic                                            unit_slot_i,
    input  logic         [              15:0]               unit_row_i,
    input  logic         [               4:0]               unit_rows_i,
    input  logic                                            unit_last_i,
    input  gn_laddr_t                                       unit_y_addr_i,
    output logic                                            read_done_o,
    output logic                                            busy_o,
    output logic                                            ecc_error_o,
    // activation buffer: lengths and P
    output logic                                            abuf_req_valid_o,
    input  logic                                            abuf_req_ready_i,
    output logic         [    BufRowBits-1:0]               abuf_req_row_o,
    output logic         [      BufBanks-1:0]               abuf_req_banks_o,
    input  logic                                            abuf_rsp_valid_i,
    input  logic         [BufRowDataBits-1:0]               abuf_rsp_rdata_i,
    input  logic                                            abuf_rsp_double_i,
    // accumulator buffer port 0: X
    output logic                                            acc_req_valid_o,
    input  logic                                            acc_req_ready_i,
    output logic         [    BufRowBits-1:0]               acc_req_row_o,
    output logic         [      BufBanks-1:0]               acc_req_banks_o,
    input  logic                                            acc_rsp_valid_i,
    input  logic         [BufRowDataBits-1:0]               acc_rsp_rdata_i,
    input  logic                                            acc_rsp_double_i,
    // shared special-function unit of lane 0
    output logic                                            sfu_valid_o,
    output logic         [      Fp32Bits-1:0]               sfu_a_o,
    input  logic                                            sfu_valid_i,
    input  logic         [      Fp32Bits-1:0]               sfu_y_i,
    // all sixteen special-function units for softmax
    output logic                                            soft_sfu_valid_o,
    output gn_sfu_op_e                                      soft_sfu_op_o,
    output logic         [         Lanes-1:0][        31:0] soft_sfu_a_o,
    output logic         [         Lanes-1:0][        31:0] soft_sfu_b_o,
    input  logic                                            soft_sfu_valid_i,
    input  logic         [         Lanes-1:0][        31:0] soft_sfu_y_i,
    input  gn_wide_t     [         Lanes-1:0]               soft_sfu_wide_i,
    // lanes
    output logic                                            vec_valid_o,
    input  logic                                            vec_ready_i,
    output logic         [         Lanes-1:0][LaneBits-1:0] vec_acc_o,
    output logic         [         Lanes-1:0]               vec_mask_o,
    output logic         [         Lanes-1:0][        31:0] vec_wscale_o,
    output logic         [         Lanes-1:0][        31:0] vec_resid_o,
    output gn_vec_dexp_t [         Lanes-1:0]               vec_dexp_o,
    output logic         [              63:0]               vec_tag_o,
    output gn_ofmt_e                                        vec_ofmt_o,
    output logic                                            vec_residual_o,
    output logic         [              31:0]               vec_xscale_o,
    output logic         [              31:0]               vec_oscale_o,
    output logic                                            soft_vec_valid_o,
    output logic         [         Lanes-1:0][LaneBits-1:0] soft_vec_acc_o,
    output logic         [         Lanes-1:0]               soft_vec_mask_o,
    output gn_vec_dexp_t [         Lanes-1:0]               soft_vec_dexp_o,
    output logic         [              63:0]               soft_vec_tag_o,
    output logic         [              31:0]               soft_vec_xscale_o,
    input  logic                                            vec_out_valid_i,
    output logic                                            vec_out_ready_o,
    input  logic         [   HbmDataBits-1:0]               vec_out_bytes_i,
    input  logic         [              63:0]               vec_out_tag_i,
    // write coalescer
    output logic                                            wr_valid_o,
    input  logic                                            wr_ready_i,
    output piece_t                                          wr_piece_o
);

  localparam int unsigned Streams = 2;
  localparam int unsigned StreamX = 0;
  localparam int unsigned StreamAb = 1;
  localparam int unsigned RspDepth = 8;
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
    KindOutput,
    KindSoft
  } kind_e;

  typedef struct packed {
    kind_e              kind;
    soft_step_e         step;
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

  typedef struct packed {logic [WindowBits-1:0] window;} window_t;

  typedef struct packed {
    logic [63:0]          tag;
    logic [Lanes-1:0]     mask;
    logic [31:0]          gain;
    gn_wide_t [Lanes-1:0] x;
    gn_wide_t [Lanes-1:0] weight;
  } stage_t;

  logic                       unit_take;
  logic                       softmax_q;
  logic     [           31:0] scale_q;
  gn_vfmt_e                   in_fmt_q;
  gn_vfmt_e                   out_fmt_q;
  logic                       len_en_q;
  logic     [           15:0] cols_q;
  logic     [           31:0] eps_q;
  logic     [           31:0] out_scale_q;
  logic     [BufAddrBits-1:0] len_base_q;
  logic     [           15:0] row_bytes_q;
  logic     [           31:0] y_stride_q;
  logic     [            1:0] x_log2_q;
  logic     [            1:0] y_log2;
  logic     [  GroupBits-1:0] groups;

  assign y_log2 = size_log2(out_fmt_q);
  assign groups = GroupBits'((17'(cols_q) + 17'd15) >> 4);

  // ==========================================================================
  // Unit, pass and group counters
  // ==========================================================================

  // Pass 0 reads each row's length and sums its squares, pass 1 streams the
  // row through the lanes with RSQRT of the row as the X scale. SOFTMAX finds
  // the row maxima in pass 0 and runs its sum pass ahead of pass 1.
  logic                                       unit_active_q;
  logic                                       slot_q;
  logic      [                    15:0]       first_row_q;
  logic      [             RowBits-1:0]       last_row_q;
  logic                                       unit_last_q;
  logic                                       pass_q;
  logic                                       sum_pass_q;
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
  logic                                       acc_row_start;
  logic      [                     1:0]       acc_rows_q;
  logic      [                     1:0]       acc_rows_next;
  logic      [             MaxRows-1:0]       max_ready;
  logic                                       soft_room;
  logic                                       soft_hold;
  logic                                       soft_acc_valid;
  logic      [               Lanes-1:0][31:0] soft_acc_x;
  soft_tag_t                                  soft_acc_tag;
  logic                                       soft_gain_set;
  logic      [             RowBits-1:0]       soft_gain_row;
  logic      [                    31:0]       soft_gain;
  logic                                       soft_busy;
  logic                                       gain_set;
  logic      [             RowBits-1:0]       gain_row;
  logic      [                    31:0]       gain_value;
  order_t                                     order_in;

  assign group_index = 16'(group_q) << 4;
  assign group_left = GroupBits'((17'(cols_q) - 17'(group_index) + 17'd15) >> 4);
  assign group_lanes = (17'(cols_q) - 17'(group_index) >= 17'd16) ? 5'd16
                       : 5'(17'(cols_q) - 17'(group_index));
  assign group_final = group_q == groups - 1'b1;
  assign row_done = !head_q && group_final;

  assign x_addr = (slot_q ? SlotBytes : '0) + x_row_q + (BufAddrBits'(group_index) << x_log2_q);
  assign len_addr = len_base_q + (BufAddrBits'(first_row_q + 16'(row_q)) << 2);
  assign ab_addr = head_q ? len_addr : BufAddrBits'(group_index) << 2;

  always_comb begin
    needed = '0;
    if (head_q) begin
      needed[StreamAb] = len_en_q;
    end else begin
      needed[StreamX]  = 1'b1;
      needed[StreamAb] = pass_q && !softmax_q;
    end
  end

  // A row's sums start only while fewer than two rows are between issue and
  // the tree, the staging and held files of the accumulators, and its output
  // pass only once its gain is back.
  always_comb begin
    gate = 1'b1;
    if (!pass_q && !head_q && group_q == '0) gate = !acc_row_busy_q;
    if (pass_q && group_q == '0) gate = gain_ready_q[row_q];
    if (sum_pass_q && group_q == '0) gate = max_ready[row_q] && !acc_row_busy_q;
  end

  assign req_valid  = held_q | ((unit_active_q && order_ready && gate)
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
  assign acc_req_banks_o = bank_mask(x_addr[7:5], x_log2_q);
  assign abuf_req_valid_o = req_valid[StreamAb];
  assign abuf_req_row_o = ab_addr[BufAddrBits-1-:BufRowBits];
  assign abuf_req_banks_o = bank_mask(ab_addr[7:5], head_q ? 2'd0 : 2'd2);

  assign order_in = '{
          kind: head_q ? KindHead : (softmax_q ? KindSoft : (pass_q ? KindOutput : KindReduce)),
          step: !pass_q ? StepMax : (sum_pass_q ? StepSum : StepOut),
          row: row_q,
          index: group_index,
          lanes: group_lanes,
          row_end: group_final,
          unit_end: pass_q && !sum_pass_q && group_final && row_q == last_row_q,
          last: pass_q && !sum_pass_q && group_final && row_q == last_row_q && unit_last_q,
          len_word: len_addr[5:2],
          y_addr: y_row_q + (gn_laddr_t'(group_index) << y_log2),
          count: count_q[row_q],
          gain: gain_q[row_q]
      };

  // A unit is never offered during a stop or a clear, and one offered then is
  // not taken, so the ready leaves from flops alone.
  assign unit_ready_o = !unit_active_q && drop_q == '0;
  assign unit_take = unit_valid_i && unit_ready_o && !clear_i && !stop_i;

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
      sum_pass_q    <= 1'b0;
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
    end else if (unit_take) begin
      unit_active_q <= 1'b1;
      slot_q        <= unit_slot_i;
      first_row_q   <= unit_row_i;
      last_row_q    <= RowBits'(unit_rows_i - 1'b1);
      unit_last_q   <= unit_last_i;
      pass_q        <= 1'b0;
      sum_pass_q    <= 1'b0;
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
          x_row_q <= x_row_q + BufAddrBits'(row_bytes_q);
          y_row_q <= y_row_q + y_stride_q;
          head_q  <= !pass_q;
        end else if (!pass_q) begin
          pass_q     <= 1'b1;
          sum_pass_q <= softmax_q;
          row_q      <= '0;
          x_row_q    <= '0;
          y_row_q    <= y_first_q;
        end else if (sum_pass_q) begin
          sum_pass_q <= 1'b0;
          row_q      <= '0;
          x_row_q    <= '0;
          y_row_q    <= y_first_q;
        end else begin
          unit_active_q <= 1'b0;
        end
      end
    end else begin
      granted_q <= granted_q | grant;
    end
  end

  // The item settings are taken with each unit, so that their ports drive
  // these flops only. They change only between items, while the engine is
  // idle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      softmax_q   <= 1'b0;
      scale_q     <= '0;
      in_fmt_q    <= VfmtFp32;
      out_fmt_q   <= VfmtFp32;
      len_en_q    <= 1'b0;
      cols_q      <= '0;
      eps_q       <= '0;
      out_scale_q <= '0;
      len_base_q  <= '0;
      row_bytes_q <= '0;
      y_stride_q  <= '0;
      x_log2_q    <= size_log2(VfmtFp32);
    end else if (unit_take) begin
      softmax_q   <= softmax_i;
      scale_q     <= scale_i;
      in_fmt_q    <= in_fmt_i;
      out_fmt_q   <= out_fmt_i;
      len_en_q    <= len_en_i;
      cols_q      <= cols_i;
      eps_q       <= eps_i;
      out_scale_q <= out_scale_i;
      len_base_q  <= len_base_i;
      row_bytes_q <= row_bytes_i;
      y_stride_q  <= y_stride_i;
      x_log2_q    <= size_log2(in_fmt_i);
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  logic    [Streams-1:0][               3:0] column_in;
  logic    [Streams-1:0]                     rsp_valid;
  logic    [Streams-1:0][BufRowDataBits-1:0] rsp_rdata;
  logic    [Streams-1:0]                     rsp_double;
  logic    [Streams-1:0]                     fifo_pop;
  logic    [Streams-1:0]                     fifo_valid;
  window_t [Streams-1:0]                     fifo_out;
  logic    [Streams-1:0]                     stream_busy;

  assign column_in[StreamX] = x_addr[7:4];
  assign column_in[StreamAb] = {ab_addr[7:6], 2'b00};
  assign rsp_valid = {abuf_rsp_valid_i, acc_rsp_valid_i};
  assign rsp_rdata = {abuf_rsp_rdata_i, acc_rsp_rdata_i};
  assign rsp_double = {abuf_rsp_double_i, acc_rsp_double_i};

  for (genvar stream = 0; stream < Streams; stream++) begin : g_stream
    gn_pu_vec_rsp #(
        .Depth     (RspDepth),
        .WindowBits(WindowBits)
    ) u_stream (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear_i),
        .stop_i      (stop_i),
        .grant_i     (grant[stream]),
        .column_i    (column_in[stream]),
        .credit_ok_o (credit_ok[stream]),
        .rsp_valid_i (rsp_valid[stream]),
        .rsp_rdata_i (rsp_rdata[stream]),
        .rsp_double_i(rsp_double[stream]),
        .out_valid_o (fifo_valid[stream]),
        .out_ready_i (fifo_pop[stream]),
        .out_window_o(fifo_out[stream].window),
        .busy_o      (stream_busy[stream])
    );
  end

  // the error goes out a cycle late, from a flop
  logic ecc_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_error_q <= 1'b0;
    end else begin
      ecc_error_q <= |(rsp_valid & rsp_double) && !stop_i && !clear_i;
    end
  end

  assign ecc_error_o = ecc_error_q;

  // ==========================================================================
  // Join
  // ==========================================================================

  logic                         order_valid;
  logic                         order_pop;
  order_t                       order_head;
  logic   [          3:0]       order_count;
  logic                         join_fire;
  logic                         soft_join;
  logic   [         31:0]       len_value;
  logic   [         16:0]       head_count;
  logic   [         16:0]       row_count;
  logic   [         16:0]       valid_left;
  logic   [          4:0]       valid_lanes;
  logic   [    Lanes-1:0][31:0] join_x;
  logic   [    Lanes-1:0][31:0] reduce_x;
  logic   [GroupBits-1:0]       join_group;
  logic   [GroupBits-1:0]       join_group_index;
  logic                         stage_valid_q;
  logic                         skid_valid_q;
  logic                         stage_free;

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

  // a softmax EXP group waits while a RECIP takes its place, and an output
  // group until the result FIFO has its entry
  assign soft_join = fifo_valid[StreamX] && (order_head.step == StepMax
                     || (!soft_hold && (order_head.step == StepSum || soft_room)));

  always_comb begin
    join_fire = 1'b0;
    if (order_valid) begin
      case (order_head.kind)
        KindHead:   join_fire = fifo_valid[StreamAb] || !len_en_q;
        KindReduce: join_fire = fifo_valid[StreamX];
        KindSoft:   join_fire = soft_join;
        default:    join_fire = fifo_valid[StreamX] && fifo_valid[StreamAb] && stage_free;
      endcase
    end
  end

  assign order_pop = join_fire;
  assign fifo_pop[StreamX] = join_fire && order_head.kind != KindHead;
  assign fifo_pop[StreamAb] = join_fire && (order_head.kind == KindOutput
                                            || (order_head.kind == KindHead && len_en_q));

  assign len_value = fifo_out[StreamAb].window[{order_head.len_word, 5'b0}+:32];
  assign head_count = !len_en_q ? 17'(cols_q)
                      : ((len_value >= 32'(cols_q)) ? 17'(cols_q) : 17'(len_value));
  assign row_count = order_head.kind == KindOutput ? order_head.count : count_q[order_head.row];

  // lanes past the valid length enter as +0 and are written as +0
  assign valid_left = row_count - 17'(order_head.index);
  assign valid_lanes = (row_count <= 17'(order_head.index)) ? 5'd0
                       : ((valid_left >= 17'(order_head.lanes)) ? order_head.lanes : 5'(valid_left));
  assign join_group_index = GroupBits'(order_head.index >> 4);
  assign join_group = soft_acc_valid ? soft_acc_tag.group : join_group_index;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      join_x[lane]   = widen(fifo_out[StreamX].window, in_fmt_q, lane);
      reduce_x[lane] = (5'(lane) < valid_lanes) ? join_x[lane] : '0;
    end
  end

  // ==========================================================================
  // Row lengths and RECIP of the length
  // ==========================================================================

  // The length goes to the special-function unit from a register, because
  // the word select, the clamp and the conversion fill the cycle.
  logic                len_valid_q;
  logic [ RowBits-1:0] len_row_q;
  logic [Fp32Bits-1:0] len_fp32_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_valid_q <= 1'b0;
    end else if (stop_i || clear_i) begin
      len_valid_q <= 1'b0;
    end else begin
      len_valid_q <= join_fire && order_head.kind == KindHead && !softmax_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (join_fire && order_head.kind == KindHead) begin
      len_row_q  <= order_head.row;
      len_fp32_q <= count_to_fp32(head_count);
    end
  end

  assign sfu_valid_o = len_valid_q;
  assign sfu_a_o     = len_fp32_q;

  always_ff @(posedge clk_i) begin
    if (join_fire && order_head.kind == KindHead) begin
      count_q[order_head.row] <= head_count;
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
      .in_valid_i   ((join_fire && order_head.kind == KindReduce) || soft_acc_valid),
      .in_square_i  (!softmax_q),
      .in_x_i       (soft_acc_valid ? soft_acc_x : reduce_x),
      .in_acc_i     (join_group[2:0]),
      .in_first_i   (join_group < GroupBits'(Accs)),
      .in_final_i   (join_group + GroupBits'(Accs) >= groups),
      .in_row_end_i (soft_acc_valid ? soft_acc_tag.row_end : order_head.row_end),
      .in_unused_i  (unused_accs),
      .in_row_i     (soft_acc_valid ? soft_acc_tag.row : order_head.row),
      .row_valid_o  (acc_valid),
      .row_ready_i  (tree_release),
      .row_partial_o(acc_partial),
      .row_o        (acc_row),
      .busy_o       (acc_busy)
  );

  assign acc_take = tree_release;
  assign acc_row_start = !head_q && group_q == '0 && (softmax_q ? sum_pass_q : !pass_q);
  assign acc_rows_next = acc_rows_q + 2'(issue_done && acc_row_start) - 2'(acc_take);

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

  logic               rsqrt_valid;
  logic [RowBits-1:0] rsqrt_row;

  gn_pu_vec_row_norm u_norm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .eps_i       (eps_q),
      .len_valid_i (len_valid_q),
      .len_row_i   (len_row_q),
      .sfu_valid_i (sfu_valid_i),
      .sfu_y_i     (sfu_y_i),
      .tree_valid_i(tree_valid && !softmax_q),
      .tree_sum_i  (tree_sum),
      .tree_row_i  (tree_row),
      .gain_valid_o(rsqrt_valid),
      .gain_row_o  (rsqrt_row),
      .gain_o      (gain_value)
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
      acc_rows_q     <= '0;
      acc_row_busy_q <= 1'b0;
      gain_ready_q   <= '0;
      drop_q         <= '0;
    end else if (flush) begin
      acc_rows_q     <= '0;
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
      acc_rows_q     <= acc_rows_next;
      acc_row_busy_q <= acc_rows_next == 2'd2;
      for (int unsigned row = 0; row < MaxRows; row++) begin
        if (gain_set && gain_row == RowBits'(row)) begin
          gain_ready_q[row] <= 1'b1;
        end else if (soft_gain_set && soft_gain_row == RowBits'(row)) begin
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
    if (soft_gain_set) begin
      gain_q[soft_gain_row] <= soft_gain;
    end
  end

  // ==========================================================================
  // Output pass
  // ==========================================================================

  logic   [     63:0] join_tag;
  logic   [Lanes-1:0] join_mask;
  logic               output_join;
  stage_t             stage_in;
  stage_t             stage_q;
  stage_t             skid_q;
  logic               stage_open;

  assign join_tag = {
    13'b0,
    order_head.last,
    valid_lanes,
    order_head.lanes,
    8'(order_head.lanes) << y_log2,
    order_head.y_addr
  };

  assign output_join = join_fire && order_head.kind == KindOutput;
  assign read_done_o = join_fire && order_head.unit_end;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      join_mask[lane] = 5'(lane) < order_head.lanes;
    end
  end

  always_comb begin
    stage_in = '{tag: join_tag, mask: join_mask, gain: order_head.gain, x: '0, weight: '0};
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      stage_in.x[lane]      = fp32_to_wide(join_x[lane]);
      stage_in.weight[lane] = fp32_to_wide(fifo_out[StreamAb].window[32*lane+:32]);
    end
  end

  // A subnormal x or P is normalized in the join cycle and the offset is
  // summed in a stage of its own, because the leading-zero count, the shift
  // and the offset sum do not fit one cycle behind the window select and the
  // widening. A group that joins while the lanes hold the stage waits in the
  // skid entry, so the join never waits on the ready of its own cycle and a
  // group can still join in every cycle.
  assign stage_free = !skid_valid_q;
  assign stage_open = !stage_valid_q || vec_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      skid_valid_q  <= 1'b0;
    end else if (flush) begin
      stage_valid_q <= 1'b0;
      skid_valid_q  <= 1'b0;
    end else if (stage_open) begin
      stage_valid_q <= skid_valid_q || output_join;
      skid_valid_q  <= 1'b0;
    end else if (output_join) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_open && skid_valid_q) begin
      stage_q <= skid_q;
    end else if (stage_open && output_join) begin
      stage_q <= stage_in;
    end
    if (!stage_open && output_join) begin
      skid_q <= stage_in;
    end
  end

  assign vec_valid_o = stage_valid_q;
  assign vec_tag_o = stage_q.tag;
  assign vec_mask_o = stage_q.mask;
  assign vec_ofmt_o = gn_ofmt_e'(out_fmt_q);
  assign vec_residual_o = 1'b0;
  assign vec_xscale_o = stage_q.gain;
  assign vec_oscale_o = out_scale_q;

  // y_w = (x (x)w g) (x)w P[i] with x and P[i] moved
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      vec_acc_o[lane]    = LaneBits'(wide_moved(stage_q.x[lane]));
      vec_wscale_o[lane] = wide_moved(stage_q.weight[lane]);
      vec_dexp_o[lane]   = stage_valid_q ? pair_offset(stage_q.x[lane], stage_q.weight[lane]) : '0;
      vec_resid_o[lane]  = '0;
    end
  end

  // ==========================================================================
  // Softmax
  // ==========================================================================

  logic                        soft_gain_valid;
  logic                        soft_vec_valid;
  logic      [Lanes-1:0][31:0] soft_vec_x;
  soft_tag_t                   soft_vec_tag;
  soft_tag_t                   soft_in_tag;

  assign soft_in_tag = '{
          step: order_head.step,
          row: order_head.row,
          row_start: order_head.index == '0,
          group: join_group_index,
          row_end: order_head.row_end,
          valid_lanes: valid_lanes,
          mask: join_mask,
          lane_tag: join_tag,
          gain: order_head.gain
      };

  gn_pu_vec_row_soft #(
      .Lanes(Lanes)
  ) u_soft (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .scale_i     (scale_q),
      .in_valid_i  (join_fire && order_head.kind == KindSoft),
      .in_x_i      (join_x),
      .in_tag_i    (soft_in_tag),
      .out_room_o  (soft_room),
      .hold_o      (soft_hold),
      .max_ready_o (max_ready),
      .sum_valid_i (tree_valid && softmax_q),
      .sum_i       (tree_sum),
      .sum_row_i   (tree_row),
      .gain_valid_o(soft_gain_valid),
      .gain_o      (soft_gain),
      .gain_row_o  (soft_gain_row),
      .sfu_valid_o (soft_sfu_valid_o),
      .sfu_op_o    (soft_sfu_op_o),
      .sfu_a_o     (soft_sfu_a_o),
      .sfu_b_o     (soft_sfu_b_o),
      .sfu_valid_i (soft_sfu_valid_i),
      .sfu_y_i     (soft_sfu_y_i),
      .sfu_wide_i  (soft_sfu_wide_i),
      .acc_valid_o (soft_acc_valid),
      .acc_x_o     (soft_acc_x),
      .acc_tag_o   (soft_acc_tag),
      .vec_valid_o (soft_vec_valid),
      .vec_ready_i (vec_ready_i),
      .vec_x_o     (soft_vec_x),
      .vec_dexp_o  (soft_vec_dexp_o),
      .vec_tag_o   (soft_vec_tag),
      .busy_o      (soft_busy)
  );

  assign soft_gain_set     = soft_gain_valid && drop_q == '0 && !flush;
  assign soft_vec_valid_o  = soft_vec_valid;
  assign soft_vec_mask_o   = soft_vec_tag.mask;
  assign soft_vec_tag_o    = soft_vec_tag.lane_tag;
  assign soft_vec_xscale_o = soft_vec_tag.gain;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      soft_vec_acc_o[lane] = LaneBits'(soft_vec_x[lane]);
    end
  end

  // ==========================================================================
  // Write pieces
  // ==========================================================================

  logic [5:0] lanes_in_flight_q;
  logic       out_busy;

  gn_pu_vec_out #(
      .piece_t(piece_t)
  ) u_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .stop_i         (stop_i),
      .y_layout_i     (YLayoutRows),
      .y_log2_i       (y_log2),
      .vec_out_valid_i(vec_out_valid_i),
      .vec_out_ready_o(vec_out_ready_o),
      .vec_out_bytes_i(vec_out_bytes_i),
      .vec_out_tag_i  (vec_out_tag_i),
      .wr_valid_o     (wr_valid_o),
      .wr_ready_i     (wr_ready_i),
      .wr_piece_o     (wr_piece_o),
      .busy_o         (out_busy)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_in_flight_q <= '0;
    end else begin
      lanes_in_flight_q <= lanes_in_flight_q + 6'((vec_valid_o || soft_vec_valid_o) && vec_ready_i)
                           - 6'(vec_out_valid_i && vec_out_ready_o);
    end
  end

  assign busy_o = unit_active_q || held_q != '0 || order_valid || stream_busy != '0
                  || lanes_in_flight_q != '0 || out_busy || acc_busy || tree_busy
                  || drop_q != '0 || acc_rows_q != '0 || gain_ready_q != '0 || soft_busy
                  || stage_valid_q || skid_valid_q;

  logic unused_row;
  assign unused_row = ^{order_count, x_addr[3:0], ab_addr[4:0], group_left, row_done, soft_acc_tag,
                        soft_vec_tag};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_skid_behind_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> stage_valid_q);

  a_piece_fits_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o |-> wr_piece_o.nbytes <= 7'(BeatBytes) && wr_piece_o.nbytes != '0);

  a_no_lane_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lanes_in_flight_q != '1);

  a_settings_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      unit_active_q || order_valid |-> in_fmt_i == in_fmt_q && out_fmt_i == out_fmt_q
      && softmax_i == softmax_q && scale_i == scale_q && len_en_i == len_en_q && cols_i == cols_q
      && eps_i == eps_q && out_scale_i == out_scale_q && len_base_i == len_base_q
      && row_bytes_i == row_bytes_q && y_stride_i == y_stride_q);

  a_no_unit_in_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unit_valid_i |-> !stop_i);

  a_stage_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q && !vec_ready_i && !flush |=> stage_valid_q && $stable(
      stage_q
  ));

  a_offset_on_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vec_dexp_o != '0 |-> stage_valid_q && !softmax_i);

  a_soft_offset_on_softmax :
  assert property (@(posedge clk_i) disable iff (!rst_ni) soft_vec_dexp_o != '0 |-> softmax_i);

  logic [Lanes-1:0] lanes_moved;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lanes_moved[lane] = is_moved(vec_acc_o[lane][30:0]) && is_moved(vec_wscale_o[lane][30:0]);
    end
  end

  a_operands_moved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vec_valid_o |-> &lanes_moved);
`endif

endmodule
