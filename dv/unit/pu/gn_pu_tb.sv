// ============================================================================
// gn_pu_tb.sv : flat-port wrapper of one test-sized PU
// ============================================================================

module gn_pu_tb
  import gn_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         clear_i,
    input  logic         work_valid_i,
    output logic         work_ready_o,
    input  logic [  3:0] work_cmd_id_i,
    input  logic [ 31:0] work_seq_i,
    input  logic [  7:0] work_opcode_i,
    input  logic [  1:0] work_dataflow_i,
    input  logic [  1:0] work_dtype_i,
    input  logic [  1:0] work_out_fmt_i,
    input  logic         work_residual_en_i,
    input  logic         work_residual_bf16_i,
    input  logic [ 15:0] work_m_i,
    input  logic [ 15:0] work_k_i,
    input  logic [ 31:0] work_n_i,
    input  logic [ 31:0] work_x_scale_i,
    input  logic [ 31:0] work_out_scale_i,
    input  logic [ 31:0] work_x_addr_i,
    input  logic [ 31:0] work_w_addr_i,
    input  logic [ 31:0] work_ws_addr_i,
    input  logic [ 31:0] work_r_addr_i,
    input  logic [ 31:0] work_y_addr_i,
    input  logic [ 31:0] work_x_stride_i,
    input  logic [ 31:0] work_y_stride_i,
    input  logic [ 31:0] work_r_stride_i,
    input  logic [ 44:0] work_coll_link_i,
    input  logic         work_coll_member_i,
    input  logic         work_coll_root_i,
    input  logic [ 15:0] work_coll_rows_i,
    input  logic [ 15:0] work_coll_width_i,
    input  logic [  3:0] work_coll_steps_i,
    input  logic [  1:0] work_coll_dtype_i,
    input  logic [  2:0] work_coll_out_fmt_i,
    input  logic [ 31:0] work_coll_scale_i,
    input  logic [ 31:0] work_coll_out_scale_i,
    input  logic [ 31:0] work_coll_src_addr_i,
    input  logic [ 31:0] work_coll_dst_addr_i,
    input  logic [ 31:0] work_coll_src_stride_i,
    input  logic [ 31:0] work_coll_dst_stride_i,
    input  logic [ 31:0] work_coll_dst_step_i,
    input  logic [488:0] work_vec_i,
    input  logic         cancel_i,
    input  logic [ 31:0] cancel_seq_i,
    input  logic         critical_next_i,
    input  logic         throttle_next_i,
    input  logic         closed_next_i,
    output logic         evt_valid_o,
    output logic [  3:0] evt_cmd_id_o,
    output logic         evt_error_o,
    output logic [  7:0] evt_err_code_o,
    output logic         evt_unsupported_o,
    output logic         evt_cancelled_o,
    output logic [ 31:0] evt_err_addr_o,
    output logic         idle_o,
    output logic         perf_step_o,
    output logic [  1:0] ar_valid_o,
    input  logic [  1:0] ar_ready_i,
    output logic [ 11:0] ar_id_o,
    output logic [127:0] ar_addr_o,
    output logic [ 15:0] ar_len_o,
    output logic [  5:0] ar_size_o,
    output logic [  3:0] ar_burst_o,
    input  logic [  1:0] r_valid_i,
    output logic [  1:0] r_ready_o,
    input  logic [ 11:0] r_id_i,
    input  logic [511:0] r0_data_i,
    input  logic [511:0] r1_data_i,
    input  logic [  3:0] r_resp_i,
    input  logic [  1:0] r_last_i,
    output logic         aw_valid_o,
    input  logic         aw_ready_i,
    output logic [  5:0] aw_id_o,
    output logic [ 63:0] aw_addr_o,
    output logic [  7:0] aw_len_o,
    output logic [  2:0] aw_size_o,
    output logic [  1:0] aw_burst_o,
    output logic         w_valid_o,
    input  logic         w_ready_i,
    output logic [511:0] w_data_o,
    output logic [ 63:0] w_strb_o,
    output logic         w_last_o,
    input  logic         b_valid_i,
    output logic         b_ready_o,
    input  logic [  5:0] b_id_i,
    input  logic [  1:0] b_resp_i,
    input  logic [  7:0] acc_stall_i,
    input  logic         therm_critical_i,
    output logic [  7:0] acc_wr_valid_o,
    output logic [ 15:0] hold_errors_o,
    output logic [  1:0] link_src_valid_o,
    input  logic [  1:0] link_src_ready_i,
    output logic [511:0] link_src0_data_o,
    output logic [511:0] link_src1_data_o,
    output logic [ 15:0] link_src_mask_o,
    output logic [  1:0] link_src_last_o,
    output logic [  1:0] link_src_poison_o,
    input  logic [  1:0] link_sink_valid_i,
    output logic [  1:0] link_sink_ready_o,
    input  logic [511:0] link_sink0_data_i,
    input  logic [511:0] link_sink1_data_i,
    input  logic [ 15:0] link_sink_mask_i,
    input  logic [  1:0] link_sink_last_i,
    input  logic [  1:0] link_sink_poison_i,
    input  logic [  2:0] link_ended_count_i,
    output logic         coll_active_o,
    output logic         coll_standin_o,
    output logic         coll_rd_valid_o,
    input  logic         coll_rd_ready_i,
    output logic [ 31:0] coll_rd_base_o,
    output logic [ 15:0] coll_rd_rows_o,
    output logic [ 18:0] coll_rd_row_bytes_o,
    output logic [ 31:0] coll_rd_stride_o,
    output logic         coll_rd_split_o,
    input  logic [  1:0] coll_flit_valid_i,
    output logic [  1:0] coll_flit_ready_o,
    input  logic [511:0] coll_flit0_data_i,
    input  logic [511:0] coll_flit1_data_i,
    input  logic [ 15:0] coll_flit_mask_i,
    input  logic [  1:0] coll_flit_last_i,
    output logic         dma_abort_o,
    output logic         desc_stall_o,
    output logic         stat_stall_o,
    output logic [  5:0] act_groups_o,
    output logic         act_dropping_o,
    output logic         act_exp_held_o,
    output logic         act_recip_o
);

  gn_work_t             work;
  gn_pu_evt_t           evt;
  gn_pu_perf_t          perf;
  gn_hbm_rd_req_t [1:0] rd_req;
  gn_hbm_rd_rsp_t [1:0] rd_rsp;
  gn_hbm_wr_req_t       wr_req;
  gn_hbm_wr_rsp_t       wr_rsp;
  gn_link_flit_t  [1:0] src_flit;
  gn_link_flit_t  [1:0] sink_flit;

  assign work = '{
          cmd_id: work_cmd_id_i,
          seq: work_seq_i,
          opcode: gn_opcode_e'(work_opcode_i),
          dataflow: gn_dataflow_e'(work_dataflow_i),
          gemm: '{
              dtype: gn_dtype_e'(work_dtype_i),
              out_fmt: gn_ofmt_e'(work_out_fmt_i),
              residual_en: work_residual_en_i,
              residual_bf16: work_residual_bf16_i,
              gather: 1'b0,
              m: work_m_i,
              k: work_k_i,
              n: work_n_i,
              x_scale: work_x_scale_i,
              out_scale: work_out_scale_i,
              x_addr: work_x_addr_i,
              w_addr: work_w_addr_i,
              ws_addr: work_ws_addr_i,
              r_addr: work_r_addr_i,
              y_addr: work_y_addr_i,
              x_stride: work_x_stride_i,
              y_stride: work_y_stride_i,
              r_stride: work_r_stride_i
          },
          coll: '{
              link: work_coll_link_i,
              member: work_coll_member_i,
              root: work_coll_root_i,
              rows: work_coll_rows_i,
              width: work_coll_width_i,
              steps: work_coll_steps_i,
              dtype: gn_dtype_e'(work_coll_dtype_i),
              out_fmt: work_coll_out_fmt_i,
              scale: work_coll_scale_i,
              out_scale: work_coll_out_scale_i,
              src_addr: work_coll_src_addr_i,
              dst_addr: work_coll_dst_addr_i,
              src_stride: work_coll_src_stride_i,
              dst_stride: work_coll_dst_stride_i,
              dst_step: work_coll_dst_step_i
          },
          vec: work_vec_i
      };

  // thermal flags and duty gate, registered as the governor's flags and gate are
  logic critical_q;
  logic throttle_q;
  logic closed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      critical_q <= 1'b0;
      throttle_q <= 1'b0;
      closed_q   <= 1'b0;
    end else begin
      critical_q <= critical_next_i;
      throttle_q <= throttle_next_i;
      closed_q   <= closed_next_i;
    end
  end

