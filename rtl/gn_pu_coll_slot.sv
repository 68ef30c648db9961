// ============================================================================
// gn_pu_coll_slot.sv : SHIFT block slots in the activation buffer
// ============================================================================

module gn_pu_coll_slot
  import gn_pkg::*;
#(
    parameter gn_cfg_t Cfg = GnCfgFull,

    localparam int unsigned Banks     = 8,
    localparam int unsigned Lanes     = Banks * 4,
    localparam int unsigned RowBits   = Banks * 256,
    localparam int unsigned RowIdBits = $clog2(Cfg.abuf_bytes / (RowBits / 8))
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_i,
    input  logic                    keep_valid_i,
    output logic                    keep_ready_o,
    input  logic [LinkDataBits-1:0] keep_data_i,
    input  logic                    keep_end_i,
    output logic                    out_valid_o,
    output logic [LinkDataBits-1:0] out_data_o,
    input  logic                    out_take_i,
    input  logic                    out_end_i,
    output logic                    req_valid_o,
    input  logic                    req_ready_i,
    output logic                    req_write_o,
    output logic [   RowIdBits-1:0] req_row_o,
    output logic [       Banks-1:0] req_banks_o,
    output logic [       Lanes-1:0] req_lanes_o,
    output logic [     RowBits-1:0] req_wdata_o,
    input  logic                    rsp_valid_i,
    input  logic [     RowBits-1:0] rsp_rdata_i,
    input  logic                    rsp_double_i,
    output logic                    ecc_error_o,
    output logic                    busy_o
);

  localparam int unsigned WordFlits = RowBits / LinkDataBits;
  localparam int unsigned OutWords = 2;

  typedef logic [RowIdBits:0] word_t;

  // ==========================================================================
  // Sink assembly, four flits to a word
  // ==========================================================================

  logic  [WordFlits-2:0][LinkDataBits-1:0] assembly_q;
  logic  [          1:0]                   assembly_count_q;
  logic                                    write_pending_q;
  logic  [  RowBits-1:0]                   write_data_q;
  word_t                                   written_q;
  logic                                    keep_take;
  logic                                    word_end;
  logic                                    write_grant;
  logic  [  RowBits-1:0]                   word;

  assign write_grant = req_valid_o && req_write_o && req_ready_i;
  assign keep_ready_o = !write_pending_q || write_grant;
  assign keep_take = keep_valid_i && keep_ready_o;
  assign word_end = assembly_count_q == 2'(WordFlits - 1) || keep_end_i;

  // a block end leaves the upper flits of its last word undefined, because the slots are private
  always_comb begin
    word = {keep_data_i, assembly_q};
    for (int unsigned flit = 0; flit < WordFlits - 1; flit++) begin
      if (assembly_count_q == 2'(flit)) begin
        word[LinkDataBits*flit+:LinkDataBits] = keep_data_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      assembly_count_q <= '0;
      write_pending_q  <= 1'b0;
      written_q        <= '0;
    end else if (clear_i) begin
      assembly_count_q <= '0;
      write_pending_q  <= 1'b0;
      written_q        <= '0;
    end else begin
      if (write_grant) begin
        write_pending_q <= 1'b0;
        written_q       <= written_q + 1'b1;
      end
      if (keep_take) begin
        assembly_count_q <= word_end ? '0 : assembly_count_q + 1'b1;
        if (word_end) begin
          write_pending_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (keep_take) begin
      if (word_end) begin
        write_data_q <= word;
      end else begin
        assembly_q[assembly_count_q] <= keep_data_i;
      end
    end
  end

  // ==========================================================================
  // Source words, read once their word is written
  // ==========================================================================

  word_t               read_q;
  logic  [        1:0] in_flight_q;
  logic  [        1:0] out_flit_q;
  logic                read_issue;
  logic                words_ready;
  logic                word_pop;
  logic  [        1:0] out_count;
  logic  [RowBits-1:0] out_word;
  logic                out_word_valid;
  logic                out_room;

  assign words_ready = read_q < written_q;
  assign read_issue = !write_pending_q && words_ready && 3'(in_flight_q) + 3'(out_count) < 3'(OutWords);
  assign word_pop = out_take_i && (out_flit_q == 2'(WordFlits - 1) || out_end_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= '0;
      in_flight_q <= '0;
      out_flit_q  <= '0;
    end else if (clear_i) begin
      read_q      <= '0;
      in_flight_q <= '0;
      out_flit_q  <= '0;
    end else begin
      if (req_valid_o && !req_write_o && req_ready_i) begin
        read_q <= read_q + 1'b1;
      end
      case ({
        req_valid_o && !req_write_o && req_ready_i, rsp_valid_i
      })
        2'b10:   in_flight_q <= in_flight_q + 1'b1;
        2'b01:   in_flight_q <= in_flight_q - 1'b1;
        default: in_flight_q <= in_flight_q;
      endcase
      if (out_take_i) begin
        out_flit_q <= word_pop ? '0 : out_flit_q + 1'b1;
      end
    end
  end

  gn_fifo #(
      .T    (logic [RowBits-1:0]),
      .Depth(OutWords)
  ) u_words (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (rsp_valid_i),
      .in_ready_o (out_room),
      .in_i       (rsp_rdata_i),
      .out_valid_o(out_word_valid),
      .out_ready_i(word_pop),
      .out_o      (out_word),
      .count_o    (out_count)
  );

  assign out_valid_o = out_word_valid;
  assign out_data_o = out_word[LinkDataBits*32'(out_flit_q)+:LinkDataBits];

  // ==========================================================================
  // Buffer port, the sink first
  // ==========================================================================

  assign req_valid_o = write_pending_q || read_issue;
  assign req_write_o = write_pending_q;
  assign req_row_o = write_pending_q ? written_q[RowIdBits-1:0] : read_q[RowIdBits-1:0];
  assign req_banks_o = '1;
  assign req_lanes_o = '1;
  assign req_wdata_o = write_data_q;
  assign ecc_error_o = rsp_valid_i && rsp_double_i;
  assign busy_o = write_pending_q || in_flight_q != '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_take_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_take_i |-> out_word_valid);

  a_word_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> out_room);
`endif

endmodule
