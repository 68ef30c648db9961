// ============================================================================
// test_vec_sfu.cpp : special-function unit testbench
// ============================================================================

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgn_vec_sfu_tb.h"
#include "gn_vec_tables.h"
#include "gn_vector.h"
#include "verilated.h"

namespace {

// ============================================================================
// Settings
// ============================================================================

constexpr uint64_t kSeed         = 0x5F0E'C1A5ull;
constexpr unsigned kRandomInputs = 600000;
constexpr unsigned kMaxReports   = 20;
constexpr unsigned kResetEvery   = 90000;

// The last pass of GELU and SILU runs its dependent chain through the lane
// units and both special functions. Lt of the specification's cycle model
// (section 12.2) bounds it at 128 cycles.
constexpr unsigned kLastPassLt = 128;

// latencies of the units in the Microarchitecture, section 7.5
constexpr unsigned kSfuLatency = 12;
constexpr unsigned kRsqrtLatency = 8;

// every function has 128 table segments, and ln 2 / 128 is one EXP segment
constexpr unsigned kSegments = 128;
constexpr float kExpSegment = 0.005415212348124572f;
constexpr int kExpSegmentsInRange = 23637;

// EXPW is checked on the wide output only and stays out of the coverage counts
enum class Unit { kExp, kRecip, kRsqrt, kAdd, kExpw };

const char* unit_name(Unit unit) {
  switch (unit) {
    case Unit::kExp:
      return "sfu.exp";
    case Unit::kRecip:
      return "sfu.recip";
    case Unit::kRsqrt:
      return "rsqrt";
    case Unit::kExpw:
      return "sfu.expw";
    default:
      return "fadd";
  }
}

uint32_t float_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  return bits;
}

float bits_float(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, sizeof value);
  return value;
}

// T of section 9.2.4, |x| log2(e) in units of 2^-23, for |x| up to 128
int64_t exp_total(float x) {
  const uint32_t bits = float_bits(x);
  const uint32_t field = (bits >> 23) & 0xFFu;
  const uint64_t sig = (bits & 0x7FFFFFu) | (field != 0 ? 0x800000u : 0u);
  const uint32_t shift = 158 - std::max(field, 1u);
  const auto magnitude =
      shift < 64 ? static_cast<int64_t>((sig * gn::vec_tables::kExpLog2e) >> shift) : 0;
  return (bits >> 31) != 0 ? -magnitude : magnitude;
}

// gn_wide_t: sign, NaN, infinity and zero flags, a signed 10-bit exponent and
// 23 fraction bits
double wide_value(uint64_t wide) {
  const bool sign = (wide >> 36) & 1u;
  if ((wide >> 35) & 1u) return NAN;
  if ((wide >> 34) & 1u) return sign ? -INFINITY : INFINITY;
  if ((wide >> 33) & 1u) return sign ? -0.0 : 0.0;
  int exponent = static_cast<int>((wide >> 23) & 0x3FFu);
  if (exponent >= 512) exponent -= 1024;
  const double magnitude = std::ldexp(static_cast<double>((wide & 0x7FFFFFu) | 0x800000u),
                                      exponent - 23);
  return sign ? -magnitude : magnitude;
}

bool same_double(double a, double b) {
  if (std::isnan(a) || std::isnan(b)) return std::isnan(a) && std::isnan(b);
  return a == b && std::signbit(a) == std::signbit(b);
}

// a x b rounded to 24 significant bits, ties to even, never denormalized
double round_wide(double value) {
  if (value == 0.0 || !std::isfinite(value)) return value;
  int exponent = 0;
  const double fraction = std::frexp(value, &exponent);
  return std::ldexp(std::nearbyint(std::ldexp(fraction, 24)), exponent - 24);
}

uint32_t canonical(float value) { return std::isnan(value) ? 0x7FC00000u : float_bits(value); }

// Every NaN result of the specification is 0x7FC00000
uint32_t expected(Unit unit, uint32_t a, uint32_t b) {
  switch (unit) {
    case Unit::kExp:
      return float_bits(gn::vec_exp(bits_float(a) - bits_float(b)));
    case Unit::kRecip:
      return float_bits(gn::vec_recip(bits_float(a)));
    case Unit::kRsqrt:
      return float_bits(gn::vec_rsqrt(bits_float(a)));
    default: {
      const float sum = bits_float(a) + bits_float(b);
      return std::isnan(sum) ? 0x7FC00000u : float_bits(sum);
    }
  }
}

