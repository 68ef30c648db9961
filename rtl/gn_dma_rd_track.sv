// ============================================================================
// gn_dma_rd_track.sv : outstanding read tracker of one port
// ============================================================================

module gn_dma_rd_track #(
    parameter gn_pkg::gn_cfg_t Cfg        = gn_pkg::GnCfgFull,
    parameter type             res_info_t = gn_dma_pkg::gn_dma_res_info_t,
    parameter type             wgt_info_t = gn_dma_pkg::gn_dma_wgt_info_t,

    localparam int unsigned MaxOutstanding = Cfg.max_outstanding,
    localparam int unsigned IdBits         = $clog2(MaxOutstanding),
    localparam int unsigned NumIds         = 2 ** IdBits,
    localparam int unsigned BeatBits       = $clog2(Cfg.burst_bytes / gn_pkg::BeatBytes),
    localparam int unsigned CountBits      = $clog2(MaxOutstanding + 1),
    localparam int unsigned PtrBits        = $clog2(MaxOutstanding)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 clear_i,
    input  logic                                 alloc_valid_i,
    output logic                                 alloc_ready_o,
    input  gn_pkg::gn_rd_class_e                 alloc_cls_i,
    input  res_info_t                            alloc_res_i,
    input  wgt_info_t                            alloc_wgt_i,
    output logic                 [   IdBits-1:0] alloc_id_o,
    input  logic                                 ret_valid_i,
    input  logic                 [   IdBits-1:0] ret_id_i,
    input  logic                                 ret_last_i,
    output logic                                 ret_known_o,
    output logic                 [ BeatBits-1:0] ret_beat_o,
    output res_info_t                            ret_res_o,
    output wgt_info_t                            ret_wgt_o,
    output logic                 [CountBits-1:0] outstanding_o
);

  import gn_pkg::*;

  localparam logic [CountBits-1:0] CountLimit = CountBits'(MaxOutstanding);
  localparam logic [PtrBits-1:0] LastSlot = PtrBits'(MaxOutstanding - 1);

  logic      [        NumIds-1:0]               busy_q;
  logic      [        NumIds-1:0][BeatBits-1:0] beat_q;
  res_info_t [        NumIds-1:0]               res_q;

  wgt_info_t [MaxOutstanding-1:0]               wgt_q;
  logic      [       PtrBits-1:0]               wgt_write_q;
  logic      [       PtrBits-1:0]               wgt_read_q;
  logic      [     CountBits-1:0]               wgt_count_q;
  logic      [      BeatBits-1:0]               wgt_beat_q;

  logic      [     CountBits-1:0]               count_q;

  logic      [        NumIds-1:0]               free_mask;
  logic                                         free_any;
  logic      [        IdBits-1:0]               free_id;
  logic                                         room;
  logic                                         alloc;
  logic                                         alloc_res;
  logic                                         alloc_wgt;
  logic                                         ret_wgt;
  logic                                         release_res;
  logic                                         release_wgt;
  logic                                         release_any;

  // ==========================================================================
  // Allocation
  // ==========================================================================

  // ID 0 is the weight class and never enters the free list
  assign free_mask = ~busy_q & ~NumIds'(1'b1);
  assign free_any  = |free_mask;

  always_comb begin
    free_id = '0;
    for (int id = NumIds - 1; id > 0; id--) begin
      if (free_mask[id]) begin
        free_id = IdBits'(id);
      end
    end
  end

  assign room          = (count_q != CountLimit);
  assign alloc_ready_o = room && ((alloc_cls_i == RdClassWeight) || free_any);
  assign alloc_id_o    = (alloc_cls_i == RdClassWeight) ? '0 : free_id;

  assign alloc         = alloc_valid_i && alloc_ready_o;
  assign alloc_res     = alloc && (alloc_cls_i == RdClassReserved);
  assign alloc_wgt     = alloc && (alloc_cls_i == RdClassWeight);

  // ==========================================================================
  // Return lookup
  // ==========================================================================

  assign ret_wgt       = (ret_id_i == '0);
  assign ret_known_o   = ret_wgt ? (wgt_count_q != '0) : busy_q[ret_id_i];
  assign ret_beat_o    = ret_wgt ? wgt_beat_q : beat_q[ret_id_i];
  assign ret_res_o     = res_q[ret_id_i];
  assign ret_wgt_o     = wgt_q[wgt_read_q];

  assign release_res   = ret_valid_i && ret_last_i && !ret_wgt;
  assign release_wgt   = ret_valid_i && ret_last_i && ret_wgt;
  assign release_any   = release_res || release_wgt;

  assign outstanding_o = count_q;

  // ==========================================================================
  // Reserved class table
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      beat_q <= '0;
    end else if (clear_i) begin
      busy_q <= '0;
      beat_q <= '0;
    end else begin
      if (ret_valid_i && !ret_wgt) begin
        beat_q[ret_id_i] <= ret_last_i ? '0 : beat_q[ret_id_i] + 1'b1;
      end
      if (release_res) begin
        busy_q[ret_id_i] <= 1'b0;
      end
      if (alloc_res) begin
        busy_q[free_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_res) begin
      res_q[free_id] <= alloc_res_i;
    end
  end

  // ==========================================================================
  // Weight class queue
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wgt_write_q <= '0;
      wgt_read_q  <= '0;
      wgt_count_q <= '0;
      wgt_beat_q  <= '0;
    end else if (clear_i) begin
      wgt_write_q <= '0;
      wgt_read_q  <= '0;
      wgt_count_q <= '0;
      wgt_beat_q  <= '0;
    end else begin
      if (alloc_wgt) begin
        wgt_write_q <= (wgt_write_q == LastSlot) ? '0 : wgt_write_q + 1'b1;
      end
      if (ret_valid_i && ret_wgt) begin
        wgt_beat_q <= ret_last_i ? '0 : wgt_beat_q + 1'b1;
      end
      if (release_wgt) begin
        wgt_read_q <= (wgt_read_q == LastSlot) ? '0 : wgt_read_q + 1'b1;
      end
      if (alloc_wgt && !release_wgt) begin
        wgt_count_q <= wgt_count_q + 1'b1;
      end else if (release_wgt && !alloc_wgt) begin
        wgt_count_q <= wgt_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_wgt) begin
      wgt_q[wgt_write_q] <= alloc_wgt_i;
    end
  end

  // ==========================================================================
  // Shared limit
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else if (alloc && !release_any) begin
      count_q <= count_q + 1'b1;
    end else if (release_any && !alloc) begin
      count_q <= count_q - 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      p_count_matches : assert (int'(count_q) == $countones(busy_q) + int'(wgt_count_q));
      p_count_limit : assert (count_q <= CountLimit);
      p_id_zero_free : assert (!busy_q[0]);
      p_alloc_fresh : assert (!alloc_res || ((alloc_id_o != '0) && !busy_q[alloc_id_o]));
      p_ret_known : assert (!ret_valid_i || ret_known_o);
    end
  end
`elsif SYNTHESIS
`else
  int unsigned tracked;

  assign tracked = $countones(busy_q) + int'(wgt_count_q);

  a_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) == tracked);

  a_count_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountLimit);

  a_id_zero_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_q[0]);

  a_alloc_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_res |-> (alloc_id_o != '0) && !busy_q[alloc_id_o]);

  a_ret_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret_valid_i |-> ret_known_o);
`endif

endmodule
