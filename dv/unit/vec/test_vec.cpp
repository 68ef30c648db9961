// ============================================================================
// test_vec.cpp : vector core epilogue testbench
// ============================================================================

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgn_vec.h"
#include "vec_model.h"
#include "verilated.h"

using namespace vec_model;

namespace {

// ============================================================================
// Settings
// ============================================================================

constexpr unsigned kLanes          = 16;
constexpr unsigned kLatency        = 22;
constexpr uint64_t kSeed           = 0x5EC7'0A11ull;
constexpr unsigned kRandomVectors  = 200000;
constexpr unsigned kStallLimit     = 256;
constexpr unsigned kMaxReports     = 20;
constexpr unsigned kResetCycles    = 3;
constexpr uint32_t kOne            = 0x3F800000u;
constexpr unsigned kDexpBits       = 10;
constexpr int kDexpMin             = -512;
constexpr int kDexpMax             = 511;

struct Vector {
  int64_t acc[kLanes];
  uint32_t wscale[kLanes];
  uint32_t resid[kLanes];
  int dexp[kLanes];
  Side side[kLanes];
  uint16_t mask;
  uint64_t tag;
  Config cfg;
};

// how often the interesting classes were reached, from the model
struct Stats {
  unsigned subnormal = 0;
  unsigned zero = 0;
  unsigned infinite = 0;
  unsigned nan = 0;
  unsigned cancelled = 0;
  unsigned saturated = 0;
  unsigned narrow_tie = 0;
  // results of a nonzero exponent offset
  unsigned offset_subnormal = 0;
  unsigned offset_overflow = 0;
  unsigned offset_underflow = 0;
  unsigned offset_narrow = 0;
  unsigned offset_special = 0;
  unsigned offset_double_round = 0;
  // wide lanes whose code differs from the rounding with ties to even
  unsigned wide_lanes = 0;
  unsigned wide_decided = 0;

  void count(int64_t acc, uint32_t wscale, uint32_t resid, const Config& cfg, int dexp) {
    const float y = pre_output(acc, wscale, resid, cfg);
    if (dexp != 0) count_offset(y, cfg, dexp);
    if (std::fpclassify(y) == FP_SUBNORMAL) ++subnormal;
    if (y == 0.0f) ++zero;
    if (std::isinf(y)) ++infinite;
    if (std::isnan(y)) ++nan;
    const float product = scaled(acc, cfg) * as_float(wscale);
    if (cfg.residual && std::isfinite(product) && product != 0.0f &&
        std::fabs(y) < std::ldexp(std::fabs(product), -16)) {
      ++cancelled;
    }
    if (cfg.ofmt == kOfmtFp8 || cfg.ofmt == kOfmtInt8) {
      const float q = y * as_float(cfg.oscale);
      const double limit = cfg.ofmt == kOfmtFp8 ? 448.0 : 127.0;
      if (std::fabs(static_cast<double>(q)) > limit) ++saturated;
      if (cfg.ofmt == kOfmtInt8 && std::fabs(q) < 200.0f && q - std::floor(q) == 0.5f) ++narrow_tie;
      if (cfg.ofmt == kOfmtFp8) {
        const double magnitude = std::fabs(static_cast<double>(q));
        for (unsigned code = 0; code < 0x7E; ++code) {
          if (magnitude == (e4m3_value(code) + e4m3_value(code + 1)) / 2) ++narrow_tie;
        }
      }
    }
  }

  // Two roundings, of the scaled product and then of its power of two,
  // would differ from the one rounding in the counted double-round cases.
  void count_offset(float y, const Config& cfg, int dexp) {
    const float scale = output_scale(cfg);
    const float q = offset_product(y, scale, dexp);
    const bool finite = std::isfinite(y) && std::isfinite(scale);
    if (std::fpclassify(q) == FP_SUBNORMAL) ++offset_subnormal;
    if (finite && std::isinf(q)) ++offset_overflow;
    if (finite && y != 0.0f && scale != 0.0f && q == 0.0f) ++offset_underflow;
    if ((cfg.ofmt == kOfmtFp8 || cfg.ofmt == kOfmtInt8) && std::isnormal(q) &&
        std::fabs(q) < 448.0f) {
      ++offset_narrow;
    }
    if (!finite || y == 0.0f || scale == 0.0f) ++offset_special;
    const float twice = canon(static_cast<float>(std::ldexp(static_cast<double>(y * scale), dexp)));
    if (as_bits(twice) != as_bits(q)) ++offset_double_round;
  }

  void count_wide(const Vector& in, unsigned lane, uint32_t code) {
    if (!in.cfg.wide) return;
    ++wide_lanes;
    if (code != epilogue(in.acc[lane], in.wscale[lane], in.resid[lane], in.cfg, in.dexp[lane])) {
      ++wide_decided;
    }
  }

  void print() const {
    std::printf("wide lanes: %u, %u decided by the side\n", wide_lanes, wide_decided);
    std::printf("reached: %u subnormal, %u zero, %u infinite, %u NaN, %u cancelled, "
                "%u saturated, %u narrow ties\n",
                subnormal, zero, infinite, nan, cancelled, saturated, narrow_tie);
    std::printf("offset reached: %u subnormal, %u overflow, %u underflow, %u narrow, "
                "%u special, %u double-round\n",
                offset_subnormal, offset_overflow, offset_underflow, offset_narrow,
                offset_special, offset_double_round);
  }