`ifdef GN_PU_TB_LAYOUT
  localparam gn_cfg_t Cfg = GnCfgLayout;
`else
  localparam gn_cfg_t Cfg = GnCfgDual;
`endif

  // the C++ side packs the VECTOR body for exactly this width
  initial begin
    if ($bits(gn_vec_t) != 489) $fatal(1, "gn_vec_t is %0d bits, the testbench packs 489", $bits(gn_vec_t));
  end

  gn_pu #(
      .Cfg(Cfg)
  ) u_pu (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .work_valid_i(work_valid_i),
      .work_ready_o(work_ready_o),
      .work_i      (work),
      .cancel_i    (cancel_i),
      .cancel_seq_i(cancel_seq_i),
      .evt_valid_o (evt_valid_o),
      .evt_o       (evt),
      .idle_o      (idle_o),
      .hbm_rd_req_o(rd_req),
      .hbm_rd_rsp_i(rd_rsp),
      .hbm_wr_req_o(wr_req),
      .hbm_wr_rsp_i(wr_rsp),
      .perf_o      (perf),

      .therm_open_i         (!critical_q && !closed_q),
      .therm_open_next_i    (!critical_next_i && !closed_next_i),
      .therm_throttle_next_i(throttle_next_i),
      .therm_critical_i     (therm_critical_i || critical_q),
      .therm_throttle_i     (throttle_q),

      .link_src_valid_o  (link_src_valid_o),
      .link_src_ready_i  (link_src_ready_i),
      .link_src_flit_o   (src_flit),
      .link_sink_valid_i (link_sink_valid_i),
      .link_sink_ready_o (link_sink_ready_o),
      .link_sink_flit_i  (sink_flit),
      .link_ended_count_i(link_ended_count_i),
      .coll_active_o     (coll_active_o)
  );

  // ==========================================================================
  // Router local ports
  // ==========================================================================

  assign link_src0_data_o  = src_flit[0].data;
  assign link_src1_data_o  = src_flit[1].data;
  assign link_src_mask_o   = {src_flit[1].lane_mask, src_flit[0].lane_mask};
  assign link_src_last_o   = {src_flit[1].last, src_flit[0].last};
  assign link_src_poison_o = {src_flit[1].poison, src_flit[0].poison};

  always_comb begin
    sink_flit = '0;
    sink_flit[0].data = link_sink0_data_i;
    sink_flit[1].data = link_sink1_data_i;
    for (int s = 0; s < 2; s++) begin
      sink_flit[s].lane_mask = link_sink_mask_i[8*s+:8];
      sink_flit[s].last      = link_sink_last_i[s];
      sink_flit[s].poison    = link_sink_poison_i[s];
    end
  end

  // ==========================================================================
  // Collective block reads
  // ==========================================================================

  assign coll_rd_valid_o     = u_pu.coll_rd_valid;
  assign coll_rd_base_o      = u_pu.coll_rd.base;
  assign coll_rd_rows_o      = u_pu.coll_rd.rows;
  assign coll_rd_row_bytes_o = u_pu.coll_rd.row_bytes;
  assign coll_rd_stride_o    = u_pu.coll_rd.stride;
  assign coll_rd_split_o     = u_pu.coll_rd.split;
  assign coll_flit_ready_o   = u_pu.coll_flit_ready;
  assign dma_abort_o         = u_pu.abort;

  // requests that wait, for cases that stop an item while one is held
  assign desc_stall_o = u_pu.desc_valid && !u_pu.desc_ready;
  assign stat_stall_o = u_pu.stat_valid && !u_pu.stat_ready;

  // sigmoid chain of the activation unit, for cases that stop an item in it
  assign act_groups_o   = 6'(u_pu.u_pu_vec.u_pass.u_act.chain_count_q);
  assign act_dropping_o = u_pu.u_pu_vec.u_pass.u_act.dropping;
  assign act_exp_held_o = u_pu.u_pu_vec.u_pass.u_act.exp_valid;
  assign act_recip_o    = u_pu.u_pu_vec.u_pass.u_act.kind_valid
      && u_pu.u_pu_vec.u_pass.u_act.kind.recip;

  // Until the DMA serves collective reads, the C++ stand-in answers them
  // through these forces from the testbench's HBM image.
`ifdef GN_PU_TB_COLL_STANDIN
  gn_link_flit_t [1:0] standin_flit;

  always_comb begin
    standin_flit = '0;
    standin_flit[0].data = coll_flit0_data_i;
    standin_flit[1].data = coll_flit1_data_i;
    for (int s = 0; s < 2; s++) begin
      standin_flit[s].lane_mask = coll_flit_mask_i[8*s+:8];
      standin_flit[s].last      = coll_flit_last_i[s];
    end
  end

  initial begin
    force u_pu.coll_rd_ready = coll_rd_ready_i;
    force u_pu.coll_flit_valid = coll_flit_valid_i;
    force u_pu.coll_flit = standin_flit;
  end

  assign coll_standin_o = 1'b1;
