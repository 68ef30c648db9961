// ============================================================================
// gn_seq_ctl.sv : work item setup, stream programming and events
// ============================================================================

module gn_seq_ctl
  import gn_pkg::*;
  import gn_seq_pkg::*;
#(
    parameter gn_cfg_t Cfg = GnCfgFull,

    localparam int unsigned Dim = Cfg.array_dim
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    input  logic               work_valid_i,
    output logic               work_ready_o,
    input  gn_work_t           work_i,
    input  logic               work_cancelled_i,
    input  logic               cancel_i,
    input  logic        [31:0] cancel_seq_i,
    output gn_seq_job_t        job_o,
    output logic               start_o,
    output logic               operands_ready_o,
    output logic               stop_o,
    input  logic               feed_busy_i,
    input  logic               collect_busy_i,
    input  logic               epi_busy_i,
    input  logic               epi_done_i,
    input  logic               array_idle_i,
    input  logic               ecc_error_i,
    output logic               desc_valid_o,
    input  logic               desc_ready_i,
    output gn_rd_desc_t        desc_o,
    input  logic               res_done_i,
    input  logic               wr_done_i,
    input  logic               err_valid_i,
    input  logic               link_err_i,
    input  gn_err_e            link_err_code_i,
    input  logic               evt_hold_i,
    output logic               own_ready_o,
    output logic               ended_o,
    input  logic               thermal_i,
    input  gn_err_e            err_code_i,
    input  gn_laddr_t          err_addr_i,
    output logic               abort_o,
    input  logic               drained_i,
    output logic               wf_clear_o,
    output logic               evt_valid_o,
    output gn_pu_evt_t         evt_o,
    output logic               busy_o
);

  localparam int unsigned PanelBytes = Dim;
  localparam int unsigned DimLog2 = $clog2(Dim);
  localparam int unsigned BlockSteps = BlockBytes / Dim;
  localparam int unsigned BlockLog2 = $clog2(BlockSteps);
  localparam int unsigned AbufBytes = Cfg.abuf_bytes;
  localparam int unsigned AccLimit = Cfg.accbuf_bytes / 2;
  localparam int unsigned DrainWait = 4;

  typedef enum logic [3:0] {
    StIdle,
    StCost,
    StDesc,
    StLoad,
    StRun,
    StWrite,
    StStop,
    StDrain,
    StClear,
    StEvent
  } state_e;

  typedef enum logic [2:0] {
    DescX,
    DescScale,
    DescResid,
    DescWeight,
    DescWeightLast,
    DescPass,
    DescPassLast
  } desc_e;

  state_e             state_q;
  gn_work_t           work_q;
  gn_seq_job_t        job_q;
  desc_e              desc_q;
  logic               unsupported_q;
  logic               cancelled_q;
  logic               failed_q;
  gn_err_e            err_code_q;
  gn_laddr_t          err_addr_q;
  logic        [ 1:0] res_expected_q;
  logic        [ 1:0] res_seen_q;
  logic               wr_done_q;
  logic        [ 2:0] drain_wait_q;
  logic        [31:0] panel_stride;
  logic        [31:0] tile_stride;
  logic        [15:0] full_tile_count;
  logic               pass_desc_q;
  logic        [ 8:0] desc_tile_q;
  gn_laddr_t          desc_tile_base_q;

  // ==========================================================================
  // Item geometry
  // ==========================================================================
  logic               taking;
  logic               resid_bf16;

  logic        [15:0] m_full;
  logic        [15:0] k_full;
  logic        [31:0] n_full;
  logic        [16:0] k_pad8;
  logic        [16:0] k_pad64;
  logic        [32:0] n_pad8;
  logic        [ 8:0] panels;
  logic        [11:0] k_panels;
  logic        [ 2:0] rows_log2;
  logic        [ 1:0] groups_log2;
  logic        [ 2:0] groups;
  logic        [ 2:0] cols_log2;
  logic        [ 7:0] tile_cols;
  logic        [ 8:0] tiles;
  logic        [ 8:0] full_tiles;
  logic        [ 8:0] is_tiles;
  logic        [ 2:0] partial_panels;
  logic        [ 9:0] ktiles;
  logic        [ 9:0] full_ktiles;
  logic        [ 2:0] last_ktile_panels;
  logic               ktile_whole;
  logic        [ 1:0] rsize_log2;
  logic        [33:0] resid_row_bytes;
  logic        [33:0] scale_bytes;
  logic        [16:0] slot_bytes;

  // geometry of the queue head is registered as the item is taken
  assign taking = state_q == StIdle;
  assign m_full = taking ? work_i.gemm.m : work_q.gemm.m;
  assign k_full = taking ? work_i.gemm.k : work_q.gemm.k;
  assign n_full = taking ? work_i.gemm.n : work_q.gemm.n;
  assign k_pad8 = (17'(k_full) + 17'd7) & ~17'd7;
  assign k_pad64 = (17'(k_full) + 17'd63) & ~17'd63;
  assign n_pad8 = (33'(n_full) + 33'd7) & ~33'd7;

  // geometry uses the low bits, an item beyond them is unsupported
  assign panels = 9'((15'(n_full[13:0]) + 15'(Dim - 1)) >> $clog2(Dim));
  assign k_panels = 12'((17'(k_full) + 17'(Dim - 1)) >> $clog2(Dim));
  assign resid_bf16 = taking ? work_i.gemm.residual_bf16 : work_q.gemm.residual_bf16;
  assign rsize_log2 = resid_bf16 ? 2'd1 : 2'd2;
  assign resid_row_bytes = ((34'(n_full) << rsize_log2) + 34'd63) & ~34'd63;
  assign scale_bytes = ((34'(n_full) << 2) + 34'd63) & ~34'd63;
  assign slot_bytes = ((17'(work_q.gemm.m[5:0]) * 17'(work_q.coll.width[13:0])) + 17'd255) & ~17'd255;

  always_comb begin
    if (m_full <= 16'(Dim / 4)) begin
      rows_log2   = 3'($clog2(Dim / 4));
      groups_log2 = 2'd2;
    end else if (m_full <= 16'(Dim / 2)) begin
      rows_log2   = 3'($clog2(Dim / 2));
      groups_log2 = 2'd1;
    end else begin
      rows_log2   = 3'($clog2(Dim));
      groups_log2 = 2'd0;
    end
  end

  assign groups = 3'd1 << groups_log2;
  assign cols_log2 = 3'(DimLog2) + 3'(groups_log2);
  assign tile_cols = 8'(Dim) << groups_log2;
  assign full_tiles = panels >> groups_log2;
  assign partial_panels = 3'(panels) & (groups - 1'b1);
  assign tiles = full_tiles + 9'(partial_panels != '0);
  assign is_tiles = 9'((15'(n_full[13:0]) + 15'(tile_cols) - 1'b1) >> (3'($clog2(
      Dim
  )) + 3'(groups_log2)));

  // K tiles of an IS item, G panels each and the rest in the last
  assign full_ktiles = 10'(k_panels >> groups_log2);
  assign last_ktile_panels = 3'(k_panels) & (groups - 1'b1);
  assign ktiles = full_ktiles + 10'(last_ktile_panels != '0);
  assign ktile_whole = (16'(tile_cols) << DimLog2) >= 16'(BlockBytes);

  // ==========================================================================
  // Dataflow choice and limits
  // ==========================================================================

  logic [47:0] cost_os_q;
  logic [47:0] cost_is_q;
  logic [33:0] x_bytes_q;
  logic        span_whole;
  logic [16:0] span_pad;
  logic [39:0] resid_bytes_q;
  logic        auto_os_q;
  logic        auto_is_q;
  logic        auto_long_q;
  logic        choose_is;
  logic        limits_ok;
  logic        shape_ok;

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle) begin
      cost_os_q     <= ((48'(panels) + 48'd3) >> 2) * 48'(k_pad8);
      cost_is_q     <= ((48'(k_panels) + 48'd3) >> 2) * 48'(n_pad8);
      x_bytes_q     <= 34'(m_full) * 34'(k_pad64);
      resid_bytes_q <= work_i.gemm.residual_en ? 40'(m_full) * 40'(resid_row_bytes) : '0;
      auto_os_q     <= 34'(k_full) * 34'd2 >= 34'(n_full) * 34'd3;
      auto_is_q     <= 34'(n_full) * 34'd2 >= 34'(k_full) * 34'd3;
      auto_long_q   <= k_full > 16'(4 * Dim);
    end
  end

  always_comb begin
    case (work_q.dataflow)
      DfOs:    choose_is = 1'b0;
      DfIs:    choose_is = 1'b1;
      DfAuto:  choose_is = !auto_long_q && !auto_os_q && (auto_is_q || cost_os_q > cost_is_q);
      default: choose_is = 1'b0;
    endcase
  end

  // a panel must be whole weight bursts, which holds for every K and N when D is 32
  assign span_pad = choose_is ? 17'(n_pad8) : k_pad8;
  assign span_whole = (span_pad & 17'(BlockSteps - 1)) == '0;

  assign shape_ok  = m_full != '0 && k_full != '0 && n_full != '0 && m_full <= 16'(Dim)
                     && work_q.opcode == OpGemm;
  assign limits_ok = x_bytes_q <= 34'(AbufBytes)
                     && 40'(scale_bytes) + resid_bytes_q <= 40'(AccLimit);

  // IS with K > C runs every output tile as one pass per K tile
  logic                    is_long;
  logic [             2:0] long_last_panels;
  logic [SeqBlockBits-1:0] blocks;

  assign is_long = choose_is && k_full > 16'(tile_cols);
  assign blocks  = SeqBlockBits'(span_pad >> BlockLog2);
  always_comb begin
    if (is_long) begin
      long_last_panels = (last_ktile_panels != '0) ? last_ktile_panels : groups;
    end else if (choose_is) begin
      long_last_panels = 3'(k_panels);
    end else begin
      long_last_panels = (partial_panels != '0) ? partial_panels : groups;
    end
  end

  // ==========================================================================
  // Control
  // ==========================================================================

  logic stop_request;
  logic thermal_fail;
  logic cancel_hit;
  logic taken_cancel;
  logic taken_thermal;
  logic last_desc;
  logic desc_fire;

  assign cancel_hit   = cancel_i && seq_at_or_after(work_q.seq, cancel_seq_i);

  // a cancel in the cycle the queue head is taken applies to that item
  assign taken_cancel = cancel_i && seq_at_or_after(work_i.seq, cancel_seq_i);
  assign taken_thermal = thermal_i && !work_cancelled_i && !taken_cancel;
  // The critical flag fails an item only up to its last result and never a
  // cancelled one, also when the cancel comes in the same cycle.
  assign thermal_fail = thermal_i && !cancel_hit && state_q inside {StDesc, StLoad, StRun};
  assign stop_request = err_valid_i || ecc_error_i || link_err_i || cancel_hit || thermal_fail;
  assign desc_fire    = desc_valid_o && desc_ready_i;

  always_comb begin
    case (desc_q)
      DescX: last_desc = 1'b0;
      DescScale: last_desc = 1'b0;
      DescResid: last_desc = 1'b0;
      DescWeight: last_desc = job_q.feed_last_panels == job_q.groups;
      DescWeightLast: last_desc = 1'b1;
      DescPass:
      last_desc = desc_tile_q == job_q.tiles - 1'b1 && job_q.feed_last_panels == job_q.groups;
      DescPassLast: last_desc = desc_tile_q == job_q.tiles - 1'b1;
      default: last_desc = 1'b1;
    endcase
  end

  // of the collective part, a gathering GEMM uses only the slice width
  logic unused_coll;
  assign unused_coll = ^{work_q.coll.link, work_q.coll.member, work_q.coll.root, work_q.coll.rows,
                         work_q.coll.steps, work_q.coll.dtype, work_q.coll.out_fmt, work_q.coll.scale,
                         work_q.coll.out_scale, work_q.coll.src_addr, work_q.coll.dst_addr,
                         work_q.coll.src_stride, work_q.coll.dst_stride, work_q.coll.dst_step,
                         work_q.coll.width[15:14], work_q.coll.width[5:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      work_q         <= '0;
      desc_q         <= DescX;
      unsupported_q  <= 1'b0;
      cancelled_q    <= 1'b0;
      failed_q       <= 1'b0;
      err_code_q     <= ErrNone;
      err_addr_q     <= '0;
      res_expected_q <= '0;
      res_seen_q     <= '0;
      wr_done_q      <= 1'b0;
      drain_wait_q   <= '0;
    end else if (clear_i) begin
      state_q    <= StIdle;
      res_seen_q <= '0;
      wr_done_q  <= 1'b0;
    end else begin
      if (res_done_i) begin
        res_seen_q <= res_seen_q + 1'b1;
      end
      if (wr_done_i) begin
        wr_done_q <= 1'b1;
      end
      if (pass_desc_q && desc_fire) begin
        desc_q <= (desc_q == DescPass && job_q.feed_last_panels != job_q.groups) ? DescPassLast
                  : DescPass;
      end
      if (state_q inside {StDesc, StLoad, StRun, StWrite} && stop_request && !failed_q
          && !cancelled_q) begin
        failed_q <= err_valid_i || ecc_error_i || link_err_i || thermal_fail;
        cancelled_q <= !(err_valid_i || ecc_error_i || link_err_i || thermal_fail);
        err_code_q <= err_valid_i ? err_code_i : (ecc_error_i ? ErrEccUncorr
                      : (link_err_i ? link_err_code_i : (thermal_fail ? ErrThermalCrit : ErrNone)));
        err_addr_q <= err_valid_i ? err_addr_i : '0;
        state_q <= StStop;
      end else begin
        case (state_q)
          StIdle: begin
            if (work_valid_i) begin
              work_q        <= work_i;
              unsupported_q <= 1'b0;
              cancelled_q   <= work_cancelled_i || taken_cancel;
              failed_q      <= taken_thermal;
              err_code_q    <= taken_thermal ? ErrThermalCrit : ErrNone;
              err_addr_q    <= '0;
              res_seen_q    <= '0;
              wr_done_q     <= 1'b0;
              state_q       <= (work_cancelled_i || taken_cancel || taken_thermal) ? StEvent
                               : StCost;
            end
          end
          StCost: begin
            if (!shape_ok || !limits_ok || n_full > AccLimit / 4
                || (choose_is && k_full > 16'(tile_cols) && !ktile_whole) || !span_whole) begin
              unsupported_q <= 1'b1;
              state_q       <= StEvent;
            end else if (cancel_hit) begin
              cancelled_q <= 1'b1;
              state_q     <= StEvent;
            end else if (thermal_i) begin
              failed_q   <= 1'b1;
              err_code_q <= ErrThermalCrit;
              state_q    <= StEvent;
            end else begin
              desc_q         <= DescX;
              res_expected_q <= work_q.gemm.residual_en ? 2'd3 : 2'd2;
              state_q        <= StDesc;
            end
          end
          StDesc: begin
            if (desc_fire) begin
              if (last_desc) begin
                state_q <= StLoad;
              end else if ((desc_q == DescScale && !work_q.gemm.residual_en)
                           || desc_q == DescResid) begin
                if (job_q.ktiled) begin
                  desc_q  <= DescPass;
                  state_q <= StLoad;
                end else begin
                  desc_q <= (full_tile_count == '0) ? DescWeightLast : DescWeight;
                end
              end else begin
                desc_q <= desc_e'(3'(desc_q) + 3'd1);
              end
            end
          end
          StLoad: begin
            if (res_seen_q != '0 || res_done_i) begin
              state_q <= StRun;
            end
          end
          StRun: begin
            if (epi_done_i) begin
              state_q <= StWrite;
            end
          end
          StWrite: begin
            if (wr_done_q || wr_done_i) begin
              state_q <= StEvent;
            end
          end
          StStop: begin
            drain_wait_q <= '0;
            state_q      <= StDrain;
          end
          StDrain: begin
            if (drain_wait_q != 3'(DrainWait)) begin
              drain_wait_q <= drain_wait_q + 1'b1;
            end else if (drained_i && array_idle_i && !feed_busy_i && !epi_busy_i
                         && !collect_busy_i) begin
              state_q <= StClear;
            end
          end
          StClear: begin
            state_q <= StEvent;
          end
          StEvent: begin
            if (!evt_hold_i) begin
              state_q <= StIdle;
            end
          end
          default: begin
            state_q <= StIdle;
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Job settings
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else if (state_q == StCost) begin
      job_q <= '{
          shape: gn_shape_e'(2'd2 - groups_log2),
          rows_log2: rows_log2,
          groups: groups,
          groups_log2: groups_log2,
          acc_rows_log2: (cols_log2 > 3'd5) ? 2'(cols_log2 - 3'd5) : 2'd0,
          is_mode: choose_is,
          fp8: work_q.gemm.dtype == DtFp8E4m3,
          out_fmt: work_q.gemm.out_fmt,
          residual_en: work_q.gemm.residual_en,
          residual_bf16: work_q.gemm.residual_bf16,
          m: SeqRowBits'(m_full),
          k: k_full,
          ns: SeqNBits'(n_full),
          span: choose_is ? SeqKBits'(n_pad8) : SeqKBits'(k_pad8),
          span_valid: choose_is ? SeqKBits'(n_full) : k_full,
          blocks: blocks,
          chunks: SeqChunkBits'(k_pad64 >> 6),
          stream_x: k_pad64 > 17'd128,
          x_row_bytes: work_q.gemm.gather ? 17'(work_q.coll.width) : k_pad64,
          gather: work_q.gemm.gather,
          slice_chunks: work_q.coll.width[13:6],
          slot_bytes: slot_bytes,
          tiles: choose_is ? is_tiles : tiles,
          feed_tiles: is_long ? is_tiles : (choose_is ? 9'd1 : tiles),
          feed_last_panels: long_last_panels,
          ktiled: is_long,
          ktiles: is_long ? ktiles : 10'd1,
          tile_blocks: is_long ? SeqBlockBits'((16'(tile_cols) << DimLog2) >> 8) : blocks,
          last_blocks:
          is_long
          ?
          blocks - SeqBlockBits'(((16'(is_tiles) - 16'd1) << cols_log2) >> BlockLog2)
          :
          blocks,
          step_gap:
          (
          is_long && rows_log2 > 3'd3
          ) ?
          2'((4'd1 << (rows_log2 - 3'd3)) - 4'd1)
          : 2'(
          !is_long && rows_log2 > 3'd4
          ),
          tile_cols: tile_cols,
          x_scale: work_q.gemm.x_scale,
          out_scale: work_q.gemm.out_scale,
          y_addr: work_q.gemm.y_addr,
          y_stride: work_q.gemm.y_stride,
          r_base: BufAddrBits'(scale_bytes),
          r_row_bytes: BufAddrBits'(resid_row_bytes),
          osize_log2:
          (
          work_q.gemm.out_fmt == OfmtFp32
          ) ?
          2'd2
          : (
          (work_q.gemm.out_fmt == OfmtBf16) ? 2'd1 : 2'd0
          )
      };
    end
  end

  assign job_o = job_q;

  // ==========================================================================
  // Pass descriptors
  // ==========================================================================

  // A K-tiled item programs its weights tile by tile while the array runs, one descriptor
  // for the whole K tiles of a tile and one for its last partial K tile.
  logic [31:0] pass_last_offset_q;
  logic [31:0] tile_panel_bytes;

  assign tile_panel_bytes = 32'(job_q.tile_cols) * PanelBytes;

  always_ff @(posedge clk_i) begin
    if (state_q == StDesc) begin
      pass_last_offset_q <= 32'(job_q.ktiles - 10'(job_q.feed_last_panels != job_q.groups))
                            * tile_stride;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_desc_q      <= 1'b0;
      desc_tile_q      <= '0;
      desc_tile_base_q <= '0;
    end else if (clear_i || state_q == StIdle) begin
      pass_desc_q <= 1'b0;
    end else if (state_q == StCost) begin
      desc_tile_q      <= '0;
      desc_tile_base_q <= work_q.gemm.w_addr;
    end else if (state_q == StDesc && desc_fire && job_q.ktiled
                 && ((desc_q == DescScale && !work_q.gemm.residual_en) || desc_q == DescResid)) begin
      pass_desc_q <= 1'b1;
    end else if (pass_desc_q && desc_fire) begin
      if (!(desc_q == DescPass && job_q.feed_last_panels != job_q.groups)) begin
        desc_tile_q      <= desc_tile_q + 1'b1;
        desc_tile_base_q <= desc_tile_base_q + gn_laddr_t'(tile_panel_bytes);
        if (last_desc) begin
          pass_desc_q <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Descriptors
  // ==========================================================================

  assign panel_stride    = 32'(job_q.span) * PanelBytes;
  assign tile_stride     = panel_stride << job_q.groups_log2;
  assign full_tile_count = 16'(job_q.feed_tiles) - 16'(job_q.feed_last_panels != job_q.groups);

  always_comb begin
    desc_o       = '0;
    desc_o.count = {16'd1, 16'd1, 16'd1, 16'd1};
    desc_o.cls   = RdClassReserved;
    desc_o.last  = last_desc;
    case (desc_q)
      DescX: begin
        desc_o.base           = work_q.gemm.x_addr;
        desc_o.count[0]       = 16'(job_q.x_row_bytes);
        desc_o.count[1]       = 16'(job_q.m);
        desc_o.stride[1]      = work_q.gemm.x_stride;
        desc_o.dest           = LandAbuf;
        desc_o.land_stride[1] = BufAddrBits'(job_q.x_row_bytes);
      end
      DescScale: begin
        desc_o.base     = work_q.gemm.ws_addr;
        desc_o.count[0] = job_q.r_base;
        desc_o.dest     = LandAccbuf;
      end
      DescResid: begin
        desc_o.base           = work_q.gemm.r_addr;
        desc_o.count[0]       = job_q.r_row_bytes;
        desc_o.count[1]       = 16'(job_q.m);
        desc_o.stride[1]      = work_q.gemm.r_stride;
        desc_o.dest           = LandAccbuf;
        desc_o.land_base      = job_q.r_base;
        desc_o.land_stride[1] = job_q.r_row_bytes;
      end
      DescWeight: begin
        desc_o.base      = work_q.gemm.w_addr;
        desc_o.count[0]  = 16'(BurstBeats * BeatBytes);
        desc_o.count[1]  = 16'(job_q.groups);
        desc_o.stride[1] = panel_stride;
        desc_o.count[2]  = 16'(job_q.blocks);
        desc_o.stride[2] = BurstBeats * BeatBytes;
        desc_o.count[3]  = full_tile_count;
        desc_o.stride[3] = tile_stride;
        desc_o.cls       = RdClassWeight;
        desc_o.rot_step  = 3'(4'd8 >> job_q.groups_log2);
      end
      DescWeightLast: begin
        desc_o.base      = work_q.gemm.w_addr + gn_laddr_t'(32'(full_tile_count) * tile_stride);
        desc_o.count[0]  = 16'(BurstBeats * BeatBytes);
        desc_o.count[1]  = 16'(job_q.feed_last_panels);
        desc_o.stride[1] = panel_stride;
        desc_o.count[2]  = 16'(job_q.blocks);
        desc_o.stride[2] = BurstBeats * BeatBytes;
        desc_o.cls       = RdClassWeight;
        desc_o.rot_step  = 3'(4'd8 >> job_q.groups_log2);
      end
      DescPass, DescPassLast: begin
        desc_o.base = desc_tile_base_q;
        desc_o.count[0] = 16'(BurstBeats * BeatBytes);
        desc_o.count[1] = 16'(job_q.groups);
        desc_o.stride[1] = panel_stride;
        desc_o.count[2]  = 16'((desc_tile_q == job_q.tiles - 1'b1) ? job_q.last_blocks
                                                                   : job_q.tile_blocks);
        desc_o.stride[2] = BurstBeats * BeatBytes;
        desc_o.count[3] = 16'(job_q.ktiles) - 16'(job_q.feed_last_panels != job_q.groups);
        desc_o.stride[3] = tile_stride;
        desc_o.cls = RdClassWeight;
        desc_o.rot_step = 3'(4'd8 >> job_q.groups_log2);
        if (desc_q == DescPassLast) begin
          desc_o.base     = desc_tile_base_q + gn_laddr_t'(pass_last_offset_q);
          desc_o.count[1] = 16'(job_q.feed_last_panels);
          desc_o.count[3] = 16'd1;
        end
      end
      default: begin
      end
    endcase
  end

  assign desc_valid_o = state_q == StDesc || (pass_desc_q && state_q inside {StLoad, StRun});

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign work_ready_o = state_q == StIdle;
  // activations land first, so the array starts while scales and residual still load
  assign start_o = state_q == StLoad && (res_seen_q != '0 || res_done_i);
  assign operands_ready_o = res_seen_q == res_expected_q;
  assign stop_o = state_q inside {StStop, StDrain, StClear};
  assign abort_o = state_q inside {StStop, StDrain};
  assign wf_clear_o = state_q == StClear;
  assign busy_o = state_q != StIdle;

  assign evt_valid_o = state_q == StEvent && !evt_hold_i;
  assign own_ready_o = work_q.gemm.gather && state_q inside {StRun, StWrite};
  assign ended_o = state_q == StEvent;
  assign evt_o = '{
          cmd_id: work_q.cmd_id,
          error: failed_q,
          err_code: failed_q ? err_code_q : ErrNone,
          unsupported: unsupported_q,
          cancelled: cancelled_q && !failed_q,
          err_addr: failed_q ? err_addr_q : '0
      };

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // a waiting descriptor is withdrawn only with the abort, which empties the DMA queue
  a_desc_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_o && !desc_ready_i |=> desc_valid_o || abort_o);

  a_desc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_o && !desc_ready_i ##1 desc_valid_o |-> $stable(
      desc_o
  ));

  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_valid_o |-> $onehot0(
      {evt_o.error, evt_o.unsupported, evt_o.cancelled}
  ));

  a_thermal_taken_fails :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      state_q == StIdle && work_valid_i && taken_thermal |=> state_q == StEvent && failed_q);

  a_res_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_done_i |-> state_q inside {StDesc, StLoad, StRun, StStop, StDrain});
`endif

endmodule