// ============================================================================
// Stimulus
// ============================================================================

struct Input {
  Unit unit;
  uint32_t a;
  uint32_t b;
};

class Stimulus {
 public:
  explicit Stimulus(uint64_t seed) : rng_(seed) {}

  uint32_t bits32() { return static_cast<uint32_t>(rng_()); }
  unsigned below(unsigned n) { return static_cast<unsigned>(rng_() % n); }
  bool chance(unsigned percent) { return below(100) < percent; }

  // any FP32 value with its biased exponent in [lo, hi]
  uint32_t fp32(unsigned lo, unsigned hi) {
    const uint32_t exponent = lo + below(hi - lo + 1);
    return (bits32() & 0x807FFFFFu) | (exponent << 23);
  }

  float uniform(float lo, float hi) {
    std::uniform_real_distribution<float> dist(lo, hi);
    return dist(rng_);
  }

  // EXP arguments: the whole range, the working range around the result
  // edges, and large pairs whose difference cancels as in softmax
  Input exp_input() {
    Input in{Unit::kExp, 0, 0};
    switch (below(8)) {
      case 0:
        in.a = bits32();
        in.b = bits32();
        break;
      case 1:
        in.a = float_bits(uniform(-130.0f, 130.0f));
        in.b = chance(50) ? 0u : fp32(0, 110);
        break;
      case 2: {
        // overflow, subnormal and underflow edges of the result
        const float edges[] = {88.72283f, -87.33655f, -103.27893f, -103.972f, 128.0f, -128.0f};
        in.a = float_bits(edges[below(6)]) + below(4001) - 2000;
        in.b = chance(70) ? 0u : fp32(0, 100);
        break;
      }
      case 3: {
        // softmax pair: a = fma(x, SCALE, -m), b = r, both around large m
        const uint32_t m = fp32(120, 254) & 0x7FFFFFFFu;
        const float x = bits_float(m) * uniform(0.9f, 1.0f);
        in.a = float_bits(x - bits_float(m));
        in.b = float_bits(bits_float(m) * 1e-8f * uniform(-1.0f, 1.0f));
        break;
      }
      case 4: {
        // x near a segment edge, at every table index and power of two
        const int k = static_cast<int>(below(2 * kExpSegmentsInRange)) - kExpSegmentsInRange;
        in.a = float_bits(static_cast<float>(k) * kExpSegment) + below(9) - 4;
        in.b = chance(80) ? 0u : 0x80000000u;
        break;
      }
      case 5:
        in.a = fp32(0, 140);
        in.b = fp32(0, 140);
        break;
      default:
        in.a = float_bits(uniform(-20.0f, 5.0f));
        in.b = float_bits(uniform(-2.0f, 2.0f));
        break;
    }
    return in;
  }

  // RECIP arguments: every binade, the table segment boundaries and the
  // exponents whose results are subnormal or overflow
  Input recip_input() {
    Input in{Unit::kRecip, 0, bits32()};
    switch (below(5)) {
      case 0:
        in.a = bits32();
        break;
      case 1:
        in.a = (bits32() & 0x80000000u) | (below(256) << 23) |
               (((below(kSegments) << 16) + below(5) - 2) & 0x007FFFFFu);
        break;
      case 2:
        in.a = (bits32() & 0x807FFFFFu) | ((chance(50) ? 250 + below(5) : below(4)) << 23);
        break;
      case 3:
        in.a = bits32() & 0x807FFFFFu;
        break;
      default:
        in.a = fp32(100, 154);
        break;
    }
    return in;
  }

  // RSQRT arguments: both binade parities, the segment boundaries of both
  // halves of the table, subnormals and negative values
  Input rsqrt_input() {
    Input in{Unit::kRsqrt, 0, 0};
    switch (below(5)) {
      case 0:
        in.a = bits32();
        break;
      case 1:
        in.a = (below(256) << 23) | (((below(kSegments / 2) << 17) + below(5) - 2) & 0x007FFFFFu);
        break;
      case 2:
        in.a = bits32() & 0x007FFFFFu;
        break;
      case 3:
        in.a = fp32(0, 254) & 0x7FFFFFFFu;
        break;
      default:
        in.a = fp32(110, 145) & 0x7FFFFFFFu;
        break;
    }
    return in;
  }

