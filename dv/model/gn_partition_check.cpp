// ============================================================================
// gn_partition_check.cpp : policies, placement, MOE and bounds of the model
// ============================================================================

#include <bitset>
#include <cmath>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "gn_fp.h"
#include "gn_gemm.h"
#include "gn_moe.h"
#include "gn_partition.h"
#include "gn_vector.h"

using namespace gn;

namespace {

unsigned passed = 0;
unsigned failed = 0;

void check(bool condition, const std::string& name) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", name.c_str());
  }
}

std::string hex(unsigned value) {
  char text[16];
  std::snprintf(text, sizeof(text), "0x%04X", value);
  return text;
}

// ============================================================================
// Split, grid and selection table
// ============================================================================

void check_split() {
  struct Case {
    uint32_t              length;
    unsigned              parts;
    std::vector<uint32_t> lengths;
    std::vector<uint32_t> offsets;
  };
  const std::vector<Case> cases = {
      {4096, 3, {1366, 1365, 1365}, {0, 1366, 2731}},
      {4096, 5, {820, 819, 819, 819, 819}, {0, 820, 1639, 2458, 3277}},
      {4096, 7, {586, 585, 585}, {0, 586, 1171}},
      {4096, 13, {316, 315, 315}, {0, 316, 631}},
      {13, 13, {1, 1}, {0, 1}},
  };
  for (const Case& c : cases) {
    for (unsigned i = 0; i < c.lengths.size(); ++i) {
      const Part part = split_part(c.length, c.parts, i);
      check(part.length == c.lengths[i] && part.offset == c.offsets[i],
            "split " + std::to_string(c.length) + "/" + std::to_string(c.parts) + " part " + std::to_string(i));
    }
    uint32_t next = 0;
    for (unsigned i = 0; i < c.parts; ++i) {
      const Part part = split_part(c.length, c.parts, i);
      check(part.offset == next && part.length >= 1, "split parts are consecutive");
      next += part.length;
    }
    check(next == c.length, "split covers the length");
  }
}

void check_grid() {
  const Config cfg = config_full();
  struct Case {
    uint16_t mask;
    bool     grid;
    unsigned rows;
    unsigned cols;
  };
  for (const Case& c : std::vector<Case>{{0xFFFF, true, 4, 4},
                                         {0x0033, true, 2, 2},
                                         {0x0007, true, 1, 3},
                                         {0x3333, true, 4, 2},
                                         {0x1111, true, 4, 1},
                                         {0x0421, false, 3, 3},
                                         {0x001F, false, 2, 4},
                                         {0x007F, false, 2, 4},
                                         {0x1FFF, false, 4, 4}}) {
    const Grid grid = mesh_grid(cfg, c.mask);
    check(grid.is_grid == c.grid && grid.rows.size() == c.rows && grid.cols.size() == c.cols,
          "grid of " + hex(c.mask));
  }
}

