// ============================================================================
// test_vec_attn.cpp : attention block step against the model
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

#include "Vgn_pu_vec_attn.h"
#include "gn_attention.h"
#include "gn_fp.h"
#include "gn_vector.h"
#include "verilated.h"

namespace {

// ============================================================================
// Settings
// ============================================================================

constexpr unsigned kHeads       = 8;
constexpr unsigned kLanes       = 16;
constexpr unsigned kDim         = 128;
constexpr unsigned kBlock       = 256;
constexpr unsigned kChunks      = kDim / kLanes;
constexpr unsigned kScoreBits   = 64;
constexpr unsigned kTokenBits   = 16;
constexpr unsigned kResetCycles = 4;
constexpr uint64_t kWaitLimit   = 20000;
constexpr unsigned kMaxReports  = 10;
constexpr unsigned kRandomCases = 40;
constexpr unsigned kBufRows     = 256;
constexpr unsigned kBufBanks    = 8;
constexpr unsigned kWordBytes   = 32;
constexpr unsigned kWordTokens  = 32;
constexpr unsigned kSlotRows    = 8;
constexpr unsigned kCountBits   = 4;

using Wide512  = VlWide<16>;
using Wide1024 = VlWide<32>;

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
// Cases
// ============================================================================

enum class Data {
  kRandom,     // codes of moderate magnitude
  kTied,       // K rows repeat, so maxima tie
  kGrow,       // K grows block by block, alpha steps
  kShrink,     // K shrinks block by block, beta steps
  kJump,       // one block far above the rest
  kSaturate,   // 0x7E, 0xFE, 0x7F, 0xFF and 0x80 among the codes
  kRepeat,     // every block repeats the K rows of block 0, so alpha is 1
};

enum class Abort { kNone, kClear, kReset };

struct Case {
  const char*           name;
  uint64_t              seed;
  unsigned              heads;
  unsigned              ctx;
  Data                  data;
  float                 scale;
  float                 v_scale;
  gn::VecFmt            fmt;
  float                 out_scale;
  std::vector<uint32_t> lengths;  // empty without LEN_EN
  double                gap;      // idle cycle between issues
  int                   abort_block;  // cut a first run short in the pass of this block
  Abort                 abort = Abort::kNone;
};

const float kScale = 0.0883883476f;

const std::vector<Case> kCases = {
    {"ctx_1", 0xA101, 1, 1, Data::kRandom, kScale, 1.0f, gn::VecFmt::kFp32, 0.0f, {}, 0.0, -1},
    {"ctx_255_heads_3", 0xA102, 3, 255, Data::kRandom, kScale, 0.5f, gn::VecFmt::kFp32, 0.0f, {}, 0.1, -1},
    {"ctx_256_heads_8", 0xA103, 8, 256, Data::kRandom, kScale, 1.0f, gn::VecFmt::kFp32, 0.0f, {}, 0.0, -1},
    {"ctx_257_heads_8", 0xA104, 8, 257, Data::kRandom, kScale, 2.0f, gn::VecFmt::kBf16, 0.0f, {}, 0.2, -1},
    {"ctx_1000_heads_3", 0xA105, 3, 1000, Data::kRandom, kScale, 1.0f, gn::VecFmt::kFp32, 0.0f, {}, 0.1, -1},
    {"lengths", 0xA106, 8, 700, Data::kRandom, kScale, 1.0f, gn::VecFmt::kFp32, 0.0f,
     {0, 1, 255, 256, 257, 699, 700, 0xFFFFFFFFu}, 0.1, -1},
    {"lengths_one_valid", 0xA107, 8, 513, Data::kRandom, kScale, 0.75f, gn::VecFmt::kFp32, 0.0f,
     {1, 1, 0, 1, 1, 0, 1, 1}, 0.0, -1},
    {"tied_maxima", 0xA108, 8, 600, Data::kTied, kScale, 1.0f, gn::VecFmt::kFp32, 0.0f, {}, 0.1, -1},
    {"huge_scale", 0xA109, 8, 600, Data::kRandom, 3.0e38f, 1.0f, gn::VecFmt::kFp32, 0.0f, {}, 0.1, -1},
    {"huge_scale_tied", 0xA10A, 5, 520, Data::kTied, 3.4e38f, 1.0f, gn::VecFmt::kFp32, 0.0f, {}, 0.0, -1},
    {"alpha_steps", 0xA10B, 8, 1200, Data::kGrow, kScale, 1.0f, gn::VecFmt::kFp32, 0.0f, {}, 0.1, -1},
    {"beta_steps", 0xA10C, 8, 1200, Data::kShrink, kScale, 1.0f, gn::VecFmt::kFp32, 0.0f, {}, 0.1, -1},
    {"alpha_zero", 0xA10D, 8, 900, Data::kGrow, 40.0f, 1.0f, gn::VecFmt::kFp32, 0.0f, {}, 0.0, -1},
    {"beta_zero", 0xA10E, 8, 900, Data::kShrink, 40.0f, 1.0f, gn::VecFmt::kFp32, 0.0f, {}, 0.0, -1},
    {"jump_block", 0xA10F, 8, 1100, Data::kJump, 2.0f, 1.0f, gn::VecFmt::kFp32, 0.0f, {}, 0.1, -1},
    {"fp8_saturation", 0xA110, 8, 520, Data::kSaturate, kScale, 1.0f, gn::VecFmt::kFp8, 1.0f, {}, 0.1, -1},
    {"fp8_out_clip", 0xA111, 8, 300, Data::kRandom, kScale, 1.0f, gn::VecFmt::kFp8, 1.0e6f, {}, 0.0, -1},
    {"int8_out", 0xA112, 6, 300, Data::kRandom, kScale, 1.0f, gn::VecFmt::kInt8, 0.05f,
     {300, 10, 0, 299, 1, 77}, 0.1, -1},
    {"int8_out_clip", 0xA113, 8, 260, Data::kSaturate, kScale, 1.0f, gn::VecFmt::kInt8, 1.0e4f, {}, 0.0, -1},
    {"bf16_small_vscale", 0xA114, 8, 300, Data::kRandom, kScale, 1.0e-30f, gn::VecFmt::kBf16, 0.0f, {},
     0.1, -1},
    {"clear_then_rerun", 0xA115, 8, 1024, Data::kRandom, kScale, 1.0f, gn::VecFmt::kFp32, 0.0f, {}, 0.1, 2,
     Abort::kClear},
    {"reset_then_rerun", 0xA117, 8, 1024, Data::kRandom, kScale, 1.0f, gn::VecFmt::kFp32, 0.0f, {}, 0.1, 1,
     Abort::kReset},
    {"alpha_one", 0xA118, 8, 1100, Data::kRepeat, kScale, 1.0f, gn::VecFmt::kFp32, 0.0f, {}, 0.1, -1},
    {"ctx_4096_heads_8", 0xA116, 8, 4096, Data::kRandom, kScale, 1.0f, gn::VecFmt::kFp32, 0.0f, {}, 0.0, -1},
};

// random shapes, lengths, scales and formats on a fixed seed
std::vector<Case> random_cases(unsigned count) {
  static std::vector<std::string> names;
  std::mt19937_64                 rng(0xA1F0);
  auto below = [&](unsigned n) { return static_cast<unsigned>(rng() % n); };
  auto unit  = [&]() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); };
  std::vector<Case> cases;
  names.reserve(count);
  for (unsigned index = 0; index < count; index++) {
    names.push_back("random_" + std::to_string(index));
    Case c{};
    c.name    = names.back().c_str();
    c.seed    = rng();
    c.heads   = 1 + below(8);
    c.ctx     = 1 + below(2000);
    c.data    = static_cast<Data>(below(7));
    c.scale   = below(10) == 0 ? 3.0e38f : static_cast<float>(std::exp(unit() * 14.0 - 7.0));
    c.v_scale = static_cast<float>((below(2) ? -1.0 : 1.0) * std::exp(unit() * 20.0 - 10.0));
    c.fmt     = static_cast<gn::VecFmt>(below(4));
    c.out_scale =
        (c.fmt == gn::VecFmt::kFp8 || c.fmt == gn::VecFmt::kInt8) ? static_cast<float>(std::exp(unit() * 10.0 - 5.0))
                                                                    : 0.0f;
    if (below(2)) {
      for (unsigned h = 0; h < c.heads; h++) {
        const unsigned pick = below(5);
        c.lengths.push_back(pick == 0 ? 0 : (pick == 1 ? 0xFFFFFFFFu : below(c.ctx + 1)));
      }
    }
    c.gap         = unit() * 0.3;
    c.abort_block = -1;
    cases.push_back(c);
  }
  return cases;
}

