// ============================================================================
// gn_wfifo.sv : weight stream FIFO, positional rows with SECDED
// ============================================================================

module gn_wfifo
  import gn_pkg::*;
#(
    parameter gn_cfg_t     Cfg     = GnCfgFull,
    parameter int unsigned EccBits = 1,

    localparam int unsigned RowBytes    = Cfg.burst_bytes,
    localparam int unsigned Rows        = Cfg.wfifo_bytes / RowBytes,
    localparam int unsigned Macros      = 8,
    localparam int unsigned WordBits    = RowBytes * 8 / Macros,
    localparam int unsigned RowBits     = RowBytes * 8,
    localparam int unsigned RowIdBits   = $clog2(Rows),
    localparam int unsigned SeqBits     = RowIdBits + 1,
    localparam int unsigned RotBits     = $clog2(Macros),
    localparam int unsigned ReleaseBits = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // burst writes
    input  logic               wr_valid_i,
    output logic               wr_ready_o,
    input  logic [SeqBits-1:0] wr_seq_i,
    input  logic [RotBits-1:0] wr_rot_i,
    input  logic [RowBits-1:0] wr_data_i,

    // occupancy
    output logic [SeqBits-1:0] rd_seq_o,
    output logic [   Rows-1:0] row_valid_o,

    // reads, one row address per macro
    input  logic                              rd_valid_i,
    output logic                              rd_ready_o,
    input  logic [ Macros-1:0][RowIdBits-1:0] rd_addr_i,
    output logic                              rdata_valid_o,
    output logic [RowBits-1:0]                rdata_o,
    output logic [EccBits-1:0]                rdata_single_o,
    output logic                              rdata_double_o,

    // row release
    input logic                   release_i,
    input logic [ReleaseBits-1:0] release_rows_i,

    // collective reads, one row at a time in two halves
    input  logic                 coll_i,
    input  logic                 coll_rd_valid_i,
    output logic                 coll_rd_ready_o,
    input  logic [RowIdBits-1:0] coll_rd_row_i,
    output logic                 coll_rdata_valid_o,
    input  logic                 coll_release_i,
    input  logic [RowIdBits-1:0] coll_release_row_i
);

  localparam int unsigned LanesPerWord = WordBits / LaneBits;
  localparam int unsigned CheckBits = 8;
  localparam int unsigned WordCheckBits = LanesPerWord * CheckBits;
  localparam int unsigned CheckWords = 256;
  localparam int unsigned CheckAddrBits = $clog2(CheckWords);
  localparam int unsigned CountBits = $clog2(Macros * LanesPerWord + 1);

  // ==========================================================================
  // Access slots
  // ==========================================================================

  // Writes own even cycles and reads own odd cycles because every macro has a
  // single port.
  logic read_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q <= 1'b0;
    end else begin
      read_slot_q <= !read_slot_q;
    end
  end

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  logic [SeqBits-1:0] rd_seq_q;
  logic [   Rows-1:0] row_valid_q;
  logic [SeqBits-1:0] write_distance;
  logic               row_free;
  logic               write_fire;
  logic               read_fire;
  logic               coll_read_fire;
  logic [   Rows-1:0] release_mask;
  logic [   Rows-1:0] coll_release_mask;
  logic [   Rows-1:0] landed_mask;

  // A collective read fills each half in order and frees rows one at a time,
  // so a write needs only its own row to be free.
  assign write_distance = wr_seq_i - rd_seq_q;
  assign row_free = coll_i ? !row_valid_q[wr_seq_i[RowIdBits-1:0]] : !write_distance[SeqBits-1];

  assign wr_ready_o = !read_slot_q && row_free && !clear_i;
  assign rd_ready_o = read_slot_q && !clear_i && !coll_i;
  assign coll_rd_ready_o = read_slot_q && !clear_i && coll_i;
  assign write_fire = wr_valid_i && wr_ready_o;
  assign read_fire = rd_valid_i && rd_ready_o;
  assign coll_read_fire = coll_rd_valid_i && coll_rd_ready_o;

  always_comb begin
    for (int row = 0; row < Rows; row++) begin
      logic [RowIdBits-1:0] offset;
      offset            = RowIdBits'(row) - rd_seq_q[RowIdBits-1:0];
      release_mask[row] = release_i && ({1'b0, offset} < SeqBits'(release_rows_i));
    end
  end

  assign landed_mask = write_fire ? (Rows'(1) << wr_seq_i[RowIdBits-1:0]) : '0;
  assign coll_release_mask = coll_release_i ? (Rows'(1) << coll_release_row_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_seq_q    <= '0;
      row_valid_q <= '0;
    end else if (clear_i) begin
      rd_seq_q    <= '0;
      row_valid_q <= '0;
    end else begin
      if (release_i) begin
        rd_seq_q <= rd_seq_q + SeqBits'(release_rows_i);
      end
      row_valid_q <= (row_valid_q & ~release_mask & ~coll_release_mask) | landed_mask;
    end
  end

  assign rd_seq_o    = rd_seq_q;
  assign row_valid_o = row_valid_q;

  // ==========================================================================
  // Encode and rotate
  // ==========================================================================

  logic [Macros-1:0][     WordBits-1:0] burst_words;
  logic [Macros-1:0][WordCheckBits-1:0] burst_checks;
  logic [Macros-1:0][     WordBits-1:0] macro_wdata;
  logic [Macros-1:0][WordCheckBits-1:0] macro_wcheck;

  assign burst_words = wr_data_i;

  for (genvar word = 0; word < Macros; word++) begin : gen_encode
    for (genvar lane = 0; lane < LanesPerWord; lane++) begin : gen_lane
      gn_secded_enc u_enc (
          .data_i (burst_words[word][lane*LaneBits+:LaneBits]),
          .check_o(burst_checks[word][lane*CheckBits+:CheckBits])
      );
    end
  end

  // burst word w goes to macro (w + rot) mod 8
  always_comb begin
    for (int macro = 0; macro < Macros; macro++) begin
      logic [RotBits-1:0] word;
      word                = RotBits'(macro) - wr_rot_i;
      macro_wdata[macro]  = burst_words[word];
      macro_wcheck[macro] = burst_checks[word];
    end
  end

  // ==========================================================================
  // Macros
  // ==========================================================================

  logic [Macros-1:0][     WordBits-1:0] macro_rdata;
  logic [Macros-1:0][WordCheckBits-1:0] macro_rcheck;

  for (genvar macro = 0; macro < Macros; macro++) begin : gen_macro
    logic [RowIdBits-1:0] address;

    assign address = write_fire ? wr_seq_i[RowIdBits-1:0]
                   : coll_read_fire ? coll_rd_row_i : rd_addr_i[macro];

    gn_sram_1rw #(
        .Words(Rows),
        .Bits (WordBits)
    ) u_data (
        .clk_i  (clk_i),
        .ce_i   (write_fire || read_fire || coll_read_fire),
        .we_i   (write_fire),
        .addr_i (address),
        .wdata_i(macro_wdata[macro]),
        .rdata_o(macro_rdata[macro])
    );

    // Each data macro has its own check macro because reads address every
    // macro at a different row. Only the low Rows words are used.
    gn_sram_1rw #(
        .Words(CheckWords),
        .Bits (WordCheckBits)
    ) u_check (
        .clk_i  (clk_i),
        .ce_i   (write_fire || read_fire || coll_read_fire),
        .we_i   (write_fire),
        .addr_i (CheckAddrBits'(address)),
        .wdata_i(macro_wcheck[macro]),
        .rdata_o(macro_rcheck[macro])
    );
  end

  // ==========================================================================
  // Read data and correction
  // ==========================================================================

  logic                                rdata_valid_q;
  logic                                coll_rdata_valid_q;
  logic                                any_rdata_valid;
  logic [Macros-1:0][LanesPerWord-1:0] lane_single;
  logic [Macros-1:0][LanesPerWord-1:0] lane_double;
  logic [Macros-1:0][    WordBits-1:0] corrected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_valid_q      <= 1'b0;
      coll_rdata_valid_q <= 1'b0;
    end else begin
      rdata_valid_q      <= read_fire;
      coll_rdata_valid_q <= coll_read_fire;
    end
  end

  for (genvar macro = 0; macro < Macros; macro++) begin : gen_decode
    for (genvar lane = 0; lane < LanesPerWord; lane++) begin : gen_lane
      gn_secded_dec u_dec (
          .data_i  (macro_rdata[macro][lane*LaneBits+:LaneBits]),
          .check_i (macro_rcheck[macro][lane*CheckBits+:CheckBits]),
          .data_o  (corrected[macro][lane*LaneBits+:LaneBits]),
          .single_o(lane_single[macro][lane]),
          .double_o(lane_double[macro][lane])
      );
    end
  end

  // Read data leaves straight from the decoders in the cycle after the grant,
  // so the consumer registers it. The single-error output counts the corrected
  // lanes of the read, saturated to its width.
  localparam int unsigned EccMax = 2 ** EccBits - 1;

  logic [CountBits-1:0] single_count;

  always_comb begin
    single_count = '0;
    for (int macro = 0; macro < Macros; macro++) begin
      for (int lane = 0; lane < LanesPerWord; lane++) begin
        single_count += CountBits'(lane_single[macro][lane]);
      end
    end
  end

  assign any_rdata_valid = rdata_valid_q || coll_rdata_valid_q;
  assign rdata_valid_o = rdata_valid_q;
  assign coll_rdata_valid_o = coll_rdata_valid_q;
  assign rdata_o = corrected;
  if (EccBits >= CountBits) begin : gen_count
    assign rdata_single_o = any_rdata_valid ? EccBits'(single_count) : '0;
  end else begin : gen_saturate
    assign rdata_single_o = !any_rdata_valid ? '0
                          : (32'(single_count) > EccMax) ? EccBits'(EccMax) : EccBits'(single_count);
  end
  assign rdata_double_o = any_rdata_valid && (|lane_double);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic rows_addressed_valid;
  logic write_stall;
  logic read_stall;

  always_comb begin
    rows_addressed_valid = 1'b1;
    for (int macro = 0; macro < Macros; macro++) begin
      rows_addressed_valid &= row_valid_q[rd_addr_i[macro]];
    end
  end

  assign write_stall = wr_valid_i && !wr_ready_o && !clear_i;
  assign read_stall  = rd_valid_i && !rd_ready_o && !clear_i;

  if (Rows * RowBytes != Cfg.wfifo_bytes || RowBytes != 256) begin : gen_bad_size
    $error("gn_wfifo: %0d bytes is not a whole number of 256-byte rows", Cfg.wfifo_bytes);
  end

  a_write_row_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_fire |-> !row_valid_q[wr_seq_i[RowIdBits-1:0]]);

  a_read_rows_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_fire |-> rows_addressed_valid);

  a_coll_read_row_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coll_read_fire |-> row_valid_q[coll_rd_row_i]);

  a_coll_release_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coll_release_i && !clear_i |-> row_valid_q[coll_release_row_i]);

  a_coll_mode_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) coll_i |-> !rd_valid_i && !release_i);

  a_release_rows_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_i && !clear_i |-> (release_mask & ~row_valid_q) == '0);

  a_write_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_stall |=> wr_valid_i || clear_i);

  a_write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_stall |=> clear_i || $stable(
      {wr_seq_i, wr_rot_i, wr_data_i}
  ));

  a_read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_stall |=> rd_valid_i || clear_i);

  a_read_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_stall |=> clear_i || $stable(
      rd_addr_i
  ));
`endif

endmodule