void check_selection() {
  const Config cfg = config_full();
  struct Case {
    uint16_t    mask;
    uint32_t    m;
    uint32_t    k;
    uint32_t    n;
    unsigned    root;
    uint8_t     policy;
    const char* name;
  };
  const std::vector<Case> cases = {
      {0x0010, 8, 4096, 4096, 0, kPolSingle, "one PU"},
      {0xFFFF, 8, 4096, 4096, 0, kPolOsS, "projection stays OS-S"},
      {0xFFFF, 8, 16384, 1024, 0, kPolIsS, "X beyond one PU takes IS-S"},
      {0x1FFF, 8, 4096, 4096, 0, kPolIsS, "13 PUs take IS-S"},
      {0x1FFF, 8, 4096, 4096, 14, kPolAuto, "13 PUs with ROOT outside meet no row"},
      {0x0033, 8, 100, 202, 0, kPolOsSt, "2x2 grid, N above K"},
      {0x0033, 8, 202, 101, 0, kPolIsSt, "2x2 grid, K above N"},
      {0x3333, 8, 300, 101, 0, kPolOsSt, "4x2 grid, K above N on the long side"},
      {0x0421, 8, 50, 100, 5, kPolIsS, "three PUs off the grid, row 7"},
      {0x0421, 8, 50, 100, 1, kPolAuto, "three PUs off the grid, ROOT outside"},
      {0x0007, 8, 40, 100, 9, kPolOsSt, "1x3 grid without ROOT"},
      {0x1111, 2, 100, 101, 1, kPolIsSt, "4x1 grid, N above K, both mesh policies fit"},
      {0x0003, 2, 100, 99, 9, kPolIsSt, "1x2 grid, K above N, both mesh policies fit"},
  };
  for (const Case& c : cases) {
    Header header;
    header.opcode  = kOpGemm;
    header.pu_mask = c.mask;
    GemmArgs gemm;
    gemm.m = c.m;
    gemm.k = c.k;
    gemm.n = c.n;
    check(select_policy(cfg, header, gemm, c.root, false) == c.policy, std::string("selection ") + c.name);
  }

  // On every grid, a shape that fits either mesh policy fits the one that
  // rows 5 and 6 give, so the table needs no fallback between them.
  unsigned grids = 0;
  for (unsigned mask = 1; mask < 0x10000; ++mask) {
    const Grid grid = mesh_grid(cfg, static_cast<uint16_t>(mask));
    if (!grid.is_grid || std::bitset<16>(mask).count() < 2) {
      continue;
    }
    ++grids;
    const uint64_t nr = grid.rows.size();
    const uint64_t nc = grid.cols.size();
    for (uint32_t k = 1; k <= 9; ++k) {
      for (uint32_t n = 1; n <= 9; ++n) {
        const bool os_fits = n >= nc && k >= nr;
        const bool is_fits = k >= nc && n >= nr;
        const bool os_side = (n >= k) == (nc >= nr);
        if ((os_fits || is_fits) && !(os_side ? os_fits : is_fits)) {
          check(false, "orientation fits whenever a mesh policy fits, mask " + std::to_string(mask));
        }
        if (n % std::bitset<16>(mask).count() == 0) {
          continue;
        }
        Header grid_header;
        grid_header.opcode  = kOpGemm;
        grid_header.pu_mask = static_cast<uint16_t>(mask);
        GemmArgs shape;
        shape.m                = 1;
        shape.k                = k;
        shape.n                = n;
        const uint8_t expected = !(os_fits || is_fits) ? kPolAuto : os_side ? kPolOsSt : kPolIsSt;
        if (select_policy(cfg, grid_header, shape, 255, false) != expected) {
          check(false, "rows 5 and 6 by orientation, mask " + std::to_string(mask) + " K " + std::to_string(k) +
                           " N " + std::to_string(n));
        }
      }
    }
  }
  check(grids == 209, "209 grids of two or more PUs on the 4x4 mesh");

  // a command that meets no row is illegal
  Header header;
  header.opcode  = kOpGemm;
  header.pu_mask = 0x0421;
  GemmArgs gemm;
  gemm.m        = 8;
  gemm.k        = 50;
  gemm.n        = 100;
  gemm.x_stride = 64;
  gemm.y_stride = 448;
  gemm.r_stride = 448;
  CmdSlot slot  = encode_gemm(header, gemm);
  set_gemm_root(slot, 1);
  check(plan_partition(cfg, slot).illegal, "no row is illegal");
  set_gemm_root(slot, 5);
  check(!plan_partition(cfg, slot).illegal && plan_partition(cfg, slot).policy == kPolIsS, "row 7 is legal");

  // explicit policies
  header.policy = kPolOsSt;
  slot          = encode_gemm(header, gemm);
  check(plan_partition(cfg, slot).illegal, "OS-ST off a grid is illegal");
  header.policy = kPolOsS;
  slot          = encode_gemm(header, gemm);
  set_gemm_root(slot, 5);
  check(plan_partition(cfg, slot).illegal, "ROOT with OS-S is illegal");
  header.policy = kPolIsS;
  slot          = encode_gemm(header, gemm);
  set_gemm_root(slot, 16);
  check(plan_partition(cfg, slot).illegal, "ROOT at num_pu is illegal");
  gemm.k = 2;
  slot   = encode_gemm(header, gemm);
  set_gemm_root(slot, 0);
  check(plan_partition(cfg, slot).illegal, "IS-S with K below the PU count is illegal");

  // X_STRIDE against the longest K part: 200 over three PUs gives 67
  gemm.k        = 200;
  gemm.x_stride = 64;
  slot          = encode_gemm(header, gemm);
  set_gemm_root(slot, 0);
  check(plan_partition(cfg, slot).illegal, "X_STRIDE below the longest K part is illegal");
  gemm.x_stride = 128;
  slot          = encode_gemm(header, gemm);
  set_gemm_root(slot, 0);
  check(!plan_partition(cfg, slot).illegal, "X_STRIDE of the longest K part is legal");
}

// ============================================================================
// Bit-identical results across policies and masks
// ============================================================================

struct Tensors {
  uint32_t              m = 0;
  uint32_t              k = 0;
  uint32_t              n = 0;
  std::vector<uint8_t>  x;
  std::vector<uint8_t>  w;
  std::vector<uint32_t> ws;
  std::vector<uint8_t>  r;
};

Tensors make_tensors(std::mt19937& rng, uint32_t m, uint32_t k, uint32_t n, uint8_t dtype, bool extreme,
                     unsigned rsize) {
  Tensors t;
  t.m = m;
  t.k = k;
  t.n = n;
  std::uniform_int_distribution<int> byte(0, 255);
  auto operand = [&]() -> uint8_t {
    if (extreme) {
      return dtype == kFp8 ? 0x7E : 0x80;
    }
    return static_cast<uint8_t>(byte(rng));
  };
  t.x.resize(uint64_t{m} * k);
  t.w.resize(uint64_t{k} * n);
  for (uint8_t& value : t.x) {
    value = operand();
  }
  for (uint8_t& value : t.w) {
    value = operand();
  }
  std::uniform_real_distribution<float> scale(-2.0f, 2.0f);
  t.ws.resize(n);
  for (uint32_t& value : t.ws) {
    value = float_bits(std::ldexp(scale(rng), -6));
  }
  t.r.resize(uint64_t{m} * n * rsize);
  for (uint8_t& value : t.r) {
    value = static_cast<uint8_t>(byte(rng) & 0x3F);
  }
  return t;
}

GemmArgs make_args(const Tensors& t, uint8_t dtype, uint8_t out_fmt, bool residual) {
  GemmArgs gemm;
  gemm.m           = t.m;
  gemm.k           = t.k;
  gemm.n           = t.n;
  gemm.dtype       = dtype;
  gemm.out_fmt     = out_fmt;
  gemm.residual_en = residual;
  gemm.x_scale     = float_bits(0.75f);
  gemm.out_scale   = out_fmt >= kOutFp8 ? float_bits(3.0f) : 0x3F800000u;
  gemm.x_addr      = 0x10000;
  gemm.w_addr      = 0x100000;
  gemm.ws_addr     = 0x40000;
  gemm.r_addr      = 0x50000;
  gemm.y_addr      = 0x80000;
  gemm.x_stride    = static_cast<uint32_t>(round_up(t.k, 64));
  gemm.y_stride    = static_cast<uint32_t>(round_up(uint64_t{t.n} * 4, 64));
  gemm.r_stride    = static_cast<uint32_t>(round_up(uint64_t{t.n} * 4, 64));
  return gemm;
}

