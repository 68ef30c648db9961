// ============================================================================
// gn_thermal.h : thermal levels, issue gate and throttled bounds
// ============================================================================

#pragma once

#include <cstdint>
#include <vector>

#include "gn_command.h"
#include "gn_gemm.h"

namespace gn {

// ============================================================================
// Registers
// ============================================================================

constexpr unsigned kThermalLatency = 3;
// a register write with its access phase in cycle a meets the held code from
// cycle a + 2, so it changes a flag from a + 4, and a duty write acts from a + 3
constexpr unsigned kThresholdDelay  = 1;
constexpr unsigned kDutyDelay       = 3;
constexpr uint32_t kLevelDisabled   = 1024;
constexpr unsigned kThermalWindow  = 16;
constexpr unsigned kReadAllowance  = 4;

constexpr uint16_t kRegThermWarn        = 0x0A0;
constexpr uint16_t kRegThermThrottle    = 0x0A4;
constexpr uint16_t kRegThermCrit        = 0x0A8;
constexpr uint16_t kRegThermDuty        = 0x0AC;
constexpr uint16_t kRegThermStateWarn   = 0x0B0;
constexpr uint16_t kRegThermStateThrot  = 0x0B4;
constexpr uint16_t kRegThermStateCrit   = 0x0B8;
constexpr uint16_t kRegThermCodeBase    = 0x0C0;
constexpr uint32_t kThermCodeSeen       = 1u << 31;
constexpr unsigned kIrqThermal          = 2;
constexpr uint32_t kIrqThermalBit       = 1u << kIrqThermal;

// code c stands for c / 4 - 40 degrees C
constexpr unsigned code_of_celsius(int celsius) { return static_cast<unsigned>((celsius + 40) * 4); }

struct ThermalLevel {
  uint32_t set;
  uint32_t release;

  uint32_t            word() const { return (set & 0x7FFu) | ((release & 0x3FFu) << 16); }
  static ThermalLevel from_word(uint32_t word) { return {word & 0x7FFu, (word >> 16) & 0x3FFu}; }
};

struct ThermalRegs {
  ThermalLevel warn     = {500, 480};
  ThermalLevel throttle = {540, 520};
  ThermalLevel critical = {580, 560};
  uint32_t     duty     = 8;
};

// value that THERM_DUTY holds after a write
uint32_t duty_after_write(uint32_t value);

enum ThermalFlag : uint8_t {
  kFlagWarn     = 1,
  kFlagThrottle = 2,
  kFlagCritical = 4,
};

// hysteresis rule of the held code on all three flags
uint8_t next_flags(uint8_t flags, unsigned code, const ThermalRegs& regs);

// whether the issue gate is open in a cycle of the given window phase
bool open_cycle(uint8_t flags, unsigned phase, uint32_t duty);

// ============================================================================
// Per-PU timeline of the flags
// ============================================================================

// The sensor scripts are piecewise constant: from a step's cycle on, the PU
// takes a reading every cycle (valid) or none (not valid). Cycles are those
// in which the block samples temp_i.
class ThermalModel {
 public:
  // idle_code is the reading of a PU whose script has not started
  ThermalModel(unsigned num_pu, unsigned idle_code);

  // rst_ni released; readings before this cycle are ignored
  void power_on_reset(uint64_t cycle);

  // a script step of one PU, at or after every earlier step of that PU
  void drive(unsigned pu, uint64_t cycle, bool valid, unsigned code);

  // register write whose access phase is in the given cycle
  void write_regs(uint64_t cycle, const ThermalRegs& regs);

  const ThermalRegs& regs_at(uint64_t cycle) const;

  // state in effect in a cycle
  uint8_t  flags_at(unsigned pu, uint64_t cycle) const;
  uint32_t state_register(uint8_t flag, uint64_t cycle) const;
  uint32_t code_register(unsigned pu, uint64_t cycle) const;

  // cycles in [from, to) with the flag in effect
  uint64_t cycles_with(unsigned pu, uint8_t flag, uint64_t from, uint64_t to) const;
  uint64_t cycles_with_any(uint8_t flag, uint64_t from, uint64_t to) const;
  bool     ever(unsigned pu, uint8_t flag, uint64_t from, uint64_t to) const;

  // cycles in [from, to) in which a flag of some PU takes a new value
  std::vector<uint64_t> changes(uint64_t from, uint64_t to) const;

  // first cycle at or after from with the flag in effect, or UINT64_MAX
  uint64_t first_with(unsigned pu, uint8_t flag, uint64_t from) const;

  // window phase of a cycle, for a design whose phase is 0 after reset
  unsigned phase(uint64_t cycle) const;

  // lowest duty in effect in [from, to) while some PU of the mask is throttled, 0 if none is
  uint32_t throttle_duty(uint16_t pu_mask, uint64_t from, uint64_t to) const;

 private:
  struct Step {
    uint64_t cycle;
    bool     valid;
    unsigned code;
  };
  struct RegWrite {
    uint64_t    cycle;
    ThermalRegs regs;
  };
  struct Effect {
    uint64_t cycle;
    uint8_t  flags;
    unsigned code;
    bool     seen;
  };

  void                       rebuild() const;
  const std::vector<Effect>& effects(unsigned pu) const;

  unsigned                          num_pu_;
  unsigned                          idle_code_;
  uint64_t                          origin_ = 0;
  std::vector<std::vector<Step>>    steps_;
  std::vector<RegWrite>             writes_;
  mutable bool                      stale_ = true;
  mutable std::vector<std::vector<Effect>> effects_;
};

// ============================================================================
// Throttled bounds (interface specification, section 12.3)
// ============================================================================

uint64_t throttled(uint64_t cycles, uint32_t duty);

uint64_t gemm_throttled_bound(const GemmArgs& gemm, unsigned dim, const GemmPlan& plan, const Latency& latency,
                              uint32_t duty);

// collective bound of section 12.1 from its stream term, throttled when duty is nonzero
uint64_t collective_bound(unsigned hops, uint64_t t_stream, const Latency& latency, uint32_t duty);

// most beats one read port of a throttled PU may issue in an interval of the given length
uint64_t read_beat_limit(uint64_t cycles, uint32_t duty);

}  // namespace gn
