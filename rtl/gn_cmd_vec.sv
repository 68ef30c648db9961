// ============================================================================
// gn_cmd_vec.sv : VECTOR body decode and legality
// ============================================================================

module gn_cmd_vec
  import gn_pkg::*;
#(
    parameter gn_cfg_t Cfg = GnCfgFull,

    localparam int unsigned SlotWords = CmdSlotBytes / 8
) (
    input logic clk_i,

    input logic [SlotWords-1:0][63:0] slot_i,
    input logic                       products_i,
    input logic                       sums_i,
    input logic                       check_i,

    output gn_vec_t vec_o,
    output logic    bad_o
);

  localparam logic [MaxPu-1:0] ValidPus = MaxPu'((33'd1 << Cfg.num_pu) - 1);
  localparam logic [49:0] AddrLimit = 50'h1_0000_0000;
  localparam logic [17:0] SlotBytes = 18'(Cfg.accbuf_bytes / 2);
  localparam logic [17:0] SlotStateBytes = SlotBytes - 18'(BeatBytes);
  localparam logic [20:0] PreloadBytes = 21'(Cfg.abuf_bytes);
  localparam logic [15:0] MaxExperts = 16'd64;
  localparam logic [3:0] MaxTopk = 4'd8;
  localparam logic [15:0] MaxHeadDim = 16'd512;
  localparam logic [15:0] EntryCols = 16'd128;

  // ==========================================================================
  // Divisibility tables
  // ==========================================================================

  // COLS is a multiple of an odd q exactly when COLS times the inverse of q
  // modulo 2^16 is at most 0xFFFF / q, so no divider is needed.
  function automatic logic [255:0][15:0] inverse_table();
    logic [255:0][15:0] table_bits;
    logic [15:0] inverse;
    for (int odd = 0; odd < 256; odd++) begin
      inverse = 16'(odd);
      for (int step = 0; step < 4; step++) begin
        inverse = inverse * (16'd2 - 16'(odd) * inverse);
      end
      table_bits[odd] = inverse;
    end
    return table_bits;
  endfunction

  function automatic logic [255:0][15:0] bound_table();
    logic [255:0][15:0] table_bits;
    table_bits[0] = '0;
    for (int odd = 1; odd < 256; odd++) begin
      table_bits[odd] = 16'(32'hFFFF / odd);
    end
    return table_bits;
  endfunction

  localparam logic [255:0][15:0] OddInverse = inverse_table();
  localparam logic [255:0][15:0] OddBound = bound_table();

  // ==========================================================================
  // Fields
  // ==========================================================================

  logic [63:0] header;
  logic [63:0] word3;
  logic [63:0] word4;
  logic [63:0] word5;

  assign header = slot_i[0];
  assign word3  = slot_i[3];
  assign word4  = slot_i[4];
  assign word5  = slot_i[5];

  always_comb begin
    vec_o           = '0;
    vec_o.op        = gn_vop_e'(word3[7:0]);
    vec_o.in_fmt    = gn_vfmt_e'(word3[9:8]);
    vec_o.in2_fmt   = gn_vfmt_e'(word3[11:10]);
    vec_o.out_fmt   = gn_vfmt_e'(word3[13:12]);
    vec_o.act       = gn_vact_e'(word3[15:14]);
    vec_o.len_en    = word3[16];
    vec_o.chan_en   = word3[17];
    vec_o.topk_all  = word3[18];
    vec_o.topk_k    = word3[23:20];
    vec_o.y_layout  = gn_ylayout_e'(word3[25:24]);
    vec_o.rows      = word3[47:32];
    vec_o.cols      = word4[15:0];
    vec_o.head_dim  = word4[31:16];
    vec_o.scale     = word4[63:32];
    vec_o.eps       = word5[31:0];
    vec_o.out_scale = word5[63:32];
    vec_o.x_addr    = slot_i[6][31:0];
    vec_o.x2_addr   = slot_i[7][31:0];
    vec_o.y_addr    = slot_i[8][31:0];
    vec_o.p_addr    = slot_i[9][31:0];
    vec_o.b_addr    = slot_i[10][31:0];
    vec_o.len_addr  = slot_i[11][31:0];
    vec_o.aux_addr  = slot_i[12][31:0];
    vec_o.x_stride  = slot_i[13][31:0];
    vec_o.x2_stride = slot_i[13][63:32];
    vec_o.y_stride  = slot_i[14][31:0];
  end

  // ==========================================================================
  // Fields each operator uses
  // ==========================================================================

  logic [7:0] op;
  logic       op_known;
  logic       is_rotary;
  logic       is_requant;
  logic       is_topk;
  logic       is_state;
  logic       row_op;
  logic       uses_x2;
  logic       uses_chan;
  logic       uses_scale;
  logic       uses_eps;
  logic       uses_params;
  logic       uses_bias;
  logic       uses_lengths;
  logic       uses_act;
  logic       uses_out_scale;
  logic       entry;

  assign op = word3[7:0];
  assign op_known = (op >= VopSoftmax) && (op <= VopTopk);
  assign is_rotary = (op == VopRotary);
  assign is_requant = (op == VopRequant);
  assign is_topk = (op == VopTopk);
  assign is_state = (op == VopSoftmaxBlock);
  assign row_op = (op == VopSoftmax) || is_state || (op == VopRmsnorm) || (op == VopLayernorm) ||
      is_topk;
  assign uses_x2 = (op == VopAdd) || (op == VopMul);
  assign uses_chan = (op == VopDequant) || is_requant;
  assign uses_scale = (op == VopSoftmax) || is_state || is_topk || (uses_chan && !vec_o.chan_en);
  assign uses_eps = (op == VopRmsnorm) || (op == VopLayernorm);
  assign uses_params = uses_eps || (uses_chan && vec_o.chan_en);
  assign uses_bias = (op == VopLayernorm);
  assign uses_lengths = !is_rotary && vec_o.len_en;
  assign uses_act = (op == VopMul);
  assign uses_out_scale = !is_requant && !is_topk && vec_o.out_fmt inside {VfmtFp8, VfmtInt8};
  assign entry = vec_o.y_layout != YLayoutRows;

  // ==========================================================================
  // Rules on single fields
  // ==========================================================================

  function automatic logic [1:0] size_shift(input gn_vfmt_e fmt);
    case (fmt)
      VfmtFp32: return 2'd2;
      VfmtBf16: return 2'd1;
      default:  return 2'd0;
    endcase
  endfunction

  function automatic logic finite_nonzero(input logic [30:0] magnitude);
    return (magnitude[30:23] != 8'hFF) && (magnitude != '0);
  endfunction

  logic [17:0] x_row;
  logic [17:0] x2_row;
  logic [17:0] y_row;
  logic        header_bad;
  logic        reserved_bad;
  logic        unused_bad;
  logic        address_bad;
  logic        scale_ok;
  logic        out_scale_ok;
  logic        eps_ok;
  logic        value_bad;
  logic        shape_bad;
  logic        layout_bad;
  logic        field_bad;

  assign x_row = 18'(vec_o.cols) << size_shift(vec_o.in_fmt);
  assign x2_row = 18'(vec_o.cols) << size_shift(vec_o.in2_fmt);
  assign y_row = is_topk ? {11'd0, vec_o.topk_k, 3'd0} : 18'(vec_o.cols) << size_shift(
      vec_o.out_fmt
  );

  assign header_bad = (header[47:32] == '0) || ((header[47:32] & ~ValidPus) != '0) ||
      (header[52:48] != '0);

  assign reserved_bad = word3[19] || (word3[31:26] != '0) || (word3[63:48] != '0) ||
      (slot_i[14][63:32] != '0) || (slot_i[15] != '0);

  assign unused_bad = (!uses_x2 && (word3[11:10] != '0 || slot_i[7] != '0 ||
                                    slot_i[13][63:32] != '0)) ||
      (!uses_act && word3[15:14] != '0) || (is_rotary && vec_o.len_en) ||
      (!uses_lengths && slot_i[11] != '0) || (!uses_chan && vec_o.chan_en) ||
      (!is_topk && (vec_o.topk_k != '0 || vec_o.topk_all)) ||
      (!is_rotary && vec_o.head_dim != '0) || (!uses_scale && vec_o.scale != '0) ||
      (!uses_eps && vec_o.eps != '0) || (!uses_out_scale && vec_o.out_scale != '0) ||
      (!uses_params && !is_rotary && slot_i[9] != '0) || (!uses_bias && slot_i[10] != '0) ||
      (!is_state && !is_rotary && slot_i[12] != '0);

  // Y_ADDR and Y_STRIDE of a cache entry have their own alignment rules
  always_comb begin
    address_bad = (slot_i[13][5:0] != '0) || (slot_i[13][37:32] != '0) ||
        (!entry && slot_i[14][5:0] != '0);
    for (int word = 6; word <= 12; word++) begin
      if (slot_i[word][63:32] != '0 || (slot_i[word][5:0] != '0 && !(entry && word == 8))) begin
        address_bad = 1'b1;
      end
    end
  end

  assign scale_ok = finite_nonzero(vec_o.scale[30:0]);
  assign out_scale_ok = finite_nonzero(vec_o.out_scale[30:0]);
  assign eps_ok = !vec_o.eps[31] && finite_nonzero(vec_o.eps[30:0]);

  assign value_bad = (uses_scale && !scale_ok) || (uses_out_scale && !out_scale_ok) ||
      (uses_eps && !eps_ok) ||
      (is_requant && !(vec_o.out_fmt inside {VfmtFp8, VfmtInt8})) ||
      (is_topk && (vec_o.out_fmt != VfmtFp32 || vec_o.cols > MaxExperts ||
                   vec_o.topk_k == '0 || vec_o.topk_k > MaxTopk ||
                   16'(vec_o.topk_k) > vec_o.cols)) ||
      (is_rotary && (vec_o.head_dim == '0 || vec_o.head_dim[0] || vec_o.head_dim > MaxHeadDim));

  assign shape_bad = (vec_o.rows == '0) || (vec_o.cols == '0) || (word3[15:14] == 2'd3) ||
      (vec_o.rows > 16'd1 && (vec_o.x_stride < 32'(x_row) ||
                              (uses_x2 && vec_o.x2_stride < 32'(x2_row)) ||
                              vec_o.y_stride < 32'(y_row))) ||
      (row_op && x_row > (is_state ? SlotStateBytes : SlotBytes));

  // KV cache entries
  assign layout_bad = (vec_o.y_layout == YLayoutReserved) ||
      (entry && (!(is_rotary || is_requant) || vec_o.rows != 16'd1 ||
                 vec_o.cols != EntryCols || vec_o.out_fmt != VfmtFp8)) ||
      (vec_o.y_layout == YLayoutColumn && (vec_o.y_addr[11:0] >= 12'd32 ||
                                           vec_o.y_stride != '0)) ||
      (vec_o.y_layout == YLayoutPieces && (vec_o.y_addr[4:0] != '0 || vec_o.y_stride == '0 ||
                                           vec_o.y_stride[7:0] != '0));

  assign field_bad = !op_known || header_bad || reserved_bad || unused_bad || address_bad ||
      value_bad || shape_bad || layout_bad;

  // ==========================================================================
  // Rules on sums and products, in three steps
  // ==========================================================================

  function automatic logic [18:0] beats_of(input logic [17:0] bytes);
    return {13'(bytes[17:6]) + 13'(bytes[5:0] != '0), 6'd0};
  endfunction

  logic        field_bad_q;
  logic [47:0] x_product_q;
  logic [47:0] x2_product_q;
  logic [47:0] y_product_q;
  logic [17:0] x_row_q;
  logic [17:0] x2_row_q;
  logic [17:0] y_row_q;
  logic [20:0] preload_q;
  logic [18:0] cols_bytes;
  logic [18:0] rows_bytes;
  logic [ 3:0] head_shift;
  logic [ 7:0] head_odd;
  logic [ 7:0] head_odd_q;
  logic [15:0] cols_shifted_q;
  logic        cols_low_q;

  // P, B, LEN and the positions in whole beats
  assign cols_bytes = beats_of({vec_o.cols, 2'd0});
  assign rows_bytes = beats_of({vec_o.rows, 2'd0});

  always_comb begin
    head_shift = '0;
    for (int bit_index = 15; bit_index >= 0; bit_index--) begin
      if (vec_o.head_dim[bit_index]) head_shift = 4'(bit_index);
    end
    head_odd = 8'(vec_o.head_dim >> head_shift);
  end

  always_ff @(posedge clk_i) begin
    if (products_i) begin
      field_bad_q <= field_bad;
      x_product_q <= 48'(vec_o.rows) * 48'(vec_o.x_stride);
      x2_product_q <= 48'(vec_o.rows) * 48'(vec_o.x2_stride);
      y_product_q <= 48'(vec_o.rows) * 48'(vec_o.y_stride);
      x_row_q <= x_row;
      x2_row_q <= x2_row;
      y_row_q <= y_row;
      preload_q <= (uses_params ? 21'(cols_bytes) : 21'd0) +
          (uses_bias ? 21'(cols_bytes) : 21'd0) + (uses_lengths ? 21'(rows_bytes) : 21'd0) +
          (is_rotary ? 21'(rows_bytes) : 21'd0);
      head_odd_q <= head_odd;
      cols_shifted_q <= vec_o.cols >> head_shift;
      cols_low_q <= (vec_o.cols & ((16'd1 << head_shift) - 16'd1)) != '0;
    end
  end

  logic [49:0] x_end_q;
  logic [49:0] x2_end_q;
  logic [49:0] y_end_q;
  logic [49:0] p_end_q;
  logic [49:0] b_end_q;
  logic [49:0] len_end_q;
  logic [49:0] aux_end_q;
  logic [15:0] cols_product_q;

  // a column entry ends 32 x 127 + 1 bytes and a pieces entry three strides and 32 bytes above Y_ADDR
  logic [49:0] entry_span;

  assign entry_span = (vec_o.y_layout == YLayoutColumn) ? 50'd4065
                      : 50'({vec_o.y_stride, 1'b0}) + 50'(vec_o.y_stride) + 50'd32;

  // the rows product counts ROWS strides, the last row starts one stride lower
  always_ff @(posedge clk_i) begin
    if (sums_i) begin
      x_end_q <= 50'(vec_o.x_addr) + 50'(x_product_q) - 50'(vec_o.x_stride) + 50'(x_row_q);
      x2_end_q <= 50'(vec_o.x2_addr) + 50'(x2_product_q) - 50'(vec_o.x2_stride) + 50'(x2_row_q);
      y_end_q <= 50'(vec_o.y_addr) + (entry ? entry_span : 50'(y_product_q) - 50'(vec_o.y_stride) +
          50'(y_row_q));
      p_end_q <= 50'(vec_o.p_addr) + 50'({vec_o.cols, 2'd0});
      b_end_q <= 50'(vec_o.b_addr) + 50'({vec_o.cols, 2'd0});
      len_end_q <= 50'(vec_o.len_addr) + 50'({vec_o.rows, 2'd0});
      aux_end_q <= 50'(vec_o.aux_addr) + (is_state ? 50'({vec_o.rows, 4'd0}) :
                                                     50'({vec_o.rows, 2'd0}));
      cols_product_q <= cols_shifted_q * OddInverse[head_odd_q];
    end
  end

  logic range_bad;
  logic rotary_bad;

  // a rotary table row is not range checked, its address bits above 31 are dropped
  assign range_bad = (x_end_q > AddrLimit) || (uses_x2 && x2_end_q > AddrLimit) ||
      (y_end_q > AddrLimit) || (uses_params && p_end_q > AddrLimit) ||
      (uses_bias && b_end_q > AddrLimit) || (uses_lengths && len_end_q > AddrLimit) ||
      ((is_state || is_rotary) && aux_end_q > AddrLimit) || (preload_q > PreloadBytes);

  assign rotary_bad = is_rotary && (cols_low_q || cols_product_q > OddBound[head_odd_q]);

  assign bad_o = field_bad_q || range_bad || rotary_bad;

  logic unused_bits;
  assign unused_bits = ^{slot_i[2:1], header[31:0], header[63:53]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_legal_shape :
  assert property (@(posedge clk_i)
      check_i && !bad_o |-> vec_o.rows != '0 && vec_o.cols != '0 && op_known);

  a_legal_aligned :
  assert property (@(posedge clk_i)
      check_i && !bad_o |-> vec_o.x_addr[5:0] == '0 && vec_o.x_stride[5:0] == '0 &&
      (entry || (vec_o.y_addr[5:0] == '0 && vec_o.y_stride[5:0] == '0)));

  a_legal_entry :
  assert property (@(posedge clk_i)
      check_i && !bad_o && entry |-> vec_o.rows == 16'd1 && vec_o.cols == EntryCols &&
      vec_o.out_fmt == VfmtFp8 && vec_o.y_layout != YLayoutReserved);

  a_legal_x_range :
  assert property (@(posedge clk_i)
      check_i && !bad_o |-> 64'(vec_o.x_addr) + 64'(vec_o.rows - 16'd1) * 64'(vec_o.x_stride) +
      64'(x_row) <= 64'(AddrLimit));

  a_legal_rotary :
  assert property (@(posedge clk_i)
      check_i && !bad_o && is_rotary |-> vec_o.head_dim != '0 &&
      (vec_o.cols % vec_o.head_dim) == '0);

  a_legal_topk :
  assert property (@(posedge clk_i)
      check_i && !bad_o && is_topk |-> vec_o.topk_k != '0 && vec_o.topk_k <= MaxTopk &&
      16'(vec_o.topk_k) <= vec_o.cols && vec_o.cols <= MaxExperts);
`endif

endmodule
