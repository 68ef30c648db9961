// ============================================================================
// gn_layer_dump.cpp : decoder layer through the model, for NumPy
// ============================================================================

#include <cstdio>
#include <string>

#include "gn_fp.h"
#include "gn_gemm.h"
#include "gn_layer.h"
#include "gn_model.h"

using namespace gn;

namespace {

constexpr uint64_t kLayerBase = 0x100000;
constexpr uint64_t kTwinBase  = 0x40000000;

void print_tensor(const SparseMemory& memory, const LayerTensor& tensor, unsigned dim, const std::string& name) {
  std::printf("tensor %s %u %u %u", name.c_str(), tensor.fmt, tensor.rows, tensor.cols);
  if (tensor.fmt == 4) {
    const uint8_t df = resolve_dataflow(dim, kDfAuto, tensor.rows, tensor.cols);
    for (uint32_t k = 0; k < tensor.rows; ++k) {
      for (uint32_t n = 0; n < tensor.cols; ++n) {
        std::printf(" %02x", memory.read(tensor.addr + weight_offset(dim, df, tensor.rows, tensor.cols, k, n)));
      }
    }
  } else {
    const uint32_t size = vec_in_size(static_cast<VecFmt>(tensor.fmt));
    for (uint32_t r = 0; r < tensor.rows; ++r) {
      for (uint32_t c = 0; c < tensor.cols; ++c) {
        uint32_t code = 0;
        for (uint32_t b = 0; b < size; ++b) {
          code |= uint32_t{memory.read(tensor.addr + uint64_t{r} * tensor.stride + uint64_t{c} * size + b)} << (8 * b);
        }
        std::printf(" %x", code);
      }
    }
  }
  std::printf("\n");
}

}  // namespace

// Runs the layer of the top-level test on the model and prints every
// command, every tensor and, for each VECTOR with FP8 output, the FP32
// values that its codes encode.
int main() {
  const Config cfg = config_dual();
  Model        model(cfg);
  model.vector_built = true;
  model.cmd_size     = 64;
  model.cpl_size     = 128;

  const LayerShape shape;
  const Layer      layer  = build_layer(cfg.array_dim, 0, 0x1A7E, kLayerBase, shape);
  SparseMemory&    memory = model.hbm[0];
  for (const auto& block : layer.blocks) {
    memory.write_block(block.first, block.second);
  }

  std::printf("shape %u %u %u %u %u %u\n", shape.tokens, shape.width, shape.query, shape.kv, shape.ffn,
              shape.head_dim);
  for (const LayerStep& step : layer.steps) {
    const Outcome outcome = model.execute(step.slot);
    if (outcome.record.status != kStatusOk) {
      std::printf("error step %s retired %s\n", step.name.c_str(), outcome.record.describe().c_str());
      return 1;
    }
    std::printf("step %s", step.name.c_str());
    for (uint64_t word : step.slot.words) {
      std::printf(" %llx", static_cast<unsigned long long>(word));
    }
    std::printf("\n");
  }

  for (const LayerTensor& tensor : layer.tensors) {
    print_tensor(memory, tensor, cfg.array_dim, tensor.name);
  }

  // FP32 values of the FP8 outputs, written far from the layer
  uint64_t twin = kTwinBase;
  for (const LayerStep& step : layer.steps) {
    if (decode_header(step.slot).opcode != kOpVector) {
      continue;
    }
    VectorBody body = vector_decode(step.slot.words.data());
    if (body.out_fmt != VecFmt::kFp8 || body.op == VecOp::kRequant) {
      continue;
    }
    body.y_addr   = twin;
    body.y_stride = static_cast<uint32_t>(round_up(4ull * body.cols, 64));
    vector_execute(body, memory, true);
    LayerTensor tensor{step.name + "_fp32", twin, body.rows, body.cols, body.y_stride, 0};
    print_tensor(memory, tensor, cfg.array_dim, tensor.name);
    twin += round_up(uint64_t{body.rows} * body.y_stride, 4096);
  }
  return 0;
}
