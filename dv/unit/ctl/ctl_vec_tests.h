// ============================================================================
// ctl_vec_tests.h : VECTOR decode, legality and dispatch test cases
// ============================================================================

#pragma once

// ============================================================================
// Body encoding (interface specification, section 9.2.1)
// ============================================================================

struct VecCmd {
  unsigned op = 0x05, in_fmt = 0, in2_fmt = 0, out_fmt = 0, act = 0;
  bool len_en = false, chan_en = false, topk_all = false;
  unsigned topk_k = 0, y_layout = 0, rows = 1, cols = 16, head_dim = 0;
  uint32_t scale = 0, eps = 0, out_scale = 0;
  uint64_t x = 0x10000, x2 = 0, y = 0x20000, p = 0, b = 0, len = 0, aux = 0;
  uint32_t x_stride = 0, x2_stride = 0, y_stride = 0;
};

constexpr uint32_t kOne = 0x3f800000;
constexpr uint32_t kPosInf = 0x7f800000;
constexpr uint32_t kQuietNan = 0x7fc00000;

Slot make_vector(uint64_t tag, unsigned pu_mask, const VecCmd& v) {
  Slot slot = make_header(kVector, tag, pu_mask);
  slot.word[3] = v.op | (uint64_t(v.in_fmt) << 8) | (uint64_t(v.in2_fmt) << 10) |
                 (uint64_t(v.out_fmt) << 12) | (uint64_t(v.act) << 14) |
                 (uint64_t(v.len_en) << 16) | (uint64_t(v.chan_en) << 17) |
                 (uint64_t(v.topk_all) << 18) | (uint64_t(v.topk_k) << 20) |
                 (uint64_t(v.y_layout) << 24) | (uint64_t(v.rows) << 32);
  slot.word[4] = v.cols | (uint64_t(v.head_dim) << 16) | (uint64_t(v.scale) << 32);
  slot.word[5] = v.eps | (uint64_t(v.out_scale) << 32);
  slot.word[6] = v.x;
  slot.word[7] = v.x2;
  slot.word[8] = v.y;
  slot.word[9] = v.p;
  slot.word[10] = v.b;
  slot.word[11] = v.len;
  slot.word[12] = v.aux;
  slot.word[13] = v.x_stride | (uint64_t(v.x2_stride) << 32);
  slot.word[14] = v.y_stride;
  return slot;
}

unsigned element_bytes(unsigned fmt) { return fmt == 0 ? 4 : fmt == 1 ? 2 : 1; }

uint32_t round_64(uint64_t bytes) { return uint32_t((bytes + 63) / 64 * 64); }

// A legal body of one operator with random fields
VecCmd legal_vector(unsigned op) {
  auto pick = [](unsigned count) { return unsigned(tb->rng() % count); };
  auto address = [&] { return uint64_t(1 + pick(1u << 20)) * 64; };
  VecCmd v;
  v.op = op;
  v.in_fmt = pick(4);
  v.out_fmt = pick(4);
  v.rows = 1 + pick(6);
  v.cols = 1 + pick(300);
  v.x = address();
  v.y = address();
  v.len_en = pick(2);
  const bool row_op = op <= 0x04 || op == 0x0C;
  if (op == 0x01 || op == 0x02 || op == 0x0C) v.scale = pick(2) ? kOne : 0x3e000000 + pick(1 << 20);
  if (op == 0x02) v.aux = address();
  if (op == 0x03 || op == 0x04) {
    v.eps = 0x3727c5ac;
    v.p = address();
  }
  if (op == 0x04) v.b = address();
  if (op == 0x07) {
    v.len_en = false;
    v.head_dim = 2 * (1 + pick(64));
    v.cols = v.head_dim * (1 + pick(4));
    v.p = address();
    v.aux = address();
  }
  if (op == 0x08 || op == 0x09) {
    v.chan_en = pick(2);
    if (v.chan_en) v.p = address();
    else v.scale = 0x3d000000 + pick(1 << 22);
  }
  if (op == 0x09) v.out_fmt = 2 + pick(2);
  if (op == 0x0A || op == 0x0B) {
    v.in2_fmt = pick(4);
    v.x2 = address();
  }
  if (op == 0x0B) v.act = pick(3);
  if (op == 0x0C) {
    v.out_fmt = 0;
    v.cols = 1 + pick(64);
    v.topk_k = 1 + pick(std::min(8u, v.cols));
    v.topk_all = pick(2);
  }
  if (row_op && op != 0x0C) v.cols = 1 + pick(2000);
  if (v.len_en) v.len = address();
  if ((v.out_fmt == 2 || v.out_fmt == 3) && op != 0x09 && op != 0x0C)
    v.out_scale = pick(2) ? kOne : 0x3b000000 + pick(1 << 22);
  const uint32_t spare = 64 * pick(3);
  v.x_stride = round_64(uint64_t(v.cols) * element_bytes(v.in_fmt)) + spare;
  if (op == 0x0A || op == 0x0B)
    v.x2_stride = round_64(uint64_t(v.cols) * element_bytes(v.in2_fmt)) + spare;
  v.y_stride = op == 0x0C ? 64 : round_64(uint64_t(v.cols) * element_bytes(v.out_fmt)) + spare;
  if (v.rows == 1 && pick(2)) v.x_stride = v.y_stride = 0, v.x2_stride = 0;
  return v;
}

bool model_illegal(const Slot& slot) { return decode(slot, kPus).illegal; }

// ============================================================================
// Work port view of gn_vec_t
// ============================================================================

uint32_t float_word(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, 4);
  return bits;
}

