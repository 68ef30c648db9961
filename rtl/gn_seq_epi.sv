// ============================================================================
// gn_seq_epi.sv : epilogue reads, vector core feed and write pieces
// ============================================================================

module gn_seq_epi
  import gn_pkg::*;
  import gn_seq_pkg::*;
#(
    parameter gn_cfg_t Cfg = GnCfgFull,

    localparam int unsigned Lanes = Cfg.vec_lanes
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               start_i,
    input  logic                                               stop_i,
    input  gn_seq_job_t                                        job_i,
    input  logic                                               operands_ready_i,
    input  logic                                               tile_done_i,
    output logic                                               slot_free_o,
    output logic                                               busy_o,
    output logic                                               done_o,
    output logic                                               ecc_error_o,
    output logic         [            2:0]                     rd_req_valid_o,
    input  logic         [            2:0]                     rd_req_ready_i,
    output logic         [            2:0][    BufRowBits-1:0] rd_req_row_o,
    output logic         [            2:0][      BufBanks-1:0] rd_req_banks_o,
    input  logic         [            2:0]                     rd_rsp_valid_i,
    input  logic         [            2:0][BufRowDataBits-1:0] rd_rsp_rdata_i,
    input  logic         [            2:0]                     rd_rsp_double_i,
    output logic                                               vec_valid_o,
    input  logic                                               vec_ready_i,
    output logic         [      Lanes-1:0][      LaneBits-1:0] vec_acc_o,
    output logic         [      Lanes-1:0]                     vec_mask_o,
    output logic         [      Lanes-1:0][              31:0] vec_wscale_o,
    output logic         [      Lanes-1:0][              31:0] vec_resid_o,
    output logic         [           63:0]                     vec_tag_o,
    input  logic                                               vec_out_valid_i,
    output logic                                               vec_out_ready_o,
    input  logic         [HbmDataBits-1:0]                     vec_out_bytes_i,
    input  logic         [           63:0]                     vec_out_tag_i,
    output logic                                               wr_valid_o,
    input  logic                                               wr_ready_i,
    output gn_wr_piece_t                                       wr_piece_o
);

  localparam int unsigned StreamAcc = 0;
  localparam int unsigned StreamScale = 1;
  localparam int unsigned StreamResid = 2;
  localparam int unsigned Streams = 3;
  localparam int unsigned Credits = 6;
  localparam int unsigned VecBits = Lanes * 32;
  localparam int unsigned AccVecBits = Lanes * LaneBits;
  localparam int unsigned MaxVectors = 4 * Cfg.array_dim / Lanes;
  localparam int unsigned VectorBits = (MaxVectors > 1) ? $clog2(MaxVectors) : 1;

  // piece sideband carried through the vector core
  typedef struct packed {
    logic       last;
    logic [7:0] nbytes;
    gn_laddr_t  addr;
  } piece_tag_t;

  typedef logic [7:0] offset_t;
  typedef logic [AccVecBits-1:0] acc_vec_t;
  typedef logic [VecBits-1:0] word_vec_t;

  logic    [SeqTileBits:0]                   tiles_ready_q;

  // ==========================================================================
  // Read streams
  // ==========================================================================

  logic    [  Streams-1:0]                   walk_valid;
  logic    [  Streams-1:0][ SeqTileBits-1:0] walk_tile;
  logic    [  Streams-1:0][  SeqRowBits-1:0] walk_row;
  logic    [  Streams-1:0][SeqOctetBits-1:0] walk_vector;
  logic    [  Streams-1:0][    SeqNBits-1:0] walk_col;
  logic    [  Streams-1:0][             4:0] walk_cols;
  logic    [  Streams-1:0][             2:0] walk_words;
  logic    [  Streams-1:0][             3:0] word_mask;
  logic    [  Streams-1:0][ BufAddrBits-1:0] walk_resid;
  logic    [  Streams-1:0]                   stream_enable;
  logic    [  Streams-1:0]                   req_fire;
  logic    [  Streams-1:0]                   req_held_q;
  logic    [  Streams-1:0][ BufAddrBits-1:0] req_addr;
  logic    [  Streams-1:0][            15:0] acc_banks;
  logic    [  Streams-1:0]                   offset_ready;
  logic    [  Streams-1:0]                   offset_valid;
  offset_t [  Streams-1:0]                   offset_in;
  offset_t [  Streams-1:0]                   offset_out;
  logic    [  Streams-1:0][             2:0] offset_count;
  logic    [  Streams-1:0][             2:0] data_count;
  logic    [  Streams-1:0]                   data_valid;
  logic                                      join_fire;

  assign stream_enable = {job_i.residual_en, 1'b1, 1'b1};

  for (genvar s = 0; s < Streams; s++) begin : gen_stream
    logic [SeqTileBits-1:0] slot_tile;
    logic                   reused;

    // the scales of a tile are read with its first row, and the other rows reuse them
    assign reused = (s == StreamScale) && walk_row[s] != '0;

    gn_seq_walk #(
        .Cfg(Cfg)
    ) u_walk (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .start_i     (start_i && stream_enable[s]),
        .stop_i      (stop_i),
        .job_i       (job_i),
        .advance_i   (req_fire[s] || (walk_valid[s] && reused && !stop_i)),
        .valid_o     (walk_valid[s]),
        .tile_o      (walk_tile[s]),
        .row_o       (walk_row[s]),
        .vector_o    (walk_vector[s]),
        .col_o       (walk_col[s]),
        .cols_valid_o(walk_cols[s]),
        .tile_end_o  (),
        .item_end_o  (),
        .resid_addr_o(walk_resid[s]),
        .y_addr_o    ()
    );

    assign slot_tile = walk_tile[s] & SeqTileBits'(AccSlots - 1);

    // accumulator slot row m*G + vector/2, scales at 4n, residual row by row
    always_comb begin
      case (s)
        StreamAcc: begin
          req_addr[s] = BufAddrBits'({
            (BufRowBits'(AccResultRow) + BufRowBits'(slot_tile * AccSlotRows)
                + BufRowBits'((SeqOctetBits'(walk_row[s]) << job_i.acc_rows_log2)
                              + (walk_vector[s] >> 1))),
            walk_vector[s][0],
            7'b0
          });
        end
        StreamScale: req_addr[s] = BufAddrBits'(walk_col[s]) << 2;
        default:     req_addr[s] = walk_resid[s];
      endcase
    end

    assign rd_req_row_o[s] = req_addr[s][BufAddrBits-1-:BufRowBits];
    // Read only the words that hold columns of the item. Input-stationary results are written
    // four columns at a time, so the words past the last column were never written and their
    // check bits are not valid.
    assign walk_words[s] = 3'((6'(walk_cols[s]) + 6'd3) >> 2);
    assign word_mask[s] = 4'((5'd1 << walk_words[s]) - 5'd1);

    // result rows are stored rotated by the row number, word w at bank (w + m) mod 8
    assign acc_banks[s] = {2{walk_vector[s][0] ? {word_mask[s], 4'h0} : {4'h0, word_mask[s]}}}
                          << walk_row[s][2:0];
    // A vector of at most 8 FP32 values sits in one bank. Reading a second bank there
    // could touch a word past the landed scales or residual rows, whose check bits are not set.
    assign rd_req_banks_o[s] = (s == StreamAcc) ? acc_banks[s][15:8]
                             : ((s == StreamResid && job_i.residual_bf16) || walk_cols[s] <= 5'd8)
                               ? (8'h01 << req_addr[s][7:5]) : (8'h03 << req_addr[s][7:5]);
    // a stalled read is held until taken, also across a stop
    assign rd_req_valid_o[s] = req_held_q[s] || (walk_valid[s] && !reused && !stop_i && offset_ready[s]
                               && (s == StreamAcc || operands_ready_i)
                               && ((SeqTileBits + 1)'(walk_tile[s]) < tiles_ready_q)
                               && (offset_count[s] + data_count[s] < 3'(Credits)));
    assign req_fire[s] = rd_req_valid_o[s] && rd_req_ready_i[s];
    assign offset_in[s]      = (s == StreamAcc) ? {walk_vector[s][0], 4'b0, walk_row[s][2:0]}
                               : req_addr[s][7:0];

    gn_fifo #(
        .T    (offset_t),
        .Depth(Credits)
    ) u_offsets (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (1'b0),
        .in_valid_i (req_fire[s]),
        .in_ready_o (offset_ready[s]),
        .in_i       (offset_in[s]),
        .out_valid_o(offset_valid[s]),
        .out_ready_i(rd_rsp_valid_i[s]),
        .out_o      (offset_out[s]),
        .count_o    (offset_count[s])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_held_q <= '0;
    end else begin
      req_held_q <= rd_req_valid_o & ~rd_req_ready_i;
    end
  end

  // ==========================================================================
  // Returned data
  // ==========================================================================

  acc_vec_t acc_in;
  acc_vec_t acc_out;
  word_vec_t scale_in;
  word_vec_t scale_out;
  word_vec_t scale_word;
  logic scale_fifo_valid;
  logic join_first_row;
  logic [SeqRowBits-1:0] join_row;
  logic [SeqOctetBits-1:0] join_vector;
  word_vec_t [MaxVectors-1:0] scale_cache_q;
  word_vec_t resid_in;
  word_vec_t resid_out;
  logic [Lanes*16-1:0] resid_half;

  logic [BufRowDataBits-1:0] acc_row;

  always_comb begin
    for (int unsigned w = 0; w < BufBanks; w++) begin
      logic [2:0] position;
      position = 3'(w) + offset_out[StreamAcc][2:0];
      acc_row[w*BufWordBits+:BufWordBits] = rd_rsp_rdata_i[StreamAcc][position*BufWordBits+:
          BufWordBits];
    end
  end

  assign acc_in     = acc_row[offset_out[StreamAcc][7]*AccVecBits+:AccVecBits];
  assign scale_in   = rd_rsp_rdata_i[StreamScale][offset_out[StreamScale]*8+:VecBits];
  assign resid_half = rd_rsp_rdata_i[StreamResid][offset_out[StreamResid]*8+:Lanes*16];

  // BF16 residual widens into the high half
  always_comb begin
    if (job_i.residual_bf16) begin
      for (int unsigned i = 0; i < Lanes; i++) begin
        resid_in[i*32+:32] = {resid_half[i*16+:16], 16'h0000};
      end
    end else begin
      resid_in = rd_rsp_rdata_i[StreamResid][offset_out[StreamResid]*8+:VecBits];
    end
  end

  gn_fifo #(
      .T    (acc_vec_t),
      .Depth(Credits)
  ) u_acc_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (stop_i),
      .in_valid_i (rd_rsp_valid_i[StreamAcc] && !stop_i),
      .in_ready_o (),
      .in_i       (acc_in),
      .out_valid_o(data_valid[StreamAcc]),
      .out_ready_i(join_fire),
      .out_o      (acc_out),
      .count_o    (data_count[StreamAcc])
  );

  gn_fifo #(
      .T    (word_vec_t),
      .Depth(Credits)
  ) u_scale_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (stop_i),
      .in_valid_i (rd_rsp_valid_i[StreamScale] && !stop_i),
      .in_ready_o (),
      .in_i       (scale_in),
      .out_valid_o(scale_fifo_valid),
      .out_ready_i(join_fire && join_first_row),
      .out_o      (scale_out),
      .count_o    (data_count[StreamScale])
  );

  gn_fifo #(
      .T    (word_vec_t),
      .Depth(Credits)
  ) u_resid_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (stop_i),
      .in_valid_i (rd_rsp_valid_i[StreamResid] && !stop_i),
      .in_ready_o (),
      .in_i       (resid_in),
      .out_valid_o(data_valid[StreamResid]),
      .out_ready_i(join_fire && job_i.residual_en),
      .out_o      (resid_out),
      .count_o    (data_count[StreamResid])
  );

  assign ecc_error_o = |(rd_rsp_valid_i & rd_rsp_double_i);

  // ==========================================================================
  // Join into the vector core
  // ==========================================================================

  logic             join_valid;
  logic       [4:0] join_cols;
  logic             join_tile_end;
  logic             join_item_end;
  gn_laddr_t        join_addr;
  piece_tag_t       join_tag;
  logic       [5:0] in_flight_q;
  logic             out_fire;

  gn_seq_walk #(
      .Cfg(Cfg)
  ) u_join_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .stop_i      (stop_i),
      .job_i       (job_i),
      .advance_i   (join_fire),
      .valid_o     (join_valid),
      .tile_o      (),
      .row_o       (join_row),
      .vector_o    (join_vector),
      .col_o       (),
      .cols_valid_o(join_cols),
      .tile_end_o  (join_tile_end),
      .item_end_o  (join_item_end),
      .resid_addr_o(),
      .y_addr_o    (join_addr)
  );

  assign join_first_row = join_row == '0;
  assign data_valid[StreamScale] = scale_fifo_valid || !join_first_row;
  assign scale_word = join_first_row ? scale_out : scale_cache_q[VectorBits'(join_vector)];

  always_ff @(posedge clk_i) begin
    if (join_fire && join_first_row) begin
      scale_cache_q[VectorBits'(join_vector)] <= scale_out;
    end
  end

  assign vec_valid_o = join_valid && !stop_i && data_valid[StreamAcc] && data_valid[StreamScale]
                       && (data_valid[StreamResid] || !job_i.residual_en);
  assign join_fire = vec_valid_o && vec_ready_i;
  assign slot_free_o = join_fire && join_tile_end;

  assign join_tag = '{
          last: join_item_end,
          nbytes: 8'(join_cols) << job_i.osize_log2,
          addr: join_addr
      };
  assign vec_tag_o = 64'(join_tag);

  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      vec_acc_o[i]    = acc_out[i*LaneBits+:LaneBits];
      vec_mask_o[i]   = 5'(i) < join_cols;
      vec_wscale_o[i] = scale_word[i*32+:32];
      vec_resid_o[i]  = job_i.residual_en ? resid_out[i*32+:32] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tiles_ready_q <= '0;
    end else if (start_i || stop_i) begin
      tiles_ready_q <= '0;
    end else if (tile_done_i) begin
      tiles_ready_q <= tiles_ready_q + 1'b1;
    end
  end

  // ==========================================================================
  // Write pieces
  // ==========================================================================

  piece_tag_t out_tag;

  assign out_tag = piece_tag_t'(vec_out_tag_i[$bits(piece_tag_t)-1:0]);
  assign wr_valid_o = vec_out_valid_i && !stop_i;
  assign vec_out_ready_o = wr_ready_i || stop_i;
  assign out_fire = vec_out_valid_i && vec_out_ready_o;
  assign wr_piece_o = '{
          addr: out_tag.addr,
          nbytes: 7'(out_tag.nbytes),
          data: vec_out_bytes_i,
          last: out_tag.last
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
      done_o      <= 1'b0;
    end else begin
      case ({
        join_fire, out_fire
      })
        2'b10:   in_flight_q <= in_flight_q + 1'b1;
        2'b01:   in_flight_q <= in_flight_q - 1'b1;
        default: in_flight_q <= in_flight_q;
      endcase
      if (start_i || stop_i) begin
        done_o <= 1'b0;
      end else if (wr_valid_o && wr_ready_i && out_tag.last) begin
        done_o <= 1'b1;
      end
    end
  end

  assign busy_o = (in_flight_q != '0) || (|offset_valid) || (|req_held_q);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_piece_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o && !wr_ready_i |=> wr_valid_o || stop_i);

  a_piece_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o && !wr_ready_i && !stop_i |=> $stable(
      wr_piece_o
  ) || stop_i);

  a_vec_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vec_valid_o && !vec_ready_i |=> vec_valid_o || stop_i);

  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_rsp_valid_i[StreamAcc] |-> offset_valid[StreamAcc]);

  a_acc_offset_form :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      offset_valid[StreamAcc] |-> offset_out[StreamAcc][6:3] == '0);

  a_tag_passed_through :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vec_out_valid_i |-> vec_out_tag_i[63:$bits(
      piece_tag_t
  )] == '0);

  a_vector_cached :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      join_valid |-> join_vector < SeqOctetBits'(MaxVectors));

  a_no_flight_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire && !join_fire |-> in_flight_q != '0);

  a_done_lanes_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> in_flight_q == '0);
`endif

endmodule