// ============================================================================
// Operands
// ============================================================================

class Operands {
 public:
  Operands(const Case& c, std::mt19937_64& rng) : case_(c), rng_(rng) {
    q.resize(kHeads * kDim);
    k.resize(static_cast<size_t>(round_ctx()) * kDim);
    v.resize(static_cast<size_t>(round_ctx()) * kDim);
    for (auto& code : q) code = code_of(0);
    for (unsigned t = 0; t < round_ctx(); t++) {
      const int bias = k_bias(t);
      for (unsigned i = 0; i < kDim; i++) {
        k[static_cast<size_t>(t) * kDim + i] = code_of(bias);
        v[static_cast<size_t>(t) * kDim + i] = code_of(0);
      }
    }
    if (case_.data == Data::kRepeat) {
      for (unsigned t = kBlock; t < round_ctx(); t++) {
        std::copy_n(&k[static_cast<size_t>(t % kBlock) * kDim], kDim, &k[static_cast<size_t>(t) * kDim]);
      }
    }
    if (case_.data == Data::kTied) {
      // every token of a run of 5 repeats the first row of the run
      for (unsigned t = 0; t < round_ctx(); t++) {
        if (t % 5 != 0) {
          std::copy_n(&k[static_cast<size_t>(t - t % 5) * kDim], kDim, &k[static_cast<size_t>(t) * kDim]);
        }
      }
    }
    lengths.assign(kHeads, 0);
    for (unsigned h = 0; h < case_.heads; h++) {
      lengths[h] = case_.lengths.empty() ? case_.ctx : case_.lengths[h];
    }
  }

