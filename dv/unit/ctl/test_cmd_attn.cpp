// ============================================================================
// test_cmd_attn.cpp : ATTENTION body legality against the model
// ============================================================================

#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgn_cmd_attn.h"
#include "gn_attention.h"
#include "gn_fp.h"
#include "verilated.h"

namespace {

// ============================================================================
// Settings
// ============================================================================

constexpr unsigned kSlotWords  = 16;
constexpr unsigned kNumPu      = 16;
constexpr unsigned kOpcode     = 8;
constexpr uint64_t kSpan       = 1ull << 32;
constexpr unsigned kBodies     = 200000;
constexpr unsigned kMaxReports = 10;
constexpr uint64_t kSeed       = 0xA77E;

struct Body {
  uint64_t w[kSlotWords] = {};
};

uint64_t put(uint64_t word, unsigned low, unsigned width, uint64_t value) {
  const uint64_t mask = (width == 64 ? ~0ull : ((1ull << width) - 1)) << low;
  return (word & ~mask) | ((value << low) & mask);
}

uint64_t get(uint64_t word, unsigned low, unsigned width) {
  return (word >> low) & (width == 64 ? ~0ull : ((1ull << width) - 1));
}

// ============================================================================
// Bodies: a legal one, then at most one rule pushed to its edge
// ============================================================================

class Generator {
 public:
  explicit Generator(uint64_t seed) : rng_(seed) {}

  uint64_t below(uint64_t n) { return std::uniform_int_distribution<uint64_t>(0, n - 1)(rng_); }
  bool     coin(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }

  Body legal() {
    Body           b;
    const unsigned heads = coin(0.5) ? 1 + below(8) : 9 + below(72);
    const unsigned ctx   = coin(0.2) ? 1 + below(64) : 1 + below(32768);
    const unsigned fmt   = static_cast<unsigned>(below(4));
    const bool     len   = coin(0.5);
    const unsigned osize = fmt == 0 ? 4 : (fmt == 1 ? 2 : 1);
    b.w[0] = put(0, 0, 8, kOpcode);
    b.w[0] = put(b.w[0], 32, 16, 1 + below(0xFFFF));
    b.w[3] = put(0, 0, 8, heads);
    b.w[3] = put(b.w[3], 8, 1, len);
    b.w[3] = put(b.w[3], 12, 2, fmt);
    b.w[3] = put(b.w[3], 16, 16, 128);
    b.w[3] = put(b.w[3], 32, 32, ctx);
    b.w[4] = put(0, 0, 32, gn::float_bits(0.0883883f * static_cast<float>(1 + below(100))));
    b.w[4] = put(b.w[4], 32, 32, gn::float_bits(coin(0.5) ? -0.5f : 3.0f));
    b.w[5] = put(0, 0, 32, fmt >= 2 ? gn::float_bits(coin(0.5) ? 8.0f : -0.25f) : 0);
    b.w[5] = put(b.w[5], 32, 32, 128 + 64 * below(8));
    const uint64_t v_piece = 32ull * ((ctx + 7) / 8 * 8);
    const uint32_t panel   = heads > 8 ? static_cast<uint32_t>((v_piece + 255) / 256 * 256 + 256 * below(4)) : 0;
    b.w[11] = put(0, 0, 32, 128 * osize + 64 * below(8));
    b.w[11] = put(b.w[11], 32, 32, panel);
    b.w[6]  = 64 * below(1 << 20);
    b.w[7]  = (heads > 8 ? 4096 : 256) * below(1 << 12);
    b.w[8]  = 256 * below(1 << 16);
    b.w[9]  = 64 * below(1 << 20);
    b.w[10] = len ? 64 * below(1 << 20) : 0;
    return b;
  }

