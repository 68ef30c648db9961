// ============================================================================
// tb_array.cpp : gn_array unit testbench against a GEMM tile model
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <tuple>
#include <vector>

#include "Vgn_array_harness.h"
#include "verilated.h"

#ifndef DIM
#error "DIM must match the harness Dim parameter"
#endif

static constexpr int kDim = DIM;
static constexpr int kGroups = 4;
static constexpr int kShapeQuarter = 0;
static constexpr int kShapeHalf = 1;
static constexpr int kShapeFull = 2;

// ============================================================================
// Numeric model
// ============================================================================

// Exact operand value in units of 2^-9 (FP8) or 1 (INT8).
static int64_t decode(uint8_t code, bool fp8) {
  if (!fp8) return static_cast<int8_t>(code);
  const int sign = code >> 7;
  const int exponent = (code >> 3) & 0xF;
  const int mantissa = code & 7;
  if (exponent == 15 && mantissa == 7) return 0;
  double value;
  if (exponent == 0)
    value = mantissa / 8.0 * std::ldexp(1.0, -6);
  else
    value = (1.0 + mantissa / 8.0) * std::ldexp(1.0, exponent - 7);
  if (sign) value = -value;
  const double scaled = value * 512.0;
  const int64_t whole = static_cast<int64_t>(std::llround(scaled));
  if (static_cast<double>(whole) != scaled) {
    std::fprintf(stderr, "model: FP8 code %02x is not a whole number of 2^-9\n", code);
    std::exit(2);
  }
  return whole;
}

static int rows_of(int shape) {
  return shape == kShapeQuarter ? kDim / 4 : shape == kShapeHalf ? kDim / 2 : kDim;
}

static int delta_rows(int old_shape, int new_shape) {
  // largest drop of a row's position inside its group
  int worst = 0;
  for (int row = 0; row < kDim; row++) {
    const int drop = row % rows_of(old_shape) - row % rows_of(new_shape);
    if (drop > worst) worst = drop;
  }
  return worst;
}

struct Step {
  int shape = kShapeFull;
  bool is_mode = false;
  bool fp8 = false;
  bool first = false;
  bool last = false;
  uint16_t tag = 0;
  std::vector<uint8_t> w = std::vector<uint8_t>(kGroups * kDim);
  std::vector<uint8_t> a = std::vector<uint8_t>(kDim);
  int loads_before = 0;  // stationary loads accepted before this step is offered
  int bubble = 0;        // idle cycles before this step is offered
};

struct Load {
  std::vector<uint8_t> bytes = std::vector<uint8_t>(kDim);
  int after_step = -1;  // step index that must be accepted first
};

using OsKey = std::tuple<uint16_t, int, int>;

struct Expected {
  std::vector<int64_t> lanes;
  int rows = 0;
  uint64_t due = 0;
};

// Transaction-level model of the array contract, fed with accepted transfers.
class Model {
 public:
  void reset() {
    os_acc_.clear();
    is_queue_.clear();
    os_beats_.clear();
  }

  void load(const Load& load) {
    for (int row = 0; row < kDim; row++) {
      for (int col = kDim - 1; col > 0; col--) shadow_[row][col] = shadow_[row][col - 1];
      shadow_[row][0] = load.bytes[row];
    }
  }