  unsigned round_ctx() const { return (case_.ctx + 1) / 2 * 2; }

  int64_t score(unsigned h, unsigned t) const {
    int64_t sum = 0;
    for (unsigned i = 0; i < kDim; i++) {
      sum += static_cast<int64_t>(gn::fp8_operand_units(q[h * kDim + i])) *
             gn::fp8_operand_units(k[static_cast<size_t>(t) * kDim + i]);
    }
    return sum;
  }

  std::vector<uint8_t>  q;
  std::vector<uint8_t>  k;
  std::vector<uint8_t>  v;
  std::vector<uint32_t> lengths;

 private:
  // exponent offset of the K codes of a token
  int k_bias(unsigned t) const {
    const int block = static_cast<int>(t / kBlock);
    switch (case_.data) {
      case Data::kGrow: return std::min(block, 5);
      case Data::kShrink: return std::max(0, 5 - block);
      case Data::kJump: return block == 2 ? 6 : 0;
      default: return 0;
    }
  }

  uint8_t code_of(int bias) {
    if (case_.data == Data::kSaturate && std::uniform_int_distribution<int>(0, 7)(rng_) == 0) {
      static const uint8_t kSpecial[] = {0x7E, 0xFE, 0x7F, 0xFF, 0x80};
      return kSpecial[std::uniform_int_distribution<int>(0, 4)(rng_)];
    }
    const int exponent = std::uniform_int_distribution<int>(3, 8)(rng_) + bias;
    const int mantissa = std::uniform_int_distribution<int>(0, 7)(rng_);
    const int sign     = std::uniform_int_distribution<int>(0, 1)(rng_);
    return static_cast<uint8_t>((sign << 7) | (std::min(exponent, 15) << 3) | mantissa);
  }

  const Case&      case_;
  std::mt19937_64& rng_;
};

// ============================================================================
// Testbench
// ============================================================================

class Bench {
 public:
  Bench() : dut_(std::make_unique<Vgn_pu_vec_attn>()) {}

  void reset() {
    idle_inputs();
    dut_->rst_ni = 0;
    for (unsigned i = 0; i < kResetCycles; i++) tick();
    dut_->rst_ni = 1;
    tick();
  }

  // one case, returns the number of mismatches
  unsigned run(const Case& c) {
    std::mt19937_64 rng(c.seed);
    Operands        ops(c, rng);
    errors_ = 0;
    if (c.abort != Abort::kNone) {
      // a partial run with other scores, cut short by a clear
      Operands other(c, rng);
      execute(c, other, rng, c.abort_block);
    }
    execute(c, ops, rng, -1);
    check_result(c, ops);
    return errors_;
  }

  uint64_t cycles() const { return cycle_; }

 private:
  // ==========================================================================
  // Clock and monitors
  // ==========================================================================

