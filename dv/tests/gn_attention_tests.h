// ============================================================================
// gn_attention_tests.h : top-level ATTENTION tests
// ============================================================================

// Included by gn_top_tests.cpp inside its unnamed namespace, after the vector
// and thermal tests, whose helpers it uses, so it includes nothing itself.

// ============================================================================
// Operands and commands
// ============================================================================

constexpr uint64_t kAttnBudget   = 4000000;
constexpr uint64_t kAttnWatchdog = 8000000;
const float        kAttnScale    = 1.0f / std::sqrt(128.0f);

// One ATTENTION command. Operands that a test does not give are drawn at
// random, separately for every PU of the mask.
struct AttnCase {
  uint32_t              heads     = 8;
  uint32_t              ctx       = 256;
  VecFmt                out_fmt   = VecFmt::kBf16;
  uint16_t              mask      = 1;
  std::vector<uint32_t> lengths;
  bool                  len_en    = false;
  float                 scale     = kAttnScale;
  float                 v_scale   = 0.03125f;
  float                 out_scale = 0.0f;
  uint32_t              q_stride  = 0;
  int                   low_exp   = -3;
  int                   high_exp  = 2;

  // codes given by the test, the same on every PU
  std::function<uint8_t(uint32_t, uint32_t)> q_code;
  std::function<uint8_t(uint32_t, uint32_t)> k_code;
  std::function<uint8_t(uint32_t, uint32_t)> v_code;

  // a cache already in memory, at the addresses and panel pitch given
  uint64_t k_addr  = 0;
  uint64_t v_addr  = 0;
  uint32_t v_panel = 0;

  Header header;
};

uint8_t attn_random_code(std::mt19937_64& random, int low_exp, int high_exp) {
  std::uniform_int_distribution<int> exponent(low_exp, high_exp);
  std::uniform_int_distribution<int> mantissa(0, 7);
  std::uniform_int_distribution<int> sign(0, 1);
  return static_cast<uint8_t>((sign(random) << 7) | ((7 + exponent(random)) << 3) | mantissa(random));
}

CmdSlot encode_attention(const Header& given, const AttentionBody& body) {
  Header header = given;
  header.opcode = kOpAttention;
  CmdSlot slot  = encode_header(header);
  slot.words[3] = body.heads | (uint64_t{body.len_en} << 8) | (uint64_t(static_cast<uint32_t>(body.out_fmt)) << 12) |
                  (uint64_t{body.head_dim} << 16) | (uint64_t{body.ctx} << 32);
  slot.words[4]  = float_bits(body.scale) | (uint64_t{float_bits(body.v_scale)} << 32);
  slot.words[5]  = float_bits(body.out_scale) | (uint64_t{body.q_stride} << 32);
  slot.words[6]  = body.q_addr;
  slot.words[7]  = body.k_addr;
  slot.words[8]  = body.v_addr;
  slot.words[9]  = body.y_addr;
  slot.words[10] = body.len_addr;
  slot.words[11] = body.y_stride | (uint64_t{body.v_panel} << 32);
  return slot;
}

// K and V tokens that the stream reads, CTX rounded up to its bursts
uint32_t attn_k_tokens(const AttentionBody& body) {
  return attention_is_mqa(body) ? static_cast<uint32_t>(round_up(body.ctx, 32))
                                : static_cast<uint32_t>(round_up(body.ctx, 2));
}

uint32_t attn_v_tokens(const AttentionBody& body) {
  return attention_is_mqa(body) ? static_cast<uint32_t>(round_up(body.ctx, 8))
                                : static_cast<uint32_t>(round_up(body.ctx, 2));
}

// Writes the logical K and V of one PU in the layout of section 9.1.2.
void place_cache(Bench& b, unsigned pu, const AttentionBody& body, const std::vector<uint8_t>& k,
                 const std::vector<uint8_t>& v) {
  const uint32_t kt = attn_k_tokens(body);
  const uint32_t vt = attn_v_tokens(body);
  if (!attention_is_mqa(body)) {
    preload(b, pu, body.k_addr, std::vector<uint8_t>(k.begin(), k.begin() + 128ull * kt));
    preload(b, pu, body.v_addr, std::vector<uint8_t>(v.begin(), v.begin() + 128ull * vt));
    return;
  }
  std::vector<uint8_t> panels(4096ull * (kt / 32));
  for (uint32_t t = 0; t < kt; ++t) {
    for (uint32_t i = 0; i < 128; ++i) {
      panels[attention_k_address(body, t, i) - body.k_addr] = k[128ull * t + i];
    }
  }
  preload(b, pu, body.k_addr, panels);
  for (uint32_t panel = 0; panel < 4; ++panel) {
    std::vector<uint8_t> bytes(32ull * vt);
    for (uint32_t t = 0; t < vt; ++t) {
      for (uint32_t j = 0; j < 32; ++j) {
        bytes[32ull * t + j] = v[128ull * t + 32 * panel + j];
      }
    }
    preload(b, pu, body.v_addr + uint64_t{panel} * body.v_panel, bytes);
  }
}