// lays out every PU's operands for the plan, runs it and gathers Y
std::vector<uint8_t> run_partition(const Config& cfg, const GemmArgs& gemm, const Tensors& t,
                                   const PartitionPlan& plan) {
  const unsigned dim   = cfg.array_dim;
  const unsigned rsize = gemm.residual_bf16 ? 2 : 4;
  const unsigned osize = out_size(gemm.out_fmt);
  std::vector<SparseMemory> memories;
  for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
    memories.emplace_back(0x5000 + pu);
  }
  for (const ShardItem& item : plan.items) {
    SparseMemory& memory = memories[item.pu];
    if (item.head) {
      for (uint32_t m = 0; m < t.m; ++m) {
        for (uint32_t k = 0; k < item.k.length; ++k) {
          memory.write(gemm.x_addr + uint64_t{m} * gemm.x_stride + k, t.x[uint64_t{m} * t.k + item.k.offset + k]);
        }
      }
    }
    std::vector<uint8_t> shard(uint64_t{item.k.length} * item.n.length);
    for (uint32_t k = 0; k < item.k.length; ++k) {
      for (uint32_t n = 0; n < item.n.length; ++n) {
        shard[uint64_t{k} * item.n.length + n] = t.w[uint64_t{item.k.offset + k} * t.n + item.n.offset + n];
      }
    }
    store_weights(memory, gemm.w_addr, dim, item.dataflow, item.k.length, item.n.length, shard);
    if (item.root) {
      for (uint32_t n = 0; n < item.n.length; ++n) {
        memory.write_u32(gemm.ws_addr + 4ull * n, t.ws[item.n.offset + n]);
        for (uint32_t m = 0; m < t.m; ++m) {
          for (unsigned b = 0; b < rsize; ++b) {
            memory.write(gemm.r_addr + uint64_t{m} * gemm.r_stride + uint64_t{n} * rsize + b,
                         t.r[(uint64_t{m} * t.n + item.n.offset + n) * rsize + b]);
          }
        }
      }
    }
  }

  execute_partition(cfg, gemm, plan, memories);

  std::vector<uint8_t> y(uint64_t{t.m} * t.n * osize, 0);
  std::vector<unsigned> written(uint64_t{t.m} * t.n, 0);
  for (const ShardItem& item : plan.items) {
    if (!item.root) {
      continue;
    }
    for (uint32_t m = 0; m < t.m; ++m) {
      for (uint32_t n = 0; n < item.n.length; ++n) {
        for (unsigned b = 0; b < osize; ++b) {
          y[(uint64_t{m} * t.n + item.n.offset + n) * osize + b] =
              memories[item.pu].read(gemm.y_addr + uint64_t{m} * gemm.y_stride + uint64_t{n} * osize + b);
        }
        ++written[uint64_t{m} * t.n + item.n.offset + n];
      }
    }
  }
  for (unsigned count : written) {
    if (count != 1) {
      y.clear();
      break;
    }
  }
  return y;
}

// every (k, n) of W belongs to exactly one shard
bool shards_cover_once(const PartitionPlan& plan, uint32_t k_total, uint32_t n_total) {
  std::vector<unsigned> count(uint64_t{k_total} * n_total, 0);
  for (const ShardItem& item : plan.items) {
    for (uint32_t k = 0; k < item.k.length; ++k) {
      for (uint32_t n = 0; n < item.n.length; ++n) {
        ++count[uint64_t{item.k.offset + k} * n_total + item.n.offset + n];
      }
    }
  }
  for (unsigned value : count) {
    if (value != 1) {
      return false;
    }
  }
  return true;
}

