// ============================================================================
// gn_cmd_fetch.sv : command slot fetch, decode and legality
// ============================================================================

module gn_cmd_fetch
  import gn_pkg::*;
  import gn_cmd_pkg::*;
#(
    parameter gn_cfg_t Cfg = GnCfgFull,

    localparam int unsigned RowBytes   = HostDataBits / 8,
    localparam int unsigned RowBits    = $clog2(Cfg.ring_bytes / RowBytes),
    localparam int unsigned OffsetBits = $clog2(Cfg.ring_bytes)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                  allow_i,
    input  logic [OffsetBits-1:0] cmd_base_i,
    input  logic [           7:0] cmd_size_i,
    input  logic [           7:0] cmd_tail_i,
    input  logic                  head_load_i,
    output logic [           7:0] head_o,

    output logic                    fetch_valid_o,
    input  logic                    fetch_ready_i,
    output logic [     RowBits-1:0] fetch_row_o,
    input  logic                    fetch_rsp_valid_i,
    input  logic [HostDataBits-1:0] fetch_rsp_data_i,
    input  logic                    fetch_rsp_double_i,

    output logic        cmd_valid_o,
    input  logic        cmd_ready_i,
    output gn_cmd_dec_t cmd_o,
    input  logic        discard_i,
    output logic        busy_o
);

  localparam int unsigned SlotWords = CmdSlotBytes / 8;
  localparam int unsigned Dim = Cfg.array_dim;
  localparam logic [MaxPu-1:0] ValidPus = MaxPu'((32'd1 << Cfg.num_pu) - 1);

  typedef enum logic [2:0] {
    FetchIdle,
    FetchRow0,
    FetchRow1,
    FetchWait,
    FetchSplit,
    FetchShard,
    FetchCheck,
    FetchHold
  } fetch_state_e;

  // ==========================================================================
  // Exact division by the PU count
  // ==========================================================================

  // N / P for P = 2^t * q with q odd is (N >> t) times the inverse of q
  // modulo 2^32, which is exact when P divides N. The quotient bound tells
  // whether it does.
  function automatic logic [31:0] odd_inverse(input logic [3:0] odd);
    case (odd)
      4'd3:    return 32'hAAAA_AAAB;
      4'd5:    return 32'hCCCC_CCCD;
      4'd7:    return 32'hB6DB_6DB7;
      4'd9:    return 32'h38E3_8E39;
      4'd11:   return 32'hBA2E_8BA3;
      4'd13:   return 32'hC4EC_4EC5;
      4'd15:   return 32'hEEEE_EEEF;
      default: return 32'h0000_0001;
    endcase
  endfunction

  function automatic logic [31:0] odd_bound(input logic [3:0] odd);
    case (odd)
      4'd3:    return 32'h5555_5555;
      4'd5:    return 32'h3333_3333;
      4'd7:    return 32'h2492_4924;
      4'd9:    return 32'h1C71_C71C;
      4'd11:   return 32'h1745_D174;
      4'd13:   return 32'h13B1_3B13;
      4'd15:   return 32'h1111_1111;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // ==========================================================================
  // Fetch
  // ==========================================================================

  fetch_state_e                        state_q;
  logic         [           7:0]       head_q;
  logic         [           1:0]       got_q;
  logic         [ SlotWords-1:0][63:0] slot_q;
  logic                                double_q;
  logic         [   RowBits-1:0]       row0_q;

  logic         [OffsetBits-1:0]       slot_addr;
  logic         [           7:0]       head_next;

  assign slot_addr = OffsetBits'({cmd_base_i[OffsetBits-1:7], 7'd0} + (OffsetBits'(head_q) << 7));
  assign head_next = (head_q + 8'd1 == cmd_size_i) ? 8'd0 : head_q + 8'd1;
  assign head_o = head_q;

  assign fetch_valid_o = (state_q == FetchRow0) || (state_q == FetchRow1);
  assign fetch_row_o = (state_q == FetchRow0) ? slot_addr[OffsetBits-1:6] : row0_q + 1'b1;

  // ==========================================================================
  // Decode
  // ==========================================================================

  gn_cmd_hdr_t               hdr;
  gn_cmd_sem_t               sem;
  gn_gemm_dims_t             dims;
  gn_gemm_mode_t             mode;
  gn_sem_body_t              sem_body;
  logic          [MaxPu-1:0] pu_mask;
  logic          [      4:0] pu_count;
  logic          [      2:0] pu_shift;
  logic          [      3:0] pu_odd;
  logic                      body_zero_from3;
  logic                      body_zero_from4;
  logic                      body_zero_from12;
  logic                      addr_high;
  logic                      addr_align;
  logic                      gemm_bad;
  logic                      os_split;

  assign hdr      = gn_cmd_hdr_t'(slot_q[SlotWordHdr]);
  assign sem      = gn_cmd_sem_t'(slot_q[SlotWordSem]);
  assign dims     = gn_gemm_dims_t'(slot_q[GemmWordDims]);
  assign mode     = gn_gemm_mode_t'(slot_q[GemmWordMode]);
  assign sem_body = gn_sem_body_t'(slot_q[SemWordBody]);
  assign pu_mask  = hdr.pu_mask;

  always_comb begin
    pu_count = '0;
    for (int pu = 0; pu < MaxPu; pu++) begin
      pu_count += 5'(pu_mask[pu]);
    end
    pu_shift = 3'd0;
    for (int bit_index = $bits(pu_count) - 1; bit_index >= 0; bit_index--) begin
      if (pu_count[bit_index] && (pu_count & ((5'd1 << bit_index) - 5'd1)) == '0) begin
        pu_shift = 3'(bit_index);
      end
    end
    pu_odd = 4'(pu_count >> pu_shift);
  end

  always_comb begin
    body_zero_from3  = 1'b1;
    body_zero_from4  = 1'b1;
    body_zero_from12 = 1'b1;
    for (int word = 3; word < SlotWords; word++) begin
      if (slot_q[word] != '0) begin
        body_zero_from3 = 1'b0;
        if (word >= 4) body_zero_from4 = 1'b0;
        if (word >= 12) body_zero_from12 = 1'b0;
      end
    end
  end

  always_comb begin
    addr_high = 1'b0;
    for (int word = GemmWordXAddr; word <= GemmWordYAddr; word++) begin
      if (slot_q[word][63:32] != '0) addr_high = 1'b1;
    end
    addr_align = (slot_q[GemmWordXAddr][5:0] != '0) || (slot_q[GemmWordWAddr][7:0] != '0) ||
        (slot_q[GemmWordWsAddr][5:0] != '0) || (slot_q[GemmWordRAddr][5:0] != '0) ||
        (slot_q[GemmWordYAddr][5:0] != '0) || (slot_q[GemmWordStrides][5:0] != '0) ||
        (slot_q[GemmWordStrides][37:32] != '0) || (slot_q[GemmWordRStride][5:0] != '0);
  end

  // OS-S applies by default whenever the mask holds more than one PU
  assign os_split = (hdr.policy == PolOsS) || (hdr.policy == PolAuto && pu_count > 5'd1);

  assign gemm_bad = (pu_mask == '0) || ((pu_mask & ~ValidPus) != '0) || (dims.m == '0) ||
      (32'(dims.m) > Dim) || (dims.k == '0) || (32'(dims.k) > Cfg.max_k) || (dims.n == '0) ||
      addr_high || addr_align || (mode.dtype > DtFp8E4m3) || (mode.rsvd10 != '0) ||
      (mode.rsvd6 != '0) || (mode.rsvd2 != '0) || !body_zero_from12 ||
      (hdr.dataflow == 2'd3) || (hdr.policy > PolIsSt) ||
      (hdr.policy == PolSingle && pu_count != 5'd1);

  // ==========================================================================
  // Decode pipeline
  // ==========================================================================

  gn_cmd_dec_t         dec_q;
  logic         [31:0] shifted_q;
  logic         [31:0] quotient_q;
  logic         [ 3:0] odd_q;
  logic                split_q;
  logic                header_bad;
  gn_cmd_kind_e        kind;

  assign header_bad = (hdr.rsvd53 != '0) || (hdr.rsvd29 != '0) || (hdr.rsvd21 != '0) ||
      (hdr.rsvd11 != '0);

  always_comb begin
    case (hdr.opcode)
      OpNop: kind = body_zero_from3 ? KindNop : KindIllegal;
      OpBarrier: kind = body_zero_from3 ? KindBarrier : KindIllegal;
      OpSemaphore: begin
        if (!body_zero_from4 || sem_body.rsvd43 != '0 || sem_body.rsvd34 != '0 ||
            sem_body.op > SemWait) begin
          kind = KindIllegal;
        end else begin
          kind = (sem_body.op == SemAdd) ? KindSemAdd : KindSemWait;
        end
      end
      OpGemm: begin
        if (gemm_bad) begin
          kind = KindIllegal;
        end else if (hdr.policy > PolOsS) begin
          kind = KindUnsupported;
        end else begin
          kind = KindWork;
        end
      end
      OpAttention, OpVector, OpReduce, OpBroadcast, OpShift, OpMoe: kind = KindUnsupported;
      default: kind = KindIllegal;
    endcase
    if (header_bad) kind = KindIllegal;
    if (double_q) kind = KindIllegal;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= FetchIdle;
      head_q   <= '0;
      got_q    <= '0;
      double_q <= 1'b0;
      row0_q   <= '0;
    end else begin
      if (head_load_i) begin
        head_q <= cmd_tail_i;
      end
      case (state_q)
        FetchIdle: begin
          got_q    <= '0;
          double_q <= 1'b0;
          if (allow_i && head_q != cmd_tail_i && !head_load_i) begin
            state_q <= FetchRow0;
          end
        end
        FetchRow0: begin
          if (fetch_ready_i) begin
            state_q <= FetchRow1;
            row0_q  <= fetch_row_o;
            head_q  <= head_next;
          end
        end
        FetchRow1: begin
          if (fetch_ready_i) state_q <= FetchWait;
        end
        FetchWait: begin
          if (got_q == 2'd2) state_q <= FetchSplit;
        end
        FetchSplit: state_q <= FetchShard;
        FetchShard: state_q <= FetchCheck;
        FetchCheck: state_q <= FetchHold;
        default: begin
          if (cmd_ready_i || discard_i) state_q <= FetchIdle;
        end
      endcase
      if (fetch_rsp_valid_i) begin
        got_q <= got_q + 2'd1;
        double_q <= double_q || fetch_rsp_double_i;
      end
    end
  end

  // slot rows land in arrival order
  always_ff @(posedge clk_i) begin
    if (fetch_rsp_valid_i) begin
      for (int word = 0; word < RowBytes / 8; word++) begin
        slot_q[32'(got_q[0])*(RowBytes/8)+word] <= fetch_rsp_data_i[word*64+:64];
      end
    end
  end

  // shard width in three steps: shift, multiply, range check
  always_ff @(posedge clk_i) begin
    if (state_q == FetchSplit) begin
      shifted_q <= dims.n >> pu_shift;
      odd_q     <= pu_odd;
      split_q   <= os_split;
    end
    if (state_q == FetchShard) begin
      quotient_q <= shifted_q * odd_inverse(odd_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == FetchCheck) begin
      dec_q.kind               <= kind;
      dec_q.err_code           <= double_q ? ErrEccUncorr : ErrIllegalCmd;
      dec_q.opcode             <= hdr.opcode;
      dec_q.irq                <= hdr.irq;
      dec_q.tag                <= slot_q[SlotWordTag];
      dec_q.wait_en            <= hdr.sem_wait_en;
      dec_q.wait_idx           <= hdr.sem_wait_idx;
      dec_q.wait_value         <= sem.sem_wait_value;
      dec_q.signal_en          <= hdr.sem_signal_en;
      dec_q.signal_idx         <= hdr.sem_signal_idx;
      dec_q.signal_amount      <= sem.sem_signal_amount;
      dec_q.pu_set             <= (pu_mask == '0) ? ValidPus : (pu_mask & ValidPus);
      dec_q.sem_idx            <= sem_body.idx;
      dec_q.sem_value          <= sem_body.value;
      dec_q.dataflow           <= hdr.dataflow;
      dec_q.gemm.dtype         <= mode.dtype;
      dec_q.gemm.out_fmt       <= mode.out_fmt;
      dec_q.gemm.residual_en   <= mode.residual_en;
      dec_q.gemm.residual_bf16 <= mode.residual_bf16;
      dec_q.gemm.m             <= dims.m;
      dec_q.gemm.k             <= dims.k;
      dec_q.gemm.n             <= split_q ? quotient_q : dims.n;
      dec_q.gemm.x_scale       <= mode.x_scale;
      dec_q.gemm.out_scale     <= slot_q[GemmWordRStride][63:32];
      dec_q.gemm.x_addr        <= slot_q[GemmWordXAddr][31:0];
      dec_q.gemm.w_addr        <= slot_q[GemmWordWAddr][31:0];
      dec_q.gemm.ws_addr       <= slot_q[GemmWordWsAddr][31:0];
      dec_q.gemm.r_addr        <= slot_q[GemmWordRAddr][31:0];
      dec_q.gemm.y_addr        <= slot_q[GemmWordYAddr][31:0];
      dec_q.gemm.x_stride      <= slot_q[GemmWordStrides][31:0];
      dec_q.gemm.y_stride      <= slot_q[GemmWordStrides][63:32];
      dec_q.gemm.r_stride      <= slot_q[GemmWordRStride][31:0];
      if (kind == KindWork && split_q && (shifted_q << pu_shift != dims.n || quotient_q > odd_bound(
              odd_q
          ))) begin
        dec_q.kind <= KindIllegal;
      end
    end
  end

  assign cmd_valid_o = (state_q == FetchHold);
  assign cmd_o = dec_q;
  assign busy_o = (state_q != FetchIdle);

  logic unused_bits;
  assign unused_bits = ^{cmd_base_i[6:0], slot_addr[5:0]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_two_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_rsp_valid_i |-> got_q < 2'd2);

  a_hold_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_o && !cmd_ready_i && !discard_i |=> cmd_valid_o && $stable(
      cmd_o
  ));

  a_shard_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_o && cmd_o.kind == KindWork && split_q |->
      64'(cmd_o.gemm.n) * 64'(pu_count) == 64'(dims.n));

  a_no_load_while_fetching :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_load_i |-> state_q == FetchIdle || state_q == FetchHold);
`endif

endmodule
