// ============================================================================
// gn_seq_feed.sv : weight and activation feeder for the array
// ============================================================================

module gn_seq_feed
  import gn_pkg::*;
  import gn_seq_pkg::*;
#(
    parameter gn_cfg_t Cfg = GnCfgFull,

    localparam int unsigned Dim       = Cfg.array_dim,
    localparam int unsigned MaxGroups = 4,
    localparam int unsigned WordBits  = BufWordBits
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      start_i,
    input  logic                                                      stop_i,
    input  gn_seq_job_t                                               job_i,
    input  logic                                                      slot_free_i,
    input  logic         [            BufRowBits:0]                   gather_words_i,
    output logic                                                      busy_o,
    output logic                                                      wait_weight_o,
    input  logic                                                      open_i,
    output logic                                                      done_o,
    output logic                                                      ecc_error_o,
    input  logic         [           WfifoRows-1:0]                   wf_row_valid_i,
    output logic                                                      wf_rd_valid_o,
    input  logic                                                      wf_rd_ready_i,
    output logic         [         WfifoMacros-1:0][WfifoRowBits-1:0] wf_rd_addr_o,
    input  logic                                                      wf_rdata_valid_i,
    input  logic         [WfifoMacros*WordBits-1:0]                   wf_rdata_i,
    input  logic                                                      wf_rdata_double_i,
    output logic                                                      wf_release_o,
    output logic         [                     3:0]                   wf_release_rows_o,
    input  logic                                                      wf_clear_i,
    output logic                                                      abuf_req_valid_o,
    input  logic                                                      abuf_req_ready_i,
    output logic         [          BufRowBits-1:0]                   abuf_req_row_o,
    output logic         [            BufBanks-1:0]                   abuf_req_banks_o,
    input  logic                                                      abuf_rsp_valid_i,
    input  logic         [      BufRowDataBits-1:0]                   abuf_rsp_rdata_i,
    input  logic                                                      abuf_rsp_double_i,
    output logic                                                      step_valid_o,
    input  logic                                                      step_ready_i,
    output gn_step_ctl_t                                              step_ctl_o,
    output logic         [     MaxGroups*Dim*8-1:0]                   step_w_o,
    output logic         [               Dim*8-1:0]                   step_a_o,
    output logic                                                      stat_valid_o,
    input  logic                                                      stat_ready_i,
    output logic         [               Dim*8-1:0]                   stat_o
);

  localparam int unsigned ChunkBits = ChunkBytes * 8;
  localparam int unsigned SlotBits = $clog2(BufRowDataBits / ChunkBits);
  localparam int unsigned StatBits = $clog2(Dim);
  localparam int unsigned DimLog2 = $clog2(Dim);
  localparam int unsigned WordSteps = WordBits / 8 / Dim;
  localparam int unsigned WordStepsLog2 = $clog2(WordSteps);
  localparam int unsigned BlockLog2 = 3 + WordStepsLog2;
  localparam int unsigned SubstepBits = BlockLog2;

  typedef struct packed {
    logic                  block;
    logic [SeqRowBits-1:0] row;
    logic [SlotBits-1:0]   slot;
  } load_tag_t;

  typedef struct packed {
    logic [SeqTileBits-1:0]  tile;
    logic [SeqBlockBits-1:0] block;
    logic [1:0]              index;
    logic [2:0]              panels;
    logic                    last_of_block;
    logic                    acc;
    logic                    fin;
  } read_meta_t;

  typedef struct packed {
    read_meta_t                      meta;
    logic [WfifoMacros*WordBits-1:0] data;
  } entry_t;

  logic                                                 active_q;
  logic                                                 step_held_q;
  logic                                                 step_stop;
  logic                                                 step_drop;
  logic                                                 step_held;

  // activation window, two blocks of 64 steps for every logical row
  logic      [             1:0][Dim-1:0][ChunkBits-1:0] window_q;
  logic      [             1:0]                         block_valid_q;
  logic      [             1:0]                         block_loading_q;
  logic      [             1:0]                         block_set;
  logic      [             1:0]                         block_clear;

  // ==========================================================================
  // Activation loader
  // ==========================================================================

  logic                                                 load_active_q;
  logic      [  SeqRowBits-1:0]                         load_row_q;
  logic      [SeqChunkBits-1:0]                         load_chunk_q;
  logic      [ SeqTileBits-1:0]                         load_tile_q;
  logic                                                 load_block_q;
  logic      [ BufAddrBits-1:0]                         load_addr_q;
  logic      [ BufAddrBits-1:0]                         load_chunk_addr_q;
  logic      [             7:0]                         load_slice_chunk_q;
  logic      [SeqKtileBits-1:0]                         load_ktile_q;
  logic      [    SeqKBits-1:0]                         load_kpos_q;
  logic                                                 load_pass_end;
  logic      [   BufAddrBits:0]                         load_slot_end_q;
  logic                                                 slice_present;
  logic                                                 slice_last_chunk;
  logic                                                 load_fire;
  logic                                                 load_tag_ready;
  load_tag_t                                            load_tag_in;
  load_tag_t                                            load_tag_out;
  logic                                                 load_tag_valid;
  logic                                                 load_held_q;

  // A block whose last row is still in flight counts as taken. With one row per block the
  // loader would otherwise come back to the block before its data lands and overwrite it.
  // A request that stalls is held until taken, also across a stop.
  // A gathering GEMM loads a slice only once its whole slot is in the buffer.
  assign slice_present = !job_i.gather || {gather_words_i, 8'd0} >= load_slot_end_q;
  assign slice_last_chunk = load_slice_chunk_q == job_i.slice_chunks - 1'b1;
  assign abuf_req_valid_o = load_held_q || (load_active_q && !block_valid_q[load_block_q]
                            && !block_loading_q[load_block_q] && load_tag_ready && !stop_i
                            && slice_present);
  assign abuf_req_row_o = load_addr_q[BufAddrBits-1-:BufRowBits];
  assign abuf_req_banks_o = 8'h03 << {load_addr_q[7:6], 1'b0};
  assign load_fire = abuf_req_valid_o && abuf_req_ready_i;

  assign load_tag_in = '{block: load_block_q, row: load_row_q, slot: load_addr_q[7:6]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_active_q     <= 1'b0;
      load_row_q        <= '0;
      load_chunk_q      <= '0;
      load_tile_q       <= '0;
      load_block_q      <= 1'b0;
      load_addr_q       <= '0;
      load_chunk_addr_q <= '0;
    end else if (start_i) begin
      load_active_q     <= !job_i.is_mode || (job_i.k != '0);
      load_row_q        <= '0;
      load_chunk_q      <= '0;
      load_tile_q       <= '0;
      load_block_q      <= 1'b0;
      load_addr_q       <= '0;
      load_chunk_addr_q <= '0;
    end else if (stop_i) begin
      load_active_q <= 1'b0;
    end else if (load_fire) begin
      if (load_row_q != job_i.m - 1'b1) begin
        load_row_q  <= load_row_q + 1'b1;
        load_addr_q <= load_addr_q + BufAddrBits'(job_i.x_row_bytes);
      end else if (job_i.ktiled) begin
        load_row_q <= '0;
        if (!load_pass_end) begin
          load_block_q      <= 1'b1;
          load_chunk_addr_q <= load_chunk_addr_q + BufAddrBits'(ChunkBytes);
          load_addr_q       <= load_chunk_addr_q + BufAddrBits'(ChunkBytes);
        end else begin
          load_block_q <= 1'b0;
          if (load_ktile_q != job_i.ktiles - 1'b1) begin
            load_chunk_addr_q <= (load_kpos_q + SeqKBits'(job_i.tile_cols))
                                 & ~BufAddrBits'(ChunkBytes - 1);
            load_addr_q       <= (load_kpos_q + SeqKBits'(job_i.tile_cols))
                                 & ~BufAddrBits'(ChunkBytes - 1);
          end else begin
            load_chunk_addr_q <= '0;
            load_addr_q       <= '0;
            load_tile_q       <= load_tile_q + 1'b1;
            if (load_tile_q == job_i.feed_tiles - 1'b1) begin
              load_active_q <= 1'b0;
            end
          end
        end
      end else begin
        load_row_q   <= '0;
        load_block_q <= !load_block_q;
        if (load_chunk_q != job_i.chunks - 1'b1 && job_i.gather && slice_last_chunk) begin
          load_chunk_q      <= load_chunk_q + 1'b1;
          load_chunk_addr_q <= BufAddrBits'(load_slot_end_q);
          load_addr_q       <= BufAddrBits'(load_slot_end_q);
        end else if (load_chunk_q != job_i.chunks - 1'b1) begin
          load_chunk_q      <= load_chunk_q + 1'b1;
          load_chunk_addr_q <= load_chunk_addr_q + BufAddrBits'(ChunkBytes);
          load_addr_q       <= load_chunk_addr_q + BufAddrBits'(ChunkBytes);
        end else begin
          load_chunk_q      <= '0;
          load_chunk_addr_q <= '0;
          load_addr_q       <= '0;
          load_tile_q       <= load_tile_q + 1'b1;
          if (!job_i.stream_x || load_tile_q == job_i.tiles - 1'b1) begin
            load_active_q <= 1'b0;
          end
        end
      end
    end
  end

  // K tile of the pass being loaded, whose window takes two chunks only at C = 128
  assign load_pass_end = load_block_q || job_i.tile_cols != 8'(2 * ChunkBytes)
                         || load_kpos_q + SeqKBits'(ChunkBytes) >= job_i.k;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_ktile_q <= '0;
      load_kpos_q  <= '0;
    end else if (start_i) begin
      load_ktile_q <= '0;
      load_kpos_q  <= '0;
    end else if (load_fire && load_row_q == job_i.m - 1'b1 && job_i.ktiled && load_pass_end) begin
      if (load_ktile_q != job_i.ktiles - 1'b1) begin
        load_ktile_q <= load_ktile_q + 1'b1;
        load_kpos_q  <= load_kpos_q + SeqKBits'(job_i.tile_cols);
      end else begin
        load_ktile_q <= '0;
        load_kpos_q  <= '0;
      end
    end
  end

  // slot of the slice being loaded, from slot 0 at every tile
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_slice_chunk_q <= '0;
      load_slot_end_q    <= '0;
    end else if (start_i || (load_fire && load_row_q == job_i.m - 1'b1
                             && load_chunk_q == job_i.chunks - 1'b1)) begin
      load_slice_chunk_q <= '0;
      load_slot_end_q    <= job_i.slot_bytes;
    end else if (load_fire && load_row_q == job_i.m - 1'b1) begin
      load_slice_chunk_q <= slice_last_chunk ? '0 : load_slice_chunk_q + 1'b1;
      if (slice_last_chunk) begin
        load_slot_end_q <= load_slot_end_q + job_i.slot_bytes;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_held_q <= 1'b0;
    end else begin
      load_held_q <= abuf_req_valid_o && !abuf_req_ready_i;
    end
  end

  gn_fifo #(
      .T    (load_tag_t),
      .Depth(4)
  ) u_load_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (load_fire),
      .in_ready_o (load_tag_ready),
      .in_i       (load_tag_in),
      .out_valid_o(load_tag_valid),
      .out_ready_i(abuf_rsp_valid_i),
      .out_o      (load_tag_out),
      .count_o    ()
  );

  always_ff @(posedge clk_i) begin
    if (abuf_rsp_valid_i) begin
      window_q[load_tag_out.block][load_tag_out.row] <=
          abuf_rsp_rdata_i[load_tag_out.slot*ChunkBits+:ChunkBits];
    end
  end

  always_comb begin
    block_set = '0;
    if (abuf_rsp_valid_i && load_tag_out.row == job_i.m - 1'b1) begin
      block_set[load_tag_out.block] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_valid_q   <= '0;
      block_loading_q <= '0;
    end else if (start_i || step_stop) begin
      block_valid_q   <= '0;
      block_loading_q <= '0;
    end else begin
      block_valid_q <= (block_valid_q & ~block_clear) | block_set;
      for (int unsigned b = 0; b < 2; b++) begin
        if (load_fire && load_block_q == 1'(b) && load_row_q == job_i.m - 1'b1) begin
          block_loading_q[b] <= 1'b1;
        end else if (block_set[b]) begin
          block_loading_q[b] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Weight FIFO reads
  // ==========================================================================

  logic                          read_active_q;
  logic       [ SeqTileBits-1:0] read_tile_q;
  logic       [SeqBlockBits-1:0] read_block_q;
  logic       [             1:0] read_index_q;
  logic       [WfifoRowBits-1:0] read_row_q;
  logic       [             2:0] read_panels;
  logic       [SeqKtileBits-1:0] read_ktile_q;
  logic       [SeqBlockBits-1:0] read_base_q;
  logic       [SeqBlockBits-1:0] read_blocks;
  logic                          read_last_ktile;
  logic                          rows_ready;
  logic                          read_fire;
  logic                          read_held_q;
  logic                          pending_q;
  read_meta_t                    pending_meta_q;
  logic       [             1:0] entry_count;
  logic                          entry_valid;
  logic                          entry_pop;
  entry_t                        entry_in;
  entry_t                        entry;
  logic       [             1:0] rot_log2;
  logic       [             2:0] steps_log2;

  // A weight burst holds one block of a panel, word w of burst g of the block in macro
  // (w + g*8/G) mod 8. A read takes 8/G words of every panel, and a word holds WordSteps steps.
  assign rot_log2 = 2'(3'd3 - {1'b0, job_i.groups_log2});
  assign steps_log2 = 3'(rot_log2) + 3'(WordStepsLog2);
  assign read_last_ktile = read_ktile_q == job_i.ktiles - 1'b1;
  assign read_panels = (job_i.is_mode ? read_last_ktile : read_tile_q == job_i.feed_tiles - 1'b1)
                       ? job_i.feed_last_panels : job_i.groups;
  assign read_blocks = (read_tile_q == job_i.feed_tiles - 1'b1) ? job_i.last_blocks
                       : job_i.tile_blocks;

  always_comb begin
    rows_ready = 1'b1;
    for (int unsigned g = 0; g < MaxGroups; g++) begin
      if (3'(g) < read_panels && !wf_row_valid_i[read_row_q+WfifoRowBits'(g)]) begin
        rows_ready = 1'b0;
      end
    end
  end

  // macro q holds word (q - index*8/G) mod 8 of the block for panel that / (8/G)
  always_comb begin
    for (int unsigned q = 0; q < WfifoMacros; q++) begin
      logic [2:0] offset;
      logic [2:0] panel;
      offset = 3'(q) - ({1'b0, read_index_q} << rot_log2);
      panel = offset >> rot_log2;
      wf_rd_addr_o[q] = read_row_q + ((panel < read_panels) ? WfifoRowBits'(panel) : '0);
    end
  end

  // a stalled read is held across a stop and dropped only by a FIFO clear
  assign wf_rd_valid_o = read_held_q || (read_active_q && rows_ready && !stop_i
                         && ({1'b0, entry_count} + 3'(pending_q) < 3'd2));
  assign read_fire = wf_rd_valid_o && wf_rd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_active_q <= 1'b0;
      read_tile_q   <= '0;
      read_block_q  <= '0;
      read_index_q  <= '0;
      read_row_q    <= '0;
      read_ktile_q  <= '0;
      read_base_q   <= '0;
    end else if (wf_clear_i) begin
      read_active_q <= 1'b0;
      read_row_q    <= '0;
    end else if (start_i) begin
      read_active_q <= 1'b1;
      read_tile_q   <= '0;
      read_block_q  <= '0;
      read_index_q  <= '0;
      read_ktile_q  <= '0;
      read_base_q   <= '0;
    end else if (stop_i) begin
      read_active_q <= 1'b0;
    end else if (read_fire) begin
      if (read_index_q != 2'(job_i.groups - 1'b1)) begin
        read_index_q <= read_index_q + 1'b1;
      end else begin
        read_index_q <= '0;
        read_row_q   <= read_row_q + WfifoRowBits'(read_panels);
        if (read_block_q != read_blocks - 1'b1) begin
          read_block_q <= read_block_q + 1'b1;
        end else if (!read_last_ktile) begin
          read_block_q <= '0;
          read_ktile_q <= read_ktile_q + 1'b1;
        end else begin
          read_block_q <= '0;
          read_ktile_q <= '0;
          read_tile_q  <= read_tile_q + 1'b1;
          if (job_i.ktiled) begin
            read_base_q <= read_base_q + job_i.tile_blocks;
          end
          if (read_tile_q == job_i.feed_tiles - 1'b1) begin
            read_active_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_held_q <= 1'b0;
    end else begin
      read_held_q <= wf_rd_valid_o && !wf_rd_ready_i && !wf_clear_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (stop_i || wf_clear_i) begin
      pending_q <= 1'b0;
    end else if (read_fire) begin
      pending_q <= 1'b1;
    end else if (wf_rdata_valid_i) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_fire) begin
      pending_meta_q <= '{
          tile: read_tile_q,
          block: read_base_q + read_block_q,
          index: read_index_q,
          panels: read_panels,
          last_of_block: read_index_q == 2'(job_i.groups - 1'b1),
          acc: read_ktile_q != '0,
          fin: read_last_ktile
      };
    end
  end

  // released rows are held in the entry, so nothing reads them again
  assign wf_release_o = wf_rdata_valid_i && pending_q && pending_meta_q.last_of_block;
  assign wf_release_rows_o = {1'b0, pending_meta_q.panels};
  assign ecc_error_o       = (wf_rdata_valid_i && pending_q && wf_rdata_double_i)
                             || (abuf_rsp_valid_i && abuf_rsp_double_i);

  assign entry_in = '{meta: pending_meta_q, data: wf_rdata_i};

  gn_fifo #(
      .T    (entry_t),
      .Depth(2)
  ) u_entries (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (step_stop || wf_clear_i),
      .in_valid_i (wf_rdata_valid_i && pending_q && !stop_i),
      .in_ready_o (),
      .in_i       (entry_in),
      .out_valid_o(entry_valid),
      .out_ready_i(entry_pop),
      .out_o      (entry),
      .count_o    (entry_count)
  );

  // ==========================================================================
  // Stationary load
  // ==========================================================================

  logic                    stat_active_q;
  logic                    stat_done_q;
  logic [    StatBits-1:0] stat_count_q;
  logic                    stat_blocks_ready;
  logic                    stat_held_q;
  logic                    stat_fire;
  logic                    stat_pass_end;
  logic                    shadow_full_q;
  logic [SeqKtileBits-1:0] stat_ktile_q;
  logic [ SeqTileBits-1:0] stat_tile_q;
  logic [    SeqKBits-1:0] stat_kpos_q;
  logic                    stat_two_chunks;
  logic                    stat_stop;
  logic                    swap_fire;

  // the shadow registers take the next K tile once the previous swap has emptied them
  assign stat_two_chunks = job_i.ktiled ? job_i.tile_cols == 8'(2 * ChunkBytes)
                                          && stat_kpos_q + SeqKBits'(ChunkBytes) < job_i.k
                                        : job_i.chunks >= 2;
  assign stat_blocks_ready = block_valid_q[0] && (!stat_two_chunks || block_valid_q[1]);
  assign stat_valid_o = stat_held_q || (stat_active_q && !shadow_full_q && stat_blocks_ready
                                        && !stop_i);
  assign stat_fire = stat_valid_o && stat_ready_i;
  assign stat_pass_end = stat_fire && stat_count_q == StatBits'(Dim - 1);

  // a stop clears the stationary state only once no load is held, because stat_o follows it
  assign stat_stop = stop_i && !stat_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_held_q <= 1'b0;
    end else begin
      stat_held_q <= stat_valid_o && !stat_ready_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_active_q <= 1'b0;
      stat_done_q   <= 1'b0;
      stat_count_q  <= '0;
    end else if (start_i) begin
      stat_active_q <= job_i.is_mode;
      stat_done_q   <= 1'b0;
      stat_count_q  <= '0;
    end else if (stat_stop) begin
      stat_active_q <= 1'b0;
    end else if (stat_fire) begin
      stat_count_q <= stat_count_q + 1'b1;
      if (stat_pass_end) begin
        stat_active_q <= job_i.ktiled && !(stat_ktile_q == job_i.ktiles - 1'b1
                                           && stat_tile_q == job_i.feed_tiles - 1'b1);
        stat_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_full_q <= 1'b0;
      stat_ktile_q  <= '0;
      stat_tile_q   <= '0;
      stat_kpos_q   <= '0;
    end else if (start_i || stat_stop) begin
      shadow_full_q <= 1'b0;
      stat_ktile_q  <= '0;
      stat_tile_q   <= '0;
      stat_kpos_q   <= '0;
    end else begin
      if (stat_pass_end) begin
        shadow_full_q <= 1'b1;
      end else if (swap_fire) begin
        shadow_full_q <= 1'b0;
      end
      if (stat_pass_end && job_i.ktiled) begin
        if (stat_ktile_q != job_i.ktiles - 1'b1) begin
          stat_ktile_q <= stat_ktile_q + 1'b1;
          stat_kpos_q  <= stat_kpos_q + SeqKBits'(job_i.tile_cols);
        end else begin
          stat_ktile_q <= '0;
          stat_kpos_q  <= '0;
          stat_tile_q  <= stat_tile_q + 1'b1;
        end
      end
    end
  end

  // physical row r = g*R + m takes X[m, kpos + g*Dim + Dim-1-count]
  always_comb begin
    for (int unsigned r = 0; r < Dim; r++) begin
      logic [SeqRowBits-1:0] row;
      logic [           7:0] col;
      row = SeqRowBits'(r) & ((SeqRowBits'(1) << job_i.rows_log2) - 1'b1);
      col = 8'((r >> job_i.rows_log2) * Dim) + 8'(Dim - 1) - 8'(stat_count_q)
            + 8'(stat_kpos_q[5:0]);
      if (row < job_i.m && stat_kpos_q + SeqKBits'(col) - SeqKBits'(stat_kpos_q[5:0]) < job_i.k)
      begin
        stat_o[r*8+:8] = window_q[col[6]][row[$clog2(Dim)-1:0]][col[5:0]*8+:8];
      end else begin
        stat_o[r*8+:8] = '0;
      end
    end
  end

  // ==========================================================================
  // Step issue
  // ==========================================================================

  logic [SubstepBits-1:0] substep_q;
  logic [  SeqTileBits:0] slots_freed_q;
  logic                   is_slot_ok;
  logic [            1:0] is_gap_q;
  logic                   pass_first;
  logic [   SeqKBits-1:0] step_k;
  logic                   step_real;
  logic                   step_block;
  logic                   consume_block_q;
  logic                   operands_ready;
  logic                   step_fire;
  logic                   step_advance;
  logic                   chunk_end;

  assign step_k = (SeqKBits'(entry.meta.block) << BlockLog2)
                  + (SeqKBits'(entry.meta.index) << steps_log2) + SeqKBits'(substep_q);
  assign step_real = step_k < job_i.span_valid;
  assign step_block = job_i.stream_x ? consume_block_q : step_k[6];
  assign pass_first = job_i.ktiled ? (step_k & SeqKBits'(job_i.tile_cols - 1'b1)) == '0
                                    : step_k == '0;
  assign operands_ready = job_i.is_mode ? (pass_first ? shadow_full_q : stat_done_q) && is_slot_ok
                                          && is_gap_q == '0
                          : block_valid_q[step_block];
  assign swap_fire = step_fire && job_i.is_mode && pass_first;
  // A step that stalls stays offered until taken, also across a stop, so its entry,
  // position and activation block are kept until then.
  // A held step is dropped by a stop in a closed cycle, because a critical
  // gate stays closed and the drain would otherwise wait for it forever.
  assign step_drop = stop_i && !open_i;
  assign step_held = step_held_q && !step_drop;
  assign step_stop = stop_i && !step_held;
  assign step_valid_o = step_held || (entry_valid && step_real && operands_ready && !stop_i);
  assign step_fire = step_valid_o && step_ready_i;
  assign step_advance = entry_valid && !step_stop && (step_fire || !step_real);
  assign entry_pop = step_advance && (substep_q == SubstepBits'((1 << steps_log2) - 1));
  assign chunk_end = step_k[5:0] == 6'h3F || step_k == job_i.span_valid - 1'b1;

  always_comb begin
    block_clear = '0;
    if (step_fire && !job_i.is_mode && job_i.stream_x && chunk_end) begin
      block_clear[consume_block_q] = 1'b1;
    end
    if (stat_pass_end && job_i.ktiled) begin
      block_clear = 2'b11;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_held_q <= 1'b0;
    end else begin
      step_held_q <= step_valid_o && !step_ready_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      substep_q       <= '0;
      consume_block_q <= 1'b0;
    end else if (start_i || step_stop) begin
      substep_q       <= '0;
      consume_block_q <= 1'b0;
    end else begin
      if (entry_pop) begin
        substep_q <= '0;
      end else if (step_advance) begin
        substep_q <= substep_q + 1'b1;
      end
      if (|block_clear) begin
        consume_block_q <= !consume_block_q;
      end
    end
  end

  // Input-stationary results cannot stall, so a step waits for its result slot and keeps
  // the spacing that holds the results within the buffer rate.
  assign is_slot_ok = (SeqTileBits + 1)'(step_k >> (DimLog2 + 32'(job_i.groups_log2)))
                      < slots_freed_q + (SeqTileBits + 1)'(AccSlots);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_freed_q <= '0;
      is_gap_q      <= '0;
    end else if (start_i || step_stop) begin
      slots_freed_q <= '0;
      is_gap_q      <= '0;
    end else begin
      if (slot_free_i) begin
        slots_freed_q <= slots_freed_q + 1'b1;
      end
      if (step_fire && job_i.is_mode) begin
        is_gap_q <= job_i.step_gap;
      end else if (is_gap_q != '0) begin
        is_gap_q <= is_gap_q - 1'b1;
      end
    end
  end

  // panel g of this step sits in macro (step / WordSteps + g*8/G) mod 8
  always_comb begin
    for (int unsigned g = 0; g < MaxGroups; g++) begin
      logic [2:0] macro;
      logic [WordStepsLog2:0] part;
      macro = 3'(step_k >> WordStepsLog2) + (3'(g) << rot_log2);
      part  = (WordStepsLog2 + 1)'(step_k) & (WordStepsLog2 + 1)'(WordSteps - 1);
      if (3'(g) < entry.meta.panels) begin
        step_w_o[g*Dim*8+:Dim*8] = entry.data[macro*WordBits+part*Dim*8+:Dim*8];
      end else begin
        step_w_o[g*Dim*8+:Dim*8] = '0;
      end
    end
  end

  // IS steps take their activations from the stationary registers, so their input is
  // held at zero. The window is refilled for the next K tile while a step can still wait.
  always_comb begin
    for (int unsigned m = 0; m < Dim; m++) begin
      if (!job_i.is_mode && SeqRowBits'(m) < job_i.m) begin
        step_a_o[m*8+:8] = window_q[step_block][m][step_k[5:0]*8+:8];
      end else begin
        step_a_o[m*8+:8] = '0;
      end
    end
  end

  assign step_ctl_o = '{
          shape: job_i.shape,
          is_mode: job_i.is_mode,
          fp8: job_i.fp8,
          first: pass_first,
          last: step_k == job_i.span_valid - 1'b1,
          tag:
          job_i.is_mode
          ?
          {entry.meta.fin, entry.meta.acc, step_k[TagAccBit-1:0]}
          : 16'(
          entry.meta.tile
          )
      };

  // ==========================================================================
  // Status
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
    end else if (stop_i || done_o) begin
      active_q <= 1'b0;
    end
  end

  assign done_o = active_q && !read_active_q && !pending_q && !entry_valid;

  // activations present while the next weight rows are missing from the FIFO
  assign wait_weight_o = active_q && read_active_q && !rows_ready && !entry_valid && !pending_q
                         && (job_i.is_mode ? stat_done_q : (|block_valid_q));
  assign busy_o = active_q || load_tag_valid || pending_q || load_held_q || read_held_q
                  || step_held_q || stat_held_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_dim_supported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> Dim inside {8, 16, 32});

  a_entry_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wf_rdata_valid_i && pending_q && !stop_i |-> entry_count < 2);

  a_rdata_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wf_rdata_valid_i |-> pending_q || $past(
      stop_i || wf_clear_i
  ));

  a_block_not_overwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abuf_rsp_valid_i && !stop_i |-> !block_valid_q[load_tag_out.block]);

  a_load_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abuf_rsp_valid_i |-> load_tag_valid);

  a_step_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_valid_o && !step_ready_i |=> step_drop || (step_valid_o && $stable(
      step_ctl_o
  ) && $stable(
      step_w_o
  ) && $stable(
      step_a_o
  )));

  a_stat_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stat_valid_o && !stat_ready_i |=> stat_valid_o && $stable(
      stat_o
  ));

  a_stat_before_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_valid_o && job_i.is_mode |-> stat_done_q);
`endif

endmodule