  void step(const Step& step, uint64_t cycle) {
    const int rows = rows_of(step.shape);
    const int groups = kDim / rows;
    const int cols = groups * kDim;
    if (step.is_mode) {
      if (step.first) stationary_ = shadow_;
      Expected result;
      result.rows = rows;
      result.due = cycle;
      result.lanes.assign(kDim, 0);
      for (int m = 0; m < rows; m++) {
        int64_t sum = 0;
        for (int g = 0; g < groups; g++) {
          for (int c = 0; c < kDim; c++) {
            sum += decode(stationary_[g * rows + m][c], step.fp8) *
                   decode(step.w[g * kDim + c], step.fp8);
          }
        }
        result.lanes[m] = sum;
      }
      is_queue_.push_back(std::make_pair(step.tag, result));
      return;
    }
    if (step.first) os_acc_.assign(static_cast<size_t>(rows) * cols, 0);
    if (os_acc_.size() != static_cast<size_t>(rows) * cols) {
      std::fprintf(stderr, "stimulus: OS tile without a first step\n");
      std::exit(2);
    }
    for (int m = 0; m < rows; m++) {
      for (int n = 0; n < cols; n++) {
        os_acc_[m * cols + n] += decode(step.a[m], step.fp8) * decode(step.w[n], step.fp8);
      }
    }
    if (step.last) {
      for (int m = 0; m < rows; m++) {
        for (int g = 0; g < groups; g++) {
          Expected beat;
          beat.rows = kDim;
          beat.due = cycle;
          for (int c = 0; c < kDim; c++) beat.lanes.push_back(os_acc_[m * cols + g * kDim + c]);
          os_beats_[OsKey(step.tag, m, g * kDim)] = beat;
        }
      }
    }
  }

  std::deque<std::pair<uint16_t, Expected>> is_queue_;
  std::map<OsKey, Expected> os_beats_;
  std::vector<int64_t> os_acc_;

 private:
  std::vector<std::vector<uint8_t>> shadow_ =
      std::vector<std::vector<uint8_t>>(kDim, std::vector<uint8_t>(kDim, 0));
  std::vector<std::vector<uint8_t>> stationary_ = shadow_;
};

// ============================================================================
// Signal access
// ============================================================================

template <std::size_t Words>
static void put_bytes(VlWide<Words>& signal, const std::vector<uint8_t>& bytes) {
  for (std::size_t word = 0; word < Words; word++) signal[word] = 0;
  for (std::size_t i = 0; i < bytes.size(); i++) signal[i / 4] |= uint32_t(bytes[i]) << (8 * (i % 4));
}

static void put_bytes(QData& signal, const std::vector<uint8_t>& bytes) {
  signal = 0;
  for (std::size_t i = 0; i < bytes.size(); i++) signal |= uint64_t(bytes[i]) << (8 * i);
}

template <std::size_t Words>
static int64_t lane64(const VlWide<Words>& signal, int lane) {
  return static_cast<int64_t>(uint64_t(signal[2 * lane]) | (uint64_t(signal[2 * lane + 1]) << 32));
}

// ============================================================================
// Harness
// ============================================================================

