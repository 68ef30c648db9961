// ============================================================================
// test_thermal.cpp : gn_thermal against a cycle model of the specification
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgn_thermal_tb.h"
#include "verilated.h"

namespace {

struct Level {
  unsigned set;
  unsigned release;
};

struct Inputs {
  bool     valid;
  unsigned code;
  Level    levels[3];
  unsigned duty;
};

// The governor as the interface specification states it, counted in the
// cycles of the unit. The register outputs of cycle y reach the held code
// of cycle y + 1, so a threshold presented in cycle y acts on the flags of
// y + 3, and a reading taken in cycle t acts from t + 3.
class Model {
 public:
  void reset() {
    history_.clear();
    flags_.clear();
    held_.clear();
    seen_.clear();
  }

  // inputs of the next cycle after the reset
  void step(const Inputs& in) {
    const size_t x = history_.size();
    history_.push_back(in);
    const bool     before_seen = x > 0 && seen_[x - 1];
    const unsigned before_code = x > 0 ? held_[x - 1] : 0;
    seen_.push_back(in.valid || before_seen);
    held_.push_back(in.valid ? in.code : before_code);

    // flags of cycle x from the held code and thresholds of cycle x - 3
    unsigned flags = 0;
    if (x >= 3 && seen_[x - 3]) {
      const unsigned code = held_[x - 3];
      const unsigned last = flags_[x - 1];
      for (unsigned level = 0; level < 3; ++level) {
        const Level& l    = history_[x - 3].levels[level];
        const bool   held = ((last >> level) & 1u) && code >= l.release;
        if (l.set < 1024 && (code >= l.set || held)) {
          flags |= 1u << level;
        }
      }
    }
    flags_.push_back(flags);
  }

  unsigned flags(size_t x) const { return flags_[x]; }
  bool     seen_state(size_t x) const { return x >= 3 && seen_[x - 3]; }
  unsigned code_state(size_t x) const { return x >= 3 ? held_[x - 3] : 0; }
  bool     change(size_t x) const { return x > 0 && flags_[x] != flags_[x - 1]; }

  // gate of cycle x; the duty presented in cycle x - 2 applies
  bool open(size_t x) const {
    const unsigned f = flags_[x];
    if (f & 4u) {
      return false;
    }
    if ((f & 2u) == 0) {
      return true;
    }
    const unsigned duty = x >= 2 ? history_[x - 2].duty : 0;
    return (x % 16) < duty;
  }

 private:
  std::vector<Inputs>   history_;
  std::vector<unsigned> flags_;
  std::vector<unsigned> held_;
  std::vector<bool>     seen_;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  auto            top = std::make_unique<Vgn_thermal_tb>(context.get());
  std::mt19937_64 rng(0x7E3A5);
  long            passed = 0;
  long            failed = 0;
  long            flag_changes = 0;
  long            closed = 0;
  long            assertion_errors = 0;

  auto check = [&](bool ok, const std::string& what, long cycle) {
    if (ok) {
      ++passed;
    } else {
      if (failed < 20) {
        std::printf("FAIL cycle %ld: %s\n", cycle, what.c_str());
      }
      ++failed;
    }
  };

  auto clock = [&] {
    top->clk_i = 0;
    top->eval();
    context->timeInc(1);
    top->clk_i = 1;
    top->eval();
    context->timeInc(1);
  };

  Inputs in{};
  in.levels[0] = {500, 480};
  in.levels[1] = {540, 520};
  in.levels[2] = {580, 560};
  in.duty      = 8;

  auto drive = [&](const Inputs& value) {
    top->temp_valid_i       = value.valid;
    top->temp_code_i        = value.code;
    top->warn_set_i         = value.levels[0].set;
    top->warn_release_i     = value.levels[0].release;
    top->throttle_set_i     = value.levels[1].set;
    top->throttle_release_i = value.levels[1].release;
    top->critical_set_i     = value.levels[2].set;
    top->critical_release_i = value.levels[2].release;
    top->duty_i             = value.duty;
  };