  bool offset_covered() const {
    return offset_subnormal != 0 && offset_overflow != 0 && offset_underflow != 0 &&
           offset_narrow != 0 && offset_special != 0 && offset_double_round != 0;
  }
};

struct Expect {
  Vector in;
  uint32_t code[kLanes];
  uint64_t accepted_cycle;
  bool timed;
};

// ============================================================================
// Stimulus values
// ============================================================================

class Stimulus {
 public:
  explicit Stimulus(uint64_t seed) : rng_(seed) {}

  uint64_t bits64() { return rng_(); }
  uint32_t bits32() { return static_cast<uint32_t>(rng_()); }
  unsigned below(unsigned limit) { return static_cast<unsigned>(rng_() % limit); }
  bool chance(unsigned percent) { return below(100) < percent; }

  uint32_t fp32(int exp_low, int exp_high) {
    const uint32_t exponent = static_cast<uint32_t>(exp_low + static_cast<int>(below(exp_high - exp_low + 1)));
    return (bits32() & 0x807FFFFFu) | (exponent << 23);
  }

  // mostly values near one, with every class mixed in
  uint32_t scale() {
    switch (below(16)) {
      case 0:  return bits32() & 0x807FFFFFu;
      case 1:  return (bits32() & 0x80000000u) | 0x7F800000u;
      case 2:  return 0x7F800000u | (bits32() & 0x807FFFFFu) | 1u;
      case 3:  return bits32() & 0x80000000u;
      case 4:  return bits32();
      case 5:  return fp32(1, 40);
      case 6:  return fp32(215, 254);
      default: return fp32(110, 140);
    }
  }

  // none, the whole range, or near the FP32 range limits, by the vector's mode
  int offset(unsigned mode) {
    if (mode < 4) return 0;
    if (mode < 7) return kDexpMin + static_cast<int>(below(kDexpMax - kDexpMin + 1));
    return static_cast<int>(below(321)) - 160;
  }

  int64_t acc(Dtype dtype) {
    switch (below(12)) {
      case 0:  return static_cast<int64_t>(bits64());
      case 1:  return static_cast<int64_t>(bits64()) >> below(64);
      case 2:  return static_cast<int64_t>(below(601)) - 300;
      case 3: {
        // a 25-bit value shifted so that its last bit is exactly the guard
        const int64_t value = static_cast<int64_t>((bits64() & 0x1FFFFFFull) | 0x1000001ull);
        const int64_t shifted = value << below(39);
        return chance(50) ? -shifted : shifted;
      }
      case 4:  return chance(50) ? INT64_MIN : INT64_MAX;
      case 5:  return 0;
      case 6: {
        // wide lanes, beyond what a 52-bit accumulator holds, as after a reduce
        const int64_t limit = dtype == kDtFp8 ? (int64_t{1} << 62) : (int64_t{1} << 32);
        return static_cast<int64_t>(bits64() % static_cast<uint64_t>(limit)) * (chance(50) ? 1 : -1);
      }
      default: {
        const int64_t value = static_cast<int64_t>(bits64() & ((uint64_t{1} << (8 + below(40))) - 1));
        return chance(50) ? -value : value;
      }
    }
  }

 private:
  std::mt19937_64 rng_;
};

// ============================================================================
// Harness
// ============================================================================

class Harness {
 public:
  Harness(VerilatedContext* context) : top_(new Vgn_vec{context}) {
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->in_valid_i = 0;
    top_->out_ready_i = 0;
    top_->eval();
    top_->rst_ni = 0;
    top_->eval();
    for (unsigned cycle = 0; cycle < kResetCycles; ++cycle) tick();
    top_->rst_ni = 1;
    top_->eval();
  }

  ~Harness() {
    top_->final();
    delete top_;
  }

  void queue(const Vector& vector) { pending_.push_back(vector); }

  // Runs until every queued vector has left the design.
  void drain(unsigned in_percent, unsigned ready_percent, Stimulus& stim, bool timed,
             uint64_t reset_after = 0) {
    uint64_t accepted_here = 0;
    unsigned idle = 0;
    while (!pending_.empty() || !expect_.empty() || presenting_) {
      if (!presenting_ && !pending_.empty() && stim.chance(in_percent)) {
        present(pending_.front());
        pending_.pop_front();
      }
      top_->in_valid_i = presenting_;
      top_->out_ready_i = stim.chance(ready_percent);
      top_->eval();

      bool progress = false;
      if (top_->out_valid_o && top_->out_ready_i) {
        check_output();
        progress = true;
      }
      if (presenting_ && top_->in_ready_o) {
        Expect entry{};
        entry.in = current_;
        for (unsigned lane = 0; lane < kLanes; ++lane) {
          entry.code[lane] = lane_output(current_.acc[lane], current_.wscale[lane],
                                         current_.resid[lane], current_.cfg, current_.dexp[lane],
                                         current_.side[lane]);
          stats_.count_wide(current_, lane, entry.code[lane]);
          stats_.count(current_.acc[lane], current_.wscale[lane], current_.resid[lane],
                       current_.cfg, current_.dexp[lane]);
        }
        entry.accepted_cycle = cycle_;
        entry.timed = timed;
        expect_.push_back(entry);
        presenting_ = false;
        progress = true;
        ++accepted_here;
      }
      tick();

      if (reset_after != 0 && accepted_here == reset_after) {
        reset_mid_stream();
        reset_after = 0;
      }

      idle = (progress || (expect_.empty() && !presenting_)) ? 0 : idle + 1;
      if (idle > kStallLimit) {
        report("watchdog: no progress for %u cycles with %zu vectors in flight", kStallLimit,
               expect_.size());
        ++failed_;
        return;
      }
    }
  }

