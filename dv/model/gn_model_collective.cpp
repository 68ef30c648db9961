// ============================================================================
// gn_model_collective.cpp : collective commands in the engine model
// ============================================================================

#include <algorithm>

#include "gn_collective.h"
#include "gn_model.h"

namespace gn {

void Model::mark_collective_outputs(const CmdSlot& slot, bool unspecified_data) {
  const CollectivePlan plan = plan_collective(cfg_, slot, latency);
  if (plan.illegal) {
    return;
  }
  for (unsigned pu = 0; pu < cfg_.num_pu; ++pu) {
    for (const Range& range : plan.writes[pu]) {
      writable[pu].push_back(range);
      if (unspecified_data) {
        unspecified[pu].push_back(range);
      }
    }
  }
}

// The error code, PU and address come from the lowest PU with an HBM error.
// Every PU that takes a poisoned flit for its own destination reports link
// poison and joins ERR_PU_MASK.
void Model::run_collective(const CmdSlot& slot, Outcome& outcome) {
  const Header         header = decode_header(slot);
  const CollectivePlan plan   = plan_collective(cfg_, slot, latency);
  CplRecord&           record = outcome.record;
  for (unsigned pu = 0; pu < cfg_.num_pu; ++pu) {
    outcome.weight_reads_per_pu[pu] = plan.reads[pu];
  }

  // faults that fall on this command's reads or writes
  std::vector<bool>     failed(cfg_.num_pu, false);
  std::vector<HbmFault> first(cfg_.num_pu);
  uint16_t              reporters = 0;
  for (auto fault = faults.begin(); fault != faults.end();) {
    const bool is_read = fault->code == kErrRdSlverr || fault->code == kErrRdDecerr;
    const bool hit     = fault->pu < cfg_.num_pu &&
                     in_ranges(is_read ? plan.reads[fault->pu] : plan.writes[fault->pu], fault->address);
    if (!hit) {
      ++fault;
      continue;
    }
    if (!failed[fault->pu]) {
      failed[fault->pu] = true;
      first[fault->pu]  = *fault;
    }
    reporters |= static_cast<uint16_t>(1u << fault->pu);
    if (is_read) {
      reporters |= poison_receivers(cfg_, slot, fault->pu);
    }
    fault = faults.erase(fault);
  }

  // A critical member fails with code 0x08 and poisons its flits. An HBM
  // error of the same PU takes precedence.
  for (auto hot = critical_pus.begin(); hot != critical_pus.end();) {
    if (*hot >= cfg_.num_pu || ((plan.members >> *hot) & 1u) == 0) {
      ++hot;
      continue;
    }
    if (!failed[*hot]) {
      failed[*hot] = true;
      first[*hot]  = HbmFault{*hot, 0, kErrThermal, 0};
    }
    reporters |= static_cast<uint16_t>(1u << *hot);
    reporters |= poison_receivers(cfg_, slot, *hot);
    hot = critical_pus.erase(hot);
  }

  for (unsigned pu = 0; pu < cfg_.num_pu; ++pu) {
    if (!failed[pu]) {
      continue;
    }
    const HbmFault& fault = first[pu];
    record.status         = kStatusFailed;
    record.err_code       = fault.code;
    record.err_pu_mask    = reporters;
    record.err_addr       = fault.burst_addr;
    outcome.error         = true;
    outcome.error_record  = ErrRecord{fault.code, header.opcode, static_cast<uint8_t>(pu), record.seq,
                                     fault.burst_addr};
    err_halt              = true;
    mark_outputs(slot, true);
    return;
  }

  // watchdog expiry with no PU error
  const auto expired = std::find(watchdog_tags.begin(), watchdog_tags.end(), header.tag);
  if (expired != watchdog_tags.end()) {
    watchdog_tags.erase(expired);
    record.status            = kStatusFailed;
    record.err_code          = kErrWatchdog;
    record.err_pu_mask       = 0;
    record.err_addr          = 0;
    outcome.error            = true;
    outcome.error_record     = ErrRecord{kErrWatchdog, header.opcode, 0xFF, record.seq, 0};
    err_halt                 = true;
    mark_outputs(slot, true);
    return;
  }

  mark_outputs(slot, false);
  execute_collective(cfg_, slot, hbm, unspecified);
  record.status = kStatusOk;
}

}  // namespace gn