void check_bit_identity() {
  const Config cfg = config_full();
  std::mt19937 rng(20261221);

  struct Shape {
    uint32_t m;
    uint32_t k;
    uint32_t n;
    uint8_t  dtype;
    uint8_t  out_fmt;
    bool     residual;
    bool     extreme;
  };
  const std::vector<Shape> shapes = {
      {8, 416, 208, kInt8, kOutFp32, false, false},
      {1, 333, 130, kFp8, kOutBf16, true, false},
      {5, 1000, 48, kInt8, kOutFp8, false, false},
      {13, 257, 100, kFp8, kOutInt8, true, false},
      {32, 96, 160, kFp8, kOutFp32, false, false},
      {2, 16384, 40, kFp8, kOutFp32, false, true},
      {2, 16384, 40, kInt8, kOutFp32, false, true},
  };
  const std::vector<uint16_t> masks = {0x0007, 0x0421, 0x001F, 0x8421 | 0x0100, 0x007F, 0x0077, 0x1FFF,
                                       0x0033, 0x3333, 0xFFFF};

  unsigned runs_per_policy[6] = {};
  for (const Shape& shape : shapes) {
    const Tensors  t    = make_tensors(rng, shape.m, shape.k, shape.n, shape.dtype, shape.extreme, 4);
    const GemmArgs gemm = make_args(t, shape.dtype, shape.out_fmt, shape.residual);
    const std::string shape_name = std::to_string(shape.m) + "x" + std::to_string(shape.k) + "x" +
                                   std::to_string(shape.n);

    // single-PU reference
    Header single;
    single.opcode  = kOpGemm;
    single.pu_mask = 0x0001;
    CmdSlot         slot_single = encode_gemm(single, gemm);
    const PartitionPlan reference_plan = plan_partition(cfg, slot_single);
    std::vector<uint8_t> reference;
    if (!reference_plan.illegal && !reference_plan.unsupported) {
      reference = run_partition(cfg, gemm, t, reference_plan);
    } else {
      // a shape beyond one PU is checked against a direct execution
      Tensors whole = t;
      SparseMemory memory(0x77);
      for (uint32_t m = 0; m < t.m; ++m) {
        memory.write_block(gemm.x_addr + uint64_t{m} * gemm.x_stride,
                           std::vector<uint8_t>(t.x.begin() + uint64_t{m} * t.k, t.x.begin() + uint64_t{m + 1} * t.k));
      }
      const uint8_t dataflow = resolve_dataflow(cfg.array_dim, kDfAuto, t.k, t.n);
      store_weights(memory, gemm.w_addr, cfg.array_dim, dataflow, t.k, t.n, t.w);
      for (uint32_t n = 0; n < t.n; ++n) {
        memory.write_u32(gemm.ws_addr + 4ull * n, t.ws[n]);
        for (uint32_t m = 0; m < t.m; ++m) {
          for (unsigned b = 0; b < 4; ++b) {
            memory.write(gemm.r_addr + uint64_t{m} * gemm.r_stride + 4ull * n + b, t.r[(uint64_t{m} * t.n + n) * 4 + b]);
          }
        }
      }
      execute_gemm(gemm, cfg.array_dim, WorkItem{0, 0, t.n, dataflow}, memory);
      const unsigned osize = out_size(gemm.out_fmt);
      for (uint32_t m = 0; m < t.m; ++m) {
        const std::vector<uint8_t> row =
            memory.read_block(gemm.y_addr + uint64_t{m} * gemm.y_stride, uint64_t{t.n} * osize);
        reference.insert(reference.end(), row.begin(), row.end());
      }
    }

    // the single-PU plan against execute_gemm, the GEMM model of section 8
    if (!reference_plan.illegal && !reference_plan.unsupported) {
      SparseMemory memory(0x99);
      for (uint32_t m = 0; m < t.m; ++m) {
        memory.write_block(gemm.x_addr + uint64_t{m} * gemm.x_stride,
                           std::vector<uint8_t>(t.x.begin() + uint64_t{m} * t.k, t.x.begin() + uint64_t{m + 1} * t.k));
      }
      const uint8_t dataflow = reference_plan.items.front().dataflow;
      store_weights(memory, gemm.w_addr, cfg.array_dim, dataflow, t.k, t.n, t.w);
      for (uint32_t n = 0; n < t.n; ++n) {
        memory.write_u32(gemm.ws_addr + 4ull * n, t.ws[n]);
        for (uint32_t m = 0; m < t.m; ++m) {
          for (unsigned b = 0; b < 4; ++b) {
            memory.write(gemm.r_addr + uint64_t{m} * gemm.r_stride + 4ull * n + b, t.r[(uint64_t{m} * t.n + n) * 4 + b]);
          }
        }
      }
      execute_gemm(gemm, cfg.array_dim, WorkItem{0, 0, t.n, dataflow}, memory);
      std::vector<uint8_t> direct;
      for (uint32_t m = 0; m < t.m; ++m) {
        const std::vector<uint8_t> row =
            memory.read_block(gemm.y_addr + uint64_t{m} * gemm.y_stride, uint64_t{t.n} * out_size(gemm.out_fmt));
        direct.insert(direct.end(), row.begin(), row.end());
      }
      check(direct == reference, "single plan matches execute_gemm " + shape_name);
    }

    for (uint16_t mask : masks) {
      const unsigned lowest = static_cast<unsigned>(__builtin_ctz(mask));
      for (uint8_t policy : {kPolAuto, kPolOsS, kPolIsS, kPolOsSt, kPolIsSt}) {
        Header header;
        header.opcode  = kOpGemm;
        header.pu_mask = mask;
        header.policy  = policy;
        CmdSlot slot   = encode_gemm(header, gemm);
        if (policy == kPolIsS || policy == kPolAuto) {
          set_gemm_root(slot, lowest + (mask >> (lowest + 1) & 1u ? 1 : 0));
        }
        const PartitionPlan plan = plan_partition(cfg, slot);
        if (plan.illegal || plan.unsupported) {
          continue;
        }
        const std::string name = shape_name + " mask " + hex(mask) + " policy " + std::to_string(policy) +
                                 " as " + std::to_string(plan.policy);
        check(shards_cover_once(plan, t.k, t.n), "shards cover W once " + name);
        const std::vector<uint8_t> y = run_partition(cfg, gemm, t, plan);
        check(!y.empty() && y == reference, "bit-identical " + name);
        const PartitionBoundTerms bound = partition_bound(cfg, gemm, plan, Latency{});
        check(bound.total > bound.member && bound.total < 1000000, "bound in range " + name);
        ++runs_per_policy[plan.policy];
      }
    }
  }
  std::printf("bit-identity runs: single %u, OS-S %u, IS-S %u, OS-ST %u, IS-ST %u\n", runs_per_policy[kPolSingle],
              runs_per_policy[kPolOsS], runs_per_policy[kPolIsS], runs_per_policy[kPolOsSt],
              runs_per_policy[kPolIsSt]);
  check(runs_per_policy[kPolOsS] > 0 && runs_per_policy[kPolIsS] > 0 && runs_per_policy[kPolOsSt] > 0 &&
            runs_per_policy[kPolIsSt] > 0,
        "every policy ran");
}

