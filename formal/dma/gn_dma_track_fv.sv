// ============================================================================
// gn_dma_track_fv.sv : read tracker against a shadow model, small size
// ============================================================================

module gn_dma_track_fv
  import gn_pkg::*;
#(
    localparam int unsigned MaxOutstanding = 4,
    localparam int unsigned IdBits         = 2,
    localparam int unsigned NumIds         = 2 ** IdBits,
    localparam int unsigned CountBits      = $clog2(MaxOutstanding + 1),
    localparam int unsigned PtrBits        = $clog2(MaxOutstanding),
    localparam int unsigned InfoBits       = 3
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        clear_i,
    input logic                        alloc_valid_i,
    input gn_rd_class_e                alloc_cls_i,
    input logic                        alloc_len_i,
    input logic         [InfoBits-1:0] alloc_res_i,
    input logic         [InfoBits-1:0] alloc_wgt_i,
    input logic                        ret_req_i,
    input logic         [  IdBits-1:0] ret_id_i
);

  typedef logic [InfoBits-1:0] info_t;

  // four trackers, IDs 1 to 3, two-beat bursts
  function automatic gn_cfg_t small_cfg();
    gn_cfg_t cfg;
    cfg                 = GnCfgFull;
    cfg.max_outstanding = MaxOutstanding;
    cfg.burst_bytes     = 2 * BeatBytes;
    return cfg;
  endfunction

  localparam gn_cfg_t SmallCfg = small_cfg();
  localparam logic [CountBits-1:0] CountLimit = CountBits'(MaxOutstanding);

  logic                  alloc_ready;
  logic  [   IdBits-1:0] alloc_id;
  logic                  ret_valid;
  logic                  ret_last;
  logic                  ret_known;
  logic                  ret_beat;
  info_t                 ret_res;
  info_t                 ret_wgt;
  logic  [CountBits-1:0] outstanding;

  gn_dma_rd_track #(
      .Cfg       (SmallCfg),
      .res_info_t(info_t),
      .wgt_info_t(info_t)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .alloc_valid_i(alloc_valid_i),
      .alloc_ready_o(alloc_ready),
      .alloc_cls_i  (alloc_cls_i),
      .alloc_res_i  (alloc_res_i),
      .alloc_wgt_i  (alloc_wgt_i),
      .alloc_id_o   (alloc_id),
      .ret_valid_i  (ret_valid),
      .ret_id_i     (ret_id_i),
      .ret_last_i   (ret_last),
      .ret_known_o  (ret_known),
      .ret_beat_o   (ret_beat),
      .ret_res_o    (ret_res),
      .ret_wgt_o    (ret_wgt),
      .outstanding_o(outstanding)
  );

  // ==========================================================================
  // Shadow model of the outstanding bursts
  // ==========================================================================

  logic  [        NumIds-1:0] shadow_busy_q;
  logic  [        NumIds-1:0] shadow_len_q;
  logic  [        NumIds-1:0] shadow_beat_q;
  info_t [        NumIds-1:0] shadow_res_q;
  info_t [MaxOutstanding-1:0] shadow_wgt_q;
  logic  [MaxOutstanding-1:0] shadow_wgt_len_q;
  logic  [       PtrBits-1:0] shadow_write_q;
  logic  [       PtrBits-1:0] shadow_read_q;
  logic  [     CountBits-1:0] shadow_wgt_count_q;
  logic                       shadow_wgt_beat_q;
  logic  [     CountBits-1:0] shadow_count_q;

  logic                       ret_weight;
  logic                       shadow_known;
  logic                       shadow_len;
  logic                       shadow_beat;
  logic                       alloc_fire;
  logic                       release_fire;
  logic                       shadow_free_id;

  assign ret_weight     = (ret_id_i == '0);
  assign shadow_known   = ret_weight ? (shadow_wgt_count_q != '0) : shadow_busy_q[ret_id_i];
  assign shadow_len     = ret_weight ? shadow_wgt_len_q[shadow_read_q] : shadow_len_q[ret_id_i];
  assign shadow_beat    = ret_weight ? shadow_wgt_beat_q : shadow_beat_q[ret_id_i];
  assign shadow_free_id = |(~shadow_busy_q[NumIds-1:1]);

  // the port returns only outstanding bursts, each with its own length
  assign ret_valid      = ret_req_i && shadow_known;
  assign ret_last       = (shadow_beat == shadow_len);

  assign alloc_fire     = alloc_valid_i && alloc_ready;
  assign release_fire   = ret_valid && ret_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_busy_q      <= '0;
      shadow_beat_q      <= '0;
      shadow_write_q     <= '0;
      shadow_read_q      <= '0;
      shadow_wgt_count_q <= '0;
      shadow_wgt_beat_q  <= 1'b0;
      shadow_count_q     <= '0;
    end else if (clear_i) begin
      shadow_busy_q      <= '0;
      shadow_beat_q      <= '0;
      shadow_write_q     <= '0;
      shadow_read_q      <= '0;
      shadow_wgt_count_q <= '0;
      shadow_wgt_beat_q  <= 1'b0;
      shadow_count_q     <= '0;
    end else begin
      if (ret_valid && ret_weight) begin
        shadow_wgt_beat_q <= ret_last ? 1'b0 : 1'b1;
        if (ret_last) begin
          shadow_read_q <= shadow_read_q + 1'b1;
        end
      end else if (ret_valid) begin
        shadow_beat_q[ret_id_i] <= ret_last ? 1'b0 : 1'b1;
        if (ret_last) begin
          shadow_busy_q[ret_id_i] <= 1'b0;
        end
      end

      if (alloc_fire && (alloc_cls_i == RdClassWeight)) begin
        shadow_write_q <= shadow_write_q + 1'b1;
      end else if (alloc_fire) begin
        shadow_busy_q[alloc_id] <= 1'b1;
      end

      shadow_wgt_count_q <= shadow_wgt_count_q
          + CountBits'(alloc_fire && (alloc_cls_i == RdClassWeight))
          - CountBits'(release_fire && ret_weight);
      shadow_count_q <= shadow_count_q + CountBits'(alloc_fire) - CountBits'(release_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_fire && (alloc_cls_i == RdClassWeight)) begin
      shadow_wgt_q[shadow_write_q]     <= alloc_wgt_i;
      shadow_wgt_len_q[shadow_write_q] <= alloc_len_i;
    end else if (alloc_fire) begin
      shadow_res_q[alloc_id] <= alloc_res_i;
      shadow_len_q[alloc_id] <= alloc_len_i;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    p_reset_first : assume (rst_ni == started_q);
  end

  always_comb begin
    if (rst_ni) begin
      p_no_reuse :
      assert (!(alloc_fire && (alloc_cls_i == RdClassReserved))
                           || ((alloc_id != '0) && !shadow_busy_q[alloc_id]));
      p_known : assert (ret_known == shadow_known);
      p_res_kept :
      assert (ret_weight || !shadow_busy_q[ret_id_i] || (ret_res == shadow_res_q[ret_id_i]));
      p_wgt_order : assert ((shadow_wgt_count_q == '0) || (ret_wgt == shadow_wgt_q[shadow_read_q]));
      p_beat : assert (!shadow_known || (ret_beat == shadow_beat));
      p_count : assert (outstanding == shadow_count_q);
      p_ready :
      assert (alloc_ready == ((shadow_count_q != CountLimit)
                        && ((alloc_cls_i == RdClassWeight) || shadow_free_id)));
    end
  end
`else
  a_no_reuse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_fire && (alloc_cls_i == RdClassReserved)
      |-> (alloc_id != '0) && !shadow_busy_q[alloc_id]);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret_known == shadow_known);

  a_res_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ret_weight && shadow_busy_q[ret_id_i] |-> ret_res == shadow_res_q[ret_id_i]);

  a_wgt_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    shadow_wgt_count_q != '0 |-> ret_wgt == shadow_wgt_q[shadow_read_q]);

  a_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_known |-> ret_beat == shadow_beat);

  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding == shadow_count_q);

  a_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_ready == ((shadow_count_q != CountLimit)
                    && ((alloc_cls_i == RdClassWeight) || shadow_free_id)));
`endif

endmodule