  // one field at or past the edge of its rule
  void mutate(Body& b) {
    const unsigned heads = static_cast<unsigned>(get(b.w[3], 0, 8));
    const unsigned ctx   = static_cast<unsigned>(get(b.w[3], 32, 32));
    const unsigned fmt   = static_cast<unsigned>(get(b.w[3], 12, 2));
    const unsigned osize = fmt == 0 ? 4 : (fmt == 1 ? 2 : 1);
    const bool     mqa   = heads > 8;
    const int64_t  slack = static_cast<int64_t>(below(3)) - 1;
    switch (below(30)) {
      case 0: b.w[0] = put(b.w[0], 32, 16, 0); break;
      case 1: b.w[0] = put(b.w[0], 48, 2, 1 + below(3)); break;
      case 2: b.w[0] = put(b.w[0], 50, 3, 1 + below(7)); break;
      case 3: b.w[3] = put(b.w[3], 0, 8, coin(0.5) ? 0 : 80 + below(3)); break;
      case 4: b.w[3] = put(b.w[3], 0, 8, 8 + below(2)); break;
      case 5: b.w[3] = put(b.w[3], 9 + below(3), 1, 1); break;
      case 6: b.w[3] = put(b.w[3], 14 + below(2), 1, 1); break;
      case 7: b.w[3] = put(b.w[3], 16, 16, coin(0.5) ? 127 : 129 + below(1000)); break;
      case 8: b.w[3] = put(b.w[3], 32, 32, coin(0.3) ? 0 : 32767 + below(3)); break;
      case 9: b.w[3] = put(b.w[3], 32, 32, coin(0.5) ? 65536 + below(10) : 0x80000000u + below(10)); break;
      case 10: {
        static const uint32_t kBad[] = {0x00000000u, 0x80000000u, 0x7F800000u, 0xFF800000u, 0x7FC00000u,
                                        0xBF800000u, 0x00000001u, 0x7F7FFFFFu};
        b.w[4] = put(b.w[4], 0, 32, kBad[below(8)]);
        break;
      }
      case 11: {
        static const uint32_t kBad[] = {0x00000000u, 0x80000000u, 0x7F800000u, 0xFF800000u, 0x7FC00000u,
                                        0x80000001u};
        b.w[4] = put(b.w[4], 32, 32, kBad[below(6)]);
        break;
      }
      case 12: b.w[5] = put(b.w[5], 0, 32, coin(0.5) ? 0 : 0x7F800000u); break;
      case 13: b.w[5] = put(b.w[5], 0, 32, coin(0.5) ? 0x3F800000u : 0x80000000u); break;
      case 14: b.w[3] = put(b.w[3], 8, 1, 0); break;
      case 15: b.w[6 + below(5)] |= (1ull << (32 + below(32))); break;
      case 16: b.w[6 + below(5)] += 32; break;
      case 17: b.w[7 + below(2)] += 64 * (1 + below(3)); break;
      case 18: b.w[5] = put(b.w[5], 32, 32, coin(0.5) ? 64 : 96); break;
      case 19: b.w[11] = put(b.w[11], 0, 32, 128 * osize - 64); break;
      case 20: b.w[11] = put(b.w[11], 32, 32, mqa ? get(b.w[11], 32, 32) + 128 : 256 * (1 + below(4))); break;
      case 21: {
        const uint64_t need = 32ull * ((ctx + 7) / 8 * 8);
        b.w[11]             = put(b.w[11], 32, 32, (need + 255) / 256 * 256 - (coin(0.5) ? 256 : 0));
        break;
      }
      case 22: b.w[7] = (b.w[7] & ~0xFFFull) | (256 * (1 + below(15))); break;
      case 23: {
        const uint64_t span = (heads - 1) * get(b.w[5], 32, 32) + 128;
        b.w[6]              = kSpan - (span + 63) / 64 * 64 + 64 * slack;
        break;
      }
      case 24: {
        const uint64_t span = (heads - 1) * get(b.w[11], 0, 32) + 128 * osize;
        b.w[9]              = kSpan - (span + 63) / 64 * 64 + 64 * slack;
        break;
      }
      case 25: {
        const uint64_t span = mqa ? 4096ull * ((ctx + 31) / 32) : 128ull * ((ctx + 1) / 2 * 2);
        b.w[7]              = kSpan - span + (mqa ? 4096 : 256) * slack;
        break;
      }
      case 26: {
        const uint64_t span = mqa ? 3ull * get(b.w[11], 32, 32) + 32ull * ((ctx + 7) / 8 * 8)
                                  : 128ull * ((ctx + 1) / 2 * 2);
        b.w[8]              = kSpan - (span + 255) / 256 * 256 + 256 * slack;
        break;
      }
      case 27:
        b.w[3]  = put(b.w[3], 8, 1, 1);
        b.w[10] = kSpan - 64 * (1 + below(2));
        break;
      case 28: b.w[12 + below(4)] = 1ull << below(64); break;
      default: b.w[3] = put(b.w[3], 0, 8, coin(0.5) ? 1 : 80); break;
    }
  }

 private:
  std::mt19937_64 rng_;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  auto dut = std::make_unique<Vgn_cmd_attn>();

  auto tick = [&]() {
    dut->clk_i = 0;
    dut->eval();
    dut->clk_i = 1;
    dut->eval();
  };

  Generator generator(kSeed);
  unsigned  errors     = 0;
  unsigned  legal      = 0;
  unsigned  mqa_legal  = 0;
  unsigned  at_limit   = 0;
  for (unsigned index = 0; index < kBodies; index++) {
    Body body = generator.legal();
    if (generator.coin(0.7)) generator.mutate(body);
    for (unsigned word = 0; word < kSlotWords; word++) {
      dut->slot_i[2 * word]     = static_cast<uint32_t>(body.w[word]);
      dut->slot_i[2 * word + 1] = static_cast<uint32_t>(body.w[word] >> 32);
    }
    dut->products_i = 1;
    dut->sums_i     = 0;
    tick();
    dut->products_i = 0;
    dut->sums_i     = 1;
    tick();
    dut->sums_i = 0;
    tick();

    const gn::AttentionBody decoded = gn::attention_decode(body.w);
    const uint16_t          mask    = static_cast<uint16_t>(get(body.w[0], 32, 16));
    const uint32_t          flow    = static_cast<uint32_t>(get(body.w[0], 48, 2));
    const uint32_t          policy  = static_cast<uint32_t>(get(body.w[0], 50, 3));
    const bool expect = gn::attention_legal(decoded, body.w, mask, flow, policy, kNumPu);
    const bool got    = !dut->bad_o;
    if (expect) {
      legal++;
      if (decoded.heads > 8) mqa_legal++;
      const uint64_t q_end = decoded.q_addr + (decoded.heads - 1ull) * decoded.q_stride + 128;
      if (q_end == kSpan) at_limit++;
    }
    if (got != expect || (expect && (dut->mqa_o != 0) != (decoded.heads > 8))) {
      if (errors < kMaxReports) {
        std::printf("body %u: model %s, design %s, mqa %u\n", index, expect ? "legal" : "illegal",
                    got ? "legal" : "illegal", dut->mqa_o);
        for (unsigned word = 0; word < kSlotWords; word++) {
          std::printf("  w%-2u 0x%016" PRIx64 "\n", word, body.w[word]);
        }
      }
      errors++;
    }
  }
  std::printf("test-cmd-attn: %u bodies, %u legal (%u MQA, %u with Q ending at 2^32), %u mismatches\n", kBodies,
              legal, mqa_legal, at_limit, errors);
  std::printf("%u passed, %u failed\n", kBodies - errors, errors);
  return errors ? 1 : 0;
}
