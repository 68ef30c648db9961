// ============================================================================
// gn_cmd_moe.sv : MOE body legality
// ============================================================================

module gn_cmd_moe
  import gn_pkg::*;
#(
    parameter gn_cfg_t Cfg = GnCfgFull,

    localparam int unsigned SlotWords = CmdSlotBytes / 8
) (
    input logic clk_i,

    input logic [SlotWords-1:0][63:0] slot_i,
    input logic [          4:0]       pu_count_i,
    input logic                       products_i,
    input logic                       sums_i,

    output logic bad_o
);

  localparam int unsigned NumPu = Cfg.num_pu;
  localparam logic [MaxPu-1:0] ValidPus = MaxPu'((33'd1 << Cfg.num_pu) - 1);
  localparam int unsigned Dim = Cfg.array_dim;
  localparam int unsigned DimShift = $clog2(Dim);
  localparam int unsigned MBits = $clog2(Dim + 1);
  localparam int unsigned PanelShift = DimShift + 3;
  localparam int unsigned RecipShift = 11;
  localparam logic [39:0] AddrLimit = 40'h01_0000_0000;
  localparam logic [15:0] MaxWidth = 16'd16384;
  localparam logic [6:0] MaxExperts = 7'd64;
  localparam logic [3:0] MaxTopk = 4'd8;

  // ceil(2^11 / P), exact for ceil(E / P) with E below 128
  function automatic logic [16:0][11:0] recip_table();
    logic [16:0][11:0] table_bits;
    table_bits[0] = '0;
    for (int count = 1; count <= 16; count++) begin
      table_bits[count] = 12'(((1 << RecipShift) + count - 1) / count);
    end
    return table_bits;
  endfunction

  localparam logic [16:0][11:0] Recip = recip_table();

  // zero, infinite or NaN, of either sign
  function automatic logic scale_bad(input logic [30:0] magnitude);
    return (magnitude[30:23] == 8'hFF) || (magnitude == '0);
  endfunction

  function automatic logic [39:0] round256(input logic [39:0] bytes);
    return (bytes + 40'd255) & ~40'd255;
  endfunction

  // ==========================================================================
  // Fields
  // ==========================================================================

  gn_cmd_hdr_t        hdr;
  logic        [15:0] tokens;
  logic        [ 6:0] experts;
  logic        [ 3:0] topk;
  logic               replica;
  logic        [ 2:0] out_fmt;
  logic        [ 7:0] gate_pu;
  logic        [ 7:0] dst_pu;
  logic        [15:0] hidden;
  logic        [15:0] ffn;
  logic        [31:0] g_stride;
  logic        [31:0] x_stride;
  logic        [31:0] y_stride;
  logic        [31:0] e_stride;
  logic        [ 1:0] osize_shift;

  assign hdr      = gn_cmd_hdr_t'(slot_i[SlotWordHdr]);
  assign tokens   = slot_i[3][15:0];
  assign experts  = slot_i[3][22:16];
  assign topk     = slot_i[3][27:24];
  assign replica  = slot_i[3][29];
  assign out_fmt  = slot_i[3][34:32];
  assign gate_pu  = slot_i[3][47:40];
  assign dst_pu   = slot_i[3][55:48];
  assign hidden   = slot_i[4][15:0];
  assign ffn      = slot_i[4][31:16];
  assign g_stride = slot_i[13][31:0];
  assign x_stride = slot_i[13][63:32];
  assign y_stride = slot_i[14][31:0];
  assign e_stride = slot_i[14][63:32];

  always_comb begin
    case (out_fmt)
      3'd0:    osize_shift = 2'd2;
      3'd1:    osize_shift = 2'd1;
      default: osize_shift = 2'd0;
    endcase
  end

  // ==========================================================================
  // Rules on single fields
  // ==========================================================================

  logic pu_bad;
  logic shape_bad;
  logic addr_bad;
  logic align_bad;
  logic stride_bad;
  logic scales_bad;
  logic field_bad;

  assign pu_bad = (hdr.pu_mask == '0) || ((hdr.pu_mask & ~ValidPus) != '0) ||
      (hdr.dataflow != DfAuto) || (hdr.policy != PolAuto) ||
      (32'(gate_pu) >= NumPu) || !hdr.pu_mask[gate_pu[3:0]] ||
      (32'(dst_pu) >= NumPu) || !hdr.pu_mask[dst_pu[3:0]];

  assign shape_bad = (tokens == '0) || (32'(tokens) > Dim) || (experts == '0) ||
      (experts > MaxExperts) || (topk == '0) || (topk > MaxTopk) || (7'(topk) > experts) ||
      (hidden == '0) || (hidden > MaxWidth) || (ffn == '0) || (ffn > MaxWidth) ||
      (out_fmt > 3'd3) || slot_i[3][23] || slot_i[3][31] || (slot_i[3][39:35] != '0) ||
      (slot_i[3][63:56] != '0) || (slot_i[15] != '0);

  always_comb begin
    addr_bad = 1'b0;
    for (int word = 7; word <= 12; word++) begin
      if (slot_i[word][63:32] != '0) addr_bad = 1'b1;
    end
  end

  assign align_bad = (slot_i[7][5:0] != '0) || (slot_i[8][5:0] != '0) ||
      (slot_i[10][5:0] != '0) || (slot_i[11][5:0] != '0) || (slot_i[12][5:0] != '0) ||
      (g_stride[5:0] != '0) || (x_stride[5:0] != '0) || (y_stride[5:0] != '0) ||
      (slot_i[9][7:0] != '0) || (e_stride[7:0] != '0);

  assign stride_bad = (tokens > 16'd1) &&
      ((g_stride < (32'(experts) << 2)) || (x_stride < 32'(hidden)) ||
       (y_stride < (32'(hidden) << osize_shift)));

  assign scales_bad = scale_bad(
      slot_i[4][62:32]
  ) || scale_bad(
      slot_i[5][30:0]
  ) || scale_bad(
      slot_i[5][62:32]
  ) || scale_bad(
      slot_i[6][30:0]
  ) || ((out_fmt >= 3'd2) ? scale_bad(
      slot_i[6][62:32]
  ) : (slot_i[6][63:32] != '0));

  assign field_bad = pu_bad || shape_bad || addr_bad || align_bad || stride_bad || scales_bad;

  // ==========================================================================
  // Products
  // ==========================================================================

  logic [MBits-1:0] rows_low;
  logic [     14:0] hidden_low;
  logic [     14:0] ffn_low;
  logic [     11:0] home_product;
  logic [     11:0] ffn_panels;
  logic [     11:0] hidden_panels;
  logic [     11:0] hidden_rows;
  logic [     11:0] ffn_rows;
  logic [     11:0] stage_row;

  // TOKENS, HIDDEN and FFN above their limits are illegal, so their high bits are dropped
  assign rows_low = MBits'(tokens - 16'd1);
  assign hidden_low = hidden[14:0];
  assign ffn_low = ffn[14:0];
  assign home_product = 12'((19'(experts) + 19'(pu_count_i) - 19'd1) * 19'(Recip[pu_count_i]) >>
      RecipShift);

  // panels of D columns, rows of 8, and 64-byte units of a staging row
  assign ffn_panels = 12'((16'(ffn_low) + 16'(Dim - 1)) >> DimShift);
  assign hidden_panels = 12'((16'(hidden_low) + 16'(Dim - 1)) >> DimShift);
  assign hidden_rows = 12'((16'(hidden_low) + 16'd7) >> 3);
  assign ffn_rows = 12'((16'(ffn_low) + 16'd7) >> 3);
  assign stage_row = 12'((16'(hidden_low) + 16'd15) >> 4);

  logic [MBits+31:0] g_product_q;
  logic [MBits+31:0] x_product_q;
  logic [MBits+31:0] y_product_q;
  logic [      26:0] stage_product_q;
  logic [      25:0] up_product_q;
  logic [      25:0] down_product_q;
  logic [       6:0] homes_q;
  logic              field_bad_q;

  always_ff @(posedge clk_i) begin
    if (products_i) begin
      g_product_q     <= (MBits + 32)'(rows_low) * (MBits + 32)'(g_stride);
      x_product_q     <= (MBits + 32)'(rows_low) * (MBits + 32)'(x_stride);
      y_product_q     <= (MBits + 32)'(rows_low) * (MBits + 32)'(y_stride);
      stage_product_q <= 27'(tokens[MBits-1:0]) * 27'(topk) * 27'(stage_row);
      up_product_q    <= 26'(ffn_panels) * 26'(hidden_rows);
      down_product_q  <= 26'(hidden_panels) * 26'(ffn_rows);
      homes_q         <= home_product[6:0];
      field_bad_q     <= field_bad;
    end
  end

  // ==========================================================================
  // Sums
  // ==========================================================================

  logic [ 7:0] slots;
  logic [39:0] gate_bytes;
  logic [39:0] down_bytes;
  logic [39:0] block_bytes;
  logic        range_far;

  assign slots = (replica && pu_count_i >= 5'd2) ? {homes_q, 1'b0} : {1'b0, homes_q};
  assign gate_bytes = round256(40'(up_product_q) << PanelShift);
  assign down_bytes = round256(40'(down_product_q) << PanelShift);
  assign block_bytes = (gate_bytes << 1) + down_bytes + (round256(
      40'(ffn_low) << 2
  ) << 1) + round256(
      40'(hidden_low) << 2
  );

  // one past the last byte of each range
  assign range_far =
      (40'(slot_i[7][31:0]) + 40'(g_product_q) + (40'(experts) << 2) > AddrLimit) ||
      (40'(slot_i[8][31:0]) + 40'(x_product_q) + 40'(hidden_low) > AddrLimit) ||
      (40'(slot_i[10][31:0]) + (40'(stage_product_q) << 6) > AddrLimit) ||
      (40'(slot_i[11][31:0]) + 40'(y_product_q) + (40'(hidden_low) << osize_shift) > AddrLimit) ||
      (40'(slot_i[12][31:0]) + (40'(rows_low) << 6) + (40'(topk) << 3) > AddrLimit);

  logic [39:0] span_q;
  logic [39:0] block_q;
  logic [39:0] block_end_q;
  logic        several_q;
  logic        range_far_q;
  logic        sum_bad_q;

  always_ff @(posedge clk_i) begin
    if (sums_i) begin
      span_q      <= 40'(slots - 8'd1) * 40'(e_stride);
      block_q     <= block_bytes;
      block_end_q <= 40'(slot_i[9][31:0]) + block_bytes;
      several_q   <= (slots > 8'd1);
      range_far_q <= range_far;
      sum_bad_q   <= field_bad_q;
    end
  end

  // ==========================================================================
  // Expert blocks
  // ==========================================================================

  assign bad_o = sum_bad_q || range_far_q || (several_q && 40'(e_stride) < block_q) ||
      (block_end_q + span_q > AddrLimit);

  logic unused_bits;
  assign unused_bits = ^{hdr.rsvd53, hdr[31:0]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_homes_exact :
  assert property (@(posedge clk_i)
      products_i && pu_count_i != '0 && experts != '0 |->
      12'(pu_count_i) * home_product >= 12'(experts) &&
      12'(pu_count_i) * (home_product - 12'd1) < 12'(experts));
`endif

endmodule