// Places the operands of the case on every PU of its mask and returns the
// command. FP8 and INT8 outputs get an OUT_SCALE that spreads the results of
// the lowest PU over the format, with some saturation.
CmdSlot attention_command(Bench& b, const AttnCase& c, uint64_t tag) {
  AttentionBody body;
  body.heads     = c.heads;
  body.len_en    = c.len_en || !c.lengths.empty();
  body.out_fmt   = c.out_fmt;
  body.head_dim  = 128;
  body.ctx       = c.ctx;
  body.scale     = c.scale;
  body.v_scale   = c.v_scale;
  body.out_scale = c.out_scale;
  body.q_stride  = c.q_stride != 0 ? c.q_stride : 192;
  body.y_stride  = static_cast<uint32_t>(round_up(128ull * vec_out_size(c.out_fmt), 64) + 64);

  const bool     mqa   = c.heads > kAttnGqaHeads;
  const bool     given = c.k_addr != 0;
  const uint32_t vt    = static_cast<uint32_t>(round_up(c.ctx, mqa ? 8 : 2));
  body.v_panel         = mqa ? (given ? c.v_panel : static_cast<uint32_t>(round_up(32ull * vt, 256) + 256)) : 0;
  body.q_addr          = b.sb.allocate(uint64_t{c.heads} * body.q_stride);
  if (given) {
    body.k_addr = c.k_addr;
    body.v_addr = c.v_addr;
  } else {
    body.k_addr = b.sb.allocate(mqa ? 4096 * ((c.ctx + 31) / 32) : 128 * round_up(c.ctx, 2));
    body.v_addr = b.sb.allocate(mqa ? 3ull * body.v_panel + 32ull * vt : 128 * round_up(c.ctx, 2));
  }
  body.len_addr = body.len_en ? b.sb.allocate(4ull * c.heads + 64) : 0;
  body.y_addr   = b.sb.allocate(uint64_t{c.heads} * body.y_stride);

  std::vector<uint32_t> lengths = c.lengths;
  lengths.resize(c.heads, c.ctx);
  if (!body.len_en) {
    lengths.assign(c.heads, c.ctx);
  }

  std::vector<uint8_t> first_q;
  std::vector<uint8_t> first_k;
  std::vector<uint8_t> first_v;
  const uint32_t       kt = attn_k_tokens(body);
  for (unsigned pu = 0; pu < b.model.config().num_pu; ++pu) {
    if (!is_member(c.mask, pu)) {
      continue;
    }
    auto draw = [&](const std::function<uint8_t(uint32_t, uint32_t)>& code, uint32_t rows) {
      std::vector<uint8_t> codes(128ull * rows);
      for (uint32_t r = 0; r < rows; ++r) {
        for (uint32_t i = 0; i < 128; ++i) {
          codes[128ull * r + i] = code ? code(r, i) : attn_random_code(b.sb.random, c.low_exp, c.high_exp);
        }
      }
      return codes;
    };
    const std::vector<uint8_t> q = draw(c.q_code, c.heads);
    for (uint32_t h = 0; h < c.heads; ++h) {
      preload(b, pu, body.q_addr + uint64_t{h} * body.q_stride,
              std::vector<uint8_t>(q.begin() + 128ull * h, q.begin() + 128ull * (h + 1)));
    }
    std::vector<uint8_t> k;
    std::vector<uint8_t> v;
    if (!given) {
      k = draw(c.k_code, kt);
      v = draw(c.v_code, std::max(kt, vt));
      place_cache(b, pu, body, k, v);
    }
    if (body.len_en) {
      preload(b, pu, body.len_addr, word_bytes(lengths));
    }
    if (first_q.empty()) {
      first_q = q;
      first_k = k;
      first_v = v;
    }
  }

  const bool coded = c.out_fmt == VecFmt::kFp8 || c.out_fmt == VecFmt::kInt8;
  if (coded && body.out_scale == 0.0f) {
    body.out_scale = 1.0f;
    if (!given) {
      std::vector<bool>        empty;
      const std::vector<float> y = attention_values(first_q, first_k, first_v, lengths, c.heads, c.ctx,
                                                    attention_block(body), c.scale, c.v_scale, empty);
      std::vector<float>       magnitudes;
      for (float value : y) {
        if (std::isfinite(value) && value != 0.0f) {
          magnitudes.push_back(std::fabs(value));
        }
      }
      if (!magnitudes.empty()) {
        std::nth_element(magnitudes.begin(), magnitudes.begin() + magnitudes.size() / 2, magnitudes.end());
        const float scale = (c.out_fmt == VecFmt::kInt8 ? 60.0f : 150.0f) / magnitudes[magnitudes.size() / 2];
        body.out_scale    = std::isfinite(scale) && scale != 0.0f ? scale : 1.0f;
      }
    }
  }

  Header header  = c.header;
  header.pu_mask = c.mask;
  header.tag     = tag;
  const CmdSlot slot = encode_attention(header, body);
  b.sb.check(attention_legal(body, slot.words.data(), c.mask, 0, 0, b.model.config().num_pu),
             "test stimulus: ATTENTION " + hex_text(tag) + " is legal");
  return slot;
}

// The flag that runs ATTENTION on the model, and a cycle budget for long
// contexts. Every test of this file starts here.
void attention_bench(Bench& b) {
  b.sb.attention_built = true;
  b.hw.set_watchdog(kAttnWatchdog);
}

// Records of the last count commands, none of them UNSUPPORTED. The record
// comparison already fails such a command, and this names the cause.
void check_not_unsupported(Bench& b, unsigned count) {
  const size_t total = b.sb.records.size();
  for (size_t i = total - std::min<size_t>(count, total); i < total; ++i) {
    const CplRecord& record = b.sb.records[i];
    if (record.opcode == kOpAttention) {
      b.sb.check(record.status != kStatusUnsupported,
                 "ATTENTION " + hex_text(record.tag) + " completed UNSUPPORTED");
    }
  }
}

void attention_run(Bench& b, const std::vector<CmdSlot>& slots, bool bounded = true) {
  for (const CmdSlot& slot : slots) {
    b.sb.stage(slot, bounded);
  }
  b.sb.doorbell();
  const size_t before = b.sb.records.size();
  b.sb.drain(static_cast<unsigned>(slots.size()), kAttnBudget);
  check_not_unsupported(b, static_cast<unsigned>(b.sb.records.size() - before));
}

