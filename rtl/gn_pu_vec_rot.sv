// ============================================================================
// gn_pu_vec_rot.sv : ROTARY pass beside the epilogue lanes
// ============================================================================

module gn_pu_vec_rot
  import gn_pkg::*;
  import gn_seq_pkg::*;
  import gn_vec_pkg::*;
  import gn_pu_vec_pkg::*;
#(
    parameter int unsigned Lanes = 16
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         clear_i,
    input  logic                                         stop_i,
    // item settings, fixed while the item runs
    input  gn_vfmt_e                                     in_fmt_i,
    input  gn_vfmt_e                                     out_fmt_i,
    input  logic         [     15:0]                     head_dim_i,
    input  gn_ylayout_e                                  y_layout_i,
    input  logic         [     31:0]                     y_stride_i,
    // units
    input  logic                                         unit_valid_i,
    output logic                                         unit_ready_o,
    input  logic                                         unit_slot_i,
    input  logic         [      3:0]                     unit_table_i,
    input  logic         [      5:0]                     unit_skew_i,
    input  logic         [     11:0]                     unit_count_i,
    input  logic                                         unit_last_i,
    input  gn_laddr_t                                    unit_y_addr_i,
    output logic                                         read_done_o,
    output logic                                         busy_o,
    output logic                                         ecc_error_o,
    // accumulator buffer: X and the cosines on port 0, the partner half and the sines on port 1
    output logic         [      1:0]                     acc_req_valid_o,
    input  logic         [      1:0]                     acc_req_ready_i,
    output logic         [      1:0][    BufRowBits-1:0] acc_req_row_o,
    output logic         [      1:0][      BufBanks-1:0] acc_req_banks_o,
    input  logic         [      1:0]                     acc_rsp_valid_i,
    input  logic         [      1:0][BufRowDataBits-1:0] acc_rsp_rdata_i,
    input  logic         [      1:0]                     acc_rsp_double_i,
    // each output element as a moved significand and its exponent offset
    output logic                                         out_valid_o,
    input  logic                                         out_ready_i,
    output logic         [Lanes-1:0][              31:0] out_value_o,
    output gn_vec_dexp_t [Lanes-1:0]                     out_dexp_o,
    output gn_vec_side_t [Lanes-1:0]                     out_side_o,
    output logic         [Lanes-1:0]                     out_mask_o,
    output logic         [     63:0]                     out_tag_o
);

  localparam int unsigned Ports = 2;
  localparam int unsigned RspDepth = 8;
  localparam int unsigned OrderDepth = 8;
  localparam logic [BufAddrBits-1:0] SlotBytes = BufAddrBits'(32768);
  localparam logic [BufAddrBits-1:0] TableBase = BufAddrBits'(16384);

  typedef logic [Lanes-1:0][31:0] vector_t;

  // ==========================================================================
  // Unit register and block walk
  // ==========================================================================

  // A block is up to 16 pairs (a, b) of one head, j to j + 15 of its lower
  // half. Each operand is 16 elements from an arbitrary element offset, so it
  // spans one or two aligned blocks of the slot, read in steps 0 and 1 (X) or
  // 2 and 3 (table). A second block is read only when the operand spills into
  // it, because the slot holds no landed data past the unit.
  typedef struct packed {
    logic [1:0] ports;
    logic [1:0] step;
    logic       block_end;
    logic [4:0] lanes;
    logic [3:0] shift_a;
    logic [3:0] shift_b;
    logic [3:0] shift_c;
    logic [3:0] shift_s;
    gn_laddr_t  y_low;
    gn_laddr_t  y_high;
    logic       last;
    logic       unit_end;
  } order_t;

  // The settings are copied every cycle, so that no input reaches an output
  // in the same cycle. A unit comes at the earliest one cycle after its item
  // settings, which are fixed while the item runs.
  gn_vfmt_e          in_fmt_q;
  gn_vfmt_e          out_fmt_q;
  logic       [15:0] head_dim_q;
  gn_ylayout_e       y_layout_q;
  logic       [31:0] y_stride_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_fmt_q   <= gn_vfmt_e'(0);
      out_fmt_q  <= gn_vfmt_e'(0);
      head_dim_q <= '0;
      y_layout_q <= gn_ylayout_e'(0);
      y_stride_q <= '0;
    end else begin
      in_fmt_q   <= in_fmt_i;
      out_fmt_q  <= out_fmt_i;
      head_dim_q <= head_dim_i;
      y_layout_q <= y_layout_i;
      y_stride_q <= y_stride_i;
    end
  end

  logic [1:0] x_log2;
  logic [1:0] y_log2;
  logic [8:0] half;

  assign x_log2 = size_log2(in_fmt_q);
  assign y_log2 = size_log2(out_fmt_q);
  assign half   = head_dim_q[9:1];

  logic                  active_q;
  logic                  slot_q;
  logic      [      3:0] table_q;
  logic      [      5:0] skew_q;
  logic      [     11:0] count_q;
  logic                  last_q;
  gn_laddr_t             y_base_q;
  gn_laddr_t             three_strides_q;
  logic      [     11:0] head_q;
  logic      [      8:0] pair_q;
  logic      [      1:0] step_q;

  logic      [      8:0] pairs_left;
  logic      [      4:0] lanes;
  logic      [     11:0] out_a;
  logic      [     11:0] elem_a;
  logic      [     11:0] elem_b;
  logic      [      9:0] elem_c;
  logic      [      9:0] elem_s;
  logic                  spill_a;
  logic                  spill_b;
  logic                  spill_c;
  logic                  spill_s;
  logic                  head_end;
  logic                  block_end;
  logic                  unit_end;
  logic      [      1:0] step_next;
  logic      [Ports-1:0] needed;

  assign pairs_left = half - pair_q;
  assign lanes      = (pairs_left >= 9'd16) ? 5'd16 : 5'(pairs_left);
  assign out_a      = head_q + 12'(pair_q);
  assign elem_a     = out_a + 12'(skew_q);
  assign elem_b     = elem_a + 12'(half);
  assign elem_c     = 10'(table_q) + 10'(pair_q);
  assign elem_s     = elem_c + 10'(half);
  assign spill_a    = 5'(elem_a[3:0]) + lanes > 5'd16;
  assign spill_b    = 5'(elem_b[3:0]) + lanes > 5'd16;
  assign spill_c    = 5'(elem_c[3:0]) + lanes > 5'd16;
  assign spill_s    = 5'(elem_s[3:0]) + lanes > 5'd16;
  assign head_end   = pairs_left <= 9'd16;
  assign block_end  = step_q == 2'd3 || (step_q == 2'd2 && !(spill_c || spill_s));
  assign unit_end   = block_end && head_end && (head_q + head_dim_q[11:0] >= count_q);

  always_comb begin
    case (step_q)
      2'd0:    step_next = (spill_a || spill_b) ? 2'd1 : 2'd2;
      2'd1:    step_next = 2'd2;
      default: step_next = 2'd3;
    endcase
  end

  always_comb begin
    case (step_q)
      2'd1:    needed = {spill_b, spill_a};
      2'd3:    needed = {spill_s, spill_c};
      default: needed = 2'b11;
    endcase
  end

  // ==========================================================================
  // Buffer addresses
  // ==========================================================================

  logic [BufAddrBits-1:0] slot_base;
  logic [            7:0] block_a;
  logic [            7:0] block_b;
  logic [            5:0] block_c;
  logic [            5:0] block_s;
  logic [BufAddrBits-1:0] addr_low;
  logic [BufAddrBits-1:0] addr_high;

  assign slot_base = slot_q ? SlotBytes : '0;
  assign block_a = 8'(elem_a[11:4]) + 8'(step_q[0]);
  assign block_b = 8'(elem_b[11:4]) + 8'(step_q[0]);
  assign block_c = 6'(elem_c[9:4]) + 6'(step_q[0]);
  assign block_s = 6'(elem_s[9:4]) + 6'(step_q[0]);
  assign addr_low  = slot_base + (step_q[1] ? TableBase + BufAddrBits'({block_c, 6'd0})
                                            : (BufAddrBits'({block_a, 4'd0}) << x_log2));
  assign addr_high = slot_base + (step_q[1] ? TableBase + BufAddrBits'({block_s, 6'd0})
                                            : (BufAddrBits'({block_b, 4'd0}) << x_log2));

  // ==========================================================================
  // Output addresses
  // ==========================================================================

  // A pieces entry starts on 32 bytes and its stride is a multiple of 256, so
  // the element offset inside a piece is ORed in.
  function automatic gn_laddr_t y_of(input logic [11:0] elem);
    gn_laddr_t panel;
    case (elem[6:5])
      2'd0:    panel = '0;
      2'd1:    panel = y_stride_q;
      2'd2:    panel = y_stride_q << 1;
      default: panel = three_strides_q;
    endcase
    case (y_layout_q)
      YLayoutColumn: return y_base_q + (gn_laddr_t'(elem) << 5);
      YLayoutPieces: return (y_base_q + panel) | gn_laddr_t'(elem[4:0]);
      default:       return y_base_q + (gn_laddr_t'(elem) << y_log2);
    endcase
  endfunction

  // ==========================================================================
  // Requests
  // ==========================================================================

  logic                                order_ready;
  logic                                order_push;
  order_t                              order_in;
  logic   [Ports-1:0]                  req_q;
  logic   [Ports-1:0][ BufRowBits-1:0] req_row_q;
  logic   [Ports-1:0][   BufBanks-1:0] req_banks_q;
  logic   [Ports-1:0][            3:0] req_column_q;
  logic   [Ports-1:0]                  granted_q;
  logic   [Ports-1:0]                  wanted;
  logic   [Ports-1:0]                  load;
  logic   [Ports-1:0]                  grant;
  logic   [Ports-1:0]                  credit_ok;
  logic                                issue_done;

  // A request waits in its register, which the buffer sees, and stays there
  // unchanged until it is granted, also through a stop. The next one is
  // loaded in the cycle of the grant.
  assign wanted     = (active_q && !stop_i && order_ready) ? (needed & ~granted_q & credit_ok) : '0;
  assign load       = wanted & (~req_q | acc_req_ready_i);
  assign grant      = req_q & acc_req_ready_i;
  assign issue_done = active_q && !stop_i && order_ready && ((needed & ~(granted_q | load)) == '0);
  assign order_push = issue_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else if (clear_i) begin
      req_q <= '0;
    end else begin
      req_q <= load | (req_q & ~acc_req_ready_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (load[0]) begin
      req_row_q[0]    <= addr_low[BufAddrBits-1-:BufRowBits];
      req_banks_q[0]  <= bank_mask(addr_low[7:5], step_q[1] ? 2'd2 : x_log2);
      req_column_q[0] <= addr_low[7:4];
    end
    if (load[1]) begin
      req_row_q[1]    <= addr_high[BufAddrBits-1-:BufRowBits];
      req_banks_q[1]  <= bank_mask(addr_high[7:5], step_q[1] ? 2'd2 : x_log2);
      req_column_q[1] <= addr_high[7:4];
    end
  end

  assign acc_req_valid_o = req_q;
  assign acc_req_row_o   = req_row_q;
  assign acc_req_banks_o = req_banks_q;

  assign order_in = '{
          ports: needed,
          step: step_q,
          block_end: block_end,
          lanes: lanes,
          shift_a: elem_a[3:0],
          shift_b: elem_b[3:0],
          shift_c: elem_c[3:0],
          shift_s: elem_s[3:0],
          y_low: y_of(out_a),
          y_high: y_of(out_a + 12'(half)),
          last: unit_end && last_q,
          unit_end: unit_end
      };

  // units come only while the item runs, never during a stop
  assign unit_ready_o = !active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q        <= 1'b0;
      slot_q          <= 1'b0;
      table_q         <= '0;
      skew_q          <= '0;
      count_q         <= '0;
      last_q          <= 1'b0;
      y_base_q        <= '0;
      three_strides_q <= '0;
      head_q          <= '0;
      pair_q          <= '0;
      step_q          <= '0;
      granted_q       <= '0;
    end else if (clear_i) begin
      active_q  <= 1'b0;
      step_q    <= '0;
      granted_q <= '0;
    end else if (stop_i) begin
      active_q  <= 1'b0;
      granted_q <= '0;
    end else if (unit_valid_i && unit_ready_o) begin
      active_q        <= 1'b1;
      slot_q          <= unit_slot_i;
      table_q         <= unit_table_i;
      skew_q          <= unit_skew_i;
      count_q         <= unit_count_i;
      last_q          <= unit_last_i;
      y_base_q        <= unit_y_addr_i;
      three_strides_q <= (y_stride_q << 1) + y_stride_q;
      head_q          <= '0;
      pair_q          <= '0;
      step_q          <= '0;
      granted_q       <= '0;
    end else if (issue_done) begin
      granted_q <= '0;
      if (!block_end) begin
        step_q <= step_next;
      end else if (unit_end) begin
        active_q <= 1'b0;
      end else if (head_end) begin
        step_q <= '0;
        pair_q <= '0;
        head_q <= head_q + head_dim_q[11:0];
      end else begin
        step_q <= '0;
        pair_q <= pair_q + 9'd16;
      end
    end else begin
      granted_q <= granted_q | load;
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  logic [Ports-1:0]                 fifo_valid;
  logic [Ports-1:0]                 fifo_pop;
  logic [Ports-1:0][WindowBits-1:0] fifo_window;
  logic [Ports-1:0]                 stream_busy;

  for (genvar port = 0; port < Ports; port++) begin : g_port
    gn_pu_vec_rsp #(
        .Depth     (RspDepth),
        .WindowBits(WindowBits),
        .Held      (1)
    ) u_stream (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear_i),
        .stop_i      (stop_i),
        .grant_i     (grant[port]),
        .column_i    (req_column_q[port]),
        .credit_ok_o (credit_ok[port]),
        .rsp_valid_i (acc_rsp_valid_i[port]),
        .rsp_rdata_i (acc_rsp_rdata_i[port]),
        .rsp_double_i(acc_rsp_double_i[port]),
        .out_valid_o (fifo_valid[port]),
        .out_ready_i (fifo_pop[port]),
        .out_window_o(fifo_window[port]),
        .busy_o      (stream_busy[port])
    );
  end

  // The error is registered. The lanes take longer than that cycle, so a
  // window joined meanwhile writes nothing before the stop.
  logic ecc_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_error_q <= 1'b0;
    end else begin
      ecc_error_q <= |(acc_rsp_valid_i & acc_rsp_double_i) && !stop_i;
    end
  end

  assign ecc_error_o = ecc_error_q;

  // ==========================================================================
  // Join of the steps of a block
  // ==========================================================================

  logic          order_valid;
  logic          order_pop;
  order_t        order_head;
  logic    [3:0] order_count;
  logic          join_fire;
  logic          emit_free;
  vector_t       widened_low;
  vector_t       widened_high;
  vector_t [3:0] low_q;
  vector_t [3:0] high_q;
  vector_t [3:0] low_now;
  vector_t [3:0] high_now;

  gn_fifo #(
      .T    (order_t),
      .Depth(OrderDepth)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (stop_i || clear_i),
      .in_valid_i (order_push),
      .in_ready_o (order_ready),
      .in_i       (order_in),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_o      (order_head),
      .count_o    (order_count)
  );

  assign join_fire = order_valid && !stop_i && (!order_head.ports[0] || fifo_valid[0])
                     && (!order_head.ports[1] || fifo_valid[1])
                     && (!order_head.block_end || emit_free);
  assign order_pop = join_fire;
  assign fifo_pop = {2{join_fire}} & order_head.ports;

  // X in IN_FMT, the table in FP32
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      widened_low[lane]  = widen(fifo_window[0], order_head.step[1] ? VfmtFp32 : in_fmt_q, lane);
      widened_high[lane] = widen(fifo_window[1], order_head.step[1] ? VfmtFp32 : in_fmt_q, lane);
    end
  end

  always_ff @(posedge clk_i) begin
    if (join_fire && order_head.ports[0]) begin
      low_q[order_head.step] <= widened_low;
    end
    if (join_fire && order_head.ports[1]) begin
      high_q[order_head.step] <= widened_high;
    end
  end

  always_comb begin
    low_now  = low_q;
    high_now = high_q;
    if (order_head.ports[0]) low_now[order_head.step] = widened_low;
    if (order_head.ports[1]) high_now[order_head.step] = widened_high;
  end

  // element lane + shift of the two blocks read for one operand
  function automatic vector_t align(input vector_t first, input vector_t second,
                                    input logic [3:0] shift);
    logic    [2*Lanes-1:0][31:0] both;
    vector_t                     result;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      both[lane]       = first[lane];
      both[lane+Lanes] = second[lane];
    end
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      result[lane] = both[5'(lane)+5'(shift)];
    end
    return result;
  endfunction

  // ==========================================================================
  // Block register, one lower and one upper group
  // ==========================================================================

  logic            emit_valid_q;
  logic            emit_upper_q;
  vector_t         a_q;
  vector_t         b_q;
  vector_t         c_q;
  vector_t         s_q;
  logic      [4:0] emit_lanes_q;
  gn_laddr_t       y_low_q;
  gn_laddr_t       y_high_q;
  logic            emit_last_q;
  logic            core_ready;
  logic            emit_take;

  logic            read_done_q;

  assign emit_take   = emit_valid_q && core_ready;
  assign emit_free   = !emit_valid_q || (emit_upper_q && core_ready);
  assign read_done_o = read_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_done_q <= 1'b0;
    end else begin
      read_done_q <= join_fire && order_head.unit_end;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_valid_q <= 1'b0;
      emit_upper_q <= 1'b0;
    end else if (stop_i || clear_i) begin
      emit_valid_q <= 1'b0;
      emit_upper_q <= 1'b0;
    end else if (join_fire && order_head.block_end) begin
      emit_valid_q <= 1'b1;
      emit_upper_q <= 1'b0;
    end else if (emit_take) begin
      emit_valid_q <= !emit_upper_q;
      emit_upper_q <= !emit_upper_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (join_fire && order_head.block_end) begin
      a_q          <= align(low_now[0], low_now[1], order_head.shift_a);
      c_q          <= align(low_now[2], low_now[3], order_head.shift_c);
      b_q          <= align(high_now[0], high_now[1], order_head.shift_b);
      s_q          <= align(high_now[2], high_now[3], order_head.shift_s);
      emit_lanes_q <= order_head.lanes;
      y_low_q      <= order_head.y_low;
      y_high_q     <= order_head.y_high;
      emit_last_q  <= order_head.last;
    end
  end

  // ==========================================================================
  // Exact two-product units
  // ==========================================================================

  // The lower element is dp(a, c, b, s) and the upper one dp(b, c, -a, s),
  // each formed as p x q - r x t by one gn_vec_dot2 per lane. Only the lane
  // mask and the tag travel beside the units.
  typedef struct packed {
    logic [Lanes-1:0] mask;
    logic [63:0]      tag;
  } side_t;

  localparam int unsigned Dot2Stages = FmulStages + FmaStages;

  vector_t                       dot_p;
  vector_t                       dot_r;
  side_t                         side_in;
  side_t                         side_q       [Dot2Stages];
  logic         [Dot2Stages-1:0] side_valid_q;
  logic                          advance;
  gn_wide_t     [     Lanes-1:0] dot_result;
  gn_vec_side_t [     Lanes-1:0] dot_side;
  logic         [     Lanes-1:0] dot_valid;
  gn_laddr_t                     emit_y;

  assign advance    = !side_valid_q[Dot2Stages-1] || out_ready_i;
  assign core_ready = advance && !stop_i && !clear_i;
  assign emit_y     = emit_upper_q ? y_high_q : y_low_q;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      dot_p[lane]        = emit_upper_q ? b_q[lane] : a_q[lane];
      dot_r[lane]        = emit_upper_q ? {~a_q[lane][31], a_q[lane][30:0]} : b_q[lane];
      side_in.mask[lane] = 5'(lane) < emit_lanes_q;
    end
    side_in.tag = {
      13'b0,
      emit_last_q && emit_upper_q,
      emit_lanes_q,
      emit_lanes_q,
      8'(emit_lanes_q) << y_log2,
      emit_y
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid_q <= '0;
    end else if (stop_i || clear_i) begin
      side_valid_q <= '0;
    end else if (advance) begin
      side_valid_q <= {side_valid_q[Dot2Stages-2:0], emit_take};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      side_q[0] <= side_in;
      for (int unsigned stage = 1; stage < Dot2Stages; stage++) begin
        side_q[stage] <= side_q[stage-1];
      end
    end
  end

  // A stop or clear empties only the side pipeline. A group dropped there
  // still passes through the units, but no valid goes with it to the lanes.
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    gn_vec_dot2 u_dot (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (advance),
        .valid_i (emit_take),
        .a_i     (dot_p[lane]),
        .b_i     (c_q[lane]),
        .c_i     (dot_r[lane]),
        .d_i     (s_q[lane]),
        .valid_o (dot_valid[lane]),
        .result_o(dot_result[lane]),
        .side_o  (dot_side[lane])
    );
  end

  // ==========================================================================
  // Wide operands of the lanes
  // ==========================================================================

  // The lanes take dp moved to exponent 0 with its exponent as the offset and
  // the side of its rounding. Zeros, infinities and NaN go with the offset 0.
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      out_value_o[lane] = wide_moved(dot_result[lane]);
      out_dexp_o[lane]  = (dot_result[lane].cls.nan || dot_result[lane].cls.infinite
                           || dot_result[lane].cls.zero) ? '0 : gn_vec_dexp_t'(dot_result[lane].exponent);
    end
  end

  // A stop or clear empties the side pipeline at the next edge, so the lanes
  // may still take the group offered in that cycle, whose result the pieces
  // drop.
  assign out_side_o = dot_side;
  assign out_valid_o = side_valid_q[Dot2Stages-1];
  assign out_mask_o = side_q[Dot2Stages-1].mask;
  assign out_tag_o = side_q[Dot2Stages-1].tag;

  assign busy_o = active_q || (req_q != '0) || order_valid || (stream_busy != '0) || emit_valid_q
                  || (side_valid_q != '0);

  logic unused_rot;
  assign unused_rot = ^{order_count, head_dim_q[15:12], y_stride_q[31:30], addr_low[3:0], addr_high[3:0],
                        dot_valid};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar port = 0; port < Ports; port++) begin : g_port_check
    a_request_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        acc_req_valid_o[port] && !acc_req_ready_i[port] && !clear_i |=> acc_req_valid_o[port]
        && $stable(acc_req_row_o[port]) && $stable(acc_req_banks_o[port]));
  end

  a_no_unit_in_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unit_valid_i |-> !stop_i);

  a_settings_copied :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      unit_valid_i |-> in_fmt_q == in_fmt_i && out_fmt_q == out_fmt_i && head_dim_q == head_dim_i
      && y_layout_q == y_layout_i && y_stride_q == y_stride_i);

  a_output_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o || stop_i || clear_i);

  a_even_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q |-> head_dim_q != '0 && !head_dim_q[0] && head_dim_q <= 16'd512);

  a_head_in_unit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q |-> head_q < count_q);

  a_units_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      side_valid_q[Dot2Stages-1] |-> dot_valid == '1);

  a_whole_heads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      unit_valid_i && unit_ready_o |-> unit_count_i != '0);

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_check
    a_offset_of_finite :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid_o && out_dexp_o[lane] != '0 |-> out_value_o[lane][30:23] == ExpBits'(ExpBias));
  end
`endif

endmodule
