// ============================================================================
// gn_layer.cpp : small decoder layer as a command sequence
// ============================================================================

#include "gn_layer.h"

#include <cmath>
#include <random>

#include "gn_fp.h"
#include "gn_gemm.h"
#include "gn_model.h"

namespace gn {

namespace {

constexpr uint8_t kWeightFmt = 4;
constexpr float   kNormScale = 16.0f;
constexpr float   kQuantScale = 16.0f;
constexpr float   kGateScale  = 8.0f;

class Builder {
 public:
  Builder(unsigned dim, unsigned pu, uint64_t seed, uint64_t base) : random_(seed), dim_(dim), cursor_(base) {
    layer_.pu = pu;
  }

  Layer take() { return std::move(layer_); }

  uint64_t allocate(uint64_t bytes, uint64_t align = 64) {
    const uint64_t address = round_up(cursor_, align);
    cursor_                = round_up(address + bytes, 64) + 64;
    return address;
  }

  // rows of FP32 or BF16 values drawn from a normal distribution
  LayerTensor values(const std::string& name, uint32_t rows, uint32_t cols, float spread, float centre = 0.0f) {
    LayerTensor tensor{name, 0, rows, cols, static_cast<uint32_t>(round_up(4ull * cols, 64) + 64), 0};
    tensor.addr = allocate(uint64_t{rows} * tensor.stride);
    std::normal_distribution<float> draw(centre, spread);
    for (uint32_t r = 0; r < rows; ++r) {
      std::vector<uint8_t> bytes(4ull * cols);
      for (uint32_t c = 0; c < cols; ++c) {
        const uint32_t bits = float_bits(draw(random_));
        for (unsigned k = 0; k < 4; ++k) {
          bytes[4ull * c + k] = static_cast<uint8_t>(bits >> (8 * k));
        }
      }
      layer_.blocks.emplace_back(tensor.addr + uint64_t{r} * tensor.stride, bytes);
    }
    layer_.tensors.push_back(tensor);
    return tensor;
  }

  LayerTensor output(const std::string& name, uint32_t rows, uint32_t cols, uint8_t fmt) {
    const uint32_t size = vec_out_size(static_cast<VecFmt>(fmt));
    LayerTensor    tensor{name, 0, rows, cols, static_cast<uint32_t>(round_up(uint64_t{cols} * size, 64) + 64), fmt};
    tensor.addr = allocate(uint64_t{rows} * tensor.stride);
    layer_.tensors.push_back(tensor);
    return tensor;
  }

  // FP8 weights near N(0, 1/4) in the layout of the automatic dataflow, with
  // FP32 scales per output channel
  GemmArgs gemm(const std::string& name, const LayerTensor& x, float x_scale, uint32_t n, uint8_t out_fmt,
                LayerTensor& y) {
    const uint32_t k  = x.cols;
    const uint8_t  df = resolve_dataflow(dim_, kDfAuto, k, n);
    std::normal_distribution<float>       weight(0.0f, 0.25f);
    std::uniform_real_distribution<float> scale(0.5f, 1.5f);
    std::vector<uint8_t>                  codes(uint64_t{k} * n);
    for (auto& code : codes) {
      code = fp8_encode(weight(random_));
    }
    std::vector<float> scales(n);
    for (auto& value : scales) {
      value = scale(random_);
    }

    GemmArgs args;
    args.m        = x.rows;
    args.k        = k;
    args.n        = n;
    args.dtype    = kFp8;
    args.out_fmt  = out_fmt;
    args.x_scale  = float_bits(x_scale);
    args.x_addr   = x.addr;
    args.x_stride = x.stride;
    args.w_addr   = allocate(weight_bytes(dim_, df, k, n), 256);
    SparseMemory scratch(7);
    store_weights(scratch, args.w_addr, dim_, df, k, n, codes);
    layer_.blocks.emplace_back(args.w_addr, scratch.read_block(args.w_addr, weight_bytes(dim_, df, k, n)));
    args.ws_addr = allocate(4ull * n);
    std::vector<uint8_t> scale_bytes(4ull * n);
    for (uint32_t i = 0; i < n; ++i) {
      const uint32_t bits = float_bits(scales[i]);
      for (unsigned b = 0; b < 4; ++b) {
        scale_bytes[4ull * i + b] = static_cast<uint8_t>(bits >> (8 * b));
      }
    }
    layer_.blocks.emplace_back(args.ws_addr, scale_bytes);
    layer_.tensors.push_back(LayerTensor{name + "_w", args.w_addr, k, n, n, kWeightFmt});
    layer_.tensors.push_back(LayerTensor{name + "_ws", args.ws_addr, 1, n, 4 * n, 0});

    y             = output(name, x.rows, n, out_fmt == kOutFp32 ? 0 : (out_fmt == kOutBf16 ? 1 : 2));
    args.y_addr   = y.addr;
    args.y_stride = y.stride;
    return args;
  }

