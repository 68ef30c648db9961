// ============================================================================
// gn_attn_check.cpp : hand-worked ATTENTION cases for the model
// ============================================================================

#include <algorithm>
#include <cmath>
#include <limits>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "gn_attention.h"
#include "gn_fp.h"
#include "gn_memory.h"
#include "gn_vector.h"

using namespace gn;

namespace {

unsigned passed = 0;
unsigned failed = 0;

void check(bool condition, const std::string& name) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", name.c_str());
  }
}

constexpr uint32_t kDim       = 128;
constexpr uint64_t kQAddr     = 0x10000;
constexpr uint64_t kKAddr     = 0x100000;
constexpr uint64_t kVAddr     = 0x400000;
constexpr uint64_t kYAddr     = 0x20000;
constexpr uint64_t kLenAddr   = 0x30000;
constexpr uint32_t kVPanel    = 0x100000;

struct Words {
  uint64_t w[16] = {};
};

Words encode(const AttentionBody& body, uint16_t mask = 1) {
  Words words;
  words.w[0]  = 0x02 | (static_cast<uint64_t>(mask) << 32);
  words.w[3]  = body.heads | (static_cast<uint64_t>(body.len_en) << 8) |
               (static_cast<uint64_t>(body.out_fmt) << 12) | (static_cast<uint64_t>(body.head_dim) << 16) |
               (static_cast<uint64_t>(body.ctx) << 32);
  words.w[4]  = float_bits(body.scale) | (static_cast<uint64_t>(float_bits(body.v_scale)) << 32);
  words.w[5]  = float_bits(body.out_scale) | (static_cast<uint64_t>(body.q_stride) << 32);
  words.w[6]  = body.q_addr;
  words.w[7]  = body.k_addr;
  words.w[8]  = body.v_addr;
  words.w[9]  = body.y_addr;
  words.w[10] = body.len_addr;
  words.w[11] = body.y_stride | (static_cast<uint64_t>(body.v_panel) << 32);
  return words;
}

AttentionBody base_body(uint32_t heads, uint32_t ctx) {
  AttentionBody body;
  body.heads    = heads;
  body.head_dim = kDim;
  body.ctx      = ctx;
  body.scale    = 1.0f / std::sqrt(128.0f);
  body.v_scale  = 1.0f;
  body.q_stride = kDim;
  body.q_addr   = kQAddr;
  body.k_addr   = kKAddr;
  body.v_addr   = kVAddr;
  body.y_addr   = kYAddr;
  body.y_stride = 512;
  body.v_panel  = heads > 8 ? kVPanel : 0;
  return body;
}

bool legal(const AttentionBody& body, uint16_t mask = 1) {
  const Words words = encode(body, mask);
  return attention_legal(body, words.w, mask, 0, 0, 16);
}

// token-major operands written through the layout of the body
struct Operands {
  std::vector<uint8_t>  q, k, v;
  std::vector<uint32_t> lengths;
};

Operands random_operands(const AttentionBody& body, std::mt19937& rng) {
  Operands operands;
  std::uniform_int_distribution<int> code(0, 255);
  operands.q.resize(body.heads * kDim);
  operands.k.resize(body.ctx * kDim);
  operands.v.resize(body.ctx * kDim);
  for (auto* values : {&operands.q, &operands.k, &operands.v}) {
    for (uint8_t& value : *values) {
      value = static_cast<uint8_t>(code(rng) & 0xB7);
    }
  }
  operands.lengths.assign(body.heads, body.ctx);
  return operands;
}

void store(const AttentionBody& body, const Operands& operands, SparseMemory& memory) {
  for (uint32_t h = 0; h < body.heads; h++) {
    for (uint32_t i = 0; i < kDim; i++) {
      memory.write(body.q_addr + h * body.q_stride + i, operands.q[h * kDim + i]);
    }
  }
  for (uint32_t t = 0; t < body.ctx; t++) {
    for (uint32_t i = 0; i < kDim; i++) {
      memory.write(attention_k_address(body, t, i), operands.k[t * kDim + i]);
      memory.write(attention_v_address(body, t, i), operands.v[t * kDim + i]);
    }
  }
  if (body.len_en) {
    for (uint32_t h = 0; h < body.heads; h++) {
      memory.write_u32(body.len_addr + 4 * h, operands.lengths[h]);
    }
  }
}

