// ============================================================================
// gn_model.cpp : transaction-level model of the command engine
// ============================================================================

#include "gn_model.h"

#include <algorithm>

#include "gn_collective.h"
#include "gn_moe.h"
#include "gn_thermal.h"

namespace gn {

namespace {

constexpr unsigned kIrqCompletion = 0;
constexpr unsigned kIrqError      = 1;

constexpr uint8_t kPuNone = 0xFF;

bool unsupported_opcode(uint8_t opcode) {
  return opcode == kOpAttention || opcode == kOpMoe;
}

}  // namespace

Model::Model(const Config& cfg) : cfg_(cfg) {
  for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
    hbm.emplace_back(pu + 1);
  }
  writable.resize(cfg.num_pu);
  unspecified.resize(cfg.num_pu);
  sem.assign(cfg.num_sem, 0);
}

// ============================================================================
// Host actions
// ============================================================================

void Model::power_on_reset() {
  cmd_size = 0;
  cmd_head = 0;
  cpl_size = 0;
  cpl_tail = 0;
  phase    = true;
  seq      = 0;
  sem.assign(cfg_.num_sem, 0);
  err_halt = false;
  err_log.clear();
  err_overflow = 0;
  irq_status   = 0;
  irq_mask     = 0;
  coal_count   = 1;
  uncounted    = 0;
}

void Model::set_features(const Config& flags) {
  cfg_.k_tiles       = flags.k_tiles;
  cfg_.chunked_loads = flags.chunked_loads;
  cfg_.policy_table  = flags.policy_table;
  cfg_.moe_legality  = flags.moe_legality;
}

void Model::engine_reset(uint32_t cmd_tail) {
  seq = 0;
  sem.assign(cfg_.num_sem, 0);
  err_halt = false;
  cmd_head = cmd_tail;
}

void Model::write_irq_mask(uint32_t value) {
  const uint32_t rising = irq_status & value & ~irq_mask;
  for (unsigned bit = 0; bit < 32; ++bit) {
    if ((rising >> bit) & 1u) {
      ++msi_events;
    }
  }
  irq_mask = value;
}

void Model::pop_error() {
  if (!err_log.empty()) {
    err_log.pop_front();
  }
}

void Model::raise(unsigned cause) {
  const uint32_t bit = 1u << cause;
  if ((irq_status & bit) == 0) {
    irq_status |= bit;
    if (irq_mask & bit) {
      ++msi_events;
    }
  }
}

void Model::push_error(const ErrRecord& record) {
  if (err_log.size() < cfg_.errlog_depth) {
    err_log.push_back(record);
  } else if (err_overflow != 0xFFFFFFFFu) {
    ++err_overflow;
  }
}

// ============================================================================
// Legality outside the GEMM body
// ============================================================================

bool Model::illegal_command(const CmdSlot& slot, std::string* reason) const {
  const Header   header = decode_header(slot);
  const uint64_t word   = slot.words[0];
  const uint64_t reserved_header = (0x1Full << 11) | (0x7ull << 21) | (0x7ull << 29) | (0x7FFull << 53);
  if (header.opcode > kOpSemaphore) {
    *reason = "unknown opcode";
    return true;
  }
  if ((word & reserved_header) != 0) {
    *reason = "reserved header bits";
    return true;
  }
  if (header.opcode == kOpNop || header.opcode == kOpBarrier) {
    for (unsigned w = 3; w < 16; ++w) {
      if (slot.words[w] != 0) {
        *reason = "body of a command without one";
        return true;
      }
    }
  }
  if (header.opcode == kOpSemaphore) {
    const uint64_t body = slot.words[3];
    if ((body & (0xFull << 34)) != 0 || (body >> 43) != 0 || ((body >> 32) & 0x3u) > kSemWait) {
      *reason = "semaphore body";
      return true;
    }
    for (unsigned w = 4; w < 16; ++w) {
      if (slot.words[w] != 0) {
        *reason = "semaphore reserved word";
        return true;
      }
    }
  }
  return false;
}

// ============================================================================
// Commands
// ============================================================================

bool Model::blocked(const CmdSlot& slot) const {
  if (err_halt) {
    return false;
  }
  const Header header = decode_header(slot);
  std::string  reason;
  if (illegal_command(slot, &reason)) {
    return false;
  }
  if (header.sem_wait_en && sem.at(header.sem_wait_idx) < header.sem_wait_value) {
    return true;
  }
  if (header.opcode == kOpSemaphore) {
    const SemArgs body = decode_semaphore(slot);
    if (body.op == kSemWait && sem.at(body.idx) < body.value) {
      return true;
    }
  }
  return false;
}