void attention_single(Bench& b, const AttnCase& c, uint64_t tag) {
  attention_run(b, {attention_command(b, c, tag)});
}

AttnCase attn_case(uint32_t heads, uint32_t ctx, VecFmt out, uint16_t mask = 1) {
  AttnCase c;
  c.heads   = heads;
  c.ctx     = ctx;
  c.out_fmt = out;
  c.mask    = mask;
  return c;
}

// The target shape of section 12.4, Q rows at a stride of 128 bytes
AttnCase attn_target() {
  AttnCase c = attn_case(8, 4096, VecFmt::kFp32);
  c.q_stride = 128;
  return c;
}

// ============================================================================
// Contexts and head groups
// ============================================================================

void test_attention_gqa_contexts(Bench& b) {
  attention_bench(b);
  const std::vector<std::pair<uint32_t, VecFmt>> shapes = {
      {1, VecFmt::kBf16}, {255, VecFmt::kFp32}, {256, VecFmt::kFp8}, {257, VecFmt::kInt8}, {4096, VecFmt::kFp32}};
  uint64_t tag = 0x7000;
  for (const auto& shape : shapes) {
    const uint16_t mask = shape.first == 255 ? 2 : shape.first == 257 ? 3 : 1;
    attention_single(b, attn_case(8, shape.first, shape.second, mask), tag++);
  }
  // fewer heads than the group holds
  attention_single(b, attn_case(1, 300, VecFmt::kBf16), tag++);
  attention_single(b, attn_case(5, 513, VecFmt::kFp32, 3), tag++);
}

void test_attention_gqa_context_max(Bench& b) {
  attention_bench(b);
  attention_single(b, attn_case(8, kAttnMaxCtx, VecFmt::kBf16, 3), 0x7010);
}

void test_attention_mqa_contexts(Bench& b) {
  attention_bench(b);
  uint64_t tag = 0x7020;
  for (uint32_t heads : {9u, 32u, 33u, 64u, 80u}) {
    attention_single(b, attn_case(heads, 1, heads % 2 == 0 ? VecFmt::kFp32 : VecFmt::kBf16), tag++);
  }
  // partial panels and blocks, the second and third head groups replayed
  attention_single(b, attn_case(33, 130, VecFmt::kBf16, 3), tag++);
  attention_single(b, attn_case(80, 71, VecFmt::kFp8), tag++);
}

// one head group, then two and three, the longest commands of the suite
void test_attention_mqa_context_max(Bench& b) {
  attention_bench(b);
  uint64_t tag = 0x7030;
  for (uint32_t heads : {9u, 32u}) {
    attention_single(b, attn_case(heads, kAttnMaxCtx, VecFmt::kBf16), tag++);
  }
}

void test_attention_mqa_context_max_wide(Bench& b) {
  attention_bench(b);
  uint64_t tag = 0x7038;
  for (uint32_t heads : {33u, 64u, 80u}) {
    attention_single(b, attn_case(heads, kAttnMaxCtx, heads == 80 ? VecFmt::kFp32 : VecFmt::kBf16), tag++);
  }
}

// The same logical head data as GQA and MQA commands. Each command is
// compared with the model of its own command, since the block size enters
// the result (section 9.1.3).
void test_attention_head_groups(Bench& b) {
  attention_bench(b);
  const uint32_t       ctx = 300;
  std::vector<uint8_t> q(16 * 128);
  std::vector<uint8_t> k(320 * 128);
  std::vector<uint8_t> v(320 * 128);
  for (auto* table : {&q, &k, &v}) {
    for (uint8_t& code : *table) {
      code = attn_random_code(b.sb.random, -3, 2);
    }
  }
  auto shared = [&](uint32_t heads, uint32_t first_head) {
    AttnCase c = attn_case(heads, ctx, VecFmt::kFp32);
    c.q_code   = [&q, first_head](uint32_t h, uint32_t i) { return q[128 * (h + first_head) + i]; };
    c.k_code   = [&k](uint32_t t, uint32_t i) { return k[128ull * t + i]; };
    c.v_code   = [&v](uint32_t t, uint32_t j) { return v[128ull * t + j]; };
    return c;
  };
  attention_single(b, shared(8, 0), 0x7040);
  attention_single(b, shared(9, 0), 0x7041);
  attention_single(b, shared(16, 0), 0x7042);
  attention_run(b, {attention_command(b, shared(8, 0), 0x7043), attention_command(b, shared(8, 8), 0x7044)});

  // The model gives the same head different bits in the two group kinds,
  // so the comparisons above tell the block sizes apart.
  AttentionBody gqa;
  gqa.heads = 8;
  AttentionBody mqa;
  mqa.heads = 9;
  std::vector<uint32_t> lengths(9, ctx);
  std::vector<bool>     empty;
  const std::vector<float> small = attention_values(q, k, v, lengths, 8, ctx, attention_block(gqa), kAttnScale,
                                                    0.03125f, empty);
  const std::vector<float> large = attention_values(q, k, v, lengths, 9, ctx, attention_block(mqa), kAttnScale,
                                                    0.03125f, empty);
  unsigned differ = 0;
  for (size_t index = 0; index < small.size(); ++index) {
    differ += float_bits(small[index]) != float_bits(large[index]) ? 1 : 0;
  }
  b.sb.check(differ > 0, "model: 8-head and 9-head commands give different bits for some element");
}

void test_attention_q_one_port(Bench& b) {
  attention_bench(b);
  AttnCase c = attn_case(64, 1, VecFmt::kBf16);
  c.q_stride = 512;
  const CmdSlot       slot  = attention_command(b, c, 0x7050);
  const AttentionBody body  = attention_decode(slot.words.data());
  const AttentionBound terms = attention_bound(body, b.model.config().array_dim, 150, 60);
  b.sb.check(terms.load == 128, "every Q beat on one port, Tq " + std::to_string(terms.load));
  attention_run(b, {slot});

  // and spread over both ports at a stride of 320 bytes
  c.q_stride = 320;
  attention_single(b, c, 0x7051);
}