struct TestResult {
  int passed = 0;
  int failed = 0;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    // an assertion failure fails the test instead of aborting the run
    context_->fatalOnError(false);
    Verilated::threadContextp(context_.get());
    top_ = std::make_unique<Vgn_array_harness>(context_.get());
    reset(4);
  }

  ~Bench() { top_->final(); }

  std::mt19937& rng() { return rng_; }

  void reset(int cycles) {
    top_->rst_ni = 0;
    top_->step_valid_i = 0;
    top_->stat_valid_i = 0;
    top_->res_ready_i = 1;
    for (int i = 0; i < cycles; i++) {
      clock();
      if (top_->res_valid_o) fail("res_valid_o high in reset");
    }
    top_->rst_ni = 1;
    model_.reset();
    steps_.clear();
    loads_.clear();
    next_step_ = 0;
    next_load_ = 0;
    accepted_steps_ = 0;
    accepted_loads_ = 0;
    step_cycle_.clear();
    os_last_beat_.clear();
    is_result_cycle_.clear();
    bubble_left_ = -1;
  }

  void add_step(const Step& step) { steps_.push_back(step); }
  void add_load(const Load& load) { loads_.push_back(load); }
  int step_count() const { return static_cast<int>(steps_.size()); }
  int load_count() const { return static_cast<int>(loads_.size()); }

  // Drive everything queued, drain results and wait for idle_o.
  bool run(uint64_t watchdog, std::function<bool()> ready_policy = nullptr) {
    const uint64_t limit = cycle_ + watchdog;
    uint64_t idle_cycles = 0;
    while (cycle_ < limit) {
      drive(ready_policy);
      top_->clk_i = 0;
      top_->eval();
      sample();
      top_->clk_i = 1;
      top_->eval();
      retire();
      cycle_++;
      if (!assertions_hold()) return false;
      const bool done = next_step_ == steps_.size() && next_load_ == loads_.size() &&
                        model_.is_queue_.empty() && model_.os_beats_.empty();
      idle_cycles = (done && top_->idle_o) ? idle_cycles + 1 : 0;
      if (idle_cycles >= 2) return true;
    }
    fail("cycle watchdog expired");
    std::fprintf(stderr, "  steps %zu/%zu loads %zu/%zu IS left %zu OS left %zu\n", next_step_,
                 steps_.size(), next_load_, loads_.size(), model_.is_queue_.size(),
                 model_.os_beats_.size());
    return false;
  }

  // Run a fixed number of cycles without waiting for completion.
  void run_cycles(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) {
      drive(nullptr);
      top_->clk_i = 0;
      top_->eval();
      sample();
      top_->clk_i = 1;
      top_->eval();
      retire();
      cycle_++;
      if (!assertions_hold()) return;
    }
  }

  void fail(const std::string& what) {
    errors_++;
    if (errors_ <= 20) std::fprintf(stderr, "  cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
  }

  bool assertions_hold() {
    if (!context_->gotError()) return true;
    fail("RTL assertion failed");
    context_->gotError(false);
    context_->gotFinish(false);
    return false;
  }

  int errors() const { return errors_; }
  uint64_t checked() const { return checked_; }
  int64_t largest() const { return largest_; }
  void clear_errors() { errors_ = 0; }
  bool idle() const { return top_->idle_o; }

  std::vector<uint64_t> step_cycle_;
  std::map<uint16_t, uint64_t> os_last_beat_;
  std::map<uint16_t, uint64_t> is_result_cycle_;

 private:
  void clock() {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
    cycle_++;
  }

  void drive(const std::function<bool()>& ready_policy) {
    // steps
    if (!top_->step_valid_i && next_step_ < steps_.size()) {
      const Step& step = steps_[next_step_];
      if (bubble_left_ < 0) bubble_left_ = step.bubble;
      if (bubble_left_ > 0) {
        bubble_left_--;
      } else if (accepted_loads_ >= step.loads_before) {
        top_->step_valid_i = 1;
        top_->step_shape_i = step.shape;
        top_->step_is_mode_i = step.is_mode;
        top_->step_fp8_i = step.fp8;
        top_->step_first_i = step.first;
        top_->step_last_i = step.last;
        top_->step_tag_i = step.tag;
        put_bytes(top_->w_i, step.w);
        put_bytes(top_->a_i, step.a);
      }
    }

    // stationary loads
    if (!top_->stat_valid_i && next_load_ < loads_.size()) {
      const Load& load = loads_[next_load_];
      if (accepted_steps_ > load.after_step) {
        top_->stat_valid_i = 1;
        put_bytes(top_->stat_i, load.bytes);
      }
    }

    top_->res_ready_i = ready_policy ? ready_policy() : 1;
  }

  // Handshakes are sampled before the rising edge.
  void sample() {
    load_fired_ = top_->stat_valid_i && top_->stat_ready_o;
    step_fired_ = top_->step_valid_i && top_->step_ready_o;
    // a load and a first IS step never fire together, so the order is free
    if (load_fired_) model_.load(loads_[next_load_]);
    if (step_fired_) model_.step(steps_[next_step_], cycle_);
    // the spacing checks time a step from the cycle it leaves the skid
    if (top_->step_take_o) step_cycle_.push_back(cycle_);
    if (top_->res_valid_o && top_->res_ready_i) check_result();
  }

  // Inputs change only after the rising edge.
  void retire() {
    if (load_fired_) {
      next_load_++;
      accepted_loads_++;
      top_->stat_valid_i = 0;
    }
    if (step_fired_) {
      next_step_++;
      accepted_steps_++;
      bubble_left_ = -1;
      top_->step_valid_i = 0;
    }
  }

  void check_result() {
    const uint16_t tag = top_->res_tag_o;
    if (top_->res_is_mode_o) {
      if (model_.is_queue_.empty()) {
        fail("unexpected IS result");
        return;
      }
      auto [want_tag, want] = model_.is_queue_.front();
      model_.is_queue_.pop_front();
      if (tag != want_tag) fail("IS result tag " + std::to_string(tag) + " expected " + std::to_string(want_tag));
      const uint64_t mask_want = want.rows == 64 ? ~0ull : ((1ull << want.rows) - 1);
      if (uint64_t(top_->res_mask_o) != mask_want) fail("IS result mask");
      for (int m = 0; m < want.rows; m++) {
        const int64_t got = lane64(top_->res_o, m);
        if (got != want.lanes[m]) {
          fail("IS tag " + std::to_string(tag) + " row " + std::to_string(m) + " got " +
               std::to_string(got) + " expected " + std::to_string(want.lanes[m]));
        }
      }
      is_result_cycle_[tag] = cycle_;
      checked_++;
      return;
    }
    const OsKey key(tag, top_->res_row_o, top_->res_col_base_o);
    auto found = model_.os_beats_.find(key);
    if (found == model_.os_beats_.end()) {
      fail("unexpected OS beat tag " + std::to_string(tag) + " row " + std::to_string(top_->res_row_o) +
           " col " + std::to_string(top_->res_col_base_o));
      return;
    }
    uint64_t mask_all = kDim == 64 ? ~0ull : ((1ull << kDim) - 1);
    if (uint64_t(top_->res_mask_o) != mask_all) fail("OS beat mask");
    for (int c = 0; c < kDim; c++) {
      const int64_t got = lane64(top_->res_o, c);
      if (got != found->second.lanes[c]) {
        fail("OS tag " + std::to_string(tag) + " row " + std::to_string(top_->res_row_o) + " col " +
             std::to_string(top_->res_col_base_o + c) + " got " + std::to_string(got) + " expected " +
             std::to_string(found->second.lanes[c]));
        break;
      }
    }
    for (int64_t lane : found->second.lanes) largest_ = std::max(largest_, lane < 0 ? -lane : lane);
    model_.os_beats_.erase(found);
    os_last_beat_[tag] = cycle_;
    checked_++;
  }

  std::unique_ptr<VerilatedContext> context_ = std::make_unique<VerilatedContext>();
  std::unique_ptr<Vgn_array_harness> top_;
  std::mt19937 rng_;
  Model model_;
  std::vector<Step> steps_;
  std::vector<Load> loads_;
  std::size_t next_step_ = 0;
  std::size_t next_load_ = 0;
  int accepted_steps_ = 0;
  int accepted_loads_ = 0;
  int bubble_left_ = -1;
  bool load_fired_ = false;
  bool step_fired_ = false;
  uint64_t cycle_ = 0;
  uint64_t checked_ = 0;
  int64_t largest_ = 0;
  int errors_ = 0;
};