// ============================================================================
// Bounds
// ============================================================================

void check_bounds() {
  const Config cfg = config_full();
  Header       header;
  header.opcode  = kOpGemm;
  header.pu_mask = 0xFFFF;
  GemmArgs gemm;
  gemm.m        = 8;
  gemm.k        = 16384;
  gemm.n        = 1024;
  gemm.dtype    = kInt8;
  gemm.out_fmt  = kOutBf16;
  gemm.x_stride = 1024;
  gemm.y_stride = 2048;
  CmdSlot slot  = encode_gemm(header, gemm);
  set_gemm_root(slot, 0);
  const PartitionPlan plan = plan_partition(cfg, slot);
  check(!plan.illegal && !plan.unsupported && plan.policy == kPolIsS, "down projection plans IS-S");
  const PartitionBoundTerms terms = partition_bound(cfg, gemm, plan, Latency{});
  std::printf("IS-S 8x16384x1024 over 16 PUs: member %llu, flits %llu, bound %llu cycles\n",
              static_cast<unsigned long long>(terms.member), static_cast<unsigned long long>(terms.flits),
              static_cast<unsigned long long>(terms.total));
  check(terms.total == 9600, "IS-S example bound of section 12.4");

  // the same shape on the mesh policies, for comparison
  for (uint8_t policy : {kPolOsSt, kPolIsSt}) {
    header.policy         = policy;
    GemmArgs mesh         = gemm;
    mesh.x_stride         = 4096;
    CmdSlot       st_slot = encode_gemm(header, mesh);
    PartitionPlan st      = plan_partition(cfg, st_slot);
    const PartitionBoundTerms st_terms = partition_bound(cfg, mesh, st, Latency{});
    check(!st.illegal && !st.unsupported, "mesh policy runs the down projection");
    std::printf("%s 8x16384x1024 over 16 PUs: %s, bound %llu cycles\n", policy == kPolOsSt ? "OS-ST" : "IS-ST",
                st.unsupported ? st.reason.c_str() : "runs", static_cast<unsigned long long>(st_terms.total));
  }

  // shapes that POLICY 0 sends to IS-S must run there
  struct Auto {
    uint16_t    mask;
    uint32_t    k;
    uint32_t    n;
    bool        residual;
    const char* name;
  };
  for (const Auto& a : std::vector<Auto>{{0xFFFF, 11008, 4096, true, "7B down projection with a residual"},
                                         {0xFFFF, 4096, 4100, false, "N of 4100 on 16 PUs"},
                                         {0x1FFF, 4096, 4100, false, "N of 4100 on 13 PUs"},
                                         {0xFFFF, 16384, 1024, true, "the example with an FP32 residual"}}) {
    Header   auto_header;
    auto_header.opcode  = kOpGemm;
    auto_header.pu_mask = a.mask;
    GemmArgs shape      = gemm;
    shape.k             = a.k;
    shape.n             = a.n;
    shape.residual_en   = a.residual;
    shape.x_stride      = static_cast<uint32_t>(round_up(a.k, 64));
    shape.y_stride      = static_cast<uint32_t>(round_up(a.n * 2ull, 64));
    shape.r_stride      = static_cast<uint32_t>(round_up(a.n * 4ull, 64));
    CmdSlot auto_slot   = encode_gemm(auto_header, shape);
    set_gemm_root(auto_slot, 0);
    const PartitionPlan chosen = plan_partition(cfg, auto_slot);
    check(!chosen.illegal && !chosen.unsupported && chosen.policy == kPolIsS,
          std::string("selected IS-S runs: ") + a.name + " " + chosen.reason);
  }

  // the projection stays on OS-S with the section 12 bound
  header.policy = kPolAuto;
  gemm.k        = 4096;
  gemm.n        = 4096;
  gemm.x_stride = 4096;
  gemm.y_stride = 8192;
  const PartitionPlan os = plan_partition(cfg, encode_gemm(header, gemm));
  check(os.policy == kPolOsS, "projection plans OS-S");
  const GemmPlan legacy = plan_gemm(cfg, encode_gemm(header, gemm));
  check(partition_bound(cfg, gemm, os, Latency{}).total == gemm_cycle_bound(gemm, cfg.array_dim, legacy, Latency{}),
        "OS-S bound is the bound of section 12");
}

// ============================================================================
// MOE
// ============================================================================

struct MoeCase {
  uint16_t mask;
  uint32_t tokens;
  uint32_t experts;
  uint32_t topk_k;
  bool     topk_all;
  uint8_t  dtype;
  uint8_t  out_fmt;
  unsigned gate_pu;
  unsigned dst_pu;
  int      pattern;
};

struct MoeWorld {
  MoeArgs                    args;
  Header                     header;
  std::vector<float>         logits;
  std::vector<uint8_t>       x;
  std::vector<ExpertWeights> weights;
};

