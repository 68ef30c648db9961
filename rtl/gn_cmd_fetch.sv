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
  localparam int unsigned NumPu = Cfg.num_pu;
  localparam int unsigned MeshRows = Cfg.num_pu / Cfg.mesh_width;
  localparam logic [32:0] AddrLimit = 33'h1_0000_0000;
  localparam logic [36:0] ShiftBufferBytes = 37'(Cfg.abuf_bytes);
  localparam int unsigned AbufRows = Cfg.abuf_bytes / 256;
  localparam int unsigned AccHalf = Cfg.accbuf_bytes / 2;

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
  logic         [   RowBits-1:0]       row_q;

  logic         [OffsetBits-1:0]       slot_addr;
  logic         [           7:0]       head_next;

  assign slot_addr = OffsetBits'({cmd_base_i[OffsetBits-1:7], 7'd0} + (OffsetBits'(head_q) << 7));
  assign head_next = (head_q + 8'd1 == cmd_size_i) ? 8'd0 : head_q + 8'd1;
  assign head_o = head_q;

  // the slot's first row is taken as the fetch starts, so CMD_BASE reaches
  // no output
  assign fetch_valid_o = (state_q == FetchRow0) || (state_q == FetchRow1);
  assign fetch_row_o = row_q;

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
  logic                      body_zero_from7;
  logic                      body_zero_from8;
  logic                      body_zero_from13;
  logic                      addr_high;
  logic                      addr_align;
  logic                      gemm_bad;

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
    body_zero_from7  = 1'b1;
    body_zero_from8  = 1'b1;
    body_zero_from13 = 1'b1;
    for (int word = 3; word < SlotWords; word++) begin
      if (slot_q[word] != '0) begin
        body_zero_from3 = 1'b0;
        if (word >= 4) body_zero_from4 = 1'b0;
        if (word >= 7) body_zero_from7 = 1'b0;
        if (word >= 8) body_zero_from8 = 1'b0;
        if (word >= 13) body_zero_from13 = 1'b0;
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

  assign gemm_bad = (pu_mask == '0) || ((pu_mask & ~ValidPus) != '0) || (dims.m == '0) ||
      (32'(dims.m) > Dim) || (dims.k == '0) || (32'(dims.k) > Cfg.max_k) || (dims.n == '0) ||
      addr_high || addr_align || (mode.dtype > DtFp8E4m3) || (mode.rsvd11 != '0) ||
      (mode.rsvd6 != '0) || (mode.rsvd2 != '0) || !body_zero_from13 ||
      (slot_q[GemmWordRoot][63:8] != '0) || (hdr.dataflow == 2'd3) || (hdr.policy > PolIsSt);

  // ==========================================================================
  // Placement policy
  // ==========================================================================

  gn_policy_e gemm_policy;
  logic       policy_bad;
  logic       n_multiple;
  logic       partitioned;
  logic       gemm_split;

  gn_cmd_policy #(
      .Cfg(Cfg)
  ) u_policy (
      .clk_i       (clk_i),
      .pu_mask_i   (pu_mask),
      .pu_count_i  (pu_count),
      .policy_i    (hdr.policy),
      .m_i         (dims.m),
      .k_i         (dims.k),
      .n_i         (dims.n),
      .x_stride_i  (slot_q[GemmWordStrides][31:0]),
      .root_i      (slot_q[GemmWordRoot][7:0]),
      .products_i  (state_q == FetchSplit),
      .compares_i  (state_q == FetchShard),
      .gather_i    (mode.x_gather),
      .n_multiple_i(n_multiple),
      .policy_o    (gemm_policy),
      .bad_o       (policy_bad)
  );

  assign partitioned = (gemm_policy == PolIsS) || (gemm_policy == PolOsSt) ||
      (gemm_policy == PolIsSt);
  assign gemm_split = (hdr.opcode == OpGemm) && (gemm_policy == PolOsS);

  // ==========================================================================
  // Activation all-gather of an OS-S GEMM
  // ==========================================================================

  logic        gather;
  logic        gather_bad;
  logic [31:0] k_shifted_q;
  logic [31:0] k_quotient_q;
  logic [31:0] quotient_q;
  logic [ 3:0] odd_q;
  logic [ 8:0] slice_words;
  logic [13:0] slot_total;
  logic [33:0] resid_row;
  logic [39:0] operand_bytes;
  logic        gather_fit_bad;

  assign gather = (hdr.opcode == OpGemm) && mode.x_gather;

  // illegal bodies, while the shapes the gather does not take are UNSUPPORTED
  assign gather_bad = !(hdr.policy == PolAuto || hdr.policy == PolOsS) || (pu_count < 5'd2);

  always_ff @(posedge clk_i) begin
    if (state_q == FetchSplit) begin
      k_shifted_q <= 32'(dims.k[15:6]) >> pu_shift;
    end
    if (state_q == FetchShard) begin
      k_quotient_q <= k_shifted_q * odd_inverse(odd_q);
    end
  end

  // P slots of roundup(M x Ks, 256) bytes, and the scales and residual of one shard
  assign slice_words = 9'((11'(dims.m[5:0]) * 11'(k_quotient_q[7:0]) + 11'd3) >> 2);
  assign slot_total = 14'(pu_count) * 14'(slice_words);
  assign resid_row = ((34'(quotient_q) << (mode.residual_bf16 ? 1 : 2)) + 34'd63) & ~34'd63;
  assign operand_bytes = (40'(quotient_q) << 2) +
      (mode.residual_en ? 40'(dims.m[5:0]) * 40'(resid_row) : 40'd0);
  assign gather_fit_bad = (dims.k[5:0] != '0) || (k_shifted_q << pu_shift) != 32'(dims.k[15:6]) ||
      k_quotient_q > odd_bound(
      odd_q
  ) || slot_total > 14'(AbufRows) || operand_bytes > 40'(AccHalf) || (hdr.dataflow == DfIs) ||
      (hdr.dataflow == DfAuto && 34'(dims.k) * 34'd2 < 34'(quotient_q) * 34'd3);


  // ==========================================================================
  // Collective bodies
  // ==========================================================================

  typedef enum logic [1:0] {
    TopoChain   = 2'd0,
    TopoRows    = 2'd1,
    TopoColumns = 2'd2
  } topo_e;

  logic        is_reduce;
  logic        is_bcast;
  logic        is_shift;
  logic        is_coll;
  logic [63:0] body;
  logic [15:0] coll_rows;
  logic [15:0] coll_width;
  logic [ 7:0] coll_root;
  logic [63:0] coll_src;
  logic [63:0] coll_dst;
  logic [31:0] coll_src_stride;
  logic [31:0] coll_dst_stride;
  logic [31:0] coll_dst_step;
  logic [ 3:0] coll_steps;
  logic [ 1:0] coll_topo;
  logic        coll_dir;
  logic [ 1:0] reduce_dtype;
  logic [ 2:0] reduce_ofmt;
  logic [ 1:0] osize_shift;
  logic [18:0] src_row_bytes;
  logic [18:0] dst_row_bytes;
  logic        root_in_mask;
  logic [ 4:0] group;
  logic        coll_bad;

  assign is_reduce = (hdr.opcode == OpReduce);
  assign is_bcast  = (hdr.opcode == OpBroadcast);
  assign is_shift  = (hdr.opcode == OpShift);
  assign is_coll   = is_reduce || is_bcast || is_shift;
  assign body      = slot_q[3];

  always_comb begin
    coll_rows       = body[15:0];
    coll_width      = body[31:16];
    coll_root       = body[39:32];
    coll_steps      = is_shift ? body[35:32] : 4'd1;
    coll_topo       = is_shift ? body[37:36] : 2'd0;
    coll_dir        = is_shift && body[38];
    reduce_dtype    = body[41:40];
    reduce_ofmt     = body[46:44];
    coll_src        = is_reduce ? slot_q[5] : slot_q[4];
    coll_dst        = is_reduce ? slot_q[6] : slot_q[5];
    coll_src_stride = is_reduce ? slot_q[7][31:0] : slot_q[6][31:0];
    coll_dst_stride = is_reduce ? slot_q[7][63:32] : slot_q[6][63:32];
    coll_dst_step   = is_shift ? slot_q[7][31:0] : 32'd0;
    case (reduce_ofmt)
      3'd0:    osize_shift = 2'd2;
      3'd1:    osize_shift = 2'd1;
      3'd4:    osize_shift = 2'd3;
      default: osize_shift = 2'd0;
    endcase
    src_row_bytes = is_reduce ? {coll_width, 3'd0} : 19'(coll_width);
    dst_row_bytes = is_reduce ? (19'(coll_width) << osize_shift) : 19'(coll_width);
    root_in_mask  = (coll_root[7:4] == '0) && pu_mask[coll_root[3:0]];
    case (coll_topo)
      TopoRows:    group = 5'(Cfg.mesh_width);
      TopoColumns: group = 5'(MeshRows);
      default:     group = pu_count;
    endcase
  end

  // rules that need no arithmetic on two fields
  always_comb begin
    coll_bad = (pu_mask == '0) || ((pu_mask & ~ValidPus) != '0) || (hdr.dataflow != DfAuto) ||
        (hdr.policy != PolAuto) || (coll_rows == '0) || (coll_src[63:32] != '0) ||
        (coll_dst[63:32] != '0) || (coll_dst[5:0] != '0) || (coll_dst_stride[5:0] != '0);
    if (is_reduce) begin
      coll_bad |= (coll_width == '0) || !root_in_mask || (reduce_dtype > 2'd1) ||
          (reduce_ofmt > 3'd4) || (coll_src[7:0] != '0) || (coll_src_stride[7:0] != '0) ||
          (coll_rows > 16'd1 && (coll_src_stride < 32'(src_row_bytes) ||
                                 coll_dst_stride < 32'(dst_row_bytes))) ||
          (body[43:42] != '0) || (body[63:47] != '0) || !body_zero_from8;
    end else begin
      coll_bad |= (coll_src[5:0] != '0) || (coll_src_stride[5:0] != '0) ||
          (coll_width == '0) || (coll_width[2:0] != '0) ||
          (coll_rows > 16'd1 && (coll_src_stride < 32'(coll_width) ||
                                 coll_dst_stride < 32'(coll_width)));
    end
    if (is_bcast) begin
      coll_bad |= !root_in_mask || (body[63:40] != '0) || !body_zero_from7;
    end
    if (is_shift) begin
      coll_bad |= (coll_topo == 2'd3) || (coll_topo != TopoChain && pu_mask != ValidPus) ||
          (coll_steps == '0) || (5'(coll_steps) >= group) || (coll_dst_step[5:0] != '0) ||
          (body[63:39] != '0) || (slot_q[7][63:32] != '0) || !body_zero_from8;
    end
  end

  // Address ranges in three steps: products, sums, compares
  logic [47:0] src_product_q;
  logic [47:0] dst_product_q;
  logic [35:0] step_product_q;
  logic [32:0] block_q;
  logic [49:0] src_end_q;
  logic [49:0] dst_end_q;
  logic [49:0] step_need_q;
  logic [36:0] buffer_q;
  logic        range_bad;

  always_ff @(posedge clk_i) begin
    if (state_q == FetchSplit) begin
      src_product_q <= 48'(coll_rows) * 48'(coll_src_stride);
      dst_product_q <= 48'(coll_rows) * 48'(coll_dst_stride);
      step_product_q <= 36'(coll_steps - 4'd1) * 36'(coll_dst_step);
      block_q <= 33'(coll_rows) * 33'({11'(coll_width[15:6]) + 11'(coll_width[5:0] != '0), 6'd0});
    end
    if (state_q == FetchShard) begin
      src_end_q   <= 50'(coll_src[31:0]) + 50'(src_product_q) - 50'(coll_src_stride) +
          50'(src_row_bytes);
      dst_end_q   <= 50'(coll_dst[31:0]) + 50'(dst_product_q) - 50'(coll_dst_stride) +
          50'(dst_row_bytes) + (is_shift ? 50'(step_product_q) : 50'd0);
      step_need_q <= 50'(dst_product_q) - 50'(coll_dst_stride) + 50'(coll_width);
      buffer_q <= 37'(coll_steps - 4'd1) * 37'({block_q[32:8] + 25'(block_q[7:0] != '0), 8'd0});
    end
  end

  assign range_bad = (src_end_q > 50'(AddrLimit)) || (dst_end_q > 50'(AddrLimit)) ||
      (is_shift && coll_steps > 4'd1 &&
       (step_need_q > 50'(coll_dst_step) || buffer_q > ShiftBufferBytes));

  // chain order of the members
  function automatic logic [MaxPu*4-1:0] chain_positions();
    logic [MaxPu*4-1:0] table_bits;
    table_bits = '0;
    for (int unsigned pu = 0; pu < NumPu; pu++) begin
      table_bits[pu*4+:4] = 4'(chain_pos(NumPu, Cfg.mesh_width, pu));
    end
    return table_bits;
  endfunction

  localparam logic [MaxPu*4-1:0] ChainPos = chain_positions();

  gn_coll_plan_t plan;

  always_comb begin
    plan         = '0;
    plan.members = pu_mask & ValidPus;
    for (int unsigned position = 0; position < NumPu; position++) begin
      plan.ring[position] = pu_mask[chain_pu(NumPu, Cfg.mesh_width, position)];
    end
    plan.root     = coll_root[3:0];
    plan.root_pos = ChainPos[coll_root[3:0]*4+:4];
    plan.single   = (pu_count == 5'd1);
    if (is_reduce) begin
      if (coll_width > 16'd32 || (coll_rows > 16'd1 && coll_src_stride[8])) plan.halves = 2'b11;
      else plan.halves = coll_src[8] ? 2'b10 : 2'b01;
    end
    plan.topo = coll_topo;
    plan.dir  = coll_dir || gather;
  end

  // ==========================================================================
  // VECTOR body
  // ==========================================================================

  gn_vec_t vec;
  logic    vec_bad;

  gn_cmd_vec #(
      .Cfg(Cfg)
  ) u_vec (
      .clk_i     (clk_i),
      .slot_i    (slot_q),
      .products_i(state_q == FetchSplit),
      .sums_i    (state_q == FetchShard),
      .check_i   (state_q == FetchCheck),
      .vec_o     (vec),
      .bad_o     (vec_bad)
  );

  // ==========================================================================
  // MOE body
  // ==========================================================================

  logic moe_bad;

  gn_cmd_moe #(
      .Cfg(Cfg)
  ) u_moe (
      .clk_i     (clk_i),
      .slot_i    (slot_q),
      .pu_count_i(pu_count),
      .products_i(state_q == FetchSplit),
      .sums_i    (state_q == FetchShard),
      .bad_o     (moe_bad)
  );

  // ==========================================================================
  // Decode pipeline
  // ==========================================================================

  gn_cmd_dec_t         dec_q;
  logic         [31:0] shifted_q;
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
        if (gemm_bad || policy_bad || (gather && gather_bad)) begin
          kind = KindIllegal;
        end else if (gather) begin
          kind = KindColl;
        end else if (partitioned) begin
          kind = KindUnsupported;
        end else begin
          kind = KindWork;
        end
      end
      OpReduce, OpBroadcast, OpShift: kind = coll_bad ? KindIllegal : KindColl;
      OpVector: kind = KindWork;
      OpMoe: kind = moe_bad ? KindIllegal : KindUnsupported;
      OpAttention: kind = KindUnsupported;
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
      row_q    <= '0;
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
            row_q   <= slot_addr[OffsetBits-1:6];
          end
        end
        FetchRow0: begin
          if (fetch_ready_i) begin
            state_q <= FetchRow1;
            row_q   <= row_q + 1'b1;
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
    end
    if (state_q == FetchShard) begin
      quotient_q <= shifted_q * odd_inverse(odd_q);
    end
    if (state_q == FetchCheck) begin
      split_q <= gemm_split;
    end
  end

  assign n_multiple = (shifted_q << pu_shift == dims.n) && (quotient_q <= odd_bound(odd_q));

  always_ff @(posedge clk_i) begin
    if (state_q == FetchCheck) begin
      dec_q.kind <= kind;
      dec_q.err_code <= double_q ? ErrEccUncorr : ErrIllegalCmd;
      dec_q.opcode <= hdr.opcode;
      dec_q.irq <= hdr.irq;
      dec_q.tag <= slot_q[SlotWordTag];
      dec_q.wait_en <= hdr.sem_wait_en;
      dec_q.wait_idx <= hdr.sem_wait_idx;
      dec_q.wait_value <= sem.sem_wait_value;
      dec_q.signal_en <= hdr.sem_signal_en;
      dec_q.signal_idx <= hdr.sem_signal_idx;
      dec_q.signal_amount <= sem.sem_signal_amount;
      dec_q.pu_set <= (pu_mask == '0 || is_coll || gather) ? ValidPus : (pu_mask & ValidPus);
      dec_q.sem_idx <= sem_body.idx;
      dec_q.sem_value <= sem_body.value;
      dec_q.dataflow <= hdr.dataflow;
      dec_q.gemm.dtype <= mode.dtype;
      dec_q.gemm.out_fmt <= mode.out_fmt;
      dec_q.gemm.residual_en <= mode.residual_en;
      dec_q.gemm.residual_bf16 <= mode.residual_bf16;
      dec_q.gemm.gather <= gather;
      dec_q.gemm.m <= dims.m;
      dec_q.gemm.k <= dims.k;
      dec_q.gemm.n <= gemm_split ? quotient_q : dims.n;
      dec_q.gemm.x_scale <= mode.x_scale;
      dec_q.gemm.out_scale <= slot_q[GemmWordRStride][63:32];
      dec_q.gemm.x_addr <= slot_q[GemmWordXAddr][31:0];
      dec_q.gemm.w_addr <= slot_q[GemmWordWAddr][31:0];
      dec_q.gemm.ws_addr <= slot_q[GemmWordWsAddr][31:0];
      dec_q.gemm.r_addr <= slot_q[GemmWordRAddr][31:0];
      dec_q.gemm.y_addr <= slot_q[GemmWordYAddr][31:0];
      dec_q.gemm.x_stride <= slot_q[GemmWordStrides][31:0];
      dec_q.gemm.y_stride <= slot_q[GemmWordStrides][63:32];
      dec_q.gemm.r_stride <= slot_q[GemmWordRStride][31:0];
      dec_q.coll <= '0;
      dec_q.plan <= plan;
      dec_q.vec <= (hdr.opcode == OpVector) ? vec : '0;
      if (is_coll) begin
        dec_q.coll.rows       <= coll_rows;
        dec_q.coll.width      <= coll_width;
        dec_q.coll.steps      <= coll_steps;
        dec_q.coll.src_addr   <= coll_src[31:0];
        dec_q.coll.dst_addr   <= coll_dst[31:0];
        dec_q.coll.src_stride <= coll_src_stride;
        dec_q.coll.dst_stride <= coll_dst_stride;
        dec_q.coll.dst_step   <= coll_dst_step;
      end
      // the slices move as a SHIFT of Ks-byte rows
      if (gather) begin
        dec_q.coll.rows  <= dims.m;
        dec_q.coll.width <= {k_quotient_q[9:0], 6'd0};
        dec_q.coll.steps <= 4'(pu_count - 5'd1);
      end
      if (is_reduce) begin
        dec_q.coll.dtype     <= gn_dtype_e'(reduce_dtype);
        dec_q.coll.out_fmt   <= reduce_ofmt;
        dec_q.coll.scale     <= slot_q[4][31:0];
        dec_q.coll.out_scale <= slot_q[4][63:32];
      end
      if (kind == KindColl && is_coll && range_bad) begin
        dec_q.kind <= KindIllegal;
      end
      if (kind == KindWork && hdr.opcode == OpVector && vec_bad) begin
        dec_q.kind <= KindIllegal;
      end
      if (kind == KindColl && gather && gather_fit_bad) begin
        dec_q.kind <= KindUnsupported;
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

  a_vector_part_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_o && cmd_o.opcode != OpVector |-> cmd_o.vec == '0);

  a_no_load_while_fetching :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_load_i |-> state_q == FetchIdle || state_q == FetchHold);
`endif

endmodule