// the model's decode of the slot, as the work port must carry it
std::vector<uint64_t> vec_expected(const Slot& slot) {
  const gn::VectorBody b = gn::vector_decode(slot.word);
  return {uint64_t(b.op),        uint64_t(b.in_fmt),      uint64_t(b.in2_fmt),
          uint64_t(b.out_fmt),   uint64_t(b.act),         b.len_en,
          b.chan_en,             b.topk_all,              b.topk_k,
          b.y_layout,            b.rows,                  b.cols,
          b.head_dim,            float_word(b.scale),     float_word(b.eps),
          float_word(b.out_scale), b.x_addr & 0xffffffff, b.x2_addr & 0xffffffff,
          b.y_addr & 0xffffffff, b.p_addr & 0xffffffff,   b.b_addr & 0xffffffff,
          b.len_addr & 0xffffffff, b.aux_addr & 0xffffffff, b.x_stride,
          b.x2_stride,           b.y_stride};
}

// Every PU of the mask got exactly one item carrying the whole body, and no
// other PU got one.
void check_vector_items(const Slot& slot, uint32_t seq, const std::string& what) {
  const std::vector<uint64_t> expected = vec_expected(slot);
  unsigned seen = 0;
  for (const Pushed& push : tb->pushed) {
    if (push.seq != seq) continue;
    const std::string at = what + " PU " + std::to_string(push.pu);
    check.expect(!((seen >> push.pu) & 1), at + " one item");
    seen |= 1u << push.pu;
    check.equal(push.opcode, kVector, at + " opcode");
    if (push.vec.size() != kVecFieldCount) continue;
    for (unsigned f = 0; f < kVecFieldCount; ++f)
      check.equal(push.vec[f], expected[f], at + " " + kVecNames[f]);
  }
  check.equal(seen, slot.pu_mask(), what + " PUs with an item");
}

// Runs each slot alone and checks its record against the model. An illegal
// command halts the ring, which is left at once.
void run_each(const std::vector<std::pair<std::string, Slot>>& cases) {
  for (const auto& item : cases) {
    if (tb->timed_out) return;
    const uint32_t seq = tb->cpl_index;
    tb->submit({item.second});
    std::vector<Record> records = tb->collect(1);
    const Outcome outcome = expect_outcome(item.second, kPus, false, nullptr);
    if (!records.empty())
      expect_record(records[0], item.second.tag(), seq, kVector, outcome, item.first);
    if (outcome.status == kFailed) {
      check.equal(tb->read_reg(kRegErrRec0), 0xFF0306, item.first + " error record");
      check.equal(tb->read_reg(kRegErrRec1), seq, item.first + " error record sequence");
      tb->write_reg(kRegErrPop, 1);
      tb->write_reg(kRegCtrl, kCtrlEnable | kCtrlClearError);
    } else {
      tb->ticks(4);
      check_vector_items(item.second, seq, item.first);
    }
  }
}

// ============================================================================
// Decode
// ============================================================================

// Legal bodies of every operator with random fields reach every PU of their
// masks with each field as the body table places it.
void test_vec_decode() {
  tb->setup();
  std::vector<std::pair<std::string, Slot>> cases;
  for (unsigned round = 0; round < 4; ++round) {
    for (unsigned op = 0x01; op <= 0x0C; ++op) {
      const unsigned mask = 1 + tb->rng() % kAllPus;
      const Slot slot = make_vector(0x7000 + cases.size(), mask, legal_vector(op));
      const std::string what = name_of("decode op", op) + name_of(" round", round);
      check.expect(!model_illegal(slot), what + " legal in the model");
      cases.push_back({what, slot});
    }
  }
  run_each(cases);
}

// ============================================================================
// Legality (interface specification, section 6.5)
// ============================================================================

struct Rule {
  std::string name;
  Slot slot;
  bool illegal;
};

VecCmd base_of(unsigned op) {
  VecCmd v;
  v.op = op;
  v.rows = 4;
  v.cols = 64;
  v.x_stride = v.y_stride = 256;
  if (op == 0x01 || op == 0x02 || op == 0x0C) v.scale = kOne;
  if (op == 0x02) v.aux = 0x30000;
  if (op == 0x03 || op == 0x04) v.eps = 0x3727c5ac, v.p = 0x40000;
  if (op == 0x04) v.b = 0x50000;
  if (op == 0x07) v.head_dim = 64, v.p = 0x40000, v.aux = 0x30000;
  if (op == 0x08) v.scale = kOne;
  if (op == 0x09) v.scale = kOne, v.out_fmt = 2;
  if (op == 0x0A || op == 0x0B) v.x2 = 0x60000, v.x2_stride = 256;
  if (op == 0x0C) v.cols = 32, v.topk_k = 4, v.x_stride = 128, v.y_stride = 64;
  return v;
}