// ============================================================================
// Valid lengths and extremes
// ============================================================================

void test_attention_masked_rows(Bench& b) {
  attention_bench(b);
  AttnCase gqa = attn_case(8, 600, VecFmt::kFp8, 3);
  gqa.lengths  = {0, 1, 255, 256, 257, 600, 601, kNoLength};
  const CmdSlot       masked = attention_command(b, gqa, 0x7060);
  const AttentionBody body   = attention_decode(masked.words.data());
  attention_run(b, {masked});

  // the model's masked row is +0 in every element, on both PUs
  for (unsigned pu = 0; pu < 2; ++pu) {
    const std::vector<uint8_t> row = b.model.hbm[pu].read_block(body.y_addr, 128);
    model_check(b, std::all_of(row.begin(), row.end(), [](uint8_t byte) { return byte == 0; }),
                "model: the masked row of PU " + std::to_string(pu) + " is +0");
  }

  AttnCase mqa = attn_case(12, 300, VecFmt::kInt8);
  mqa.lengths  = {0, 1, 63, 64, 65, 255, 256, 257, 300, 301, kNoLength, 0};
  attention_single(b, mqa, 0x7061);

  // every row masked, and LEN_EN with every length at CTX
  AttnCase none = attn_case(4, 90, VecFmt::kBf16);
  none.lengths  = {0, 0, 0, 0};
  attention_single(b, none, 0x7062);
  AttnCase full = attn_case(16, 90, VecFmt::kFp32);
  full.len_en   = true;
  attention_single(b, full, 0x7063);
}

void test_attention_extremes(Bench& b) {
  attention_bench(b);
  uint64_t tag = 0x7070;

  // SCALE 3e38: only the tokens with the largest score keep their weight,
  // and every K row is one of three, so the maximum is tied within and
  // across blocks
  std::vector<uint8_t> rows(3 * 128);
  for (uint8_t& code : rows) {
    code = attn_random_code(b.sb.random, -3, 2);
  }
  for (uint32_t heads : {8u, 12u}) {
    AttnCase tied = attn_case(heads, 300, VecFmt::kFp32);
    tied.scale    = 3e38f;
    tied.k_code   = [&rows](uint32_t t, uint32_t i) { return rows[128 * ((t * 7) % 3) + i]; };
    attention_single(b, tied, tag++);
  }

  // saturated, NaN and negative-zero codes in Q, K and V
  const uint8_t special[] = {0x7E, 0xFE, 0x7F, 0xFF, 0x80};
  std::mt19937_64 pick(17);
  auto            code = [&pick, &special](uint32_t, uint32_t) {
    const uint64_t draw = pick() % 8;
    return draw < 5 ? special[draw] : static_cast<uint8_t>(0x38 + (pick() % 16));
  };
  for (uint32_t heads : {8u, 16u}) {
    AttnCase codes = attn_case(heads, 300, VecFmt::kBf16);
    codes.scale    = 1e-6f;
    codes.v_scale  = 1.0f;
    codes.q_code   = code;
    codes.k_code   = code;
    codes.v_code   = code;
    attention_single(b, codes, tag++);
  }

  // V_SCALE whose product overflows FP32, to FP32 and BF16
  for (VecFmt out : {VecFmt::kFp32, VecFmt::kBf16}) {
    AttnCase big = attn_case(8, 3, out);
    big.v_scale  = 3e38f;
    big.v_code   = [](uint32_t t, uint32_t j) { return static_cast<uint8_t>((t + j) % 2 == 0 ? 0x7E : 0xFE); };
    attention_single(b, big, tag++);
  }

  // FP8 and INT8 outputs that saturate
  for (VecFmt out : {VecFmt::kFp8, VecFmt::kInt8}) {
    AttnCase sat  = attn_case(9, 200, out);
    sat.out_scale = 1e6f;
    attention_single(b, sat, tag++);
  }

  // One valid token with V_SCALE near the bottom of the normal range. The
  // model's rows must be V x V_SCALE rounded once (section 9.1.4).
  AttnCase one = attn_case(8, 1, VecFmt::kFp32);
  one.v_scale  = std::ldexp(1.0f, -118);
  const CmdSlot       single = attention_command(b, one, tag++);
  const AttentionBody body   = attention_decode(single.words.data());
  attention_run(b, {single});
  unsigned wrong = 0;
  for (uint32_t h = 0; h < body.heads; ++h) {
    for (uint32_t j = 0; j < 128; ++j) {
      const double value = std::ldexp(static_cast<double>(fp8_operand_units(b.model.hbm[0].read(body.v_addr + j))), -9);
      const float  want  = static_cast<float>(value * static_cast<double>(body.v_scale));
      const float  got   = bits_float(b.model.hbm[0].read_u32(body.y_addr + uint64_t{h} * body.y_stride + 4ull * j));
      wrong += float_bits(got) != float_bits(want) ? 1 : 0;
    }
  }
  model_check(b, wrong == 0, "model: one valid token gives V x V_SCALE, " + std::to_string(wrong) + " elements differ");
}

// ============================================================================
// Errors, abort and engine reset
// ============================================================================

// outcome of the record with the tag, null before it has been read
const Outcome* outcome_of(Bench& b, uint64_t tag) {
  for (const Outcome& outcome : b.sb.outcomes) {
    if (outcome.record.tag == tag) {
      return &outcome;
    }
  }
  return nullptr;
}

uint64_t measured_of(Bench& b, uint64_t tag) {
  for (size_t index = 0; index < b.sb.outcomes.size() && index < b.sb.measured.size(); ++index) {
    if (b.sb.outcomes[index].record.tag == tag) {
      return b.sb.measured[index];
    }
  }
  return 0;
}