  // adder operands: any pair, near cancellation, far apart, subnormal and
  // at the overflow edge
  Input add_input() {
    Input in{Unit::kAdd, bits32(), 0};
    switch (below(6)) {
      case 0:
        in.b = bits32();
        break;
      case 1:
        in.b = (in.a ^ 0x80000000u) + below(64) - 32;
        break;
      case 2: {
        const unsigned exponent = below(255);
        in.a = fp32(exponent, exponent);
        in.b = fp32(exponent > 30 ? exponent - 30 : 0, std::min(exponent + 30, 254u));
        break;
      }
      case 3:
        in.a &= 0x807FFFFFu;
        in.b = bits32() & (chance(50) ? 0x807FFFFFu : 0x80FFFFFFu);
        break;
      case 4:
        in.a = fp32(250, 254);
        in.b = fp32(240, 254);
        break;
      default:
        in.a = fp32(0, 254);
        in.b = fp32(0, 254);
        break;
    }
    return in;
  }

 private:
  std::mt19937_64 rng_;
};

std::vector<uint32_t> special_values() {
  std::vector<uint32_t> values = {
      0x00000000u, 0x80000000u, 0x00000001u, 0x80000001u, 0x007FFFFFu, 0x807FFFFFu,
      0x00400000u, 0x00000002u, 0x00800000u, 0x80800000u, 0x7F7FFFFFu, 0xFF7FFFFFu,
      0x7F800000u, 0xFF800000u, 0x7FC00000u, 0xFFC00000u, 0x7F800001u, 0xFFBFFFFFu,
      0x3F800000u, 0xBF800000u, 0x3F800001u, 0x3F7FFFFFu, 0x40000000u, 0x407FFFFFu,
      0x43000000u, 0xC3000000u, 0x43000001u, 0xC3000001u, 0x42FFFFFFu, 0xC2FFFFFFu,
      0x42B17217u, 0x42B17218u, 0xC2AEAC4Fu, 0xC2AEAC50u, 0xC2CFF1B4u, 0xC2CFF1B5u,
      0xC2CE8ED0u, 0x7E800000u, 0x7E7FFFFFu, 0x7F000000u, 0x00000003u, 0x3F000000u,
      // subnormal results whose two roundings differ from one
      0xC2AEAC54u, 0xC2AEAC5Au, 0x7E800563u,
  };
  return values;
}

// ============================================================================
// Harness
// ============================================================================

struct Pending {
  Input input;
  uint32_t want;
  uint64_t due;
};

// One pipelined port with its fixed latency and the results it owes
struct Port {
  const char* name;
  unsigned stages = 0;
  std::deque<Pending> queue;
  bool capture = false;
  std::vector<uint32_t> captured;
};

class Harness {
 public:
  explicit Harness(VerilatedContext* context) : top_(new Vgn_vec_sfu_tb(context)) {
    top_->clk_i = 0;
    top_->rst_ni = 0;
    top_->sfu_valid_i = 0;
    top_->rsqrt_valid_i = 0;
    top_->add_valid_i = 0;
    top_->eval();
    for (unsigned cycle = 0; cycle < 3; ++cycle) tick();
    top_->rst_ni = 1;
    top_->eval();
    sfu_.stages = top_->sfu_stages_o;
    rsqrt_.stages = top_->rsqrt_stages_o;
    add_.stages = top_->add_stages_o;
  }

  ~Harness() { top_->final(); }

  unsigned stages(Unit unit) const {
    return unit == Unit::kRsqrt ? rsqrt_.stages : unit == Unit::kAdd ? add_.stages : sfu_.stages;
  }
  unsigned fmul_stages() const { return top_->fmul_stages_o; }
  unsigned fma_stages() const { return top_->fma_stages_o; }
  unsigned cvt_stages() const { return top_->cvt_stages_o; }
  unsigned passed() const { return passed_; }
  unsigned failed() const { return failed_; }
  uint64_t cycles() const { return cycle_; }
  size_t dropped() const { return dropped_; }

