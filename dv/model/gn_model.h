// ============================================================================
// gn_model.h : transaction-level model of the command engine
// ============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "gn_command.h"
#include "gn_gemm.h"
#include "gn_memory.h"
#include "gn_vector.h"

namespace gn {

// Beats a VECTOR reads on one PU, with repeats, and the bytes it writes
struct VectorRegions {
  std::vector<Range> reads;
  std::vector<Range> writes;
};

VectorRegions vector_regions(const VectorBody& body, const SparseMemory& memory);

CmdSlot encode_vector(const Header& header, const VectorBody& body);

// An error response that the HBM port model will return. The harness fills
// in the burst address it answered with the error.
struct HbmFault {
  unsigned pu         = 0;
  uint64_t address    = 0;
  uint8_t  code       = kErrRdSlverr;
  uint64_t burst_addr = 0;
};

// Outcome of one command, in ring order.
struct Outcome {
  CplRecord          record;
  uint64_t           bound = kShortCommandBound;
  bool               error = false;
  ErrRecord          error_record;
  std::vector<Range> reads_per_pu[16];
  std::vector<Range> weight_reads_per_pu[16];
};

class Model {
 public:
  explicit Model(const Config& cfg);

  const Config& config() const { return cfg_; }

  // Copies the feature flags of flags, for a test of an unbuilt feature.
  void set_features(const Config& flags);

  // ==========================================================================
  // Host-visible state
  // ==========================================================================

  std::vector<SparseMemory>       hbm;
  std::vector<std::vector<Range>> writable;
  std::vector<std::vector<Range>> unspecified;

  uint32_t              cmd_size = 0;
  uint32_t              cmd_head = 0;
  uint32_t              cpl_size = 0;
  uint32_t              cpl_tail = 0;
  bool                  phase    = true;
  uint32_t              seq      = 0;
  std::vector<uint32_t> sem;
  bool                  err_halt = false;
  std::deque<ErrRecord> err_log;
  uint32_t              err_overflow = 0;

  uint32_t irq_status    = 0;
  uint32_t irq_mask      = 0;
  uint32_t coal_count    = 1;
  uint32_t uncounted     = 0;
  unsigned msi_events    = 0;

  std::vector<HbmFault> faults;
  Latency               latency;

  // Set by a test around commands that run on a throttled PU, so that their
  // bounds are those of section 12.3 at this duty. Zero is unthrottled.
  uint32_t throttle_duty = 0;

  // Set by a test that expects every VECTOR operator. Otherwise only the
  // operators that this release builds run (vector_runs), and a legal
  // VECTOR with any other operator completes UNSUPPORTED.
  bool vector_built = false;

  bool vector_runs(const CmdSlot& slot) const;

  // PUs whose critical flag is set while the next GEMM with an item on them
  // runs. Each entry fails one such command with code 0x08.
  std::vector<unsigned> critical_pus;

  // Tags of commands that fail before an earlier command does. Such a command
  // runs although the earlier failure halts the ring, keeps its own status
  // and record, and its error record comes before the earlier one's.
  std::vector<uint64_t> early_failures;

  // Tags of collectives and GEMMs whose watchdog expires. Such a command
  // fails with code 0x07 as an error of PU 0xFF unless a PU reports another
  // error. A GEMM then has ERR_PU_MASK 0, and a collective leaves it open on
  // its members (Known Issues, section 2).
  std::vector<uint64_t> watchdog_tags;

  // ==========================================================================
  // Host actions
  // ==========================================================================

  void power_on_reset();
  void engine_reset(uint32_t cmd_tail);
  void clear_error() { err_halt = false; }
  void write_irq_mask(uint32_t value);
  void write_irq_status(uint32_t value) { irq_status &= ~value; }
  void write_sem(unsigned index, uint32_t value) { sem.at(index) = value; }
  void pop_error();
  void raise(unsigned cause);

  // ==========================================================================
  // Commands
  // ==========================================================================

  // true while the command's semaphore conditions hold its dispatch
  bool blocked(const CmdSlot& slot) const;

  // The command was fetched and retires next in ring order.
  Outcome execute(const CmdSlot& slot);

  // The command was fetched and then dropped by an engine reset.
  void cancel(const CmdSlot& slot);

  uint64_t cycle_bound(const CmdSlot& slot) const;

  // A command that never retired may still have written its Y block.
  void leave_pending(const CmdSlot& slot) { mark_outputs(slot, true); }

 private:
  bool illegal_command(const CmdSlot& slot, std::string* reason) const;
  void mark_outputs(const CmdSlot& slot, bool unspecified_data);
  void mark_collective_outputs(const CmdSlot& slot, bool unspecified_data);
  void run_collective(const CmdSlot& slot, Outcome& outcome);
  bool vector_illegal(const CmdSlot& slot) const;
  uint64_t vector_cycle_bound(const CmdSlot& slot) const;
  void mark_vector_outputs(const CmdSlot& slot, bool unspecified_data);
  void run_vector(const CmdSlot& slot, Outcome& outcome);
  void push_error(const ErrRecord& record);
  void retire(Outcome& outcome, const Header& header);

  Config   cfg_;
  bool     early_ = false;
  uint32_t halt_seq_ = 0;
};

}  // namespace gn