MoeWorld make_moe(std::mt19937& rng, const MoeCase& c) {
  MoeWorld world;
  world.header.opcode  = kOpMoe;
  world.header.pu_mask = c.mask;
  MoeArgs& a           = world.args;
  a.tokens             = c.tokens;
  a.experts            = c.experts;
  a.topk_k             = c.topk_k;
  a.topk_all           = c.topk_all;
  a.replica            = true;
  a.dtype              = c.dtype;
  a.out_fmt            = c.out_fmt;
  a.gate_pu            = c.gate_pu;
  a.dst_pu             = c.dst_pu;
  a.hidden             = 64;
  a.ffn                = 96;
  a.gate_scale         = float_bits(1.0f);
  a.x_scale            = float_bits(0.5f);
  a.h_scale            = float_bits(c.dtype == kInt8 ? 16.0f : 4.0f);
  a.d_scale            = float_bits(c.dtype == kInt8 ? 1.0f / 16.0f : 0.25f);
  a.out_scale          = c.out_fmt >= kOutFp8 ? float_bits(2.0f) : 0;
  a.g_addr             = 0x1000;
  a.x_addr             = 0x4000;
  a.w_addr             = 0x100000;
  a.s_addr             = 0x20000;
  a.y_addr             = 0x60000;
  a.t_addr             = 0x8000;
  a.g_stride           = 256;
  a.x_stride           = 64;
  a.y_stride           = 256;
  a.e_stride           = static_cast<uint32_t>(round_up(expert_layout(32, a.hidden, a.ffn).size, 4096));

  std::normal_distribution<float>     normal(0.0f, 1.0f);
  std::uniform_int_distribution<int>  byte(0, 255);
  std::uniform_int_distribution<int>  small(-12, 12);
  world.logits.resize(uint64_t{c.tokens} * c.experts);
  for (uint32_t token = 0; token < c.tokens; ++token) {
    for (uint32_t e = 0; e < c.experts; ++e) {
      float value = normal(rng);
      if (c.pattern == 1) {
        value = e == 5 ? 10.0f : value;
      } else if (c.pattern == 2) {
        value = (e == 0 || e == 3) ? 8.0f + value * 0.1f : -8.0f + value;
      } else if (c.pattern == 3 && token == 2) {
        value = -INFINITY;
      }
      world.logits[uint64_t{token} * c.experts + e] = value;
    }
  }
  auto code = [&]() -> uint8_t {
    if (c.dtype == kInt8) {
      return static_cast<uint8_t>(static_cast<int8_t>(small(rng)));
    }
    return static_cast<uint8_t>((byte(rng) & 0x80) | (0x20 + (byte(rng) & 0x1F)));
  };
  world.x.resize(uint64_t{c.tokens} * a.hidden);
  for (uint8_t& value : world.x) {
    value = code();
  }
  for (uint32_t e = 0; e < c.experts; ++e) {
    ExpertWeights w;
    w.gate.resize(uint64_t{a.hidden} * a.ffn);
    w.up.resize(uint64_t{a.hidden} * a.ffn);
    w.down.resize(uint64_t{a.ffn} * a.hidden);
    for (uint8_t& value : w.gate) {
      value = code();
    }
    for (uint8_t& value : w.up) {
      value = code();
    }
    for (uint8_t& value : w.down) {
      value = code();
    }
    const float unit = c.dtype == kInt8 ? 1.0f / 64.0f : 1.0f / 8.0f;
    for (uint32_t n = 0; n < a.ffn; ++n) {
      w.gate_scale.push_back(float_bits(unit * (1.0f + 0.01f * static_cast<float>(n % 7))));
      w.up_scale.push_back(float_bits(unit * (1.0f - 0.01f * static_cast<float>(n % 5))));
    }
    for (uint32_t n = 0; n < a.hidden; ++n) {
      w.down_scale.push_back(float_bits(unit * (1.0f + 0.02f * static_cast<float>(n % 3))));
    }
    world.weights.push_back(w);
  }
  return world;
}

std::vector<uint8_t> run_moe(const Config& cfg, const MoeWorld& world, const std::vector<bool>& throttled,
                             MoePlan& plan) {
  const MoeArgs& a = world.args;
  std::vector<SparseMemory> memories;
  for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
    memories.emplace_back(0x9000 + pu);
  }
  const CmdSlot slot    = encode_moe(world.header, a);
  const MoePlan checked = moe_check(cfg, slot);
  for (uint32_t token = 0; token < a.tokens; ++token) {
    for (uint32_t e = 0; e < a.experts; ++e) {
      memories[a.gate_pu].write_u32(a.g_addr + uint64_t{token} * a.g_stride + 4ull * e,
                                    float_bits(world.logits[uint64_t{token} * a.experts + e]));
    }
  }
  for (unsigned pu : checked.members) {
    for (uint32_t token = 0; token < a.tokens; ++token) {
      memories[pu].write_block(a.x_addr + uint64_t{token} * a.x_stride,
                               std::vector<uint8_t>(world.x.begin() + uint64_t{token} * a.hidden,
                                                    world.x.begin() + uint64_t{token + 1} * a.hidden));
    }
  }
  for (uint32_t e = 0; e < a.experts; ++e) {
    store_expert(memories[expert_home(checked, e)], expert_base(a, checked, e, false), cfg.array_dim, a.hidden,
                 a.ffn, world.weights[e]);
    if (checked.members.size() >= 2) {
      store_expert(memories[expert_replica(checked, e)], expert_base(a, checked, e, true), cfg.array_dim,
                   a.hidden, a.ffn, world.weights[e]);
    }
  }
  moe_execute(cfg, slot, throttled, memories, plan);
  return memories[a.dst_pu].read_block(a.y_addr, uint64_t{a.tokens} * a.y_stride);
}