  void tick() {
    dut_->clk_i = 0;
    dut_->eval();
    if (dut_->rst_ni) {
      buffer_port();
      array_reads();
      dut_->eval();
    }
    dut_->clk_i = 1;
    dut_->eval();
    cycle_++;
    if (!dut_->rst_ni) return;
    for (unsigned s = 0; s < 2; s++) {
      if ((dut_->score_done_o >> s) & 1u) score_done_[s] = true;
    }
    if (pv_active_ && !first_word_seen_ && ((dut_->p_words_o >> (kCountBits * pv_slot_)) & 0xFu) != 0) {
      first_word_seen_ = true;
      lat_.first_word  = std::max(lat_.first_word, cycle_ - pass_start_);
    }
    if (!step_seen_ && ((dut_->update_valid_o >> pv_slot_) & 1u)) {
      step_seen_ = true;
      lat_.step  = std::max(lat_.step, cycle_ - pass_end_);
    }
    if (dut_->p_valid_o) {
      std::vector<uint8_t> codes(kLanes);
      for (unsigned l = 0; l < kLanes; l++) codes[l] = static_cast<uint8_t>(get_bits(dut_->p_o, 8 * l, 8));
      p_out_.push_back(codes);
    }
    if (dut_->comb_valid_o) {
      comb_count_++;
      if (dut_->comb_write_o) {
        const unsigned tag = dut_->comb_tag_o;
        for (unsigned l = 0; l < kLanes; l++) {
          running_[(tag / kChunks) * kDim + (tag % kChunks) * kLanes + l] =
              static_cast<uint32_t>(get_bits(dut_->comb_out_o, 32 * l, 32));
        }
      }
    }
    if (dut_->final_valid_o) {
      const unsigned tag = dut_->final_tag_o;
      for (unsigned l = 0; l < kLanes; l++) {
        codes_[(tag / kChunks) * kDim + (tag % kChunks) * kLanes + l] =
            static_cast<uint32_t>(get_bits(dut_->final_code_o, 32 * l, 32));
      }
      final_count_++;
    }
  }

  // ==========================================================================
  // Activation buffer and array reads of P
  // ==========================================================================

  bool coin(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(bench_rng_) < p; }

  void buffer_port() {
    const bool ready      = !coin(busy_);
    dut_->p_req_ready_i   = ready;
    if (!(ready && dut_->p_req_valid_o)) return;
    const unsigned row   = dut_->p_req_row_o;
    const unsigned banks = dut_->p_req_banks_o;
    unsigned       bank  = 0;
    while (bank < kBufBanks && !((banks >> bank) & 1u)) bank++;
    if (bank == kBufBanks || banks != (1u << bank) || dut_->p_req_lanes_o != (0xFu << (4 * bank)) ||
        row < base_row_ || row >= base_row_ + 2 * kSlotRows) {
      report("P write", 0, row, banks, 0xFu << (4 * bank), dut_->p_req_lanes_o);
      return;
    }
    for (unsigned i = 0; i < kWordBytes; i++) {
      buffer_[(row * kBufBanks + bank) * kWordBytes + i] =
          static_cast<uint8_t>(get_bits(dut_->p_req_wdata_o, 256 * bank + 8 * i, 8));
    }
    writes_++;
  }

  // PV steps take two tokens of every head once their word is written
  void array_reads() {
    dut_->p_read_i    = 0;
    dut_->p_release_i = 0;
    if (!pv_active_) return;
    if (pv_pair_ == pv_pairs_) {
      if (coin(0.5)) return;
      dut_->p_release_i = 1u << pv_slot_;
      pv_active_        = false;
      return;
    }
    const unsigned word  = 2 * pv_pair_ / kWordTokens;
    const unsigned words = (dut_->p_words_o >> (kCountBits * pv_slot_)) & 0xFu;
    if (words <= word || coin(read_gap_)) return;
    dut_->p_read_i      = 1;
    dut_->p_read_slot_i = pv_slot_;
    dut_->p_read_word_i = word;
    for (unsigned h = 0; h < kHeads; h++) {
      const unsigned row = base_row_ + pv_slot_ * kSlotRows + h;
      for (unsigned k = 0; k < 2; k++) {
        const unsigned t = 2 * pv_pair_ + k;
        pv_codes_[pv_block_][h * kBlock + t] =
            buffer_[(row * kBufBanks + t / kWordTokens) * kWordBytes + t % kWordTokens];
      }
    }
    pv_pair_++;
  }