std::vector<Rule> vector_rules() {
  std::vector<Rule> rules;
  const unsigned mask = kPus >= 2 ? 0x3 : 0x1;
  auto add = [&](const std::string& name, const VecCmd& v, bool illegal, unsigned pus = 0) {
    rules.push_back({name, make_vector(0x7100 + rules.size(), pus ? pus : mask, v), illegal});
  };
  auto add_slot = [&](const std::string& name, Slot slot, bool illegal) {
    slot.word[1] = 0x7100 + rules.size();
    rules.push_back({name, slot, illegal});
  };
  VecCmd v;

  for (unsigned op = 0x01; op <= 0x0C; ++op) add(name_of("base op", op), base_of(op), false);

  // header
  add("PU_MASK zero", base_of(0x05), true, 0);
  rules.back().slot.word[0] &= ~(0xffffull << 32);
  if (kPus < 16) add("PU at num_pu", base_of(0x05), true, 1u << kPus);
  add("every PU", base_of(0x05), false, kAllPus);
  Slot slot = make_vector(0, mask, base_of(0x05));
  slot.word[0] |= 1ull << 48;
  add_slot("DATAFLOW 1", slot, true);
  slot = make_vector(0, mask, base_of(0x05));
  slot.word[0] |= 1ull << 50;
  add_slot("POLICY 1", slot, true);

  // operator and reserved fields
  for (unsigned op : {0x00u, 0x0Du, 0x80u, 0xFFu}) {
    v = base_of(0x05);
    v.op = op;
    add(name_of("OP", op), v, true);
  }
  for (unsigned bit : {19u, 26u, 31u, 48u, 63u}) {
    slot = make_vector(0, mask, base_of(0x05));
    slot.word[3] |= 1ull << bit;
    add_slot(name_of("reserved word 3 bit", bit), slot, true);
  }
  for (unsigned bit : {32u, 63u}) {
    slot = make_vector(0, mask, base_of(0x05));
    slot.word[14] |= 1ull << bit;
    add_slot(name_of("reserved word 14 bit", bit), slot, true);
  }
  for (unsigned bit : {0u, 6u, 63u}) {
    slot = make_vector(0, mask, base_of(0x05));
    slot.word[15] |= 1ull << bit;
    add_slot(name_of("reserved word 15 bit", bit), slot, true);
  }

  // fields the operator does not use
  v = base_of(0x05), v.in2_fmt = 1, add("IN2_FMT of SILU", v, true);
  v = base_of(0x05), v.x2 = 0x60000, add("X2_ADDR of SILU", v, true);
  v = base_of(0x05), v.x2_stride = 256, add("X2_STRIDE of SILU", v, true);
  v = base_of(0x0A), v.act = 1, add("ACT of ADD", v, true);
  v = base_of(0x0B), v.act = 2, add("ACT 2 of MUL", v, false);
  v = base_of(0x07), v.len_en = true, v.len = 0x70000, add("LEN_EN of ROTARY", v, true);
  v = base_of(0x05), v.len = 0x70000, add("LEN_ADDR without LEN_EN", v, true);
  v = base_of(0x05), v.len_en = true, v.len = 0x70000, add("LEN_EN with LEN_ADDR", v, false);
  v = base_of(0x05), v.len_en = true, add("LEN_EN with LEN_ADDR 0", v, false);
  v = base_of(0x05), v.chan_en = true, add("CHAN_EN of SILU", v, true);
  v = base_of(0x01), v.topk_k = 1, add("TOPK_K of SOFTMAX", v, true);
  v = base_of(0x01), v.topk_all = true, add("TOPK_ALL of SOFTMAX", v, true);
  v = base_of(0x05), v.head_dim = 64, add("HEAD_DIM of SILU", v, true);
  v = base_of(0x05), v.scale = kOne, add("SCALE of SILU", v, true);
  v = base_of(0x08), v.chan_en = true, v.p = 0x40000, add("SCALE of DEQUANT with CHAN_EN", v, true);
  v = base_of(0x08), v.chan_en = true, v.p = 0x40000, v.scale = 0, add("DEQUANT with CHAN_EN", v, false);
  v = base_of(0x08), v.p = 0x40000, add("P_ADDR of DEQUANT without CHAN_EN", v, true);
  v = base_of(0x01), v.eps = 0x3727c5ac, add("EPS of SOFTMAX", v, true);
  v = base_of(0x05), v.out_scale = kOne, add("OUT_SCALE with FP32 output", v, true);
  v = base_of(0x05), v.out_fmt = 1, v.out_scale = kOne, add("OUT_SCALE with BF16 output", v, true);
  v = base_of(0x09), v.out_scale = kOne, add("OUT_SCALE of REQUANT", v, true);
  v = base_of(0x0C), v.out_scale = kOne, add("OUT_SCALE of TOPK", v, true);
  v = base_of(0x05), v.p = 0x40000, add("P_ADDR of SILU", v, true);
  v = base_of(0x03), v.b = 0x50000, add("B_ADDR of RMSNORM", v, true);
  v = base_of(0x01), v.aux = 0x30000, add("AUX_ADDR of SOFTMAX", v, true);

  // shape
  v = base_of(0x05), v.rows = 0, add("ROWS 0", v, true);
  v = base_of(0x05), v.cols = 0, add("COLS 0", v, true);
  v = base_of(0x0B), v.act = 3, add("ACT 3", v, true);
  v = base_of(0x05), v.rows = 65535, v.cols = 65535, v.in_fmt = 2, v.out_fmt = 2;
  v.x_stride = v.y_stride = 65536, v.out_scale = kOne, v.y = v.x;
  add("ROWS and COLS 65535", v, false);

  // addresses
  v = base_of(0x05), v.x |= 1ull << 32, add("X_ADDR bit 32", v, true);
  v = base_of(0x05), v.y |= 1ull << 63, add("Y_ADDR bit 63", v, true);
  v = base_of(0x07), v.p |= 1ull << 40, add("rotary table address bit 40", v, true);
  v = base_of(0x05), v.x += 32, add("X_ADDR alignment", v, true);
  v = base_of(0x0A), v.x2 += 1, add("X2_ADDR alignment", v, true);
  v = base_of(0x05), v.y += 16, add("Y_ADDR alignment", v, true);
  v = base_of(0x03), v.p += 4, add("P_ADDR alignment", v, true);
  v = base_of(0x07), v.p += 8, add("rotary table alignment", v, true);
  v = base_of(0x04), v.b += 2, add("B_ADDR alignment", v, true);
  v = base_of(0x05), v.len_en = true, v.len = 0x70020, add("LEN_ADDR alignment", v, true);
  v = base_of(0x02), v.aux += 48, add("AUX_ADDR alignment", v, true);
  v = base_of(0x05), v.x_stride += 8, add("X_STRIDE alignment", v, true);
  v = base_of(0x0A), v.x2_stride += 4, add("X2_STRIDE alignment", v, true);
  v = base_of(0x05), v.y_stride += 1, add("Y_STRIDE alignment", v, true);
  v = base_of(0x05), v.rows = 1, v.x_stride = 64, add("stride alignment with one row", v, false);

  // bytes at or above 2^32
  const uint64_t top = 1ull << 32;
  v = base_of(0x05), v.rows = 1, v.x = top - 256, add("X ends at 2^32", v, false);
  v = base_of(0x05), v.rows = 1, v.x = top - 192, add("X past 2^32", v, true);
  v = base_of(0x05), v.x = top - 4 * 256, add("X rows end at 2^32", v, false);
  v = base_of(0x05), v.x = top - 3 * 256 - 192, add("X rows past 2^32", v, true);
  v = base_of(0x05), v.y = top - 3 * 256 - 192, add("Y rows past 2^32", v, true);
  v = base_of(0x05), v.out_fmt = 2, v.out_scale = kOne, v.y = top - 3 * 256 - 64;
  add("FP8 Y rows end at 2^32", v, false);
  v.y += 64, add("FP8 Y rows past 2^32", v, true);
  v = base_of(0x0A), v.x2 = top - 3 * 256 - 192, add("X2 rows past 2^32", v, true);
  v = base_of(0x0A), v.in2_fmt = 3, v.x2 = top - 3 * 256 - 64, add("INT8 X2 ends at 2^32", v, false);
  v = base_of(0x0C), v.topk_k = 8, v.y = top - 4 * 64, add("TOPK Y ends at 2^32", v, false);
  v.y += 64, add("TOPK Y past 2^32", v, true);
  v = base_of(0x03), v.p = top - 256, add("P ends at 2^32", v, false);
  v.p = top - 192, add("P past 2^32", v, true);
  v = base_of(0x04), v.b = top - 192, add("B past 2^32", v, true);
  v = base_of(0x05), v.len_en = true, v.len = top - 64, v.rows = 16, v.x_stride = v.y_stride = 256;
  add("LEN ends at 2^32", v, false);
  v.rows = 17, add("LEN past 2^32", v, true);
  v = base_of(0x02), v.aux = top - 64, add("SOFTMAX_BLOCK state ends at 2^32", v, false);
  v.rows = 5, add("SOFTMAX_BLOCK state past 2^32", v, true);
  v = base_of(0x07), v.aux = top - 64, v.rows = 16, add("positions end at 2^32", v, false);
  v.rows = 17, add("positions past 2^32", v, true);
  v = base_of(0x07), v.p = top - 64, add("rotary table row past 2^32", v, false);

  // strides against one row
  v = base_of(0x05), v.x_stride = 192, add("X_STRIDE below the row", v, true);
  v = base_of(0x05), v.rows = 1, v.x_stride = 0, v.y_stride = 0, add("strides 0 with one row", v, false);
  v = base_of(0x05), v.in_fmt = 1, v.x_stride = 128, add("BF16 X_STRIDE at the row", v, false);
  v = base_of(0x0A), v.x2_stride = 192, add("X2_STRIDE below the row", v, true);
  v = base_of(0x0A), v.in2_fmt = 2, v.x2_stride = 64, add("FP8 X2_STRIDE at the row", v, false);
  v = base_of(0x05), v.y_stride = 192, add("Y_STRIDE below the row", v, true);
  v = base_of(0x05), v.out_fmt = 3, v.out_scale = kOne, v.y_stride = 64;
  add("INT8 Y_STRIDE at the row", v, false);
  v = base_of(0x0C), v.y_stride = 0, add("TOPK Y_STRIDE below 8 x TOPK_K", v, true);
  v = base_of(0x0C), v.topk_k = 8, v.y_stride = 64, add("TOPK Y_STRIDE at 8 x TOPK_K", v, false);

  // unit slot and preloaded parameters
  auto wide_row = [&](unsigned op, unsigned cols, unsigned fmt) {
    VecCmd w = base_of(op);
    w.rows = 1, w.cols = cols, w.in_fmt = fmt, w.x_stride = w.y_stride = 0;
    w.out_fmt = 2, w.out_scale = kOne;
    return w;
  };
  add("SOFTMAX row of 32768 bytes", wide_row(0x01, 8192, 0), false);
  add("SOFTMAX row past 32768 bytes", wide_row(0x01, 8193, 0), true);
  add("SOFTMAX_BLOCK row of 32704 bytes", wide_row(0x02, 8176, 0), false);
  add("SOFTMAX_BLOCK row past 32704 bytes", wide_row(0x02, 8177, 0), true);
  add("SOFTMAX_BLOCK BF16 row at 32704 bytes", wide_row(0x02, 16352, 1), false);
  add("SOFTMAX_BLOCK BF16 row past 32704 bytes", wide_row(0x02, 16353, 1), true);
  add("RMSNORM BF16 row of 32768 bytes", wide_row(0x03, 16384, 1), false);
  add("RMSNORM BF16 row past 32768 bytes", wide_row(0x03, 16385, 1), true);
  add("LAYERNORM FP8 row past 32768 bytes", wide_row(0x04, 32769, 2), true);
  add("SILU row past 32768 bytes", wide_row(0x05, 32769, 0), false);
  v = wide_row(0x04, 8192, 3);
  add("LAYERNORM P and B of 65536 bytes", v, false);
  v.len_en = true, v.len = 0x70000, add("LAYERNORM P, B and LEN past 65536 bytes", v, true);
  v = wide_row(0x08, 16384, 3), v.chan_en = true, v.p = 0x40000, v.scale = 0;
  add("DEQUANT scales of 65536 bytes", v, false);
  v.len_en = true, v.len = 0x70000, add("DEQUANT scales and LEN past 65536 bytes", v, true);
  v = wide_row(0x05, 64, 3), v.rows = 16384, v.len_en = true, v.len = 0x70000;
  v.x_stride = v.y_stride = 64, add("LEN of 65536 bytes", v, false);
  v.rows = 16385, add("LEN past 65536 bytes", v, true);
  v = base_of(0x07), v.head_dim = 2, v.cols = 2, v.in_fmt = 3, v.rows = 16384;
  v.x_stride = v.y_stride = 64, add("positions of 65536 bytes", v, false);
  v.rows = 16369, add("positions of 65536 bytes after rounding", v, false);
  v.rows = 16385, add("positions past 65536 bytes", v, true);
  v = wide_row(0x03, 16384, 3), add("RMSNORM P of 65536 bytes", v, false);
  v.len_en = true, v.len = 0x70000, add("RMSNORM P and LEN past 65536 bytes", v, true);

  // KV cache entries
  auto entry_of = [&](unsigned op, unsigned layout) {
    VecCmd e = base_of(op);
    e.rows = 1, e.cols = 128, e.out_fmt = 2, e.y_layout = layout, e.x_stride = e.y_stride = 0;
    if (op == 0x07) e.out_scale = kOne;
    if (layout == 1) e.y = 0x2100f;
    if (layout == 2) e.y = 0x20fe0, e.y_stride = 17 * 256;
    return e;
  };
  for (unsigned op : {0x07u, 0x09u}) {
    const std::string label = op == 0x07 ? "ROTARY" : "REQUANT";
    add(label + " column entry", entry_of(op, 1), false);
    add(label + " pieces entry", entry_of(op, 2), false);
    v = entry_of(op, 1), v.y = 0x21000, add(label + " column entry at a panel", v, false);
    v = entry_of(op, 1), v.y = 0x21020, add(label + " column entry in row 1", v, true);
    v = entry_of(op, 1), v.y_stride = 64, add(label + " column entry with Y_STRIDE", v, true);
    v = entry_of(op, 2), v.y += 16, add(label + " pieces entry at 16 bytes", v, true);
    v = entry_of(op, 2), v.y_stride = 0, add(label + " pieces entry with Y_STRIDE 0", v, true);
    v = entry_of(op, 2), v.y_stride = 17 * 256 + 64, add(label + " pieces entry Y_STRIDE 64", v, true);
    v = entry_of(op, 3), add(label + " Y_LAYOUT 3", v, true);
    v = entry_of(op, 1), v.rows = 2, add(label + " column entry of two rows", v, true);
    v = entry_of(op, 2), v.rows = 2, v.x_stride = 512;
    add(label + " pieces entry of two rows with strides", v, true);
    v = entry_of(op, 2), v.cols = 64, add(label + " pieces entry of 64 columns", v, true);
    v = entry_of(op, 1), v.out_fmt = 3, add(label + " INT8 column entry", v, true);
    v = entry_of(op, 1), v.y = top - 4096 + 31, add(label + " column entry ends at 2^32", v, false);
    v = entry_of(op, 2), v.y = top - 3 * v.y_stride - 32, add(label + " pieces entry ends at 2^32", v, false);
    v.y += 32, add(label + " pieces entry past 2^32", v, true);
  }
  v = entry_of(0x07, 1), v.out_fmt = 0, v.out_scale = 0, add("FP32 column entry", v, true);
  v = entry_of(0x05, 1), v.out_scale = kOne, add("SILU column entry", v, true);
  v = entry_of(0x08, 2), v.out_scale = kOne, add("DEQUANT pieces entry", v, true);
  v = base_of(0x05), v.y_layout = 3, add("Y_LAYOUT 3 of SILU", v, true);

  // scalar values
  for (uint32_t value : {0u, 0x80000000u, kPosInf, 0xff800000u, kQuietNan, 0x7f800001u}) {
    v = base_of(0x01), v.scale = value, add(name_of("SOFTMAX SCALE word", value), v, true);
    v = base_of(0x05), v.out_fmt = 2, v.out_scale = value;
    add(name_of("OUT_SCALE word", value), v, true);
  }
  for (uint32_t value : {1u, 0xbf800000u, 0x7f7fffffu, 0x80000001u}) {
    v = base_of(0x0C), v.scale = value, add(name_of("TOPK SCALE word", value), v, false);
    v = base_of(0x05), v.out_fmt = 3, v.out_scale = value;
    add(name_of("INT8 OUT_SCALE word", value), v, false);
  }
  for (uint32_t value : {0u, 0x80000000u, 0xbf800000u, 0x80000001u, kPosInf, kQuietNan}) {
    v = base_of(0x03), v.eps = value, add(name_of("RMSNORM EPS word", value), v, true);
  }
  for (uint32_t value : {1u, 0x7f7fffffu}) {
    v = base_of(0x04), v.eps = value, add(name_of("LAYERNORM EPS word", value), v, false);
  }
  v = base_of(0x08), v.scale = 0, add("DEQUANT SCALE 0", v, true);

  // output formats
  for (unsigned fmt = 0; fmt < 4; ++fmt) {
    v = base_of(0x09), v.out_fmt = fmt, v.out_scale = 0;
    add(name_of("REQUANT OUT_FMT", fmt), v, fmt < 2);
    v = base_of(0x0C), v.out_fmt = fmt;
    add(name_of("TOPK OUT_FMT", fmt), v, fmt != 0);
  }

  // TOPK
  v = base_of(0x0C), v.cols = 64, v.x_stride = 256, add("TOPK COLS 64", v, false);
  v.cols = 65, v.x_stride = 320, add("TOPK COLS 65", v, true);
  for (unsigned k : {0u, 1u, 8u, 9u, 15u}) {
    v = base_of(0x0C), v.topk_k = k, add(name_of("TOPK_K", k), v, k == 0 || k > 8);
  }
  v = base_of(0x0C), v.cols = 4, v.topk_k = 4, add("TOPK_K equal to COLS", v, false);
  v.topk_k = 5, add("TOPK_K above COLS", v, true);

  // ROTARY
  for (unsigned head : {0u, 3u, 63u, 514u, 1024u}) {
    v = base_of(0x07), v.head_dim = head, v.cols = 2048, v.x_stride = v.y_stride = 8192;
    add(name_of("HEAD_DIM", head), v, true);
  }
  struct HeadCase {
    unsigned head, cols;
  };
  for (const HeadCase& c : {HeadCase{2, 2}, {512, 512}, {512, 65024}, {6, 18}, {6, 20},
                            {96, 4032}, {96, 4000}, {510, 510}, {510, 65280}, {510, 1020 + 2},
                            {254, 65278}, {254, 65279}, {128, 192}, {160, 480}, {160, 400}}) {
    v = base_of(0x07), v.head_dim = c.head, v.cols = c.cols, v.rows = 1, v.in_fmt = 3;
    v.out_fmt = 3, v.out_scale = kOne, v.x_stride = v.y_stride = 0;
    add("HEAD_DIM " + std::to_string(c.head) + " COLS " + std::to_string(c.cols), v,
        c.cols % c.head != 0);
  }
  return rules;
}

