// ============================================================================
// gn_gemm.cpp : GEMM legality, placement, layout, result and bound
// ============================================================================

#include "gn_gemm.h"

#include <algorithm>
#include <bitset>

#include "gn_collective.h"
#include "gn_fp.h"
#include "gn_partition.h"

namespace gn {

bool in_ranges(const std::vector<Range>& ranges, uint64_t address) {
  for (const Range& range : ranges) {
    if (address >= range.begin && address < range.end) {
      return true;
    }
  }
  return false;
}

uint64_t round_up(uint64_t value, uint64_t step) {
  return (value + step - 1) / step * step;
}

uint64_t ceil_div(uint64_t value, uint64_t step) {
  return (value + step - 1) / step;
}

// ============================================================================
// Shape and dataflow
// ============================================================================

unsigned shape_rows(unsigned dim, unsigned m) {
  if (m <= dim / 4) {
    return dim / 4;
  }
  if (m <= dim / 2) {
    return dim / 2;
  }
  return dim;
}

uint8_t resolve_dataflow(unsigned dim, uint8_t requested, uint32_t k, uint32_t n_shard, bool k_tiles) {
  if (requested == kDfOs || requested == kDfIs) {
    return requested;
  }
  if (k_tiles && k > 4 * dim) {
    return kDfOs;
  }
  const uint64_t k64 = k;
  const uint64_t n64 = n_shard;
  if (2 * k64 >= 3 * n64) {
    return kDfOs;
  }
  if (2 * n64 >= 3 * k64) {
    return kDfIs;
  }
  const uint64_t k_padded = round_up(k64, 8);
  const uint64_t n_padded = round_up(n64, 8);
  const uint64_t os_cost  = ceil_div(ceil_div(n64, dim), 4) * k_padded;
  const uint64_t is_cost  = ceil_div(ceil_div(k64, dim), 4) * n_padded;
  return os_cost <= is_cost ? kDfOs : kDfIs;
}

// ============================================================================
// K tiles and activation chunks
// ============================================================================

bool chunked(uint32_t m, uint32_t k) {
  return uint64_t{m} * round_up(k, 64) > kActivationBytes;
}

uint32_t chunk_columns(uint32_t m) {
  return 128 * (256 / m);
}

uint32_t chunk_count(uint32_t m, uint32_t k) {
  return chunked(m, k) ? static_cast<uint32_t>(ceil_div(k, chunk_columns(m))) : 1;
}

uint32_t k_tiles(unsigned cols, uint32_t k) {
  return static_cast<uint32_t>(ceil_div(k, cols));
}

unsigned is_step_spacing(unsigned rows) {
  return std::max(1u, rows / 8);
}

uint32_t tile_groups(unsigned cols, uint32_t m, uint32_t k, uint32_t n_shard) {
  if (!chunked(m, k)) {
    return 1;
  }
  return static_cast<uint32_t>(ceil_div(ceil_div(n_shard, cols), kResultSlots));
}

// ============================================================================
// Placement
// ============================================================================

GemmPlan plan_gemm(const Config& cfg, const CmdSlot& slot) {
  GemmPlan       plan;
  const Header   header = decode_header(slot);
  const GemmArgs gemm   = decode_gemm(slot);
  const unsigned dim    = cfg.array_dim;

  auto illegal = [&](const char* reason) {
    plan.illegal = true;
    plan.reason  = reason;
    return plan;
  };

  // reserved body fields
  const uint64_t mode = slot.words[4];
  if ((mode & 0xCull) != 0 || (mode & 0xC0ull) != 0 || ((mode >> 11) & 0x1FFFFFull) != 0) {
    return illegal("reserved mode bits");
  }
  // Word 12 holds ROOT in bits 7:0 once the selection table is built.
  const uint64_t root_field = cfg.policy_table ? 0xFFull : 0;
  for (unsigned w = 12; w < 16; ++w) {
    if ((slot.words[w] & ~(w == 12 ? root_field : 0)) != 0) {
      return illegal("reserved word");
    }
  }

  // operands
  const uint32_t valid_pus = (1u << cfg.num_pu) - 1u;
  if (header.pu_mask == 0 || (header.pu_mask & ~valid_pus) != 0) {
    return illegal("pu mask");
  }
  if (gemm.m == 0 || gemm.m > dim) {
    return illegal("M");
  }
  if (gemm.k == 0 || gemm.k > cfg.max_k) {
    return illegal("K");
  }
  if (gemm.n == 0) {
    return illegal("N");
  }
  for (uint64_t address : {gemm.x_addr, gemm.w_addr, gemm.ws_addr, gemm.r_addr, gemm.y_addr}) {
    if ((address >> 32) != 0) {
      return illegal("address above bit 31");
    }
  }
  for (uint64_t value : {gemm.x_addr, gemm.y_addr, gemm.r_addr, gemm.ws_addr, uint64_t{gemm.x_stride},
                         uint64_t{gemm.y_stride}, uint64_t{gemm.r_stride}}) {
    if (value % 64 != 0) {
      return illegal("alignment");
    }
  }
  if (gemm.w_addr % 256 != 0) {
    return illegal("weight alignment");
  }
  if (gemm.dtype > kFp8) {
    return illegal("dtype");
  }
  if (header.dataflow == 3) {
    return illegal("dataflow");
  }
  if (header.policy > kPolIsSt) {
    return illegal("policy");
  }

  // policy
  const unsigned pu_count = static_cast<unsigned>(std::bitset<16>(header.pu_mask).count());
  uint8_t        policy   = header.policy;
  if (cfg.policy_table) {
    const unsigned root = gemm_root(slot);
    if (root >= cfg.num_pu) {
      return illegal("ROOT");
    }
    if (root != 0 && policy != kPolAuto && policy != kPolIsS) {
      return illegal("ROOT with a policy other than IS-S");
    }
    if (policy == kPolAuto && pu_count > 1) {
      policy = select_policy(cfg, header, gemm, root, gemm.x_gather);
      if (policy == kPolAuto) {
        return illegal("no row of the selection table");
      }
    }
  }
  if (policy == kPolAuto) {
    policy = pu_count == 1 ? kPolSingle : kPolOsS;
  }
  if (policy == kPolSingle && pu_count != 1) {
    return illegal("single policy with several PUs");
  }
  if (policy == kPolOsS && gemm.n % pu_count != 0) {
    return illegal("N not a multiple of the PU count");
  }

  plan.rows = shape_rows(dim, gemm.m);
  plan.cols = dim * dim / plan.rows;

  // activation all-gather, every limit checked before the commit
  const uint64_t rsize = gemm.residual_bf16 ? 2 : 4;
  if (gemm.x_gather) {
    if (header.policy != kPolAuto && header.policy != kPolOsS) {
      return illegal("X_GATHER needs OS-S");
    }
    if (pu_count < 2) {
      return illegal("X_GATHER with one PU");
    }
    const uint64_t ns       = gemm.n / pu_count;
    const uint64_t k_slice  = gemm.k / pu_count;
    const uint64_t residual = gemm.residual_en ? uint64_t{gemm.m} * round_up(ns * rsize, 64) : 0;
    auto unsupported = [&](const char* reason) {
      plan.unsupported = true;
      plan.reason      = reason;
      return plan;
    };
    if (header.dataflow == kDfIs || (header.dataflow == kDfAuto && 2ull * gemm.k < 3 * ns)) {
      return unsupported("X_GATHER needs OS by the first rule");
    }
    if (gemm.k % (64u * pu_count) != 0) {
      return unsupported("X_GATHER K not a multiple of 64 P");
    }
    if (pu_count * round_up(uint64_t{gemm.m} * k_slice, 256) > 65536) {
      return unsupported("X_GATHER slices exceed the activation buffer");
    }
    if (4 * ns + residual > 32768) {
      return unsupported("X_GATHER scales and residual exceed the accumulator buffer");
    }
    plan.gather  = true;
    plan.k_slice = static_cast<uint32_t>(k_slice);
  }

  if (policy == kPolIsS || policy == kPolOsSt || policy == kPolIsSt) {
    // The partition model decides legality. It checks the operands through a
    // one-PU GEMM without ROOT, so this does not recurse.
    if (cfg.policy_table) {
      const PartitionPlan partition = plan_partition(cfg, slot);
      if (partition.illegal) {
        plan.illegal = true;
        plan.reason  = partition.reason;
        return plan;
      }
    }
    plan.unsupported = true;
    plan.reason      = "policy not built";
    return plan;
  }

  // work items in ascending PU order
  const uint32_t n_shard = gemm.n / pu_count;
  unsigned       shard   = 0;
  for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
    if ((header.pu_mask >> pu) & 1u) {
      WorkItem item;
      item.pu       = pu;
      item.shard    = shard++;
      item.n_shard  = n_shard;
      item.dataflow = resolve_dataflow(dim, header.dataflow, gemm.k, n_shard, cfg.k_tiles);
      plan.items.push_back(item);
    }
  }