// A few times the bounds of the commands still queued, so that a wait for a
// burst or a stream position that never comes ends soon.
uint64_t queue_budget(Bench& b) {
  return 3 * b.sb.pending_bounds(static_cast<unsigned>(b.sb.queue.size())) + 3000;
}

// Waits for a condition on the ports. The wait ends early once the block
// has been idle for a while, because nothing can then happen.
bool await(Bench& b, const std::function<bool()>& reached, uint64_t budget, const std::string& what) {
  const uint64_t start = b.hw.cycle();
  for (uint64_t waited = 0; waited < budget; ++waited) {
    if (reached()) {
      return true;
    }
    if (waited % 64 == 63 && b.hw.cycle() > start + 400 && (b.hw.apb_read(kRegStatus) & kStatusIdle) != 0 &&
        !reached()) {
      break;
    }
    b.hw.tick();
  }
  b.sb.check(false, what + " never happened");
  return false;
}

bool await_fault(Bench& b, uint64_t budget) {
  return await(b, [&] { return b.hw.faults[0].hit; }, budget, "the faulty burst");
}

// Drains the records of a failure, or fails at once when the block went
// idle without the error halt.
void halted_drain(Bench& b) {
  const uint64_t end = b.hw.cycle() + queue_budget(b);
  while (b.hw.cycle() < end) {
    const uint32_t status = b.hw.apb_read(kRegStatus);
    if ((status & kStatusErrHalt) != 0) {
      b.sb.drain_halted(kAttnBudget);
      return;
    }
    if ((status & kStatusIdle) != 0) {
      break;
    }
    b.hw.run(32);
  }
  b.sb.check(false, "the ring did not halt on the error");
  b.sb.drain(static_cast<unsigned>(b.sb.queue.size()), kAttnBudget);
}

void recover_from_error(Bench& b) {
  halted_drain(b);
  b.hw.run(50);
  b.sb.check_error_log();
  b.sb.check(b.hw.quiet_ports(), "the stopped work item drained its AXI transactions");
  b.sb.clear_error();
  b.sb.drain(static_cast<unsigned>(b.sb.queue.size()), kAttnBudget);
  b.hw.apb_write(kRegIrqStatus, kIrqErrorBit);
  b.model.write_irq_status(kIrqErrorBit);
}

void slverr_in_stream(Bench& b, bool v_burst, uint64_t tag) {
  const CmdSlot       slot = attention_command(b, attn_target(), tag);
  const AttentionBody body = attention_decode(slot.words.data());
  b.sb.stage(slot, false);
  b.sb.stage(plain(kOpNop, tag + 1), false);
  b.sb.stage(b.sb.gemm(spec(8, 64, 32, kInt8, kOutFp32, 2), tag + 2), false);

  // token 1,892 lies in block 7 of 16
  PortFault fault;
  fault.armed   = true;
  fault.pu      = 0;
  fault.resp    = 2;
  fault.address = (v_burst ? body.v_addr : body.k_addr) + 128ull * (7 * 256 + 100);
  b.hw.faults   = {fault};
  const unsigned msi_before = b.hw.msi_count;
  b.sb.doorbell();
  if (!await_fault(b, queue_budget(b))) {
    return;
  }
  b.sb.check(b.hw.faults[0].hit_id == 0, "the fault hit a weight-class burst");
  b.sb.check(b.hw.weight_stalls(0) > 0, "the weight FIFO was full before the fault");
  b.model.faults.push_back(HbmFault{0, fault.address, kErrRdSlverr, b.hw.faults[0].hit_addr});
  recover_from_error(b);
  b.sb.check(b.hw.msi_count == msi_before + 1, "one MSI for the error");
  const Outcome* failed = outcome_of(b, tag);
  b.sb.check(failed != nullptr && failed->record.status == kStatusFailed && failed->record.err_code == kErrRdSlverr,
             "the ATTENTION failed with the burst's error");
}

void test_attention_slverr_mid(Bench& b) {
  attention_bench(b);
  b.sb.irregular = true;
  slverr_in_stream(b, true, 0x7100);
  slverr_in_stream(b, false, 0x7110);
  attention_single(b, attn_target(), 0x7120);
}

// A long GEMM on PU 1 fails deep in its weight stream while an MQA command of
// 64 heads streams on PU 0. The ATTENTION is cancelled and retires ABORTED.
void test_attention_abort_replay(Bench& b) {
  attention_bench(b);
  b.sb.irregular = true;
  const CmdSlot  gemm = b.sb.gemm(spec(8, 4096, 128, kInt8, kOutFp32, 2), 0x7200);
  const CmdSlot  mqa  = attention_command(b, attn_case(64, 1024, VecFmt::kBf16), 0x7201);
  b.sb.stage(gemm, false);
  b.sb.stage(mqa, false);
  b.sb.stage(plain(kOpNop, 0x7202), false);

  PortFault fault;
  fault.armed   = true;
  fault.pu      = 1;
  fault.resp    = 2;
  fault.address = decode_gemm(gemm).w_addr + 400 * 1024;
  b.hw.faults   = {fault};
  const uint64_t beats_before  = b.hw.r_beats[0];
  const unsigned stalls_before = b.hw.weight_stalls(0);
  b.sb.doorbell();
  if (!await_fault(b, queue_budget(b))) {
    return;
  }
  const AttentionBody body  = attention_decode(mqa.words.data());
  const uint64_t      total = (attention_kv_bytes(body) + 64ull * 2 * body.heads) / 64;
  const uint64_t      taken = b.hw.r_beats[0] - beats_before;
  b.sb.check(taken > 2 * body.heads && taken < total,
             "the ATTENTION was streaming when the GEMM failed: " + std::to_string(taken) + " of " +
                 std::to_string(total) + " beats");
  b.sb.check(b.hw.weight_stalls(0) > stalls_before, "ATTENTION bursts waited at RREADY low");
  b.model.faults.push_back(HbmFault{1, fault.address, kErrRdSlverr, b.hw.faults[0].hit_addr});
  halted_drain(b);
  const Outcome* aborted = outcome_of(b, 0x7201);
  b.sb.check(aborted != nullptr && aborted->record.status == kStatusAborted, "the ATTENTION retired ABORTED");
  b.hw.run(50);
  b.sb.check_error_log();
  b.sb.check(b.hw.quiet_ports(), "the cancelled ATTENTION drained its reads");
  b.sb.clear_error();
  b.hw.apb_write(kRegIrqStatus, kIrqErrorBit);
  b.model.write_irq_status(kIrqErrorBit);
  attention_single(b, attn_case(64, 100, VecFmt::kBf16), 0x7203);
}

