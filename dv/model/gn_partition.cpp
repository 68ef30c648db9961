// ============================================================================
// gn_partition.cpp : partitioned GEMM policies, placement and bounds
// ============================================================================

#include "gn_partition.h"

#include <algorithm>
#include <bitset>
#include <map>

#include "gn_fp.h"

namespace gn {

// ============================================================================
// Uneven split and mesh grid
// ============================================================================

Part split_part(uint32_t length, unsigned parts, unsigned index) {
  const uint32_t base  = length / parts;
  const uint32_t extra = length % parts;
  Part           part;
  part.length = base + (index < extra ? 1 : 0);
  part.offset = index * base + std::min<uint32_t>(index, extra);
  return part;
}

Grid mesh_grid(const Config& cfg, uint16_t pu_mask) {
  Grid     grid;
  unsigned row_bits = 0;
  unsigned col_bits = 0;
  for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
    if ((pu_mask >> pu) & 1u) {
      row_bits |= 1u << (pu / cfg.mesh_width);
      col_bits |= 1u << (pu % cfg.mesh_width);
    }
  }
  for (unsigned row = 0; row < cfg.num_pu / cfg.mesh_width; ++row) {
    if ((row_bits >> row) & 1u) {
      grid.rows.push_back(row);
    }
  }
  for (unsigned col = 0; col < cfg.mesh_width; ++col) {
    if ((col_bits >> col) & 1u) {
      grid.cols.push_back(col);
    }
  }

  // a grid holds every PU of its rows and columns
  unsigned product = 0;
  for (unsigned row : grid.rows) {
    for (unsigned col : grid.cols) {
      product |= 1u << (row * cfg.mesh_width + col);
    }
  }
  grid.is_grid = pu_mask != 0 && product == pu_mask;
  return grid;
}

unsigned ring_hops_downstream(const Config& cfg, unsigned from, unsigned to) {
  const std::vector<unsigned> order = chain_order(cfg);
  unsigned                    from_pos = 0;
  unsigned                    to_pos   = 0;
  for (unsigned pos = 0; pos < order.size(); ++pos) {
    if (order[pos] == from) {
      from_pos = pos;
    }
    if (order[pos] == to) {
      to_pos = pos;
    }
  }
  return (to_pos + cfg.num_pu - from_pos) % cfg.num_pu;
}

// ============================================================================
// Policy selection
// ============================================================================

unsigned gemm_root(const CmdSlot& slot) {
  return static_cast<unsigned>(slot.words[12] & 0xFFu);
}

void set_gemm_root(CmdSlot& slot, unsigned root) {
  slot.words[12] = (slot.words[12] & ~0xFFull) | (root & 0xFFu);
}

uint8_t select_policy(const Config& cfg, const Header& header, const GemmArgs& gemm, unsigned root,
                      bool x_gather) {
  const unsigned pu_count = static_cast<unsigned>(std::bitset<16>(header.pu_mask).count());
  const bool     root_in  = root < cfg.num_pu && ((header.pu_mask >> root) & 1u) != 0;
  const Grid     grid     = mesh_grid(cfg, header.pu_mask);
  const uint64_t nr       = grid.rows.size();
  const uint64_t nc       = grid.cols.size();
  const uint64_t m        = gemm.m;
  const uint64_t k        = gemm.k;
  const uint64_t n        = gemm.n;

  if (pu_count == 1) {
    return kPolSingle;
  }
  if (x_gather) {
    return kPolOsS;
  }
  if (n % pu_count == 0 && m * round_up(k, 64) <= 65536) {
    return kPolOsS;
  }
  if (root_in && k >= pu_count * std::max<uint64_t>(cfg.array_dim, 8 * m)) {
    return kPolIsS;
  }
  if (grid.is_grid && n >= nc && k >= nr && ((n >= k) == (nc >= nr))) {
    return kPolOsSt;
  }
  if (grid.is_grid && k >= nc && n >= nr && ((n >= k) != (nc >= nr))) {
    return kPolIsSt;
  }
  if (root_in && k >= pu_count) {
    return kPolIsS;
  }
  return kPolAuto;
}