  // chain ranks, the slices in arrival order and the longest ring gap
  if (plan.gather) {
    const std::vector<unsigned> chain = chain_order(cfg);
    std::vector<unsigned>       positions;
    std::vector<unsigned>       shard_by_rank;
    for (unsigned position = 0; position < chain.size(); ++position) {
      if ((header.pu_mask >> chain[position]) & 1u) {
        for (WorkItem& item : plan.items) {
          if (item.pu == chain[position]) {
            item.rank = static_cast<unsigned>(positions.size());
            shard_by_rank.push_back(item.shard);
          }
        }
        positions.push_back(position);
      }
    }
    for (WorkItem& item : plan.items) {
      for (unsigned j = 0; j < pu_count; ++j) {
        item.slots.push_back(shard_by_rank[(item.rank + j) % pu_count]);
      }
    }
    for (size_t i = 0; i < positions.size(); ++i) {
      const unsigned next = i + 1 < positions.size() ? positions[i + 1]
                                                     : positions[0] + static_cast<unsigned>(chain.size());
      plan.gather_hops = std::max(plan.gather_hops, next - positions[i]);
    }
    return plan;
  }

  // limits
  const WorkItem& first       = plan.items.front();
  const uint64_t  scale_bytes = 4ull * n_shard;
  const uint64_t  residual    = gemm.residual_en ? uint64_t{gemm.m} * round_up(n_shard * rsize, 64) : 0;
  const bool      long_is     = first.dataflow == kDfIs && gemm.k > plan.cols;
  const bool      chunks      = chunked(gemm.m, gemm.k);
  if (scale_bytes + residual > 32768) {
    plan.unsupported = true;
    plan.reason      = "operands do not fit";
  } else if (!cfg.k_tiles && long_is) {
    plan.unsupported = true;
    plan.reason      = "IS with K above one tile";
  } else if (!cfg.chunked_loads && chunks) {
    plan.unsupported = true;
    plan.reason      = "operands do not fit";
  }
  return plan;
}