// ============================================================================
// Stimulus
// ============================================================================

enum class Values { Random, Specials, Maximum };

static uint8_t pick(std::mt19937& rng, bool fp8, Values values) {
  std::uniform_int_distribution<int> byte(0, 255);
  if (values == Values::Random) return static_cast<uint8_t>(byte(rng));
  if (values == Values::Maximum) {
    if (!fp8) return (byte(rng) % 8 == 0) ? 0x7F : 0x80;
    return (byte(rng) % 8 == 0) ? 0xFE : 0x7E;
  }
  static const uint8_t kFp8Specials[] = {0x00, 0x80, 0x01, 0x81, 0x07, 0x87, 0x08, 0x88,
                                         0x7E, 0xFE, 0x7F, 0xFF, 0x38, 0xB8, 0x77, 0xF7};
  static const uint8_t kInt8Specials[] = {0x00, 0x01, 0xFF, 0x7F, 0x80, 0x81, 0x40, 0xC0};
  if (byte(rng) & 1) return static_cast<uint8_t>(byte(rng));
  if (fp8) return kFp8Specials[byte(rng) % 16];
  return kInt8Specials[byte(rng) % 8];
}

static uint16_t g_tag = 1;

// Queue an OS tile of k steps.
static void os_tile(Bench& bench, int shape, bool fp8, int k, Values values, int max_bubble = 0) {
  const uint16_t tag = g_tag++;
  std::uniform_int_distribution<int> bubble(0, max_bubble);
  for (int i = 0; i < k; i++) {
    Step step;
    step.shape = shape;
    step.fp8 = fp8;
    step.first = i == 0;
    step.last = i == k - 1;
    step.tag = tag;
    step.bubble = max_bubble ? bubble(bench.rng()) : 0;
    for (auto& byte : step.w) byte = pick(bench.rng(), fp8, values);
    for (auto& byte : step.a) byte = pick(bench.rng(), fp8, values);
    step.loads_before = bench.load_count();
    bench.add_step(step);
  }
}

