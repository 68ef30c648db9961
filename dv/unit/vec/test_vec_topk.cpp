// ============================================================================
// test_vec_topk.cpp : streaming top-k unit against the model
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

#include "Vgn_vec_topk.h"
#include "gn_vector.h"
#include "verilated.h"

namespace {

// ============================================================================
// Settings
// ============================================================================

constexpr unsigned kEntries      = 8;
constexpr unsigned kMaxExperts   = 64;
constexpr unsigned kLatency      = 2;
constexpr unsigned kEntryBits    = 70;
constexpr unsigned kIndexBits    = 6;
constexpr unsigned kMaxReports   = 12;
constexpr unsigned kResetCycles  = 3;
constexpr uint64_t kWatchdog     = 4000000;
constexpr uint32_t kNoExpert     = 0xFFFFFFFFu;
constexpr unsigned kMaskedBit    = 0;
constexpr unsigned kCandIndexLow = 1;
constexpr unsigned kCandELow     = kCandIndexLow + kIndexBits;
constexpr unsigned kCandSLow     = kCandELow + 32;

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

// ============================================================================
// Wide signal access
// ============================================================================

template <typename Wide>
void put_bits(Wide& wide, unsigned low, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; bit++) {
    const unsigned pos  = low + bit;
    const uint32_t mask = 1u << (pos % 32);
    if ((value >> bit) & 1u) {
      wide[pos / 32] |= mask;
    } else {
      wide[pos / 32] &= ~mask;
    }
  }
}

template <typename Wide>
uint64_t get_bits(const Wide& wide, unsigned low, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; bit++) {
    const unsigned pos = low + bit;
    value |= static_cast<uint64_t>((wide[pos / 32] >> (pos % 32)) & 1u) << bit;
  }
  return value;
}

// ============================================================================
// Rows and the model
// ============================================================================

struct Pair {
  uint32_t s;
  uint32_t e;
};

Pair pair_of(float x, float scale) {
  const float s = x * scale;
  if (std::isinf(s) || std::isnan(s)) {
    return {float_bits(s), 0};
  }
  return {float_bits(s), float_bits(std::fmaf(x, scale, -s))};
}

struct Row {
  unsigned              cols = 0;
  unsigned              n    = 0;
  unsigned              k    = 0;
  float                 scale = 1.0f;
  std::vector<float>    x;
  std::vector<Pair>     pair;
  std::vector<unsigned> order;
  std::vector<bool>     masked;
  bool                  abandon = false;
  uint32_t              expect_index[kEntries];
  unsigned              expect_ranked = 0;
  std::vector<unsigned> spec_index;

  void finish() {
    pair.resize(cols);
    for (unsigned i = 0; i < cols; i++) pair[i] = pair_of(x[i], scale);
    float weight[kEntries];
    gn::vec_topk(x.data(), n, cols, scale, k, false, expect_index, weight);
    expect_ranked = 0;
    while (expect_ranked < k && expect_index[expect_ranked] != kNoExpert) expect_ranked++;
    spec_index.clear();
    for (unsigned i = 0; i < n; i++) {
      if (pair[i].s != float_bits(-INFINITY)) spec_index.push_back(i);
    }
    std::stable_sort(spec_index.begin(), spec_index.end(),
                     [&](unsigned left, unsigned right) { return spec_above(pair[left], pair[right]); });
    if (spec_index.size() > k) spec_index.resize(k);
  }

  // Pair order written out from the number handling rules, with +0 above -0
  // in either word, for the rows where the model ranks signed zeros as equal
  static bool spec_above(const Pair& a, const Pair& b) {
    const float as = bits_float(a.s);
    const float bs = bits_float(b.s);
    if (std::isnan(as) || std::isnan(bs)) return !std::isnan(as) && std::isnan(bs);
    if (as != bs) return as > bs;
    if (std::signbit(as) != std::signbit(bs)) return !std::signbit(as);
    const float ae = bits_float(a.e);
    const float be = bits_float(b.e);
    if (ae != be) return ae > be;
    return !std::signbit(ae) && std::signbit(be);
  }
};

// one cycle of input, idle when nothing is set
struct Beat {
  bool     start = false;
  unsigned k     = 0;
  bool     cand  = false;
  Pair     pair{};
  unsigned index  = 0;
  bool     masked = false;
  bool     end    = false;
  int      row    = -1;
};

// ============================================================================
// Stimulus profiles
// ============================================================================