// ============================================================================
// Weight layout
// ============================================================================

uint64_t weight_offset(unsigned dim, uint8_t dataflow, uint32_t k_total, uint32_t n_total, uint32_t k,
                       uint32_t n) {
  if (dataflow == kDfIs) {
    const uint64_t n_padded = round_up(n_total, 8);
    return (k / dim) * n_padded * dim + uint64_t{n} * dim + (k % dim);
  }
  const uint64_t k_padded = round_up(k_total, 8);
  return (n / dim) * k_padded * dim + uint64_t{k} * dim + (n % dim);
}

uint32_t gathered_row(const std::vector<unsigned>& slots, uint32_t k_slice, uint32_t k) {
  const unsigned slice = k / k_slice;
  for (unsigned j = 0; j < slots.size(); ++j) {
    if (slots[j] == slice) {
      return j * k_slice + k % k_slice;
    }
  }
  return k;
}

uint64_t weight_bytes(unsigned dim, uint8_t dataflow, uint32_t k_total, uint32_t n_total) {
  if (dataflow == kDfIs) {
    return ceil_div(k_total, dim) * round_up(n_total, 8) * dim;
  }
  return ceil_div(n_total, dim) * round_up(k_total, 8) * dim;
}

void store_weights(SparseMemory& memory, uint64_t w_addr, unsigned dim, uint8_t dataflow, uint32_t k_total,
                   uint32_t n_total, const std::vector<uint8_t>& w, const std::vector<unsigned>& slots,
                   uint32_t k_slice) {
  for (uint32_t k = 0; k < k_total; ++k) {
    const uint32_t row = slots.empty() ? k : gathered_row(slots, k_slice, k);
    for (uint32_t n = 0; n < n_total; ++n) {
      memory.write(w_addr + weight_offset(dim, dataflow, k_total, n_total, row, n),
                   w[uint64_t{k} * n_total + n]);
    }
  }
}