  // One cycle with at most one input on each port. An idle port sees random
  // operands with its valid low.
  void step(const Input* sfu, const Input* rsqrt, const Input* add = nullptr) {
    top_->sfu_valid_i = sfu != nullptr;
    top_->sfu_op_i = sfu == nullptr                 ? rng_() & 1
                     : sfu->unit == Unit::kRecip ? 1
                     : sfu->unit == Unit::kExpw  ? 2
                                                 : 0;
    top_->sfu_a_i = sfu != nullptr ? sfu->a : static_cast<uint32_t>(rng_());
    top_->sfu_b_i = sfu != nullptr ? sfu->b : static_cast<uint32_t>(rng_());
    top_->rsqrt_valid_i = rsqrt != nullptr;
    top_->rsqrt_a_i = rsqrt != nullptr ? rsqrt->a : static_cast<uint32_t>(rng_());
    top_->add_valid_i = add != nullptr;
    top_->add_a_i = add != nullptr ? add->a : static_cast<uint32_t>(rng_());
    top_->add_b_i = add != nullptr ? add->b : static_cast<uint32_t>(rng_());
    issue(sfu_, sfu);
    issue(rsqrt_, rsqrt);
    issue(add_, add);
    tick();
    ++cycle_;
    check(sfu_, top_->sfu_valid_o, top_->sfu_y_o);
    check(rsqrt_, top_->rsqrt_valid_o, top_->rsqrt_y_o);
    check(add_, top_->add_valid_o, top_->add_sum_o);
  }

  void idle(unsigned cycles) {
    for (unsigned cycle = 0; cycle < cycles; ++cycle) step(nullptr, nullptr);
  }

  // Reset in mid-stream. Everything in flight is lost and nothing may come
  // out afterwards, which the following cycles check.
  void reset(unsigned cycles) {
    top_->sfu_valid_i = 0;
    top_->rsqrt_valid_i = 0;
    top_->add_valid_i = 0;
    top_->rst_ni = 0;
    top_->eval();
    for (unsigned cycle = 0; cycle <= cycles; ++cycle) {
      if (top_->sfu_valid_o || top_->rsqrt_valid_o || top_->add_valid_o) {
        fail("reset", 0, 0, "output valid in reset");
      }
      if (cycle < cycles) tick();
    }
    for (Port* port : {&sfu_, &rsqrt_, &add_}) {
      dropped_ += port->queue.size();
      port->queue.clear();
    }
    top_->rst_ni = 1;
    top_->eval();
  }

  void drain() { idle(std::max({sfu_.stages, rsqrt_.stages, add_.stages}) + 2); }

  bool empty() const { return sfu_.queue.empty() && rsqrt_.queue.empty() && add_.queue.empty(); }

  // Runs a batch through the SFU or the adder at full rate and returns the
  // design's results in order
  std::vector<uint32_t> batch(const std::vector<Input>& inputs) {
    Port& port = inputs.empty() || inputs[0].unit != Unit::kAdd ? sfu_ : add_;
    port.capture = true;
    port.captured.clear();
    wide_.clear();
    for (const Input& in : inputs) {
      if (in.unit == Unit::kAdd) {
        step(nullptr, nullptr, &in);
      } else {
        step(&in, nullptr);
      }
    }
    drain();
    port.capture = false;
    return port.captured;
  }

  // wide outputs of the last SFU batch, in order
  const std::vector<uint64_t>& wide() const { return wide_; }

 private:
  void tick() {
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
  }

  void issue(Port& port, const Input* in) {
    if (in == nullptr) return;
    const uint32_t want = in->unit == Unit::kExpw ? 0 : expected(in->unit, in->a, in->b);
    port.queue.push_back({*in, want, cycle_ + port.stages});
  }

  void check(Port& port, bool valid, uint32_t y) {
    if (!port.queue.empty() && port.queue.front().due < cycle_) {
      std::printf("[%s] cycle watchdog expired: no result %u cycles after issue\n", port.name,
                  port.stages);
      ++failed_;
      port.queue.pop_front();
    }
    if (!valid) return;
    if (port.queue.empty()) {
      fail(port.name, 0, 0, "result without an input");
      return;
    }
    const Pending head = port.queue.front();
    port.queue.pop_front();
    if (port.capture) port.captured.push_back(y);
    if (port.capture && &port == &sfu_) wide_.push_back(top_->sfu_wide_o);
    if (head.due != cycle_) {
      fail(unit_name(head.input.unit), head.input.a, head.input.b, "result at the wrong cycle");
      return;
    }
    if (head.input.unit == Unit::kExpw) {
      // the NaN, infinity and zero flags of a wide value are exclusive
      const unsigned flags = static_cast<unsigned>((top_->sfu_wide_o >> 33) & 0x7u);
      if ((flags & (flags - 1u)) != 0) {
        fail(unit_name(head.input.unit), head.input.a, head.input.b, "more than one class flag");
        return;
      }
      const double got = wide_value(top_->sfu_wide_o);
      const double want = gn::vec_exp_wide(bits_float(head.input.a) - bits_float(head.input.b));
      if (!same_double(got, want)) {
        char text[96];
        std::snprintf(text, sizeof text, "got %.17g, expected %.17g", got, want);
        fail(unit_name(head.input.unit), head.input.a, head.input.b, text);
        return;
      }
      ++passed_;
      return;
    }
    if (y != head.want) {
      char text[96];
      std::snprintf(text, sizeof text, "got %08" PRIX32 ", expected %08" PRIX32, y, head.want);
      fail(unit_name(head.input.unit), head.input.a, head.input.b, text);
      return;
    }
    ++passed_;
  }