void test_vec_legality() {
  tb->setup();
  std::vector<std::pair<std::string, Slot>> cases;
  for (const Rule& rule : vector_rules()) {
    // the case must test the rule it names, by the model as well
    check.equal(model_illegal(rule.slot), rule.illegal, rule.name + " model legality");
    cases.push_back({rule.name, rule.slot});
  }
  run_each(cases);
}

// Random bodies near the limits, legal and illegal, against the model.
void test_vec_legality_random() {
  tb->setup();
  std::vector<std::pair<std::string, Slot>> cases;
  unsigned illegal = 0;
  for (unsigned i = 0; i < 240; ++i) {
    const unsigned op = 1 + tb->rng() % 12;
    VecCmd v = legal_vector(op);
    const unsigned mask = 1 + tb->rng() % kAllPus;
    Slot slot = make_vector(0x7400 + i, mask, v);
    switch (tb->rng() % 6) {
      case 0: break;
      case 1: {
        // one random bit of the body
        const unsigned word = 3 + tb->rng() % 13;
        slot.word[word] ^= 1ull << (tb->rng() % 64);
        break;
      }
      case 2:
        // strides and sizes near their limits
        v.rows = 1 + tb->rng() % 3;
        v.x_stride = 64 * (tb->rng() % 40);
        v.y_stride = 64 * (tb->rng() % 40);
        v.x2_stride = (op == 0x0A || op == 0x0B) ? 64 * (tb->rng() % 40) : 0;
        slot = make_vector(0x7400 + i, mask, v);
        break;
      case 3:
        // addresses near 2^32
        v.x = (1ull << 32) - 64 * (1 + tb->rng() % 64);
        v.y = (1ull << 32) - 64 * (1 + tb->rng() % 64);
        slot = make_vector(0x7400 + i, mask, v);
        break;
      case 4:
        // head dimension and width
        if (op == 0x07) {
          v.head_dim = 2 * (1 + tb->rng() % 256);
          v.cols = 1 + tb->rng() % 65535;
          v.rows = 1, v.x_stride = v.y_stride = 0;
        } else {
          v.cols = 1 + tb->rng() % 20000;
        }
        slot = make_vector(0x7400 + i, mask, v);
        break;
      default:
        // a random scalar word
        slot.word[4] = (slot.word[4] & 0xffffffffull) |
                       (uint64_t(tb->rng() % 3 ? slot.word[4] >> 32 : uint32_t(tb->rng())) << 32);
        slot.word[5] ^= uint64_t(tb->rng() % 4 == 0) << (tb->rng() % 64);
        break;
    }
    illegal += model_illegal(slot);
    cases.push_back({name_of("random body", i), slot});
  }
  check.expect(illegal > 40 && illegal < 200, "random bodies mix legal and illegal ones");
  run_each(cases);
}

