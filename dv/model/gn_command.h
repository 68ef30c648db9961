// ============================================================================
// gn_command.h : command slots, completion and error records
// ============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace gn {

// ============================================================================
// Configuration and encodings
// ============================================================================

struct Config {
  unsigned num_pu;
  unsigned array_dim;
  unsigned vec_lanes;
  unsigned mesh_width;
  unsigned max_k;
  unsigned num_sem;
  unsigned max_inflight;
  unsigned errlog_depth;
  unsigned ring_bytes;

  // Features that are specified and modelled but not built in this release.
  // Each stays off until its RTL is merged, so the model matches the block.
  bool k_tiles       = false;  // IS across K tiles, and OS for K above 4D in the dataflow rule
  bool chunked_loads = false;  // activations loaded in chunks
  bool policy_table  = false;  // POLICY 0 selection table, ROOT and the partitioned-policy rules
  bool moe_legality  = false;  // MOE body checked before it completes UNSUPPORTED
};

Config config_full();
Config config_dual();

// Sets the feature flags named in a comma-separated list (k_tiles,
// chunked_loads, policy_table, moe_legality). Returns false on an unknown name.
bool set_features(Config& cfg, const std::string& list, std::string* unknown);

enum Opcode : uint8_t {
  kOpNop       = 0x00,
  kOpGemm      = 0x01,
  kOpAttention = 0x02,
  kOpVector    = 0x03,
  kOpReduce    = 0x04,
  kOpBroadcast = 0x05,
  kOpShift     = 0x06,
  kOpMoe       = 0x07,
  kOpBarrier   = 0x08,
  kOpSemaphore = 0x09,
};

enum Status : uint8_t {
  kStatusOk          = 0,
  kStatusFailed      = 1,
  kStatusAborted     = 2,
  kStatusUnsupported = 3,
};

enum ErrCode : uint8_t {
  kErrNone       = 0x00,
  kErrRdSlverr   = 0x01,
  kErrRdDecerr   = 0x02,
  kErrWrSlverr   = 0x03,
  kErrWrDecerr   = 0x04,
  kErrEccUncorr  = 0x05,
  kErrIllegalCmd = 0x06,
  kErrWatchdog   = 0x07,
  kErrThermal    = 0x08,
  kErrLinkPoison = 0x09,
  kErrMsiWrite   = 0x0A,
};

enum DType : uint8_t { kInt8 = 0, kFp8 = 1 };
enum OutFmt : uint8_t { kOutFp32 = 0, kOutBf16 = 1, kOutFp8 = 2, kOutInt8 = 3 };
enum Dataflow : uint8_t { kDfAuto = 0, kDfOs = 1, kDfIs = 2 };
enum Policy : uint8_t {
  kPolAuto   = 0,
  kPolSingle = 1,
  kPolOsS    = 2,
  kPolIsS    = 3,
  kPolOsSt   = 4,
  kPolIsSt   = 5,
};
enum SemOp : uint8_t { kSemAdd = 0, kSemWait = 1 };

unsigned out_size(uint8_t out_fmt);

// ============================================================================
// Command slot
// ============================================================================

struct CmdSlot {
  std::array<uint64_t, 16> words{};

  std::vector<uint8_t> bytes() const;
};

struct Header {
  uint8_t  opcode         = kOpNop;
  bool     irq            = false;
  bool     sem_wait_en    = false;
  bool     sem_signal_en  = false;
  unsigned sem_wait_idx   = 0;
  unsigned sem_signal_idx = 0;
  uint16_t pu_mask        = 0;
  uint8_t  dataflow       = kDfAuto;
  uint8_t  policy         = kPolAuto;
  uint64_t tag            = 0;
  uint32_t sem_wait_value = 0;
  uint32_t sem_signal_amount = 0;
};

struct GemmArgs {
  uint32_t m             = 1;
  uint32_t k             = 1;
  uint32_t n             = 1;
  uint8_t  dtype         = kInt8;
  uint8_t  out_fmt       = kOutFp32;
  bool     residual_en   = false;
  bool     residual_bf16 = false;
  uint32_t x_scale       = 0x3F800000u;
  uint64_t x_addr        = 0;
  uint64_t w_addr        = 0;
  uint64_t ws_addr       = 0;
  uint64_t r_addr        = 0;
  uint64_t y_addr        = 0;
  uint32_t x_stride      = 0;
  uint32_t y_stride      = 0;
  uint32_t r_stride      = 0;
  uint32_t out_scale     = 0x3F800000u;
  bool     x_gather      = false;
};

struct SemArgs {
  uint32_t value = 0;
  uint8_t  op    = kSemAdd;
  unsigned idx   = 0;
};

CmdSlot encode_header(const Header& header);
CmdSlot encode_gemm(const Header& header, const GemmArgs& gemm);
CmdSlot encode_semaphore(const Header& header, const SemArgs& sem);

Header   decode_header(const CmdSlot& slot);
GemmArgs decode_gemm(const CmdSlot& slot);
SemArgs  decode_semaphore(const CmdSlot& slot);

// ============================================================================
// Completion and error records
// ============================================================================

struct CplRecord {
  uint64_t tag         = 0;
  uint32_t seq         = 0;
  uint8_t  opcode      = 0;
  uint8_t  status      = 0;
  bool     phase       = false;
  uint8_t  flags_rsvd  = 0;
  uint8_t  err_code    = 0;
  uint8_t  rsvd15      = 0;
  uint16_t err_pu_mask = 0;
  uint16_t rsvd18      = 0;
  uint32_t cycles      = 0;
  uint64_t err_addr    = 0;

  static CplRecord      unpack(const uint8_t* bytes);
  std::vector<uint8_t>  pack() const;
  std::string           describe() const;
};

// Compare every field the host can rely on. CYCLES is informational.
bool same_record(const CplRecord& expected, const CplRecord& observed, std::string* why);

struct ErrRecord {
  uint8_t  code   = 0;
  uint8_t  opcode = 0;
  uint8_t  pu     = 0;
  uint32_t seq    = 0;
  uint64_t addr   = 0;

  std::string describe() const;
};

}  // namespace gn