  void idle_inputs() {
    dut_->p_req_ready_i    = 0;
    dut_->p_read_i         = 0;
    dut_->p_release_i      = 0;
    dut_->clear_i          = 0;
    dut_->score_valid_i    = 0;
    dut_->pass_valid_i     = 0;
    dut_->comb_valid_i     = 0;
    dut_->update_release_i = 0;
    dut_->final_start_i    = 0;
    dut_->final_valid_i    = 0;
  }

  template <typename Ready>
  void wait_for(Ready ready, const char* what) {
    uint64_t waited = 0;
    while (!ready()) {
      tick();
      if (++waited > kWaitLimit) {
        std::printf("    watchdog: no %s after %" PRIu64 " cycles\n", what, waited);
        std::exit(1);
      }
    }
  }

  void gaps(std::mt19937_64& rng, double gap) {
    while (std::uniform_real_distribution<double>(0.0, 1.0)(rng) < gap) tick();
  }

  // ==========================================================================
  // Schedule: S(0) P(0), then S(b) P(b) C(b - 1), then C(NB - 1) and the end
  // ==========================================================================

  void execute(const Case& c, const Operands& ops, std::mt19937_64& rng, int abort_block) {
    const unsigned blocks = (c.ctx + kBlock - 1) / kBlock;
    pv_active_            = false;
    bench_rng_.seed(rng());
    configure(c, ops);
    dut_->clear_i = 1;
    tick();
    dut_->clear_i = 0;
    running_.assign(kHeads * kDim, 0);
    for (auto& word : running_) word = static_cast<uint32_t>(rng()) | 0x7F800000u;
    codes_.assign(kHeads * kDim, 0xDEADBEEFu);
    p_codes_.assign(blocks, {});
    pv_codes_.assign(blocks, std::vector<uint8_t>(kHeads * kBlock, 0xEE));
    buffer_.assign(kBufRows * kBufBanks * kWordBytes, 0xEE);

    steps_ = Steps{};
    lat_   = Latency{};
    step_seen_ = first_word_seen_ = true;
    head_empty_.assign(kHeads, true);
    head_max_.assign(kHeads, 0);
    score_done_[0] = score_done_[1] = false;
    for (unsigned b = 0; b < blocks; b++) {
      scores(c, ops, b, rng);
      if (!pass(c, ops, b, rng, c.abort != Abort::kNone && abort_block == static_cast<int>(b))) {
        // the clear of the aborted command lands in the middle of the pass
        for (unsigned i = 0; i < 30; i++) tick();
        return;
      }
      if (b > 0) combine(c, ops, b - 1, rng);
    }
    combine(c, ops, blocks - 1, rng);
    finish(c, rng);
  }

  void configure(const Case& c, const Operands& ops) {
    base_row_          = static_cast<unsigned>(bench_rng_() % (kBufRows - 2 * kSlotRows + 1));
    busy_              = 3 * c.gap;
    read_gap_          = c.gap;
    dut_->p_base_row_i = base_row_;
    dut_->scale_i     = gn::float_bits(c.scale);
    dut_->v_scale_i   = gn::float_bits(c.v_scale);
    dut_->out_scale_i = gn::float_bits(c.out_scale);
    dut_->ofmt_i      = static_cast<uint8_t>(c.fmt);
    for (unsigned h = 0; h < kHeads; h++) {
      put_bits(dut_->length_i, kTokenBits * h, kTokenBits, std::min(ops.lengths[h], c.ctx));
    }
  }

  void scores(const Case& c, const Operands& ops, unsigned b, std::mt19937_64& rng) {
    const unsigned first = b * kBlock;
    const unsigned last  = std::min(first + kBlock, c.ctx) - 1;
    score_done_[b % 2]   = false;
    for (unsigned t = first; t <= last; t++) {
      gaps(rng, c.gap);
      dut_->score_valid_i = 1;
      dut_->score_first_i = t == first;
      dut_->score_last_i  = t == last;
      dut_->score_slot_i  = b % 2;
      dut_->score_token_i = t;
      for (unsigned h = 0; h < kHeads; h++) {
        const int64_t value = h < c.heads ? ops.score(h, t) : static_cast<int64_t>(rng() >> 20);
        put_bits(dut_->score_i, kScoreBits * h, kScoreBits, static_cast<uint64_t>(value));
      }
      tick();
      dut_->score_valid_i = 0;
    }
    wait_for([&] { return score_done_[b % 2]; }, "block maximum");
  }