  void step(const std::string& name, const CmdSlot& slot) { layer_.steps.push_back(LayerStep{name, slot}); }

  CmdSlot gemm_slot(const GemmArgs& args, uint64_t tag) {
    Header header;
    header.opcode  = kOpGemm;
    header.pu_mask = static_cast<uint16_t>(1u << layer_.pu);
    header.tag     = tag;
    return encode_gemm(header, args);
  }

  CmdSlot vector_slot(const VectorBody& body, uint64_t tag) {
    Header header;
    header.opcode  = kOpVector;
    header.pu_mask = static_cast<uint16_t>(1u << layer_.pu);
    header.tag     = tag;
    return encode_vector(header, body);
  }

  std::mt19937_64 random_;

 private:
  unsigned dim_;
  uint64_t cursor_;
  Layer    layer_;
};

VectorBody rows_body(VecOp op, const LayerTensor& x, const LayerTensor& y) {
  VectorBody body;
  body.op       = op;
  body.in_fmt   = static_cast<VecFmt>(x.fmt);
  body.out_fmt  = static_cast<VecFmt>(y.fmt);
  body.rows     = x.rows;
  body.cols     = x.cols;
  body.x_addr   = x.addr;
  body.x_stride = x.stride;
  body.y_addr   = y.addr;
  body.y_stride = y.stride;
  return body;
}

}  // namespace

Layer build_layer(unsigned array_dim, unsigned pu, uint64_t seed, uint64_t base, const LayerShape& shape) {
  Builder  build(array_dim, pu, seed, base);
  uint64_t tag = (seed & 0xFFFF) << 16;
  const uint32_t m = shape.tokens;

  // residual stream, norm gains, rotary table and positions
  const LayerTensor x0 = build.values("x0", m, shape.width, 1.0f);
  const LayerTensor g1 = build.values("g1", 1, shape.width, 0.2f, 1.0f);
  const LayerTensor g2 = build.values("g2", 1, shape.width, 0.2f, 1.0f);
  const uint32_t    positions = 64;
  LayerTensor       table{"table", 0, positions, shape.head_dim, 4 * shape.head_dim, 0};
  table.addr = build.allocate(4ull * positions * shape.head_dim);
  std::vector<uint8_t> table_bytes;
  {
    const uint32_t half = shape.head_dim / 2;
    for (uint32_t p = 0; p < positions; ++p) {
      for (uint32_t j = 0; j < shape.head_dim; ++j) {
        const double   angle = p * std::pow(10000.0, -2.0 * (j % half) / shape.head_dim);
        const uint32_t bits  = float_bits(static_cast<float>(j < half ? std::cos(angle) : std::sin(angle)));
        for (unsigned k = 0; k < 4; ++k) {
          table_bytes.push_back(static_cast<uint8_t>(bits >> (8 * k)));
        }
      }
    }
  }
  LayerTensor position{"positions", build.allocate(4ull * m), 1, m, 4 * m, 0};
  std::vector<uint8_t> position_bytes;
  std::uniform_int_distribution<uint32_t> any_position(0, positions - 1);
  for (uint32_t t = 0; t < m; ++t) {
    const uint32_t value = any_position(build.random_);
    for (unsigned k = 0; k < 4; ++k) {
      position_bytes.push_back(static_cast<uint8_t>(value >> (8 * k)));
    }
  }

  // attention half: norm, projections, rotary, requantized stand-in, output
  // projection and residual
  LayerTensor a1 = build.output("a1", m, shape.width, 2);
  VectorBody  norm1 = rows_body(VecOp::kRmsNorm, x0, a1);
  norm1.eps        = 1e-5f;
  norm1.out_scale  = kNormScale;
  norm1.p_addr     = g1.addr;
  build.step("rmsnorm1", build.vector_slot(norm1, ++tag));

  LayerTensor q, k, v;
  build.step("q_proj", build.gemm_slot(build.gemm("q_proj", a1, 1.0f / kNormScale, shape.query, kOutFp32, q), ++tag));
  build.step("k_proj", build.gemm_slot(build.gemm("k_proj", a1, 1.0f / kNormScale, shape.kv, kOutFp32, k), ++tag));
  build.step("v_proj", build.gemm_slot(build.gemm("v_proj", a1, 1.0f / kNormScale, shape.kv, kOutBf16, v), ++tag));

  LayerTensor q_rot = build.output("q_rot", m, shape.query, 0);
  LayerTensor k_rot = build.output("k_rot", m, shape.kv, 1);
  for (const auto& pair : {std::make_pair(&q, &q_rot), std::make_pair(&k, &k_rot)}) {
    VectorBody rotary = rows_body(VecOp::kRotary, *pair.first, *pair.second);
    rotary.head_dim   = shape.head_dim;
    rotary.p_addr     = table.addr;
    rotary.aux_addr   = position.addr;
    build.step(pair.first == &q ? "rotary_q" : "rotary_k", build.vector_slot(rotary, ++tag));
  }

  LayerTensor a2    = build.output("a2", m, shape.query, 2);
  VectorBody  quant = rows_body(VecOp::kRequant, q_rot, a2);
  quant.scale       = kQuantScale;
  build.step("requant", build.vector_slot(quant, ++tag));

  LayerTensor o;
  build.step("o_proj", build.gemm_slot(build.gemm("o_proj", a2, 1.0f / kQuantScale, shape.width, kOutFp32, o), ++tag));
  LayerTensor h   = build.output("h", m, shape.width, 0);
  VectorBody  add = rows_body(VecOp::kAdd, x0, h);
  add.x2_addr     = o.addr;
  add.x2_stride   = o.stride;
  build.step("residual1", build.vector_slot(add, ++tag));

  // feed-forward half: norm, gate and up projections, SiLU gate, down
  // projection and residual
  LayerTensor a3    = build.output("a3", m, shape.width, 2);
  VectorBody  norm2 = rows_body(VecOp::kRmsNorm, h, a3);
  norm2.eps        = 1e-5f;
  norm2.out_scale  = kNormScale;
  norm2.p_addr     = g2.addr;
  build.step("rmsnorm2", build.vector_slot(norm2, ++tag));

  LayerTensor gate, up;
  build.step("gate_proj",
             build.gemm_slot(build.gemm("gate_proj", a3, 1.0f / kNormScale, shape.ffn, kOutFp32, gate), ++tag));
  build.step("up_proj", build.gemm_slot(build.gemm("up_proj", a3, 1.0f / kNormScale, shape.ffn, kOutBf16, up), ++tag));
  LayerTensor gated = build.output("gated", m, shape.ffn, 2);
  VectorBody  mul   = rows_body(VecOp::kMul, gate, gated);
  mul.in2_fmt       = VecFmt::kBf16;
  mul.x2_addr       = up.addr;
  mul.x2_stride     = up.stride;
  mul.act           = VecAct::kSilu;
  mul.out_scale     = kGateScale;
  build.step("mul_silu", build.vector_slot(mul, ++tag));

  LayerTensor down;
  build.step("down_proj",
             build.gemm_slot(build.gemm("down_proj", gated, 1.0f / kGateScale, shape.width, kOutFp32, down), ++tag));
  LayerTensor out  = build.output("out", m, shape.width, 0);
  VectorBody  add2 = rows_body(VecOp::kAdd, h, out);
  add2.x2_addr     = down.addr;
  add2.x2_stride   = down.stride;
  build.step("residual2", build.vector_slot(add2, ++tag));

  Layer layer = build.take();
  layer.blocks.emplace_back(table.addr, table_bytes);
  layer.blocks.emplace_back(position.addr, position_bytes);
  layer.tensors.push_back(table);
  layer.tensors.push_back(position);
  return layer;
}

}  // namespace gn