void engine_reset_now(Bench& b) {
  b.hw.apb_write(kRegCtrl, kCtrlEnable | kCtrlEngReset);
  uint64_t waited = 0;
  while ((b.hw.apb_read(kRegCtrl) & kCtrlEngReset) != 0) {
    if (++waited > kDrainBudget) {
      b.sb.check(false, "engine reset never completed");
      b.sb.hung = true;
      return;
    }
  }
  for (const Submitted& entry : b.sb.queue) {
    b.sb.cancel(entry.slot);
  }
  b.sb.queue.clear();
  b.model.engine_reset(b.sb.cmd_tail);
  b.sb.check(b.hw.apb_read(kRegCmdHead) == b.sb.cmd_tail, "CMD_HEAD at the tail after the engine reset");
  b.sb.check(b.sb.cpl_tail_now() == b.model.cpl_tail, "no completion records for cancelled commands");
  b.sb.check(b.hw.quiet_ports(), "PUs drained their AXI transactions");
}

void test_attention_engine_reset_mid(Bench& b) {
  attention_bench(b);
  b.sb.irregular = true;
  for (unsigned run = 0; run < 2; ++run) {
    const uint64_t tag = 0x7300 + 0x10 * run;
    b.sb.stage(attention_command(b, attn_target(), tag), false);
    b.sb.stage(attention_command(b, attn_case(16, 256, VecFmt::kBf16), tag + 1), false);
    const uint64_t beats  = b.hw.r_beats[0];
    const unsigned writes = b.hw.write_bursts(0);
    b.sb.doorbell();
    if (run == 0) {
      // 16 Q beats and nine blocks of 1,024 K and V beats, then half the tenth
      await(b, [&] { return b.hw.r_beats[0] - beats >= 16 + 9 * 1024 + 512; }, queue_budget(b), "the tenth block");
    } else {
      await(b, [&] { return b.hw.write_bursts(0) > writes; }, queue_budget(b), "the output writes");
    }
    engine_reset_now(b);
    if (b.sb.hung) {
      return;
    }
    b.sb.stage(plain(kOpNop, tag + 2));
    b.sb.doorbell();
    b.sb.drain(1, kDrainBudget);
    attention_single(b, attn_target(), tag + 3);
  }
}

// ============================================================================
// Throttle and critical temperature
// ============================================================================

void test_attention_throttled(Bench& b) {
  attention_bench(b);
  Sensors s(b);

  // throttled before the command
  s.reading_in(0, 10, 545);
  b.hw.run(60);
  s.check_state("PU 0 throttled before the command");
  b.model.throttle_duty = s.model.regs_at(b.hw.cycle()).duty;
  attention_single(b, attn_target(), 0x7400);
  s.reading_in(0, 10, 500);
  b.hw.run(60);
  b.model.throttle_duty = 0;

  // throttled in the middle of the stream
  const CmdSlot slot = attention_command(b, attn_target(), 0x7401);
  b.sb.stage(slot);
  b.sb.doorbell();
  const uint64_t start = b.hw.cycle();
  s.reading(0, start + 3000, 545);
  s.reading(0, start + 6000, 500);
  b.model.throttle_duty = s.model.regs_at(start).duty;
  b.sb.drain(1, kAttnBudget);
  check_not_unsupported(b, 1);
  b.model.throttle_duty = 0;
  run_until(b, start + 6100);

  // Critical in a QK tile, in a PV tile and in the output pass. The stream
  // starts about 64 + Tq + 2 Lr cycles after the doorbell, and QK(0), QK(1)
  // and PV(0) then take 256 cycles each.
  const uint64_t stream = 64 + 8 + 300;
  uint64_t       tag    = 0x7410;
  for (unsigned where = 0; where < 3; ++where) {
    b.sb.irregular      = true;
    const CmdSlot hot   = attention_command(b, attn_target(), tag);
    b.sb.stage(hot, false);
    b.sb.stage(plain(kOpNop, tag + 1), false);
    const unsigned writes = b.hw.write_bursts(0);
    b.sb.doorbell();
    const uint64_t begin = b.hw.cycle();
    if (where == 0) {
      s.reading(0, begin + stream + 128, 590);
    } else if (where == 1) {
      s.reading(0, begin + stream + 2 * 256 + 128, 590);
    } else {
      // The item is exposed until its last result reaches the write port, and
      // the first of its 64 FP32 output beats is written well before that.
      if (!await(b, [&] { return b.hw.write_bursts(0) > writes; }, queue_budget(b), "the output pass")) {
        return;
      }
      s.reading_in(0, 1, 590);
    }
    b.model.critical_pus.push_back(0);
    b.model.throttle_duty = s.model.regs_at(begin).duty;
    const uint64_t bound  = b.sb.bound_of(hot);
    halted_drain(b);
    b.model.throttle_duty = 0;

    const uint64_t critical = s.model.first_with(0, kFlagCritical, begin);
    const Outcome* failed   = outcome_of(b, tag);
    b.sb.check(failed != nullptr && failed->record.err_code == kErrThermal, "the ATTENTION fails with code 0x08");
    if (failed != nullptr) {
      const uint64_t taken = measured_of(b, tag);
      const uint64_t limit = std::max(bound, critical - begin + 150 + 60 + 400);
      b.sb.check(taken <= limit, "failed record after " + std::to_string(taken) + " cycles, limit " +
                                     std::to_string(limit));
    }
    s.reading_in(0, 10, Harness::kIdleTempCode);
    b.hw.run(40);
    b.sb.check_error_log();
    b.sb.clear_error();
    b.sb.drain(static_cast<unsigned>(b.sb.queue.size()), kAttnBudget);
    b.hw.apb_write(kRegIrqStatus, kIrqErrorBit | kIrqThermalBit);
    b.model.write_irq_status(kIrqErrorBit);
    tag += 0x10;
  }
  attention_single(b, attn_case(16, 300, VecFmt::kBf16), tag);
}