// direct evaluation of section 9.6 from the flat tensors, without placement
std::vector<uint8_t> reference_moe(const MoeWorld& world) {
  const MoeArgs& a     = world.args;
  const unsigned osize = out_size(a.out_fmt);
  std::vector<uint8_t> out(uint64_t{a.tokens} * a.y_stride, 0);
  auto units = [&](uint8_t code) {
    return a.dtype == kInt8 ? int64_t{static_cast<int8_t>(code)} : int64_t{fp8_operand_units(code)};
  };
  const int lsb = a.dtype == kInt8 ? 0 : -18;
  for (uint32_t token = 0; token < a.tokens; ++token) {
    std::vector<uint32_t> index(a.topk_k);
    std::vector<float>    weight(a.topk_k);
    vec_topk(&world.logits[uint64_t{token} * a.experts], a.experts, a.experts, bits_float(a.gate_scale), a.topk_k,
             a.topk_all, index.data(), weight.data());
    std::vector<float> y(a.hidden, 0.0f);
    bool               any = false;
    for (uint32_t r = 0; r < a.topk_k; ++r) {
      if (index[r] == 0xFFFFFFFFu) {
        continue;
      }
      const ExpertWeights& w = world.weights[index[r]];
      std::vector<uint8_t> h(a.ffn);
      for (uint32_t n = 0; n < a.ffn; ++n) {
        int64_t gate = 0;
        int64_t up   = 0;
        for (uint32_t k = 0; k < a.hidden; ++k) {
          const int64_t x = units(world.x[uint64_t{token} * a.hidden + k]);
          gate += x * units(w.gate[uint64_t{k} * a.ffn + n]);
          up += x * units(w.up[uint64_t{k} * a.ffn + n]);
        }
        const float g = fp32_mul(fp32_mul(fp32_from_fixed(gate, lsb), bits_float(a.x_scale)),
                                 bits_float(w.gate_scale[n]));
        const float u =
            fp32_mul(fp32_mul(fp32_from_fixed(up, lsb), bits_float(a.x_scale)), bits_float(w.up_scale[n]));
        h[n] = static_cast<uint8_t>(vec_encode_wide(vec_mul_element(g, u, VecAct::kSilu),
                                                    a.dtype == kInt8 ? VecFmt::kInt8 : VecFmt::kFp8,
                                                    bits_float(a.h_scale)));
      }
      for (uint32_t j = 0; j < a.hidden; ++j) {
        int64_t acc = 0;
        for (uint32_t n = 0; n < a.ffn; ++n) {
          acc += units(h[n]) * units(w.down[uint64_t{n} * a.hidden + j]);
        }
        const float o = fp32_mul(fp32_mul(fp32_from_fixed(acc, lsb), bits_float(a.d_scale)),
                                 bits_float(w.down_scale[j]));
        const float p = fp32_mul(o, weight[r]);
        y[j]          = any ? canonical(y[j] + p) : p;
      }
      any = true;
    }
    for (uint32_t j = 0; j < a.hidden; ++j) {
      const std::vector<uint8_t> bytes =
          any ? encode_output(a.out_fmt, y[j], a.out_scale) : std::vector<uint8_t>(osize, 0);
      std::copy(bytes.begin(), bytes.end(), out.begin() + uint64_t{token} * a.y_stride + uint64_t{j} * osize);
    }
  }
  return out;
}

// Y bytes only, the row padding up to Y_STRIDE is not part of the result
bool same_y(const MoeArgs& a, const std::vector<uint8_t>& got, const std::vector<uint8_t>& want) {
  const unsigned osize = out_size(a.out_fmt);
  for (uint32_t token = 0; token < a.tokens; ++token) {
    for (uint64_t b = 0; b < uint64_t{a.hidden} * osize; ++b) {
      if (got[uint64_t{token} * a.y_stride + b] != want[uint64_t{token} * a.y_stride + b]) {
        return false;
      }
    }
  }
  return true;
}