float y_value(const AttentionBody& body, const SparseMemory& memory, uint32_t h, uint32_t j) {
  return bits_float(memory.read_u32(body.y_addr + h * body.y_stride + 4 * j));
}

// ============================================================================
// Cases
// ============================================================================

void check_target_bound() {
  AttentionBody body = base_body(8, 4096);
  const AttentionBound fp32 = attention_bound(body, 32, 150, 60);
  check(fp32.total == 9072, "GQA target bound is 9,072 with FP32 output");
  check(fp32.total <= 9400, "GQA target bound within 9,400");
  check(fp32.wait == 0 && fp32.array == 8192 && fp32.stream == 8192, "GQA target has no wait and 8,192 steps");
  body.out_fmt = VecFmt::kBf16;
  check(attention_bound(body, 32, 150, 60).total == 9040, "GQA target bound is 9,040 with BF16 output");

  AttentionBody one = base_body(8, 1);
  const AttentionBound single = attention_bound(one, 32, 150, 60);
  check(single.wait == 192 && single.array == 2 + 2 + 192, "GQA context 1 waits Dsm once");

  AttentionBody two = base_body(8, 257);
  const AttentionBound pair = attention_bound(two, 32, 150, 60);
  check(pair.array == 256 + 2 + 256 + 73 + 190 && pair.wait == 190,
        "GQA context 257 runs QK0, QK1, PV0, PV1 at the drain rule and waits for P0");

  AttentionBody mqa = base_body(32, 64);
  const AttentionBound block = attention_bound(mqa, 32, 150, 60);
  check(block.array == 256 + 388 + 288, "MQA one block of 32 heads waits Dsm");
  AttentionBody wide = base_body(64, 4096);
  const AttentionBound many = attention_bound(wide, 32, 150, 60);
  check(many.array == 64ull * 2 * 644 && many.wait == 0, "MQA 64 heads, 4,096 tokens, 644 cycles per block and group");
  AttentionBody most = base_body(80, 4096);
  check(attention_bound(most, 32, 150, 60).array == 64ull * 3 * 644, "MQA 80 heads, three head groups");

  // Q rows that all sit on one pseudo-channel load through one port
  AttentionBody one_port = base_body(64, 1);
  one_port.q_stride      = 512;
  check(attention_bound(one_port, 32, 150, 60).load == 128, "Q rows on one port take 128 cycles");
  check(fp32.load == 8, "target Q rows spread over both ports");
}

void check_legality() {
  check(legal(base_body(8, 4096)), "target command legal");
  check(legal(base_body(64, 32768)), "MQA at the largest size legal");
  AttentionBody body = base_body(8, 4096);
  body.ctx = 0;
  check(!legal(body), "CTX 0 illegal");
  body = base_body(8, 32769);
  check(!legal(body), "CTX above 32768 illegal");
  body = base_body(81, 64);
  check(!legal(body), "81 heads illegal");
  check(legal(base_body(80, 64)), "80 heads legal");
  body = base_body(9, 64);
  body.k_addr += 256;
  check(!legal(body), "MQA K_ADDR off a panel boundary illegal");
  body = base_body(8, 64);
  body.head_dim = 64;
  check(!legal(body), "HEAD_DIM 64 illegal");
  body = base_body(8, 64);
  body.scale = -1.0f;
  check(!legal(body), "negative SCALE illegal");
  body.scale = std::numeric_limits<float>::infinity();
  check(!legal(body), "infinite SCALE illegal");
  body = base_body(8, 64);
  body.v_scale = 0.0f;
  check(!legal(body), "zero V_SCALE illegal");
  body = base_body(8, 64);
  body.out_scale = 1.0f;
  check(!legal(body), "OUT_SCALE with FP32 output illegal");
  body.out_fmt = VecFmt::kFp8;
  check(legal(body), "OUT_SCALE with FP8 output legal");
  body.out_scale = 0.0f;
  check(!legal(body), "zero OUT_SCALE with FP8 output illegal");
  body = base_body(8, 64);
  body.len_addr = 0x40;
  check(!legal(body), "LEN_ADDR without LEN_EN illegal");
  body = base_body(8, 64);
  body.k_addr += 64;
  check(!legal(body), "K_ADDR not a multiple of 256 illegal");
  body = base_body(8, 64);
  body.v_panel = 256;
  check(!legal(body), "V_PANEL with GQA illegal");
  body = base_body(9, 64);
  body.v_panel = 32 * 56;
  check(!legal(body), "V_PANEL below the context illegal");
  body.v_panel = 2048;
  check(legal(body), "V_PANEL of 64 tokens legal at CTX 64");
  body = base_body(2, 64);
  body.q_stride = 64;
  check(!legal(body), "Q_STRIDE below 128 illegal");
  body = base_body(8, 64);
  body.k_addr = 0xFFFFF000;
  check(!legal(body), "K beyond 2^32 illegal");
  body = base_body(8, 64);
  check(!legal(body, 0), "PU_MASK 0 illegal");
  Words words = encode(base_body(8, 64));
  words.w[12] = 1;
  check(!attention_legal(base_body(8, 64), words.w, 1, 0, 0, 16), "word 12 reserved");
  words = encode(base_body(8, 64));
  check(!attention_legal(base_body(8, 64), words.w, 1, 1, 0, 16), "DATAFLOW nonzero illegal");
}