struct Profile {
  const char* name;
  uint64_t    seed;
  unsigned    rows;
  double      gap;       // idle cycle between beats
  double      row_gap;   // idle cycles between rows
  double      merge;     // start with the first candidate, end with the last
  double      stall;     // result not taken in a cycle
  double      special;   // special value per element
  double      reset;     // reset per row
  bool        directed;  // fixed rows first
  bool        signed_zero;
  bool        spec_order;  // reference is the written-out pair order
  bool        known;       // listed as a known failure, run with +known
};

const Profile kProfiles[] = {
    {"back_to_back", 0x70C1ull, 20000, 0.0, 0.0, 1.0, 0.0, 0.1, 0.0, false, false, false, false},
    {"random_gaps", 0x70C2ull, 20000, 0.2, 0.3, 0.5, 0.5, 0.1, 0.0, false, false, false, false},
    {"long_stalls", 0x70C3ull, 5000, 0.05, 0.1, 0.7, 0.97, 0.1, 0.0, false, false, false, false},
    {"special_values", 0x70C4ull, 20000, 0.1, 0.2, 0.5, 0.3, 0.6, 0.0, false, false, false, false},
    {"reset_mid_row", 0x70C5ull, 10000, 0.1, 0.2, 0.5, 0.3, 0.2, 0.02, false, false, false, false},
    {"directed", 0x70C6ull, 0, 0.0, 0.0, 0.5, 0.2, 0.0, 0.0, true, false, false, false},
    {"signed_zero", 0x70C7ull, 2000, 0.1, 0.1, 0.5, 0.2, 0.0, 0.0, false, true, false, false},
    {"signed_zero_spec", 0x70C7ull, 2000, 0.1, 0.1, 0.5, 0.2, 0.0, 0.0, false, true, true, false},
};

class Generator {
 public:
  explicit Generator(uint64_t seed) : rng_(seed) {}

  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  unsigned below(unsigned n) { return std::uniform_int_distribution<unsigned>(0, n - 1)(rng_); }

  float normal_value() {
    const float mant = std::uniform_real_distribution<float>(1.0f, 2.0f)(rng_);
    const int   exp  = static_cast<int>(below(41)) - 20;
    return (chance(0.5) ? -1.0f : 1.0f) * std::ldexp(mant, exp);
  }

  float scale_value() {
    switch (below(7)) {
      case 0: return 1.0f;
      case 1: return bits_float(0x3EAAAAABu);
      case 2: return -1.0f;
      case 3: return std::ldexp(1.0f, 100);
      case 4: return std::ldexp(1.0f, -100);
      case 5: return bits_float(0x3DB504F3u);
      default: return normal_value();
    }
  }

  // A row draws its values from a few classes, so equal pairs and pairs with
  // equal s and different e are common.
  Row random_row(const Profile& profile) {
    Row row;
    row.cols  = chance(0.3) ? kMaxExperts : 1 + below(kMaxExperts);
    row.n     = chance(0.7) ? row.cols : below(row.cols + 1);
    row.k     = 1 + below(std::min(kEntries, row.cols));
    row.scale = scale_value();
    row.x.resize(row.cols);
    float pool[3];
    for (float& value : pool) value = normal_value();
    const bool zero_negative = chance(0.5);
    for (unsigned i = 0; i < row.cols; i++) {
      float value;
      if (chance(profile.special)) {
        switch (below(8)) {
          case 0: value = INFINITY; break;
          case 1: value = -INFINITY; break;
          case 2: value = NAN; break;
          case 3: value = 0.0f; break;
          case 4: value = (chance(0.5) ? 3.0e38f : -3.0e38f); break;
          case 5: value = (chance(0.5) ? 1.0e-38f : -1.0e-38f); break;
          case 6: value = std::nextafter(pool[0], INFINITY); break;
          default: value = bits_float(1 + below(0x7FFFFF)); break;
        }
      } else if (chance(0.5)) {
        value = pool[below(3)];
      } else if (chance(0.3)) {
        value = std::nextafter(pool[below(3)], chance(0.5) ? INFINITY : -INFINITY);
      } else {
        value = normal_value();
      }
      row.x[i] = value;
    }
    if (profile.signed_zero) {
      // both zero signs in one row
      for (unsigned i = 0; i < row.cols; i++) {
        if (chance(0.4)) row.x[i] = chance(0.5) ? 0.0f : -0.0f;
        if (chance(0.1)) row.x[i] = chance(0.5) ? 1.0e-30f : -1.0e-30f;
      }
      row.scale = chance(0.5) ? 1.0f : 1.0e-30f;
    } else {
      // zero words of one sign per row, the signed_zero profile mixes them
      const float zero = std::copysign(0.0f, (zero_negative != std::signbit(row.scale)) ? -1.0f : 1.0f);
      for (unsigned i = 0; i < row.cols; i++) {
        const Pair pair = pair_of(row.x[i], row.scale);
        if ((pair.s & 0x7FFFFFFFu) == 0 || pair.e == 0x80000000u) row.x[i] = zero;
      }
    }
    row.finish();
    return row;
  }