  const Stats& stats() const { return stats_; }
  size_t lost_in_reset() const { return resets_lost_; }
  unsigned passed() const { return passed_; }
  unsigned failed() const { return failed_; }

 private:
  void tick() {
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
    ++cycle_;
  }

  void present(const Vector& vector) {
    current_ = vector;
    presenting_ = true;
    for (unsigned word = 0; word < (kLanes * kDexpBits + 31) / 32; ++word) {
      top_->in_dexp_i[word] = 0;
    }
    for (unsigned lane = 0; lane < kLanes; ++lane) {
      const uint64_t acc = static_cast<uint64_t>(vector.acc[lane]);
      top_->in_acc_i[2 * lane] = static_cast<uint32_t>(acc);
      top_->in_acc_i[2 * lane + 1] = static_cast<uint32_t>(acc >> 32);
      top_->in_wscale_i[lane] = vector.wscale[lane];
      top_->in_resid_i[lane] = vector.resid[lane];
      const uint32_t dexp = static_cast<uint32_t>(vector.dexp[lane]) & ((1u << kDexpBits) - 1);
      for (unsigned bit = 0; bit < kDexpBits; ++bit) {
        const unsigned index = lane * kDexpBits + bit;
        top_->in_dexp_i[index / 32] |= ((dexp >> bit) & 1u) << (index % 32);
      }
    }
    top_->in_side_i = 0;
    for (unsigned lane = 0; lane < kLanes; ++lane) {
      top_->in_side_i |= static_cast<uint32_t>(vector.side[lane]) << (2 * lane);
    }
    top_->in_wide_i = vector.cfg.wide;
    top_->in_mask_i = vector.mask;
    top_->in_tag_i = vector.tag;
    top_->cfg_dtype_i = vector.cfg.dtype;
    top_->cfg_ofmt_i = vector.cfg.ofmt;
    top_->cfg_residual_i = vector.cfg.residual;
    top_->cfg_direct_i = vector.cfg.direct;
    top_->cfg_xscale_i = vector.cfg.xscale;
    top_->cfg_oscale_i = vector.cfg.oscale;
  }

  // Vectors in flight are lost, and the ports must stay quiet until the
  // first cycle after release.
  void reset_mid_stream() {
    top_->rst_ni = 0;
    top_->eval();
    bool quiet = true;
    for (unsigned cycle = 0; cycle < kResetCycles; ++cycle) {
      quiet = quiet && !top_->out_valid_o && !top_->in_ready_o;
      tick();
    }
    if (!presenting_ && !pending_.empty()) {
      present(pending_.front());
      pending_.pop_front();
    }
    top_->in_valid_i = presenting_;
    top_->rst_ni = 1;
    top_->eval();
    quiet = quiet && !top_->out_valid_o;
    if (quiet) {
      ++passed_;
    } else {
      ++failed_;
      report("reset: a port was active during reset");
    }
    resets_lost_ += expect_.size();
    expect_.clear();
  }

  void check_output() {
    if (expect_.empty()) {
      ++failed_;
      report("output with tag %016" PRIx64 " but nothing expected", top_->out_tag_o);
      return;
    }
    const Expect& want = expect_.front();
    const Ofmt ofmt = want.in.cfg.ofmt;
    const unsigned size = out_size(ofmt);
    bool ok = true;
    std::string detail;
    if (top_->out_tag_o != want.in.tag) {
      ok = false;
      detail += " tag";
    }
    if (top_->out_mask_o != want.in.mask) {
      ok = false;
      detail += " mask";
    }
    if (want.timed && cycle_ - want.accepted_cycle != kLatency) {
      ok = false;
      detail += " latency " + std::to_string(cycle_ - want.accepted_cycle);
    }
    uint8_t bytes[kLanes * 4] = {};
    for (unsigned lane = 0; lane < kLanes; ++lane) {
      const uint32_t got = top_->out_data_o[lane];
      if (got != want.code[lane]) {
        ok = false;
        char text[240];
        std::snprintf(text, sizeof text,
                      " lane%u[acc=%016" PRIx64 " ws=%08x r=%08x xs=%08x os=%08x dt=%u of=%u res=%u"
                      " dexp=%d wide=%u side=%u got=%08x want=%08x]",
                      lane, static_cast<uint64_t>(want.in.acc[lane]), want.in.wscale[lane],
                      want.in.resid[lane], want.in.cfg.xscale, want.in.cfg.oscale,
                      want.in.cfg.dtype, ofmt, want.in.cfg.residual, want.in.dexp[lane],
                      want.in.cfg.wide, want.in.side[lane], got, want.code[lane]);
        detail += text;
      }
      for (unsigned byte = 0; byte < size; ++byte) {
        bytes[lane * size + byte] = static_cast<uint8_t>(want.code[lane] >> (8 * byte));
      }
    }
    for (unsigned word = 0; word < kLanes; ++word) {
      const uint32_t packed = bytes[4 * word] | (bytes[4 * word + 1] << 8) |
                              (bytes[4 * word + 2] << 16) |
                              (static_cast<uint32_t>(bytes[4 * word + 3]) << 24);
      if (top_->out_bytes_o[word] != packed) {
        ok = false;
        detail += " bytes word " + std::to_string(word);
        break;
      }
    }
    if (ok) {
      ++passed_;
    } else {
      ++failed_;
      report("vector tag %016" PRIx64 ":%s", want.in.tag, detail.c_str());
    }
    expect_.pop_front();
  }

