// ============================================================================
// gn_scoreboard.h : ring driver and checks against the reference model
// ============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "gn_attention.h"
#include "gn_harness.h"
#include "gn_model.h"

namespace gn {

// ============================================================================
// Register offsets and bits
// ============================================================================

enum Reg : uint16_t {
  kRegId           = 0x000,
  kRegVersion      = 0x004,
  kRegConfig       = 0x008,
  kRegCtrl         = 0x010,
  kRegStatus       = 0x014,
  kRegCmdBase      = 0x020,
  kRegCmdSize      = 0x024,
  kRegCmdTail      = 0x028,
  kRegCmdHead      = 0x02C,
  kRegCplBase      = 0x030,
  kRegCplSize      = 0x034,
  kRegCplTail      = 0x038,
  kRegCplHead      = 0x03C,
  kRegMsiAddrLo    = 0x040,
  kRegMsiAddrHi    = 0x044,
  kRegMsiData      = 0x048,
  kRegIrqStatus    = 0x050,
  kRegIrqMask      = 0x054,
  kRegIrqCoalCount = 0x058,
  kRegIrqCoalTimer = 0x05C,
  kRegWatchdog     = 0x060,
  kRegErrCount     = 0x070,
  kRegErrOverflow  = 0x074,
  kRegErrPop       = 0x078,
  kRegErrRec0      = 0x080,
  kRegErrRec1      = 0x084,
  kRegErrRec2      = 0x088,
  kRegErrRec3      = 0x08C,
  kRegSemBase      = 0x100,
};

constexpr uint32_t kCtrlEnable     = 1u << 0;
constexpr uint32_t kCtrlHalt       = 1u << 1;
constexpr uint32_t kCtrlEngReset   = 1u << 2;
constexpr uint32_t kCtrlClearError = 1u << 3;

constexpr uint32_t kStatusBusy    = 1u << 0;
constexpr uint32_t kStatusErrHalt = 1u << 1;
constexpr uint32_t kStatusEngRst  = 1u << 2;
constexpr uint32_t kStatusIdle    = 1u << 3;

constexpr uint32_t kIrqCompletionBit = 1u << 0;
constexpr uint32_t kIrqErrorBit      = 1u << 1;
constexpr uint32_t kIrqCplFullBit    = 1u << 4;

// ============================================================================
// GEMM stimulus
// ============================================================================

struct GemmSpec {
  uint32_t m             = 1;
  uint32_t k             = 64;
  uint32_t n             = 32;
  uint8_t  dtype         = kInt8;
  uint8_t  out_fmt       = kOutFp32;
  bool     residual      = false;
  bool     residual_bf16 = false;
  uint16_t pu_mask       = 1;
  uint8_t  policy        = kPolAuto;
  uint8_t  dataflow      = kDfAuto;
  bool     irq           = false;
  bool     x_gather      = false;
};

// ============================================================================
// ATTENTION reference
// ============================================================================

// Beats that an ATTENTION work item reads (section 9.1.5) and the bytes it
// writes, the same on every PU of its mask
struct AttentionRegions {
  std::vector<Range> reserved;
  std::vector<Range> stream;
  std::vector<Range> writes;
};

AttentionRegions attention_regions(const AttentionBody& body);

// bound of section 12.4, throttled by section 12.3 when duty is nonzero
uint64_t attention_cycle_bound(const AttentionBody& body, unsigned dim, const Latency& latency, uint32_t duty);

// ============================================================================
// Scoreboard
// ============================================================================

struct Submitted {
  CmdSlot  slot;
  uint64_t doorbell = 0;
  uint64_t deadline = 0;
  bool     bounded  = true;
  uint64_t visible  = 0;
};

class Scoreboard {
 public:
  Scoreboard(Harness& harness, Model& model, uint64_t seed);

  Harness& hw;
  Model&   model;

  uint32_t cmd_base  = 0x0000;
  uint32_t cmd_size  = 64;
  uint32_t cpl_base  = 0x2000;
  uint32_t cpl_size  = 128;
  uint32_t cmd_tail  = 0;
  uint32_t cpl_head  = 0;
  uint64_t msi_addr  = 0x00000040FEE00000ull;
  uint32_t msi_data  = 0x5A000001u;
  bool     irregular = false;
  bool     full_rate = true;
  bool     verbose   = false;
  bool     hung      = false;

  // The command engine of the model completes ATTENTION UNSUPPORTED, as the
  // release does. A test of the unbuilt command sets this flag, and the
  // scoreboard then runs every legal ATTENTION through the attention
  // reference of the model instead.
  bool attention_built = false;

  std::deque<Submitted> queue;
  std::vector<Outcome>  outcomes;
  std::vector<CplRecord> records;
  std::vector<CmdSlot>  all_slots;
  std::vector<uint64_t> measured;

  unsigned                 checks = 0;
  std::vector<std::string> errors;
  std::mt19937_64          random;
  uint64_t                 next_base = 0x100000;

  void check(bool condition, const std::string& text);

  // ring setup and traffic
  void     setup(uint32_t irq_mask = kIrqErrorBit);
  void     stage(const CmdSlot& slot, bool bounded = true);
  void     doorbell();
  uint32_t cpl_tail_now();
  bool     wait_visible(unsigned count, uint64_t budget);
  void     read_records(unsigned count);
  bool     drain(unsigned count, uint64_t budget);
  unsigned drain_halted(uint64_t budget);
  void     clear_error();
  uint64_t pending_bounds(unsigned count) const;
  void     check_error_log();

  // the model's outcome of the next command, with ATTENTION when it is built
  Outcome  run_model(const CmdSlot& slot);
  uint64_t bound_of(const CmdSlot& slot) const;
  bool     attention_runs(const CmdSlot& slot) const;
  void     cancel(const CmdSlot& slot);

  // stimulus
  CmdSlot gemm(const GemmSpec& spec, uint64_t tag);
  CmdSlot gemm_at(const GemmSpec& spec, uint64_t tag, uint64_t base);
  // new X, residual and Y, with the weights and scales of an earlier GEMM
  CmdSlot gemm_sharing(const GemmSpec& spec, uint64_t tag, const CmdSlot& owner);
  uint64_t allocate(uint64_t bytes);

  // end of test
  void finish();
  void check_memory();
  void check_reads();
  void check_registers();

 private:
  void    mark_attention(const CmdSlot& slot, bool unspecified_data);
  CmdSlot build_gemm(const GemmSpec& spec, uint64_t tag, uint64_t fixed_base, const GemmArgs* shared);
};

std::string hex_text(uint64_t value);

}  // namespace gn