// ============================================================================
// Reads, writes and result
// ============================================================================

ReadRegions gemm_reads(const GemmArgs& gemm, unsigned dim, const GemmPlan& plan, const WorkItem& item) {
  ReadRegions    regions;
  const uint64_t rsize = gemm.residual_bf16 ? 2 : 4;
  for (uint32_t m = 0; m < gemm.m; ++m) {
    const uint64_t row = gemm.x_addr + uint64_t{m} * gemm.x_stride;
    if (plan.gather) {
      regions.reserved.push_back({row, row + plan.k_slice});
    } else {
      regions.reserved.push_back({row, row + round_up(gemm.k, 64)});
    }
  }
  regions.reserved.push_back({gemm.ws_addr, gemm.ws_addr + round_up(4ull * item.n_shard, 64)});
  if (gemm.residual_en) {
    for (uint32_t m = 0; m < gemm.m; ++m) {
      const uint64_t row = gemm.r_addr + uint64_t{m} * gemm.r_stride;
      regions.reserved.push_back({row, row + round_up(item.n_shard * rsize, 64)});
    }
  }
  regions.weight.push_back(
      {gemm.w_addr, gemm.w_addr + weight_bytes(dim, item.dataflow, gemm.k, item.n_shard)});
  regions.x_reads = tile_groups(dim * dim / shape_rows(dim, gemm.m), gemm.m, gemm.k, item.n_shard);
  return regions;
}

std::vector<Range> gemm_writes(const GemmArgs& gemm, const WorkItem& item) {
  std::vector<Range> ranges;
  const uint64_t     row_bytes = uint64_t{item.n_shard} * out_size(gemm.out_fmt);
  for (uint32_t m = 0; m < gemm.m; ++m) {
    const uint64_t row = gemm.y_addr + uint64_t{m} * gemm.y_stride;
    ranges.push_back({row, row + row_bytes});
  }
  return ranges;
}

int64_t gemm_accumulate(const GemmArgs& gemm, unsigned dim, const WorkItem& item, const SparseMemory& memory,
                        uint32_t m, uint32_t n) {
  int64_t        acc = 0;
  const uint64_t row = gemm.x_addr + uint64_t{m} * gemm.x_stride;
  for (uint32_t k = 0; k < gemm.k; ++k) {
    const uint8_t x = memory.read(row + k);
    const uint8_t w = memory.read(gemm.w_addr + weight_offset(dim, item.dataflow, gemm.k, item.n_shard, k, n));
    if (gemm.dtype == kInt8) {
      acc += int64_t{static_cast<int8_t>(x)} * int64_t{static_cast<int8_t>(w)};
    } else {
      acc += int64_t{fp8_operand_units(x)} * int64_t{fp8_operand_units(w)};
    }
  }
  return acc;
}

float gemm_epilogue(const GemmArgs& gemm, const SparseMemory& memory, uint32_t m, uint32_t n, int64_t acc) {
  const int   lsb_exponent = gemm.dtype == kInt8 ? 0 : -18;
  const float f0           = fp32_from_fixed(acc, lsb_exponent);
  const float f1           = fp32_mul(f0, bits_float(gemm.x_scale));
  const float scale        = bits_float(memory.read_u32(gemm.ws_addr + 4ull * n));
  if (!gemm.residual_en) {
    return fp32_mul(f1, scale);
  }
  const uint64_t row = gemm.r_addr + uint64_t{m} * gemm.r_stride;
  float          residual;
  if (gemm.residual_bf16) {
    const uint16_t bits =
        static_cast<uint16_t>(memory.read(row + 2ull * n) | (memory.read(row + 2ull * n + 1) << 8));
    residual = bf16_decode(bits);
  } else {
    residual = bits_float(memory.read_u32(row + 4ull * n));
  }
  return fp32_fma(f1, scale, residual);
}