// Queue Dim stationary loads, offered after step after_step was accepted.
static void stat_tile(Bench& bench, bool fp8, Values values, int after_step) {
  for (int i = 0; i < kDim; i++) {
    Load load;
    load.after_step = after_step;
    for (auto& byte : load.bytes) byte = pick(bench.rng(), fp8, values);
    bench.add_load(load);
  }
}

// Queue an IS tile of n steps using the stationary loaded so far.
static void is_tile(Bench& bench, int shape, bool fp8, int n, Values values, bool first,
                    int max_bubble = 0) {
  std::uniform_int_distribution<int> bubble(0, max_bubble);
  for (int i = 0; i < n; i++) {
    Step step;
    step.shape = shape;
    step.is_mode = true;
    step.fp8 = fp8;
    step.first = first && i == 0;
    step.last = i == n - 1;
    step.tag = g_tag++;
    step.bubble = max_bubble ? bubble(bench.rng()) : 0;
    for (auto& byte : step.w) byte = pick(bench.rng(), fp8, values);
    for (auto& byte : step.a) byte = pick(bench.rng(), fp8, values);
    step.loads_before = bench.load_count();
    bench.add_step(step);
  }
}

// ============================================================================
// Tests
// ============================================================================

static constexpr int kShapes[] = {kShapeQuarter, kShapeHalf, kShapeFull};
static const char* const kShapeNames[] = {"quarter", "half", "full"};

// OS latency: last beat of a tile K + Rows + 2 Dim cycles after its first step.
static uint64_t os_cycles(int shape, int k) { return k + rows_of(shape) + 2 * kDim; }

// IS latency: each result 2 Dim + 4 cycles after its step.
static uint64_t is_cycles() { return 2 * kDim + 4; }

static bool isolated_tiles(Bench& bench, bool is_mode, bool fp8, Values values) {
  std::uniform_int_distribution<int> length(1, 48);
  for (int round = 0; round < 2; round++) {
    for (int shape : kShapes) {
      bench.reset(3);
      const int k = length(bench.rng());
      if (is_mode) {
        stat_tile(bench, fp8, values, -1);
        is_tile(bench, shape, fp8, k, values, true);
      } else {
        os_tile(bench, shape, fp8, k, values);
      }
      if (!bench.run(20000)) return false;
      const uint64_t start = bench.step_cycle_.front();
      for (std::size_t i = 1; i < bench.step_cycle_.size(); i++) {
        if (bench.step_cycle_[i] != start + i) bench.fail("step stalled in an isolated tile");
      }
      if (is_mode) {
        std::size_t index = 0;
        for (const auto& [tag, cycle] : bench.is_result_cycle_) {
          if (cycle - bench.step_cycle_[index] != is_cycles())
            bench.fail(std::string("IS latency in ") + kShapeNames[shape] + " tag " + std::to_string(tag) +
                       " was " + std::to_string(cycle - bench.step_cycle_[index]));
          index++;
        }
      } else {
        const uint64_t last = bench.os_last_beat_.begin()->second;
        if (last - start != os_cycles(shape, k))
          bench.fail(std::string("OS tile cycles in ") + kShapeNames[shape] + " were " +
                     std::to_string(last - start) + " expected " + std::to_string(os_cycles(shape, k)));
      }
    }
  }
  return bench.errors() == 0;
}