  bool pass(const Case& c, const Operands& ops, unsigned b, std::mt19937_64& rng, bool abort) {
    const unsigned first = b * kBlock;
    const unsigned end   = std::min(first + kBlock, c.ctx);
    const unsigned pairs = (end - first + 1) / 2;
    wait_for([&] { return dut_->pass_ready_o && ((dut_->p_free_o >> (b % 2)) & 1u) && !pv_active_; },
             "pass ready");
    p_out_.clear();
    pv_active_ = true;
    pv_block_  = b;
    pv_slot_   = b % 2;
    pv_pair_   = 0;
    pv_pairs_  = pairs;
    for (unsigned pair = 0; pair < pairs; pair++) {
      gaps(rng, c.gap);
      wait_for([&] { return dut_->pass_space_o != 0; }, "P word space");
      if (abort && pair == pairs / 2) {
        if (c.abort == Abort::kReset) {
          idle_inputs();
          reset();
        } else {
          dut_->clear_i = 1;
          tick();
          dut_->clear_i = 0;
        }
        return false;
      }
      const unsigned token = first + 2 * pair;
      if (pair == 0) {
        pass_start_      = cycle_;
        first_word_seen_ = false;
        step_seen_       = false;
      }
      if (pair == pairs - 1) pass_end_ = cycle_;
      dut_->pass_valid_i   = 1;
      dut_->pass_first_i   = pair == 0;
      dut_->pass_last_i    = pair == pairs - 1;
      dut_->pass_slot_i    = b % 2;
      dut_->pass_token_i   = token;
      for (unsigned l = 0; l < kLanes; l++) {
        const unsigned h = l % kHeads;
        const unsigned t = token + l / kHeads;
        // tokens past CTX and heads past HEADS carry garbage
        const int64_t value = (h < c.heads && t < c.ctx) ? ops.score(h, t) : static_cast<int64_t>(rng());
        put_bits(dut_->pass_score_i, kScoreBits * l, kScoreBits, static_cast<uint64_t>(value));
      }
      tick();
      dut_->pass_valid_i = 0;
    }
    wait_for([&] { return p_out_.size() == pairs; }, "P values");
    check_p(c, ops, b);
    return true;
  }

  // P of the block against the model's functions
  void check_p(const Case& c, const Operands& ops, unsigned b) {
    const unsigned first = b * kBlock;
    const unsigned end   = std::min(first + kBlock, c.ctx);
    auto&          codes = p_codes_[b];
    codes.assign(kHeads * kBlock, 0);
    for (unsigned h = 0; h < kHeads; h++) {
      const unsigned valid = h < c.heads ? std::min(ops.lengths[h], c.ctx) : 0;
      int64_t        max   = INT64_MIN;
      for (unsigned t = first; t < std::min(end, valid); t++) max = std::max(max, ops.score(h, t));
      if (h < c.heads) count_step(c, h, first < valid, max);
      for (unsigned t = first; t < first + 2 * p_out_.size(); t++) {
        const uint8_t got    = p_out_[(t - first) / 2][((t - first) % 2) * kHeads + h];
        uint8_t       expect = 0;
        if (t < valid && t < end) {
          const float x = gn::fp32_from_fixed(ops.score(h, t) - max, -18);
          const float e = gn::vec_exp(x * c.scale);
          expect        = static_cast<uint8_t>(gn::vec_encode(e, gn::VecFmt::kFp8, 256.0f));
        }
        if (got != expect) report("P", b, h, t, expect, got);
        if (t < end) codes[h * kBlock + (t - first)] = got;
      }
    }
  }

  // which update of section 9.1.3 the block applies, from the scores alone
  void count_step(const Case& c, unsigned h, bool any, int64_t block_max) {
    if (!any) {
      steps_.keep++;
      return;
    }
    if (head_empty_[h]) {
      steps_.first++;
      head_empty_[h] = false;
      head_max_[h]   = block_max;
      return;
    }
    const bool  grows  = block_max >= head_max_[h];
    const float factor = gn::vec_exp(
        gn::fp32_from_fixed(grows ? head_max_[h] - block_max : block_max - head_max_[h], -18) * c.scale);
    if (grows) {
      steps_.alpha++;
      steps_.alpha_zero += factor == 0.0f;
      steps_.alpha_one += factor == 1.0f;
      head_max_[h] = block_max;
    } else {
      steps_.beta++;
      steps_.beta_zero += factor == 0.0f;
    }
  }

