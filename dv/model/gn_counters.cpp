// ============================================================================
// gn_counters.cpp : performance counter numbering and expected values
// ============================================================================

#include "gn_counters.h"

namespace gn {

namespace {

constexpr uint64_t kBeat = 64;

}  // namespace

bool perf_mapped(unsigned index, unsigned num_pu) {
  if (index <= 1 + 4 * num_pu) {
    return true;
  }
  if (index >= kPerfFailed && index <= kPerfAnyCritical) {
    return true;
  }
  return index >= 128 && index < 128 + 4 * num_pu;
}

uint64_t beats_of(const std::vector<Range>& ranges) {
  uint64_t beats = 0;
  for (const Range& range : ranges) {
    if (range.end > range.begin) {
      const uint64_t first = range.begin / kBeat;
      const uint64_t last  = (range.end - 1) / kBeat;
      beats += last - first + 1;
    }
  }
  return beats;
}

CounterExpectation::CounterExpectation(unsigned num_pu)
    : read_bytes(num_pu, 0),
      write_bytes(num_pu, 0),
      steps(num_pu, 0),
      items_done(num_pu, 0),
      exact(num_pu, true) {}

void CounterExpectation::add(const Config& cfg, const CmdSlot& slot, const Outcome& outcome) {
  ++completed;
  const uint8_t status = outcome.record.status;
  failed += status == kStatusFailed ? 1 : 0;
  aborted += status == kStatusAborted ? 1 : 0;

  const Header header = decode_header(slot);
  if (header.opcode != kOpGemm) {
    return;
  }
  const GemmPlan plan = plan_gemm(cfg, slot);
  if (plan.illegal || plan.unsupported) {
    return;
  }
  const GemmArgs gemm = decode_gemm(slot);
  for (const WorkItem& item : plan.items) {
    if (status != kStatusOk) {
      exact[item.pu] = false;
      continue;
    }
    const ReadRegions reads = gemm_reads(gemm, cfg.array_dim, plan, item);
    read_bytes[item.pu] += kBeat * (beats_of(reads.reserved) + beats_of(reads.weight));
    if (reads.x_reads > 1) {
      const std::vector<Range> rows(reads.reserved.begin(), reads.reserved.begin() + gemm.m);
      read_bytes[item.pu] += kBeat * (reads.x_reads - 1) * beats_of(rows);
    }
    for (const Range& range : gemm_writes(gemm, item)) {
      write_bytes[item.pu] += range.end - range.begin;
    }
    steps[item.pu] += gemm_item_steps(gemm, cfg.array_dim, plan, item);
    ++items_done[item.pu];
  }
}

}  // namespace gn
