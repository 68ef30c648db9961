// ============================================================================
// gn_pu_gather.sv : GEMM activation slices over the ring
// ============================================================================

module gn_pu_gather
  import gn_pkg::*;
  import gn_seq_pkg::*;
#(
    parameter gn_cfg_t Cfg = GnCfgFull,

    localparam int unsigned Banks     = BufBanks,
    localparam int unsigned RowBits   = BufRowDataBits,
    localparam int unsigned RowIdBits = $clog2(Cfg.abuf_bytes / (BufRowDataBits / 8)),
    localparam int unsigned WordBits  = RowIdBits + 1,
    localparam int unsigned FlitBits  = 13,
    localparam int unsigned Slots     = MaxPu
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              clear_i,
    input  logic                              start_i,
    input  logic                              start_cancelled_i,
    input  logic          [             31:0] seq_i,
    input  logic          [             15:0] rows_i,
    input  logic          [             15:0] width_i,
    input  logic          [LinkBlockBits-1:0] steps_i,
    input  logic                              cancel_i,
    input  logic          [             31:0] cancel_seq_i,
    input  logic                              own_ready_i,
    input  logic                              stop_i,
    input  logic                              seq_event_i,
    input  logic                              evt_taken_i,
    output logic          [     WordBits-1:0] words_o,
    output logic                              failed_o,
    output gn_err_e                           err_code_o,
    output logic                              busy_o,
    output logic                              src_valid_o,
    input  logic                              src_ready_i,
    output gn_link_flit_t                     src_flit_o,
    input  logic                              sink_valid_i,
    output logic                              sink_ready_o,
    input  gn_link_flit_t                     sink_flit_i,
    output logic                              req_valid_o,
    input  logic                              req_ready_i,
    output logic                              req_write_o,
    output logic          [    RowIdBits-1:0] req_row_o,
    output logic          [        Banks-1:0] req_banks_o,
    output logic          [     BufLanes-1:0] req_lanes_o,
    output logic          [      RowBits-1:0] req_wdata_o,
    input  logic                              rsp_valid_i,
    input  logic          [      RowBits-1:0] rsp_rdata_i,
    input  logic                              rsp_double_i
);

  localparam int unsigned WordFlits = RowBits / LinkDataBits;
  localparam int unsigned OutWords  = 2;

  typedef logic [WordBits-1:0] word_t;
  typedef logic [FlitBits-1:0] flit_count_t;

  // ==========================================================================
  // Item, block geometry and poison state
  // ==========================================================================

  logic                                  active_q;
  logic                                  poison_all_q;
  logic                                  own_ready_q;
  logic                                  own_failed_q;
  logic                                  failed_q;
  gn_err_e                               err_code_q;
  logic        [                   31:0] seq_q;
  logic        [      LinkBlockBits-1:0] steps_q;
  flit_count_t                           block_flits_q;
  word_t                                 block_words_q;
  word_t                                 total_words_q;
  logic        [                    2:0] tail_flits_q;
  logic        [              Slots-1:0] slot_poison_q;
  flit_count_t [              Slots-1:0] slot_poison_from_q;
  flit_count_t                           block_flits;
  word_t                                 block_words;
  logic                                  cancel_hit;
  logic                                  poison_in;
  logic                                  ecc_error;
  logic                                  done;
  logic        [      LinkBlockBits-1:0] sink_slot;
  flit_count_t                           sink_flit_q;
  logic        [      LinkBlockBits-1:0] sink_blocks_q;

  // M rows of Ks bytes, Ks a multiple of 64, so every row is whole flits
  assign block_flits = flit_count_t'(rows_i[5:0]) * flit_count_t'(width_i[13:6]);
  assign block_words = word_t'((block_flits + flit_count_t'(WordFlits - 1)) >> $clog2(WordFlits));

  assign cancel_hit = cancel_i && seq_at_or_after(seq_q, cancel_seq_i);
  assign sink_slot = sink_blocks_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      poison_all_q  <= 1'b0;
      own_ready_q   <= 1'b0;
      own_failed_q  <= 1'b0;
      failed_q      <= 1'b0;
      err_code_q    <= ErrNone;
      seq_q         <= '0;
      steps_q       <= '0;
      block_flits_q <= '0;
      block_words_q <= '0;
      total_words_q <= '0;
      tail_flits_q  <= '0;
      slot_poison_q <= '0;
    end else if (clear_i) begin
      active_q      <= 1'b0;
      poison_all_q  <= 1'b0;
      own_ready_q   <= 1'b0;
      own_failed_q  <= 1'b0;
      failed_q      <= 1'b0;
      slot_poison_q <= '0;
    end else if (start_i) begin
      active_q      <= 1'b1;
      poison_all_q  <= start_cancelled_i;
      own_ready_q   <= 1'b0;
      own_failed_q  <= 1'b0;
      failed_q      <= 1'b0;
      err_code_q    <= ErrNone;
      seq_q         <= seq_i;
      steps_q       <= steps_i;
      block_flits_q <= block_flits;
      block_words_q <= block_words;
      total_words_q <= word_t'(steps_i) * block_words;
      tail_flits_q  <= 3'(block_flits - ((flit_count_t'(block_words) - 1'b1) << $clog2(WordFlits)));
      slot_poison_q <= '0;
    end else if (evt_taken_i && !active_q) begin
      failed_q <= 1'b0;
    end else if (active_q) begin
      if (done) begin
        active_q <= 1'b0;
      end
      if (own_ready_i && !own_failed_q) begin
        own_ready_q <= 1'b1;
      end
      // the item stopped before its own slice landed, so slot 0 goes out poisoned
      if ((stop_i || seq_event_i) && !own_ready_q && !own_ready_i) begin
        own_failed_q <= 1'b1;
      end
      if (cancel_hit || ecc_error) begin
        poison_all_q <= 1'b1;
      end
      if (poison_in && !slot_poison_q[sink_slot]) begin
        slot_poison_q[sink_slot] <= 1'b1;
      end
      if ((poison_in || ecc_error) && !failed_q) begin
        failed_q   <= 1'b1;
        err_code_q <= ecc_error ? ErrEccUncorr : ErrLinkPoison;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (poison_in && !slot_poison_q[sink_slot]) begin
      slot_poison_from_q[sink_slot] <= sink_flit_q;
    end
  end

  // ==========================================================================
  // Sink, four flits to a word, slots in arrival order after the own slice
  // ==========================================================================

  logic   [WordFlits-2:0][LinkDataBits-1:0] assembly_q;
  logic   [         1:0]                    assembly_count_q;
  logic                                     write_pending_q;
  logic   [   RowBits-1:0]                  write_data_q;
  word_t                                    sink_words_q;
  logic                                     sink_done;
  logic                                     sink_take;
  logic                                     word_end;
  logic                                     block_end;
  logic                                     write_grant;
  logic   [   RowBits-1:0]                  word;

  assign sink_done = sink_blocks_q == steps_q;
  // A flit that would end a word waits while the word before is still to be
  // written, so the ready comes from flops only.
  assign sink_ready_o = active_q && !sink_done && (poison_all_q || !write_pending_q || !word_end);
  assign sink_take = sink_valid_i && sink_ready_o;
  assign poison_in = sink_take && sink_flit_i.poison && !poison_all_q;
  assign block_end = sink_flit_q == block_flits_q - 1'b1;
  assign word_end = assembly_count_q == 2'(WordFlits - 1) || block_end;

  // a block end leaves the upper flits of its last word undefined, because the slots are private
  always_comb begin
    word = {sink_flit_i.data, assembly_q};
    for (int unsigned flit = 0; flit < WordFlits - 1; flit++) begin
      if (assembly_count_q == 2'(flit)) begin
        word[LinkDataBits*flit+:LinkDataBits] = sink_flit_i.data;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      assembly_count_q <= '0;
      write_pending_q  <= 1'b0;
      sink_words_q     <= '0;
      sink_flit_q      <= '0;
      sink_blocks_q    <= '0;
    end else if (clear_i || start_i) begin
      assembly_count_q <= '0;
      write_pending_q  <= 1'b0;
      sink_words_q     <= '0;
      sink_flit_q      <= '0;
      sink_blocks_q    <= '0;
    end else begin
      if (write_grant) begin
        write_pending_q <= 1'b0;
        sink_words_q    <= sink_words_q + 1'b1;
      end
      if (sink_take) begin
        assembly_count_q <= word_end ? '0 : assembly_count_q + 1'b1;
        sink_flit_q      <= block_end ? '0 : sink_flit_q + 1'b1;
        if (block_end) begin
          sink_blocks_q <= sink_blocks_q + 1'b1;
        end
        if (word_end && !poison_all_q) begin
          write_pending_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sink_take) begin
      if (word_end) begin
        write_data_q <= word;
      end else begin
        assembly_q[assembly_count_q] <= sink_flit_i.data;
      end
    end
  end

  // words present in order: the own slice once it has landed, then the sink's
  assign words_o = own_ready_q ? block_words_q + sink_words_q : '0;

  // ==========================================================================
  // Source, each word read once it is present
  // ==========================================================================

  word_t                          read_q;
  word_t                          read_in_block_q;
  word_t                          read_limit;
  logic        [             1:0] in_flight_q;
  logic        [             1:0] out_flit_q;
  flit_count_t                    src_flit_q;
  logic        [LinkBlockBits-1:0] src_blocks_q;
  logic                           src_done;
  logic                           src_take;
  logic                           src_block_end;
  logic                           src_dataless;
  logic                           src_poison;
  logic                           read_issue;
  logic                           read_grant;
  logic                           read_tail;
  logic        [       Banks-1:0] read_banks;
  logic                           word_pop;
  logic        [             1:0] out_count;
  logic        [     RowBits-1:0] out_word;
  logic                           out_word_valid;
  logic                           out_room;

  assign src_done = src_blocks_q == steps_q;
  assign src_block_end = src_flit_q == block_flits_q - 1'b1;

  // slot 0 of a failed own read and every flit of a cancelled item go out without data
  assign src_dataless = poison_all_q || (src_blocks_q == '0 && own_failed_q);
  assign src_poison = src_dataless || (slot_poison_q[src_blocks_q]
                                       && src_flit_q >= slot_poison_from_q[src_blocks_q]);

  assign read_limit = (own_ready_q || own_failed_q) ? block_words_q + sink_words_q : '0;
  assign read_issue = active_q && !poison_all_q && read_q < read_limit && read_q < total_words_q
                      && 3'(in_flight_q) + 3'(out_count) < 3'(OutWords);
  assign read_tail = read_in_block_q == block_words_q - 1'b1;

  // the last word of a block names only the banks of its flits, two banks a flit
  always_comb begin
    read_banks = '1;
    if (read_tail) begin
      read_banks = Banks'((16'd1 << {tail_flits_q, 1'b0}) - 1'b1);
    end
  end

  always_comb begin
    src_flit_o           = '0;
    src_flit_o.lane_mask = '1;
    src_flit_o.last      = src_block_end;
    src_flit_o.poison    = src_poison;
    src_flit_o.data      = out_word[LinkDataBits*32'(out_flit_q)+:LinkDataBits];
    src_valid_o          = active_q && !src_done && (src_dataless || out_word_valid);
  end

  assign src_take = src_valid_o && src_ready_i;
  assign word_pop = src_take && !src_dataless && (out_flit_q == 2'(WordFlits - 1) || src_block_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q          <= '0;
      read_in_block_q <= '0;
      in_flight_q     <= '0;
      out_flit_q      <= '0;
      src_flit_q      <= '0;
      src_blocks_q    <= '0;
    end else if (clear_i || start_i) begin
      read_q          <= '0;
      read_in_block_q <= '0;
      in_flight_q     <= '0;
      out_flit_q      <= '0;
      src_flit_q      <= '0;
      src_blocks_q    <= '0;
    end else begin
      // slot 0 is never read when the own slice failed
      if (own_failed_q && read_q < block_words_q) begin
        read_q <= block_words_q;
      end else if (read_grant) begin
        read_q          <= read_q + 1'b1;
        read_in_block_q <= read_tail ? '0 : read_in_block_q + 1'b1;
      end
      case ({
        read_grant, rsp_valid_i
      })
        2'b10:   in_flight_q <= in_flight_q + 1'b1;
        2'b01:   in_flight_q <= in_flight_q - 1'b1;
        default: in_flight_q <= in_flight_q;
      endcase
      if (src_take) begin
        out_flit_q <= (out_flit_q == 2'(WordFlits - 1) || src_block_end) ? '0 : out_flit_q + 1'b1;
        src_flit_q <= src_block_end ? '0 : src_flit_q + 1'b1;
        if (src_block_end) begin
          src_blocks_q <= src_blocks_q + 1'b1;
        end
      end
    end
  end

  gn_fifo #(
      .T    (logic [RowBits-1:0]),
      .Depth(OutWords)
  ) u_words (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i || start_i),
      .in_valid_i (rsp_valid_i),
      .in_ready_o (out_room),
      .in_i       (rsp_rdata_i),
      .out_valid_o(out_word_valid),
      .out_ready_i(word_pop),
      .out_o      (out_word),
      .count_o    (out_count)
  );

  assign ecc_error = rsp_valid_i && rsp_double_i && active_q && !poison_all_q;

  // ==========================================================================
  // Buffer port, the sink first, a stalled request held
  // ==========================================================================

  logic               held_q;
  logic               held_write_q;
  word_t              held_row_q;
  logic [Banks-1:0]   held_banks_q;
  logic               pick_write;
  word_t              pick_row;
  logic [Banks-1:0]   pick_banks;

  always_comb begin
    if (held_q) begin
      pick_write = held_write_q;
      pick_row   = held_row_q;
      pick_banks = held_banks_q;
    end else if (write_pending_q) begin
      pick_write = 1'b1;
      pick_row   = block_words_q + sink_words_q;
      pick_banks = '1;
    end else begin
      pick_write = 1'b0;
      pick_row   = read_q;
      pick_banks = read_banks;
    end
  end

  assign req_valid_o = held_q || write_pending_q || read_issue;
  assign req_write_o = pick_write;
  assign req_row_o = pick_row[RowIdBits-1:0];
  assign req_banks_o = pick_banks;
  assign req_lanes_o = '1;
  // a held read keeps its request stable while the sink assembles the next word
  assign req_wdata_o = pick_write ? write_data_q : '0;
  assign write_grant = req_valid_o && req_ready_i && pick_write;
  assign read_grant = req_valid_o && req_ready_i && !pick_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= 1'b0;
      held_write_q <= 1'b0;
      held_row_q   <= '0;
      held_banks_q <= '0;
    end else begin
      held_q       <= req_valid_o && !req_ready_i;
      held_write_q <= pick_write;
      held_row_q   <= pick_row;
      held_banks_q <= pick_banks;
    end
  end

  // ==========================================================================
  // End and outputs
  // ==========================================================================

  assign done = src_done && sink_done && !write_pending_q && !held_q && in_flight_q == '0;
  assign busy_o = active_q;
  assign failed_o = failed_q;
  assign err_code_o = err_code_q;

  logic unused_bits;
  assign unused_bits = ^{rows_i[15:6], width_i[15:14], width_i[5:0], sink_flit_i.op, sink_flit_i.epoch,
                         sink_flit_i.stream, sink_flit_i.lane_mask, sink_flit_i.last};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_start_while_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q);

  a_word_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> out_room);

  a_rows_in_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_o |-> 32'(pick_row) < 32'(1 << RowIdBits));

  a_sink_within_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_pending_q |-> sink_words_q < total_words_q);

  a_flit_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sink_take |-> sink_flit_i.lane_mask == '1 && sink_flit_i.last == block_end);

  a_source_has_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      src_take && !src_dataless |-> out_word_valid);

  a_read_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_grant |-> read_q < read_limit);

  a_steps_fit_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q |-> 32'(steps_q) < Slots);

  a_sink_within_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sink_take |-> sink_blocks_q < steps_q);

  a_sink_idle_between_items :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_o |-> !sink_ready_o);
`endif

endmodule
