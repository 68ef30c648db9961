// ============================================================================
// gn_counters.h : performance counter numbering and expected values
// ============================================================================

#pragma once

#include <cstdint>
#include <vector>

#include "gn_command.h"
#include "gn_model.h"

namespace gn {

// ============================================================================
// Numbering (interface specification, section 5.2)
// ============================================================================

constexpr uint16_t kRegPerfBase = 0x400;

constexpr unsigned kPerfCompleted     = 0;
constexpr unsigned kPerfInFlight      = 1;
constexpr unsigned kPerfFailed        = 120;
constexpr unsigned kPerfAborted       = 121;
constexpr unsigned kPerfAnyThrottled  = 122;
constexpr unsigned kPerfAnyCritical   = 123;

constexpr unsigned perf_busy(unsigned pu) { return 2 + 4 * pu; }
constexpr unsigned perf_read_bytes(unsigned pu) { return 3 + 4 * pu; }
constexpr unsigned perf_write_bytes(unsigned pu) { return 4 + 4 * pu; }
constexpr unsigned perf_macs(unsigned pu) { return 5 + 4 * pu; }
constexpr unsigned perf_weight_stall(unsigned pu) { return 128 + 4 * pu; }
constexpr unsigned perf_result_stall(unsigned pu) { return 129 + 4 * pu; }
constexpr unsigned perf_throttled(unsigned pu) { return 130 + 4 * pu; }
constexpr unsigned perf_items_done(unsigned pu) { return 131 + 4 * pu; }

constexpr uint16_t perf_offset(unsigned index) { return static_cast<uint16_t>(kRegPerfBase + 8 * index); }

bool perf_mapped(unsigned index, unsigned num_pu);

// ============================================================================
// Expected event counts
// ============================================================================

// The counts that follow from the records alone. Bytes, steps and items are
// exact for commands that retire OK; a failed or aborted GEMM is left out and
// its PUs are marked inexact.
struct CounterExpectation {
  explicit CounterExpectation(unsigned num_pu);

  uint64_t              completed = 0;
  uint64_t              failed    = 0;
  uint64_t              aborted   = 0;
  std::vector<uint64_t> read_bytes;
  std::vector<uint64_t> write_bytes;
  std::vector<uint64_t> steps;
  std::vector<uint64_t> items_done;
  std::vector<bool>     exact;

  void add(const Config& cfg, const CmdSlot& slot, const Outcome& outcome);
};

// beats that cover a list of byte ranges, each beat counted once per range
uint64_t beats_of(const std::vector<Range>& ranges);

}  // namespace gn