void check_edges() {
  std::mt19937 rng(7);

  // blocks below the running maximum keep their P precision
  for (const auto& [scale, real] : {std::pair<float, double>{12.582009f, 0.101121}, {12.466699f, 0.112095}}) {
    Operands spread;
    spread.q.assign(kDim, 0);
    spread.k.assign(32768 * kDim, 0);
    spread.v.assign(32768 * kDim, 0x38);
    spread.q[0] = 0x38;
    spread.k[0] = 0x38;
    std::fill(spread.v.begin(), spread.v.begin() + kDim, 0);
    spread.lengths = {32768};
    std::vector<bool>        empty;
    const std::vector<float> y = attention_values(spread.q, spread.k, spread.v, spread.lengths, 1, 32768, 256,
                                                  scale, 1.0f, empty);
    check(std::fabs(y[0] - real) < 0.002, "low blocks within 0.002 of float64 at SCALE " + std::to_string(scale));
  }

  // one valid token gives V x V_SCALE
  AttentionBody body = base_body(8, 300);
  body.len_en        = true;
  body.len_addr      = kLenAddr;
  body.v_scale       = 0.75f;
  Operands operands  = random_operands(body, rng);
  operands.lengths   = {1, 0, 300, 1000, 257, 256, 2, 1};
  std::copy(operands.q.begin() + 2 * kDim, operands.q.begin() + 3 * kDim, operands.q.begin() + 3 * kDim);
  SparseMemory memory(1);
  store(body, operands, memory);
  attention_execute(body, memory);
  bool one = true;
  bool masked = true;
  for (uint32_t j = 0; j < kDim; j++) {
    const float v = fp8_decode(operands.v[j]);
    const float expect = std::isnan(v) ? 0.0f : v * 0.75f;
    one = one && float_bits(y_value(body, memory, 0, j)) == float_bits(expect == 0.0f ? 0.0f : expect);
    masked = masked && memory.read_u32(body.y_addr + body.y_stride + 4 * j) == 0;
  }
  check(one, "one valid token gives V x V_SCALE");
  check(masked, "fully masked row is +0");
  check(memory.read_u32(body.y_addr + 512 + 512) != 0 || memory.read_u32(body.y_addr + 512 + 516) != 0,
        "a head with valid tokens is written");

  // a length past CTX equals CTX
  bool clipped = true;
  for (uint32_t j = 0; j < kDim; j++) {
    clipped = clipped && y_value(body, memory, 2, j) == y_value(body, memory, 3, j);
  }
  check(clipped, "length above CTX acts as CTX");

  // huge SCALE keeps only the largest score, ties share it
  AttentionBody huge = base_body(1, 40);
  huge.scale         = 3.0e38f;
  Operands tie;
  tie.q.assign(kDim, 0x38);
  tie.k.assign(40 * kDim, 0x30);
  tie.v.assign(40 * kDim, 0x00);
  for (uint32_t i = 0; i < kDim; i++) {
    tie.k[5 * kDim + i]  = 0x40;
    tie.k[33 * kDim + i] = 0x40;
    tie.v[5 * kDim + i]  = 0x38;
    tie.v[33 * kDim + i] = 0x48;
  }
  SparseMemory big(2);
  store(huge, tie, big);
  attention_execute(huge, big);
  check(y_value(huge, big, 0, 0) == 2.5f, "huge SCALE averages the two tied maxima");

  // saturated codes stay exact
  AttentionBody sat = base_body(1, 256);
  Operands full;
  full.q.assign(kDim, 0x7E);
  full.k.assign(256 * kDim, 0x7E);
  full.v.assign(256 * kDim, 0xFE);
  SparseMemory edge(3);
  store(sat, full, edge);
  attention_execute(sat, edge);
  check(y_value(sat, edge, 0, 0) == -448.0f, "448 codes everywhere give -448");

  // NaN codes read as zero
  AttentionBody nan_body = base_body(1, 2);
  Operands nan_codes;
  nan_codes.q.assign(kDim, 0x7F);
  nan_codes.k.assign(2 * kDim, 0x38);
  nan_codes.v.assign(2 * kDim, 0x38);
  nan_codes.v[kDim] = 0xFF;
  SparseMemory nan_memory(4);
  store(nan_body, nan_codes, nan_memory);
  attention_execute(nan_body, nan_memory);
  check(y_value(nan_body, nan_memory, 0, 0) == 0.5f && y_value(nan_body, nan_memory, 0, 1) == 1.0f,
        "NaN codes read as zero");
}

