// ============================================================================
// test_attn_tile.cpp : attention tile order and slot holds
// ============================================================================

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vgn_seq_attn_tile.h"
#include "verilated.h"

namespace {

constexpr unsigned kCommands   = 300;
constexpr unsigned kBlock      = 256;
constexpr uint64_t kWatchdog   = 400000;
constexpr unsigned kMaxReports = 10;
constexpr uint64_t kSeed       = 0x711E;

struct Tile {
  bool     pv;
  unsigned block;
  unsigned steps;
};

// the order of the interface specification, section 12.4
std::vector<Tile> spec_order(unsigned ctx) {
  const unsigned    blocks = (ctx + kBlock - 1) / kBlock;
  std::vector<Tile> order;
  auto steps = [&](unsigned b) { return (std::min(kBlock, ctx - b * kBlock) + 1) / 2 * 2; };
  order.push_back({false, 0, steps(0)});
  for (unsigned b = 1; b < blocks; b++) {
    order.push_back({false, b, steps(b)});
    order.push_back({true, b - 1, steps(b - 1)});
  }
  order.push_back({true, blocks - 1, steps(blocks - 1)});
  return order;
}

class Bench {
 public:
  explicit Bench(uint64_t seed) : dut_(std::make_unique<Vgn_seq_attn_tile>()), rng_(seed) {}

  bool     coin(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  unsigned below(unsigned n) { return std::uniform_int_distribution<unsigned>(0, n - 1)(rng_); }

  void reset() {
    dut_->rst_ni  = 0;
    dut_->clear_i = 0;
    dut_->start_i = 0;
    for (unsigned i = 0; i < 4; i++) tick();
    dut_->rst_ni = 1;
    tick();
  }

  // one command, with the pass and the combine releasing slots after random delays
  unsigned run(unsigned ctx, double hold) {
    errors_ = 0;
    got_.clear();
    releases_.clear();
    hold_ = hold;
    score_busy_[0] = score_busy_[1] = pv_busy_[0] = pv_busy_[1] = false;
    dut_->ctx_i   = ctx;
    dut_->start_i = 1;
    tick();
    dut_->start_i  = 0;
    uint64_t cycles = 0;
    while (dut_->busy_o || !releases_.empty()) {
      tick();
      if (++cycles > kWatchdog) {
        std::printf("  watchdog after %" PRIu64 " cycles\n", cycles);
        return errors_ + 1;
      }
    }
    const std::vector<Tile> order = spec_order(ctx);
    if (got_.size() != order.size()) report("tile count", 0, order.size(), got_.size());
    for (size_t index = 0; index < std::min(got_.size(), order.size()); index++) {
      if (got_[index].pv != order[index].pv || got_[index].block != order[index].block ||
          got_[index].steps != order[index].steps) {
        report("tile", index, order[index].block * 1000 + order[index].steps * 2 + order[index].pv,
               got_[index].block * 1000 + got_[index].steps * 2 + got_[index].pv);
      }
    }
    return errors_;
  }

 private:
  struct Release {
    uint64_t at;
    bool     pv;
    unsigned slot;
  };

  void tick() {
    dut_->clk_i = 0;
    dut_->eval();
    if (dut_->rst_ni) drive();
    dut_->eval();
    if (dut_->rst_ni && dut_->tile_valid_o && dut_->tile_ready_i) take();
    dut_->clk_i = 1;
    dut_->eval();
    cycle_++;
  }

  void drive() {
    dut_->tile_ready_i    = coin(0.8);
    dut_->score_release_i = 0;
    dut_->pv_release_i    = 0;
    for (auto it = releases_.begin(); it != releases_.end(); ++it) {
      if (it->at <= cycle_) {
        if (it->pv) {
          dut_->pv_release_i = 1u << it->slot;
          pv_busy_[it->slot] = false;
        } else {
          dut_->score_release_i = 1u << it->slot;
          score_busy_[it->slot] = false;
        }
        releases_.erase(it);
        break;
      }
    }
  }

  void take() {
    const Tile tile{dut_->tile_pv_o != 0, dut_->tile_block_o, dut_->tile_steps_o};
    const unsigned slot = dut_->tile_slot_o;
    if (slot != tile.block % 2) report("slot", tile.block, tile.block % 2, slot);
    bool& busy = tile.pv ? pv_busy_[slot] : score_busy_[slot];
    if (busy) report("tile into a held slot", tile.block, 0, 1);
    busy = true;
    got_.push_back(tile);
    const uint64_t delay = coin(hold_) ? 1 + below(900) : 1 + below(4);
    releases_.push_back({cycle_ + delay, tile.pv, slot});
  }

  void report(const char* what, uint64_t where, uint64_t expect, uint64_t got) {
    if (errors_ < kMaxReports) {
      std::printf("  %s %" PRIu64 ": expected %" PRIu64 " got %" PRIu64 "\n", what, where, expect, got);
    }
    errors_++;
  }

  std::unique_ptr<Vgn_seq_attn_tile> dut_;
  std::mt19937_64                    rng_;
  uint64_t                           cycle_  = 0;
  unsigned                           errors_ = 0;
  double                             hold_   = 0.0;
  bool                               score_busy_[2]{};
  bool                               pv_busy_[2]{};
  std::vector<Tile>                  got_;
  std::deque<Release>                releases_;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  static const unsigned kEdges[] = {1, 2, 255, 256, 257, 511, 512, 513, 768, 4096, 32767, 32768};
  Bench                 bench(kSeed);
  bench.reset();
  std::mt19937_64 rng(kSeed);
  unsigned        failed = 0;
  for (unsigned index = 0; index < kCommands; index++) {
    const unsigned ctx = index < 12 ? kEdges[index] : 1 + static_cast<unsigned>(rng() % 32768);
    const double   hold = (index % 3) * 0.3;
    const unsigned errors = bench.run(ctx, hold);
    if (errors) {
      std::printf("command %u: ctx %u, %u mismatches\n", index, ctx, errors);
      failed++;
    }
  }
  std::printf("test-attn-tile: %u commands, %u failed\n", kCommands, failed);
  std::printf("%u passed, %u failed\n", kCommands - failed, failed);
  return failed ? 1 : 0;
}
