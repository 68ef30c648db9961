// ============================================================================
// gn_cmd_policy.sv : GEMM placement policy and its legality
// ============================================================================

module gn_cmd_policy
  import gn_pkg::*;
#(
    parameter gn_cfg_t Cfg = GnCfgFull
) (
    input logic clk_i,

    input logic       [MaxPu-1:0] pu_mask_i,
    input logic       [      4:0] pu_count_i,
    input gn_policy_e             policy_i,
    input logic       [     15:0] m_i,
    input logic       [     15:0] k_i,
    input logic       [     31:0] n_i,
    input logic       [     31:0] x_stride_i,
    input logic       [      7:0] root_i,
    input logic                   products_i,
    input logic                   compares_i,

    input logic gather_i,
    input logic n_multiple_i,

    output gn_policy_e policy_o,
    output logic       bad_o
);

  localparam int unsigned NumPu = Cfg.num_pu;
  localparam int unsigned Width = Cfg.mesh_width;
  localparam int unsigned Rows = Cfg.num_pu / Cfg.mesh_width;
  localparam int unsigned Dim = Cfg.array_dim;
  localparam int unsigned MBits = $clog2(Dim + 1);
  localparam int unsigned LongBits = MBits + 3;
  localparam logic [MaxPu-1:0] ValidPus = MaxPu'((33'd1 << Cfg.num_pu) - 1);
  localparam logic [10:0] ActivationWords = 11'd1024;

  // ==========================================================================
  // Grid of the mask
  // ==========================================================================

  logic [ Rows-1:0] row_bits;
  logic [Width-1:0] col_bits;
  logic [NumPu-1:0] spanned;
  logic [      2:0] rows_used;
  logic [      2:0] cols_used;
  logic             grid;
  logic             root_in;

  always_comb begin
    row_bits = '0;
    col_bits = '0;
    for (int unsigned pu = 0; pu < NumPu; pu++) begin
      row_bits[pu/Width] |= pu_mask_i[pu];
      col_bits[pu%Width] |= pu_mask_i[pu];
    end
    for (int unsigned pu = 0; pu < NumPu; pu++) begin
      spanned[pu] = row_bits[pu/Width] && col_bits[pu%Width];
    end
    rows_used = '0;
    cols_used = '0;
    for (int unsigned row = 0; row < Rows; row++) rows_used += 3'(row_bits[row]);
    for (int unsigned col = 0; col < Width; col++) cols_used += 3'(col_bits[col]);
  end

  assign grid    = (pu_mask_i[NumPu-1:0] != '0) && (spanned == pu_mask_i[NumPu-1:0]);
  assign root_in = (32'(root_i) < NumPu) && pu_mask_i[root_i[3:0]];

  // ==========================================================================
  // Products
  // ==========================================================================

  logic [   MBits-1:0] m_low;
  logic [        10:0] k_words;
  logic [LongBits-1:0] per_member;
  logic [        15:0] stride_low;

  logic [  MBits+10:0] fit_product_q;
  logic [LongBits+4:0] long_product_q;
  logic [        20:0] stride_all_q;
  logic [        20:0] stride_rows_q;
  logic [        20:0] stride_cols_q;
  logic                grid_q;
  logic                root_in_q;
  logic [         2:0] rows_q;
  logic [         2:0] cols_q;

  // M and K above their limits are illegal, so their high bits are dropped
  assign m_low = m_i[MBits-1:0];
  assign k_words = 11'(k_i[15:6]) + 11'(k_i[5:0] != '0);
  assign per_member = (LongBits'(m_low) << 3) > LongBits'(Dim) ? LongBits'(m_low) << 3 :
      LongBits'(Dim);

  // a stride of 64 KB or more is never short of a K part
  assign stride_low = (x_stride_i[31:16] != '0) ? 16'hFFFF : x_stride_i[15:0];

  always_ff @(posedge clk_i) begin
    if (products_i) begin
      fit_product_q  <= (MBits + 11)'(m_low) * (MBits + 11)'(k_words);
      long_product_q <= (LongBits + 5)'(pu_count_i) * (LongBits + 5)'(per_member);
      stride_all_q   <= 21'(stride_low) * 21'(pu_count_i);
      stride_rows_q  <= 21'(stride_low) * 21'(rows_used);
      stride_cols_q  <= 21'(stride_low) * 21'(cols_used);
      grid_q         <= grid;
      root_in_q      <= root_in;
      rows_q         <= rows_used;
      cols_q         <= cols_used;
    end
  end

  // ==========================================================================
  // Compares
  // ==========================================================================

  logic       n_ge_cols;
  logic       n_ge_rows;
  logic       k_ge_cols;
  logic       k_ge_rows;
  logic       wide;
  logic       os_st_fit;
  logic       is_st_fit;
  gn_policy_e auto_policy;
  logic       rule_bad;

  assign n_ge_cols = n_i >= 32'(cols_q);
  assign n_ge_rows = n_i >= 32'(rows_q);
  assign k_ge_cols = k_i >= 16'(cols_q);
  assign k_ge_rows = k_i >= 16'(rows_q);
  assign wide      = (n_i >= 32'(k_i)) == (cols_q >= rows_q);
  assign os_st_fit = grid_q && n_ge_cols && k_ge_rows;
  assign is_st_fit = grid_q && k_ge_cols && n_ge_rows;

  // Rows 4 to 7 of the selection table, rows 1 to 3 follow in the last stage
  always_comb begin
    if (root_in_q && 32'(k_i) >= 32'(long_product_q)) auto_policy = PolIsS;
    else if (os_st_fit && wide) auto_policy = PolOsSt;
    else if (is_st_fit && !wide) auto_policy = PolIsSt;
    else if (root_in_q && k_i >= 16'(pu_count_i)) auto_policy = PolIsS;
    else auto_policy = PolAuto;
  end

  // rules of the given policy and of ROOT
  always_comb begin
    rule_bad = (32'(root_i) >= NumPu);
    case (policy_i)
      PolSingle: rule_bad |= (pu_count_i != 5'd1) || (root_i != '0);
      PolOsS:    rule_bad |= (root_i != '0);
      PolIsS:    rule_bad |= (pu_count_i < 5'd2) || !root_in_q || (k_i < 16'(pu_count_i));
      PolOsSt:   rule_bad |= (pu_count_i < 5'd2) || !os_st_fit || (root_i != '0);
      PolIsSt:   rule_bad |= (pu_count_i < 5'd2) || !is_st_fit || (root_i != '0);
      PolAuto:   ;
      default:   ;
    endcase
  end

  gn_policy_e auto_q;
  logic       rule_bad_q;
  logic       fit_q;
  logic       short_all_q;
  logic       short_rows_q;
  logic       short_cols_q;

  always_ff @(posedge clk_i) begin
    if (compares_i) begin
      auto_q       <= auto_policy;
      rule_bad_q   <= rule_bad;
      fit_q        <= fit_product_q <= (MBits + 11)'(ActivationWords);
      short_all_q  <= (m_i > 16'd1) && stride_all_q < 21'(k_i);
      short_rows_q <= (m_i > 16'd1) && stride_rows_q < 21'(k_i);
      short_cols_q <= (m_i > 16'd1) && stride_cols_q < 21'(k_i);
    end
  end

  // ==========================================================================
  // Selection
  // ==========================================================================

  always_comb begin
    if (policy_i != PolAuto) policy_o = policy_i;
    else if (pu_count_i == 5'd1) policy_o = PolSingle;
    else if (gather_i || (n_multiple_i && fit_q)) policy_o = PolOsS;
    else policy_o = auto_q;
  end

  assign bad_o = rule_bad_q || (policy_o == PolAuto) ||
      (policy_o == PolOsS && !n_multiple_i) ||
      (policy_o == PolIsS && short_all_q) ||
      (policy_o == PolOsSt && short_rows_q) ||
      (policy_o == PolIsSt && short_cols_q);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_grid_counts :
  assert property (@(posedge clk_i)
      products_i && grid && (pu_mask_i & ~ValidPus) == '0 |->
      5'(rows_used) * 5'(cols_used) == pu_count_i);

  // the orientation of rows 5 and 6 fits whenever either mesh policy fits
  a_orientation_fits :
  assert property (@(posedge clk_i)
      compares_i && (os_st_fit || is_st_fit) |-> (wide ? os_st_fit : is_st_fit));

  a_auto_partitioned :
  assert property (@(posedge clk_i) compares_i |=> auto_q != PolSingle && auto_q != PolOsS);
`endif

endmodule
