// ============================================================================
// gn_moe.cpp : MOE gating, expert dispatch, combine and bound
// ============================================================================

#include "gn_moe.h"

#include <algorithm>
#include <cmath>

#include "gn_fp.h"
#include "gn_partition.h"
#include "gn_vector.h"

namespace gn {

namespace {

uint64_t field(uint64_t word, unsigned low, unsigned width) {
  return (word >> low) & ((width == 64 ? 0 : (1ull << width)) - 1);
}

uint64_t place(uint64_t value, unsigned low, unsigned width) {
  return (value & ((width == 64 ? 0 : (1ull << width)) - 1)) << low;
}

constexpr uint32_t kNoExpert = 0xFFFFFFFFu;

bool finite_nonzero(uint32_t bits) {
  const float value = bits_float(bits);
  return std::isfinite(value) && value != 0.0f;
}

}  // namespace

// ============================================================================
// Body
// ============================================================================

CmdSlot encode_moe(const Header& header, const MoeArgs& args) {
  CmdSlot slot = encode_header(header);
  slot.words[3] = place(args.tokens, 0, 16) | place(args.experts, 16, 7) | place(args.topk_k, 24, 4) |
                  place(args.topk_all, 28, 1) | place(args.replica, 29, 1) | place(args.dtype, 30, 1) |
                  place(args.out_fmt, 32, 3) | place(args.gate_pu, 40, 8) | place(args.dst_pu, 48, 8);
  slot.words[4]  = place(args.hidden, 0, 16) | place(args.ffn, 16, 16) | place(args.gate_scale, 32, 32);
  slot.words[5]  = place(args.x_scale, 0, 32) | place(args.h_scale, 32, 32);
  slot.words[6]  = place(args.d_scale, 0, 32) | place(args.out_scale, 32, 32);
  slot.words[7]  = args.g_addr;
  slot.words[8]  = args.x_addr;
  slot.words[9]  = args.w_addr;
  slot.words[10] = args.s_addr;
  slot.words[11] = args.y_addr;
  slot.words[12] = args.t_addr;
  slot.words[13] = place(args.g_stride, 0, 32) | place(args.x_stride, 32, 32);
  slot.words[14] = place(args.y_stride, 0, 32) | place(args.e_stride, 32, 32);
  return slot;
}

MoeArgs decode_moe(const CmdSlot& slot) {
  MoeArgs args;
  args.tokens     = static_cast<uint32_t>(field(slot.words[3], 0, 16));
  args.experts    = static_cast<uint32_t>(field(slot.words[3], 16, 7));
  args.topk_k     = static_cast<uint32_t>(field(slot.words[3], 24, 4));
  args.topk_all   = field(slot.words[3], 28, 1) != 0;
  args.replica    = field(slot.words[3], 29, 1) != 0;
  args.dtype      = static_cast<uint8_t>(field(slot.words[3], 30, 1));
  args.out_fmt    = static_cast<uint8_t>(field(slot.words[3], 32, 3));
  args.gate_pu    = static_cast<unsigned>(field(slot.words[3], 40, 8));
  args.dst_pu     = static_cast<unsigned>(field(slot.words[3], 48, 8));
  args.hidden     = static_cast<uint32_t>(field(slot.words[4], 0, 16));
  args.ffn        = static_cast<uint32_t>(field(slot.words[4], 16, 16));
  args.gate_scale = static_cast<uint32_t>(field(slot.words[4], 32, 32));
  args.x_scale    = static_cast<uint32_t>(field(slot.words[5], 0, 32));
  args.h_scale    = static_cast<uint32_t>(field(slot.words[5], 32, 32));
  args.d_scale    = static_cast<uint32_t>(field(slot.words[6], 0, 32));
  args.out_scale  = static_cast<uint32_t>(field(slot.words[6], 32, 32));
  args.g_addr     = slot.words[7];
  args.x_addr     = slot.words[8];
  args.w_addr     = slot.words[9];
  args.s_addr     = slot.words[10];
  args.y_addr     = slot.words[11];
  args.t_addr     = slot.words[12];
  args.g_stride   = static_cast<uint32_t>(field(slot.words[13], 0, 32));
  args.x_stride   = static_cast<uint32_t>(field(slot.words[13], 32, 32));
  args.y_stride   = static_cast<uint32_t>(field(slot.words[14], 0, 32));
  args.e_stride   = static_cast<uint32_t>(field(slot.words[14], 32, 32));
  return args;
}

// ============================================================================
// Expert block layout
// ============================================================================

ExpertLayout expert_layout(unsigned dim, uint32_t hidden, uint32_t ffn) {
  ExpertLayout layout;
  layout.up_dataflow      = kDfOs;
  layout.down_dataflow    = kDfOs;
  const uint64_t gate     = round_up(weight_bytes(dim, layout.up_dataflow, hidden, ffn), 256);
  const uint64_t down     = round_up(weight_bytes(dim, layout.down_dataflow, ffn, hidden), 256);
  const uint64_t ffn_sc   = round_up(4ull * ffn, 256);
  layout.wu               = gate;
  layout.wd               = 2 * gate;
  layout.wsg              = 2 * gate + down;
  layout.wsu              = layout.wsg + ffn_sc;
  layout.wsd              = layout.wsu + ffn_sc;
  layout.size             = layout.wsd + round_up(4ull * hidden, 256);
  return layout;
}

void store_expert(SparseMemory& memory, uint64_t base, unsigned dim, uint32_t hidden, uint32_t ffn,
                  const ExpertWeights& weights) {
  const ExpertLayout layout = expert_layout(dim, hidden, ffn);
  store_weights(memory, base, dim, layout.up_dataflow, hidden, ffn, weights.gate);
  store_weights(memory, base + layout.wu, dim, layout.up_dataflow, hidden, ffn, weights.up);
  store_weights(memory, base + layout.wd, dim, layout.down_dataflow, ffn, hidden, weights.down);
  for (uint32_t n = 0; n < ffn; ++n) {
    memory.write_u32(base + layout.wsg + 4ull * n, weights.gate_scale[n]);
    memory.write_u32(base + layout.wsu + 4ull * n, weights.up_scale[n]);
  }
  for (uint32_t n = 0; n < hidden; ++n) {
    memory.write_u32(base + layout.wsd + 4ull * n, weights.down_scale[n]);
  }
}

// ============================================================================
// Plan
// ============================================================================

MoePlan moe_check(const Config& cfg, const CmdSlot& slot) {
  MoePlan       plan;
  const Header  header = decode_header(slot);
  const MoeArgs args   = decode_moe(slot);
  const unsigned dim   = cfg.array_dim;

  auto illegal = [&](const char* reason) {
    plan.illegal = true;
    plan.reason  = reason;
    return plan;
  };

  // reserved fields
  const uint64_t word3_reserved = (1ull << 23) | (1ull << 31) | (0x1Full << 35) | (0xFFull << 56);
  if ((slot.words[3] & word3_reserved) != 0 || slot.words[15] != 0) {
    return illegal("reserved field");
  }
  if (header.pu_mask == 0 || (header.pu_mask >> cfg.num_pu) != 0) {
    return illegal("pu mask");
  }
  if (header.dataflow != 0 || header.policy != 0) {
    return illegal("dataflow or policy");
  }
  if (args.tokens == 0 || args.tokens > dim || args.experts == 0 || args.experts > 64 || args.topk_k == 0 ||
      args.topk_k > 8 || args.topk_k > args.experts || args.hidden == 0 || args.hidden > cfg.max_k ||
      args.ffn == 0 || args.ffn > cfg.max_k || args.out_fmt > kOutInt8) {
    return illegal("shape or format");
  }
  if (args.gate_pu >= cfg.num_pu || ((header.pu_mask >> args.gate_pu) & 1u) == 0 || args.dst_pu >= cfg.num_pu ||
      ((header.pu_mask >> args.dst_pu) & 1u) == 0) {
    return illegal("GATE_PU or DST_PU");
  }
  for (uint64_t address : {args.g_addr, args.x_addr, args.w_addr, args.s_addr, args.y_addr, args.t_addr}) {
    if ((address >> 32) != 0) {
      return illegal("address above bit 31");
    }
  }
  for (uint64_t value : {args.g_addr, args.x_addr, args.s_addr, args.y_addr, args.t_addr, uint64_t{args.g_stride},
                         uint64_t{args.x_stride}, uint64_t{args.y_stride}}) {
    if (value % 64 != 0) {
      return illegal("alignment");
    }
  }
  if (args.w_addr % 256 != 0 || args.e_stride % 256 != 0) {
    return illegal("weight alignment");
  }
  const uint64_t osize = out_size(args.out_fmt);
  if (args.tokens > 1 && (args.g_stride < 4ull * args.experts || args.x_stride < args.hidden ||
                          args.y_stride < uint64_t{args.hidden} * osize)) {
    return illegal("stride");
  }
  unsigned members = 0;
  for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
    members += (header.pu_mask >> pu) & 1u;
  }
  const ExpertLayout layout = expert_layout(dim, args.hidden, args.ffn);
  const uint64_t     slots  = expert_slots(args, members);
  if (slots > 1 && args.e_stride < layout.size) {
    return illegal("expert stride");
  }