bool is_collective_policy(uint8_t policy, unsigned pu_count) {
  return pu_count >= 2 && (policy == kPolIsS || policy == kPolOsSt || policy == kPolIsSt);
}

// ============================================================================
// Placement
// ============================================================================

namespace {

std::vector<unsigned> members_of(const Config& cfg, uint16_t pu_mask) {
  std::vector<unsigned> members;
  for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
    if ((pu_mask >> pu) & 1u) {
      members.push_back(pu);
    }
  }
  return members;
}

// activation, dataflow and burst limits of one shard, and the scale and
// residual limit of a root
const char* shard_limit(const Config& cfg, const GemmArgs& gemm, const PartitionPlan& plan, const ShardItem& item) {
  const unsigned dim   = cfg.array_dim;
  const uint64_t rsize = gemm.residual_bf16 ? 2 : 4;
  if (uint64_t{gemm.m} * round_up(item.k.length, 64) > 65536) {
    return "activations of a shard";
  }
  if (item.dataflow == kDfIs && item.k.length > plan.cols) {
    return "IS with K above C";
  }
  if (dim < 32) {
    const uint64_t panel = item.dataflow == kDfIs ? round_up(item.n.length, 8) : round_up(item.k.length, 8);
    if (panel % (256 / dim) != 0) {
      return "panel length";
    }
  }
  // a partitioned root loads its scales and residual per tile
  if (item.root && !is_collective_policy(plan.policy, static_cast<unsigned>(plan.items.size()))) {
    const uint64_t bytes =
        4ull * item.n.length + (gemm.residual_en ? uint64_t{gemm.m} * round_up(item.n.length * rsize, 64) : 0);
    if (bytes > 32768) {
      return "scales and residual of a root";
    }
  }
  return nullptr;
}

}  // namespace