// ============================================================================
// Mixed commands, KV cache writes and port timing
// ============================================================================

void test_attention_then_gemm(Bench& b) {
  attention_bench(b);
  attention_run(b, {attention_command(b, attn_case(8, 600, VecFmt::kBf16), 0x7500),
                    b.sb.gemm(spec(32, 256, 96, kFp8, kOutBf16, 1, kDfOs), 0x7501),
                    b.sb.gemm(spec(16, 128, 64, kInt8, kOutFp32, 1, kDfIs), 0x7502),
                    attention_command(b, attn_case(12, 200, VecFmt::kFp8), 0x7503),
                    b.sb.gemm(spec(8, 96, 40, kInt8, kOutInt8, 1), 0x7504)});
}

// The new K and V entries of token t written by VECTOR and GEMM, then read by
// ATTENTION at CTX = t + 1, all under one doorbell on PU 0.
CmdSlot kv_entry_command(Bench& b, uint64_t y_addr, uint32_t layout, uint32_t y_stride, uint64_t tag) {
  VectorBody body = edge_body(VecOp::kRequant, 1, 128, VecFmt::kFp8);
  body.scale      = 24.0f;
  body.y_layout   = layout;
  VecData data;
  data.keep_scale = true;
  data.y_addr     = y_addr;
  data.y_stride   = y_stride;
  return vector_command(b, body, 1, tag, data);
}

void test_attention_after_kv_write(Bench& b) {
  attention_bench(b);
  b.model.vector_built = true;

  // GQA: REQUANT writes the K row of token 300, a GEMM the V row
  const uint32_t position = 300;
  AttnCase       gqa      = attn_case(8, position + 1, VecFmt::kBf16);
  const CmdSlot  read     = attention_command(b, gqa, 0x7600);
  const AttentionBody body = attention_decode(read.words.data());
  CmdSlot        value    = b.sb.gemm(spec(1, 64, 128, kFp8, kOutFp8, 1), 0x7602);
  GemmArgs       args     = decode_gemm(value);
  args.y_addr             = body.v_addr + 128ull * position;
  value                   = encode_gemm(decode_header(value), args);
  attention_run(b, {kv_entry_command(b, body.k_addr + 128ull * position, kVecLayoutRows, 0, 0x7601), value, read});

  // MQA: a column entry for K and a pieces entry for V
  const uint32_t mqa_position = 70;
  AttnCase       mqa          = attn_case(16, mqa_position + 1, VecFmt::kBf16);
  const CmdSlot  mqa_read     = attention_command(b, mqa, 0x7610);
  const AttentionBody cache   = attention_decode(mqa_read.words.data());
  const uint64_t column = cache.k_addr + 4096ull * (mqa_position / 32) + mqa_position % 32;
  const uint64_t pieces = cache.v_addr + 32ull * mqa_position;
  attention_run(b, {kv_entry_command(b, column, kVecLayoutColumn, 0, 0x7611),
                    kv_entry_command(b, pieces, kVecLayoutPieces, cache.v_panel, 0x7612), mqa_read});

  // A write error on the tenth beat of the column entry of the next token
  // aborts the ATTENTION behind it. Every other byte of the panel keeps its
  // value, which the memory comparison at the end checks.
  b.sb.irregular     = true;
  const uint64_t next = column + 1;
  AttnCase       again = mqa;
  again.ctx            = mqa_position + 2;
  again.k_addr         = cache.k_addr;
  again.v_addr         = cache.v_addr;
  again.v_panel        = cache.v_panel;
  const CmdSlot failing = kv_entry_command(b, next, kVecLayoutColumn, 0, 0x7620);
  b.sb.stage(failing, false);
  b.sb.stage(attention_command(b, again, 0x7621), false);
  PortFault fault;
  fault.armed   = true;
  fault.write   = true;
  fault.pu      = 0;
  fault.resp    = 2;
  fault.address = next + 32 * 18;
  b.hw.faults   = {fault};
  b.sb.doorbell();
  if (!await_fault(b, queue_budget(b))) {
    return;
  }
  b.model.faults.push_back(HbmFault{0, fault.address, kErrWrSlverr, b.hw.faults[0].hit_addr});
  recover_from_error(b);

  // an engine reset while the pieces entry of the next token is written
  const unsigned writes = b.hw.write_bursts(0);
  b.sb.stage(kv_entry_command(b, pieces + 32, kVecLayoutPieces, cache.v_panel, 0x7630), false);
  b.sb.stage(attention_command(b, again, 0x7631), false);
  b.sb.doorbell();
  if (!await(b, [&] { return b.hw.write_bursts(0) > writes; }, queue_budget(b), "the pieces entry write")) {
    return;
  }
  engine_reset_now(b);
  if (b.sb.hung) {
    return;
  }

  // both entries of the token written again, since their bytes are now unspecified
  attention_run(b, {kv_entry_command(b, next, kVecLayoutColumn, 0, 0x7632),
                    kv_entry_command(b, pieces + 32, kVecLayoutPieces, cache.v_panel, 0x7633),
                    attention_command(b, again, 0x7634)});
}