  Model    model;
  unsigned base = 530;
  for (int run = 0; run < 6; ++run) {
    // reset with random inputs, held for a few cycles
    top->rst_ni = 0;
    for (int cycle = 0; cycle < 3; ++cycle) {
      in.valid = rng() & 1;
      in.code  = rng() & 0x3FF;
      drive(in);
      clock();
    }
    top->rst_ni = 1;
    model.reset();

    const long kCycles = 40000;
    std::vector<bool> open_seen;
    std::vector<bool> open_next_seen;
    std::vector<bool> throttle_next_seen;
    for (long cycle = 0; cycle < kCycles; ++cycle) {
      // stimulus: a code that wanders around the levels, bursts and pauses of
      // readings, rare threshold and duty changes, and odd values among them
      if (rng() % 200 == 0) {
        base = 460 + static_cast<unsigned>(rng() % 160);
      }
      const unsigned pattern = static_cast<unsigned>(rng() % 100);
      in.valid = pattern < (run % 2 == 0 ? 40u : 5u);
      in.code  = (base + static_cast<unsigned>(rng() % 41) - 20) & 0x3FF;
      if (rng() % 1000 == 0) {
        in.code = static_cast<unsigned>(rng() & 0x3FF);
      }
      if (rng() % 3000 == 0) {
        const unsigned level = static_cast<unsigned>(rng() % 3);
        const unsigned pick  = static_cast<unsigned>(rng() % 8);
        if (pick == 0) {
          in.levels[level].set = 1024 + static_cast<unsigned>(rng() % 1024);
        } else {
          in.levels[level].set = 470 + static_cast<unsigned>(rng() % 140);
        }
        in.levels[level].release = (pick == 1) ? in.levels[level].set + 5 : in.levels[level].set - rng() % 30;
        in.levels[level].release &= 0x3FF;
      }
      if (rng() % 4000 == 0) {
        in.levels[0] = {500, 480};
        in.levels[1] = {540, 520};
        in.levels[2] = {580, 560};
      }
      if (rng() % 700 == 0) {
        in.duty = 1 + static_cast<unsigned>(rng() % 16);
      }
      drive(in);
      top->clk_i = 0;
      top->eval();

      // outputs of this cycle against the model
      model.step(in);
      const size_t x = static_cast<size_t>(cycle);
      check(top->flags_o == model.flags(x),
            "flags " + std::to_string(top->flags_o) + " expected " + std::to_string(model.flags(x)), cycle);
      check(top->change_o == model.change(x), "change bit", cycle);
      check(top->seen_o == model.seen_state(x), "SEEN", cycle);
      if (model.seen_state(x)) {
        check(top->code_o == model.code_state(x), "held code", cycle);
      }
      check(top->critical_o == ((model.flags(x) >> 2) & 1u), "critical output", cycle);
      check(top->open_o == model.open(x), "gate open " + std::to_string(top->open_o), cycle);
      open_seen.push_back(top->open_o);
      open_next_seen.push_back(top->open_next_o);
      throttle_next_seen.push_back(top->throttle_next_o);
      flag_changes += model.change(x) ? 1 : 0;
      closed += top->open_o ? 0 : 1;

      clock();
      if (context->gotError()) {
        ++assertion_errors;
        context->gotError(false);
      }
    }

    // the next-cycle outputs agree with the gate and flags one cycle later
    for (size_t x = 0; x + 1 < open_seen.size(); ++x) {
      check(open_next_seen[x] == open_seen[x + 1], "next-cycle gate", static_cast<long>(x));
      check(throttle_next_seen[x] == (((model.flags(x + 1)) >> 1) & 1u), "next-cycle throttle flag",
            static_cast<long>(x));
    }
  }

  check(assertion_errors == 0, "assertions in gn_thermal: " + std::to_string(assertion_errors), 0);
  check(flag_changes > 1000, "flag changes exercised: " + std::to_string(flag_changes), 0);
  check(closed > 1000, "closed cycles exercised: " + std::to_string(closed), 0);
  std::printf("checks: %ld flag changes, %ld closed cycles\n", flag_changes, closed);
  std::printf("%ld passed, %ld failed\n", passed, failed);
  top->final();
  return failed == 0 ? 0 : 1;
}