  // last byte of every range the command touches
  const uint64_t rows      = args.tokens - 1;
  const uint64_t slot_row  = round_up(4ull * args.hidden, 64);
  const uint64_t last_byte = std::max<uint64_t>({
      args.g_addr + rows * args.g_stride + 4ull * args.experts - 1,
      args.x_addr + rows * args.x_stride + args.hidden - 1,
      args.w_addr + (slots - 1) * args.e_stride + layout.size - 1,
      args.s_addr + uint64_t{args.tokens} * args.topk_k * slot_row - 1,
      args.y_addr + rows * args.y_stride + uint64_t{args.hidden} * osize - 1,
      args.t_addr + 64 * rows + 8ull * args.topk_k - 1,
  });
  if (last_byte >> 32 != 0) {
    return illegal("range above 2^32");
  }
  for (uint32_t scale : {args.gate_scale, args.x_scale, args.h_scale, args.d_scale}) {
    if (!finite_nonzero(scale)) {
      return illegal("scale");
    }
  }
  const bool narrow = args.out_fmt == kOutFp8 || args.out_fmt == kOutInt8;
  if (narrow ? !finite_nonzero(args.out_scale) : args.out_scale != 0) {
    return illegal("OUT_SCALE");
  }

  for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
    if ((header.pu_mask >> pu) & 1u) {
      plan.members.push_back(pu);
    }
  }

  // buffer limits, decidable before the gating
  const uint64_t hidden_at = round_up(uint64_t{args.tokens} * round_up(args.hidden, 64), 256);
  if (hidden_at + uint64_t{args.tokens} * round_up(args.ffn, 64) > 65536 ||
      2 * round_up(4ull * args.ffn, 64) + round_up(4ull * args.hidden, 64) > 32768 ||
      4ull * args.hidden > 32768) {
    plan.unsupported = true;
    plan.reason      = "buffer limit";
  }
  return plan;
}