// the MQA layout gives what the token-major operands give
void check_layouts() {
  std::mt19937 rng(11);
  for (uint32_t heads : {9u, 33u}) {
    AttentionBody body = base_body(heads, 130);
    Operands operands  = random_operands(body, rng);
    SparseMemory memory(5);
    store(body, operands, memory);
    attention_execute(body, memory);
    std::vector<bool>        empty;
    const std::vector<float> y = attention_values(operands.q, operands.k, operands.v, operands.lengths, heads,
                                                  130, 64, body.scale, body.v_scale, empty);
    bool same = true;
    for (uint32_t h = 0; h < heads; h++) {
      for (uint32_t j = 0; j < kDim; j++) {
        same = same && float_bits(y_value(body, memory, h, j)) == float_bits(y[h * kDim + j]);
      }
    }
    check(same, "MQA panel layout with " + std::to_string(heads) + " heads");
  }
}

// ============================================================================
// KV cache entries written by VECTOR
// ============================================================================

struct VectorWords {
  uint64_t w[16] = {};
};

VectorWords vector_words(const VectorBody& body) {
  VectorWords words;
  words.w[0]  = 0x03 | (1ull << 32);
  words.w[3]  = static_cast<uint64_t>(body.op) | (static_cast<uint64_t>(body.in_fmt) << 8) |
               (static_cast<uint64_t>(body.out_fmt) << 12) | (static_cast<uint64_t>(body.y_layout) << 24) |
               (static_cast<uint64_t>(body.rows) << 32);
  words.w[4]  = body.cols | (static_cast<uint64_t>(body.head_dim) << 16) |
               (static_cast<uint64_t>(float_bits(body.scale)) << 32);
  words.w[5]  = static_cast<uint64_t>(float_bits(body.out_scale)) << 32;
  words.w[6]  = body.x_addr;
  words.w[8]  = body.y_addr;
  words.w[9]  = body.p_addr;
  words.w[12] = body.aux_addr;
  words.w[13] = body.x_stride;
  words.w[14] = body.y_stride;
  return words;
}

bool vector_ok(const VectorBody& body) {
  const VectorWords words = vector_words(body);
  return vector_legal(vector_decode(words.w), words.w, 1, 0, 0, 16);
}

VectorBody entry_body(VecOp op, uint32_t layout, uint64_t y_addr, uint32_t y_stride) {
  VectorBody body;
  body.op        = op;
  body.in_fmt    = VecFmt::kFp32;
  body.out_fmt   = VecFmt::kFp8;
  body.rows      = 1;
  body.cols      = kDim;
  body.x_addr    = 0x50000;
  body.y_addr    = y_addr;
  body.y_stride  = y_stride;
  body.y_layout  = layout;
  body.out_scale = op == VecOp::kRotary ? 0.5f : 0.0f;
  body.scale     = op == VecOp::kRequant ? 4.0f : 0.0f;
  if (op == VecOp::kRotary) {
    body.head_dim = kDim;
    body.p_addr   = 0x60000;
    body.aux_addr = 0x58000;
  }
  return body;
}

