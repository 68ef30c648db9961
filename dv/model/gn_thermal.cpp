// ============================================================================
// gn_thermal.cpp : thermal levels, issue gate and throttled bounds
// ============================================================================

#include "gn_thermal.h"

#include <algorithm>
#include <limits>

namespace gn {

namespace {

constexpr uint64_t kNever = std::numeric_limits<uint64_t>::max();

// the tiles leave reset three cycles after rst_ni rises, after the
// synchronizer and the reset stage of each tile
constexpr unsigned kSyncCycles = 3;

}  // namespace

// ============================================================================
// Registers and rules
// ============================================================================

uint32_t duty_after_write(uint32_t value) {
  const uint32_t field = value & 0x1Fu;
  return std::clamp<uint32_t>(field, 1, kThermalWindow);
}

uint8_t next_flags(uint8_t flags, unsigned code, const ThermalRegs& regs) {
  const ThermalLevel levels[3] = {regs.warn, regs.throttle, regs.critical};
  const uint8_t      bits[3]   = {kFlagWarn, kFlagThrottle, kFlagCritical};
  uint8_t            result    = 0;
  for (unsigned level = 0; level < 3; ++level) {
    const bool held = (flags & bits[level]) != 0 && code >= levels[level].release;
    if (levels[level].set >= kLevelDisabled) {
      continue;
    }
    if (code >= levels[level].set || held) {
      result |= bits[level];
    }
  }
  return result;
}

bool open_cycle(uint8_t flags, unsigned phase, uint32_t duty) {
  if (flags & kFlagCritical) {
    return false;
  }
  if (flags & kFlagThrottle) {
    return phase % kThermalWindow < duty;
  }
  return true;
}

// ============================================================================
// Timeline
// ============================================================================

ThermalModel::ThermalModel(unsigned num_pu, unsigned idle_code)
    : num_pu_(num_pu), idle_code_(idle_code), steps_(num_pu) {
  writes_.push_back(RegWrite{0, ThermalRegs{}});
}

void ThermalModel::power_on_reset(uint64_t cycle) {
  origin_ = cycle + kSyncCycles;
  writes_.clear();
  writes_.push_back(RegWrite{0, ThermalRegs{}});
  stale_ = true;
}

void ThermalModel::drive(unsigned pu, uint64_t cycle, bool valid, unsigned code) {
  steps_.at(pu).push_back(Step{cycle, valid, code & 0x3FFu});
  std::stable_sort(steps_[pu].begin(), steps_[pu].end(),
                   [](const Step& a, const Step& b) { return a.cycle < b.cycle; });
  stale_ = true;
}

void ThermalModel::write_regs(uint64_t cycle, const ThermalRegs& regs) {
  writes_.push_back(RegWrite{cycle, regs});
  std::stable_sort(writes_.begin(), writes_.end(),
                   [](const RegWrite& a, const RegWrite& b) { return a.cycle < b.cycle; });
  stale_ = true;
}

// A reading in cycle t meets every write whose access phase was in cycle
// t - 1 or earlier.
const ThermalRegs& ThermalModel::regs_at(uint64_t cycle) const {
  const ThermalRegs* regs = &writes_.front().regs;
  for (const RegWrite& write : writes_) {
    if (write.cycle + kThresholdDelay <= cycle) {
      regs = &write.regs;
    }
  }
  return *regs;
}

void ThermalModel::rebuild() const {
  effects_.assign(num_pu_, {});
  for (unsigned pu = 0; pu < num_pu_; ++pu) {
    std::vector<Effect>& out = effects_[pu];
    out.push_back(Effect{0, 0, 0, false});

    // every cycle at which the reading or the thresholds can change
    std::vector<uint64_t> events{origin_};
    for (const Step& step : steps_[pu]) {
      events.push_back(std::max(step.cycle, origin_));
    }
    for (const RegWrite& write : writes_) {
      events.push_back(std::max(write.cycle + kThresholdDelay, origin_));
    }
    std::sort(events.begin(), events.end());
    events.erase(std::unique(events.begin(), events.end()), events.end());

    // The rule is applied to the held code in every cycle, and one constant
    // code under constant thresholds gives the same flags after the first
    // cycle, so one evaluation per event is exact.
    Effect state = out.front();
    for (uint64_t event : events) {
      bool     valid = true;
      unsigned code  = idle_code_;
      for (const Step& step : steps_[pu]) {
        if (step.cycle <= event) {
          valid = step.valid;
          code  = step.code;
        }
      }
      if (!valid) {
        if (!state.seen) {
          continue;
        }
        code = state.code;
      }
      Effect next = state;
      next.flags  = next_flags(state.flags, code, regs_at(event));
      next.code   = code;
      next.seen   = true;
      if (next.flags != state.flags || next.code != state.code || next.seen != state.seen) {
        next.cycle = event + kThermalLatency;
        out.push_back(next);
        state = next;
      }
    }
  }
  stale_ = false;
}

const std::vector<ThermalModel::Effect>& ThermalModel::effects(unsigned pu) const {
  if (stale_) {
    rebuild();
  }
  return effects_.at(pu);
}

uint8_t ThermalModel::flags_at(unsigned pu, uint64_t cycle) const {
  uint8_t flags = 0;
  for (const Effect& effect : effects(pu)) {
    if (effect.cycle <= cycle) {
      flags = effect.flags;
    }
  }
  return flags;
}

uint32_t ThermalModel::state_register(uint8_t flag, uint64_t cycle) const {
  uint32_t value = 0;
  for (unsigned pu = 0; pu < num_pu_; ++pu) {
    if (flags_at(pu, cycle) & flag) {
      value |= 1u << pu;
    }
  }
  return value;
}

uint32_t ThermalModel::code_register(unsigned pu, uint64_t cycle) const {
  uint32_t value = 0;
  for (const Effect& effect : effects(pu)) {
    if (effect.cycle <= cycle) {
      value = effect.seen ? (effect.code | kThermCodeSeen) : 0;
    }
  }
  return value;
}

uint64_t ThermalModel::cycles_with(unsigned pu, uint8_t flag, uint64_t from, uint64_t to) const {
  const std::vector<Effect>& list  = effects(pu);
  uint64_t                   total = 0;
  for (size_t i = 0; i < list.size(); ++i) {
    if ((list[i].flags & flag) == 0) {
      continue;
    }
    const uint64_t begin = std::max(list[i].cycle, from);
    const uint64_t end   = std::min(i + 1 < list.size() ? list[i + 1].cycle : kNever, to);
    if (end > begin) {
      total += end - begin;
    }
  }
  return total;
}

uint64_t ThermalModel::cycles_with_any(uint8_t flag, uint64_t from, uint64_t to) const {
  std::vector<uint64_t> edges{from, to};
  for (unsigned pu = 0; pu < num_pu_; ++pu) {
    for (const Effect& effect : effects(pu)) {
      if (effect.cycle > from && effect.cycle < to) {
        edges.push_back(effect.cycle);
      }
    }
  }
  std::sort(edges.begin(), edges.end());
  edges.erase(std::unique(edges.begin(), edges.end()), edges.end());
  uint64_t total = 0;
  for (size_t i = 0; i + 1 < edges.size(); ++i) {
    if (state_register(flag, edges[i]) != 0) {
      total += edges[i + 1] - edges[i];
    }
  }
  return total;
}

bool ThermalModel::ever(unsigned pu, uint8_t flag, uint64_t from, uint64_t to) const {
  return cycles_with(pu, flag, from, to) != 0;
}

std::vector<uint64_t> ThermalModel::changes(uint64_t from, uint64_t to) const {
  std::vector<uint64_t> cycles;
  for (unsigned pu = 0; pu < num_pu_; ++pu) {
    const std::vector<Effect>& list = effects(pu);
    for (size_t i = 1; i < list.size(); ++i) {
      if (list[i].flags != list[i - 1].flags && list[i].cycle >= from && list[i].cycle < to) {
        cycles.push_back(list[i].cycle);
      }
    }
  }
  std::sort(cycles.begin(), cycles.end());
  cycles.erase(std::unique(cycles.begin(), cycles.end()), cycles.end());
  return cycles;
}

uint64_t ThermalModel::first_with(unsigned pu, uint8_t flag, uint64_t from) const {
  const std::vector<Effect>& list = effects(pu);
  for (size_t i = 0; i < list.size(); ++i) {
    const uint64_t end = i + 1 < list.size() ? list[i + 1].cycle : kNever;
    if ((list[i].flags & flag) != 0 && end > from) {
      return std::max(list[i].cycle, from);
    }
  }
  return kNever;
}

unsigned ThermalModel::phase(uint64_t cycle) const {
  return static_cast<unsigned>((cycle - origin_) % kThermalWindow);
}

// A duty write takes effect three cycles after its access phase.
uint32_t ThermalModel::throttle_duty(uint16_t pu_mask, uint64_t from, uint64_t to) const {
  bool throttled = false;
  for (unsigned pu = 0; pu < num_pu_; ++pu) {
    if (((pu_mask >> pu) & 1u) && ever(pu, kFlagThrottle, from, to)) {
      throttled = true;
    }
  }
  if (!throttled) {
    return 0;
  }
  uint32_t lowest = writes_.front().regs.duty;
  for (const RegWrite& write : writes_) {
    if (write.cycle + kDutyDelay <= from) {
      lowest = write.regs.duty;
    }
  }
  for (const RegWrite& write : writes_) {
    if (write.cycle + kDutyDelay > from && write.cycle + kDutyDelay < to) {
      lowest = std::min(lowest, write.regs.duty);
    }
  }
  return lowest;
}

// ============================================================================
// Throttled bounds
// ============================================================================

uint64_t throttled(uint64_t cycles, uint32_t duty) {
  const uint64_t open = std::clamp<uint32_t>(duty, 1, kThermalWindow);
  return ceil_div(kThermalWindow * cycles, open) + kThermalWindow;
}

uint64_t gemm_throttled_bound(const GemmArgs& gemm, unsigned dim, const GemmPlan& plan, const Latency& latency,
                              uint32_t duty) {
  if (plan.illegal || plan.unsupported || plan.items.empty()) {
    return kShortCommandBound;
  }
  const GemmBoundTerms terms = gemm_bound_terms(gemm, dim, plan, latency);
  if (duty == 0) {
    return terms.fixed + terms.t_res + terms.t_steps;
  }
  return terms.fixed + throttled(terms.t_res, duty) + throttled(terms.t_steps, duty);
}

uint64_t collective_bound(unsigned hops, uint64_t t_stream, const Latency& latency, uint32_t duty) {
  const uint64_t stream = duty == 0 ? t_stream : throttled(t_stream, duty);
  return 64 + latency.read + 4ull * hops + stream + 48 + latency.response + 64;
}

uint64_t read_beat_limit(uint64_t cycles, uint32_t duty) {
  return kReadAllowance + uint64_t{duty} * ceil_div(cycles, kThermalWindow);
}

}  // namespace gn