 public:
  struct Steps {
    unsigned first      = 0;
    unsigned alpha      = 0;
    unsigned alpha_zero = 0;
    unsigned alpha_one  = 0;
    unsigned beta       = 0;
    unsigned beta_zero  = 0;
    unsigned keep       = 0;
  };

  const Steps& steps() const { return steps_; }

  // cycles, the largest over the blocks of a case
  struct Latency {
    uint64_t first_word = 0;  // pass start to the first P word of every head
    uint64_t step       = 0;  // last pass issue to the block step
    uint64_t weights    = 0;  // final start to the output weights
    uint64_t output     = 0;  // last output issue to its codes
  };

  const Latency& latency() const { return lat_; }

 private:
  void combine(const Case& c, const Operands& ops, unsigned b, std::mt19937_64& rng) {
    const unsigned first = b * kBlock;
    const unsigned end   = std::min(first + kBlock, c.ctx);
    wait_for([&] { return !pv_active_ || pv_block_ != b; }, "PV reads");
    for (unsigned h = 0; h < kHeads; h++) {
      for (unsigned t = 0; t < end - first; t++) {
        if (pv_codes_[b][h * kBlock + t] != p_codes_[b][h * kBlock + t]) {
          report("P word", b, h, first + t, p_codes_[b][h * kBlock + t], pv_codes_[b][h * kBlock + t]);
        }
      }
    }
    wait_for([&] { return ((dut_->update_valid_o >> (b % 2)) & 1u) != 0; }, "block step");
    comb_count_ = 0;
    for (unsigned h = 0; h < kHeads; h++) {
      for (unsigned chunk = 0; chunk < kChunks; chunk++) {
        gaps(rng, c.gap);
        dut_->comb_valid_i = 1;
        dut_->comb_slot_i  = b % 2;
        dut_->comb_head_i  = h;
        dut_->comb_tag_i   = h * kChunks + chunk;
        for (unsigned l = 0; l < kLanes; l++) {
          const unsigned j  = chunk * kLanes + l;
          int64_t        pv = 0;
          for (unsigned t = first; t < end; t++) {
            pv += static_cast<int64_t>(gn::fp8_operand_units(pv_codes_[b][h * kBlock + (t - first)])) *
                  gn::fp8_operand_units(ops.v[static_cast<size_t>(t) * kDim + j]);
          }
          put_bits(dut_->comb_pv_i, kScoreBits * l, kScoreBits, static_cast<uint64_t>(pv));
          put_bits(dut_->comb_out_i, 32 * l, 32, running_[h * kDim + j]);
        }
        tick();
        dut_->comb_valid_i = 0;
        // the next chunk of the same words reads what this one wrote only after it has landed
        if (chunk == kChunks - 1) wait_for([&] { return comb_count_ == (h + 1) * kChunks; }, "combine");
      }
    }
    dut_->update_release_i = 1u << (b % 2);
    tick();
    dut_->update_release_i = 0;
  }

  void finish(const Case& c, std::mt19937_64& rng) {
    wait_for([&] { return dut_->state_idle_o != 0; }, "idle state");
    dut_->final_start_i = 1;
    tick();
    dut_->final_start_i = 0;
    const uint64_t start = cycle_;
    wait_for([&] { return dut_->final_ready_o != 0; }, "output weights");
    lat_.weights = cycle_ - start;
    final_count_ = 0;
    for (unsigned h = 0; h < c.heads; h++) {
      for (unsigned chunk = 0; chunk < kChunks; chunk++) {
        gaps(rng, c.gap);
        dut_->final_valid_i = 1;
        dut_->final_head_i  = h;
        dut_->final_tag_i   = h * kChunks + chunk;
        for (unsigned l = 0; l < kLanes; l++) {
          put_bits(dut_->final_out_i, 32 * l, 32, running_[h * kDim + chunk * kLanes + l]);
        }
        tick();
        dut_->final_valid_i = 0;
      }
    }
    const uint64_t last = cycle_;
    wait_for([&] { return final_count_ == c.heads * kChunks; }, "output codes");
    lat_.output = cycle_ - last;
  }

  // ==========================================================================
  // Result against the model
  // ==========================================================================