std::vector<uint8_t> encode_output(uint8_t out_fmt, float y, uint32_t out_scale) {
  switch (out_fmt) {
    case kOutFp32: {
      const uint32_t bits = float_bits(canonical(y));
      return {static_cast<uint8_t>(bits), static_cast<uint8_t>(bits >> 8), static_cast<uint8_t>(bits >> 16),
              static_cast<uint8_t>(bits >> 24)};
    }
    case kOutBf16: {
      const uint16_t bits = bf16_encode(y);
      return {static_cast<uint8_t>(bits), static_cast<uint8_t>(bits >> 8)};
    }
    case kOutFp8:
      return {fp8_encode(fp32_mul(y, bits_float(out_scale)))};
    default:
      return {static_cast<uint8_t>(int8_encode(fp32_mul(y, bits_float(out_scale))))};
  }
}

namespace {

int32_t operand_units(uint8_t dtype, uint8_t code) {
  return dtype == kInt8 ? int32_t{static_cast<int8_t>(code)} : fp8_operand_units(code);
}

// the encoded M x Ns block of one work item from X in units of the LSB
std::vector<uint8_t> compute_block(const GemmArgs& gemm, unsigned dim, const WorkItem& item,
                                   const SparseMemory& memory, const std::vector<int32_t>& x,
                                   const std::vector<unsigned>& slots, uint32_t k_slice) {
  const unsigned size = out_size(gemm.out_fmt);
  const uint32_t ns   = item.n_shard;

  std::vector<int32_t>       w(uint64_t{gemm.k} * ns);
  const std::vector<uint8_t> stored =
      memory.read_block(gemm.w_addr, weight_bytes(dim, item.dataflow, gemm.k, ns));
  for (uint32_t k = 0; k < gemm.k; ++k) {
    const uint32_t row = slots.empty() ? k : gathered_row(slots, k_slice, k);
    for (uint32_t n = 0; n < ns; ++n) {
      w[uint64_t{k} * ns + n] = operand_units(gemm.dtype, stored[weight_offset(dim, item.dataflow, gemm.k, ns, row, n)]);
    }
  }

  std::vector<uint8_t> block(uint64_t{gemm.m} * ns * size);
  std::vector<int64_t> acc(ns);
  for (uint32_t m = 0; m < gemm.m; ++m) {
    std::fill(acc.begin(), acc.end(), 0);
    for (uint32_t k = 0; k < gemm.k; ++k) {
      const int64_t  left = x[uint64_t{m} * gemm.k + k];
      const int32_t* row  = &w[uint64_t{k} * ns];
      for (uint32_t n = 0; n < ns; ++n) {
        acc[n] += left * row[n];
      }
    }
    for (uint32_t n = 0; n < ns; ++n) {
      const float                y     = gemm_epilogue(gemm, memory, m, n, acc[n]);
      const std::vector<uint8_t> bytes = encode_output(gemm.out_fmt, y, gemm.out_scale);
      std::copy(bytes.begin(), bytes.end(), block.begin() + (uint64_t{m} * ns + n) * size);
    }
  }
  return block;
}

void write_block(const GemmArgs& gemm, const WorkItem& item, SparseMemory& memory,
                 const std::vector<uint8_t>& block) {
  const uint64_t row_bytes = uint64_t{item.n_shard} * out_size(gemm.out_fmt);
  for (uint32_t m = 0; m < gemm.m; ++m) {
    const uint64_t row = gemm.y_addr + uint64_t{m} * gemm.y_stride;
    for (uint64_t i = 0; i < row_bytes; ++i) {
      memory.write(row + i, block[m * row_bytes + i]);
    }
  }
}

}  // namespace

void execute_gemm(const GemmArgs& gemm, unsigned dim, const WorkItem& item, SparseMemory& memory) {
  std::vector<int32_t> x(uint64_t{gemm.m} * gemm.k);
  for (uint32_t m = 0; m < gemm.m; ++m) {
    const std::vector<uint8_t> row = memory.read_block(gemm.x_addr + uint64_t{m} * gemm.x_stride, gemm.k);
    for (uint32_t k = 0; k < gemm.k; ++k) {
      x[uint64_t{m} * gemm.k + k] = operand_units(gemm.dtype, row[k]);
    }
  }
  write_block(gemm, item, memory, compute_block(gemm, dim, item, memory, x, {}, 0));
}