PartitionPlan plan_partition(const Config& cfg, const CmdSlot& slot) {
  PartitionPlan  plan;
  const Header   header = decode_header(slot);
  const GemmArgs gemm   = decode_gemm(slot);
  const unsigned root   = gemm_root(slot);
  const unsigned dim    = cfg.array_dim;

  auto illegal = [&](const char* reason) {
    plan.illegal = true;
    plan.reason  = reason;
    return plan;
  };

  // operand rules, shared with the single-PU GEMM
  if ((slot.words[12] >> 8) != 0) {
    return illegal("reserved word 12 bits");
  }
  CmdSlot operands  = slot;
  operands.words[12] = 0;
  Header single     = header;
  single.policy     = kPolSingle;
  single.pu_mask    = static_cast<uint16_t>(header.pu_mask & (~header.pu_mask + 1u));
  if (header.pu_mask == 0 || (header.pu_mask >> cfg.num_pu) != 0) {
    return illegal("pu mask");
  }
  const CmdSlot head_only = encode_gemm(single, gemm);
  CmdSlot       check     = operands;
  check.words[0]          = head_only.words[0];
  const GemmPlan base     = plan_gemm(cfg, check);
  if (base.illegal) {
    return illegal(base.reason.c_str());
  }
  if (header.policy > kPolIsSt) {
    return illegal("policy");
  }

  // policy
  const std::vector<unsigned> members  = members_of(cfg, header.pu_mask);
  const unsigned              pu_count = static_cast<unsigned>(members.size());
  const bool root_in = root < cfg.num_pu && ((header.pu_mask >> root) & 1u) != 0;
  if (root >= cfg.num_pu) {
    return illegal("ROOT");
  }
  uint8_t policy = header.policy;
  if (policy != kPolAuto && policy != kPolIsS && root != 0) {
    return illegal("ROOT with a policy other than IS-S");
  }
  if (policy == kPolAuto) {
    policy = select_policy(cfg, header, gemm, root, false);
    if (policy == kPolAuto) {
      return illegal("no row of the selection table");
    }
  }
  const Grid grid = mesh_grid(cfg, header.pu_mask);
  switch (policy) {
    case kPolSingle:
      if (pu_count != 1) {
        return illegal("single policy with several PUs");
      }
      break;
    case kPolOsS:
      if (gemm.n % pu_count != 0) {
        return illegal("N not a multiple of the PU count");
      }
      break;
    case kPolIsS:
      if (pu_count < 2 || !root_in || gemm.k < pu_count) {
        return illegal("IS-S members, ROOT or K");
      }
      break;
    case kPolOsSt:
      if (pu_count < 2 || !grid.is_grid || gemm.n < grid.cols.size() || gemm.k < grid.rows.size()) {
        return illegal("OS-ST grid or lengths");
      }
      break;
    default:
      if (pu_count < 2 || !grid.is_grid || gemm.k < grid.cols.size() || gemm.n < grid.rows.size()) {
        return illegal("IS-ST grid or lengths");
      }
      break;
  }
  plan.policy = policy;
  plan.rows   = shape_rows(dim, gemm.m);
  plan.cols   = dim * dim / plan.rows;

  // shards
  const unsigned width = cfg.mesh_width;
  if (policy == kPolSingle || policy == kPolOsS) {
    for (unsigned i = 0; i < pu_count; ++i) {
      ShardItem item;
      item.pu      = members[i];
      item.k       = {gemm.k, 0};
      item.n       = {gemm.n / pu_count, i * (gemm.n / pu_count)};
      item.head    = true;
      item.root    = true;
      item.head_pu = item.pu;
      item.root_pu = item.pu;
      plan.items.push_back(item);
    }
  } else if (policy == kPolIsS) {
    for (unsigned i = 0; i < pu_count; ++i) {
      ShardItem item;
      item.pu       = members[i];
      item.k        = split_part(gemm.k, pu_count, i);
      item.n        = {gemm.n, 0};
      item.head     = true;
      item.root     = members[i] == root;
      item.head_pu  = item.pu;
      item.root_pu  = root;
      item.red_hops = cfg.num_pu - 1;
      plan.items.push_back(item);
    }
  } else {
    const unsigned nr = static_cast<unsigned>(grid.rows.size());
    const unsigned nc = static_cast<unsigned>(grid.cols.size());
    for (unsigned a = 0; a < nr; ++a) {
      for (unsigned b = 0; b < nc; ++b) {
        ShardItem item;
        item.pu       = grid.rows[a] * width + grid.cols[b];
        item.row_rank = a;
        item.col_rank = b;
        if (policy == kPolOsSt) {
          item.k        = split_part(gemm.k, nr, a);
          item.n        = split_part(gemm.n, nc, b);
          item.head     = b == 0;
          item.root     = a == 0;
          item.head_pu  = grid.rows[a] * width + grid.cols[0];
          item.root_pu  = grid.rows[0] * width + grid.cols[b];
          item.bc_hops  = grid.cols[b] - grid.cols[0];
          item.red_hops = grid.rows[a] - grid.rows[0];
        } else {
          item.k        = split_part(gemm.k, nc, b);
          item.n        = split_part(gemm.n, nr, a);
          item.head     = a == 0;
          item.root     = b == 0;
          item.head_pu  = grid.rows[0] * width + grid.cols[b];
          item.root_pu  = grid.rows[a] * width + grid.cols[0];
          item.bc_hops  = grid.rows[a] - grid.rows[0];
          item.red_hops = grid.cols[b] - grid.cols[0];
        }
        plan.items.push_back(item);
      }
    }
  }
  // members of a split K run OS unless DATAFLOW forces IS
  const bool collective = is_collective_policy(policy, pu_count);
  for (ShardItem& item : plan.items) {
    if (collective) {
      item.dataflow = header.dataflow == kDfIs ? kDfIs : kDfOs;
    } else {
      item.dataflow = resolve_dataflow(dim, header.dataflow, item.k.length, item.n.length);
    }
  }
  if (collective && gemm.m > 1) {
    uint32_t longest = 0;
    for (const ShardItem& item : plan.items) {
      longest = std::max(longest, item.k.length);
    }
    if (gemm.x_stride < longest) {
      return illegal("X_STRIDE below the longest K part");
    }
  }

  for (const ShardItem& item : plan.items) {
    if (const char* reason = shard_limit(cfg, gemm, plan, item)) {
      plan.unsupported = true;
      plan.reason      = reason;
      break;
    }
  }
  return plan;
}