static bool long_k(Bench& bench) {
  bench.reset(3);
  os_tile(bench, kShapeQuarter, true, 16384, Values::Maximum);
  os_tile(bench, kShapeFull, false, 16384, Values::Maximum);
  if (!bench.run(80000)) return false;
  if (bench.largest() <= (int64_t(1) << 32)) bench.fail("no checked sum needed more than 32 bits");
  return bench.errors() == 0;
}

// Every ordered pair of (shape, dataflow), each from idle.
static bool switch_pairs(Bench& bench) {
  for (int from = 0; from < 6; from++) {
    for (int to = 0; to < 6; to++) {
      const int shape_a = kShapes[from % 3];
      const int shape_b = kShapes[to % 3];
      const bool is_a = from >= 3;
      const bool is_b = to >= 3;
      bench.reset(3);
      const int length_a = 3 * kDim + 4;
      const int length_b = 6;
      if (is_a) {
        stat_tile(bench, false, Values::Random, -1);
        is_tile(bench, shape_a, false, length_a, Values::Random, true);
      } else {
        os_tile(bench, shape_a, false, length_a, Values::Random);
      }
      const int last_a = bench.step_count() - 1;
      if (is_b) {
        stat_tile(bench, false, Values::Random, is_a ? 0 : -1);
        is_tile(bench, shape_b, false, length_b, Values::Random, true);
      } else {
        os_tile(bench, shape_b, false, length_b, Values::Random);
      }
      if (!bench.run(20000)) return false;
      const uint64_t gap = bench.step_cycle_[last_a + 1] - bench.step_cycle_[last_a];
      const uint64_t want = std::max(1, delta_rows(shape_a, shape_b) + 1);
      if (gap != want)
        bench.fail(std::string(is_a ? "IS " : "OS ") + kShapeNames[shape_a] + " to " + (is_b ? "IS " : "OS ") +
                   kShapeNames[shape_b] + " waited " + std::to_string(gap) + " expected " + std::to_string(want));
    }
  }
  return bench.errors() == 0;
}

// Random back-to-back tiles in every shape, dataflow and type, with bubbles,
// stationary loads overlapping the current tile and IS tiles resumed after OS.
static bool random_mix(Bench& bench, int tiles, bool bubbles) {
  bench.reset(3);
  std::uniform_int_distribution<int> coin(0, 99);
  std::uniform_int_distribution<int> shape_pick(0, 2);
  std::uniform_int_distribution<int> length(1, 3 * kDim);
  int is_shape = -1;
  const int max_bubble = bubbles ? 3 : 0;
  int last_first_is = -1;
  for (int t = 0; t < tiles; t++) {
    const int shape = kShapes[shape_pick(bench.rng())];
    const bool fp8 = coin(bench.rng()) < 50;
    const Values values = coin(bench.rng()) < 30 ? Values::Specials : Values::Random;
    if (coin(bench.rng()) < 50) {
      os_tile(bench, shape, fp8, length(bench.rng()), values, max_bubble);
    } else if (is_shape == shape && coin(bench.rng()) < 40) {
      is_tile(bench, shape, fp8, length(bench.rng()), values, false, max_bubble);
    } else {
      // loads wait for the previous swap to be accepted
      stat_tile(bench, fp8, values, last_first_is);
      last_first_is = bench.step_count();
      is_tile(bench, shape, fp8, length(bench.rng()), values, true, max_bubble);
      is_shape = shape;
    }
  }
  return bench.run(200000) && bench.errors() == 0;
}

// OS tiles under random res_ready, drains overlapping the next tile.
static bool os_backpressure(Bench& bench) {
  bench.reset(3);
  std::uniform_int_distribution<int> coin(0, 99);
  std::uniform_int_distribution<int> shape_pick(0, 2);
  std::uniform_int_distribution<int> length(1, 4 * kDim);
  for (int t = 0; t < 40; t++) {
    os_tile(bench, kShapes[shape_pick(bench.rng())], coin(bench.rng()) < 50, length(bench.rng()), Values::Random);
  }
  auto& rng = bench.rng();
  auto policy = [&rng]() { return std::uniform_int_distribution<int>(0, 99)(rng) < 40; };
  return bench.run(200000, policy) && bench.errors() == 0;
}