void execute_gather_gemm(const GemmArgs& gemm, unsigned dim, const GemmPlan& plan, std::vector<SparseMemory>& hbm) {
  // slice s of X comes from the member that computes shard s, at X_ADDR
  std::vector<int32_t> x(uint64_t{gemm.m} * gemm.k);
  for (const WorkItem& owner : plan.items) {
    const uint64_t first = uint64_t{owner.shard} * plan.k_slice;
    for (uint32_t m = 0; m < gemm.m; ++m) {
      const std::vector<uint8_t> slice =
          hbm[owner.pu].read_block(gemm.x_addr + uint64_t{m} * gemm.x_stride, plan.k_slice);
      for (uint32_t k = 0; k < plan.k_slice; ++k) {
        x[uint64_t{m} * gemm.k + first + k] = operand_units(gemm.dtype, slice[k]);
      }
    }
  }
  std::vector<std::vector<uint8_t>> blocks;
  for (const WorkItem& item : plan.items) {
    blocks.push_back(compute_block(gemm, dim, item, hbm[item.pu], x, item.slots, plan.k_slice));
  }
  for (size_t i = 0; i < plan.items.size(); ++i) {
    write_block(gemm, plan.items[i], hbm[plan.items[i].pu], blocks[i]);
  }
}

// ============================================================================
// Cycle bound
// ============================================================================

uint64_t gemm_cycle_bound(const GemmArgs& gemm, unsigned dim, const GemmPlan& plan, const Latency& latency) {
  if (plan.illegal || plan.unsupported || plan.items.empty()) {
    return kShortCommandBound;
  }
  const GemmBoundTerms terms = gemm_bound_terms(gemm, dim, plan, latency);
  return terms.fixed + terms.t_res + terms.t_steps;
}

uint64_t gemm_item_steps(const GemmArgs& gemm, unsigned dim, const GemmPlan& plan, const WorkItem& item) {
  if (item.dataflow == kDfIs) {
    return uint64_t{item.n_shard} * k_tiles(plan.cols, gemm.k);
  }
  const uint64_t group = plan.cols / dim;
  const uint64_t tiles = ceil_div(ceil_div(item.n_shard, dim), group);
  return tiles * gemm.k;
}