  std::mt19937_64& rng() { return rng_; }

 private:
  std::mt19937_64 rng_;
};

Row make_row(unsigned cols, unsigned n, unsigned k, float scale, std::vector<float> x) {
  Row row;
  row.cols  = cols;
  row.n     = n;
  row.k     = k;
  row.scale = scale;
  row.x     = std::move(x);
  row.finish();
  return row;
}

std::vector<Row> directed_rows() {
  std::vector<Row> rows;
  const float      one_third = bits_float(0x3EAAAAABu);
  rows.push_back(make_row(1, 1, 1, 1.0f, {2.0f}));
  rows.push_back(make_row(4, 0, 4, 1.0f, {1.0f, 2.0f, 3.0f, 4.0f}));
  rows.push_back(make_row(4, 4, 4, 1.0f, {-INFINITY, -INFINITY, -INFINITY, -INFINITY}));
  rows.push_back(make_row(5, 5, 3, 1.0f, {-INFINITY, 1.0f, -INFINITY, 2.0f, -INFINITY}));
  rows.push_back(make_row(6, 6, 6, 1.0f, {NAN, 1.0f, NAN, -INFINITY, INFINITY, INFINITY}));
  rows.push_back(make_row(4, 4, 4, 1.0f, {NAN, NAN, NAN, NAN}));
  rows.push_back(make_row(3, 3, 3, 2.0f, {3.0e38f, 2.0e38f, 0.0f}));
  rows.push_back(make_row(3, 3, 3, 2.0f, {-3.0e38f, -2.0e38f, 1.0f}));
  // equal s with different e
  {
    std::vector<float> x;
    for (unsigned i = 0; i < 8; i++) x.push_back(std::nextafter(1.0f, 0.0f + (i % 2 ? 2.0f : 0.0f)));
    rows.push_back(make_row(8, 8, 8, one_third, x));
  }
  {
    std::vector<float> x;
    for (unsigned i = 0; i < 12; i++) x.push_back(bits_float(0x3F800000u + (i % 4)));
    rows.push_back(make_row(12, 12, 8, one_third, x));
  }
  // 64 equal experts, ties to the lower index
  rows.push_back(make_row(64, 64, 8, 1.0f, std::vector<float>(64, 0.5f)));
  rows.push_back(make_row(64, 64, 8, 1.0f, std::vector<float>(64, INFINITY)));
  // rising and falling rows, valid length shorter than COLS
  {
    std::vector<float> up;
    std::vector<float> down;
    for (unsigned i = 0; i < 64; i++) {
      up.push_back(static_cast<float>(i));
      down.push_back(static_cast<float>(64 - i));
    }
    rows.push_back(make_row(64, 64, 8, 1.0f, up));
    rows.push_back(make_row(64, 64, 8, 1.0f, down));
    rows.push_back(make_row(64, 40, 8, 1.0f, up));
    rows.push_back(make_row(64, 3, 8, 1.0f, down));
  }
  return rows;
}

// ============================================================================
// Beats of a row
// ============================================================================

void row_beats(const Row& row, int id, const Profile& profile, Generator& gen, std::deque<Beat>& beats) {
  std::vector<unsigned> order;
  const bool            send_all = gen.chance(0.7);
  const unsigned        sent     = send_all ? row.cols : row.n;
  for (unsigned i = 0; i < sent; i++) order.push_back(i);
  if (gen.chance(0.2)) std::shuffle(order.begin(), order.end(), gen.rng());

  std::vector<Beat> list;
  Beat              start;
  start.start = true;
  start.k     = row.k;
  start.row   = id;
  list.push_back(start);
  for (unsigned i : order) {
    Beat cand;
    cand.cand   = true;
    cand.pair   = row.pair[i];
    cand.index  = i;
    cand.masked = i >= row.n;
    cand.row    = id;
    if (list.size() == 1 && list[0].start && !list[0].cand && gen.chance(profile.merge)) {
      list[0].cand   = true;
      list[0].pair   = cand.pair;
      list[0].index  = cand.index;
      list[0].masked = cand.masked;
    } else {
      list.push_back(cand);
    }
  }
  if (row.abandon) {
    list.resize(1 + gen.below(static_cast<unsigned>(list.size())));
  } else if (gen.chance(profile.merge)) {
    list.back().end = true;
  } else {
    Beat end;
    end.end = true;
    end.row = id;
    list.push_back(end);
  }
  for (const Beat& beat : list) {
    while (gen.chance(profile.gap)) beats.push_back(Beat{});
    beats.push_back(beat);
  }
  while (gen.chance(profile.row_gap)) beats.push_back(Beat{});
}