// ============================================================================
// Dispatch, completion and ordering (interface specification, section 7)
// ============================================================================

// Masks of one, three and every PU. Each command completes only after the
// last of its items has finished.
void test_vec_dispatch() {
  tb->setup();
  for (unsigned p = 0; p < kPus; ++p) {
    tb->pu[p].latency_min = 20 + 40 * (p % 4);
    tb->pu[p].latency_max = 30 + 40 * (p % 4);
    tb->pu[p].ready_percent = 70;
  }
  std::vector<unsigned> masks = {1u << (kPus - 1), 0x1, kAllPus};
  if (kPus >= 4) masks.push_back(0x0B);
  if (kPus >= 16) masks.push_back(0x8421);
  std::vector<uint64_t> retires;
  vpiHandle retire;
  if (!signal_handle("retire", &retire)) return;
  tb->on_cycle = [&] {
    s_vpi_value value;
    value.format = vpiIntVal;
    vpi_get_value(retire, &value);
    if (value.value.integer) retires.push_back(tb->cycle);
  };
  std::vector<Slot> slots;
  for (unsigned i = 0; i < masks.size(); ++i)
    slots.push_back(make_vector(0x7800 + i, masks[i], legal_vector(1 + i % 12)));
  for (const Slot& slot : slots) check.expect(!model_illegal(slot), "dispatch body legal");
  tb->submit(slots);
  std::vector<Record> records = tb->collect(slots.size());
  tb->on_cycle = nullptr;
  for (unsigned i = 0; i < records.size(); ++i) {
    const std::string what = name_of("mask", masks[i]);
    expect_record(records[i], slots[i].tag(), i, kVector, Outcome{}, what);
    check_vector_items(slots[i], i, what);
    uint64_t last_event = 0;
    for (const EventSeen& event : tb->events)
      if (event.seq == i) last_event = std::max(last_event, event.cycle);
    check.expect(i < retires.size() && retires[i] > last_event,
                 what + " retires after its last item");
  }
  check.equal(tb->events.size(), tb->pushed.size(), "one event per item");
}