  void fail(const char* name, uint32_t a, uint32_t b, const char* what) {
    ++failed_;
    if (failed_ <= kMaxReports) {
      std::printf("FAIL: %s a=%08" PRIX32 " b=%08" PRIX32 " at cycle %" PRIu64 ": %s\n", name, a, b,
                  cycle_, what);
    }
  }

  std::unique_ptr<Vgn_vec_sfu_tb> top_;
  std::mt19937_64 rng_{7};
  Port sfu_{"sfu"};
  Port rsqrt_{"rsqrt"};
  Port add_{"fadd"};
  std::vector<uint64_t> wide_;
  unsigned passed_ = 0;
  unsigned failed_ = 0;
  uint64_t cycle_ = 0;
  size_t dropped_ = 0;
};

// ============================================================================
// Coverage
// ============================================================================

// Result classes and table indices reached, counted from the model
struct Coverage {
  unsigned subnormal[4] = {};
  unsigned infinite[4] = {};
  unsigned zero[4] = {};
  unsigned nan[4] = {};
  unsigned index[3][kSegments] = {};
  unsigned exp_edges = 0;

  void count(const Input& in) {
    const unsigned u = static_cast<unsigned>(in.unit);
    const float y = bits_float(expected(in.unit, in.a, in.b));
    if (std::fpclassify(y) == FP_SUBNORMAL) ++subnormal[u];
    if (std::isinf(y)) ++infinite[u];
    if (y == 0.0f) ++zero[u];
    if (std::isnan(y)) ++nan[u];
    if (in.unit == Unit::kAdd) return;
    const float x = in.unit == Unit::kExp ? bits_float(in.a) - bits_float(in.b) : bits_float(in.a);
    if (!std::isfinite(x) || x == 0.0f) return;
    if (in.unit == Unit::kExp) {
      if (std::fabs(x) <= 128.0f) ++index[u][(exp_total(x) >> 16) & (kSegments - 1)];
    } else if (in.unit == Unit::kRecip) {
      int binade;
      const float m = 2.0f * std::frexp(std::fabs(x), &binade);
      ++index[u][static_cast<int>((m - 1.0f) * kSegments)];
    } else if (x > 0.0f) {
      int binade;
      const float m = 2.0f * std::frexp(x, &binade);
      const unsigned odd = ((binade - 1) & 1) != 0 ? kSegments / 2 : 0;
      ++index[u][odd + static_cast<unsigned>((m - 1.0f) * (kSegments / 2))];
    }
  }

  // every class and index must be reached, else the test is not complete
  unsigned missing() const {
    unsigned gaps = 0;
    std::printf("reached sfu.exp: %u arguments with T on a segment edge\n", exp_edges);
    if (exp_edges == 0) {
      std::printf("FAIL: coverage.sfu.exp no argument on a segment edge\n");
      ++gaps;
    }
    for (unsigned u = 0; u < 4; ++u) {
      const Unit unit = static_cast<Unit>(u);
      std::printf("reached %s: %u subnormal, %u infinite, %u zero, %u NaN\n", unit_name(unit),
                  subnormal[u], infinite[u], zero[u], nan[u]);
      const bool needs_subnormal = unit != Unit::kRsqrt;
      if ((needs_subnormal && subnormal[u] == 0) || infinite[u] == 0 || zero[u] == 0 ||
          nan[u] == 0) {
        std::printf("FAIL: coverage.%s a result class was never reached\n", unit_name(unit));
        ++gaps;
      }
      for (unsigned j = 0; j < kSegments && unit != Unit::kAdd; ++j) {
        if (index[u][j] == 0) {
          std::printf("FAIL: coverage.%s table index %u never used\n", unit_name(unit), j);
          ++gaps;
        }
      }
    }
    return gaps;
  }
};

