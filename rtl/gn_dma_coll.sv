// ============================================================================
// gn_dma_coll.sv : collective block reads and their flit streams
// ============================================================================

module gn_dma_coll #(
    parameter type req_t   = gn_pkg::gn_coll_rd_t,
    parameter type flit_t  = gn_pkg::gn_link_flit_t,
    parameter type burst_t = gn_dma_pkg::gn_dma_burst_t,

    localparam int unsigned NumPorts  = 2,
    localparam int unsigned Rows      = 64,
    localparam int unsigned RowIdBits = $clog2(Rows),
    localparam int unsigned HalfBits  = RowIdBits - 1,
    localparam int unsigned RowBits   = gn_pkg::BurstBeats * gn_pkg::HbmDataBits,
    localparam int unsigned CountBits = gn_dma_pkg::BeatIdxBits + 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 clear_i,
    input  logic                                 stop_i,
    input  logic                                 idle_i,
    input  logic                                 req_valid_i,
    output logic                                 req_ready_o,
    input  req_t                                 req_i,
    output logic                                 active_o,
    output logic   [ NumPorts-1:0]               push_o,
    input  logic   [ NumPorts-1:0]               room_i,
    output burst_t [ NumPorts-1:0]               burst_o,
    output logic   [ NumPorts-1:0][HalfBits-1:0] land_ptr_o,
    input  logic                                 land_i,
    input  logic   [RowIdBits-1:0]               land_row_i,
    input  logic   [CountBits-1:0]               land_count_i,
    input  logic   [     Rows-1:0]               row_valid_i,
    input  logic                                 wr_fire_i,
    input  logic   [RowIdBits-1:0]               wr_row_i,
    output logic                                 rd_valid_o,
    input  logic                                 rd_ready_i,
    output logic   [RowIdBits-1:0]               rd_row_o,
    input  logic                                 rdata_valid_i,
    input  logic   [  RowBits-1:0]               rdata_i,
    input  logic                                 rdata_double_i,
    output logic                                 release_o,
    output logic   [RowIdBits-1:0]               release_row_o,
    output logic                                 ecc_err_o,
    output logic   [ NumPorts-1:0]               flit_valid_o,
    input  logic   [ NumPorts-1:0]               flit_ready_i,
    output flit_t  [ NumPorts-1:0]               flit_o
);

  import gn_pkg::*;
  import gn_dma_pkg::*;

  localparam int unsigned PortBit = $clog2(BeatBytes * BurstBeats);

  logic active_q;
  logic split_q;
  logic start;
  logic walkers_busy;

  // ==========================================================================
  // Request and mode
  // ==========================================================================

  logic pending_q;
  logic take;
  req_t request_q;
  req_t request;

  // A request waits in a register of its own, so that its ready follows
  // flops and the reset only. It starts in the cycle in which it is taken
  // when the DMA is idle, and a descriptor presented in the same cycle still
  // goes first.
  assign req_ready_o = rst_ni && !pending_q;
  assign take        = req_valid_i && req_ready_o;
  assign request     = take ? req_i : request_q;
  assign start       = (pending_q || take) && idle_i && !active_q && !stop_i && !clear_i;

  // A request that arrives during a stop is taken and dropped, as descriptors
  // are. One that arrives during a clear is kept.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (start || (stop_i && !clear_i)) begin
      pending_q <= 1'b0;
    end else if (take) begin
      pending_q <= 1'b1;
    end else if (clear_i) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      request_q <= req_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      split_q  <= 1'b0;
    end else if (clear_i) begin
      active_q <= 1'b0;
      split_q  <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
      split_q  <= request.split;
    end else if (active_q && !stop_i && !walkers_busy && (flit_valid_o == '0)) begin
      active_q <= 1'b0;
    end
  end

  assign active_o = active_q;

  // ==========================================================================
  // Burst issue
  // ==========================================================================

  logic      [NumPorts-1:0]                  issue_valid;
  logic      [NumPorts-1:0]                  issue_next;
  gn_laddr_t [NumPorts-1:0]                  issue_addr;
  logic      [NumPorts-1:0][BeatIdxBits-1:0] issue_len;
  logic      [NumPorts-1:0]                  issue_busy;
  logic      [NumPorts-1:0]                  issue_port;

  for (genvar stream = 0; stream < NumPorts; stream++) begin : g_issue
    gn_dma_coll_walk #(
        .req_t (req_t),
        .Stream(stream)
    ) u_walk (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(clear_i || stop_i),
        .start_i(start),
        .req_i  (request),
        .valid_o(issue_valid[stream]),
        .next_i (issue_next[stream]),
        .addr_o (issue_addr[stream]),
        .len_o  (issue_len[stream]),
        .mask_o (),
        .last_o (),
        .busy_o (issue_busy[stream])
    );

    // bit 8 picks the port, which for a split request is the stream itself
    assign issue_port[stream] = issue_addr[stream][PortBit];
    assign issue_next[stream] = issue_valid[stream] && room_i[issue_port[stream]];
  end

  always_comb begin
    push_o  = '0;
    burst_o = '0;
    for (int unsigned stream = 0; stream < NumPorts; stream++) begin
      if (issue_next[stream]) begin
        push_o[issue_port[stream]]       = 1'b1;
        burst_o[issue_port[stream]].addr = issue_addr[stream];
        burst_o[issue_port[stream]].len  = issue_len[stream];
        burst_o[issue_port[stream]].cls  = RdClassWeight;
      end
    end
  end

  // ==========================================================================
  // Landing order and row counts
  // ==========================================================================

  // Each port packs its beats into rows of its own FIFO half, in the order they
  // return. A row holds fewer than four beats only where its port ran dry.
  logic [NumPorts-1:0][HalfBits-1:0] land_ptr_q;
  logic [Rows-1:0][CountBits-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_ptr_q <= '0;
    end else if (clear_i || start) begin
      land_ptr_q <= '0;
    end else if (land_i) begin
      land_ptr_q[land_row_i[RowIdBits-1]] <= land_row_i[HalfBits-1:0] + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (land_i) begin
      count_q[land_row_i] <= land_count_i;
    end
  end

  assign land_ptr_o = land_ptr_q;

  // ==========================================================================
  // FIFO reads
  // ==========================================================================

  localparam int unsigned Slots = 2;

  logic [ NumPorts-1:0][   HalfBits-1:0]                read_ptr_q;
  logic [ NumPorts-1:0]                                 want;
  logic                                                 pick;
  logic                                                 pick_last_q;
  logic                                                 rd_fire;
  logic                                                 inflight_q;
  logic                                                 inflight_half_q;
  logic [RowIdBits-1:0]                                 inflight_row_q;
  logic [ NumPorts-1:0][            1:0]                held_q;
  logic [ NumPorts-1:0][      Slots-1:0][  RowBits-1:0] row_q;
  logic [ NumPorts-1:0][      Slots-1:0][CountBits-1:0] row_count_q;
  logic [ NumPorts-1:0]                                 row_in_q;
  logic [ NumPorts-1:0]                                 row_out_q;
  logic [ NumPorts-1:0][BeatIdxBits-1:0]                beat_q;
  logic [ NumPorts-1:0]                                 pop;
  logic [ NumPorts-1:0]                                 pop_row;
  logic [ NumPorts-1:0]                                 push;
  logic [     Rows-1:0]                                 row_valid_q;
  logic                                                 release_q;
  logic [RowIdBits-1:0]                                 release_row_q;

  // The unit keeps its own copy of the weight FIFO's row flags, set by its
  // landing writes and cleared by its releases in the same cycles as the
  // FIFO's, so that no path runs from the FIFO through this unit back to it.
  // The release leaves through a flop, one cycle after the row's data returns.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= '0;
    end else if (clear_i) begin
      row_valid_q <= '0;
    end else if (start) begin
      row_valid_q <= row_valid_i;
    end else begin
      row_valid_q <= (row_valid_q & ~(release_q ? Rows'(1) << release_row_q : '0))
                     | (wr_fire_i ? Rows'(1) << wr_row_i : '0);
    end
  end

  // A half asks for its next row while it holds fewer than two, counting the
  // read in flight.
  for (genvar half = 0; half < NumPorts; half++) begin : g_want
    logic [RowIdBits-1:0] row;
    assign row = {1'(half), read_ptr_q[half]};
    assign want[half] = active_q && !stop_i && row_valid_q[row]
                        && ((2'(held_q[half]) + 2'(inflight_q && (inflight_half_q == 1'(half)))) < 2'd2);
  end

  assign pick = want[1] && (!want[0] || !pick_last_q);
  assign rd_valid_o = |want;
  assign rd_row_o = {pick, read_ptr_q[pick]};
  assign rd_fire = rd_valid_o && rd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q      <= '0;
      pick_last_q     <= 1'b0;
      inflight_q      <= 1'b0;
      inflight_half_q <= 1'b0;
      inflight_row_q  <= '0;
    end else if (clear_i || start) begin
      read_ptr_q      <= '0;
      pick_last_q     <= 1'b0;
      inflight_q      <= 1'b0;
      inflight_half_q <= 1'b0;
      inflight_row_q  <= '0;
    end else begin
      inflight_q <= rd_fire;
      if (rd_fire) begin
        read_ptr_q[pick] <= read_ptr_q[pick] + 1'b1;
        pick_last_q      <= pick;
        inflight_half_q  <= pick;
        inflight_row_q   <= rd_row_o;
      end
    end
  end

  // the row is released as its data returns, so the next burst can land in it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q     <= 1'b0;
      release_row_q <= '0;
    end else begin
      release_q     <= rdata_valid_i && inflight_q && !clear_i;
      release_row_q <= inflight_row_q;
    end
  end

  assign release_o     = release_q;
  assign release_row_o = release_row_q;
  assign ecc_err_o     = rdata_valid_i && inflight_q && rdata_double_i && !stop_i;

  for (genvar half = 0; half < NumPorts; half++) begin : g_rows
    assign push[half] = rdata_valid_i && inflight_q && (inflight_half_q == 1'(half));
    assign pop_row[half] = pop[half]
                           && (CountBits'(beat_q[half]) + 1'b1 == row_count_q[half][row_out_q[half]]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[half]    <= '0;
        row_in_q[half]  <= 1'b0;
        row_out_q[half] <= 1'b0;
        beat_q[half]    <= '0;
      end else if (clear_i || stop_i || start) begin
        held_q[half]    <= '0;
        row_in_q[half]  <= 1'b0;
        row_out_q[half] <= 1'b0;
        beat_q[half]    <= '0;
      end else begin
        held_q[half] <= held_q[half] + 2'(push[half]) - 2'(pop_row[half]);
        if (push[half]) begin
          row_in_q[half] <= !row_in_q[half];
        end
        if (pop_row[half]) begin
          row_out_q[half] <= !row_out_q[half];
          beat_q[half]    <= '0;
        end else if (pop[half]) begin
          beat_q[half] <= beat_q[half] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push[half]) begin
        row_q[half][row_in_q[half]]       <= rdata_i;
        row_count_q[half][row_in_q[half]] <= count_q[inflight_row_q];
      end
    end
  end

  // ==========================================================================
  // Flit streams
  // ==========================================================================

  logic      [NumPorts-1:0]                  flit_valid;
  logic      [NumPorts-1:0]                  flit_next;
  gn_laddr_t [NumPorts-1:0]                  flit_addr;
  logic      [NumPorts-1:0][BeatIdxBits-1:0] flit_len;
  logic      [NumPorts-1:0][  LinkLanes-1:0] flit_mask;
  logic      [NumPorts-1:0]                  flit_last;
  logic      [NumPorts-1:0]                  flit_busy;
  logic      [NumPorts-1:0]                  source;
  logic      [NumPorts-1:0]                  load;
  logic      [NumPorts-1:0][BeatIdxBits-1:0] chunk_beat_q;
  logic      [NumPorts-1:0]                  out_valid_q;
  flit_t     [NumPorts-1:0]                  out_q;

  for (genvar stream = 0; stream < NumPorts; stream++) begin : g_flit
    logic chunk_end;

    gn_dma_coll_walk #(
        .req_t (req_t),
        .Stream(stream)
    ) u_walk (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(clear_i || stop_i),
        .start_i(start),
        .req_i  (request),
        .valid_o(flit_valid[stream]),
        .next_i (flit_next[stream]),
        .addr_o (flit_addr[stream]),
        .len_o  (flit_len[stream]),
        .mask_o (flit_mask[stream]),
        .last_o (flit_last[stream]),
        .busy_o (flit_busy[stream])
    );

    // without split the one stream takes each chunk from the half of its port
    assign source[stream] = split_q ? 1'(stream) : flit_addr[stream][PortBit];
    assign load[stream] = flit_valid[stream] && (held_q[source[stream]] != '0) && !stop_i
                          && (!out_valid_q[stream] || flit_ready_i[stream]);
    assign chunk_end = chunk_beat_q[stream] == flit_len[stream];
    assign flit_next[stream] = load[stream] && chunk_end;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q[stream]  <= 1'b0;
        chunk_beat_q[stream] <= '0;
      end else if (clear_i || start) begin
        out_valid_q[stream]  <= 1'b0;
        chunk_beat_q[stream] <= '0;
      end else begin
        if (load[stream]) begin
          out_valid_q[stream] <= 1'b1;
        end else if (flit_ready_i[stream]) begin
          out_valid_q[stream] <= 1'b0;
        end
        if (stop_i || flit_next[stream]) begin
          chunk_beat_q[stream] <= '0;
        end else if (load[stream]) begin
          chunk_beat_q[stream] <= chunk_beat_q[stream] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (load[stream]) begin
        out_q[stream] <= '0;
        out_q[stream].data      <= row_q[source[stream]][row_out_q[source[stream]]]
                                   [beat_q[source[stream]]*HbmDataBits+:HbmDataBits];
        out_q[stream].lane_mask <= chunk_end ? flit_mask[stream] : '1;
        out_q[stream].last <= chunk_end && flit_last[stream];
      end
    end
  end

  always_comb begin
    pop = '0;
    for (int unsigned stream = 0; stream < NumPorts; stream++) begin
      if (load[stream]) begin
        pop[source[stream]] = 1'b1;
      end
    end
  end

  assign flit_valid_o = out_valid_q;
  assign flit_o = out_q;

  assign walkers_busy = (|issue_busy) || (|flit_busy);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [NumPorts-1:0] flit_stall;

  assign flit_stall = out_valid_q & ~flit_ready_i;

  a_one_port_each :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    &issue_next |-> issue_port[0] != issue_port[1]);

  // the copy of the row flags matches the weight FIFO's while a read runs
  a_rows_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q && !clear_i |-> row_valid_q == row_valid_i);

  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &load |-> source[0] != source[1]);

  a_split_one_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q && !split_q |-> !flit_busy[1] && !issue_busy[1] && !out_valid_q[1]);

  a_rows_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q[0] <= 2'd2 && held_q[1] <= 2'd2);

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |push |-> held_q[inflight_half_q] != 2'd2);

  a_count_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |push |-> count_q[inflight_row_q] != '0 && count_q[inflight_row_q] <= CountBits'(BurstBeats));

  a_flit_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flit_stall[0] && !clear_i |=> out_valid_q[0] && $stable(
      out_q[0]
  ));

  a_flit_held_1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flit_stall[1] && !clear_i |=> out_valid_q[1] && $stable(
      out_q[1]
  ));

  a_start_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start |-> (held_q == '0) && (out_valid_q == '0) && !inflight_q);
`endif

endmodule
