// ============================================================================
// gn_dma_tb.sv : flat-port harness around gn_dma for the C++ testbench
// ============================================================================

module gn_dma_tb
  import gn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic abort_i,

    // read descriptors
    input  logic            desc_valid_i,
    output logic            desc_ready_o,
    input  logic [    31:0] desc_base_i,
    input  logic [4*16-1:0] desc_count_i,
    input  logic [4*32-1:0] desc_stride_i,
    input  logic            desc_cls_i,
    input  logic [     2:0] desc_rot_step_i,
    input  logic            desc_dest_i,
    input  logic [    15:0] desc_land_base_i,
    input  logic [4*16-1:0] desc_land_stride_i,
    input  logic            desc_last_i,

    // read ports
    output logic [     1:0] ar_valid_o,
    input  logic [     1:0] ar_ready_i,
    output logic [ 2*6-1:0] ar_id_o,
    output logic [2*32-1:0] ar_addr_o,
    output logic [2*64-1:0] ar_addr_full_o,
    output logic [ 2*8-1:0] ar_len_o,
    output logic [ 2*3-1:0] ar_size_o,
    output logic [ 2*2-1:0] ar_burst_o,
    input  logic [     1:0] r_valid_i,
    output logic [     1:0] r_ready_o,
    input  logic [ 2*6-1:0] r_id_i,
    input  logic [ 2*2-1:0] r_resp_i,
    input  logic [     1:0] r_last_i,
    input  logic [   511:0] r_data0_i,
    input  logic [   511:0] r_data1_i,

    // write port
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
    input  logic [  1:0] b_resp_i,

    // landing row ports, index 2*buffer+port
    output logic [     3:0] land_valid_o,
    input  logic [     3:0] land_ready_i,
    output logic [     3:0] land_write_o,
    output logic [ 4*8-1:0] land_row_o,
    output logic [ 4*8-1:0] land_banks_o,
    output logic [4*32-1:0] land_lanes_o,
    output logic [  2047:0] land_wdata0_o,
    output logic [  2047:0] land_wdata1_o,
    output logic [  2047:0] land_wdata2_o,
    output logic [  2047:0] land_wdata3_o,
    output logic            res_done_o,

    // weight FIFO
    output logic          wf_wr_valid_o,
    input  logic          wf_wr_ready_i,
    output logic [   6:0] wf_wr_seq_o,
    output logic [   2:0] wf_wr_rot_o,
    output logic [2047:0] wf_wr_data_o,
    input  logic [   6:0] wf_rd_seq_i,

    // collective block reads through a real weight FIFO
    input  logic         coll_valid_i,
    output logic         coll_ready_o,
    input  logic [ 31:0] coll_base_i,
    input  logic [ 15:0] coll_rows_i,
    input  logic [ 18:0] coll_row_bytes_i,
    input  logic [ 31:0] coll_stride_i,
    input  logic         coll_split_i,
    output logic [  1:0] flit_valid_o,
    input  logic [  1:0] flit_ready_i,
    output logic [511:0] flit_data0_o,
    output logic [511:0] flit_data1_o,
    output logic [ 15:0] flit_mask_o,
    output logic [  1:0] flit_last_o,
    output logic [  1:0] flit_other_o,
    output logic         wf_coll_o,
    output logic [  5:0] wf_single_o,
    output logic         wf_fifo_write_o,
    output logic [  5:0] wf_fifo_row_o,

    // write pieces
    input  logic         wr_valid_i,
    output logic         wr_ready_o,
    input  logic [ 31:0] piece_addr_i,
    input  logic [  6:0] piece_nbytes_i,
    input  logic [511:0] piece_data_i,
    input  logic         piece_last_i,
    output logic         wr_done_o,

    // status
    output logic        err_valid_o,
    output logic [ 7:0] err_code_o,
    output logic [31:0] err_addr_o,
    output logic        drained_o,
    output logic [ 1:0] perf_rd_beat_o,
    output logic        perf_wr_beat_o
);

  gn_rd_desc_t                     desc;
  gn_wr_piece_t                    piece;
  gn_hbm_rd_req_t [   1:0]         rd_req;
  gn_hbm_rd_rsp_t [   1:0]         rd_rsp;
  gn_hbm_wr_req_t                  wr_req;
  gn_hbm_wr_rsp_t                  wr_rsp;
  gn_err_e                         err_code;
  logic           [   1:0]         abuf_valid;
  logic           [   1:0]         accbuf_valid;
  logic           [   1:0]         abuf_write;
  logic           [   1:0]         accbuf_write;
  logic           [   1:0][   7:0] abuf_row;
  logic           [   1:0][   7:0] accbuf_row;
  logic           [   1:0][   7:0] abuf_banks;
  logic           [   1:0][   7:0] accbuf_banks;
  logic           [   1:0][  31:0] abuf_lanes;
  logic           [   1:0][  31:0] accbuf_lanes;
  logic           [   1:0][2047:0] abuf_wdata;
  logic           [   1:0][2047:0] accbuf_wdata;
  gn_coll_rd_t                     coll;
  gn_link_flit_t  [   1:0]         flit;
  logic                            dma_wf_valid;
  logic                            fifo_wr_ready;
  logic           [  63:0]         fifo_row_valid;
  logic                            fifo_rd_valid;
  logic                            fifo_rd_ready;
  logic           [   5:0]         fifo_rd_row;
  logic                            fifo_rdata_valid;
  logic           [2047:0]         fifo_rdata;
  logic                            fifo_double;
  logic                            fifo_release;
  logic           [   5:0]         fifo_release_row;

  // ==========================================================================
  // Descriptor and piece packing
  // ==========================================================================

  always_comb begin
    desc             = '0;
    desc.base        = desc_base_i;
    desc.count       = desc_count_i;
    desc.stride      = desc_stride_i;
    desc.cls         = gn_rd_class_e'(desc_cls_i);
    desc.rot_step    = desc_rot_step_i;
    desc.dest        = gn_land_e'(desc_dest_i);
    desc.land_base   = desc_land_base_i;
    desc.land_stride = desc_land_stride_i;
    desc.last        = desc_last_i;
    piece            = '0;
    piece.addr       = piece_addr_i;
    piece.nbytes     = piece_nbytes_i;
    piece.data       = piece_data_i;
    piece.last       = piece_last_i;
    coll             = '0;
    coll.base        = coll_base_i;
    coll.rows        = coll_rows_i;
    coll.row_bytes   = coll_row_bytes_i;
    coll.stride      = coll_stride_i;
    coll.split       = coll_split_i;
  end

  for (genvar stream = 0; stream < 2; stream++) begin : g_flit
    assign flit_mask_o[stream*8+:8] = flit[stream].lane_mask;
    assign flit_last_o[stream] = flit[stream].last;
    assign flit_other_o[stream]     = (flit[stream].op != LinkOpData) || flit[stream].epoch
                                      || flit[stream].stream || flit[stream].poison;
  end

  assign flit_data0_o = flit[0].data;
  assign flit_data1_o = flit[1].data;

  // ==========================================================================
  // Read ports
  // ==========================================================================

  for (genvar port = 0; port < 2; port++) begin : g_port
    assign ar_valid_o[port]            = rd_req[port].ar_valid;
    assign ar_id_o[port*6+:6]          = rd_req[port].ar.id;
    assign ar_addr_o[port*32+:32]      = rd_req[port].ar.addr[31:0];
    assign ar_addr_full_o[port*64+:64] = rd_req[port].ar.addr;
    assign ar_len_o[port*8+:8]         = rd_req[port].ar.len;
    assign ar_size_o[port*3+:3]        = rd_req[port].ar.size;
    assign ar_burst_o[port*2+:2]       = rd_req[port].ar.burst;
    assign r_ready_o[port]             = rd_req[port].r_ready;
    always_comb begin
      rd_rsp[port]          = '0;
      rd_rsp[port].ar_ready = ar_ready_i[port];
      rd_rsp[port].r_valid  = r_valid_i[port];
      rd_rsp[port].r.id     = r_id_i[port*6+:6];
      rd_rsp[port].r.resp   = r_resp_i[port*2+:2];
      rd_rsp[port].r.last   = r_last_i[port];
      rd_rsp[port].r.data   = (port == 0) ? r_data0_i : r_data1_i;
    end
  end

  // ==========================================================================
  // Write port
  // ==========================================================================

  assign aw_valid_o = wr_req.aw_valid;
  assign aw_id_o    = wr_req.aw.id;
  assign aw_addr_o  = wr_req.aw.addr;
  assign aw_len_o   = wr_req.aw.len;
  assign aw_size_o  = wr_req.aw.size;
  assign aw_burst_o = wr_req.aw.burst;
  assign w_valid_o  = wr_req.w_valid;
  assign w_data_o   = wr_req.w.data;
  assign w_strb_o   = wr_req.w.strb;
  assign w_last_o   = wr_req.w.last;
  assign b_ready_o  = wr_req.b_ready;

  always_comb begin
    wr_rsp          = '0;
    wr_rsp.aw_ready = aw_ready_i;
    wr_rsp.w_ready  = w_ready_i;
    wr_rsp.b_valid  = b_valid_i;
    wr_rsp.b.resp   = b_resp_i;
  end

  // ==========================================================================
  // Landing ports
  // ==========================================================================

  assign land_valid_o  = {accbuf_valid, abuf_valid};
  assign land_write_o  = {accbuf_write, abuf_write};
  assign land_row_o    = {accbuf_row, abuf_row};
  assign land_banks_o  = {accbuf_banks, abuf_banks};
  assign land_lanes_o  = {accbuf_lanes, abuf_lanes};
  assign land_wdata0_o = abuf_wdata[0];
  assign land_wdata1_o = abuf_wdata[1];
  assign land_wdata2_o = accbuf_wdata[0];
  assign land_wdata3_o = accbuf_wdata[1];
  assign err_code_o    = err_code;

  gn_dma #(
      .Cfg(GnCfgFull)
  ) u_dma (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .clear_i              (clear_i),
      .abort_i              (abort_i),
      .open_next_i          (1'b1),
      .throttle_next_i      (1'b0),
      .desc_valid_i         (desc_valid_i),
      .desc_ready_o         (desc_ready_o),
      .desc_i               (desc),
      .rd_req_o             (rd_req),
      .rd_rsp_i             (rd_rsp),
      .wr_req_o             (wr_req),
      .wr_rsp_i             (wr_rsp),
      .abuf_req_valid_o     (abuf_valid),
      .abuf_req_ready_i     (land_ready_i[1:0]),
      .abuf_req_write_o     (abuf_write),
      .abuf_req_row_o       (abuf_row),
      .abuf_req_banks_o     (abuf_banks),
      .abuf_req_lanes_o     (abuf_lanes),
      .abuf_req_wdata_o     (abuf_wdata),
      .accbuf_req_valid_o   (accbuf_valid),
      .accbuf_req_ready_i   (land_ready_i[3:2]),
      .accbuf_req_write_o   (accbuf_write),
      .accbuf_req_row_o     (accbuf_row),
      .accbuf_req_banks_o   (accbuf_banks),
      .accbuf_req_lanes_o   (accbuf_lanes),
      .accbuf_req_wdata_o   (accbuf_wdata),
      .res_done_o           (res_done_o),
      .wf_wr_valid_o        (dma_wf_valid),
      .wf_wr_ready_i        (wf_coll_o ? fifo_wr_ready : wf_wr_ready_i),
      .wf_wr_seq_o          (wf_wr_seq_o),
      .wf_wr_rot_o          (wf_wr_rot_o),
      .wf_wr_data_o         (wf_wr_data_o),
      .wf_rd_seq_i          (wf_rd_seq_i),
      .wf_coll_o            (wf_coll_o),
      .wf_row_valid_i       (fifo_row_valid),
      .wf_coll_rd_valid_o   (fifo_rd_valid),
      .wf_coll_rd_ready_i   (fifo_rd_ready),
      .wf_coll_rd_row_o     (fifo_rd_row),
      .wf_coll_rdata_valid_i(fifo_rdata_valid),
      .wf_rdata_i           (fifo_rdata),
      .wf_rdata_double_i    (fifo_double),
      .wf_coll_release_o    (fifo_release),
      .wf_coll_release_row_o(fifo_release_row),
      .coll_rd_valid_i      (coll_valid_i),
      .coll_rd_ready_o      (coll_ready_o),
      .coll_rd_i            (coll),
      .coll_flit_valid_o    (flit_valid_o),
      .coll_flit_ready_i    (flit_ready_i),
      .coll_flit_o          (flit),
      .wr_valid_i           (wr_valid_i),
      .wr_ready_o           (wr_ready_o),
      .wr_piece_i           (piece),
      .wr_done_o            (wr_done_o),
      .err_valid_o          (err_valid_o),
      .err_code_o           (err_code),
      .err_addr_o           (err_addr_o),
      .drained_o            (drained_o),
      .perf_rd_beat_o       (perf_rd_beat_o),
      .perf_wr_beat_o       (perf_wr_beat_o)
  );

  // ==========================================================================
  // Weight FIFO of collective reads
  // ==========================================================================

  // GEMM weight writes go to the C++ model, collective ones to the real FIFO
  assign wf_wr_valid_o   = dma_wf_valid && !wf_coll_o;
  assign wf_fifo_write_o = dma_wf_valid && wf_coll_o && fifo_wr_ready;
  assign wf_fifo_row_o   = wf_wr_seq_o[5:0];

  gn_wfifo #(
      .Cfg    (GnCfgFull),
      .EccBits(6)
  ) u_wfifo (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .wr_valid_i        (dma_wf_valid && wf_coll_o),
      .wr_ready_o        (fifo_wr_ready),
      .wr_seq_i          (wf_wr_seq_o),
      .wr_rot_i          (wf_wr_rot_o),
      .wr_data_i         (wf_wr_data_o),
      .rd_seq_o          (),
      .row_valid_o       (fifo_row_valid),
      .rd_valid_i        (1'b0),
      .rd_ready_o        (),
      .rd_addr_i         ('0),
      .rdata_valid_o     (),
      .rdata_o           (fifo_rdata),
      .rdata_single_o    (wf_single_o),
      .rdata_double_o    (fifo_double),
      .release_i         (1'b0),
      .release_rows_i    ('0),
      .coll_i            (wf_coll_o),
      .coll_rd_valid_i   (fifo_rd_valid),
      .coll_rd_ready_o   (fifo_rd_ready),
      .coll_rd_row_i     (fifo_rd_row),
      .coll_rdata_valid_o(fifo_rdata_valid),
      .coll_release_i    (fifo_release),
      .coll_release_row_i(fifo_release_row)
  );

endmodule