// Two long OS tiles: the first drain hides under the second tile.
static bool drain_overlap(Bench& bench) {
  for (int shape : kShapes) {
    bench.reset(3);
    const int k = 2 * kDim + rows_of(shape) + 8;
    os_tile(bench, shape, false, k, Values::Random);
    os_tile(bench, shape, true, k, Values::Random);
    if (!bench.run(20000)) return false;
    const uint64_t start = bench.step_cycle_.front();
    for (std::size_t i = 1; i < bench.step_cycle_.size(); i++) {
      if (bench.step_cycle_[i] != start + i) bench.fail("step stalled behind a drain");
    }
    const uint64_t last = bench.os_last_beat_.rbegin()->second;
    if (last - start != os_cycles(shape, 2 * k))
      bench.fail(std::string("two tiles in ") + kShapeNames[shape] + " took " + std::to_string(last - start) +
                 " expected " + std::to_string(os_cycles(shape, 2 * k)));
  }
  return bench.errors() == 0;
}

// OS tiles of R + D - 1 steps run back to back. Shorter tiles keep their
// last steps R + D - 1 cycles apart, and short tiles of mixed shapes stay
// exact under result backpressure.
static bool short_k_overlap(Bench& bench) {
  for (int shape : kShapes) {
    const int period = rows_of(shape) + kDim - 1;
    bench.reset(3);
    for (int tile = 0; tile < 4; tile++) os_tile(bench, shape, tile & 1, period, Values::Random);
    if (!bench.run(20000)) return false;
    const uint64_t start = bench.step_cycle_.front();
    for (std::size_t i = 1; i < bench.step_cycle_.size(); i++) {
      if (bench.step_cycle_[i] != start + i) bench.fail("step stalled in a tile of R + D - 1 steps");
    }
    const uint64_t last = bench.os_last_beat_.rbegin()->second;
    if (last - start != os_cycles(shape, 4 * period))
      bench.fail(std::string("four tiles in ") + kShapeNames[shape] + " took " + std::to_string(last - start) +
                 " expected " + std::to_string(os_cycles(shape, 4 * period)));

    const int steps = 8;
    bench.reset(3);
    for (int tile = 0; tile < 6; tile++) os_tile(bench, shape, false, steps, Values::Random);
    if (!bench.run(20000)) return false;
    for (int tile = 1; tile < 6; tile++) {
      const uint64_t gap = bench.step_cycle_[tile * steps + steps - 1] - bench.step_cycle_[tile * steps - 1];
      if (gap != static_cast<uint64_t>(period))
        bench.fail(std::string("last steps of ") + kShapeNames[shape] + " tiles " + std::to_string(gap) +
                   " cycles apart, expected " + std::to_string(period));
    }
  }

  bench.reset(3);
  auto& rng = bench.rng();
  for (int tile = 0; tile < 24; tile++) {
    os_tile(bench, kShapes[rng() % 3], rng() % 2, 1 + static_cast<int>(rng() % 12), Values::Random);
  }
  auto policy = [&rng]() { return std::uniform_int_distribution<int>(0, 99)(rng) < 40; };
  return bench.run(200000, policy) && bench.errors() == 0;
}

// IS tile, OS tile, then the IS tile resumed without a new swap.
static bool is_resume(Bench& bench) {
  for (int shape : kShapes) {
    bench.reset(3);
    stat_tile(bench, true, Values::Specials, -1);
    is_tile(bench, shape, true, 10, Values::Specials, true);
    os_tile(bench, shape, false, 20, Values::Random);
    is_tile(bench, shape, true, 10, Values::Specials, false);
    // next stationary loaded behind the running tile
    stat_tile(bench, false, Values::Random, 0);
    is_tile(bench, shape, false, 3 * kDim, Values::Random, true);
    if (!bench.run(20000)) return false;
  }
  return bench.errors() == 0;
}

