// ============================================================================
// gn_attention.cpp : ATTENTION command, result and cycle bound
// ============================================================================

#include "gn_attention.h"

#include <algorithm>
#include <cmath>

#include "gn_fp.h"

namespace gn {

namespace {

constexpr uint64_t kAddressSpan = 1ull << 32;
constexpr int      kScoreExp    = -18;
constexpr int      kCodeExp     = -9;
constexpr float    kPScale      = 256.0f;

uint64_t field(uint64_t word, unsigned low, unsigned width) {
  return (word >> low) & ((1ull << width) - 1);
}

uint64_t up_to(uint64_t value, uint64_t step) {
  return (value + step - 1) / step * step;
}

uint64_t div_up(uint64_t value, uint64_t step) {
  return (value + step - 1) / step;
}

float word_float(uint64_t word, unsigned low) {
  return bits_float(static_cast<uint32_t>(field(word, low, 32)));
}

bool finite_nonzero(float value) {
  return std::isfinite(value) && value != 0.0f;
}

uint32_t block_tokens(const AttentionBody& body, uint32_t block) {
  const uint32_t size = attention_block(body);
  return std::min(size, body.ctx - block * size);
}

}  // namespace

// ============================================================================
// Body and legality
// ============================================================================

AttentionBody attention_decode(const uint64_t* words) {
  AttentionBody body;
  body.heads     = static_cast<uint32_t>(field(words[3], 0, 8));
  body.len_en    = field(words[3], 8, 1) != 0;
  body.out_fmt   = static_cast<VecFmt>(field(words[3], 12, 2));
  body.head_dim  = static_cast<uint32_t>(field(words[3], 16, 16));
  body.ctx       = static_cast<uint32_t>(field(words[3], 32, 32));
  body.scale     = word_float(words[4], 0);
  body.v_scale   = word_float(words[4], 32);
  body.out_scale = word_float(words[5], 0);
  body.q_stride  = static_cast<uint32_t>(field(words[5], 32, 32));
  body.q_addr    = words[6];
  body.k_addr    = words[7];
  body.v_addr    = words[8];
  body.y_addr    = words[9];
  body.len_addr  = words[10];
  body.y_stride  = static_cast<uint32_t>(field(words[11], 0, 32));
  body.v_panel   = static_cast<uint32_t>(field(words[11], 32, 32));
  return body;
}

bool attention_is_mqa(const AttentionBody& body) {
  return body.heads > kAttnGqaHeads;
}

uint32_t attention_block(const AttentionBody& body) {
  return attention_is_mqa(body) ? kAttnMqaBlock : kAttnGqaBlock;
}

bool attention_legal(const AttentionBody& body, const uint64_t* words, uint16_t pu_mask, uint32_t dataflow,
                     uint32_t policy, uint32_t num_pu) {
  if (pu_mask == 0 || (num_pu < 16 && (pu_mask >> num_pu) != 0) || dataflow != 0 || policy != 0) {
    return false;
  }
  if (field(words[3], 9, 3) != 0 || field(words[3], 14, 2) != 0 || words[12] != 0 || words[13] != 0 ||
      words[14] != 0 || words[15] != 0) {
    return false;
  }
  if (body.heads == 0 || body.heads > kAttnMaxHeads || body.head_dim != kAttnHeadDim || body.ctx == 0 ||
      body.ctx > kAttnMaxCtx) {
    return false;
  }

  // scales
  if (!(std::isfinite(body.scale) && body.scale > 0.0f) || !finite_nonzero(body.v_scale)) {
    return false;
  }
  const bool coded = body.out_fmt == VecFmt::kFp8 || body.out_fmt == VecFmt::kInt8;
  if (coded ? !finite_nonzero(body.out_scale) : field(words[5], 0, 32) != 0) {
    return false;
  }
  if (!body.len_en && body.len_addr != 0) {
    return false;
  }

  // alignment and strides
  const uint64_t aligned[] = {body.q_addr, body.y_addr, body.len_addr, body.q_stride, body.y_stride};
  for (uint64_t value : aligned) {
    if (value % 64 != 0) {
      return false;
    }
  }
  if (body.k_addr % 256 != 0 || body.v_addr % 256 != 0) {
    return false;
  }
  const uint64_t osize = vec_out_size(body.out_fmt);
  if (body.heads > 1 && (body.q_stride < kAttnHeadDim || body.y_stride < kAttnHeadDim * osize)) {
    return false;
  }
  const bool mqa = attention_is_mqa(body);
  if (!mqa && body.v_panel != 0) {
    return false;
  }
  if (mqa && (body.k_addr % kAttnPanelSize != 0 || body.v_panel % 256 != 0 ||
              body.v_panel < 32 * up_to(body.ctx, 8))) {
    return false;
  }

  // every byte below 2^32
  const uint64_t addresses[] = {body.q_addr, body.k_addr, body.v_addr, body.y_addr, body.len_addr};
  for (uint64_t address : addresses) {
    if ((address >> 32) != 0) {
      return false;
    }
  }
  const uint64_t last = body.heads - 1;
  const uint64_t ends[] = {
      body.q_addr + last * body.q_stride + kAttnHeadDim,
      body.y_addr + last * body.y_stride + kAttnHeadDim * osize,
      body.len_en ? body.len_addr + 4ull * body.heads : 0,
      mqa ? body.k_addr + kAttnPanelSize * div_up(body.ctx, 32) : body.k_addr + 128 * up_to(body.ctx, 2),
      mqa ? body.v_addr + 3ull * body.v_panel + 32 * up_to(body.ctx, 8)
          : body.v_addr + 128 * up_to(body.ctx, 2),
  };
  for (uint64_t end : ends) {
    if (end > kAddressSpan) {
      return false;
    }
  }
  return true;
}

// ============================================================================
// Result
// ============================================================================

std::vector<float> attention_values(const std::vector<uint8_t>& q, const std::vector<uint8_t>& k,
                                    const std::vector<uint8_t>& v, const std::vector<uint32_t>& lengths,
                                    uint32_t heads, uint32_t ctx, uint32_t block, float scale,
                                    float v_scale, std::vector<bool>& empty) {
  const uint32_t     dim = kAttnHeadDim;
  std::vector<float> y(static_cast<size_t>(heads) * dim, 0.0f);
  empty.assign(heads, true);

  auto units_of = [](const std::vector<uint8_t>& codes) {
    std::vector<int64_t> units(codes.size());
    for (size_t index = 0; index < codes.size(); index++) {
      units[index] = fp8_operand_units(codes[index]);
    }
    return units;
  };
  const std::vector<int64_t> q_units = units_of(q);
  const std::vector<int64_t> k_units = units_of(k);
  const std::vector<int64_t> v_units = units_of(v);

  for (uint32_t h = 0; h < heads; h++) {
    const uint32_t     valid = std::min(lengths[h], ctx);
    int64_t            m     = 0;
    float              l     = 0.0f;
    std::vector<float> out(dim, 0.0f);

    for (uint32_t first = 0; first < ctx; first += block) {
      const uint32_t last = std::min(first + block, ctx);
      if (first >= valid) {
        break;
      }
      const uint32_t end = std::min(last, valid);

      // exact scores and their maximum
      std::vector<int64_t> score(end - first);
      for (uint32_t t = first; t < end; t++) {
        int64_t sum = 0;
        for (uint32_t i = 0; i < dim; i++) {
          sum += q_units[h * dim + i] * k_units[static_cast<size_t>(t) * dim + i];
        }
        score[t - first] = sum;
      }
      const int64_t block_max = *std::max_element(score.begin(), score.end());

      // P codes, their exact sum and the exact PV sums
      int64_t              p_sum = 0;
      std::vector<int64_t> pv(dim, 0);
      for (uint32_t t = first; t < end; t++) {
        const float   x    = fp32_from_fixed(score[t - first] - block_max, kScoreExp);
        const float   e    = vec_exp(x * scale);
        const uint8_t code = static_cast<uint8_t>(vec_encode(e, VecFmt::kFp8, kPScale));
        const int64_t p    = fp8_operand_units(code);
        p_sum += p;
        for (uint32_t j = 0; j < dim; j++) {
          pv[j] += p * v_units[static_cast<size_t>(t) * dim + j];
        }
      }
      const float block_sum = fp32_from_fixed(p_sum, kCodeExp);

      // only one of the two factors applies in a step
      if (empty[h]) {
        m = block_max;
        l = block_sum;
        for (uint32_t j = 0; j < dim; j++) {
          out[j] = fp32_from_fixed(pv[j], kScoreExp);
        }
      } else if (block_max >= m) {
        const float alpha = vec_exp(fp32_from_fixed(m - block_max, kScoreExp) * scale);
        m                 = block_max;
        l                 = std::fmaf(l, alpha, block_sum);
        for (uint32_t j = 0; j < dim; j++) {
          out[j] = std::fmaf(out[j], alpha, fp32_from_fixed(pv[j], kScoreExp));
        }
      } else {
        const float beta = vec_exp(fp32_from_fixed(block_max - m, kScoreExp) * scale);
        l                = std::fmaf(block_sum, beta, l);
        for (uint32_t j = 0; j < dim; j++) {
          out[j] = std::fmaf(fp32_from_fixed(pv[j], kScoreExp), beta, out[j]);
        }
      }
      empty[h] = false;
    }

    if (!empty[h]) {
      const float w = vec_recip(l) * v_scale;
      for (uint32_t j = 0; j < dim; j++) {
        y[h * dim + j] = out[j] * w;
      }
    }
  }
  return y;
}

uint64_t attention_k_address(const AttentionBody& body, uint32_t token, uint32_t i) {
  if (attention_is_mqa(body)) {
    return body.k_addr + kAttnPanelSize * (token / 32) + 32ull * i + token % 32;
  }
  return body.k_addr + 128ull * token + i;
}

uint64_t attention_v_address(const AttentionBody& body, uint32_t token, uint32_t j) {
  if (attention_is_mqa(body)) {
    return body.v_addr + static_cast<uint64_t>(body.v_panel) * (j / 32) + 32ull * token + j % 32;
  }
  return body.v_addr + 128ull * token + j;
}

void attention_execute(const AttentionBody& body, SparseMemory& memory) {
  const uint32_t       dim = kAttnHeadDim;
  std::vector<uint8_t> q(static_cast<size_t>(body.heads) * dim);
  std::vector<uint8_t> k(static_cast<size_t>(body.ctx) * dim);
  std::vector<uint8_t> v(static_cast<size_t>(body.ctx) * dim);
  for (uint32_t h = 0; h < body.heads; h++) {
    for (uint32_t i = 0; i < dim; i++) {
      q[h * dim + i] = memory.read(body.q_addr + static_cast<uint64_t>(h) * body.q_stride + i);
    }
  }
  for (uint32_t t = 0; t < body.ctx; t++) {
    for (uint32_t i = 0; i < dim; i++) {
      k[static_cast<size_t>(t) * dim + i] = memory.read(attention_k_address(body, t, i));
      v[static_cast<size_t>(t) * dim + i] = memory.read(attention_v_address(body, t, i));
    }
  }
  std::vector<uint32_t> lengths(body.heads, body.ctx);
  if (body.len_en) {
    for (uint32_t h = 0; h < body.heads; h++) {
      lengths[h] = memory.read_u32(body.len_addr + 4ull * h);
    }
  }

  std::vector<bool>        empty;
  const std::vector<float> y = attention_values(q, k, v, lengths, body.heads, body.ctx, attention_block(body),
                                                body.scale, body.v_scale, empty);

  // a fully masked row is +0 in every format
  const uint32_t osize = vec_out_size(body.out_fmt);
  for (uint32_t h = 0; h < body.heads; h++) {
    const uint64_t row = body.y_addr + static_cast<uint64_t>(h) * body.y_stride;
    for (uint32_t j = 0; j < dim; j++) {
      const uint32_t code = empty[h] ? 0 : vec_encode(y[h * dim + j], body.out_fmt, body.out_scale);
      for (uint32_t byte = 0; byte < osize; byte++) {
        memory.write(row + j * osize + byte, static_cast<uint8_t>(code >> (8 * byte)));
      }
    }
  }
}

// ============================================================================
// Cycle bound
// ============================================================================

uint64_t attention_kv_bytes(const AttentionBody& body) {
  if (attention_is_mqa(body)) {
    return kAttnPanelSize * div_up(body.ctx, 32) + 4 * 32 * up_to(body.ctx, 8);
  }
  return 2 * 128 * up_to(body.ctx, 2);
}

AttentionBound attention_bound(const AttentionBody& body, uint32_t dim, uint32_t read_latency,
                               uint32_t write_latency) {
  const bool     mqa    = attention_is_mqa(body);
  const uint32_t blocks = static_cast<uint32_t>(div_up(body.ctx, attention_block(body)));
  const uint32_t groups = mqa ? static_cast<uint32_t>(div_up(body.heads, 32)) : 1;
  const uint64_t rows   = mqa ? dim : dim / 4;
  const uint64_t drain  = rows + 2ull * dim + 1;
  const uint64_t ready  = mqa ? 288 : 192;

  struct Tile {
    bool     pv;
    uint32_t block;
    uint32_t group;
    uint64_t time;
  };
  std::vector<Tile> order;
  auto add_qk = [&](uint32_t b) {
    const uint64_t n = block_tokens(body, b);
    for (uint32_t g = 0; g < groups; g++) {
      order.push_back({false, b, g, mqa ? 128 * div_up(n, 32) : up_to(n, 2)});
    }
  };
  auto add_pv = [&](uint32_t b) {
    const uint64_t n = block_tokens(body, b);
    for (uint32_t g = 0; g < groups; g++) {
      uint64_t time;
      if (mqa) {
        time = 4 * std::max(up_to(n, 8), drain);
      } else {
        time = up_to(n, 2);
        if (!order.empty() && order.back().pv) {
          time = std::max(time, drain);
        }
      }
      order.push_back({true, b, g, time});
    }
  };
  add_qk(0);
  for (uint32_t b = 1; b < blocks; b++) {
    add_qk(b);
    add_pv(b - 1);
  }
  add_pv(blocks - 1);

  AttentionBound bound;
  for (const Tile& tile : order) {
    bound.array += tile.time;
  }
  for (uint32_t b = 0; b < blocks; b++) {
    size_t qk = 0;
    size_t pv = 0;
    for (size_t index = 0; index < order.size(); index++) {
      if (order[index].block == b && order[index].group == 0) {
        if (order[index].pv) {
          pv = index;
        } else {
          qk = index;
        }
      }
    }
    uint64_t gap = 0;
    for (size_t index = qk + 1; index < pv; index++) {
      gap += order[index].time;
    }
    bound.wait += gap < ready ? ready - gap : 0;
  }
  bound.array += bound.wait;

  const uint64_t heads = body.heads;
  // Q and length beats on the port that address bit 8 selects
  uint64_t port_beats[2] = {0, 0};
  for (uint64_t h = 0; h < heads; h++) {
    for (uint64_t beat = 0; beat < 2; beat++) {
      port_beats[((body.q_addr + h * body.q_stride + 64 * beat) >> 8) & 1]++;
    }
  }
  if (body.len_en) {
    for (uint64_t beat = 0; beat < div_up(4 * heads, 64); beat++) {
      port_beats[((body.len_addr + 64 * beat) >> 8) & 1]++;
    }
  }
  bound.load   = std::max(port_beats[0], port_beats[1]);
  bound.stream = div_up(attention_kv_bytes(body), 128);
  bound.tail   = (2ull * dim + 32) + 2 * div_up(128 * heads, 16) + 96 + 2ull * vec_out_size(body.out_fmt) * heads;
  bound.total  = 64 + bound.load + 2ull * read_latency + std::max(bound.array, bound.stream) + bound.tail +
                write_latency + 64;
  return bound;
}

}  // namespace gn
