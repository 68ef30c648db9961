// ============================================================================
// gn_cmd_attn.sv : ATTENTION body legality
// ============================================================================

module gn_cmd_attn
  import gn_pkg::*;
#(
    parameter gn_cfg_t Cfg = GnCfgFull,

    localparam int unsigned SlotWords = CmdSlotBytes / 8
) (
    input logic clk_i,

    input logic [SlotWords-1:0][63:0] slot_i,
    input logic                       products_i,
    input logic                       sums_i,

    output logic bad_o,
    output logic mqa_o
);

  localparam logic [MaxPu-1:0] ValidPus = MaxPu'((33'd1 << Cfg.num_pu) - 1);
  localparam logic [41:0] AddrLimit = 42'h1_0000_0000;
  localparam logic [7:0] MaxHeads = 8'd80;
  localparam logic [7:0] GqaHeads = 8'd8;
  localparam logic [15:0] HeadDim = 16'd128;
  localparam logic [31:0] MaxCtx = 32'd32768;
  localparam int unsigned CtxBits = 16;
  localparam int unsigned RowShift = 7;
  localparam int unsigned PanelShift = 12;
  localparam int unsigned PieceShift = 5;
  localparam int unsigned LengthShift = 2;

  // zero, infinite or NaN, of either sign
  function automatic logic scale_bad(input logic [30:0] magnitude);
    return (magnitude[30:23] == 8'hFF) || (magnitude == '0);
  endfunction

  // ==========================================================================
  // Fields
  // ==========================================================================

  gn_cmd_hdr_t        hdr;
  logic        [ 7:0] heads;
  logic               len_en;
  logic        [ 1:0] out_fmt;
  logic        [15:0] head_dim;
  logic        [31:0] ctx;
  logic        [31:0] scale;
  logic        [30:0] v_scale;
  logic        [31:0] out_scale;
  logic        [31:0] q_stride;
  logic        [63:0] q_addr;
  logic        [63:0] k_addr;
  logic        [63:0] v_addr;
  logic        [63:0] y_addr;
  logic        [63:0] len_addr;
  logic        [31:0] y_stride;
  logic        [31:0] v_panel;
  logic        [ 1:0] osize_shift;
  logic               mqa;

  assign hdr       = gn_cmd_hdr_t'(slot_i[SlotWordHdr]);
  assign heads     = slot_i[3][7:0];
  assign len_en    = slot_i[3][8];
  assign out_fmt   = slot_i[3][13:12];
  assign head_dim  = slot_i[3][31:16];
  assign ctx       = slot_i[3][63:32];
  assign scale     = slot_i[4][31:0];
  assign v_scale   = slot_i[4][62:32];
  assign out_scale = slot_i[5][31:0];
  assign q_stride  = slot_i[5][63:32];
  assign q_addr    = slot_i[6];
  assign k_addr    = slot_i[7];
  assign v_addr    = slot_i[8];
  assign y_addr    = slot_i[9];
  assign len_addr  = slot_i[10];
  assign y_stride  = slot_i[11][31:0];
  assign v_panel   = slot_i[11][63:32];
  assign mqa       = heads > GqaHeads;

  always_comb begin
    case (out_fmt)
      2'd0:    osize_shift = 2'd2;
      2'd1:    osize_shift = 2'd1;
      default: osize_shift = 2'd0;
    endcase
  end

  // ==========================================================================
  // Rules on single fields
  // ==========================================================================

  logic pu_bad;
  logic shape_bad;
  logic scales_bad;
  logic addr_bad;
  logic align_bad;
  logic stride_bad;
  logic panel_bad;
  logic field_bad;

  assign pu_bad = (hdr.pu_mask == '0) || ((hdr.pu_mask & ~ValidPus) != '0) ||
      (hdr.dataflow != DfAuto) || (hdr.policy != PolAuto);

  assign shape_bad = (heads == '0) || (heads > MaxHeads) || (head_dim != HeadDim) ||
      (ctx == '0) || (ctx > MaxCtx) || (slot_i[3][11:9] != '0) || (slot_i[3][15:14] != '0) ||
      (slot_i[12] != '0) || (slot_i[13] != '0) || (slot_i[14] != '0) || (slot_i[15] != '0);

  // SCALE must be positive, V_SCALE nonzero and finite of either sign
  assign scales_bad = scale[31] || scale_bad(
      scale[30:0]
  ) || scale_bad(
      v_scale
  ) || ((out_fmt >= 2'd2) ? scale_bad(
      out_scale[30:0]
  ) : (out_scale != '0)) || (!len_en && len_addr != '0);

  assign addr_bad = (q_addr[63:32] != '0) || (k_addr[63:32] != '0) || (v_addr[63:32] != '0) ||
      (y_addr[63:32] != '0) || (len_addr[63:32] != '0);

  assign align_bad = (q_addr[5:0] != '0) || (y_addr[5:0] != '0) || (len_addr[5:0] != '0) ||
      (q_stride[5:0] != '0) || (y_stride[5:0] != '0) || (k_addr[7:0] != '0) ||
      (v_addr[7:0] != '0);

  assign stride_bad = (heads > 8'd1) &&
      ((q_stride < 32'(HeadDim)) || (y_stride < (32'(HeadDim) << osize_shift)));

  assign panel_bad = mqa ? ((k_addr[PanelShift-1:0] != '0) || (v_panel[7:0] != '0)) :
      (v_panel != '0);

  assign field_bad = pu_bad || shape_bad || scales_bad || addr_bad || align_bad || stride_bad ||
      panel_bad;

  // ==========================================================================
  // Products
  // ==========================================================================

  // CTX above 32768 is illegal, so only its low bits enter the ends
  logic [CtxBits-1:0] ctx_low;
  logic [CtxBits-1:0] ctx_pair;
  logic [CtxBits-1:0] ctx_piece;
  logic [CtxBits-1:0] ctx_panels;

  assign ctx_low    = ctx[CtxBits-1:0];
  assign ctx_pair   = (ctx_low + 16'd1) & ~16'd1;
  assign ctx_piece  = (ctx_low + 16'd7) & ~16'd7;
  assign ctx_panels = (ctx_low + 16'd31) >> PieceShift;

  logic [39:0] q_product_q;
  logic [39:0] y_product_q;
  logic [33:0] panels_q;
  logic [33:0] kv_bytes_q;
  logic [33:0] k_bytes_q;
  logic [33:0] v_bytes_q;
  logic        mqa_q;
  logic        field_bad_q;

  always_ff @(posedge clk_i) begin
    if (products_i) begin
      q_product_q <= 40'(heads - 8'd1) * 40'(q_stride);
      y_product_q <= 40'(heads - 8'd1) * 40'(y_stride);
      panels_q    <= 34'(v_panel) + (34'(v_panel) << 1);
      kv_bytes_q  <= 34'(ctx_pair) << RowShift;
      k_bytes_q   <= 34'(ctx_panels) << PanelShift;
      v_bytes_q   <= 34'(ctx_piece) << PieceShift;
      mqa_q       <= mqa;
      field_bad_q <= field_bad || (mqa && 34'(v_panel) < (34'(ctx_piece) << PieceShift));
    end
  end

  // ==========================================================================
  // Sums: one past the last byte of each range
  // ==========================================================================

  logic [41:0] q_end;
  logic [41:0] y_end;
  logic [41:0] len_end;
  logic [41:0] k_end;
  logic [41:0] v_end;
  logic        range_bad_q;
  logic        sum_bad_q;
  logic        sum_mqa_q;

  assign q_end   = 42'(q_addr[31:0]) + 42'(q_product_q) + 42'(HeadDim);
  assign y_end   = 42'(y_addr[31:0]) + 42'(y_product_q) + (42'(HeadDim) << osize_shift);
  assign len_end = len_en ? 42'(len_addr[31:0]) + (42'(heads) << LengthShift) : '0;
  assign k_end   = 42'(k_addr[31:0]) + 42'(mqa_q ? k_bytes_q : kv_bytes_q);
  assign v_end   = 42'(v_addr[31:0]) + (mqa_q ? 42'(panels_q) + 42'(v_bytes_q) : 42'(kv_bytes_q));

  always_ff @(posedge clk_i) begin
    if (sums_i) begin
      range_bad_q <= (q_end > AddrLimit) || (y_end > AddrLimit) ||
          (len_end > AddrLimit) || (k_end > AddrLimit) || (v_end > AddrLimit);
      sum_bad_q <= field_bad_q;
      sum_mqa_q <= mqa_q;
    end
  end

  assign bad_o = sum_bad_q || range_bad_q;
  assign mqa_o = sum_mqa_q;

  logic unused_bits;
  assign unused_bits = ^{hdr.rsvd53, hdr[31:0]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_sums_after_products :
  assert property (@(posedge clk_i) sums_i |-> $past(products_i));
`endif

endmodule