// Different read latencies on the four read ports and random AR holds, so
// that the K, V and Q bursts land in every order. The bound is not checked.
void interlock_traffic(Bench& b, const std::vector<CmdSlot>& slots) {
  for (const CmdSlot& slot : slots) {
    b.sb.stage(slot, false);
  }
  b.sb.doorbell();
  std::uniform_int_distribution<unsigned> port(0, 2 * b.model.config().num_pu - 1);
  std::uniform_int_distribution<unsigned> hold(10, 300);
  const uint32_t target = (b.sb.cpl_head + static_cast<uint32_t>(slots.size())) % b.sb.cpl_size;
  for (uint64_t waited = 0; waited < kAttnBudget && b.sb.cpl_tail_now() != target; waited += 400) {
    const unsigned chosen          = port(b.sb.random);
    b.hw.ar_hold_until[chosen] = b.hw.cycle() + hold(b.sb.random);
    b.hw.run(400);
  }
  const size_t before = b.sb.records.size();
  b.sb.drain(static_cast<unsigned>(slots.size()), kAttnBudget);
  check_not_unsupported(b, static_cast<unsigned>(b.sb.records.size() - before));
}

void test_attention_interlocks(Bench& b) {
  attention_bench(b);
  b.hw.port_latency = {150, 40, 200, 90};
  interlock_traffic(b, {attention_command(b, attn_target(), 0x7700)});
  interlock_traffic(b, {attention_command(b, attn_case(32, 512, VecFmt::kBf16), 0x7701),
                        attention_command(b, attn_case(64, 512, VecFmt::kFp32, 2), 0x7702)});
  b.sb.check(b.hw.ar_held_cycles[0] + b.hw.ar_held_cycles[1] > 0, "ARs of PU 0 were held");
}

void test_attention_backpressure(Bench& b) {
  attention_bench(b);
  attention_run(b, {attention_command(b, attn_target(), 0x7800),
                    attention_command(b, attn_case(33, 300, VecFmt::kFp8, 3), 0x7801)});
  const StallCounts& seen = b.hw.stalls;
  b.sb.check(seen.ar_stalls > 0 && seen.aw_stalls > 0 && seen.w_stalls > 0 && seen.r_gaps > 0 &&
                 seen.interleaved > 0 && seen.b_delayed > 0,
             "every kind of stall was applied");
}

// One GQA group of 8 heads and 4,096 tokens on one PU, against the target of
// the requirements as well as the bound.
void test_perf_attention(Bench& b) {
  constexpr uint64_t kTarget = 9400;
  attention_bench(b);
  const CmdSlot        slot  = attention_command(b, attn_target(), 0x7900);
  const AttentionBound terms = attention_bound(attention_decode(slot.words.data()), b.model.config().array_dim, 150, 60);
  b.sb.check(terms.total == 9072, "model bound of the target shape " + std::to_string(terms.total));
  attention_run(b, {slot});
  const uint64_t taken = b.sb.measured.empty() ? 0 : b.sb.measured.back();
  std::printf("perf_attention: %llu cycles, bound %llu, target %llu\n", static_cast<unsigned long long>(taken),
              static_cast<unsigned long long>(terms.total), static_cast<unsigned long long>(kTarget));
  b.sb.check(taken > 0 && taken <= kTarget, "target shape took " + std::to_string(taken) + " cycles, target " +
                                               std::to_string(kTarget));
}

const std::vector<TestCase>& attention_tests() {
  static const std::vector<TestCase> tests = {
      {"attention_gqa_contexts", test_attention_gqa_contexts, 150, 60, Group::kDual},
      {"attention_gqa_context_max", test_attention_gqa_context_max, 150, 60, Group::kDual},
      {"attention_mqa_contexts", test_attention_mqa_contexts, 150, 60, Group::kDual},
      {"attention_mqa_context_max", test_attention_mqa_context_max, 150, 60, Group::kDual},
      {"attention_mqa_context_max_wide", test_attention_mqa_context_max_wide, 150, 60, Group::kDual},
      {"attention_masked_rows", test_attention_masked_rows, 150, 60, Group::kDual},
      {"attention_extremes", test_attention_extremes, 150, 60, Group::kDual},
      {"attention_slverr_mid", test_attention_slverr_mid, 150, 60, Group::kDual},
      {"attention_abort_replay", test_attention_abort_replay, 150, 60, Group::kDual},
      {"attention_interlocks", test_attention_interlocks, 150, 60, Group::kDual},
      {"attention_head_groups", test_attention_head_groups, 150, 60, Group::kDual},
      {"attention_q_one_port", test_attention_q_one_port, 150, 60, Group::kDual},
      {"attention_throttled", test_attention_throttled, 150, 60, Group::kDual},
      {"attention_engine_reset_mid", test_attention_engine_reset_mid, 150, 60, Group::kDual},
      {"attention_then_gemm", test_attention_then_gemm, 150, 60, Group::kDual},
      {"attention_after_kv_write", test_attention_after_kv_write, 100, 250, Group::kDual},
      {"attention_backpressure", test_attention_backpressure, 200, 60, Group::kDual, Traffic::kBackpressure},
      {"perf_attention", test_perf_attention, 150, 60, Group::kDual},
  };
  return tests;
}