void check_entries() {
  std::mt19937                          rng(17);
  std::uniform_real_distribution<float> value(-60.0f, 60.0f);
  AttentionBody cache = base_body(16, 200);

  for (VecOp op : {VecOp::kRotary, VecOp::kRequant}) {
    const uint32_t token  = op == VecOp::kRotary ? 77 : 150;
    const uint32_t layout = op == VecOp::kRotary ? kVecLayoutColumn : kVecLayoutPieces;
    const uint64_t slot   = op == VecOp::kRotary ? kKAddr + kAttnPanelSize * (token / 32) + token % 32
                                                 : kVAddr + 32ull * token;
    const VectorBody entry = entry_body(op, layout, slot, layout == kVecLayoutPieces ? kVPanel : 0);
    VectorBody       rows  = entry_body(op, kVecLayoutRows, 0x70000, 0);
    check(vector_ok(entry), "entry layout " + std::to_string(layout) + " legal");
    check(vector_ok(rows), "row layout legal");

    SparseMemory memory(9);
    for (uint32_t i = 0; i < kDim; i++) {
      memory.write_u32(entry.x_addr + 4 * i, float_bits(value(rng)));
      memory.write_u32(entry.p_addr + 4 * i, float_bits(std::cos(0.01f * i)));
      memory.write_u32(entry.p_addr + 4 * (i + kDim), float_bits(std::sin(0.01f * i)));
    }
    memory.write_u32(entry.aux_addr, 0);
    const uint64_t panel_base = op == VecOp::kRotary ? kKAddr + kAttnPanelSize * (token / 32) : kVAddr;
    const uint64_t panel_span = op == VecOp::kRotary ? kAttnPanelSize : 3ull * kVPanel + 32 * 256;
    for (uint64_t address = panel_base; address < panel_base + panel_span; address++) {
      memory.write(address, 0xA5);
    }
    vector_execute(entry, memory);
    vector_execute(rows, memory);

    bool placed = true;
    for (uint32_t i = 0; i < kDim; i++) {
      const uint64_t cache_address = op == VecOp::kRotary ? attention_k_address(cache, token, i)
                                                          : attention_v_address(cache, token, i);
      placed = placed && cache_address == vector_entry_address(entry, i) &&
               memory.read(cache_address) == memory.read(rows.y_addr + i);
    }
    check(placed, "entry layout " + std::to_string(layout) + " places the row at the cache slot");

    uint64_t touched = 0;
    for (uint64_t address = panel_base; address < panel_base + panel_span; address++) {
      touched += memory.read(address) != 0xA5 ? 1 : 0;
    }
    uint64_t changed = 0;
    for (uint32_t i = 0; i < kDim; i++) {
      changed += memory.read(vector_entry_address(entry, i)) != 0xA5 ? 1 : 0;
    }
    check(touched == changed, "entry layout " + std::to_string(layout) + " writes no other byte");

    const uint64_t extra = vector_bound(entry, 150, 60) - vector_bound(rows, 150, 60);
    check(extra == (layout == kVecLayoutColumn ? 64u : 0u), "entry layout bound term");
  }

  VectorBody body = entry_body(VecOp::kRotary, kVecLayoutColumn, kKAddr + 32, 0);
  check(!vector_ok(body), "column entry outside row 0 of a panel illegal");
  body = entry_body(VecOp::kRequant, kVecLayoutPieces, kVAddr + 16, kVPanel);
  check(!vector_ok(body), "pieces entry not 32-byte aligned illegal");
  body = entry_body(VecOp::kRequant, kVecLayoutPieces, kVAddr, 4000);
  check(!vector_ok(body), "pieces stride not a multiple of 256 illegal");
  body = entry_body(VecOp::kRequant, 3, kVAddr, kVPanel);
  check(!vector_ok(body), "Y_LAYOUT 3 illegal");
  body = entry_body(VecOp::kRequant, kVecLayoutPieces, kVAddr, kVPanel);
  body.rows     = 2;
  body.x_stride = 512;
  check(!vector_ok(body), "entry with two rows illegal");
  body = entry_body(VecOp::kRequant, kVecLayoutPieces, kVAddr, kVPanel);
  body.out_fmt = VecFmt::kInt8;
  check(!vector_ok(body), "entry with INT8 output illegal");
  body = entry_body(VecOp::kDequant, kVecLayoutPieces, kVAddr, kVPanel);
  body.scale     = 1.0f;
  body.out_scale = 1.0f;
  check(!vector_ok(body), "entry from DEQUANT illegal");
}

}  // namespace

int main() {
  check_target_bound();
  check_legality();
  check_edges();
  check_layouts();
  check_entries();
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