uint64_t expert_slots(const MoeArgs& args, unsigned members) {
  const uint64_t home = ceil_div(args.experts, members);
  return args.replica && members >= 2 ? 2 * home : home;
}

uint64_t expert_base(const MoeArgs& args, const MoePlan& plan, unsigned expert, bool replica) {
  const uint64_t members = plan.members.size();
  const uint64_t slot    = expert / members + (replica ? ceil_div(args.experts, members) : 0);
  return args.w_addr + slot * args.e_stride;
}

unsigned expert_home(const MoePlan& plan, unsigned expert) {
  return plan.members[expert % plan.members.size()];
}

unsigned expert_replica(const MoePlan& plan, unsigned expert) {
  return plan.members[(expert + 1) % plan.members.size()];
}

// ============================================================================
// Execution
// ============================================================================

namespace {

int64_t operand_units(uint8_t dtype, uint8_t code) {
  return dtype == kInt8 ? int64_t{static_cast<int8_t>(code)} : int64_t{fp8_operand_units(code)};
}

// steps 1 to 3 of the epilogue, no residual, for rows x of K bytes
std::vector<float> project(const MoeArgs& args, unsigned dim, const SparseMemory& memory, uint64_t w_base,
                           uint64_t ws_base, uint8_t dataflow, uint32_t x_scale,
                           const std::vector<std::vector<uint8_t>>& x, uint32_t k_total, uint32_t n_total) {
  GemmArgs gemm;
  gemm.dtype       = args.dtype;
  gemm.x_scale     = x_scale;
  gemm.ws_addr     = ws_base;
  gemm.residual_en = false;

  std::vector<int64_t> w(uint64_t{k_total} * n_total);
  for (uint32_t k = 0; k < k_total; ++k) {
    for (uint32_t n = 0; n < n_total; ++n) {
      w[uint64_t{k} * n_total + n] =
          operand_units(args.dtype, memory.read(w_base + weight_offset(dim, dataflow, k_total, n_total, k, n)));
    }
  }
  std::vector<float> out(x.size() * n_total);
  for (size_t i = 0; i < x.size(); ++i) {
    std::vector<int64_t> acc(n_total, 0);
    for (uint32_t k = 0; k < k_total; ++k) {
      const int64_t left = operand_units(args.dtype, x[i][k]);
      for (uint32_t n = 0; n < n_total; ++n) {
        acc[n] += left * w[uint64_t{k} * n_total + n];
      }
    }
    for (uint32_t n = 0; n < n_total; ++n) {
      out[i * n_total + n] = gemm_epilogue(gemm, memory, 0, n, acc[n]);
    }
  }
  return out;
}

}  // namespace