  template <typename... Args>
  void report(const char* format, Args... args) {
    if (reports_++ >= kMaxReports) return;
    std::printf("FAIL cycle %" PRIu64 ": ", cycle_);
    std::printf(format, args...);
    std::printf("\n");
  }

  Vgn_vec* top_;
  std::deque<Vector> pending_;
  std::deque<Expect> expect_;
  Vector current_{};
  bool presenting_ = false;
  uint64_t cycle_ = 0;
  unsigned passed_ = 0;
  unsigned failed_ = 0;
  unsigned reports_ = 0;
  size_t resets_lost_ = 0;
  Stats stats_;
};

// ============================================================================
// Directed cases
// ============================================================================

// Packs (acc, xscale, wscale, residual) lane cases into vectors. With acc = 1
// and INT8 the first step is exact, so xscale, wscale and the residual reach
// the multipliers and the FMA unchanged.
class Packer {
 public:
  Packer(Harness& harness, uint64_t& tag) : harness_(harness), tag_(tag) {}

  void add(const Config& cfg, int64_t acc, uint32_t wscale, uint32_t resid, int dexp = 0,
           Side side = kSideExact) {
    if (count_ != 0 && !same(cfg)) flush();
    vector_.cfg = cfg;
    vector_.acc[count_] = acc;
    vector_.wscale[count_] = wscale;
    vector_.resid[count_] = resid;
    vector_.dexp[count_] = dexp;
    vector_.side[count_] = side;
    if (++count_ == kLanes) flush();
  }

  void flush() {
    if (count_ == 0) return;
    for (unsigned lane = count_; lane < kLanes; ++lane) {
      vector_.acc[lane] = 0;
      vector_.wscale[lane] = kOne;
      vector_.resid[lane] = 0;
      vector_.dexp[lane] = 0;
      vector_.side[lane] = kSideExact;
    }
    vector_.mask = static_cast<uint16_t>((1u << count_) - 1);
    vector_.tag = tag_++;
    harness_.queue(vector_);
    count_ = 0;
    ++vectors_;
  }

  unsigned vectors() const { return vectors_; }

 private:
  bool same(const Config& cfg) const {
    return cfg.dtype == vector_.cfg.dtype && cfg.ofmt == vector_.cfg.ofmt &&
           cfg.residual == vector_.cfg.residual && cfg.xscale == vector_.cfg.xscale &&
           cfg.oscale == vector_.cfg.oscale && cfg.direct == vector_.cfg.direct &&
           cfg.wide == vector_.cfg.wide;
  }