// GEMMs, collectives and synchronization commands before and after VECTOR
// commands run in ring order on every PU, and the barrier holds the GEMM
// behind it until the VECTOR items on its PUs have finished.
void test_vec_ordering() {
  tb->setup();
  for (auto& model : tb->pu) {
    model.latency_min = 10;
    model.latency_max = 90;
    model.ready_percent = 60;
  }
  Reduce reduce;
  reduce.root = 1;
  VecCmd v = base_of(0x0A);
  const std::vector<Slot> slots = {
      make_gemm(0x7900, 0x3, 8, 64, 64),
      make_vector(0x7901, 0x6, v),
      make_reduce(0x7902, 0xF, reduce),
      make_vector(0x7903, 0xF, base_of(0x01)),
      make_gemm(0x7904, 0x4, 8, 64, 32),
      make_header(kBarrier, 0x7905, 0x2),
      make_gemm(0x7906, 0x2, 8, 64, 32),
      make_vector(0x7907, 0x9, base_of(0x07)),
      make_semaphore(0x7908, 0, 3, 5, 0x8),
      make_broadcast(0x7909, 0xF, Broadcast{}),
      make_vector(0x790A, 0x1, base_of(0x0C)),
  };
  for (const Slot& slot : slots) check.expect(!decode(slot, kPus).illegal, "ordering slot legal");
  tb->submit(slots);
  std::vector<Record> records = tb->collect(slots.size());
  for (unsigned i = 0; i < records.size(); ++i)
    expect_record(records[i], slots[i].tag(), i, slots[i].opcode(), Outcome{}, name_of("order", i));

  // per-PU push order is ring order
  uint32_t last_seq[kPus] = {};
  bool first[kPus];
  std::fill(first, first + kPus, true);
  for (const Pushed& push : tb->pushed) {
    check.expect(first[push.pu] || push.seq > last_seq[push.pu],
                 name_of("ring order of pushes on PU", push.pu));
    first[push.pu] = false;
    last_seq[push.pu] = push.seq;
  }
  for (uint32_t seq : {1u, 3u, 7u, 10u}) check_vector_items(slots[seq], seq, name_of("order item", seq));

  // the barrier on PU 1 waits for the VECTOR items on PU 1 before it
  uint64_t vector_done = 0, gemm_push = ~0ull, add_push = 0;
  for (const EventSeen& event : tb->events)
    if ((event.seq == 1 || event.seq == 3) && event.pu == 1)
      vector_done = std::max(vector_done, event.cycle);
  for (const Pushed& push : tb->pushed) {
    if (push.seq == 6) gemm_push = std::min(gemm_push, push.cycle);
    if (push.seq == 9) add_push = push.cycle;
  }
  check.expect(gemm_push > vector_done, "GEMM behind the barrier pushed after the VECTOR items");
  uint64_t rotary_done = 0;
  for (const EventSeen& event : tb->events)
    if (event.seq == 7 && event.pu == 3) rotary_done = event.cycle;
  check.expect(add_push > rotary_done, "collective after the semaphore add follows the VECTOR");
  check.equal(tb->read_reg(kRegSem + 12), 5, "semaphore add applied");
}