void moe_execute(const Config& cfg, const CmdSlot& slot, const std::vector<bool>& throttled,
                 std::vector<SparseMemory>& memories, MoePlan& plan) {
  plan                 = moe_check(cfg, slot);
  const MoeArgs args   = decode_moe(slot);
  const unsigned dim   = cfg.array_dim;
  if (plan.illegal || plan.unsupported) {
    return;
  }
  const uint32_t m = args.tokens;
  const uint32_t k = args.topk_k;

  // gating on GATE_PU
  SparseMemory& gate = memories[args.gate_pu];
  plan.index.assign(uint64_t{m} * k, kNoExpert);
  plan.weight.assign(uint64_t{m} * k, 0.0f);
  for (uint32_t token = 0; token < m; ++token) {
    std::vector<float> logits(args.experts);
    for (uint32_t e = 0; e < args.experts; ++e) {
      logits[e] = bits_float(gate.read_u32(args.g_addr + uint64_t{token} * args.g_stride + 4ull * e));
    }
    vec_topk(logits.data(), args.experts, args.experts, bits_float(args.gate_scale), k, args.topk_all,
             &plan.index[uint64_t{token} * k], &plan.weight[uint64_t{token} * k]);
    for (uint32_t r = 0; r < k; ++r) {
      const uint64_t entry = args.t_addr + 64ull * token + 8ull * r;
      gate.write_u32(entry, plan.index[uint64_t{token} * k + r]);
      gate.write_u32(entry + 4, float_bits(plan.weight[uint64_t{token} * k + r]));
    }
  }

  // dispatch in ascending expert index
  plan.items.clear();
  for (unsigned e = 0; e < args.experts; ++e) {
    ExpertItem item;
    item.expert = e;
    for (uint32_t token = 0; token < m; ++token) {
      for (uint32_t r = 0; r < k; ++r) {
        if (plan.index[uint64_t{token} * k + r] == e) {
          item.tokens.push_back(token);
          item.ranks.push_back(r);
          item.weights.push_back(plan.weight[uint64_t{token} * k + r]);
        }
      }
    }
    if (item.tokens.empty()) {
      continue;
    }
    item.pu = expert_home(plan, e);
    if (args.replica && plan.members.size() >= 2) {
      const unsigned replica = expert_replica(plan, e);
      if (throttled[item.pu] && !throttled[replica]) {
        item.pu         = replica;
        item.on_replica = true;
      }
    }
    plan.items.push_back(item);
  }

  // expert items
  const ExpertLayout layout   = expert_layout(dim, args.hidden, args.ffn);
  const uint64_t     slot_row = round_up(4ull * args.hidden, 64);
  const VecFmt       hidden_fmt = args.dtype == kInt8 ? VecFmt::kInt8 : VecFmt::kFp8;
  for (const ExpertItem& item : plan.items) {
    SparseMemory&  memory = memories[item.pu];
    const uint64_t base   = expert_base(args, plan, item.expert, item.on_replica);

    std::vector<std::vector<uint8_t>> rows;
    for (uint32_t token : item.tokens) {
      rows.push_back(memory.read_block(args.x_addr + uint64_t{token} * args.x_stride, args.hidden));
    }
    const std::vector<float> g = project(args, dim, memory, base, base + layout.wsg, layout.up_dataflow,
                                         args.x_scale, rows, args.hidden, args.ffn);
    const std::vector<float> u = project(args, dim, memory, base + layout.wu, base + layout.wsu,
                                         layout.up_dataflow, args.x_scale, rows, args.hidden, args.ffn);

    std::vector<std::vector<uint8_t>> hidden(rows.size(), std::vector<uint8_t>(args.ffn));
    for (size_t i = 0; i < rows.size(); ++i) {
      for (uint32_t n = 0; n < args.ffn; ++n) {
        const WideValue a = vec_mul_element(g[i * args.ffn + n], u[i * args.ffn + n], VecAct::kSilu);
        hidden[i][n]   = static_cast<uint8_t>(vec_encode_wide(a, hidden_fmt, bits_float(args.h_scale)));
      }
    }
    const std::vector<float> o = project(args, dim, memory, base + layout.wd, base + layout.wsd,
                                         layout.down_dataflow, args.d_scale, hidden, args.ffn, args.hidden);

    for (size_t i = 0; i < rows.size(); ++i) {
      const uint64_t row = args.s_addr + (uint64_t{item.tokens[i]} * k + item.ranks[i]) * slot_row;
      for (uint32_t j = 0; j < args.hidden; ++j) {
        memory.write_u32(row + 4ull * j, float_bits(fp32_mul(o[i * args.hidden + j], item.weights[i])));
      }
    }
  }

  // combine on DST_PU in ascending rank order
  std::vector<unsigned> owner(uint64_t{m} * k, 0);
  for (const ExpertItem& item : plan.items) {
    for (size_t i = 0; i < item.tokens.size(); ++i) {
      owner[uint64_t{item.tokens[i]} * k + item.ranks[i]] = item.pu;
    }
  }
  SparseMemory&  dst   = memories[args.dst_pu];
  const unsigned osize = out_size(args.out_fmt);
  for (uint32_t token = 0; token < m; ++token) {
    std::vector<float> y(args.hidden, 0.0f);
    bool               any = false;
    for (uint32_t r = 0; r < k; ++r) {
      if (plan.index[uint64_t{token} * k + r] == kNoExpert) {
        continue;
      }
      const SparseMemory& source = memories[owner[uint64_t{token} * k + r]];
      const uint64_t      row    = args.s_addr + (uint64_t{token} * k + r) * slot_row;
      for (uint32_t j = 0; j < args.hidden; ++j) {
        const float p = bits_float(source.read_u32(row + 4ull * j));
        y[j]          = any ? canonical(y[j] + p) : p;
      }
      any = true;
    }
    const uint64_t out_row = args.y_addr + uint64_t{token} * args.y_stride;
    for (uint32_t j = 0; j < args.hidden; ++j) {
      const std::vector<uint8_t> bytes =
          any ? encode_output(args.out_fmt, y[j], args.out_scale) : std::vector<uint8_t>(osize, 0);
      for (unsigned b = 0; b < osize; ++b) {
        dst.write(out_row + uint64_t{j} * osize + b, bytes[b]);
      }
    }
  }
}