void Model::mark_outputs(const CmdSlot& slot, bool unspecified_data) {
  const Header header = decode_header(slot);
  if (is_collective(header.opcode)) {
    mark_collective_outputs(slot, unspecified_data);
    return;
  }
  if (header.opcode == kOpVector) {
    mark_vector_outputs(slot, unspecified_data);
    return;
  }
  if (header.opcode != kOpGemm) {
    return;
  }
  const GemmPlan plan = plan_gemm(cfg_, slot);
  if (plan.illegal || plan.unsupported) {
    return;
  }
  const GemmArgs gemm = decode_gemm(slot);
  for (const WorkItem& item : plan.items) {
    for (const Range& range : gemm_writes(gemm, item)) {
      writable[item.pu].push_back(range);
      if (unspecified_data) {
        unspecified[item.pu].push_back(range);
      }
    }
  }
}

void Model::cancel(const CmdSlot& slot) {
  ++seq;
  cmd_head = cmd_size == 0 ? 0 : (cmd_head + 1) % cmd_size;
  mark_outputs(slot, true);
}

uint64_t Model::cycle_bound(const CmdSlot& slot) const {
  const Header header = decode_header(slot);
  std::string  reason;
  if (illegal_command(slot, &reason)) {
    return kShortCommandBound;
  }
  if (is_collective(header.opcode)) {
    const CollectivePlan plan = plan_collective(cfg_, slot, latency);
    return plan.illegal ? kShortCommandBound : plan.terms.bound;
  }
  if (header.opcode == kOpVector && vector_runs(slot)) {
    return vector_illegal(slot) ? kShortCommandBound : vector_cycle_bound(slot);
  }
  if (header.opcode != kOpGemm) {
    return kShortCommandBound;
  }
  return gemm_throttled_bound(decode_gemm(slot), cfg_.array_dim, plan_gemm(cfg_, slot), latency, throttle_duty);
}

void Model::retire(Outcome& outcome, const Header& header) {
  CplRecord& record = outcome.record;
  if (record.status == kStatusOk && header.sem_signal_en) {
    sem.at(header.sem_signal_idx) += header.sem_signal_amount;
  }
  if (outcome.error) {
    const auto halting = std::find_if(err_log.begin(), err_log.end(),
                                      [this](const ErrRecord& entry) { return entry.seq == halt_seq_; });
    if (early_ && halting != err_log.end() && err_log.size() < cfg_.errlog_depth) {
      err_log.insert(halting, outcome.error_record);
    } else {
      push_error(outcome.error_record);
    }
    if (!early_) {
      halt_seq_ = record.seq;
    }
    raise(kIrqError);
  }
  early_ = false;
  record.phase = phase;
  cpl_tail     = (cpl_tail + 1) % cpl_size;
  if (cpl_tail == 0) {
    phase = !phase;
  }
  ++uncounted;
  if (uncounted >= std::max<uint32_t>(1, coal_count) || header.irq) {
    uncounted = 0;
    raise(kIrqCompletion);
  }
}