// ============================================================================
// Errors, abort and engine reset
// ============================================================================

// A GEMM fails while a VECTOR behind it is in flight. The VECTOR retires
// ABORTED and its items are cancelled.
void test_vec_abort() {
  tb->setup();
  for (auto& model : tb->pu) model.latency_min = 200, model.latency_max = 300;
  tb->pu[0].latency_min = tb->pu[0].latency_max = 60;
  tb->pu[0].faults[0] = Fault{0, kErrRdSlverr, 0x1240};
  const std::vector<Slot> slots = {make_gemm(0x7A00, 0x1, 8, 64, 32),
                                   make_vector(0x7A01, 0xE, base_of(0x03)),
                                   make_vector(0x7A02, 0x6, base_of(0x06))};
  tb->submit(slots);
  tb->wait_status(0x3, 0x2, 40000);
  std::vector<Record> records = tb->collect(3);
  std::map<unsigned, Fault> fault = {{0, tb->pu[0].faults[0]}};
  for (unsigned i = 0; i < records.size(); ++i)
    expect_record(records[i], slots[i].tag(), i, slots[i].opcode(),
                  expect_outcome(slots[i], kPus, i > 0, i == 0 ? &fault : nullptr),
                  name_of("abort", i));
  check.expect(!tb->cancels.empty() && tb->cancels[0] == 1, "cancel from the first VECTOR on");
  unsigned cancelled = 0;
  for (const EventSeen& event : tb->events) cancelled += event.cancelled && event.seq >= 1;
  check.expect(cancelled > 0, "VECTOR items cancelled at the PUs");
  check.equal(tb->events.size(), tb->pushed.size(), "one event per item");
  check.equal(tb->read_reg(kRegStatus) & 0xff01, 0, "nothing left in flight");
}

