// ============================================================================
// gn_pu_vec_attn_out.sv : attention normalization and output conversion
// ============================================================================

module gn_pu_vec_attn_out
  import gn_pkg::*;
  import gn_vec_pkg::*;
  import gn_pu_vec_attn_pkg::*;
#(
    parameter type tag_t = logic
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  gn_ofmt_e                      ofmt_i,
    input  gn_fp32_t                      v_scale_i,
    input  gn_fp32_t                      out_scale_i,
    input  logic                          start_i,
    input  logic          [AttnHeads-1:0] empty_i,
    input  gn_fp32_t      [AttnHeads-1:0] l_i,
    output logic                          ready_o,
    input  logic                          valid_i,
    input  gn_attn_head_t                 head_i,
    input  tag_t                          tag_i,
    input  gn_fp32_t      [AttnLanes-1:0] out_i,
    output logic                          valid_o,
    output tag_t                          tag_o,
    output gn_fp32_t      [AttnLanes-1:0] code_o
);

  // ==========================================================================
  // Weights w = RECIP(l) x V_SCALE, one head per cycle
  // ==========================================================================

  logic                          issue_q;
  gn_fp32_t                      v_scale_q;
  gn_fp32_t                      oscale_q;
  gn_ofmt_e                      ofmt_q;
  gn_attn_head_t                 issue_head_q;
  logic          [AttnHeads-1:0] empty_q;
  gn_fp32_t      [AttnHeads-1:0] l_q;
  logic                          recip_valid;
  gn_fp32_t                      recip;
  logic                          w_valid;
  gn_fp32_t                      w;
  logic                          head_valid;
  gn_attn_head_t                 w_head;
  logic                          ready_q;
  gn_fp32_t      [AttnHeads-1:0] w_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q      <= 1'b0;
      issue_head_q <= '0;
      empty_q      <= '0;
      l_q          <= '0;
      v_scale_q    <= '0;
      oscale_q     <= '0;
      ofmt_q       <= OfmtFp32;
    end else if (start_i) begin
      v_scale_q    <= v_scale_i;
      oscale_q     <= (ofmt_i == OfmtFp8 || ofmt_i == OfmtInt8) ? out_scale_i : Fp32One;
      ofmt_q       <= ofmt_i;
      issue_q      <= 1'b1;
      issue_head_q <= '0;
      empty_q      <= empty_i;
      l_q          <= l_i;
    end else if (issue_q) begin
      issue_head_q <= issue_head_q + 1'b1;
      if (issue_head_q == gn_attn_head_t'(AttnHeads - 1)) begin
        issue_q <= 1'b0;
      end
    end
  end

  gn_wide_t unused_wide;

  gn_vec_sfu u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(issue_q),
      .op_i   (SfuRecip),
      .a_i    (l_q[issue_head_q]),
      .b_i    ('0),
      .valid_o(recip_valid),
      .y_o    (recip),
      .wide_o (unused_wide)
  );

  gn_vec_side_t unused_side;

  gn_vec_fmul u_v_scale (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .en_i        (1'b1),
      .valid_i     (recip_valid),
      .a_i         (recip),
      .b_i         (v_scale_q),
      .exp_offset_i('0),
      .side_i      (SideExact),
      .sat_i       (1'b0),
      .valid_o     (w_valid),
      .product_o   (w),
      .side_o      (unused_side)
  );

  gn_vec_delay #(
      .data_t(gn_attn_head_t),
      .Depth (SfuLatency + FmulStages)
  ) u_w_head (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(issue_q),
      .data_i (issue_head_q),
      .valid_o(head_valid),
      .data_o (w_head)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      w_q     <= '0;
    end else if (start_i) begin
      ready_q <= 1'b0;
    end else if (w_valid) begin
      w_q[w_head] <= w;
      if (w_head == gn_attn_head_t'(AttnHeads - 1)) begin
        ready_q <= 1'b1;
      end
    end
  end

  assign ready_o = ready_q;

  // ==========================================================================
  // Lanes: O (x) w, then OUT_SCALE and the output converter
  // ==========================================================================

  typedef struct packed {
    tag_t          tag;
    gn_attn_head_t head;
  } side_t;

  logic          xscale_valid;
  gn_attn_head_t xscale_head;
  logic          side_valid;
  side_t         side;


  gn_vec_delay #(
      .data_t(gn_attn_head_t),
      .Depth (XscaleStage)
  ) u_xscale_head (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .data_i (head_i),
      .valid_o(xscale_valid),
      .data_o (xscale_head)
  );

  gn_vec_delay #(
      .data_t(side_t),
      .Depth (LaneStages)
  ) u_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .data_i ('{tag: tag_i, head: head_i}),
      .valid_o(side_valid),
      .data_o (side)
  );

  logic     [AttnLanes-1:0] lane_valid;
  gn_fp32_t [AttnLanes-1:0] lane_code;

  for (genvar l = 0; l < AttnLanes; l++) begin : g_lane
    gn_vec_lane #(
        .LsbExpBits(AttnLsbExpBits)
    ) u_lane (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .en_i      (1'b1),
        .valid_i   (valid_i),
        .acc_i     (LaneBits'(out_i[l])),
        .lsb_exp_i ('0),
        .wscale_i  (Fp32One),
        .resid_i   ('0),
        .residual_i(1'b0),
        .direct_i  (1'b1),
        .xscale_i  (w_q[xscale_head]),
        .oscale_i  (oscale_q),
        .ofmt_i    (ofmt_q),
        .dexp_i    ('0),
        .side_i    (SideExact),
        .wide_i    (1'b0),
        .valid_o   (lane_valid[l]),
        .code_o    (lane_code[l])
    );
  end

  // a head without a valid token is +0 in every format
  assign valid_o = side_valid;
  assign tag_o   = side.tag;

  always_comb begin
    if (empty_q[side.head]) begin
      code_o = '0;
    end else begin
      code_o = lane_code;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  lanes_when_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ready_q && !start_i);

  lanes_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_valid == {AttnLanes{side_valid}});

  head_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid == head_valid);

  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !issue_q);

  w_used_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xscale_valid |-> ready_q);
`endif

endmodule
