// ============================================================================
// gn_pu_vec_pass.sv : element-wise VECTOR pass over the lanes
// ============================================================================

module gn_pu_vec_pass
  import gn_pkg::*;
  import gn_seq_pkg::*;
  import gn_pu_vec_pkg::*;
  import gn_vec_pkg::*;
#(
    parameter gn_cfg_t Cfg     = GnCfgFull,
    parameter type     piece_t = gn_wr_piece_t,

    localparam int unsigned Lanes = Cfg.vec_lanes
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           clear_i,
    input  logic                                           stop_i,
    // item settings, fixed while the item runs
    input  gn_vop_e                                        op_i,
    input  gn_vact_e                                       act_i,
    input  gn_vfmt_e                                       in_fmt_i,
    input  gn_vfmt_e                                       in2_fmt_i,
    input  gn_vfmt_e                                       out_fmt_i,
    input  logic                                           len_en_i,
    input  logic                                           chan_en_i,
    input  logic        [              15:0]               cols_i,
    input  logic        [              31:0]               scale_i,
    input  logic        [              31:0]               out_scale_i,
    input  logic        [   BufAddrBits-1:0]               len_base_i,
    input  gn_ylayout_e                                    y_layout_i,
    input  logic        [              31:0]               y_stride_i,
    input  logic        [              15:0]               head_dim_i,
    // units
    input  logic                                           unit_valid_i,
    output logic                                           unit_ready_o,
    input  logic                                           unit_slot_i,
    input  logic        [              15:0]               unit_row_i,
    input  logic        [              15:0]               unit_first_i,
    input  logic        [              11:0]               unit_count_i,
    input  logic        [               3:0]               unit_table_i,
    input  logic        [               5:0]               unit_skew_i,
    input  logic                                           unit_row_start_i,
    input  logic                                           unit_last_i,
    input  gn_laddr_t                                      unit_y_addr_i,
    output logic                                           read_done_o,
    output logic                                           busy_o,
    output logic                                           ecc_error_o,
    // activation buffer: lengths and per-channel scales
    output logic                                           abuf_req_valid_o,
    input  logic                                           abuf_req_ready_i,
    output logic        [    BufRowBits-1:0]               abuf_req_row_o,
    output logic        [      BufBanks-1:0]               abuf_req_banks_o,
    input  logic                                           abuf_rsp_valid_i,
    input  logic        [BufRowDataBits-1:0]               abuf_rsp_rdata_i,
    input  logic                                           abuf_rsp_double_i,
    // accumulator buffer: X on port 0, X2 on port 1
    output logic        [               1:0]               acc_req_valid_o,
    input  logic        [               1:0]               acc_req_ready_i,
    output logic        [               1:0][BufRowBits-1:0] acc_req_row_o,
    output logic        [               1:0][  BufBanks-1:0] acc_req_banks_o,
    input  logic        [               1:0]               acc_rsp_valid_i,
    input  logic        [               1:0][BufRowDataBits-1:0] acc_rsp_rdata_i,
    input  logic        [               1:0]               acc_rsp_double_i,
    // lanes
    output logic                                           vec_valid_o,
    input  logic                                           vec_ready_i,
    output logic        [         Lanes-1:0][LaneBits-1:0] vec_acc_o,
    output logic        [         Lanes-1:0]               vec_mask_o,
    output logic        [         Lanes-1:0][        31:0] vec_wscale_o,
    output logic        [         Lanes-1:0][        31:0] vec_resid_o,
    output logic        [              63:0]               vec_tag_o,
    output gn_ofmt_e                                       vec_ofmt_o,
    output logic                                           vec_residual_o,
    output logic        [              31:0]               vec_xscale_o,
    output logic        [              31:0]               vec_oscale_o,
    output gn_vec_pkg::gn_vec_dexp_t [Lanes-1:0]           vec_dexp_o,
    output gn_vec_pkg::gn_vec_side_t [Lanes-1:0]           vec_side_o,
    input  logic                                           vec_out_valid_i,
    output logic                                           vec_out_ready_o,
    input  logic        [   HbmDataBits-1:0]               vec_out_bytes_i,
    input  logic        [              63:0]               vec_out_tag_i,
    // write coalescer
    output logic                                           wr_valid_o,
    input  logic                                           wr_ready_i,
    output piece_t                                         wr_piece_o,
    // special-function units lent to the row engine
    input  logic                                           share_valid_i,
    input  gn_vec_pkg::gn_sfu_op_e                         share_op_i,
    input  logic        [           Lanes-1:0][      31:0] share_a_i,
    input  logic        [           Lanes-1:0][      31:0] share_b_i,
    output gn_vec_pkg::gn_wide_t [Lanes-1:0]               share_wide_o,
    output logic                                           share_valid_o,
    output logic        [           Lanes-1:0][      31:0] share_y_o
);

  localparam int unsigned Streams = 3;
  localparam int unsigned StreamX = 0;
  localparam int unsigned StreamX2 = 1;
  localparam int unsigned StreamAb = 2;
  localparam int unsigned RspDepth = 8;
  localparam int unsigned OrderDepth = 8;
  localparam int unsigned GroupBits = 7;
  localparam logic [BufAddrBits-1:0] X2Base = BufAddrBits'(16384 + 128);
  localparam logic [BufAddrBits-1:0] SlotBytes = BufAddrBits'(32768);

  // ==========================================================================
  // Item settings
  // ==========================================================================

  // The settings are copied every cycle, so that no input reaches an output
  // in the same cycle. A unit comes at the earliest one cycle after its item
  // settings, which are fixed while the item runs. The rotary datapath, the
  // activation unit and the pieces copy their own.
  gn_vop_e                       op_q;
  gn_vact_e                      act_q;
  gn_vfmt_e                      in_fmt_q;
  gn_vfmt_e                      in2_fmt_q;
  gn_vfmt_e                      out_fmt_q;
  logic                          len_en_q;
  logic                          chan_en_q;
  logic        [           15:0] cols_q;
  logic        [           31:0] scale_q;
  logic        [           31:0] out_scale_q;
  logic        [BufAddrBits-1:0] len_base_q;
  gn_ylayout_e                   y_layout_q;
  logic        [           31:0] y_stride_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q        <= gn_vop_e'(0);
      act_q       <= gn_vact_e'(0);
      in_fmt_q    <= gn_vfmt_e'(0);
      in2_fmt_q   <= gn_vfmt_e'(0);
      out_fmt_q   <= gn_vfmt_e'(0);
      len_en_q    <= 1'b0;
      chan_en_q   <= 1'b0;
      cols_q      <= '0;
      scale_q     <= '0;
      out_scale_q <= '0;
      len_base_q  <= '0;
      y_layout_q  <= gn_ylayout_e'(0);
      y_stride_q  <= '0;
    end else begin
      op_q        <= op_i;
      act_q       <= act_i;
      in_fmt_q    <= in_fmt_i;
      in2_fmt_q   <= in2_fmt_i;
      out_fmt_q   <= out_fmt_i;
      len_en_q    <= len_en_i;
      chan_en_q   <= chan_en_i;
      cols_q      <= cols_i;
      scale_q     <= scale_i;
      out_scale_q <= out_scale_i;
      len_base_q  <= len_base_i;
      y_layout_q  <= y_layout_i;
      y_stride_q  <= y_stride_i;
    end
  end

  // ==========================================================================
  // Unit register and group issue
  // ==========================================================================

  typedef struct packed {
    logic              slot;
    logic [15:0]       row;
    logic [15:0]       first;
    logic [11:0]       count;
    logic              row_start;
    logic              last;
    gn_laddr_t         y_addr;
  } unit_t;

  typedef struct packed {
    logic              len;
    logic [15:0]       index;
    logic [4:0]        lanes;
    gn_laddr_t         y_addr;
    logic              unit_end;
    logic              last;
    logic [3:0]        len_word;
  } order_t;

  // an operand with its wide form, a subnormal normalized
  typedef struct packed {
    gn_fp32_t x;
    gn_fp32_t second;
    gn_wide_t x_wide;
    gn_wide_t second_wide;
  } operand_t;

  logic                       rotary;
  logic                       rot_unit_ready;
  logic                       rot_read_done;
  logic                       rot_busy;
  logic                       rot_ecc_error;
  logic [1:0]                 rot_acc_valid;
  logic [1:0][BufRowBits-1:0] rot_acc_row;
  logic [1:0][  BufBanks-1:0] rot_acc_banks;
  logic                       rot_valid;
  logic [Lanes-1:0][31:0]     rot_value;
  gn_vec_dexp_t [Lanes-1:0]   rot_dexp;
  gn_vec_side_t [Lanes-1:0]   rot_side;
  logic [Lanes-1:0]           rot_mask;
  logic [63:0]                rot_tag;
  logic                       ew_unit_ready;
  logic                       ew_unit_take;
  logic                       ew_vec_valid;
  logic [1:0]                 ew_acc_valid;
  logic [1:0][BufRowBits-1:0] ew_acc_row;
  logic [1:0][  BufBanks-1:0] ew_acc_banks;
  logic                       x2_en;
  logic                       p_en;
  logic                       act_en;
  logic        [         1:0] x_log2;
  logic        [         1:0] x2_log2;
  logic        [         1:0] y_log2;

  assign rotary  = op_q == VopRotary;
  assign x2_en   = op_q inside {VopAdd, VopMul};
  assign p_en    = op_q inside {VopDequant, VopRequant} && chan_en_q;
  assign act_en  = op_q inside {VopSilu, VopGelu} || (op_q == VopMul && act_q != VactNone);
  assign x_log2  = size_log2(in_fmt_q);
  assign x2_log2 = size_log2(in2_fmt_q);
  assign y_log2  = size_log2(out_fmt_q);

  logic                       unit_active_q;
  unit_t                      unit_q;
  logic                       len_pending_q;
  logic        [GroupBits-1:0] group_q;
  logic        [ Streams-1:0] granted_q;
  logic        [ Streams-1:0] needed;
  logic        [ Streams-1:0] wanted;
  logic        [ Streams-1:0] load;
  logic        [ Streams-1:0] grant;
  logic        [ Streams-1:0] req_ready;
  logic        [ Streams-1:0] credit_ok;
  logic        [15:0]         group_index;
  logic        [11:0]         group_offset;
  logic        [11:0]         group_left;
  logic        [ 4:0]         group_lanes;
  logic                       group_final;
  logic                       issue_done;
  logic                       order_ready;
  logic                       order_push;
  order_t                     order_in;
  logic        [BufAddrBits-1:0] x_addr;
  logic        [BufAddrBits-1:0] x2_addr;
  logic        [BufAddrBits-1:0] p_addr;
  logic        [BufAddrBits-1:0] len_addr;
  logic        [BufAddrBits-1:0] ab_addr;
  logic        [BufAddrBits-1:0] slot_base;
  gn_laddr_t                     group_y_q;
  gn_laddr_t                     group_y_step;
  gn_laddr_t                     piece_step_q;

  assign group_offset = 12'(group_q) << 4;
  assign group_index  = unit_q.first + 16'(group_offset);
  assign group_left   = unit_q.count - group_offset;
  assign group_lanes  = (group_left >= 12'd16) ? 5'd16 : 5'(group_left);
  assign group_final  = group_left <= 12'd16;

  assign slot_base = unit_q.slot ? SlotBytes : '0;
  assign x_addr    = slot_base + (BufAddrBits'(group_offset) << x_log2);
  assign x2_addr   = slot_base + X2Base + (BufAddrBits'(group_offset) << x2_log2);
  assign p_addr    = BufAddrBits'(group_index) << 2;
  assign len_addr  = len_base_q + (BufAddrBits'(unit_q.row) << 2);
  assign ab_addr   = len_pending_q ? len_addr : p_addr;

  always_comb begin
    needed = '0;
    if (len_pending_q) begin
      needed[StreamAb] = 1'b1;
    end else begin
      needed[StreamX]  = 1'b1;
      needed[StreamX2] = x2_en;
      needed[StreamAb] = p_en;
    end
  end

  // A request waits in its register, which the buffer sees, and stays there
  // unchanged until it is granted. A stop loads no new request but holds a
  // loaded one, whose response is then dropped, because the buffer takes
  // back no request. The next request is loaded in the cycle of the grant.
  logic [Streams-1:0]                 req_q;
  logic [Streams-1:0][BufRowBits-1:0] req_row_q;
  logic [Streams-1:0][  BufBanks-1:0] req_banks_q;
  logic [Streams-1:0][           3:0] req_column_q;
  logic [Streams-1:0][BufRowBits-1:0] req_row;
  logic [Streams-1:0][  BufBanks-1:0] req_banks;
  logic [Streams-1:0][           3:0] req_column;

  assign wanted     = (unit_active_q && !stop_i && order_ready) ? (needed & ~granted_q & credit_ok)
                      : '0;
  assign req_ready  = {abuf_req_ready_i, acc_req_ready_i};
  assign load       = wanted & (~req_q | req_ready);
  assign grant      = req_q & req_ready;
  assign issue_done = unit_active_q && !stop_i && order_ready
                      && ((needed & ~(granted_q | load)) == '0);
  assign order_push = issue_done;

  assign req_row[StreamX]      = x_addr[BufAddrBits-1-:BufRowBits];
  assign req_banks[StreamX]    = bank_mask(x_addr[7:5], x_log2);
  assign req_column[StreamX]   = x_addr[7:4];
  assign req_row[StreamX2]     = x2_addr[BufAddrBits-1-:BufRowBits];
  assign req_banks[StreamX2]   = bank_mask(x2_addr[7:5], x2_log2);
  assign req_column[StreamX2]  = x2_addr[7:4];
  assign req_row[StreamAb]     = ab_addr[BufAddrBits-1-:BufRowBits];
  assign req_banks[StreamAb]   = bank_mask(ab_addr[7:5], len_pending_q ? 2'd0 : 2'd2);
  assign req_column[StreamAb]  = {ab_addr[7:6], 2'b00};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else if (clear_i) begin
      req_q <= '0;
    end else begin
      req_q <= load | (req_q & ~req_ready);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned stream = 0; stream < Streams; stream++) begin
      if (load[stream]) begin
        req_row_q[stream]    <= req_row[stream];
        req_banks_q[stream]  <= req_banks[stream];
        req_column_q[stream] <= req_column[stream];
      end
    end
  end

  assign ew_acc_valid     = req_q[StreamX2:StreamX];
  assign ew_acc_row       = req_row_q[StreamX2:StreamX];
  assign ew_acc_banks     = req_banks_q[StreamX2:StreamX];
  assign abuf_req_valid_o = req_q[StreamAb];
  assign abuf_req_row_o   = req_row_q[StreamAb];
  assign abuf_req_banks_o = req_banks_q[StreamAb];

  assign order_in = '{
          len: len_pending_q,
          index: group_index,
          lanes: group_lanes,
          y_addr: group_y_q,
          unit_end: !len_pending_q && group_final,
          last: !len_pending_q && group_final && unit_q.last,
          len_word: len_addr[5:2]
      };

  // units come only while the item runs, never during a stop
  assign ew_unit_ready = !unit_active_q;
  assign ew_unit_take  = unit_valid_i && ew_unit_ready && !rotary;

  // Y address of each group, a row, a column entry or a pieces entry
  always_comb begin
    case (y_layout_q)
      YLayoutColumn: group_y_step = gn_laddr_t'(512);
      YLayoutPieces: group_y_step = group_q[0] ? piece_step_q : gn_laddr_t'(16);
      default:       group_y_step = gn_laddr_t'(16) << y_log2;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_y_q    <= '0;
      piece_step_q <= '0;
    end else if (ew_unit_take && !clear_i) begin
      group_y_q    <= unit_y_addr_i;
      piece_step_q <= y_stride_q - 32'd16;
    end else if (issue_done && !len_pending_q && !clear_i && !stop_i) begin
      group_y_q <= group_y_q + group_y_step;
    end
  end

  // the address of a held request stays as it is through a stop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_active_q <= 1'b0;
      unit_q        <= '0;
      len_pending_q <= 1'b0;
      group_q       <= '0;
      granted_q     <= '0;
    end else if (clear_i) begin
      unit_active_q <= 1'b0;
      len_pending_q <= 1'b0;
      group_q       <= '0;
      granted_q     <= '0;
    end else if (stop_i) begin
      unit_active_q <= 1'b0;
      granted_q     <= '0;
    end else if (ew_unit_take) begin
      unit_active_q <= 1'b1;
      unit_q        <= '{
          slot: unit_slot_i,
          row: unit_row_i,
          first: unit_first_i,
          count: unit_count_i,
          row_start: unit_row_start_i,
          last: unit_last_i,
          y_addr: unit_y_addr_i
      };
      len_pending_q <= len_en_q && unit_row_start_i;
      group_q       <= '0;
      granted_q     <= '0;
    end else if (issue_done) begin
      granted_q <= '0;
      if (len_pending_q) begin
        len_pending_q <= 1'b0;
      end else if (group_final) begin
        unit_active_q <= 1'b0;
      end else begin
        group_q <= group_q + 1'b1;
      end
    end else begin
      granted_q <= granted_q | load;
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  // Lengths keep the low offset bits in the order entry
  logic [Streams-1:0]                 rsp_valid;
  logic [Streams-1:0][BufRowDataBits-1:0] rsp_rdata;
  logic [Streams-1:0]                 rsp_double;
  logic [Streams-1:0]                 fifo_pop;
  logic [Streams-1:0]                 fifo_valid;
  logic [Streams-1:0][WindowBits-1:0] fifo_window;
  logic [Streams-1:0]                 stream_busy;

  assign rsp_valid  = {abuf_rsp_valid_i, acc_rsp_valid_i & {2{!rotary}}};
  assign rsp_rdata  = {abuf_rsp_rdata_i, acc_rsp_rdata_i};
  assign rsp_double = {abuf_rsp_double_i, acc_rsp_double_i};

  for (genvar stream = 0; stream < Streams; stream++) begin : g_stream
    gn_pu_vec_rsp #(
        .Depth     (RspDepth),
        .WindowBits(WindowBits),
        .Held      (1)
    ) u_stream (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear_i),
        .stop_i      (stop_i),
        .grant_i     (grant[stream]),
        .column_i    (req_column_q[stream]),
        .credit_ok_o (credit_ok[stream]),
        .rsp_valid_i (rsp_valid[stream]),
        .rsp_rdata_i (rsp_rdata[stream]),
        .rsp_double_i(rsp_double[stream]),
        .out_valid_o (fifo_valid[stream]),
        .out_ready_i (fifo_pop[stream]),
        .out_window_o(fifo_window[stream]),
        .busy_o      (stream_busy[stream])
    );
  end

  // The error is registered. The lanes take longer than that cycle, so a
  // window joined meanwhile writes nothing before the stop.
  logic ecc_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_error_q <= 1'b0;
    end else begin
      ecc_error_q <= |(rsp_valid & rsp_double) && !stop_i;
    end
  end

  assign ecc_error_o = ecc_error_q || rot_ecc_error;

  // ==========================================================================
  // Join and lane input
  // ==========================================================================

  logic              order_valid;
  logic              order_pop;
  order_t            order_head;
  logic [3:0]        order_count;
  logic [16:0]       valid_len_q;
  logic [31:0]       len_value;
  logic [16:0]       len_clamped;
  logic              join_ready;
  logic              join_fire;
  logic [ 4:0]       valid_lanes;
  logic [16:0]       valid_left;
  logic [63:0]       join_tag;
  logic [Lanes-1:0][31:0] join_x;
  logic [Lanes-1:0][31:0] join_x2;
  logic [Lanes-1:0][31:0] join_scale;
  operand_t [Lanes-1:0]   join_operand;
  logic [Lanes-1:0]       join_mask;
  logic                   act_ready;
  logic                   act_valid;
  logic                   act_busy;
  logic [Lanes-1:0][31:0] act_acc;
  logic [Lanes-1:0][31:0] act_wscale;
  gn_vec_dexp_t [Lanes-1:0] act_dexp;
  gn_vec_side_t [Lanes-1:0] act_side;
  logic [Lanes-1:0]       act_mask;
  logic [63:0]            act_tag;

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

  assign len_value   = fifo_window[StreamAb][{order_head.len_word, 5'b0}+:32];
  assign len_clamped = (len_value >= 32'(cols_q)) ? 17'(cols_q) : 17'(len_value);

  assign join_ready = order_valid && !stop_i && (order_head.len ? fifo_valid[StreamAb]
                      : (fifo_valid[StreamX] && (fifo_valid[StreamX2] || !x2_en)
                         && (fifo_valid[StreamAb] || !p_en) && (act_en ? act_ready : vec_ready_i)));
  assign join_fire  = join_ready;
  assign order_pop  = join_fire;
  assign fifo_pop[StreamX]  = join_fire && !order_head.len;
  assign fifo_pop[StreamX2] = join_fire && !order_head.len && x2_en;
  assign fifo_pop[StreamAb] = join_fire && (order_head.len || p_en);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_len_q <= '0;
    end else if (join_fire && order_head.len) begin
      valid_len_q <= len_clamped;
    end
  end

  // lanes past the valid length are written as +0
  assign valid_left  = len_en_q ? valid_len_q - 17'(order_head.index) : 17'(cols_q)
                       - 17'(order_head.index);
  assign valid_lanes = (len_en_q && valid_len_q <= 17'(order_head.index)) ? 5'd0
                       : ((valid_left >= 17'(order_head.lanes)) ? order_head.lanes : 5'(valid_left));

  logic read_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_done_q <= 1'b0;
    end else begin
      read_done_q <= join_fire && !order_head.len && order_head.unit_end;
    end
  end

  assign read_done_o    = read_done_q || rot_read_done;
  assign vec_ofmt_o     = gn_ofmt_e'(out_fmt_q);
  assign vec_residual_o = op_q == VopAdd;
  assign vec_xscale_o   = Fp32One;
  assign vec_oscale_o   = (op_q == VopRequant) ? Fp32One : out_scale_q;
  assign join_tag       = {
    13'b0,
    order_head.last,
    valid_lanes,
    order_head.lanes,
    8'(order_head.lanes) << y_log2,
    order_head.y_addr
  };

  // FP8 and INT8 codes widen to normal values, so only FP32 and BF16 take
  // the leading-zero count, which keeps it off the path through the decoders.
  function automatic gn_wide_t normal_wide(input gn_fp32_t value);
    gn_wide_t    result;
    gn_fp_kind_t kind;
    kind = fp32_kind(value[30:0]);
    result.cls = '{
        sign: value[31] && !kind.nan,
        nan: kind.nan,
        infinite : kind.infinite,
        zero: kind.zero
    };
    result.exponent = gn_wide_exp_t'(gn_exp_t'(value[30:23]) - gn_exp_t'(ExpBias));
    result.fraction = value[ManBits-1:0];
    if (kind.nan || kind.infinite || kind.zero) begin
      result.exponent = '0;
      result.fraction = '0;
    end
    return result;
  endfunction

  function automatic gn_wide_t operand_wide(input logic [WindowBits-1:0] window,
                                            input gn_vfmt_e fmt, input int unsigned lane);
    case (fmt)
      VfmtFp32: return fp32_to_wide(window[32*lane+:32]);
      VfmtBf16: return fp32_to_wide({window[16*lane+:16], 16'b0});
      default:  return normal_wide(widen(window, fmt, lane));
    endcase
  endfunction

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      join_x[lane]              = widen(fifo_window[StreamX], in_fmt_q, lane);
      join_x2[lane]             = widen(fifo_window[StreamX2], in2_fmt_q, lane);
      join_scale[lane]          = p_en ? fifo_window[StreamAb][32*lane+:32] : scale_q;
      join_mask[lane]           = 5'(lane) < order_head.lanes;
      join_operand[lane].x      = join_x[lane];
      join_operand[lane].x_wide = operand_wide(fifo_window[StreamX], in_fmt_q, lane);
      if (x2_en) begin
        join_operand[lane].second      = join_x2[lane];
        join_operand[lane].second_wide = operand_wide(fifo_window[StreamX2], in2_fmt_q, lane);
      end else begin
        join_operand[lane].second      = join_scale[lane];
        join_operand[lane].second_wide = fp32_to_wide(join_scale[lane]);
      end
    end
  end

  // ==========================================================================
  // Operand stage
  // ==========================================================================

  // The wide forms are registered, so only the exponent sums and the ADD
  // alignment stand ahead of the lane register. The stage moves only while the
  // lanes take groups, as the join does, and a stop drops its group.
  logic                 stage_push;
  logic                 stage_valid_q;
  operand_t [Lanes-1:0] stage_q;
  logic     [Lanes-1:0] stage_mask_q;
  logic     [     63:0] stage_tag_q;

  assign stage_push = join_fire && !order_head.len && !act_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (stop_i || clear_i) begin
      stage_valid_q <= 1'b0;
    end else if (vec_ready_i) begin
      stage_valid_q <= stage_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_push) begin
      stage_q      <= join_operand;
      stage_mask_q <= join_mask;
      stage_tag_q  <= join_tag;
    end
  end

  // ==========================================================================
  // Moved operands
  // ==========================================================================

  typedef struct packed {
    gn_fp32_t     x;
    gn_fp32_t     x2;
    gn_vec_dexp_t dexp;
    gn_vec_side_t side;
  } sum_t;

  // finite value at exponent place <= 0, flushed below 2^-126
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic gn_fp32_t moved_down(input gn_wide_t value, input gn_exp_t place);
    if (value.cls.zero || place < gn_exp_t'(Fp32ExpMin)) return {value.cls.sign, 31'(0)};
    return {value.cls.sign, ExpBits'(place + gn_exp_t'(ExpBias)), value.fraction};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Both addends are scaled by 2^-K, K the larger exponent. One that falls
  // below 2^-126 is flushed to a zero of its sign, which cannot change the
  // sum rounded to 24 bits, because the other then lies from 1 to 2, where
  // half an ulp is 2^-25 or more, and the sum cannot be an exact zero. The
  // flushed addend still decides the side of the exact sum, which the lanes
  // then no longer see.
  function automatic sum_t sum_moved(input operand_t operand);
    sum_t     result;
    gn_wide_t x;
    gn_wide_t x2;
    gn_exp_t  x_over;
    gn_exp_t  x2_over;
    logic     x_top;
    gn_exp_t  low_place;
    logic     low_dropped;
    x = operand.x_wide;
    x2 = operand.second_wide;
    result = '{x: operand.x, x2: operand.second, dexp: '0, side: SideExact};
    if (x.cls.nan || x.cls.infinite || x2.cls.nan || x2.cls.infinite || (x.cls.zero && x2.cls.zero))
      return result;
    x_over = gn_exp_t'(x.exponent) - gn_exp_t'(x2.exponent);
    x2_over = gn_exp_t'(x2.exponent) - gn_exp_t'(x.exponent);
    x_top = x2.cls.zero || (!x.cls.zero && x_over >= 0);
    result.x = moved_down(x, x_top ? gn_exp_t'(0) : x_over);
    result.x2 = moved_down(x2, x_top ? x2_over : gn_exp_t'(0));
    result.dexp = gn_vec_dexp_t'(x_top ? x.exponent : x2.exponent);

    low_place = x_top ? x2_over : x_over;
    low_dropped = !(x_top ? x2.cls.zero : x.cls.zero) && low_place < gn_exp_t'(Fp32ExpMin);
    if (low_dropped) result.side = (x.cls.sign == x2.cls.sign) ? SideAbove : SideBelow;
    return result;
  endfunction

  logic         [Lanes-1:0][31:0] stage_acc;
  logic         [Lanes-1:0][31:0] stage_wscale;
  logic         [Lanes-1:0][31:0] stage_resid;
  gn_vec_dexp_t [Lanes-1:0]       stage_dexp;
  gn_vec_side_t [Lanes-1:0]       stage_side;

  // ADD is fma(x, 1, x2), MUL fma(x, x2, -0) and the scaling operators fma(x, k, -0)
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      operand_t operand;
      sum_t     sum;
      gn_exp_t  offset;
      operand = stage_q[lane];
      sum = sum_moved(operand);
      offset = gn_exp_t'(operand.x_wide.exponent) + gn_exp_t'(operand.second_wide.exponent);

      stage_acc[lane] = operand.x;
      stage_wscale[lane] = operand.second;
      stage_resid[lane] = operand.second;
      stage_dexp[lane] = '0;
      stage_side[lane] = SideExact;
      case (op_q)
        VopAdd: begin
          stage_acc[lane]    = sum.x;
          stage_wscale[lane] = Fp32One;
          stage_resid[lane]  = sum.x2;
          stage_dexp[lane]   = sum.dexp;
          stage_side[lane]   = sum.side;
        end
        VopMul, VopDequant: begin
          stage_acc[lane]    = wide_moved(operand.x_wide);
          stage_wscale[lane] = wide_moved(operand.second_wide);
          stage_dexp[lane]   = dexp_saturate((ExpCalcBits + 1)'(offset));
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Rotary pass
  // ==========================================================================

  gn_pu_vec_rot #(
      .Lanes(Lanes)
  ) u_rot (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .stop_i          (stop_i),
      .in_fmt_i        (in_fmt_i),
      .out_fmt_i       (out_fmt_i),
      .head_dim_i      (head_dim_i),
      .y_layout_i      (y_layout_i),
      .y_stride_i      (y_stride_i),
      .unit_valid_i    (unit_valid_i && rotary),
      .unit_ready_o    (rot_unit_ready),
      .unit_slot_i     (unit_slot_i),
      .unit_table_i    (unit_table_i),
      .unit_skew_i     (unit_skew_i),
      .unit_count_i    (unit_count_i),
      .unit_last_i     (unit_last_i),
      .unit_y_addr_i   (unit_y_addr_i),
      .read_done_o     (rot_read_done),
      .busy_o          (rot_busy),
      .ecc_error_o     (rot_ecc_error),
      .acc_req_valid_o (rot_acc_valid),
      .acc_req_ready_i (acc_req_ready_i),
      .acc_req_row_o   (rot_acc_row),
      .acc_req_banks_o (rot_acc_banks),
      .acc_rsp_valid_i (acc_rsp_valid_i & {2{rotary}}),
      .acc_rsp_rdata_i (acc_rsp_rdata_i),
      .acc_rsp_double_i(acc_rsp_double_i),
      .out_valid_o     (rot_valid),
      .out_ready_i     (vec_ready_i),
      .out_value_o     (rot_value),
      .out_dexp_o      (rot_dexp),
      .out_side_o      (rot_side),
      .out_mask_o      (rot_mask),
      .out_tag_o       (rot_tag)
  );

  assign unit_ready_o    = rotary ? rot_unit_ready : ew_unit_ready;
  assign acc_req_valid_o = ew_acc_valid | rot_acc_valid;
  assign acc_req_row_o   = rotary ? rot_acc_row : ew_acc_row;
  assign acc_req_banks_o = rotary ? rot_acc_banks : ew_acc_banks;

  // ==========================================================================
  // Activations
  // ==========================================================================

  gn_pu_vec_act #(
      .Lanes(Lanes)
  ) u_act (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (stop_i || clear_i),
      .gelu_i      (op_i == VopGelu || (op_i == VopMul && act_i == VactGelu)),
      .mul_i       (op_i == VopMul),
      .in_valid_i  (join_fire && !order_head.len && act_en),
      .in_ready_o  (act_ready),
      .in_x_i      (join_x),
      .in_x2_i     (join_x2),
      .in_mask_i   (join_mask),
      .in_tag_i    (join_tag),
      .out_valid_o (act_valid),
      .out_ready_i (vec_ready_i),
      .out_acc_o   (act_acc),
      .out_wscale_o(act_wscale),
      .out_dexp_o  (act_dexp),
      .out_side_o  (act_side),
      .out_mask_o  (act_mask),
      .out_tag_o   (act_tag),
      .busy_o      (act_busy),
      .share_valid_i(share_valid_i),
      .share_op_i   (share_op_i),
      .share_a_i    (share_a_i),
      .share_b_i    (share_b_i),
      .share_valid_o(share_valid_o),
      .share_y_o    (share_y_o),
      .share_wide_o (share_wide_o)
  );

  // ==========================================================================
  // Lane input
  // ==========================================================================

  // Every source holds its group in a register until the lanes take it, and
  // a stop or clear empties the registers at the next edge. The lanes may
  // still take the group offered in that cycle, whose result the pieces
  // drop.
  logic                           lane_valid_q;
  logic         [Lanes-1:0][31:0] lane_acc_q;
  logic         [Lanes-1:0][31:0] lane_wscale_q;
  logic         [Lanes-1:0][31:0] lane_resid_q;
  gn_vec_dexp_t [Lanes-1:0]       lane_dexp_q;
  gn_vec_side_t [Lanes-1:0]       lane_side_q;
  logic         [Lanes-1:0]       lane_mask_q;
  logic         [     63:0]       lane_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= 1'b0;
    end else if (stop_i || clear_i) begin
      lane_valid_q <= 1'b0;
    end else if (vec_ready_i) begin
      lane_valid_q <= stage_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vec_ready_i && stage_valid_q) begin
      lane_acc_q    <= stage_acc;
      lane_wscale_q <= stage_wscale;
      lane_resid_q  <= stage_resid;
      lane_dexp_q   <= stage_dexp;
      lane_side_q   <= stage_side;
      lane_mask_q   <= stage_mask_q;
      lane_tag_q    <= stage_tag_q;
    end
  end

  assign ew_vec_valid = act_en ? act_valid : lane_valid_q;
  assign vec_valid_o  = rotary ? rot_valid : ew_vec_valid;
  assign vec_mask_o   = rotary ? rot_mask : (act_en ? act_mask : lane_mask_q);
  assign vec_tag_o    = rotary ? rot_tag : (act_en ? act_tag : lane_tag_q);

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      vec_acc_o[lane]    = {32'd0, rotary ? rot_value[lane]
                                      : (act_en ? act_acc[lane] : lane_acc_q[lane])};
      vec_wscale_o[lane] = rotary ? Fp32One : (act_en ? act_wscale[lane] : lane_wscale_q[lane]);
      vec_resid_o[lane]  = lane_resid_q[lane];
      vec_dexp_o[lane]   = rotary ? rot_dexp[lane] : (act_en ? act_dexp[lane] : lane_dexp_q[lane]);
      vec_side_o[lane]   = rotary ? rot_side[lane] : (act_en ? act_side[lane] : lane_side_q[lane]);
    end
  end

  // ==========================================================================
  // Result pieces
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
      .y_layout_i     (y_layout_i),
      .y_log2_i       (size_log2(out_fmt_i)),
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
      lanes_in_flight_q <= lanes_in_flight_q + 6'(vec_valid_o && vec_ready_i)
                           - 6'(vec_out_valid_i && vec_out_ready_o);
    end
  end

  assign busy_o = unit_active_q || (req_q != '0) || order_valid || (stream_busy != '0)
                  || stage_valid_q || lane_valid_q || (lanes_in_flight_q != '0) || act_busy || rot_busy
                  || out_busy;

  logic unused_pass;
  assign unused_pass = ^{order_count, x_addr[3:0], x2_addr[3:0], ab_addr[4:0], unit_q.row_start,
                         unit_q.y_addr};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_lane_input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vec_valid_o && !vec_ready_i && !stop_i && !clear_i |=> vec_valid_o && $stable(vec_tag_o)
      && $stable(vec_mask_o) && $stable(vec_acc_o));

  for (genvar stream = 0; stream < Streams; stream++) begin : g_request_check
    a_request_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_q[stream] && !req_ready[stream] && !clear_i |=> req_q[stream]
        && $stable(req_row_q[stream]) && $stable(req_banks_q[stream]));
  end

  a_no_unit_in_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unit_valid_i |-> !stop_i);

  a_settings_copied :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      unit_valid_i |-> op_q == op_i && act_q == act_i && in_fmt_q == in_fmt_i
      && in2_fmt_q == in2_fmt_i && out_fmt_q == out_fmt_i && len_en_q == len_en_i
      && chan_en_q == chan_en_i && cols_q == cols_i && scale_q == scale_i
      && out_scale_q == out_scale_i && len_base_q == len_base_i && y_layout_q == y_layout_i
      && y_stride_q == y_stride_i);

  a_entry_fp8 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o && y_layout_q != YLayoutRows |-> out_fmt_q == VfmtFp8);

  a_no_lane_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lanes_in_flight_q != '1);

  a_stage_while_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_push |-> vec_ready_i);

  // zero, infinite, NaN or at exponent 0
  function automatic logic moved_form(input logic [30:0] magnitude);
    return magnitude == '0 || magnitude[30:23] inside {ExpBits'(ExpBias), ExpAllOnes};
  endfunction

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_check
    logic [30:0] x;
    logic [30:0] x2;
    logic        product_moved;

    assign x             = lane_acc_q[lane][30:0];
    assign x2            = lane_resid_q[lane][30:0];
    assign product_moved = moved_form(x) && moved_form(lane_wscale_q[lane][30:0]);

    a_product_moved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ew_vec_valid && !act_en && op_q inside {VopMul, VopDequant} |-> product_moved);

    // of two finite addends, not both zero, the larger reaches the lanes at exponent 0
    a_sum_moved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ew_vec_valid && op_q == VopAdd && x[30:23] != ExpAllOnes && x2[30:23] != ExpAllOnes
        && (x != '0 || x2 != '0) |->
        x[30:23] <= ExpBits'(ExpBias) && x2[30:23] <= ExpBits'(ExpBias)
        && (x[30:23] == ExpBits'(ExpBias) || x2[30:23] == ExpBits'(ExpBias)));
  end
`endif

endmodule