// ============================================================================
// Test phases
// ============================================================================

void directed(Harness& harness, Coverage& coverage) {
  const std::vector<uint32_t> values = special_values();
  std::vector<Input> inputs;
  for (uint32_t a : values) {
    inputs.push_back({Unit::kRecip, a, 0});
    inputs.push_back({Unit::kRsqrt, a, 0});
    for (uint32_t b : values) {
      inputs.push_back({Unit::kExp, a, b});
      inputs.push_back({Unit::kAdd, a, b});
    }
  }

  // every table segment start and its neighbours in three binades
  for (uint32_t j = 0; j < kSegments; ++j) {
    for (uint32_t exponent : {1u, 127u, 254u}) {
      for (int delta : {-1, 0, 1}) {
        const uint32_t recip = (exponent << 23) + (j << 16) + delta;
        inputs.push_back({Unit::kRecip, recip, 0});
        inputs.push_back({Unit::kRecip, recip | 0x80000000u, 0});
      }
    }
    for (uint32_t exponent : {1u, 2u, 126u, 127u, 253u, 254u}) {
      for (int delta : {-1, 0, 1}) {
        inputs.push_back({Unit::kRsqrt, (exponent << 23) + ((j % (kSegments / 2)) << 17) + delta, 0});
      }
    }
  }

  // EXP at every j, at n from the subnormal range to overflow
  for (int k = -kExpSegmentsInRange; k <= kExpSegmentsInRange; k += 13) {
    const float x = static_cast<float>(k) * kExpSegment;
    inputs.push_back({Unit::kExp, float_bits(x), 0});
  }

  // the arguments nearest each segment edge, where T mod 2^16 is 0 or all
  // ones and a wrong floor moves j
  unsigned edges = 0;
  for (int k = -kExpSegmentsInRange; k <= kExpSegmentsInRange; k += 7) {
    const uint32_t start = float_bits(static_cast<float>(k) * kExpSegment);
    for (uint32_t x = start - 4; x != start + 5; ++x) {
      const int64_t low = exp_total(bits_float(x)) & 0xFFFF;
      if (k != 0 && (low == 0 || low == 0xFFFF)) {
        inputs.push_back({Unit::kExp, x, 0});
        ++edges;
      }
    }
  }
  coverage.exp_edges = edges;

  for (const Input& in : inputs) {
    coverage.count(in);
    if (in.unit == Unit::kRsqrt) {
      harness.step(nullptr, &in);
    } else if (in.unit == Unit::kAdd) {
      harness.step(nullptr, nullptr, &in);
    } else {
      harness.step(&in, nullptr);
    }
  }
  harness.drain();
  std::printf("directed: %zu inputs\n", inputs.size());
}

// Random inputs with valid gaps at the given rates, and resets in mid-stream
void random_phase(Harness& harness, Stimulus& stim, Coverage& coverage, unsigned count,
                  unsigned sfu_rate, unsigned rsqrt_rate, bool resets) {
  unsigned issued = 0;
  unsigned since_reset = 0;
  const unsigned reset_at = kResetEvery / 2 + stim.below(kResetEvery);
  while (issued < count) {
    Input sfu_in{};
    Input rsqrt_in{};
    const bool sfu_go = stim.chance(sfu_rate);
    const bool rsqrt_go = stim.chance(rsqrt_rate);
    if (sfu_go) {
      sfu_in = stim.chance(50) ? stim.exp_input() : stim.recip_input();
      coverage.count(sfu_in);
      ++issued;
    }
    if (rsqrt_go) {
      rsqrt_in = stim.rsqrt_input();
      coverage.count(rsqrt_in);
      ++issued;
    }
    const bool add_go = stim.chance(sfu_rate);
    const Input add_in = stim.add_input();
    if (add_go) coverage.count(add_in);
    harness.step(sfu_go ? &sfu_in : nullptr, rsqrt_go ? &rsqrt_in : nullptr,
                 add_go ? &add_in : nullptr);
    if (resets && ++since_reset == reset_at) {
      harness.reset(1 + stim.below(3));
      since_reset = 0;
    }
  }
  harness.drain();
}

