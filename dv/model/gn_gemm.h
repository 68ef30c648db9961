// ============================================================================
// gn_gemm.h : GEMM legality, placement, layout, result and bound
// ============================================================================

#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "gn_command.h"
#include "gn_memory.h"

namespace gn {

struct Range {
  uint64_t begin;
  uint64_t end;
};

bool in_ranges(const std::vector<Range>& ranges, uint64_t address);

uint64_t round_up(uint64_t value, uint64_t step);
uint64_t ceil_div(uint64_t value, uint64_t step);

// ============================================================================
// Shape and dataflow
// ============================================================================

unsigned shape_rows(unsigned dim, unsigned m);
// k_tiles applies the first row of the rule, OS for K above 4D
uint8_t  resolve_dataflow(unsigned dim, uint8_t requested, uint32_t k, uint32_t n_shard, bool k_tiles = false);

// ============================================================================
// K tiles and activation chunks
// ============================================================================

constexpr uint64_t kActivationBytes = 65536;
constexpr uint64_t kResultSlots     = 4;

bool     chunked(uint32_t m, uint32_t k);
uint32_t chunk_columns(uint32_t m);
uint32_t chunk_count(uint32_t m, uint32_t k);
uint32_t k_tiles(unsigned cols, uint32_t k);
unsigned is_step_spacing(unsigned rows);

// groups of output tiles that share the result slots, each reading X once
uint32_t tile_groups(unsigned cols, uint32_t m, uint32_t k, uint32_t n_shard);

// ============================================================================
// Placement
// ============================================================================

// With X_GATHER, a member owns slice shard of X, and slots lists the slice
// held by each of its slots in arrival order, its own first.
struct WorkItem {
  unsigned              pu;
  unsigned              shard;
  uint32_t              n_shard;
  uint8_t               dataflow;
  unsigned              rank = 0;
  std::vector<unsigned> slots;
};

struct GemmPlan {
  bool                  illegal     = false;
  bool                  unsupported = false;
  std::string           reason;
  std::vector<WorkItem> items;
  unsigned              rows = 0;
  unsigned              cols = 0;
  bool                  gather      = false;
  uint32_t              k_slice     = 0;
  unsigned              gather_hops = 0;
};

// Reserved fields of the body are checked here, the header by the caller.
GemmPlan plan_gemm(const Config& cfg, const CmdSlot& slot);

// ============================================================================
// Weight layout
// ============================================================================

uint64_t weight_offset(unsigned dim, uint8_t dataflow, uint32_t k_total, uint32_t n_total, uint32_t k,
                       uint32_t n);

// stored row of logical row k in the gathered OS layout of a member
uint32_t gathered_row(const std::vector<unsigned>& slots, uint32_t k_slice, uint32_t k);
uint64_t weight_bytes(unsigned dim, uint8_t dataflow, uint32_t k_total, uint32_t n_total);

// w holds W[k, n] at k * n_total + n
// slots empty is the plain layout
void store_weights(SparseMemory& memory, uint64_t w_addr, unsigned dim, uint8_t dataflow, uint32_t k_total,
                   uint32_t n_total, const std::vector<uint8_t>& w, const std::vector<unsigned>& slots = {},
                   uint32_t k_slice = 0);

// ============================================================================
// Reads, writes and result
// ============================================================================

struct ReadRegions {
  std::vector<Range> reserved;
  std::vector<Range> weight;
  // times each X beat is read, once per tile group
  uint32_t           x_reads = 1;
};

ReadRegions        gemm_reads(const GemmArgs& gemm, unsigned dim, const GemmPlan& plan, const WorkItem& item);
std::vector<Range> gemm_writes(const GemmArgs& gemm, const WorkItem& item);

// exact accumulator in units of the format LSB
int64_t gemm_accumulate(const GemmArgs& gemm, unsigned dim, const WorkItem& item, const SparseMemory& memory,
                        uint32_t m, uint32_t n);

// epilogue steps 1 to 3, before the output conversion
float gemm_epilogue(const GemmArgs& gemm, const SparseMemory& memory, uint32_t m, uint32_t n, int64_t acc);

std::vector<uint8_t> encode_output(uint8_t out_fmt, float y, uint32_t out_scale);

// Reads every operand first, then writes the Y block of one work item. The
// gather form reads each slice of X from its owner and every operand of every
// member before it writes any Y block.
void execute_gemm(const GemmArgs& gemm, unsigned dim, const WorkItem& item, SparseMemory& memory);
void execute_gather_gemm(const GemmArgs& gemm, unsigned dim, const GemmPlan& plan,
                         std::vector<SparseMemory>& hbm);

// ============================================================================
// Cycle bound
// ============================================================================

struct Latency {
  unsigned read     = 150;
  unsigned response = 60;
};

uint64_t gemm_cycle_bound(const GemmArgs& gemm, unsigned dim, const GemmPlan& plan, const Latency& latency);

// the Tres and Tsteps terms of the bound, and the sum of all the others
struct GemmBoundTerms {
  uint64_t t_res   = 0;
  uint64_t t_steps = 0;
  uint64_t fixed   = 0;
  uint64_t t_ag    = 0;
};

GemmBoundTerms gemm_bound_terms(const GemmArgs& gemm, unsigned dim, const GemmPlan& plan, const Latency& latency);

// array steps of one work item (interface specification, section 5.2)
uint64_t gemm_item_steps(const GemmArgs& gemm, unsigned dim, const GemmPlan& plan, const WorkItem& item);

constexpr uint64_t kShortCommandBound = 200;

}  // namespace gn