`else
  assign coll_standin_o = 1'b0;

  logic unused_standin;
  assign unused_standin = ^{coll_rd_ready_i, coll_flit_valid_i, coll_flit0_data_i,
                            coll_flit1_data_i, coll_flit_mask_i, coll_flit_last_i};
`endif

  assign evt_cmd_id_o      = evt.cmd_id;
  assign evt_error_o       = evt.error;
  assign evt_err_code_o    = evt.err_code;
  assign evt_unsupported_o = evt.unsupported;
  assign evt_cancelled_o   = evt.cancelled;
  assign evt_err_addr_o    = evt.err_addr;
  assign perf_step_o       = perf.step;

  for (genvar p = 0; p < 2; p++) begin : gen_rd
    assign ar_valid_o[p]       = rd_req[p].ar_valid;
    assign ar_id_o[p*6+:6]     = rd_req[p].ar.id;
    assign ar_addr_o[p*64+:64] = rd_req[p].ar.addr;
    assign ar_len_o[p*8+:8]    = rd_req[p].ar.len;
    assign ar_size_o[p*3+:3]   = rd_req[p].ar.size;
    assign ar_burst_o[p*2+:2]  = rd_req[p].ar.burst;
    assign r_ready_o[p]        = rd_req[p].r_ready;
    assign rd_rsp[p].ar_ready  = ar_ready_i[p];
    assign rd_rsp[p].r_valid   = r_valid_i[p];
    assign rd_rsp[p].r.id      = r_id_i[p*6+:6];
    assign rd_rsp[p].r.data    = (p == 0) ? r0_data_i : r1_data_i;
    assign rd_rsp[p].r.resp    = r_resp_i[p*2+:2];
    assign rd_rsp[p].r.last    = r_last_i[p];
  end

  assign aw_valid_o      = wr_req.aw_valid;
  assign aw_id_o         = wr_req.aw.id;
  assign aw_addr_o       = wr_req.aw.addr;
  assign aw_len_o        = wr_req.aw.len;
  assign aw_size_o       = wr_req.aw.size;
  assign aw_burst_o      = wr_req.aw.burst;
  assign w_valid_o       = wr_req.w_valid;
  assign w_data_o        = wr_req.w.data;
  assign w_strb_o        = wr_req.w.strb;
  assign w_last_o        = wr_req.w.last;
  assign b_ready_o       = wr_req.b_ready;
  assign wr_rsp.aw_ready = aw_ready_i;
  assign wr_rsp.w_ready  = w_ready_i;
  assign wr_rsp.b_valid  = b_valid_i;
  assign wr_rsp.b.id     = b_id_i;
  assign wr_rsp.b.resp   = b_resp_i;

  // ==========================================================================
  // Result write stall and request-hold monitor
  // ==========================================================================

  // Arbitration never stalls the result ports, which have the highest priority and meet no
  // partial write, so the test hides the buffer's grant from them instead.
  for (genvar p = 0; p < 8; p++) begin : gen_stall
    initial force u_pu.seq_acc_req_ready[p] = u_pu.acc_req_ready[p] && !acc_stall_i[p];
  end

  assign acc_wr_valid_o = u_pu.seq_acc_req_valid[7:0];

  localparam int unsigned SeqAccPorts = 11;

  typedef struct packed {
    logic [7:0]    row;
    logic [7:0]    banks;
    logic [2047:0] wdata;
  } acc_req_t;

  logic     [SeqAccPorts-1:0] acc_stalled_q;
  acc_req_t [SeqAccPorts-1:0] acc_req;
  acc_req_t [SeqAccPorts-1:0] acc_req_q;
  logic                       ab_stalled_q;
  logic     [            7:0] ab_row_q;
  logic                       wf_stalled_q;
  logic     [           15:0] hold_errors_q;

  // the VECTOR unit's reads: accumulator ports 10 and 11, activation port 2
  typedef struct packed {
    logic [7:0] row;
    logic [7:0] banks;
  } read_req_t;

  logic      [2:0] vec_stalled_q;
  read_req_t [2:0] vec_req;
  read_req_t [2:0] vec_req_q;
  logic      [2:0] vec_valid;
  logic      [2:0] vec_ready;

  assign vec_valid = {u_pu.vec_ab_req_valid, u_pu.vec_acc_req_valid};
  assign vec_ready = {u_pu.ab_req_ready[2], u_pu.acc_req_ready[11], u_pu.acc_req_ready[10]};
  assign vec_req   = {
    read_req_t'({u_pu.vec_ab_req_row, u_pu.vec_ab_req_banks}),
    read_req_t'({u_pu.vec_acc_req_row[1], u_pu.vec_acc_req_banks[1]}),
    read_req_t'({u_pu.vec_acc_req_row[0], u_pu.vec_acc_req_banks[0]})
  };

  always_comb begin
    for (int p = 0; p < SeqAccPorts; p++) begin
      acc_req[p] = '{
          row: u_pu.seq_acc_req_row[p],
          banks: u_pu.seq_acc_req_banks[p],
          wdata: u_pu.seq_acc_req_wdata[p]
      };
    end
  end

  // a stalled request must stay asserted and unchanged until it is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_stalled_q <= '0;
      vec_stalled_q <= '0;
      ab_stalled_q  <= 1'b0;
      wf_stalled_q  <= 1'b0;
      hold_errors_q <= '0;
    end else begin
      acc_stalled_q <= u_pu.seq_acc_req_valid & ~u_pu.seq_acc_req_ready;
      vec_stalled_q <= vec_valid & ~vec_ready & {3{u_pu.vec_item_busy && !u_pu.u_pu_vec.pass_stop}};
      vec_req_q     <= vec_req;
      for (int p = 0; p < 3; p++) begin
        if (vec_stalled_q[p] && !u_pu.u_pu_vec.pass_stop
            && (!vec_valid[p] || vec_req[p] != vec_req_q[p])) begin
          hold_errors_q <= hold_errors_q + 1'b1;
        end
      end
      acc_req_q     <= acc_req;
      ab_stalled_q  <= u_pu.ab_req_valid[2] && !u_pu.ab_req_ready[2];
      ab_row_q      <= u_pu.ab_req_row[2];
      wf_stalled_q  <= u_pu.wf_rd_valid && !u_pu.wf_rd_ready && !u_pu.wf_clear;
      for (int p = 0; p < SeqAccPorts; p++) begin
        if (acc_stalled_q[p] && (!u_pu.seq_acc_req_valid[p] || acc_req[p] != acc_req_q[p])) begin
          hold_errors_q <= hold_errors_q + 1'b1;
        end
      end
      if ((ab_stalled_q && (!u_pu.ab_req_valid[2] || u_pu.ab_req_row[2] != ab_row_q))
          || (wf_stalled_q && !u_pu.wf_rd_valid)) begin
        hold_errors_q <= hold_errors_q + 1'b1;
      end
    end
  end

  assign hold_errors_o = hold_errors_q;

endmodule