// ============================================================================
// Bench
// ============================================================================

class Bench {
 public:
  Bench(VerilatedContext* context, const Profile& profile)
      : context_(context), dut_(new Vgn_vec_topk{context}), profile_(profile), gen_(profile.seed) {}

  bool run() {
    reset();
    std::deque<Beat> beats;
    if (profile_.directed) {
      // each fixed row four times, with different beats and gaps
      const std::vector<Row> fixed = directed_rows();
      for (unsigned pass = 0; pass < 4; pass++) rows_.insert(rows_.end(), fixed.begin(), fixed.end());
      for (size_t id = 0; id < rows_.size(); id++) row_beats(rows_[id], static_cast<int>(id), profile_, gen_, beats);
    } else {
      for (unsigned id = 0; id < profile_.rows; id++) {
        rows_.push_back(gen_.random_row(profile_));
        rows_.back().abandon = gen_.chance(0.02);
        row_beats(rows_.back(), static_cast<int>(id), profile_, gen_, beats);
      }
    }

    uint64_t cycle     = 0;
    uint64_t stalls    = 0;
    uint64_t last_take = 0;
    while (!beats.empty() || !pending_.empty()) {
      if (++cycle > kWatchdog) {
        std::printf("[%s] watchdog: %zu beats and %zu results left\n", profile_.name, beats.size(), pending_.size());
        return false;
      }
      if (profile_.reset > 0.0 && !beats.empty() && beats.front().row >= 0 && gen_.chance(profile_.reset / 32)) {
        // the current row and every result not yet taken are dropped
        const int row = beats.front().row;
        while (!beats.empty() && (beats.front().row == row || beats.front().row < 0)) beats.pop_front();
        pending_.clear();
        reset();
        resets_++;
        continue;
      }

      const Beat beat = beats.empty() ? Beat{} : beats.front();
      drive(beat);
      const bool take = !gen_.chance(profile_.stall);
      dut_->res_ready_i = take;
      dut_->clk_i       = 0;
      dut_->eval();

      const size_t held = pending_.size();
      if (dut_->res_valid_o) {
        if (pending_.empty()) {
          report("result without a row end", cycle);
        } else {
          Pending& head = pending_.front();
          if (!head.seen) {
            head.seen            = true;
            const uint64_t ready = std::max(head.end_cycle + kLatency, last_take + 1);
            if (cycle != ready) {
              report("result at cycle " + std::to_string(cycle) + ", expected " + std::to_string(ready), cycle);
            }
          }
          if (take) {
            check_result(head.row, cycle);
            pending_.pop_front();
            last_take = cycle;
          }
        }
      }

      if (dut_->ready_o) {
        if (beat.end) pending_.push_back(Pending{beat.row, cycle, false});
        if (!beats.empty()) beats.pop_front();
      } else {
        stalls++;
        // only a row end behind two results that are not yet taken waits
        if (held < 3) report("input held with " + std::to_string(held) + " results pending", cycle);
      }

      dut_->clk_i = 1;
      dut_->eval();
      if (context_->gotError()) {
        report("an assertion fired", cycle);
        return false;
      }
    }
    if (profile_.stall == 0.0 && stalls != 0) {
      report(std::to_string(stalls) + " input stall cycles with every result taken", cycle);
    }
    std::printf("[%s] %zu rows, %" PRIu64 " cycles, %" PRIu64 " stall cycles, %u resets, %u checks, %u errors\n",
                profile_.name, rows_.size(), cycle, stalls, resets_, checks_, errors_);
    return errors_ == 0;
  }

  ~Bench() { dut_->final(); }

 private:
  struct Pending {
    int      row;
    uint64_t end_cycle;
    bool     seen;
  };

