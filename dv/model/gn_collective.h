// ============================================================================
// gn_collective.h : REDUCE, BROADCAST and SHIFT reference model
// ============================================================================

#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "gn_command.h"
#include "gn_gemm.h"
#include "gn_memory.h"

namespace gn {

// ============================================================================
// Encodings
// ============================================================================

constexpr uint8_t kOutInt64 = 4;

enum Topo : uint8_t { kTopoChain = 0, kTopoRows = 1, kTopoColumns = 2 };

struct ReduceArgs {
  uint32_t rows       = 1;
  uint32_t cols       = 1;
  unsigned root       = 0;
  uint8_t  dtype      = kInt8;
  uint8_t  out_fmt    = kOutFp32;
  uint32_t scale      = 0x3F800000u;
  uint32_t out_scale  = 0x3F800000u;
  uint64_t src_addr   = 0;
  uint64_t dst_addr   = 0;
  uint32_t src_stride = 0;
  uint32_t dst_stride = 0;
};

struct BroadcastArgs {
  uint32_t rows       = 1;
  uint32_t row_bytes  = 8;
  unsigned src_pu     = 0;
  uint64_t src_addr   = 0;
  uint64_t dst_addr   = 0;
  uint32_t src_stride = 0;
  uint32_t dst_stride = 0;
};

struct ShiftArgs {
  uint32_t rows       = 1;
  uint32_t row_bytes  = 8;
  unsigned steps      = 1;
  uint8_t  topo       = kTopoChain;
  bool     reverse    = false;
  uint64_t src_addr   = 0;
  uint64_t dst_addr   = 0;
  uint32_t src_stride = 0;
  uint32_t dst_stride = 0;
  uint32_t dst_step   = 0;
};

CmdSlot encode_reduce(const Header& header, const ReduceArgs& args);
CmdSlot encode_broadcast(const Header& header, const BroadcastArgs& args);
CmdSlot encode_shift(const Header& header, const ShiftArgs& args);

ReduceArgs    decode_reduce(const CmdSlot& slot);
BroadcastArgs decode_broadcast(const CmdSlot& slot);
ShiftArgs     decode_shift(const CmdSlot& slot);

bool     is_collective(uint8_t opcode);
unsigned reduce_out_size(uint8_t out_fmt);

// ============================================================================
// Topology
// ============================================================================

// PU at each chain position
std::vector<unsigned> chain_order(const Config& cfg);

// SHIFT groups, each listed in the order of its DIR
std::vector<std::vector<unsigned>> shift_groups(const Config& cfg, uint16_t pu_mask, const ShiftArgs& args);

// ============================================================================
// Plan, legality and bound
// ============================================================================

struct CollectiveTerms {
  uint64_t f0     = 0;
  uint64_t f1     = 0;
  uint64_t fd     = 0;
  uint64_t wb     = 0;
  uint64_t flits  = 0;
  uint64_t hs     = 0;
  uint64_t bursts = 0;
  uint64_t tr     = 0;
  uint64_t hops   = 0;
  uint64_t stream = 0;
  uint64_t bound  = 0;
};

struct CollectivePlan {
  bool                            illegal = false;
  std::string                     reason;
  uint16_t                        members = 0;
  std::vector<std::vector<Range>> reads;    // source beats, per PU
  std::vector<std::vector<Range>> sources;  // source bytes, per PU
  std::vector<std::vector<Range>> writes;   // destination bytes, per PU
  CollectiveTerms                 terms;
};

// Reserved body fields are checked here, the header by the caller.
CollectivePlan plan_collective(const Config& cfg, const CmdSlot& slot, const Latency& latency);

// PUs that take a poisoned flit for their own destination when one member fails
uint16_t poison_receivers(const Config& cfg, const CmdSlot& slot, unsigned failing_pu);

// ============================================================================
// Results
// ============================================================================

// one output element of a sum, osize bytes little-endian
std::vector<uint8_t> reduce_element(const ReduceArgs& args, int64_t sum);

// Reads every source first, then writes every destination. Destination bytes
// that overlap a source of the same PU are added to that PU's unspecified list.
void execute_collective(const Config& cfg, const CmdSlot& slot, std::vector<SparseMemory>& hbm,
                        std::vector<std::vector<Range>>& unspecified);

}  // namespace gn