// ============================================================================
// Result
// ============================================================================

void execute_partition(const Config& cfg, const GemmArgs& gemm, const PartitionPlan& plan,
                       std::vector<SparseMemory>& memories) {
  const unsigned dim  = cfg.array_dim;
  const unsigned size = out_size(gemm.out_fmt);
  auto units = [&](uint8_t code) {
    return gemm.dtype == kInt8 ? int64_t{static_cast<int8_t>(code)} : int64_t{fp8_operand_units(code)};
  };

  // 64-bit lanes of every root, added modulo 2^64 as the routers do
  std::map<unsigned, std::vector<uint64_t>> lanes;
  std::map<unsigned, Part>                  root_part;
  for (const ShardItem& item : plan.items) {
    if (item.root) {
      lanes[item.pu].assign(uint64_t{gemm.m} * item.n.length, 0);
      root_part[item.pu] = item.n;
    }
  }

  for (const ShardItem& item : plan.items) {
    const SparseMemory& x_memory = memories[item.head_pu];
    const SparseMemory& w_memory = memories[item.pu];
    const Part          target   = root_part.at(item.root_pu);
    std::vector<uint64_t>& sums  = lanes.at(item.root_pu);

    std::vector<int64_t> w(uint64_t{item.k.length} * item.n.length);
    for (uint32_t k = 0; k < item.k.length; ++k) {
      for (uint32_t n = 0; n < item.n.length; ++n) {
        w[uint64_t{k} * item.n.length + n] = units(w_memory.read(
            gemm.w_addr + weight_offset(dim, item.dataflow, item.k.length, item.n.length, k, n)));
      }
    }
    for (uint32_t m = 0; m < gemm.m; ++m) {
      const std::vector<uint8_t> row =
          x_memory.read_block(gemm.x_addr + uint64_t{m} * gemm.x_stride, item.k.length);
      std::vector<int64_t> partial(item.n.length, 0);
      for (uint32_t k = 0; k < item.k.length; ++k) {
        const int64_t left = units(row[k]);
        for (uint32_t n = 0; n < item.n.length; ++n) {
          partial[n] += left * w[uint64_t{k} * item.n.length + n];
        }
      }
      for (uint32_t n = 0; n < item.n.length; ++n) {
        const uint64_t column = item.n.offset - target.offset + n;
        uint64_t&      lane   = sums[uint64_t{m} * target.length + column];
        lane += static_cast<uint64_t>(partial[n]);
      }
    }
  }

  // epilogue at each root, every operand read before any write
  for (const auto& [pu, sums] : lanes) {
    const Part           part = root_part.at(pu);
    SparseMemory&        memory = memories[pu];
    std::vector<uint8_t> block(uint64_t{gemm.m} * part.length * size);
    for (uint32_t m = 0; m < gemm.m; ++m) {
      for (uint32_t n = 0; n < part.length; ++n) {
        const int64_t              acc   = static_cast<int64_t>(sums[uint64_t{m} * part.length + n]);
        const float                y     = gemm_epilogue(gemm, memory, m, n, acc);
        const std::vector<uint8_t> bytes = encode_output(gemm.out_fmt, y, gemm.out_scale);
        std::copy(bytes.begin(), bytes.end(), block.begin() + (uint64_t{m} * part.length + n) * size);
      }
    }
    for (uint32_t m = 0; m < gemm.m; ++m) {
      const uint64_t row = gemm.y_addr + uint64_t{m} * gemm.y_stride;
      for (uint64_t i = 0; i < uint64_t{part.length} * size; ++i) {
        memory.write(row + i, block[uint64_t{m} * part.length * size + i]);
      }
    }
  }
}