// EXPW on its wide output against the model: the special values, both clamp
// edges and arguments down to -300, where EXP would be 0 or subnormal. The
// range below 2^-126, the results below 2^-370 that only arguments under -256
// give and the lower clamp must all be reached.
unsigned expw_range(Harness& harness, Stimulus& stim) {
  std::vector<Input> inputs;
  for (uint32_t bits : special_values()) inputs.push_back({Unit::kExpw, bits, 0});
  for (uint32_t bits : {0xC3900000u, 0xC38FFFFFu, 0xC3900001u, 0xC3800000u, 0xC37FFFFFu,
                        0xC3800001u, 0xC3000000u, 0xC3000001u, 0xC2FFFFFFu, 0x43000000u,
                        0x43000001u, 0xC2AEAC50u}) {
    inputs.push_back({Unit::kExpw, bits, 0});
  }
  for (unsigned index = 0; index < 20000; ++index) {
    inputs.push_back({Unit::kExpw, float_bits(stim.uniform(-300.0f, 130.0f)), 0});
    inputs.push_back({Unit::kExpw, float_bits(stim.uniform(-130.0f, 0.0f)),
                      float_bits(stim.uniform(-130.0f, 130.0f))});
  }
  const unsigned failed_before = harness.failed();
  harness.batch(inputs);
  unsigned below = 0;
  unsigned beyond = 0;
  unsigned clamped = 0;
  for (uint64_t wide : harness.wide()) {
    const double value = wide_value(wide);
    if (value == 0.0) ++clamped;
    if (value > 0.0 && value < std::ldexp(1.0, -126)) ++below;
    if (value > 0.0 && value < std::ldexp(1.0, -370)) ++beyond;
  }
  std::printf("expw: %zu arguments, %u below 2^-126, %u below 2^-370, %u at the lower clamp, "
              "%u mismatches\n",
              inputs.size(), below, beyond, clamped, harness.failed() - failed_before);
  if (below == 0 || beyond == 0 || clamped == 0 || harness.wide().size() != inputs.size()) {
    std::printf("FAIL: expw range not reached or results lost\n");
    return 1;
  }
  return 0;
}

// SIGMOIDW, SILU and GELU composed as the core will compose them: EXPW with
// its FP32 and wide outputs, the adder and RECIP from the design, the wide
// products and the final rounding on the host. Each result must match the
// model's composition to the bit.
unsigned compositions(Harness& harness, Stimulus& stim) {
  std::vector<float> x;
  for (uint32_t bits : special_values()) x.push_back(bits_float(bits));
  for (unsigned index = 0; index < 3000; ++index) {
    x.push_back(stim.uniform(-30.0f, 30.0f));
    x.push_back(stim.uniform(-120.0f, 120.0f));
    x.push_back(bits_float(stim.fp32(90, 140)));
  }
  const float c1 = bits_float(0x3FCC422Au);
  const float c2 = bits_float(0x3D922279u);

  // z for SIGMOID and SILU is x itself, for GELU x (x) fma(G_C2, x (x) x, G_C1)
  std::vector<float> z = x;
  for (float value : x) z.push_back(value * std::fmaf(c2, value * value, c1));

  std::vector<Input> exp_in;
  for (float value : z) exp_in.push_back({Unit::kExpw, float_bits(-std::fabs(value)), 0});
  const std::vector<uint32_t> e = harness.batch(exp_in);
  const std::vector<uint64_t> e_wide = harness.wide();
  std::vector<Input> add_in;
  for (uint32_t bits : e) add_in.push_back({Unit::kAdd, 0x3F800000u, bits});
  const std::vector<uint32_t> sum = harness.batch(add_in);
  std::vector<Input> recip_in;
  for (uint32_t bits : sum) recip_in.push_back({Unit::kRecip, bits, 0});
  const std::vector<uint32_t> v = harness.batch(recip_in);
  if (v.size() != z.size() || e_wide.size() != z.size()) {
    std::printf("FAIL: compose lost results, %zu of %zu\n", v.size(), z.size());
    return 1;
  }

  unsigned failures = 0;
  auto compare = [&](const char* name, float value, float got, float want) {
    if (canonical(got) == canonical(want)) return;
    if (++failures <= kMaxReports) {
      std::printf("FAIL: compose.%s x=%08" PRIX32 ": got %08" PRIX32 ", model %08" PRIX32 "\n",
                  name, float_bits(value), float_bits(got), float_bits(want));
    }
  };
  const size_t n = x.size();
  for (size_t i = 0; i < n; ++i) {
    const auto sigmoid = [&](size_t k) {
      const double vk = bits_float(v[k]);
      return z[k] >= 0.0f ? vk : round_wide(wide_value(e_wide[k]) * vk);
    };
    // The FP32 output is one rounding of the exact product, which double holds
    const auto activation = [&](size_t k) {
      return x[i] == -INFINITY ? -0.0 : x[i] * sigmoid(k);
    };
    if (!same_double(sigmoid(i), gn::vec_sigmoid_wide(x[i])) && ++failures <= kMaxReports) {
      std::printf("FAIL: compose.sigmoidw x=%08" PRIX32 ": got %.17g, model %.17g\n",
                  float_bits(x[i]), sigmoid(i), gn::vec_sigmoid_wide(x[i]));
    }
    compare("sigmoid", x[i], static_cast<float>(sigmoid(i)), gn::vec_sigmoid(x[i]));
    compare("silu", x[i], static_cast<float>(activation(i)), gn::vec_silu(x[i]));
    compare("gelu", x[i], static_cast<float>(activation(n + i)), gn::vec_gelu(x[i]));
  }
  std::printf("compositions: %zu arguments each for SIGMOID, SILU and GELU, %u mismatches\n", n,
              failures);
  return failures;
}