// Reset in the middle of tiles, then clean tiles.
static bool reset_mid_tile(Bench& bench) {
  std::uniform_int_distribution<int> when(1, 3 * kDim);
  for (int round = 0; round < 6; round++) {
    bench.reset(3);
    stat_tile(bench, false, Values::Random, -1);
    is_tile(bench, kShapes[round % 3], false, 2 * kDim, Values::Random, true);
    os_tile(bench, kShapes[(round + 1) % 3], false, 2 * kDim, Values::Random);
    bench.run_cycles(kDim + when(bench.rng()));
    bench.reset(2);
    if (!bench.idle()) bench.fail("not idle after reset");
    os_tile(bench, kShapes[round % 3], round & 1, 17, Values::Specials);
    stat_tile(bench, false, Values::Random, -1);
    is_tile(bench, kShapes[(round + 2) % 3], false, 5, Values::Random, true);
    if (!bench.run(20000)) return false;
  }
  return bench.errors() == 0;
}

// ============================================================================
// Main
// ============================================================================

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  TestResult total;

  // +seed_offset=N moves every case to another fixed seed
  uint32_t seed_offset = 0;
  const char* offset_arg = Verilated::commandArgsPlusMatch("seed_offset=");
  if (offset_arg[0]) seed_offset = static_cast<uint32_t>(std::strtoul(offset_arg + 13, nullptr, 10));

  struct Case {
    const char* name;
    uint32_t seed;
    std::function<bool(Bench&)> body;
  };
  const std::vector<Case> cases = {
      {"os_int8_isolated", 11, [](Bench& b) { return isolated_tiles(b, false, false, Values::Specials); }},
      {"os_fp8_isolated", 12, [](Bench& b) { return isolated_tiles(b, false, true, Values::Specials); }},
      {"is_int8_isolated", 13, [](Bench& b) { return isolated_tiles(b, true, false, Values::Specials); }},
      {"is_fp8_isolated", 14, [](Bench& b) { return isolated_tiles(b, true, true, Values::Specials); }},
      {"long_k_maximum", 15, long_k},
      {"switch_pairs", 16, switch_pairs},
      {"drain_overlap", 17, drain_overlap},
      {"os_backpressure", 18, os_backpressure},
      {"is_resume", 19, is_resume},
      {"random_mix", 20, [](Bench& b) { return random_mix(b, 60, false); }},
      {"random_mix_bubbles", 21, [](Bench& b) { return random_mix(b, 60, true); }},
      {"reset_mid_tile", 22, reset_mid_tile},
      {"short_k_overlap", 23, short_k_overlap},
  };

  // +list prints the case names, +test=NAME runs that case alone
  const bool list = Verilated::commandArgsPlusMatch("list")[0] != '\0';
  const char* only_arg = Verilated::commandArgsPlusMatch("test=");
  const std::string only = only_arg[0] ? only_arg + 6 : "";
  bool found = only.empty();
  for (const auto& test : cases) {
    if (list) {
      std::printf("%s\n", test.name);
      continue;
    }
    if (!only.empty() && only != test.name && only != std::string(test.name) + "_d" + std::to_string(kDim))
      continue;
    found = true;
    Bench bench(test.seed + 1000 * seed_offset);
    bool ok = test.body(bench) && bench.errors() == 0;
    if (bench.checked() == 0) {
      std::fprintf(stderr, "  no result was checked\n");
      ok = false;
    }
    std::printf("%s %s_d%d (%llu results checked)\n", ok ? "PASS" : "FAIL", test.name, kDim,
                (unsigned long long)bench.checked());
    if (ok)
      total.passed++;
    else
      total.failed++;
  }

  if (list) return 0;
  if (!found) {
    std::printf("FAIL %s (no such case)\n", only.c_str());
    total.failed++;
  }

  std::printf("%d passed, %d failed\n", total.passed, total.failed);
  return total.failed == 0 ? 0 : 1;
}