  void reset() {
    drive(Beat{});
    dut_->res_ready_i = 0;
    dut_->rst_ni      = 0;
    for (unsigned i = 0; i < kResetCycles; i++) {
      dut_->clk_i = 0;
      dut_->eval();
      dut_->clk_i = 1;
      dut_->eval();
    }
    dut_->clk_i  = 0;
    dut_->eval();
    dut_->rst_ni = 1;
    dut_->eval();
    if (dut_->res_valid_o || !dut_->ready_o) report("result or stall after reset", 0);
  }

  void drive(const Beat& beat) {
    dut_->start_i      = beat.start;
    dut_->k_i          = beat.k;
    dut_->cand_valid_i = beat.cand;
    dut_->end_i        = beat.end;
    // idle fields carry noise, which the unit must ignore
    const uint64_t noise = gen_.rng()();
    put_bits(dut_->cand_i, kCandSLow, 32, beat.cand ? beat.pair.s : noise >> 32);
    put_bits(dut_->cand_i, kCandELow, 32, beat.cand ? beat.pair.e : noise);
    put_bits(dut_->cand_i, kCandIndexLow, kIndexBits, beat.cand ? beat.index : noise >> 20);
    put_bits(dut_->cand_i, kMaskedBit, 1, beat.cand ? beat.masked : noise >> 40);
    if (!beat.start) dut_->k_i = static_cast<uint8_t>((noise >> 8) % (kEntries + 1));
  }

  void check_result(int id, uint64_t cycle) {
    const Row& row = rows_[id];
    checks_++;
    const unsigned ranked = dut_->res_ranked_o;
    if (dut_->res_k_o != row.k) report("row " + std::to_string(id) + " K " + std::to_string(dut_->res_k_o), cycle);
    if (ranked != row.expect_ranked) {
      report("row " + std::to_string(id) + " ranked " + std::to_string(ranked) + ", model " +
                 std::to_string(row.expect_ranked),
             cycle);
    }
    for (unsigned rank = 0; rank < std::min(ranked, row.expect_ranked); rank++) {
      const unsigned low   = rank * kEntryBits;
      const uint32_t index = static_cast<uint32_t>(get_bits(dut_->res_entry_o, low, kIndexBits));
      const uint32_t e     = static_cast<uint32_t>(get_bits(dut_->res_entry_o, low + kIndexBits, 32));
      const uint32_t s     = static_cast<uint32_t>(get_bits(dut_->res_entry_o, low + kIndexBits + 32, 32));
      const uint32_t model = profile_.spec_order ? row.spec_index[rank] : row.expect_index[rank];
      if (index != model || s != row.pair[model].s || e != row.pair[model].e) {
        char text[200];
        std::snprintf(text, sizeof text, "row %d rank %u: index %u (%08x, %08x), model %u (%08x, %08x)", id, rank,
                      index, s, e, model, row.pair[model].s, row.pair[model].e);
        report(text, cycle);
      }
    }
  }

  void report(const std::string& text, uint64_t cycle) {
    if (errors_++ < kMaxReports) std::printf("[%s] cycle %" PRIu64 ": %s\n", profile_.name, cycle, text.c_str());
  }

  VerilatedContext*             context_;
  std::unique_ptr<Vgn_vec_topk> dut_;
  const Profile&                profile_;
  Generator                     gen_;
  std::vector<Row>              rows_;
  std::deque<Pending>           pending_;
  unsigned                      checks_ = 0;
  unsigned                      errors_ = 0;
  unsigned                      resets_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  unsigned passed = 0;
  unsigned failed = 0;
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  const bool known = context->commandArgsPlusMatch("known")[0] != '\0';

  // +list prints the case names, +test=NAME runs that case alone
  const bool list = context->commandArgsPlusMatch("list")[0] != '\0';
  const char* only_arg = context->commandArgsPlusMatch("test=");
  const std::string only = only_arg[0] ? only_arg + 6 : "";
  bool found = only.empty();
  for (const Profile& profile : kProfiles) {
    if (list) {
      if (profile.known == known) std::printf("%s\n", profile.name);
      continue;
    }
    if (!only.empty() && only != profile.name) continue;
    if (profile.known != known) continue;
    found = true;
    bool ok;
    {
      Bench bench(context.get(), profile);
      ok = bench.run();
    }
    context->gotError(false);
    if (ok) {
      passed++;
    } else {
      failed++;
      std::printf("FAIL %s\n", profile.name);
    }
  }
  if (list) return 0;
  if (!found) {
    std::printf("FAIL %s (no such case)\n", only.c_str());
    failed++;
  }
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? EXIT_SUCCESS : EXIT_FAILURE;
}
