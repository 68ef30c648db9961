// ============================================================================
// gn_partition.h : partitioned GEMM policies, placement and bounds
// ============================================================================

#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "gn_collective.h"
#include "gn_command.h"
#include "gn_gemm.h"
#include "gn_memory.h"

namespace gn {

// ============================================================================
// Uneven split and mesh grid
// ============================================================================

struct Part {
  uint32_t length = 0;
  uint32_t offset = 0;
};

Part split_part(uint32_t length, unsigned parts, unsigned index);

struct Grid {
  bool                  is_grid = false;
  std::vector<unsigned> rows;
  std::vector<unsigned> cols;
};

Grid mesh_grid(const Config& cfg, uint16_t pu_mask);

// hops along the closed chain ring in the downstream direction
unsigned ring_hops_downstream(const Config& cfg, unsigned from, unsigned to);

// ============================================================================
// Policy selection
// ============================================================================

unsigned gemm_root(const CmdSlot& slot);
void     set_gemm_root(CmdSlot& slot, unsigned root);

// the selection table for POLICY 0, kPolAuto when no row applies
uint8_t select_policy(const Config& cfg, const Header& header, const GemmArgs& gemm, unsigned root,
                      bool x_gather);

// ============================================================================
// Placement
// ============================================================================

struct ShardItem {
  unsigned pu       = 0;
  unsigned row_rank = 0;
  unsigned col_rank = 0;
  Part     k;
  Part     n;
  uint8_t  dataflow = kDfOs;
  bool     head     = false;
  bool     root     = false;
  unsigned head_pu  = 0;
  unsigned root_pu  = 0;
  unsigned bc_hops  = 0;
  unsigned red_hops = 0;
};

struct PartitionPlan {
  bool                   illegal     = false;
  bool                   unsupported = false;
  std::string            reason;
  uint8_t                policy = kPolAuto;
  unsigned               rows   = 0;
  unsigned               cols   = 0;
  std::vector<ShardItem> items;
};

PartitionPlan plan_partition(const Config& cfg, const CmdSlot& slot);

bool is_collective_policy(uint8_t policy, unsigned pu_count);

// ============================================================================
// Result and bound
// ============================================================================

// reads each member's operands from its own memory (X from its head) and
// writes the Y blocks of the roots
void execute_partition(const Config& cfg, const GemmArgs& gemm, const PartitionPlan& plan,
                       std::vector<SparseMemory>& memories);

struct PartitionBoundTerms {
  uint64_t member   = 0;
  uint64_t coupling = 0;
  uint64_t hops     = 0;
  uint64_t flits  = 0;
  uint64_t total  = 0;
};

PartitionBoundTerms partition_bound(const Config& cfg, const GemmArgs& gemm, const PartitionPlan& plan,
                                    const Latency& latency);

}  // namespace gn
