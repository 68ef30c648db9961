// ============================================================================
// gn_moe.h : MOE gating, expert dispatch, combine and bound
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
// Body
// ============================================================================

struct MoeArgs {
  uint32_t tokens     = 1;
  uint32_t experts    = 1;
  uint32_t topk_k     = 1;
  bool     topk_all   = false;
  bool     replica    = false;
  uint8_t  dtype      = kInt8;
  uint8_t  out_fmt    = kOutFp32;
  unsigned gate_pu    = 0;
  unsigned dst_pu     = 0;
  uint32_t hidden     = 1;
  uint32_t ffn        = 1;
  uint32_t gate_scale = 0x3F800000u;
  uint32_t x_scale    = 0x3F800000u;
  uint32_t h_scale    = 0x3F800000u;
  uint32_t d_scale    = 0x3F800000u;
  uint32_t out_scale  = 0;
  uint64_t g_addr     = 0;
  uint64_t x_addr     = 0;
  uint64_t w_addr     = 0;
  uint64_t s_addr     = 0;
  uint64_t y_addr     = 0;
  uint64_t t_addr     = 0;
  uint32_t g_stride   = 0;
  uint32_t x_stride   = 0;
  uint32_t y_stride   = 0;
  uint32_t e_stride   = 0;
};

CmdSlot encode_moe(const Header& header, const MoeArgs& args);
MoeArgs decode_moe(const CmdSlot& slot);

// ============================================================================
// Expert block layout
// ============================================================================

struct ExpertLayout {
  uint8_t  up_dataflow   = kDfOs;
  uint8_t  down_dataflow = kDfOs;
  uint64_t wu            = 0;
  uint64_t wd            = 0;
  uint64_t wsg           = 0;
  uint64_t wsu           = 0;
  uint64_t wsd           = 0;
  uint64_t size          = 0;
};

ExpertLayout expert_layout(unsigned dim, uint32_t hidden, uint32_t ffn);

// w holds W[k, n] at k * n_total + n, scales are FP32 bit patterns
struct ExpertWeights {
  std::vector<uint8_t>  gate;
  std::vector<uint8_t>  up;
  std::vector<uint8_t>  down;
  std::vector<uint32_t> gate_scale;
  std::vector<uint32_t> up_scale;
  std::vector<uint32_t> down_scale;
};

void store_expert(SparseMemory& memory, uint64_t base, unsigned dim, uint32_t hidden, uint32_t ffn,
                  const ExpertWeights& weights);

// ============================================================================
// Plan
// ============================================================================

struct ExpertItem {
  unsigned              expert     = 0;
  unsigned              pu         = 0;
  bool                  on_replica = false;
  std::vector<uint32_t> tokens;
  std::vector<uint32_t> ranks;
  std::vector<float>    weights;
};

struct MoePlan {
  bool                    illegal     = false;
  bool                    unsupported = false;
  std::string             reason;
  std::vector<uint32_t>   index;
  std::vector<float>      weight;
  std::vector<ExpertItem> items;
  std::vector<unsigned>   members;
};

// legality and the limits of section 9.6, before the gating
MoePlan moe_check(const Config& cfg, const CmdSlot& slot);

// home slots, doubled with replicas on two or more PUs
uint64_t expert_slots(const MoeArgs& args, unsigned members);
uint64_t expert_base(const MoeArgs& args, const MoePlan& plan, unsigned expert, bool replica);

unsigned expert_home(const MoePlan& plan, unsigned expert);
unsigned expert_replica(const MoePlan& plan, unsigned expert);

// gating on GATE_PU, dispatch with the throttle flags, expert items, combine
void moe_execute(const Config& cfg, const CmdSlot& slot, const std::vector<bool>& throttled,
                 std::vector<SparseMemory>& memories, MoePlan& plan);

// error of one expert item: status, code and PU mask of the record
struct MoeErrorOutcome {
  uint8_t  status      = kStatusOk;
  uint8_t  err_code    = kErrNone;
  uint16_t err_pu_mask = 0;
};

MoeErrorOutcome moe_expert_error(const MoeArgs& args, const MoePlan& plan, unsigned failing_expert,
                                 uint8_t code);

// ============================================================================
// Cycle bound
// ============================================================================

struct MoeBoundTerms {
  uint64_t gate     = 0;
  uint64_t dispatch = 0;
  uint64_t experts  = 0;
  uint64_t combine = 0;
  uint64_t total   = 0;
};

MoeBoundTerms moe_bound(const Config& cfg, const MoeArgs& args, const MoePlan& plan, const Latency& latency);

}  // namespace gn