// A VECTOR item fails on two PUs, the higher one first. The record names
// both PUs and the error record the lower one, and the command behind is
// aborted.
void test_vec_error_merge() {
  tb->setup();
  for (auto& model : tb->pu) model.latency_min = 40, model.latency_max = 60;
  tb->pu[1].faults[0] = Fault{1, kErrRdSlverr, 0x9c0};
  tb->pu[3].faults[0] = Fault{3, kErrRdSlverr, 0x9c0};
  tb->pu[3].latency_min = tb->pu[3].latency_max = 20;
  const std::vector<Slot> slots = {make_vector(0x7B00, 0xA, base_of(0x05)),
                                   make_vector(0x7B01, 0x5, base_of(0x05))};
  tb->submit(slots);
  tb->wait_status(0x3, 0x2, 40000);
  std::vector<Record> records = tb->collect(2);
  Outcome failed;
  failed.status = kFailed;
  failed.err_code = kErrRdSlverr;
  failed.err_pu_mask = 0xA;
  failed.err_addr = 0x9c0;
  Outcome aborted;
  aborted.status = kAborted;
  if (records.size() == 2) {
    expect_record(records[0], 0x7B00, 0, kVector, failed, "failed on two PUs");
    expect_record(records[1], 0x7B01, 1, kVector, aborted, "after the failure");
  }
  check.expect(!tb->cancels.empty() && tb->cancels[0] == 1, "cancel starts after the failed command");
  check.equal(tb->read_reg(kRegErrCount), 1, "one error record");
  check.equal(tb->read_reg(kRegErrRec0), 0x010301, "error record code, opcode, lowest PU");
  check.equal(tb->read_reg(kRegErrRec2), 0x9c0, "error record address");
}

// A hung VECTOR item fails its command with the watchdog code, and a PU that
// reports a VECTOR item unsupported makes the command UNSUPPORTED.
void test_vec_watchdog_unsupported() {
  tb->setup();
  tb->write_reg(kRegWatchdog, 300);
  tb->pu[2].unsupported[0] = true;
  tb->submit({make_vector(0x7C00, 0x6, base_of(0x0B)), make_vector(0x7C01, 0x1, base_of(0x05))});
  std::vector<Record> records = tb->collect(2);
  Outcome unsupported;
  unsupported.status = kUnsupported;
  if (records.size() == 2) {
    expect_record(records[0], 0x7C00, 0, kVector, unsupported, "PU unsupported");
    expect_record(records[1], 0x7C01, 1, kVector, Outcome{}, "after unsupported");
  }
  check.equal(tb->read_reg(kRegErrCount), 0, "unsupported is no error");

  tb->pu[1].hangs[2] = true;
  tb->submit({make_vector(0x7C02, 0x3, base_of(0x04))});
  records = tb->collect(1);
  if (!records.empty()) {
    check.equal(records[0].status, kFailed, "hung VECTOR status");
    check.equal(records[0].err_code, kErrWatchdog, "watchdog code");
  }
  check.equal(tb->read_reg(kRegErrRec0), 0xFF0307, "watchdog record code, opcode, PU");
}

// An engine reset with VECTOR items queued and running drops them without
// records, and the next command starts at sequence 0.
void test_vec_engine_reset() {
  tb->setup();
  for (auto& model : tb->pu) model.latency_min = 150, model.latency_max = 300;
  tb->submit({make_header(kNop, 0x7D00), make_vector(0x7D01, kAllPus, base_of(0x02)),
              make_vector(0x7D02, 0x5, base_of(0x0A)), make_gemm(0x7D03, 0x2, 8, 64, 32),
              make_vector(0x7D04, 0x3, base_of(0x07))});
  tb->collect(1);
  tb->ticks(80);
  bool vector_pushed = false;
  for (const Pushed& push : tb->pushed) vector_pushed |= push.opcode == kVector;
  check.expect(vector_pushed, "VECTOR items in flight at the reset");
  for (auto& model : tb->pu) model.cancel_drain = 200;
  tb->write_reg(kRegCtrl, kCtrlEnable | kCtrlEngReset);
  while (!tb->timed_out && (tb->read_reg(kRegStatus) & 4)) {
  }
  check.equal(tb->read_reg(kRegCplTail), 1, "no records for the dropped commands");
  check.equal(tb->read_reg(kRegStatus), 0x8, "idle after engine reset");
  check.equal(tb->events.size(), tb->pushed.size(), "every pushed item reported");
  const Slot next = make_vector(0x7D05, 0x4, base_of(0x09));
  tb->submit({next});
  std::vector<Record> records = tb->collect(1);
  if (!records.empty()) expect_record(records[0], 0x7D05, 0, kVector, Outcome{}, "after reset");
  check_vector_items(next, 0, "after reset");
}

// ============================================================================
// Registry
// ============================================================================

std::vector<std::pair<const char*, std::function<void()>>> vec_tests() {
  std::vector<std::pair<const char*, std::function<void()>>> tests = {
      {"vec_legality", test_vec_legality},
      {"vec_dispatch", test_vec_dispatch},
  };
  if (kPus == 4) {
    tests.push_back({"vec_decode", test_vec_decode});
    tests.push_back({"vec_legality_random", test_vec_legality_random});
    tests.push_back({"vec_ordering", test_vec_ordering});
    tests.push_back({"vec_abort", test_vec_abort});
    tests.push_back({"vec_error_merge", test_vec_error_merge});
    tests.push_back({"vec_watchdog_unsupported", test_vec_watchdog_unsupported});
    tests.push_back({"vec_engine_reset", test_vec_engine_reset});
  }
  return tests;
}
