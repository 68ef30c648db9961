// ============================================================================
// gn_pu_coll.sv : collective work items of one PU
// ============================================================================

module gn_pu_coll
  import gn_pkg::*;
  import gn_seq_pkg::*;
#(
    parameter gn_cfg_t Cfg = GnCfgFull,

    localparam int unsigned Lanes = Cfg.vec_lanes
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             clear_i,
    input  logic                                             work_valid_i,
    output logic                                             work_ready_o,
    input  gn_work_t                                         work_i,
    input  logic                                             work_cancelled_i,
    input  logic                                             cancel_i,
    input  logic          [              31:0]               cancel_seq_i,
    input  logic                                             thermal_i,
    output logic                                             evt_valid_o,
    output gn_pu_evt_t                                       evt_o,
    output logic                                             busy_o,
    output logic                                             coll_rd_valid_o,
    input  logic                                             coll_rd_ready_i,
    output gn_coll_rd_t                                      coll_rd_o,
    input  logic          [               1:0]               flit_valid_i,
    output logic          [               1:0]               flit_ready_o,
    input  gn_link_flit_t [               1:0]               flit_i,
    output logic          [               1:0]               link_src_valid_o,
    input  logic          [               1:0]               link_src_ready_i,
    output gn_link_flit_t [               1:0]               link_src_flit_o,
    input  logic          [               1:0]               link_sink_valid_i,
    output logic          [               1:0]               link_sink_ready_o,
    input  gn_link_flit_t [               1:0]               link_sink_flit_i,
    input  logic          [LinkCommitBits-1:0]               link_ended_count_i,
    output logic                                             vec_valid_o,
    input  logic                                             vec_ready_i,
    output logic          [         Lanes-1:0][LaneBits-1:0] vec_acc_o,
    output logic          [         Lanes-1:0]               vec_mask_o,
    output logic          [              63:0]               vec_tag_o,
    output gn_dtype_e                                        vec_dtype_o,
    output gn_ofmt_e                                         vec_ofmt_o,
    output logic          [              31:0]               vec_scale_o,
    output logic          [              31:0]               vec_oscale_o,
    input  logic                                             vec_out_valid_i,
    output logic                                             vec_out_ready_o,
    input  logic          [         Lanes-1:0][        31:0] vec_out_data_i,
    input  logic          [              63:0]               vec_out_tag_i,
    output logic                                             wr_valid_o,
    input  logic                                             wr_ready_i,
    output gn_wr_piece_t                                     wr_piece_o,
    input  logic                                             wr_done_i,
    input  logic                                             err_valid_i,
    input  gn_err_e                                          err_code_i,
    input  gn_laddr_t                                        err_addr_i,
    output logic                                             abort_o,
    input  logic                                             drained_i,
    output logic                                             dma_clear_o,
    output logic                                             abuf_req_valid_o,
    input  logic                                             abuf_req_ready_i,
    output logic                                             abuf_req_write_o,
    output logic          [    BufRowBits-1:0]               abuf_req_row_o,
    output logic          [      BufBanks-1:0]               abuf_req_banks_o,
    output logic          [      BufLanes-1:0]               abuf_req_lanes_o,
    output logic          [BufRowDataBits-1:0]               abuf_req_wdata_o,
    input  logic                                             abuf_rsp_valid_i,
    input  logic          [BufRowDataBits-1:0]               abuf_rsp_rdata_i,
    input  logic                                             abuf_rsp_double_i
);

  localparam int unsigned HalfLanes = LinkLanes;
  localparam int unsigned DrainWait = 4;
  localparam int unsigned OfmtInt64 = 4;
  localparam int unsigned SlotCount = 14;
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned FlightBits = 6;

  typedef logic [FlightBits-1:0] flight_t;

  typedef enum logic [3:0] {
    StIdle,
    StStart,
    StForward,
    StRead,
    StRun,
    StStop,
    StDrain,
    StClear,
    StEvent
  } state_e;

  // ==========================================================================
  // Item register
  // ==========================================================================

  state_e                                           state_q;
  gn_work_t                                         work_q;
  logic                                             cancelled_q;
  logic                                             failed_q;
  logic                                             poison_seen_q;
  gn_err_e                                          err_code_q;
  gn_laddr_t                                        err_addr_q;
  logic      [              2:0]                    drain_wait_q;
  logic      [              1:0]                    done_count_q;
  logic      [              1:0]                    src_done_q;
  logic      [              1:0]                    sink_done_q;
  logic      [              1:0]                    handed_q;
  logic      [              1:0][LinkBlockBits-1:0] sink_blocks_q;

  gn_coll_t                                         coll;
  logic                                             reduce;
  logic                                             bcast;
  logic                                             shift;
  logic                                             int64;
  logic                                             own_copy;
  logic      [              1:0]                    src_active;
  logic      [              1:0]                    sink_active;
  logic      [              1:0]                    wr_active;
  logic                                             reads_needed;
  logic      [              1:0]                    osize_log2;
  logic      [             15:0]                    lanes;
  logic      [             15:0]                    lanes_q;
  logic                                             poison_mode;

  // SHIFT slots
  logic                                             from_slot;
  logic                                             keep_needed;
  logic                                             keep_ready;
  logic                                             keep_valid;
  logic                                             slot_out_valid;
  logic      [ LinkDataBits-1:0]                    slot_out_data;
  logic                                             slot_poison;
  logic                                             slot_ecc_error;
  logic                                             slot_busy;
  logic      [             15:0]                    src_index_q;
  logic      [             15:0]                    sink_index_q;
  logic      [    SlotCount-1:0]                    poison_from_valid_q;
  logic      [    SlotCount-1:0][             15:0] poison_from_q;
  logic      [LinkBlockBits-1:0]                    slot_read;
  logic      [LinkBlockBits-1:0]                    slot_write;

  assign coll = work_q.coll;
  assign reduce = work_q.opcode == OpReduce;
  assign bcast = work_q.opcode == OpBroadcast;
  assign shift = work_q.opcode == OpShift;
  assign int64 = coll.out_fmt == 3'(OfmtInt64);
  assign own_copy = bcast && coll.root
                    && !(coll.dst_addr == coll.src_addr && coll.dst_stride == coll.src_stride);

  function automatic logic local_source(input gn_link_role_e role);
    return role inside {LinkRoleSource, LinkRoleAdd, LinkRoleAddSink, LinkRoleLoop};
  endfunction

  function automatic logic local_sink(input gn_link_role_e role);
    return role inside {LinkRoleCopy, LinkRoleSink, LinkRoleAddSink, LinkRoleLoop};
  endfunction

  // BROADCAST SRC_PU feeds both of its Source streams from source 0
  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      src_active[s]  = coll.member && local_source(coll.link.stream[s].role);
      sink_active[s] = coll.member && local_sink(coll.link.stream[s].role);
    end
    if (bcast) begin
      src_active = {1'b0, |src_active};
    end
    wr_active = sink_active;
    if (own_copy) begin
      wr_active[0] = 1'b1;
    end
  end

  // a lone SRC_PU that broadcasts in place has nothing to move, so it reads nothing
  assign reads_needed = reduce ? |src_active : (bcast ? src_active[0] || own_copy : src_active[0]);
  assign lanes = lanes_q;
  assign poison_mode = state_q inside {StStop, StDrain, StClear};

  // The walks take the row length from a register of its own, because the
  // lane mask that they give reaches the source outputs in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_q <= '0;
    end else if (!clear_i && state_q == StIdle && work_valid_i) begin
      lanes_q <= work_i.opcode == OpReduce ? work_i.coll.width : 16'(work_i.coll.width[15:3]);
    end
  end

  always_comb begin
    if (!reduce) begin
      osize_log2 = 2'd3;
    end else begin
      case (coll.out_fmt)
        3'd0:    osize_log2 = 2'd2;
        3'd1:    osize_log2 = 2'd1;
        3'd4:    osize_log2 = 2'd3;
        default: osize_log2 = 2'd0;
      endcase
    end
  end

  // ==========================================================================
  // Sources
  // ==========================================================================

  logic [1:0]                    src_walk_valid;
  logic [1:0][    LinkLanes-1:0] src_walk_mask;
  logic [1:0]                    src_walk_last;
  logic [1:0]                    src_walk_block_last;
  logic [1:0][LinkBlockBits-1:0] src_walk_block;
  logic [1:0]                    src_take;
  logic                          walk_start;
  logic [1:0][LinkBlockBits-1:0] src_blocks;
  logic [1:0]                    wr_in_valid;
  logic [1:0]                    wr_in_ready;
  logic [1:0][    LinkLanes-1:0] wr_in_mask;
  logic [1:0][  HbmDataBits-1:0] wr_in_bytes;
  logic [1:0]                    wr_in_poison;
  logic                          copy_ok;

  assign walk_start = state_q == StStart;

  // A stream without a local source starts its walk idle. A walk left valid
  // would otherwise hold its last position into the next item's shape.
  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      src_blocks[s] = !src_active[s] ? '0 : (bcast ? LinkBlockBits'(1) : coll.link.stream[s].blocks);
    end
  end

  for (genvar s = 0; s < 2; s++) begin : gen_src
    logic      unused_chunk;
    gn_laddr_t unused_addr;

    gn_pu_coll_walk u_walk (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear_i),
        .start_i     (walk_start),
        .step_i      (src_take[s]),
        .rows_i      (coll.rows),
        .lanes_i     (lanes),
        .blocks_i    (src_blocks[s]),
        .split_i     (reduce),
        .dir_i       (1'(s)),
        .row_par_i   (coll.src_addr[8]),
        .stride_par_i(coll.src_stride[8]),
        .dst_base_i  ('0),
        .dst_stride_i('0),
        .dst_step_i  ('0),
        .osize_log2_i(2'd3),
        .valid_o     (src_walk_valid[s]),
        .mask_o      (src_walk_mask[s]),
        .last_o      (src_walk_last[s]),
        .block_last_o(src_walk_block_last[s]),
        .chunk_end_o (unused_chunk),
        .block_o     (src_walk_block[s]),
        .addr_o      (unused_addr)
    );
  end

  // The DMA flits and the router's sink flits pass two-entry queues, whose
  // ready outputs depend on their counts and the item state alone, so no
  // input of the unit reaches an output in the same cycle.
  logic [1:0] dma_accept;
  logic [1:0] dma_room;
  logic [1:0] dma_valid;
  logic [1:0] dma_pop;
  gn_link_flit_t [1:0] dma_flit;

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      dma_accept[s] = state_q inside {StRead, StRun} && (src_active[s] || (s == 0 && own_copy));
    end
  end

  for (genvar s = 0; s < 2; s++) begin : gen_dma_queue
    logic [1:0] unused_count;

    gn_fifo #(
        .T    (gn_link_flit_t),
        .Depth(QueueDepth)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_i || poison_mode),
        .in_valid_i (flit_valid_i[s] && dma_accept[s]),
        .in_ready_o (dma_room[s]),
        .in_i       (flit_i[s]),
        .out_valid_o(dma_valid[s]),
        .out_ready_i(dma_pop[s]),
        .out_o      (dma_flit[s]),
        .count_o    (unused_count)
    );

    // poison mode drops the DMA flits as they come
    assign flit_ready_o[s] = poison_mode || (dma_room[s] && dma_accept[s]);
  end

  // SRC_PU's own copy of a BROADCAST leaves with the flit that goes to the
  // router and waits for the writer in a queue of its own. The writer's ready
  // depends on its walk, so the router's valid takes the queue's room instead.
  typedef struct packed {
    logic [LinkLanes-1:0]    lane_mask;
    logic [LinkDataBits-1:0] data;
  } copy_t;

  logic        copy_push;
  logic        copy_pop;
  logic        copy_room;
  logic        copy_valid;
  copy_t       copy_flit;
  logic  [1:0] unused_copy_count;

  assign copy_ok   = !own_copy || copy_room;
  assign copy_push = own_copy && dma_valid[0] && dma_pop[0];

  gn_fifo #(
      .T    (copy_t),
      .Depth(QueueDepth)
  ) u_copy (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i || poison_mode),
      .in_valid_i (copy_push),
      .in_ready_o (copy_room),
      .in_i       ('{lane_mask: dma_flit[0].lane_mask, data: dma_flit[0].data}),
      .out_valid_o(copy_valid),
      .out_ready_i(copy_pop),
      .out_o      (copy_flit),
      .count_o    (unused_copy_count)
  );

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      link_src_flit_o[s] = '0;
      link_src_valid_o[s] = 1'b0;
      dma_pop[s] = 1'b0;
      if (poison_mode) begin
        link_src_valid_o[s]          = src_active[s] && src_walk_valid[s] && !src_done_q[s];
        link_src_flit_o[s].lane_mask = src_walk_mask[s];
        link_src_flit_o[s].last      = src_walk_block_last[s];
        link_src_flit_o[s].poison    = 1'b1;
      end else if (state_q == StRun && s == 0 && from_slot) begin
        link_src_flit_o[s].lane_mask = src_walk_mask[s];
        link_src_flit_o[s].last      = src_walk_block_last[s];
        link_src_flit_o[s].data      = slot_out_data;
        link_src_flit_o[s].poison    = slot_poison;
        link_src_valid_o[s]          = src_active[s] && slot_out_valid;
      end else if (state_q == StRun) begin
        link_src_flit_o[s].lane_mask = dma_flit[s].lane_mask;
        link_src_flit_o[s].last      = dma_flit[s].last;
        link_src_flit_o[s].data      = dma_flit[s].data;
        link_src_valid_o[s]          = src_active[s] && dma_valid[s] && (s != 0 || copy_ok);
        if (src_active[s]) begin
          dma_pop[s] = link_src_ready_i[s] && (s != 0 || copy_ok);
        end else if (s == 0 && own_copy) begin
          dma_pop[s] = copy_room;
        end
      end
    end
  end

  assign src_take = link_src_valid_o & link_src_ready_i;

  // ==========================================================================
  // Sinks and the converter lanes
  // ==========================================================================

  logic          [1:0]                    sink_take;
  logic                                   vec_path;
  logic          [1:0]                    vec_half_valid;
  logic          [1:0]                    vec_half_poison;
  logic                                   vec_fire;
  flight_t                                lanes_flight_q;
  logic                                   lanes_idle;
  logic          [1:0]                    sink_accept;
  logic          [1:0]                    sink_room;
  logic          [1:0]                    sink_valid;
  logic          [1:0]                    sink_pop;
  gn_link_flit_t [1:0]                    sink_flit;
  logic          [1:0]                    sink_open;
  logic          [1:0]                    sink_in_last;
  logic          [1:0][LinkBlockBits-1:0] sink_in_blocks_q;

  assign vec_path = reduce && !int64;

  // Each sink takes the last flits of its own stream's blocks and no more.
  // The router passes the next collective's flits on as soon as this one has
  // ended there, which can be while this item still converts and writes, and
  // those flits belong to the next item. The count is kept at the queue
  // input, so the run and the poison states stop at the same place.
  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      sink_open[s]    = sink_active[s] && sink_in_blocks_q[s] != coll.link.stream[s].blocks;
      sink_accept[s]  = sink_open[s] && (poison_mode || state_q == StRun);
      sink_in_last[s] = link_sink_valid_i[s] && link_sink_ready_o[s] && link_sink_flit_i[s].last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sink_in_blocks_q <= '0;
    end else if (clear_i || walk_start) begin
      sink_in_blocks_q <= '0;
    end else begin
      for (int unsigned s = 0; s < 2; s++) begin
        if (sink_in_last[s]) begin
          sink_in_blocks_q[s] <= sink_in_blocks_q[s] + 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < 2; s++) begin : gen_sink_queue
    logic [1:0] unused_count;

    gn_fifo #(
        .T    (gn_link_flit_t),
        .Depth(QueueDepth)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_i),
        .in_valid_i (link_sink_valid_i[s] && sink_accept[s]),
        .in_ready_o (sink_room[s]),
        .in_i       (link_sink_flit_i[s]),
        .out_valid_o(sink_valid[s]),
        .out_ready_i(sink_pop[s]),
        .out_o      (sink_flit[s]),
        .count_o    (unused_count)
    );

    assign link_sink_ready_o[s] = sink_room[s] && sink_accept[s];
  end

  always_comb begin
    sink_pop = '0;
    vec_valid_o = 1'b0;
    for (int unsigned s = 0; s < 2; s++) begin
      if (poison_mode) begin
        sink_pop[s] = 1'b1;
      end else if (state_q == StRun && sink_active[s]) begin
        sink_pop[s] = vec_path ? vec_ready_i : wr_in_ready[s] && (!keep_needed || s != 1 || keep_ready);
        vec_valid_o = vec_valid_o || (vec_path && sink_valid[s]);
      end
    end
  end

  assign sink_take = sink_valid & sink_pop;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      vec_acc_o[lane] = sink_flit[lane/HalfLanes].data[64*(lane%HalfLanes)+:64];
      vec_mask_o[lane] = sink_valid[lane/HalfLanes] && sink_active[lane/HalfLanes]
                         && sink_flit[lane/HalfLanes].lane_mask[lane%HalfLanes];
    end
  end

  // tag: half valid, half poison, then each half's lane mask
  assign vec_tag_o = {
    44'd0,
    sink_flit[1].lane_mask,
    sink_flit[0].lane_mask,
    sink_flit[1].poison,
    sink_flit[0].poison,
    sink_valid & sink_active
  };
  assign vec_dtype_o = coll.dtype;
  assign vec_ofmt_o = gn_ofmt_e'(coll.out_fmt[1:0]);
  assign vec_scale_o = coll.scale;
  assign vec_oscale_o = coll.out_scale;

  // conversions in the shared lanes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_flight_q <= '0;
    end else begin
      lanes_flight_q <= lanes_flight_q + FlightBits'(vec_valid_o && vec_ready_i)
                        - FlightBits'(vec_out_valid_i && vec_out_ready_o);
    end
  end

  assign lanes_idle = lanes_flight_q == '0;

  assign vec_half_valid = vec_out_tag_i[1:0];
  assign vec_half_poison = vec_out_tag_i[3:2];
  assign vec_fire = vec_out_valid_i && &wr_in_ready;
  assign vec_out_ready_o = poison_mode || &wr_in_ready;

  // ==========================================================================
  // Result writers, one per direction
  // ==========================================================================

  logic [1:0][HbmDataBits-1:0] vec_half_bytes;

  always_comb begin
    vec_half_bytes = '0;
    for (int unsigned half = 0; half < 2; half++) begin
      for (int unsigned lane = 0; lane < HalfLanes; lane++) begin
        case (coll.out_fmt[1:0])
          2'd0:    vec_half_bytes[half][32*lane+:32] = vec_out_data_i[HalfLanes*half+lane];
          2'd1:    vec_half_bytes[half][16*lane+:16] = vec_out_data_i[HalfLanes*half+lane][15:0];
          default: vec_half_bytes[half][8*lane+:8] = vec_out_data_i[HalfLanes*half+lane][7:0];
        endcase
      end
    end
  end

  always_comb begin
    for (int unsigned d = 0; d < 2; d++) begin
      wr_in_valid[d]  = 1'b0;
      wr_in_mask[d]   = sink_flit[d].lane_mask;
      wr_in_bytes[d]  = sink_flit[d].data;
      wr_in_poison[d] = sink_flit[d].poison;
      if (poison_mode) begin
        wr_in_valid[d] = 1'b0;
      end else if (vec_path) begin
        wr_in_valid[d]  = vec_fire && vec_half_valid[d];
        wr_in_mask[d]   = vec_out_tag_i[4+8*d+:8];
        wr_in_bytes[d]  = vec_half_bytes[d];
        wr_in_poison[d] = vec_half_poison[d];
      end else if (d == 0 && own_copy) begin
        wr_in_valid[d]  = state_q == StRun && copy_valid;
        wr_in_mask[d]   = copy_flit.lane_mask;
        wr_in_bytes[d]  = copy_flit.data;
        wr_in_poison[d] = 1'b0;
      end else begin
        wr_in_valid[d] = state_q == StRun && sink_active[d] && sink_valid[d]
                         && (!keep_needed || d != 1 || keep_ready);
      end
    end
  end

  assign copy_pop = own_copy && wr_in_valid[0] && wr_in_ready[0];

  logic         [1:0]                    piece_valid;
  logic         [1:0]                    piece_ready;
  gn_wr_piece_t [1:0]                    piece;
  logic         [1:0]                    wr_last;
  logic         [1:0]                    wr_pending;
  gn_laddr_t    [1:0]                    wr_pending_addr;
  logic                                  wr_clear;

  logic         [1:0][LinkBlockBits-1:0] wr_blocks;

  assign wr_clear = clear_i || state_q == StClear;

  // A direction that writes nothing starts its walk idle. A walk left valid
  // would otherwise hold its last position into the next command's shape.
  always_comb begin
    for (int unsigned d = 0; d < 2; d++) begin
      wr_blocks[d] = !wr_active[d] ? '0 : (shift ? coll.steps : LinkBlockBits'(1));
    end
  end

  for (genvar d = 0; d < 2; d++) begin : gen_wr
    gn_pu_coll_wr #(
        .piece_t(gn_wr_piece_t)
    ) u_wr (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .clear_i       (wr_clear),
        .start_i       (walk_start),
        .rows_i        (coll.rows),
        .lanes_i       (lanes),
        .blocks_i      (wr_blocks[d]),
        .split_i       (reduce),
        .dir_i         (1'(d)),
        .row_par_i     (coll.src_addr[8]),
        .stride_par_i  (coll.src_stride[8]),
        .dst_base_i    (coll.dst_addr),
        .dst_stride_i  (coll.dst_stride),
        .dst_step_i    (coll.dst_step),
        .osize_log2_i  (osize_log2),
        .in_valid_i    (wr_in_valid[d]),
        .in_ready_o    (wr_in_ready[d]),
        .in_mask_i     (wr_in_mask[d]),
        .in_bytes_i    (wr_in_bytes[d]),
        .in_poison_i   (wr_in_poison[d]),
        .in_last_o     (wr_last[d]),
        .pending_o     (wr_pending[d]),
        .pending_addr_o(wr_pending_addr[d]),
        .piece_valid_o (piece_valid[d]),
        .piece_ready_i (piece_ready[d]),
        .piece_o       (piece[d])
    );
  end

  // The two directions share the write engine, which takes a piece in every
  // cycle whether or not it extends the last burst. A piece that continues
  // the burst of the last piece handed over goes first, so that neighbouring
  // chunks of the two directions meet in one burst, and otherwise the lower
  // address. No direction waits for the other, because a direction that runs
  // ahead, for example over a shorter path to ROOT, would then hold the
  // converter lanes that feed both. The chosen piece passes a register,
  // because the choice follows the destination walks and would not leave the
  // write engine half a cycle.
  localparam int unsigned BeatBits = LocalAddrBits - $clog2(BeatBytes);
  localparam int unsigned WindowBeats = 4;

  typedef logic [BeatBits-1:0] beat_t;

  logic               wr_pick;
  logic               wr_prefer;
  logic               wr_fire;
  logic               out_load;
  logic               out_valid_q;
  logic               out_dir_q;
  gn_wr_piece_t       out_piece_q;
  logic               last_valid_q;
  beat_t              last_beat_q;
  logic         [1:0] wr_waiting;
  logic         [1:0] continues;
  beat_t        [1:0] head_beat;
  beat_t              last_end;
  logic               crosses;

  function automatic logic extends_burst(input beat_t beat, input beat_t last, input logic valid);
    return valid &&
        (beat == last || (beat == last + beat_t'(1) && last[$clog2(WindowBeats)-1:0] != '1));
  endfunction

  always_comb begin
    for (int unsigned d = 0; d < 2; d++) begin
      head_beat[d] = piece[d].addr[LocalAddrBits-1:$clog2(BeatBytes)];
      continues[d] = piece_valid[d] && extends_burst(head_beat[d], last_beat_q, last_valid_q);
    end
  end

  assign wr_waiting = wr_pending & wr_active & {2{state_q == StRun}};
  assign wr_prefer  = wr_waiting[1] && (!wr_waiting[0] || wr_pending_addr[1] < wr_pending_addr[0]);

  always_comb begin
    if (continues[0] || continues[1]) begin
      wr_pick = continues[1] && (!continues[0] || wr_prefer);
    end else if (piece_valid[0] && piece_valid[1]) begin
      wr_pick = wr_prefer;
    end else begin
      wr_pick = piece_valid[1];
    end
  end

  assign out_load = piece_valid[wr_pick] && (!out_valid_q || wr_ready_i);
  assign piece_ready[0] = out_load && !wr_pick;
  assign piece_ready[1] = out_load && wr_pick;

  // last beat that the chosen piece writes
  assign crosses = 7'(piece[wr_pick].addr[$clog2(
      BeatBytes
  )-1:0]) + piece[wr_pick].nbytes > 7'(BeatBytes);
  assign last_end = head_beat[wr_pick] + beat_t'(crosses);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_beat_q  <= '0;
      out_valid_q  <= 1'b0;
      out_dir_q    <= 1'b0;
    end else if (wr_clear || walk_start) begin
      last_valid_q <= 1'b0;
      out_valid_q  <= 1'b0;
    end else begin
      if (out_load) begin
        last_valid_q <= piece[wr_pick].nbytes != '0 && !piece[wr_pick].last;
        last_beat_q  <= last_end;
        out_dir_q    <= wr_pick;
      end
      if (out_load) begin
        out_valid_q <= 1'b1;
      end else if (wr_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_piece_q <= piece[wr_pick];
    end
  end

  assign wr_valid_o = out_valid_q;
  assign wr_piece_o = out_piece_q;
  assign wr_fire = out_valid_q && wr_ready_i;

  // ==========================================================================
  // SHIFT slots
  // ==========================================================================

  // Received block k of STEPS goes to slot k of the activation buffer for k
  // below STEPS, and the source sends it on as its block k + 1.

  assign from_slot = shift && src_walk_block[0] != '0;
  assign slot_read = src_walk_block[0] - 1'b1;
  assign slot_write = sink_blocks_q[1];
  assign keep_needed = shift && 5'(sink_blocks_q[1]) + 5'd1 < 5'(coll.steps);
  assign keep_valid = state_q == StRun && sink_active[1] && keep_needed && sink_valid[1]
                      && wr_in_ready[1];
  assign slot_poison = poison_from_valid_q[slot_read] && src_index_q >= poison_from_q[slot_read];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_index_q         <= '0;
      sink_index_q        <= '0;
      poison_from_valid_q <= '0;
      poison_from_q       <= '0;
    end else if (walk_start) begin
      src_index_q         <= '0;
      sink_index_q        <= '0;
      poison_from_valid_q <= '0;
    end else begin
      if (src_take[0]) begin
        src_index_q <= src_walk_block_last[0] ? '0 : src_index_q + 1'b1;
      end
      if (sink_take[1]) begin
        sink_index_q <= sink_flit[1].last ? '0 : sink_index_q + 1'b1;
        if (shift && sink_flit[1].poison && keep_needed && !poison_from_valid_q[slot_write]) begin
          poison_from_valid_q[slot_write] <= 1'b1;
          poison_from_q[slot_write]       <= sink_index_q;
        end
      end
    end
  end

  gn_pu_coll_slot #(
      .Cfg(Cfg)
  ) u_slot (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (wr_clear || walk_start),
      .keep_valid_i(keep_valid),
      .keep_ready_o(keep_ready),
      .keep_data_i (sink_flit[1].data),
      .keep_end_i  (sink_flit[1].last),
      .out_valid_o (slot_out_valid),
      .out_data_o  (slot_out_data),
      .out_take_i  (src_take[0] && from_slot && !poison_mode),
      .out_end_i   (src_walk_block_last[0]),
      .req_valid_o (abuf_req_valid_o),
      .req_ready_i (abuf_req_ready_i),
      .req_write_o (abuf_req_write_o),
      .req_row_o   (abuf_req_row_o),
      .req_banks_o (abuf_req_banks_o),
      .req_lanes_o (abuf_req_lanes_o),
      .req_wdata_o (abuf_req_wdata_o),
      .rsp_valid_i (abuf_rsp_valid_i),
      .rsp_rdata_i (abuf_rsp_rdata_i),
      .rsp_double_i(abuf_rsp_double_i),
      .ecc_error_o (slot_ecc_error),
      .busy_o      (slot_busy)
  );

  // ==========================================================================
  // Item control
  // ==========================================================================

  logic                      cancel_hit;
  logic                      taken_cancel;
  logic                      taken_thermal;
  logic                      local_done;
  logic                      exposed;
  logic                      thermal_fail;
  logic                      stop_request;
  logic                      streams_done;
  logic [               1:0] writes_expected;
  logic                      writes_done;
  logic [LinkCommitBits-1:0] ended_since;
  logic                      poison_in;

  assign cancel_hit = cancel_i && seq_at_or_after(work_q.seq, cancel_seq_i);
  assign taken_cancel = cancel_i && seq_at_or_after(work_i.seq, cancel_seq_i);

  // The critical flag fails a member item from the cycle it leaves the queue
  // until its own flits have left and its last piece is with the write engine,
  // but never a cancelled item, also when the cancel comes in the same cycle.
  assign taken_thermal = thermal_i && work_valid_i && work_i.coll.member && !work_cancelled_i
                         && !taken_cancel;
  assign local_done = streams_done && &handed_q;
  assign exposed = coll.member && !failed_q && !cancelled_q
                   && (state_q inside {StStart, StRead} || (state_q == StRun && !local_done));
  assign thermal_fail = thermal_i && exposed && !cancel_hit;
  assign stop_request = err_valid_i || slot_ecc_error || cancel_hit || thermal_fail;
  assign streams_done = &src_done_q && &sink_done_q;
  assign writes_expected = 2'(wr_active[0]) + 2'(wr_active[1]);
  assign writes_done = done_count_q == writes_expected;
  assign ended_since = link_ended_count_i - coll.link.commit;
  assign poison_in = |(sink_take &{sink_flit[1].poison, sink_flit[0].poison}) && state_q == StRun;
  assign work_ready_o = state_q == StIdle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_done_q    <= '0;
      sink_done_q   <= '0;
      handed_q      <= '0;
      sink_blocks_q <= '0;
      done_count_q  <= '0;
      poison_seen_q <= 1'b0;
    end else if (walk_start) begin
      src_done_q    <= ~src_active;
      sink_done_q   <= ~sink_active;
      handed_q      <= ~wr_active;
      sink_blocks_q <= '0;
      done_count_q  <= '0;
      poison_seen_q <= 1'b0;
    end else begin
      for (int unsigned s = 0; s < 2; s++) begin
        if (src_take[s] && src_walk_last[s]) begin
          src_done_q[s] <= 1'b1;
        end
        if (wr_fire && out_dir_q == 1'(s) && wr_piece_o.last) begin
          handed_q[s] <= 1'b1;
        end
        if (sink_take[s] && sink_flit[s].last) begin
          sink_blocks_q[s] <= sink_blocks_q[s] + 1'b1;
          if (sink_blocks_q[s] + 1'b1 == coll.link.stream[s].blocks) begin
            sink_done_q[s] <= 1'b1;
          end
        end
      end
      if (wr_done_i) begin
        done_count_q <= done_count_q + 1'b1;
      end
      if (poison_in) begin
        poison_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      work_q       <= '0;
      cancelled_q  <= 1'b0;
      failed_q     <= 1'b0;
      err_code_q   <= ErrNone;
      err_addr_q   <= '0;
      drain_wait_q <= '0;
    end else if (clear_i) begin
      state_q <= StIdle;
    end else if ((state_q inside {StRead, StRun} || (state_q == StStart && coll.member))
                 && stop_request && !failed_q && !cancelled_q) begin
      failed_q <= err_valid_i || slot_ecc_error || thermal_fail;
      cancelled_q <= !(err_valid_i || slot_ecc_error || thermal_fail);
      err_code_q  <= err_valid_i ? err_code_i : (slot_ecc_error ? ErrEccUncorr
                     : (thermal_fail ? ErrThermalCrit : ErrNone));
      err_addr_q <= err_valid_i ? err_addr_i : '0;
      state_q <= StStop;
    end else begin
      case (state_q)
        StIdle: begin
          if (work_valid_i) begin
            work_q      <= work_i;
            cancelled_q <= work_cancelled_i || taken_cancel;
            failed_q    <= taken_thermal;
            err_code_q  <= taken_thermal ? ErrThermalCrit : ErrNone;
            err_addr_q  <= '0;
            state_q     <= StStart;
          end
        end
        StStart: begin
          if (!coll.member) begin
            state_q <= StForward;
          end else if (cancelled_q || failed_q) begin
            state_q <= StStop;
          end else begin
            state_q <= reads_needed ? StRead : StRun;
          end
        end
        StForward: begin
          if (!ended_since[LinkCommitBits-1]) begin
            state_q <= StEvent;
          end
        end
        StRead: begin
          if (coll_rd_ready_i) begin
            state_q <= StRun;
          end
        end
        StRun: begin
          if (streams_done && writes_done && lanes_idle) begin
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
          end else if (drained_i && streams_done && !slot_busy && lanes_idle) begin
            state_q <= StClear;
          end
        end
        StClear: begin
          state_q <= StEvent;
        end
        StEvent: begin
          state_q <= StIdle;
        end
        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  // ==========================================================================
  // Read request, DMA control and event
  // ==========================================================================

  assign coll_rd_valid_o = state_q == StRead;
  assign coll_rd_o = '{
          base: coll.src_addr,
          rows: coll.rows,
          row_bytes: reduce ? {coll.width, 3'b000} : CollRowBytesBits'(coll.width),
          stride: coll.src_stride,
          split: reduce
      };

  assign abort_o = state_q inside {StStop, StDrain};
  assign dma_clear_o = state_q == StClear;
  assign busy_o = state_q != StIdle;

  logic item_error;
  logic poison_error;

  assign poison_error = poison_seen_q && !failed_q && !cancelled_q;
  assign item_error = failed_q || poison_error;
  assign evt_valid_o = state_q == StEvent;
  assign evt_o = '{
          cmd_id: work_q.cmd_id,
          error: item_error,
          err_code: failed_q ? err_code_q : (poison_error ? ErrLinkPoison : ErrNone),
          unsupported: 1'b0,
          cancelled: cancelled_q && !failed_q,
          err_addr: failed_q ? err_addr_q : '0
      };

  logic unused_work;
  assign unused_work = ^{work_q.gemm, work_q.dataflow, wr_last, src_walk_last, src_walk_block[1]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_src_matches_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      src_take[0] && state_q == StRun |->
      link_src_flit_o[0].lane_mask == src_walk_mask[0]
      && link_src_flit_o[0].last == src_walk_block_last[0]);

  a_src_in_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |src_take |-> |(src_take & src_walk_valid));

  a_one_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_valid_o |-> $onehot0(
      {evt_o.error, evt_o.unsupported, evt_o.cancelled}
  ));

  a_vec_half_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vec_valid_o |-> vec_path);

  // critical flag
  a_thermal_fails :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      thermal_fail && !err_valid_i && !slot_ecc_error |=>
      failed_q && err_code_q == ErrThermalCrit && poison_mode);

  a_thermal_taken_fails :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      state_q == StIdle && taken_thermal |=> state_q == StStart && failed_q ##1 poison_mode);

  a_failed_reads_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) failed_q || cancelled_q |-> !coll_rd_valid_o);

  a_thermal_not_cancelled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt_valid_o && evt_o.err_code == ErrThermalCrit |-> !cancelled_q && coll.member);

  a_forward_no_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_valid_o && !coll.member |-> !evt_o.error);

  // sink bounds, lanes and walks at the item end
  a_sink_within_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (link_sink_valid_i & link_sink_ready_o & ~sink_open) == '0);

  a_sink_idle_between_items :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_o |-> link_sink_ready_o == '0);

  a_lanes_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_o && vec_out_valid_i && vec_out_ready_o && !(vec_valid_o && vec_ready_i) |-> !lanes_idle);

  a_lanes_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lanes_flight_q != '1);

  a_lanes_empty_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_o |-> lanes_idle);

  a_lanes_follow_item :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_o |-> lanes_q == (reduce ? coll.width : 16'(coll.width[15:3])));

  a_walks_ended :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_valid_o |-> src_walk_valid == '0);
`endif

endmodule