Outcome Model::execute(const CmdSlot& slot) {
  Outcome      outcome;
  CplRecord&   record = outcome.record;
  const Header header = decode_header(slot);
  record.tag    = header.tag;
  record.seq    = seq++;
  record.opcode = header.opcode;
  cmd_head      = (cmd_head + 1) % cmd_size;

  // fetched behind a failure, unless it failed first
  const auto early = std::find(early_failures.begin(), early_failures.end(), header.tag);
  early_           = err_halt && early != early_failures.end();
  if (early_) {
    early_failures.erase(early);
  }
  if (err_halt && !early_) {
    record.status = kStatusAborted;
    mark_outputs(slot, true);
    outcome.bound = 0;
    retire(outcome, header);
    return outcome;
  }

  std::string reason;
  GemmPlan    plan;
  bool        illegal = illegal_command(slot, &reason);
  if (!illegal && header.opcode == kOpGemm) {
    plan    = plan_gemm(cfg_, slot);
    illegal = plan.illegal;
  }
  if (!illegal && is_collective(header.opcode)) {
    illegal = plan_collective(cfg_, slot, latency).illegal;
  }
  if (!illegal && header.opcode == kOpVector) {
    illegal = vector_illegal(slot);
  }
  if (!illegal && header.opcode == kOpMoe && cfg_.moe_legality) {
    illegal = moe_check(cfg_, slot).illegal;
  }
  if (illegal) {
    record.status        = kStatusFailed;
    record.err_code      = kErrIllegalCmd;
    outcome.error        = true;
    outcome.error_record = ErrRecord{kErrIllegalCmd, header.opcode, kPuNone, record.seq, 0};
    err_halt             = true;
    outcome.bound        = kShortCommandBound;
    retire(outcome, header);
    return outcome;
  }

  outcome.bound = cycle_bound(slot);
  if (unsupported_opcode(header.opcode) || (header.opcode == kOpGemm && plan.unsupported) ||
      (header.opcode == kOpVector && !vector_runs(slot))) {
    record.status = kStatusUnsupported;
    retire(outcome, header);
    return outcome;
  }

  if (is_collective(header.opcode)) {
    run_collective(slot, outcome);
    retire(outcome, header);
    return outcome;
  }

  if (header.opcode == kOpVector) {
    run_vector(slot, outcome);
    retire(outcome, header);
    return outcome;
  }

  if (header.opcode == kOpSemaphore) {
    const SemArgs body = decode_semaphore(slot);
    if (body.op == kSemAdd) {
      sem.at(body.idx) += body.value;
    }
  }

  if (header.opcode == kOpGemm) {
    const GemmArgs gemm = decode_gemm(slot);
    uint16_t       failing_pus = 0;
    HbmFault       first_fault;
    bool           faulted     = false;
    for (const WorkItem& item : plan.items) {
      const ReadRegions reads = gemm_reads(gemm, cfg_.array_dim, plan, item);
      outcome.reads_per_pu[item.pu]        = reads.reserved;
      // a chunked item reads X once per group of output tiles
      for (uint32_t group = 1; group < reads.x_reads; ++group) {
        outcome.reads_per_pu[item.pu].insert(outcome.reads_per_pu[item.pu].end(), reads.reserved.begin(),
                                             reads.reserved.begin() + gemm.m);
      }
      outcome.weight_reads_per_pu[item.pu] = reads.weight;
      const std::vector<Range> writes      = gemm_writes(gemm, item);
      bool own_error = false;
      for (auto fault = faults.begin(); fault != faults.end();) {
        const bool is_read = fault->code == kErrRdSlverr || fault->code == kErrRdDecerr;
        const bool hit     = fault->pu == item.pu &&
                         (is_read ? (in_ranges(reads.reserved, fault->address) ||
                                     in_ranges(reads.weight, fault->address))
                                  : in_ranges(writes, fault->address));
        if (hit) {
          if (!own_error) {
            own_error = true;
            if (!faulted || item.pu < first_fault.pu) {
              first_fault = *fault;
              faulted     = true;
            }
          }
          failing_pus |= static_cast<uint16_t>(1u << item.pu);
          fault = faults.erase(fault);
        } else {
          ++fault;
        }
      }
      // A critical PU fails its item unless an HBM error of that item already has.
      const auto hot = std::find(critical_pus.begin(), critical_pus.end(), item.pu);
      if (hot != critical_pus.end()) {
        if (!own_error) {
          failing_pus |= static_cast<uint16_t>(1u << item.pu);
          if (!faulted || item.pu < first_fault.pu) {
            first_fault = HbmFault{item.pu, 0, kErrThermal, 0};
            faulted     = true;
          }
        }
        critical_pus.erase(hot);
      }
    }
    // The code, the address and the record's PU come from the lowest PU with
    // an error of its own (section 10). A gathering GEMM lists only the PUs
    // with errors of their own, not the members that took a poisoned slice.
    // A watchdog expiry gives the fields only when no PU met an error first.
    const auto expired = std::find(watchdog_tags.begin(), watchdog_tags.end(), header.tag);
    if (expired != watchdog_tags.end()) {
      watchdog_tags.erase(expired);
      if (!faulted) {
        record.status        = kStatusFailed;
        record.err_code      = kErrWatchdog;
        outcome.error        = true;
        outcome.error_record = ErrRecord{kErrWatchdog, header.opcode, kPuNone, record.seq, 0};
        err_halt             = true;
        mark_outputs(slot, true);
        retire(outcome, header);
        return outcome;
      }
    }
    if (faulted) {
      record.status        = kStatusFailed;
      record.err_code      = first_fault.code;
      record.err_pu_mask   = failing_pus;
      record.err_addr      = first_fault.burst_addr;
      outcome.error        = true;
      outcome.error_record = ErrRecord{first_fault.code, header.opcode, static_cast<uint8_t>(first_fault.pu),
                                       record.seq, first_fault.burst_addr};
      err_halt             = true;
      mark_outputs(slot, true);
      retire(outcome, header);
      return outcome;
    }
    mark_outputs(slot, false);
    if (plan.gather) {
      execute_gather_gemm(gemm, cfg_.array_dim, plan, hbm);
    } else {
      for (const WorkItem& item : plan.items) {
        execute_gemm(gemm, cfg_.array_dim, item, hbm[item.pu]);
      }
    }
  }

  record.status = kStatusOk;
  retire(outcome, header);
  return outcome;
}

}  // namespace gn
