// ============================================================================
// tb_common.h : shared checking, clocking and reporting for memory tests
// ============================================================================

#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>

#include "verilated.h"

struct Checker {
  long passed = 0;
  long failed = 0;
  VerilatedContext* context_ = nullptr;

  bool expect(bool condition, const std::string& what) {
    if (condition) {
      passed++;
    } else {
      failed++;
      if (failed <= 20) std::printf("FAIL: %s\n", what.c_str());
    }
    return condition;
  }

  // Assertion failures are counted here instead of stopping the run.
  void watch_assertions(VerilatedContext* context) {
    context_ = context;
    context->fatalOnError(false);
  }

  int finish() {
    if (context_ != nullptr) {
      expect(context_->errorCount() == 0,
             "no design assertion failed (" + std::to_string(context_->errorCount()) + " failures)");
    }
    std::printf("%ld passed, %ld failed\n", passed, failed);
    return failed == 0 ? 0 : 1;
  }
};

// Cycle watchdog: every test stops with a failure past its cycle budget.
struct Watchdog {
  uint64_t limit;
  uint64_t cycles = 0;
  explicit Watchdog(uint64_t budget) : limit(budget) {}
  bool expired() const { return cycles >= limit; }
};

template <typename Top>
void tick(Top* top, VerilatedContext* context, Watchdog& watchdog) {
  top->clk_i = 0;
  top->eval();
  context->timeInc(1);
  top->clk_i = 1;
  top->eval();
  context->timeInc(1);
  watchdog.cycles++;
}

inline uint64_t random_bits(std::mt19937_64& rng, unsigned bits) {
  uint64_t value = rng();
  return bits >= 64 ? value : (value & ((uint64_t{1} << bits) - 1));
}

inline bool chance(std::mt19937_64& rng, unsigned percent) {
  return (rng() % 100) < percent;
}