MoeErrorOutcome moe_expert_error(const MoeArgs& args, const MoePlan& plan, unsigned failing_expert, uint8_t code) {
  MoeErrorOutcome outcome;
  for (const ExpertItem& item : plan.items) {
    if (item.expert != failing_expert) {
      continue;
    }
    outcome.status      = kStatusFailed;
    outcome.err_code    = code;
    outcome.err_pu_mask = static_cast<uint16_t>((1u << item.pu) | (1u << args.dst_pu));
  }
  return outcome;
}

// ============================================================================
// Cycle bound
// ============================================================================

MoeBoundTerms moe_bound(const Config& cfg, const MoeArgs& args, const MoePlan& plan, const Latency& latency) {
  MoeBoundTerms terms;
  if (plan.illegal || plan.unsupported) {
    terms.total = kShortCommandBound;
    return terms;
  }
  const unsigned dim = cfg.array_dim;

  // gating, as a VECTOR TOPK less its fetch and record
  VectorBody topk;
  topk.op       = VecOp::kTopk;
  topk.in_fmt   = VecFmt::kFp32;
  topk.out_fmt  = VecFmt::kFp32;
  topk.topk_k   = args.topk_k;
  topk.topk_all = args.topk_all;
  topk.rows     = args.tokens;
  topk.cols     = args.experts;
  topk.scale    = bits_float(args.gate_scale);
  topk.x_addr   = args.g_addr;
  topk.y_addr   = args.t_addr;
  topk.x_stride = args.g_stride;
  topk.y_stride = 64;
  terms.gate    = vector_bound(topk, latency.read, latency.response) - 128;

  // experts, the busiest PU
  const ExpertLayout layout   = expert_layout(dim, args.hidden, args.ffn);
  const uint64_t     slot_row = round_up(4ull * args.hidden, 64);
  auto gemm_body = [&](uint32_t rows, uint32_t k, uint32_t n, uint8_t dataflow) {
    GemmArgs gemm;
    gemm.m       = rows;
    gemm.k       = k;
    gemm.n       = n;
    gemm.dtype   = args.dtype;
    gemm.out_fmt = kOutFp32;
    GemmPlan one;
    one.rows = shape_rows(dim, rows);
    one.cols = dim * dim / one.rows;
    one.items.push_back({0, 0, n, dataflow});
    const GemmBoundTerms parts = gemm_bound_terms(gemm, dim, one, latency);
    return parts.fixed + parts.t_res + parts.t_steps - 128;
  };
  std::vector<uint64_t> per_pu(cfg.num_pu, 0);
  for (const ExpertItem& item : plan.items) {
    const uint32_t rows = static_cast<uint32_t>(item.tokens.size());
    per_pu[item.pu] += 2 * gemm_body(rows, args.hidden, args.ffn, layout.up_dataflow) +
                       gemm_body(rows, args.ffn, args.hidden, layout.down_dataflow) +
                       ceil_div(uint64_t{rows} * slot_row, 64) + latency.response;
  }
  terms.experts = *std::max_element(per_pu.begin(), per_pu.end());

  // combine segments in token and rank order
  std::vector<unsigned> owner(uint64_t{args.tokens} * args.topk_k, 0);
  for (const ExpertItem& item : plan.items) {
    for (size_t i = 0; i < item.tokens.size(); ++i) {
      owner[uint64_t{item.tokens[i]} * args.topk_k + item.ranks[i]] = item.pu;
    }
  }
  uint64_t segments = 0;
  for (uint64_t entry = 0; entry < plan.index.size(); ++entry) {
    if (plan.index[entry] == kNoExpert) {
      continue;
    }
    const uint64_t hops = ring_hops_downstream(cfg, owner[entry], args.dst_pu);
    segments += 4 * hops + ceil_div(4ull * args.hidden, 64) + 16;
  }
  terms.combine = latency.read + segments +
                  uint64_t{args.tokens} * ceil_div(uint64_t{args.hidden} * out_size(args.out_fmt), 64) + 48;

  terms.dispatch = 32 + uint64_t{args.tokens} * args.topk_k + plan.items.size();
  terms.total    = 64 + terms.gate + terms.dispatch + terms.experts + terms.combine + latency.response + 64;
  return terms;
}

}  // namespace gn