// ============================================================================
// Cycle bound
// ============================================================================

PartitionBoundTerms partition_bound(const Config& cfg, const GemmArgs& gemm, const PartitionPlan& plan,
                                    const Latency& latency) {
  PartitionBoundTerms terms;
  if (plan.illegal || plan.unsupported || plan.items.empty()) {
    terms.total = kShortCommandBound;
    return terms;
  }
  const unsigned dim   = cfg.array_dim;
  const uint64_t m     = gemm.m;
  const uint64_t rsize = gemm.residual_bf16 ? 2 : 4;

  // single and OS-S keep the bound of section 12
  if (!is_collective_policy(plan.policy, static_cast<unsigned>(plan.items.size()))) {
    GemmPlan single;
    single.rows = plan.rows;
    single.cols = plan.cols;
    for (const ShardItem& item : plan.items) {
      single.items.push_back({item.pu, 0, item.n.length, item.dataflow});
    }
    const GemmBoundTerms base = gemm_bound_terms(gemm, dim, single, latency);
    terms.member = base.t_res + base.t_steps;
    terms.total  = base.fixed + base.t_res + base.t_steps;
    return terms;
  }

  const bool spatiotemporal = plan.policy == kPolOsSt || plan.policy == kPolIsSt;
  uint64_t   start_max      = 0;
  uint64_t   start_min      = ~0ull;
  for (const ShardItem& item : plan.items) {
    GemmArgs shard    = gemm;
    shard.k           = item.k.length;
    shard.residual_en = gemm.residual_en && item.root;
    GemmPlan one;
    one.rows = plan.rows;
    one.cols = plan.cols;
    one.items.push_back({item.pu, 0, item.n.length, item.dataflow});
    const uint64_t t_steps = gemm_bound_terms(shard, dim, one, latency).t_steps;

    uint64_t reserved = 0;
    if (item.head) {
      reserved += m * round_up(item.k.length, 64);
    }
    if (item.root) {
      reserved += round_up(4ull * item.n.length, 64) +
                  (gemm.residual_en ? m * round_up(item.n.length * rsize, 64) : 0);
    }
    const uint64_t t_res = ceil_div(reserved, 128);
    const uint64_t t_bc  = spatiotemporal && !item.head ? 4ull * item.bc_hops + m * ceil_div(item.k.length, 64) : 0;
    terms.member         = std::max(terms.member, t_res + t_bc + t_steps);
    terms.hops           = std::max<uint64_t>(terms.hops, item.red_hops);
    start_max            = std::max(start_max, t_res + t_bc);
    start_min            = std::min(start_min, t_res + t_bc);
  }
  terms.coupling = start_max - start_min + 4 * terms.hops + 16;

  if (plan.policy == kPolIsS) {
    uint64_t f0 = 0;
    uint64_t f1 = 0;
    for (uint64_t chunk = 0; chunk * 32 < gemm.n; ++chunk) {
      const uint64_t elements = std::min<uint64_t>(32, gemm.n - chunk * 32);
      (chunk % 2 == 0 ? f0 : f1) += m * ceil_div(elements, 8);
    }
    const uint64_t fd     = cfg.num_pu >= 3 ? std::max(f0, f1) : f0 + f1;
    const uint64_t buffer = ceil_div((16 + (gemm.residual_en ? rsize : 0)) * m * gemm.n, 256);
    terms.flits           = std::max(fd, buffer);
  } else {
    for (const ShardItem& item : plan.items) {
      if (item.root) {
        terms.flits = std::max(terms.flits, m * ceil_div(item.n.length, 8));
      }
    }
  }

  terms.total = 64 + terms.member + terms.coupling + 2ull * latency.read + (2ull * dim + 32) + 4 * terms.hops + terms.flits + 48 +
                latency.response + 64;
  return terms;
}

}  // namespace gn