// The dependent chain of the last pass of SILU and GELU: argument, EXP,
// 1 (+) e, RECIP, e (x) v, x (x) sigmoid and the converter. The read of the
// accumulator buffer ahead of the lane is not counted.
bool latency_budget(const Harness& harness) {
  const unsigned sfu = harness.stages(Unit::kExp);
  const unsigned fmul = harness.fmul_stages();
  const unsigned fma = harness.fma_stages();
  const unsigned silu = sfu + fma + sfu + fmul + fmul + harness.cvt_stages();
  const unsigned gelu = fmul + fma + fmul + silu;
  std::printf("latency: EXP and RECIP %u cycles, RSQRT %u cycles, adder %u cycles\n", sfu,
              harness.stages(Unit::kRsqrt), harness.stages(Unit::kAdd));
  std::printf("last pass chain: SILU %u cycles, GELU %u cycles, Lt %u\n", silu, gelu, kLastPassLt);
  bool ok = true;
  if (sfu != kSfuLatency || harness.stages(Unit::kRsqrt) != kRsqrtLatency) {
    std::printf("FAIL: latency differs from the stated %u and %u cycles\n", kSfuLatency,
                kRsqrtLatency);
    ok = false;
  }
  if (silu > kLastPassLt) {
    std::printf("FAIL: budget.silu chain of %u cycles exceeds Lt of %u\n", silu, kLastPassLt);
    ok = false;
  }
  if (gelu > kLastPassLt) {
    std::printf("FAIL: budget.gelu chain of %u cycles exceeds Lt of %u\n", gelu, kLastPassLt);
    ok = false;
  }
  return ok;
}

}  // namespace

// ============================================================================
// Main
// ============================================================================

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  uint64_t seed = kSeed;
  if (const char* arg = context->commandArgsPlusMatch("seed=")) {
    if (arg[0] != '\0') seed = std::strtoull(arg + 6, nullptr, 0);
  }
  Stimulus stim(seed);
  Coverage coverage;

  unsigned passed = 0;
  unsigned failed = 0;
  {
    Harness harness(context.get());
    directed(harness, coverage);

    // full rate on both units, then sparse and bursty traffic with resets
    random_phase(harness, stim, coverage, kRandomInputs / 3, 100, 100, false);
    random_phase(harness, stim, coverage, kRandomInputs / 3, 60, 30, true);
    random_phase(harness, stim, coverage, kRandomInputs / 3, 15, 85, true);

    // reset with a full pipeline, then an input in the first cycle after it
    random_phase(harness, stim, coverage, 200, 100, 100, false);
    harness.reset(1);
    random_phase(harness, stim, coverage, 200, 100, 100, false);

    failed += expw_range(harness, stim);
    failed += compositions(harness, stim);

    std::printf("%" PRIu64 " cycles, %zu inputs dropped by resets\n", harness.cycles(),
                harness.dropped());
    if (!harness.empty()) {
      std::printf("FAIL: drain results still outstanding\n");
      ++failed;
    }
    failed += coverage.missing();
    if (!latency_budget(harness)) ++failed;
    passed += harness.passed();
    failed += harness.failed();
  }
  if (context->gotError()) {
    std::printf("FAIL: assertion fired in simulation\n");
    ++failed;
  }

  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? EXIT_SUCCESS : EXIT_FAILURE;
}