GemmBoundTerms gemm_bound_terms(const GemmArgs& gemm, unsigned dim, const GemmPlan& plan, const Latency& latency) {
  if (plan.illegal || plan.unsupported || plan.items.empty()) {
    GemmBoundTerms terms;
    terms.fixed = kShortCommandBound;
    return terms;
  }
  const WorkItem& item     = plan.items.front();
  const uint64_t  ns       = item.n_shard;
  const uint64_t  m        = gemm.m;
  const uint64_t  k        = gemm.k;
  const uint64_t  rows     = plan.rows;
  const uint64_t  cols     = plan.cols;
  const uint64_t  rsize    = gemm.residual_bf16 ? 2 : 4;
  const uint64_t  osize    = out_size(gemm.out_fmt);
  const uint64_t  k_padded = round_up(k, 8);

  const uint64_t groups         = tile_groups(static_cast<unsigned>(cols), gemm.m, gemm.k, item.n_shard);
  const uint64_t reserved_bytes = groups * m * round_up(k, 64) + round_up(4 * ns, 64) +
                                  (gemm.residual_en ? m * round_up(ns * rsize, 64) : 0);
  uint64_t       t_res          = ceil_div(reserved_bytes, 128);

  // the own slice, scales and residual on the busier read port
  if (plan.gather) {
    uint64_t beats[2] = {0, 0};
    for (const Range& range : gemm_reads(gemm, dim, plan, item).reserved) {
      for (uint64_t beat = range.begin / 64 * 64; beat < range.end; beat += 64) {
        ++beats[(beat >> 8) & 1u];
      }
    }
    t_res = std::max(beats[0], beats[1]);
  }

  // one tile: compute, drain, epilogue at 16 lanes and accumulator buffer traffic
  const uint64_t residual_bytes = gemm.residual_en ? rsize * m * cols : 0;
  const uint64_t t_epi          = m * ceil_div(cols, 16);
  const uint64_t t_epi_reads    = t_epi + ceil_div(cols, 16) + (gemm.residual_en ? t_epi : 0);

  // chunk loads that wait for their half of the activation buffer
  const uint64_t chunk_total = chunk_count(gemm.m, gemm.k);
  const uint64_t chunk_wait  = (groups * chunk_total - 1) * (latency.read + 32);

  uint64_t drain = 2ull * dim + 32;
  uint64_t t_steps;
  if (item.dataflow == kDfOs && chunk_total > 1) {
    // tiles of the last chunk drain with accumulation and run their epilogues
    const uint64_t group  = cols / dim;
    const uint64_t panels = ceil_div(ns, dim);
    const uint64_t tiles  = ceil_div(panels, group);
    const uint64_t width  = chunk_columns(gemm.m);
    const uint64_t t_acc  = ceil_div(24 * m * cols + 4 * cols + residual_bytes, 256);
    const uint64_t t_read = ceil_div(8 * m * cols + 4 * cols + residual_bytes, 128);
    const uint64_t t_last = std::max<uint64_t>(
        {k_padded - (chunk_total - 1) * width, rows + 3ull * dim + 1, t_epi, t_acc, 2ull * dim + t_read});
    t_steps = std::max(tiles * ((chunk_total - 1) * width + t_last), ceil_div(panels * k_padded * dim, 128)) +
              chunk_wait;
    drain = 3ull * dim + 32;
  } else if (item.dataflow == kDfIs && k > cols) {
    const uint64_t spacing  = is_step_spacing(static_cast<unsigned>(rows));
    const uint64_t tiles    = ceil_div(ns, cols);
    const uint64_t n_padded = round_up(ns, 8);
    auto           pass     = [&](uint64_t width) { return std::max<uint64_t>(width * spacing, 4ull * dim); };
    t_steps = k_tiles(static_cast<unsigned>(cols), gemm.k) *
                  ((tiles - 1) * pass(cols) + pass(n_padded - (tiles - 1) * cols)) +
              chunk_wait;
  } else if (item.dataflow == kDfOs) {
    const uint64_t group  = cols / dim;
    const uint64_t panels = ceil_div(ns, dim);
    const uint64_t tiles  = ceil_div(panels, group);
    // the drain holds every bank for each row it writes, so the epilogue reads wait
    const uint64_t t_drain = m * cols / dim;
    const uint64_t t_tile  = std::max({k_padded, rows + dim, t_drain + t_epi_reads});
    t_steps = std::max(k_padded + (tiles - 1) * t_tile, ceil_div(panels * k_padded * dim, 128));
  } else {
    const uint64_t step   = std::max<uint64_t>(1, rows / 16);
    const uint64_t tiles  = ceil_div(ns, cols);
    const uint64_t t_write = ceil_div(cols, 4) * ceil_div(m, 8);
    const uint64_t t_tile  = std::max(cols * step, t_write + t_epi_reads);
    t_steps = (tiles - 1) * t_tile + (round_up(ns, 8) - (tiles - 1) * cols) * step;
  }

  const uint64_t width  = std::min(cols, ns);
  const uint64_t t_tail = ceil_div(rows * width, 16) + ceil_div(m * round_up(width * osize, 64), 64);

  GemmBoundTerms terms;
  terms.t_res   = t_res;
  terms.t_steps = t_steps;
  terms.fixed   = 64 + 2ull * latency.read + drain + t_tail + latency.response + 64;

  // first gather step, and any step slower than the array takes a slice
  if (plan.gather) {
    const uint64_t hops  = plan.gather_hops;
    const uint64_t flits = m * plan.k_slice / 64;
    const uint64_t step  = std::max(flits, 4 * hops + 16);
    const uint64_t lag   = step > plan.k_slice ? step - plan.k_slice : 0;
    terms.t_ag           = 4 * hops + 32 + (plan.items.size() - 1) * lag;
    terms.fixed += terms.t_ag;
  }
  return terms;
}

}  // namespace gn
