// ============================================================================
// gn_layer.h : small decoder layer as a command sequence
// ============================================================================

#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "gn_command.h"
#include "gn_memory.h"

namespace gn {

// One tensor of the layer in the memory of its PU
struct LayerTensor {
  std::string name;
  uint64_t    addr   = 0;
  uint32_t    rows   = 0;
  uint32_t    cols   = 0;
  uint32_t    stride = 0;
  uint8_t     fmt    = 0;  // VECTOR element format code, 4 for GEMM weights
};

struct LayerStep {
  std::string name;
  CmdSlot     slot;
};

struct Layer {
  unsigned                                               pu = 0;
  std::vector<std::pair<uint64_t, std::vector<uint8_t>>> blocks;
  std::vector<LayerTensor>                               tensors;
  std::vector<LayerStep>                                 steps;
};

// Tokens, model width, query width, key and value width, feed-forward width
struct LayerShape {
  uint32_t tokens   = 4;
  uint32_t width    = 128;
  uint32_t query    = 128;
  uint32_t kv       = 64;
  uint32_t ffn      = 256;
  uint32_t head_dim = 32;
};

// Places the operands of one layer on one PU from base upward and returns
// its commands in ring order. Attention is left out, and the rotated
// queries requantized to FP8 stand in for its output.
Layer build_layer(unsigned array_dim, unsigned pu, uint64_t seed, uint64_t base, const LayerShape& shape);

}  // namespace gn
