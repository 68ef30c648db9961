// ============================================================================
// gn_attention.h : ATTENTION command, result and cycle bound
// ============================================================================

#pragma once

#include <cstdint>
#include <vector>

#include "gn_memory.h"
#include "gn_vector.h"

namespace gn {

// ============================================================================
// Body
// ============================================================================

constexpr uint32_t kAttnHeadDim   = 128;
constexpr uint32_t kAttnMaxHeads  = 80;
constexpr uint32_t kAttnMaxCtx    = 32768;
constexpr uint32_t kAttnGqaHeads  = 8;
constexpr uint32_t kAttnGqaBlock  = 256;
constexpr uint32_t kAttnMqaBlock  = 64;
constexpr uint32_t kAttnPanelSize = 4096;

struct AttentionBody {
  uint32_t heads     = 0;
  bool     len_en    = false;
  VecFmt   out_fmt   = VecFmt::kFp32;
  uint32_t head_dim  = 0;
  uint32_t ctx       = 0;
  float    scale     = 0.0f;
  float    v_scale   = 0.0f;
  float    out_scale = 0.0f;
  uint32_t q_stride  = 0;
  uint64_t q_addr    = 0;
  uint64_t k_addr    = 0;
  uint64_t v_addr    = 0;
  uint64_t y_addr    = 0;
  uint64_t len_addr  = 0;
  uint32_t y_stride  = 0;
  uint32_t v_panel   = 0;
};

// words 3 to 15 of the command slot
AttentionBody attention_decode(const uint64_t* words);

bool attention_legal(const AttentionBody& body, const uint64_t* words, uint16_t pu_mask, uint32_t dataflow,
                     uint32_t policy, uint32_t num_pu);

bool     attention_is_mqa(const AttentionBody& body);
uint32_t attention_block(const AttentionBody& body);

// ============================================================================
// Result
// ============================================================================

// Q as heads rows of 128 codes, K and V token-major, 128 codes per token.
// Returns heads x 128 FP32 results before the output conversion, and sets
// empty[h] for a head without a valid token.
std::vector<float> attention_values(const std::vector<uint8_t>& q, const std::vector<uint8_t>& k,
                                    const std::vector<uint8_t>& v, const std::vector<uint32_t>& lengths,
                                    uint32_t heads, uint32_t ctx, uint32_t block, float scale,
                                    float v_scale, std::vector<bool>& empty);

// HBM bytes of K[t, i] and V[t, j]
uint64_t attention_k_address(const AttentionBody& body, uint32_t token, uint32_t i);
uint64_t attention_v_address(const AttentionBody& body, uint32_t token, uint32_t j);

// the whole command on the memory of one PU
void attention_execute(const AttentionBody& body, SparseMemory& memory);

// ============================================================================
// Cycle bound
// ============================================================================

struct AttentionBound {
  uint64_t load   = 0;
  uint64_t array  = 0;
  uint64_t stream = 0;
  uint64_t wait   = 0;
  uint64_t tail   = 0;
  uint64_t total  = 0;
};

// K and V bytes that the stream reads
uint64_t attention_kv_bytes(const AttentionBody& body);

AttentionBound attention_bound(const AttentionBody& body, uint32_t dim, uint32_t read_latency,
                               uint32_t write_latency);

}  // namespace gn