  void check_result(const Case& c, const Operands& ops) {
    std::vector<uint8_t> q(ops.q.begin(), ops.q.begin() + c.heads * kDim);
    std::vector<uint8_t> k(ops.k.begin(), ops.k.begin() + static_cast<size_t>(c.ctx) * kDim);
    std::vector<uint8_t> v(ops.v.begin(), ops.v.begin() + static_cast<size_t>(c.ctx) * kDim);
    std::vector<bool>    empty;
    const std::vector<float> y =
        gn::attention_values(q, k, v, ops.lengths, c.heads, c.ctx, kBlock, c.scale, c.v_scale, empty);
    const uint32_t mask = gn::vec_out_size(c.fmt) == 4 ? 0xFFFFFFFFu : (1u << (8 * gn::vec_out_size(c.fmt))) - 1;
    for (unsigned h = 0; h < c.heads; h++) {
      for (unsigned j = 0; j < kDim; j++) {
        const uint32_t expect = empty[h] ? 0 : gn::vec_encode(y[h * kDim + j], c.fmt, c.out_scale) & mask;
        const uint32_t got    = codes_[h * kDim + j];
        if (got != expect) report("Y", 0, h, j, expect, got);
      }
    }
  }

  void report(const char* what, unsigned b, unsigned h, unsigned index, uint32_t expect, uint32_t got) {
    if (errors_ < kMaxReports) {
      std::printf("    %s mismatch block %u head %u index %u: expected 0x%08x got 0x%08x\n", what, b, h, index,
                  expect, got);
    }
    errors_++;
  }

  std::unique_ptr<Vgn_pu_vec_attn>  dut_;
  uint64_t                          cycle_       = 0;
  unsigned                          errors_      = 0;
  unsigned                          comb_count_  = 0;
  unsigned                          final_count_ = 0;
  bool                              score_done_[2]{};
  std::deque<std::vector<uint8_t>>  p_out_;
  std::vector<std::vector<uint8_t>> p_codes_;
  std::vector<uint32_t>             running_;
  std::vector<uint32_t>             codes_;
  Steps                             steps_;
  std::vector<bool>                 head_empty_;
  std::vector<int64_t>              head_max_;
  std::mt19937_64                   bench_rng_;
  Latency                           lat_;
  uint64_t                          pass_start_      = 0;
  uint64_t                          pass_end_        = 0;
  bool                              first_word_seen_ = true;
  bool                              step_seen_       = true;
  double                            busy_     = 0.0;
  double                            read_gap_ = 0.0;
  unsigned                          base_row_ = 0;
  unsigned                          writes_   = 0;
  std::vector<uint8_t>              buffer_;
  std::vector<std::vector<uint8_t>> pv_codes_;
  bool                              pv_active_ = false;
  unsigned                          pv_block_  = 0;
  unsigned                          pv_slot_   = 0;
  unsigned                          pv_pair_   = 0;
  unsigned                          pv_pairs_  = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const char* only = Verilated::commandArgsPlusMatch("case=");
  std::string selected = (only && *only) ? std::string(only).substr(6) : "";

  Bench bench;
  bench.reset();
  unsigned failed = 0;
  unsigned ran    = 0;
  std::vector<Case> cases = kCases;
  for (const Case& c : random_cases(kRandomCases)) cases.push_back(c);
  for (const Case& c : cases) {
    if (!selected.empty() && selected != c.name) continue;
    const uint64_t start  = bench.cycles();
    const unsigned errors = bench.run(c);
    ran++;
    const Bench::Steps& steps = bench.steps();
    std::printf("%-22s %s  %6" PRIu64 " cycles, %u mismatches, steps first %u alpha %u (zero %u, one %u) "
                "beta %u (zero %u) keep %u\n",
                c.name, errors ? "FAIL" : "pass", bench.cycles() - start, errors, steps.first, steps.alpha,
                steps.alpha_zero, steps.alpha_one, steps.beta, steps.beta_zero, steps.keep);
    const Bench::Latency& lat = bench.latency();
    std::printf("%-22s latency: first P word %" PRIu64 ", step %" PRIu64 ", weights %" PRIu64 ", output %" PRIu64
                "\n",
                "", lat.first_word, lat.step, lat.weights, lat.output);
    if (errors) failed++;
  }
  if (ran == 0) {
    std::printf("no case named %s\n", selected.c_str());
    return 1;
  }
  std::printf("test-vec-attn: %u of %u cases failed\n", failed, ran);
  std::printf("%u passed, %u failed\n", ran - failed, failed);
  return failed ? 1 : 0;
}
