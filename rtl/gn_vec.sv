// ============================================================================
// gn_vec.sv : vector core lanes with the GEMM epilogue
// ============================================================================

module gn_vec
  import gn_pkg::*;
  import gn_vec_pkg::*;
#(
    parameter gn_pkg::gn_cfg_t Cfg = gn_pkg::GnCfgFull,
    localparam int unsigned Lanes = Cfg.vec_lanes,
    localparam int unsigned TagBits = 64
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // vectors in
    input  logic                                            in_valid_i,
    output logic                                            in_ready_o,
    input  logic         [         Lanes-1:0][LaneBits-1:0] in_acc_i,
    input  logic         [         Lanes-1:0]               in_mask_i,
    input  logic         [         Lanes-1:0][Fp32Bits-1:0] in_wscale_i,
    input  logic         [         Lanes-1:0][Fp32Bits-1:0] in_resid_i,
    input  gn_vec_dexp_t [         Lanes-1:0]               in_dexp_i,
    input  gn_vec_side_t [         Lanes-1:0]               in_side_i,
    input  logic                                            in_wide_i,
    input  logic         [       TagBits-1:0]               in_tag_i,
    // work item configuration
    input  gn_dtype_e                                       cfg_dtype_i,
    input  gn_ofmt_e                                        cfg_ofmt_i,
    input  logic                                            cfg_residual_i,
    input  logic                                            cfg_direct_i,
    input  logic         [      Fp32Bits-1:0]               cfg_xscale_i,
    input  logic         [      Fp32Bits-1:0]               cfg_oscale_i,
    // results out
    output logic                                            out_valid_o,
    input  logic                                            out_ready_i,
    output logic         [         Lanes-1:0][Fp32Bits-1:0] out_data_o,
    output logic         [Lanes*Fp32Bits-1:0]               out_bytes_o,
    output logic         [         Lanes-1:0]               out_mask_o,
    output logic         [       TagBits-1:0]               out_tag_o
);

  localparam int unsigned LsbExpBits = 8;
  localparam int Fp8LsbExp = -18;
  localparam int unsigned OutDepth = 2;
  localparam int unsigned CountBits = $clog2(OutDepth + 1);

  // ==========================================================================
  // Pipeline advance
  // ==========================================================================

  // The whole pipeline moves together and stalls only when the output buffer
  // is full. The buffer count is a flop, so out_ready_i never reaches
  // in_ready_o or the stage enables in the same cycle.
  logic [CountBits-1:0] out_count_q;
  logic                 advance;
  logic                 active_q;

  assign advance    = out_count_q != CountBits'(OutDepth);
  assign in_ready_o = advance && active_q;

  // Inputs are refused during reset and in the first cycle after release.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Input register
  // ==========================================================================

  typedef struct packed {
    logic [Lanes-1:0]   mask;
    logic [TagBits-1:0] tag;
    gn_ofmt_e           ofmt;
  } meta_t;

  logic                                   in_valid_q;
  logic         [Lanes-1:0][LaneBits-1:0] in_acc_q;
  logic         [Lanes-1:0][Fp32Bits-1:0] in_wscale_q;
  logic         [Lanes-1:0][Fp32Bits-1:0] in_resid_q;
  gn_vec_dexp_t [Lanes-1:0]               in_dexp_q;
  gn_vec_side_t [Lanes-1:0]               in_side_q;
  logic                                   in_wide_q;
  meta_t                                  in_meta_q;
  gn_dtype_e                              in_dtype_q;
  logic                                   in_residual_q;
  logic                                   in_direct_q;
  gn_fp32_t                               in_xscale_q;
  gn_fp32_t                               in_oscale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else if (advance) begin
      in_valid_q <= in_valid_i && in_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) begin
      in_acc_q      <= in_acc_i;
      in_wscale_q   <= in_wscale_i;
      in_resid_q    <= in_resid_i;
      in_dexp_q     <= in_dexp_i;
      in_side_q     <= in_side_i;
      in_wide_q     <= in_wide_i;
      in_meta_q     <= '{mask: in_mask_i, tag: in_tag_i, ofmt: cfg_ofmt_i};
      in_dtype_q    <= cfg_dtype_i;
      in_residual_q <= cfg_residual_i;
      in_direct_q   <= cfg_direct_i;
      in_xscale_q   <= cfg_xscale_i;
      in_oscale_q   <= cfg_oscale_i;
    end
  end

  // ==========================================================================
  // Shared control delay
  // ==========================================================================

  // FP32 and BF16 results pass the output scale multiplier at 1.0, which is
  // exact, so every format sees the same latency.
  logic     [LaneStages-1:0] valid_q;
  meta_t                     meta_q     [ LaneStages];
  gn_fp32_t                  xscale_q   [XscaleStage];
  gn_fp32_t                  oscale_q   [OscaleStage];
  gn_fp32_t                  oscale_eff;

  assign oscale_eff = (in_meta_q.ofmt == OfmtFp8 || in_meta_q.ofmt == OfmtInt8) ?
      in_oscale_q : Fp32One;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[LaneStages-2:0], in_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      meta_q[0]   <= in_meta_q;
      xscale_q[0] <= in_xscale_q;
      oscale_q[0] <= oscale_eff;
      for (int unsigned stage = 1; stage < LaneStages; stage++) begin
        meta_q[stage] <= meta_q[stage-1];
      end
      for (int unsigned stage = 1; stage < XscaleStage; stage++) begin
        xscale_q[stage] <= xscale_q[stage-1];
      end
      for (int unsigned stage = 1; stage < OscaleStage; stage++) begin
        oscale_q[stage] <= oscale_q[stage-1];
      end
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================

  logic signed [LsbExpBits-1:0]               lsb_exp;
  logic        [     Lanes-1:0]               lane_valid;
  logic        [     Lanes-1:0][Fp32Bits-1:0] lane_code;

  assign lsb_exp = (in_dtype_q == DtFp8E4m3) ? LsbExpBits'(Fp8LsbExp) : '0;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    gn_vec_lane #(
        .LsbExpBits(LsbExpBits)
    ) u_lane (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .en_i      (advance),
        .valid_i   (in_valid_q),
        .acc_i     (in_acc_q[lane]),
        .lsb_exp_i (lsb_exp),
        .wscale_i  (in_wscale_q[lane]),
        .resid_i   (in_resid_q[lane]),
        .residual_i(in_residual_q),
        .direct_i  (in_direct_q),
        .xscale_i  (xscale_q[XscaleStage-1]),
        .oscale_i  (oscale_q[OscaleStage-1]),
        .ofmt_i    (meta_q[CvtStage-1].ofmt),
        .dexp_i    (in_dexp_q[lane]),
        .side_i    (in_side_q[lane]),
        .wide_i    (in_wide_q),
        .valid_o   (lane_valid[lane]),
        .code_o    (lane_code[lane])
    );
  end

  // ==========================================================================
  // Output buffer
  // ==========================================================================

  typedef struct packed {
    meta_t                          meta;
    logic [Lanes-1:0][Fp32Bits-1:0] data;
  } out_entry_t;

  logic       push;
  logic       pop;
  logic       out_wr_ptr_q;
  logic       out_rd_ptr_q;
  out_entry_t out_entry_q  [OutDepth];
  out_entry_t out_head;

  assign push = advance && valid_q[LaneStages-1];
  assign pop  = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q  <= '0;
      out_wr_ptr_q <= 1'b0;
      out_rd_ptr_q <= 1'b0;
    end else begin
      out_count_q  <= out_count_q + CountBits'(push) - CountBits'(pop);
      out_wr_ptr_q <= out_wr_ptr_q ^ push;
      out_rd_ptr_q <= out_rd_ptr_q ^ pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      out_entry_q[out_wr_ptr_q] <= '{meta: meta_q[LaneStages-1], data: lane_code};
    end
  end

  assign out_head    = out_entry_q[out_rd_ptr_q];
  assign out_valid_o = out_count_q != '0;
  assign out_data_o  = out_head.data;
  assign out_mask_o  = out_head.meta.mask;
  assign out_tag_o   = out_head.meta.tag;

  // ==========================================================================
  // Dense byte packing
  // ==========================================================================

  always_comb begin
    out_bytes_o = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      unique case (out_head.meta.ofmt)
        OfmtBf16: out_bytes_o[16*lane+:16] = out_head.data[lane][15:0];
        OfmtFp8, OfmtInt8: out_bytes_o[8*lane+:8] = out_head.data[lane][7:0];
        OfmtFp32: out_bytes_o[32*lane+:32] = out_head.data[lane];
      endcase
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic narrow_clean;

  always_comb begin
    narrow_clean = 1'b1;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      unique case (meta_q[LaneStages-1].ofmt)
        OfmtBf16: if (lane_code[lane][31:16] != '0) narrow_clean = 1'b0;
        OfmtFp8, OfmtInt8: if (lane_code[lane][31:8] != '0) narrow_clean = 1'b0;
        OfmtFp32: ;
      endcase
    end
  end

  logic out_stall;

  assign out_stall = out_valid_o && !out_ready_i;

  out_valid_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stall |=> out_valid_o);

  out_data_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stall |=> $stable(out_data_o));

  out_bytes_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stall |=> $stable(out_bytes_o));

  out_tag_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stall |=> $stable(out_tag_o));

  out_mask_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stall |=> $stable(out_mask_o));

  out_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> out_count_q < CountBits'(OutDepth));

  lanes_in_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_valid == {Lanes{valid_q[LaneStages-1]}});

  narrow_codes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> narrow_clean);
`endif

endmodule