void check_moe() {
  const Config cfg = config_full();
  std::mt19937 rng(7121);
  const std::vector<MoeCase> cases = {
      {0xFFFF, 8, 8, 2, false, kInt8, kOutFp32, 3, 9, 0},
      {0xFFFF, 8, 8, 8, false, kFp8, kOutBf16, 0, 15, 0},
      {0x0421, 5, 8, 1, false, kInt8, kOutFp32, 5, 10, 0},
      {0x0421, 5, 8, 1, true, kFp8, kOutFp8, 0, 0, 0},
      {0x1FFF, 32, 16, 2, false, kFp8, kOutInt8, 12, 1, 0},
      {0x1FFF, 16, 16, 2, false, kInt8, kOutBf16, 12, 1, 0},
      {0x007F, 8, 8, 1, false, kInt8, kOutFp32, 6, 2, 1},
      {0x001F, 8, 8, 1, false, kInt8, kOutBf16, 1, 4, 2},
      {0x0007, 4, 6, 2, false, kFp8, kOutFp32, 2, 0, 3},
      {0xFFFF, 8, 8, 8, false, kInt8, kOutFp32, 4, 11, 0},
      {0x0033, 12, 16, 4, true, kFp8, kOutFp32, 1, 4, 0},
  };
  for (size_t i = 0; i < cases.size(); ++i) {
    const MoeCase&    c     = cases[i];
    const MoeWorld    world = make_moe(rng, c);
    const std::string name  = "moe case " + std::to_string(i) + " mask " + hex(c.mask) + " k " +
                             std::to_string(c.topk_k);
    const std::vector<uint8_t> want = reference_moe(world);

    MoePlan                    plan;
    const std::vector<uint8_t> cool = run_moe(cfg, world, std::vector<bool>(cfg.num_pu, false), plan);
    check(!plan.illegal && !plan.unsupported, name + " legal " + plan.reason);
    check(same_y(world.args, cool, want), name + " matches the direct evaluation");

    // a throttled home moves its experts to their replicas, with the same Y
    std::vector<bool> hot(cfg.num_pu, false);
    if (!plan.items.empty()) {
      hot[plan.items.front().pu] = true;
    }
    MoePlan                    moved;
    const std::vector<uint8_t> warm = run_moe(cfg, world, hot, moved);
    bool                       any_moved = false;
    for (size_t j = 0; j < moved.items.size(); ++j) {
      any_moved = any_moved || moved.items[j].pu != plan.items[j].pu;
    }
    check(same_y(world.args, warm, want), name + " placement on replicas gives the same Y");
    if (plan.members.size() >= 2) {
      check(any_moved, name + " throttled homes move work");
    }

    // items: distinct picked experts, each token once per rank
    unsigned picked = 0;
    for (unsigned e = 0; e < c.experts; ++e) {
      bool used = false;
      for (uint32_t entry : plan.index) {
        used = used || entry == e;
      }
      picked += used ? 1 : 0;
    }
    check(plan.items.size() == picked, name + " one item per picked expert");
    for (const ExpertItem& item : plan.items) {
      check(item.tokens.size() <= c.tokens, name + " capacity");
    }
    if (c.pattern == 1) {
      check(plan.items.size() == 1 && plan.items[0].tokens.size() == c.tokens,
            name + " every token on one expert");
    }
    if (c.pattern == 2) {
      check(plan.items.size() == 2, name + " unpicked experts get no item");
    }
    if (c.pattern == 3) {
      bool zero = true;
      for (uint64_t b = 0; b < 4ull * world.args.hidden; ++b) {
        zero = zero && cool[2ull * world.args.y_stride + b] == 0;
      }
      check(zero, name + " masked token writes +0");
    }

    // bound
    const MoeBoundTerms bound = moe_bound(cfg, world.args, plan, Latency{});
    std::vector<uint64_t> weight_cycles(cfg.num_pu, 0);
    for (const ExpertItem& item : plan.items) {
      weight_cycles[item.pu] += ceil_div(3ull * world.args.hidden * world.args.ffn, 128);
    }
    uint64_t busiest = 0;
    for (uint64_t value : weight_cycles) {
      busiest = std::max(busiest, value);
    }
    check(bound.experts >= busiest && bound.total > bound.experts + bound.combine, name + " bound terms");
    std::printf("%s: %zu items, bound %llu cycles (gate %llu, experts %llu, combine %llu)\n", name.c_str(),
                plan.items.size(), static_cast<unsigned long long>(bound.total),
                static_cast<unsigned long long>(bound.gate), static_cast<unsigned long long>(bound.experts),
                static_cast<unsigned long long>(bound.combine));

    // an AXI error in the first expert
    if (!plan.items.empty()) {
      const MoeErrorOutcome outcome = moe_expert_error(world.args, plan, plan.items[0].expert, kErrRdSlverr);
      check(outcome.status == kStatusFailed && outcome.err_code == kErrRdSlverr &&
                (outcome.err_pu_mask >> plan.items[0].pu & 1u) && (outcome.err_pu_mask >> c.dst_pu & 1u),
            name + " expert error record");
    }
  }

  // legality
  MoeWorld world = make_moe(rng, cases[0]);
  auto     legal = [&](const MoeArgs& args, const Header& header) {
    const MoePlan plan = moe_check(cfg, encode_moe(header, args));
    return !plan.illegal;
  };
  check(legal(world.args, world.header), "moe base legal");
  MoeArgs bad = world.args;
  bad.topk_k  = 9;
  check(!legal(bad, world.header), "moe TOPK_K 9 illegal");
  bad         = world.args;
  bad.experts = 1;
  bad.topk_k  = 2;
  check(!legal(bad, world.header), "moe TOPK_K above EXPERTS illegal");
  bad         = world.args;
  Header half = world.header;
  half.pu_mask = 0x00FF;
  check(!legal(bad, half), "moe DST_PU outside PU_MASK illegal");
  bad           = world.args;
  bad.out_scale = float_bits(1.0f);
  check(!legal(bad, world.header), "moe OUT_SCALE with FP32 output illegal");
  bad        = world.args;
  bad.s_addr = 0x20020;
  check(!legal(bad, world.header), "moe staging alignment illegal");
  bad          = world.args;
  bad.e_stride = 256;
  check(!legal(bad, world.header), "moe expert stride below the block illegal");
  Header policy = world.header;
  policy.policy = kPolIsS;
  check(!legal(world.args, policy), "moe POLICY illegal");
  bad          = world.args;
  bad.hidden   = 8192;
  bad.ffn      = 8192;
  bad.x_stride = 8192;
  bad.y_stride = 32768;
  bad.e_stride = static_cast<uint32_t>(round_up(expert_layout(32, 8192, 8192).size, 256));
  bad.experts  = 2;
  bad.s_addr   = 0x1000000;
  bad.y_addr   = 0x2000000;
  bad.w_addr   = 0x10000000;
  const MoePlan big = moe_check(cfg, encode_moe(world.header, bad));
  check(!big.illegal && big.unsupported, "moe beyond the buffers is UNSUPPORTED");
}

}  // namespace

int main() {
  check_split();
  check_grid();
  check_selection();
  check_bit_identity();
  check_bounds();
  check_moe();
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