  Harness& harness_;
  uint64_t& tag_;
  Vector vector_{};
  unsigned count_ = 0;
  unsigned vectors_ = 0;
};

const std::vector<uint32_t>& special_values() {
  static const std::vector<uint32_t> values = {
      0x00000000u, 0x80000000u, 0x00000001u, 0x80000001u, 0x007FFFFFu, 0x00400000u,
      0x00800000u, 0x80800000u, 0x3F800000u, 0xBF800000u, 0x3F800001u, 0x3FFFFFFFu,
      0x40400000u, 0xC0A00000u, 0x7F7FFFFFu, 0xFF7FFFFFu, 0x7F800000u, 0xFF800000u,
      0x7FC00000u, 0xFFA00001u, 0x1F800000u, 0x5F800000u, 0x20000001u, 0x34000000u,
  };
  return values;
}

unsigned directed(Harness& harness, uint64_t& tag) {
  Packer packer(harness, tag);

  // fixed point conversion: powers of two, extremes and rounding ties
  for (Dtype dtype : {kDtInt8, kDtFp8}) {
    const Config cfg{dtype, kOfmtFp32, false, kOne, kOne};
    std::vector<int64_t> values = {0, 1, -1, INT64_MAX, INT64_MIN, INT64_MIN + 1};
    for (unsigned shift = 0; shift < 63; ++shift) {
      values.push_back(int64_t{1} << shift);
      values.push_back(-(int64_t{1} << shift));
    }
    for (unsigned shift = 0; shift < 39; ++shift) {
      for (int64_t base : {0x1000001ll, 0x1000003ll, 0x1FFFFFFll, 0x1000002ll}) {
        values.push_back(base << shift);
        values.push_back(-(base << shift));
        values.push_back((base << shift) + 1);
      }
    }
    for (int64_t value : values) packer.add(cfg, value, kOne, 0);
  }

  // FP32 multiply and FMA over every pair and triple of special values
  const auto& specials = special_values();
  for (uint32_t xscale : specials) {
    for (uint32_t wscale : specials) {
      packer.add(Config{kDtInt8, kOfmtFp32, false, xscale, kOne}, 1, wscale, 0);
      for (uint32_t resid : specials) {
        packer.add(Config{kDtInt8, kOfmtFp32, true, xscale, kOne}, 1, wscale, resid);
      }
    }
  }

  // exact cancellation and signed zero sums
  for (uint32_t value : specials) {
    packer.add(Config{kDtInt8, kOfmtFp32, true, value, kOne}, 1, kOne, value ^ 0x80000000u);
    packer.add(Config{kDtInt8, kOfmtFp32, true, value, kOne}, 1, 0xBF800000u, value);
  }

  // output conversions: values reach the converter unchanged
  std::vector<uint32_t> outputs(specials);
  for (unsigned code = 0; code < 0x7F; ++code) {
    const double low = e4m3_value(code);
    const double high = code < 0x7E ? e4m3_value(code + 1) : 480.0;
    for (double value : {low, (low + high) / 2, std::nextafter((low + high) / 2, 0.0),
                         std::nextafter((low + high) / 2, 1000.0)}) {
      outputs.push_back(as_bits(static_cast<float>(value)));
      outputs.push_back(as_bits(-static_cast<float>(value)));
    }
  }
  for (int whole = -131; whole <= 131; ++whole) {
    for (double fraction : {0.0, 0.5, 0.25, 0.75}) {
      outputs.push_back(as_bits(static_cast<float>(whole + fraction)));
    }
  }
  for (uint32_t upper : {0x3F80u, 0x3F81u, 0x7F7Fu, 0xFF7Fu, 0x0000u, 0x007Fu, 0x8001u}) {
    for (uint32_t lower : {0x8000u, 0x7FFFu, 0x8001u, 0xFFFFu, 0x0001u}) {
      outputs.push_back((upper << 16) | lower);
    }
  }
  outputs.push_back(as_bits(1e-30f));
  outputs.push_back(as_bits(-1e-30f));
  outputs.push_back(as_bits(1e30f));
  outputs.push_back(as_bits(-1e30f));
  for (Ofmt ofmt : {kOfmtBf16, kOfmtFp8, kOfmtInt8}) {
    for (uint32_t value : outputs) {
      packer.add(Config{kDtInt8, ofmt, false, value, kOne}, 1, kOne, 0);
    }
  }

  // output scale applied before the narrow conversions
  for (Ofmt ofmt : {kOfmtFp8, kOfmtInt8}) {
    for (uint32_t oscale : specials) {
      for (uint32_t value : {0x3F800000u, 0xC1200000u, 0x43E00000u, 0x00000001u, 0x7F800000u}) {
        packer.add(Config{kDtInt8, ofmt, false, value, oscale}, 1, kOne, 0);
      }
    }
  }

  // exponent offsets on moved significands and on every special value
  std::vector<uint32_t> moved = {0x3F800000u, 0x3F800001u, 0x3FC00000u, 0x3FFFFFFFu, 0x3FAAAAABu,
                                 0xBF800001u, 0xBFC00000u, 0x3FA00000u, 0x3F900000u};
  moved.insert(moved.end(), specials.begin(), specials.end());
  const std::vector<int> offsets = {kDexpMin, kDexpMin + 1, -300, -277, -250, -150, -149, -148,
                                    -140, -127, -126, -125, -24, -7, -1, 1, 3, 7, 126, 127,
                                    128, 300, kDexpMax - 1, kDexpMax};
  const std::vector<uint32_t> narrow_scales = {kOne, 0x3FAAAAABu, 0x3FFFFFFFu, 0x00000001u,
                                               0x7F7FFFFFu, 0x7F000000u, 0x00000000u, 0x80000000u,
                                               0x7F800000u, 0xFF800000u, 0x7FC00000u, 0x5F800000u,
                                               0x1F800000u};
  for (Ofmt ofmt : {kOfmtFp32, kOfmtBf16, kOfmtFp8, kOfmtInt8}) {
    const bool narrow = ofmt == kOfmtFp8 || ofmt == kOfmtInt8;
    for (uint32_t oscale : narrow ? narrow_scales : std::vector<uint32_t>{kOne}) {
      for (uint32_t value : moved) {
        for (int dexp : offsets) {
          packer.add(Config{kDtInt8, ofmt, false, value, oscale}, 1, kOne, 0, dexp);
        }
      }
    }
  }

  // every code and rounding tie of the narrow formats reached through the offset
  for (Ofmt ofmt : {kOfmtFp8, kOfmtInt8}) {
    for (uint32_t oscale : {kOne, 0x3FAAAAABu, 0xBFC00000u}) {
      for (uint32_t value : moved) {
        for (int dexp = -20; dexp <= 10; ++dexp) {
          packer.add(Config{kDtInt8, ofmt, false, value, oscale}, 1, kOne, 0, dexp);
        }
      }
    }
  }

  packer.flush();
  return packer.vectors();
}

// ============================================================================
// Wide results
// ============================================================================

// A lane case with its code worked by hand. The model must give the same
// code, so a fault of the model shows as well as one of the design.
struct WideCase {
  Ofmt ofmt;
  bool wide;
  uint32_t value;
  uint32_t addend;
  uint32_t oscale;
  int dexp;
  Side side;
  uint32_t code;
};

unsigned model_errors = 0;

unsigned wide_directed(Harness& harness, uint64_t& tag) {
  Packer packer(harness, tag);
  constexpr uint32_t kNoAddend = 0xFFFFFFFFu;
  const std::vector<WideCase> cases = {
      // ties on the subnormal grid of the FP32 output
      {kOfmtFp32, true, 0x3FC00000u, kNoAddend, kOne, -149, kSideAbove, 0x00000002u},
      {kOfmtFp32, true, 0x3FC00000u, kNoAddend, kOne, -149, kSideBelow, 0x00000001u},
      {kOfmtFp32, true, 0x3FC00000u, kNoAddend, kOne, -149, kSideExact, 0x00000002u},
      {kOfmtFp32, true, 0x40200000u, kNoAddend, kOne, -149, kSideAbove, 0x00000003u},
      {kOfmtFp32, true, 0x40200000u, kNoAddend, kOne, -149, kSideBelow, 0x00000002u},
      {kOfmtFp32, true, 0x40200000u, kNoAddend, kOne, -149, kSideExact, 0x00000002u},
      {kOfmtFp32, true, 0xC4572000u, kNoAddend, kOne, -149, kSideAbove, 0x8000035Du},
      {kOfmtFp32, true, 0xC4572000u, kNoAddend, kOne, -149, kSideBelow, 0x8000035Cu},
      {kOfmtFp32, true, 0xC4572000u, kNoAddend, kOne, -149, kSideExact, 0x8000035Cu},
      {kOfmtFp32, false, 0x40200000u, kNoAddend, kOne, -149, kSideAbove, 0x00000002u},
      {kOfmtFp32, false, 0xC4572000u, kNoAddend, kOne, -149, kSideAbove, 0x8000035Cu},
      // BF16 ties
      {kOfmtBf16, true, 0x3F808000u, kNoAddend, kOne, 0, kSideAbove, 0x3F81u},
      {kOfmtBf16, true, 0x3F808000u, kNoAddend, kOne, 0, kSideBelow, 0x3F80u},
      {kOfmtBf16, true, 0x3F808000u, kNoAddend, kOne, 0, kSideExact, 0x3F80u},
      {kOfmtBf16, true, 0xBF818000u, kNoAddend, kOne, 0, kSideAbove, 0xBF82u},
      {kOfmtBf16, true, 0xBF818000u, kNoAddend, kOne, 0, kSideBelow, 0xBF81u},
      {kOfmtBf16, true, 0xBF818000u, kNoAddend, kOne, 0, kSideExact, 0xBF82u},
      {kOfmtBf16, false, 0x3F808000u, kNoAddend, kOne, 0, kSideAbove, 0x3F80u},
      {kOfmtBf16, false, 0x3F818000u, kNoAddend, kOne, 0, kSideBelow, 0x3F82u},
      // BF16 ties on the subnormal grid
      {kOfmtBf16, true, 0x00008000u, kNoAddend, kOne, 0, kSideAbove, 0x0001u},
      {kOfmtBf16, true, 0x00008000u, kNoAddend, kOne, 0, kSideBelow, 0x0000u},
      {kOfmtBf16, true, 0x00018000u, kNoAddend, kOne, 0, kSideBelow, 0x0001u},
      {kOfmtBf16, true, 0x00018000u, kNoAddend, kOne, 0, kSideExact, 0x0002u},
      {kOfmtBf16, false, 0x00008000u, kNoAddend, kOne, 0, kSideAbove, 0x0000u},
      // BF16 tie after an inexact subnormal FP32 rounding of the offset product
      {kOfmtBf16, true, 0x3F800040u, kNoAddend, kOne, -134, kSideExact, 0x0001u},
      {kOfmtBf16, true, 0x3F7FFFC0u, kNoAddend, kOne, -134, kSideExact, 0x0000u},
      {kOfmtBf16, false, 0x3F800040u, kNoAddend, kOne, -134, kSideExact, 0x0000u},
      // BF16 overflow threshold
      {kOfmtBf16, true, 0x7F7F8000u, kNoAddend, kOne, 0, kSideBelow, 0x7F7Fu},
      {kOfmtBf16, true, 0x7F7F8000u, kNoAddend, kOne, 0, kSideAbove, 0x7F7Fu},
      {kOfmtBf16, true, 0x7F7F8000u, kNoAddend, kOne, 0, kSideExact, 0x7F7Fu},
      {kOfmtFp32, true, 0x7F7FFFFFu, kNoAddend, kOne, 1, kSideExact, 0x7F7FFFFFu},
      {kOfmtFp32, false, 0x7F7FFFFFu, kNoAddend, kOne, 1, kSideExact, 0x7F800000u},
      {kOfmtBf16, true, 0xFF7F8000u, kNoAddend, kOne, 0, kSideBelow, 0xFF7Fu},
      {kOfmtBf16, false, 0x7F7F8000u, kNoAddend, kOne, 0, kSideBelow, 0x7F80u},
      // sums rounded in the FMA take their side from there
      {kOfmtFp32, true, 0x40200000u, 0x2B800000u, kOne, -149, kSideExact, 0x00000003u},
      {kOfmtFp32, true, 0x40200000u, 0xAB800000u, kOne, -149, kSideExact, 0x00000002u},
      {kOfmtFp32, false, 0x40200000u, 0x2B800000u, kOne, -149, kSideExact, 0x00000002u},
      {kOfmtBf16, true, 0x3F808000u, 0x2B800000u, kOne, 0, kSideExact, 0x3F81u},
      {kOfmtBf16, true, 0x3F808000u, 0xAB800000u, kOne, 0, kSideExact, 0x3F80u},
      {kOfmtBf16, true, 0x7F7F8000u, 0xF13CD620u, kOne, 0, kSideExact, 0x7F7Fu},
      {kOfmtBf16, false, 0x7F7F8000u, 0xF13CD620u, kOne, 0, kSideExact, 0x7F80u},
      // 3.0 x 0x3EF55555 = 1.4375 - 2^-25 is no tie of q, so q is the FP8 tie 1.4375
      {kOfmtFp8, true, 0x40400000u, kNoAddend, 0x3EF55555u, 0, kSideAbove, 0x3Cu},
      {kOfmtFp8, true, 0x40400000u, kNoAddend, 0x3EF55555u, 0, kSideBelow, 0x3Cu},
      {kOfmtFp8, true, 0x40400000u, kNoAddend, 0x3EF55555u, 0, kSideExact, 0x3Cu},
      {kOfmtFp8, false, 0x40400000u, kNoAddend, 0x3EF55555u, 0, kSideBelow, 0x3Cu},
      // wide results next to the FP32 threshold of q
      {kOfmtFp8, true, 0x5D118E00u, kNoAddend, 0x61E12000u, 0, kSideBelow, 0x7Eu},
      {kOfmtInt8, true, 0x5D118E00u, kNoAddend, 0x61E12000u, 0, kSideBelow, 0x7Fu},
      {kOfmtFp8, true, 0x7A634F73u, 0xEDA25BEEu, 0x449027C4u, 0, kSideExact, 0x7Eu},
      {kOfmtInt8, true, 0x7A634F73u, 0xEDA25BEEu, 0x449027C4u, 0, kSideExact, 0x7Fu},
  };

  for (const WideCase& entry : cases) {
    const bool residual = entry.addend != kNoAddend;
    Config cfg{kDtInt8, entry.ofmt, residual, kOne, entry.oscale, true, entry.wide};
    const uint32_t resid = residual ? entry.addend : 0;
    const uint32_t model = lane_output(entry.value, kOne, resid, cfg, entry.dexp, entry.side);
    if (model != entry.code) {
      ++model_errors;
      std::printf("FAIL model: value %08x addend %08x oscale %08x dexp %d side %u wide %u gives "
                  "%08x, worked %08x\n",
                  entry.value, entry.addend, entry.oscale, entry.dexp, entry.side, entry.wide, model,
                  entry.code);
    }
    packer.add(cfg, entry.value, kOne, resid, entry.dexp, entry.side);
  }

  // the direction of the tie of every pattern above, for either sign
  for (Ofmt ofmt : {kOfmtFp32, kOfmtBf16, kOfmtFp8, kOfmtInt8}) {
    for (bool wide : {false, true}) {
      for (const WideCase& entry : cases) {
        for (Side side : {kSideExact, kSideAbove, kSideBelow}) {
          for (uint32_t sign : {0u, 0x80000000u}) {
            const bool residual = entry.addend != kNoAddend;
            Config cfg{kDtInt8, ofmt, residual, kOne, entry.oscale, true, wide};
            const uint32_t resid = residual ? entry.addend ^ sign : 0;
            const int64_t value = entry.value ^ sign;
            const Side legal = fma_side(value, kOne, resid, cfg) == kSideExact ? side : kSideExact;
            packer.add(cfg, value, kOne, resid, entry.dexp, legal);
          }
        }
      }
    }
  }

  packer.flush();
  return packer.vectors();
}

// ============================================================================
// Random vectors
// ============================================================================

// A side is drawn for every lane, wide or not. A wide lane whose FMA rounds
// takes SideExact, because a value rounded upstream reaches the lane exactly.
void draw_sides(Vector& vector, Stimulus& stim) {
  for (unsigned lane = 0; lane < kLanes; ++lane) {
    Side side = static_cast<Side>(stim.below(3));
    if (vector.cfg.wide &&
        fma_side(vector.acc[lane], vector.wscale[lane], vector.resid[lane], vector.cfg) != kSideExact) {
      side = kSideExact;
    }
    vector.side[lane] = side;
  }
}

// Draws configuration segments and lane values. A third of the residuals
// cancel the product to within a few ulps to exercise massive cancellation.
void random_vectors(Harness& harness, Stimulus& stim, uint64_t& tag, unsigned count) {
  Config cfg{};
  unsigned segment_left = 0;
  for (unsigned index = 0; index < count; ++index) {
    if (segment_left == 0) {
      segment_left = 1 + stim.below(32);
      cfg.dtype = static_cast<Dtype>(stim.below(2));
      cfg.ofmt = static_cast<Ofmt>(stim.below(4));
      cfg.residual = stim.chance(60);
      cfg.xscale = stim.chance(80) ? stim.fp32(100, 130) : stim.scale();
      cfg.oscale = stim.chance(80) ? stim.fp32(110, 145) : stim.scale();
      cfg.wide = stim.chance(30);
    }
    --segment_left;

    Vector vector{};
    vector.cfg = cfg;
    vector.mask = static_cast<uint16_t>(stim.bits32());
    vector.tag = tag++;
    const bool offset = stim.chance(15);
    for (unsigned lane = 0; lane < kLanes; ++lane) {
      vector.dexp[lane] = offset ? static_cast<int>(stim.below(81)) - 40 : 0;
      vector.acc[lane] = stim.acc(cfg.dtype);
      vector.wscale[lane] = stim.chance(85) ? stim.fp32(100, 135) : stim.scale();
      switch (stim.below(6)) {
        case 0:
        case 1: {
          const double product = static_cast<double>(scaled(vector.acc[lane], cfg)) *
                                 static_cast<double>(as_float(vector.wscale[lane]));
          const uint32_t nearest = as_bits(static_cast<float>(-product));
          vector.resid[lane] = nearest + stim.below(5) - 2;
          break;
        }
        case 2:
          vector.resid[lane] = stim.bits32() & 0xFFFF0000u;
          break;
        case 3:
          vector.resid[lane] = stim.scale();
          break;
        default:
          vector.resid[lane] = stim.fp32(90, 150);
          break;
      }
    }
    draw_sides(vector, stim);
    harness.queue(vector);
  }
}

// Sends every operand straight to the FP32 units (acc = 1, INT8, or an FP32
// lane input that skips the converter), with exponents drawn over the whole range.
void random_operands(Harness& harness, Stimulus& stim, uint64_t& tag, unsigned count) {
  for (unsigned index = 0; index < count; ++index) {
    Vector vector{};
    vector.cfg.direct = stim.chance(50);
    vector.cfg.dtype = kDtInt8;
    vector.cfg.ofmt = static_cast<Ofmt>(stim.below(4));
    vector.cfg.residual = stim.chance(75);
    vector.cfg.xscale = stim.chance(50) ? stim.bits32() : stim.fp32(0, 254);
    vector.cfg.oscale = stim.chance(50) ? stim.scale() : stim.fp32(60, 190);
    vector.cfg.wide = stim.chance(50);
    vector.mask = static_cast<uint16_t>(stim.bits32());
    vector.tag = tag++;
    const unsigned offset = stim.below(10);
    for (unsigned lane = 0; lane < kLanes; ++lane) {
      vector.dexp[lane] = stim.offset(offset);
      vector.acc[lane] = 1;
      if (vector.cfg.direct) {
        // upper bits are ignored in the direct mode
        vector.acc[lane] = static_cast<int64_t>((static_cast<uint64_t>(stim.bits32()) << 32) |
                                                (stim.chance(50) ? stim.bits32() : stim.fp32(0, 254)));
      }
      vector.wscale[lane] = stim.chance(50) ? stim.bits32() : stim.fp32(0, 254);
      if (stim.chance(40)) {
        const double product = static_cast<double>(scaled(vector.acc[lane], vector.cfg)) *
                               static_cast<double>(as_float(vector.wscale[lane]));
        vector.resid[lane] = as_bits(static_cast<float>(-product)) + stim.below(9) - 4;
      } else {
        vector.resid[lane] = stim.chance(50) ? stim.bits32() : stim.fp32(0, 254);
      }
    }
    draw_sides(vector, stim);
    harness.queue(vector);
  }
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
  uint64_t tag = 0x7A60'0000'0000'0000ull;

  unsigned passed = 0;
  unsigned failed = 0;
  {
    Harness harness(context.get());

    // directed cases without backpressure, latency checked on every vector
    const unsigned directed_vectors = directed(harness, tag);
    harness.drain(100, 100, stim, true);
    std::printf("directed: %u vectors\n", directed_vectors);

    const unsigned wide_vectors = wide_directed(harness, tag);
    harness.drain(100, 100, stim, true);
    std::printf("wide directed: %u vectors\n", wide_vectors);

    // random vectors with input gaps and output backpressure
    random_vectors(harness, stim, tag, kRandomVectors / 2);
    harness.drain(80, 60, stim, false);

    // reset in mid-stream, then an input right after release
    random_vectors(harness, stim, tag, 2000);
    harness.drain(100, 70, stim, false, 500);

    random_vectors(harness, stim, tag, kRandomVectors / 2);
    harness.drain(95, 85, stim, false);

    random_operands(harness, stim, tag, 40000);
    harness.drain(90, 75, stim, false);

    // a full-rate stretch must keep the fixed latency
    random_vectors(harness, stim, tag, 4000);
    harness.drain(100, 100, stim, true);

    harness.stats().print();
    std::printf("reset dropped %zu vectors in flight\n", harness.lost_in_reset());
    passed = harness.passed();
    failed = harness.failed();
    if (model_errors != 0) {
      std::printf("FAIL: %u worked cases disagree with the model\n", model_errors);
      failed += model_errors;
    }
    if (harness.stats().wide_decided == 0) {
      std::printf("FAIL: no wide lane was decided by its side\n");
      ++failed;
    }
    if (!harness.stats().offset_covered()) {
      std::printf("FAIL: an offset result class was never reached\n");
      ++failed;
    }
  }
  if (context->gotError()) {
    std::printf("FAIL: an assertion fired\n");
    ++failed;
  }

  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? EXIT_SUCCESS : EXIT_FAILURE;
}
