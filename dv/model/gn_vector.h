// ============================================================================
// gn_vector.h : vector-core operators of the VECTOR command
// ============================================================================

#pragma once

#include <cstdint>
#include <vector>

#include "gn_memory.h"

namespace gn {

// ============================================================================
// Codes and body
// ============================================================================

enum class VecOp : uint8_t {
  kSoftmax      = 0x01,
  kSoftmaxBlock = 0x02,
  kRmsNorm      = 0x03,
  kLayerNorm    = 0x04,
  kSilu         = 0x05,
  kGelu         = 0x06,
  kRotary       = 0x07,
  kDequant      = 0x08,
  kRequant      = 0x09,
  kAdd          = 0x0A,
  kMul          = 0x0B,
  kTopk         = 0x0C
};

enum class VecFmt : uint8_t { kFp32 = 0, kBf16 = 1, kFp8 = 2, kInt8 = 3 };

enum class VecAct : uint8_t { kNone = 0, kSilu = 1, kGelu = 2 };

struct VectorBody {
  VecOp    op        = VecOp::kAdd;
  VecFmt   in_fmt    = VecFmt::kFp32;
  VecFmt   in2_fmt   = VecFmt::kFp32;
  VecFmt   out_fmt   = VecFmt::kFp32;
  VecAct   act       = VecAct::kNone;
  bool     len_en    = false;
  bool     chan_en   = false;
  uint32_t topk_k    = 0;
  bool     topk_all  = false;
  uint32_t rows      = 0;
  uint32_t cols      = 0;
  uint32_t head_dim  = 0;
  float    scale     = 0.0f;
  float    eps       = 0.0f;
  float    out_scale = 0.0f;
  uint64_t x_addr    = 0;
  uint64_t x2_addr   = 0;
  uint64_t y_addr    = 0;
  uint64_t p_addr    = 0;
  uint64_t b_addr    = 0;
  uint64_t len_addr  = 0;
  uint64_t aux_addr  = 0;
  uint32_t x_stride  = 0;
  uint32_t x2_stride = 0;
  uint32_t y_stride  = 0;
  uint32_t y_layout  = 0;
};

// Y_LAYOUT values, the KV cache entry placements of an MQA cache
constexpr uint32_t kVecLayoutRows   = 0;
constexpr uint32_t kVecLayoutColumn = 1;
constexpr uint32_t kVecLayoutPieces = 2;

// HBM byte of element i of the one row of a KV cache entry
uint64_t vector_entry_address(const VectorBody& body, uint32_t i);

// words 3 to 15 of the command slot
VectorBody vector_decode(const uint64_t* words);

// legality of the body and header, num_pu for the PU_MASK rule
bool vector_legal(const VectorBody& body, const uint64_t* words, uint16_t pu_mask,
                  uint32_t dataflow, uint32_t policy, uint32_t num_pu);

// cycle bound on one PU
uint64_t vector_bound(const VectorBody& body, uint32_t read_latency, uint32_t write_latency);

// ============================================================================
// Special functions and activations
// ============================================================================

float vec_exp(float x);
float vec_recip(float x);
float vec_rsqrt(float x);

// Wide values are doubles of 24 significant bits with no exponent bound. A
// result also carries the side of its exact value v, by magnitude.
enum class WideSide : int8_t { kExact = 0, kAbove = 1, kBelow = -1 };

struct WideValue {
  double   value = 0.0;
  WideSide side  = WideSide::kExact;
};

// a (x)w b, the exact product rounded to 24 significant bits
WideValue vec_product_wide(double a, double b);
double    vec_mul_wide(double a, double b);

// ADD, the exact a + b rounded to 24 significant bits
WideValue vec_add_wide(float a, float b);

// EXPW, SIGMOIDW, fS and fG
double vec_exp_wide(float x);
double vec_sigmoid_wide(float z);
double vec_silu_wide(float x);
double vec_gelu_wide(float x);

// SILU and GELU results with their side
WideValue vec_silu_result(float x);
WideValue vec_gelu_result(float x);

// SIGMOIDW rounded to FP32, and the FP32 outputs of SILU and GELU
float vec_sigmoid(float z);
float vec_silu(float x);
float vec_gelu(float x);

// MUL of one element, f(x) (x)w x2 with f chosen by ACT
WideValue vec_mul_element(float x, float x2, VecAct act);

// ============================================================================
// Row operators on widened FP32 values, n valid of cols, wide results
// ============================================================================

struct SoftmaxState {
  float m     = 0.0f;
  float l     = 0.0f;
  float alpha = 0.0f;
  float r     = 0.0f;
};

void vec_softmax(const float* x, uint32_t n, uint32_t cols, float scale, WideValue* y);
void vec_softmax_block(const float* x, uint32_t n, uint32_t cols, float scale, SoftmaxState& state,
                       WideValue* y);
void vec_rmsnorm(const float* x, uint32_t n, uint32_t cols, float eps, const float* gain, WideValue* y);
void vec_layernorm(const float* x, uint32_t n, uint32_t cols, float eps, const float* gain,
                   const float* bias, WideValue* y);

// dp(a, b, c, d), the exact a x b - c x d to 24 significant bits
WideValue vec_dot_result(float a, float b, float c, float d);
double    vec_dot_difference(float a, float b, float c, float d);

// cosines then sines of one position, head_dim values
void vec_rotary(const float* x, uint32_t cols, uint32_t head_dim, const float* table, WideValue* y);

// index 0xFFFFFFFF and weight +0 for ranks without an expert, weights over
// all experts with all_experts
void vec_topk(const float* x, uint32_t n, uint32_t cols, float scale, uint32_t k, bool all_experts,
              uint32_t* index, float* weight);

// ============================================================================
// Formats
// ============================================================================

uint32_t vec_in_size(VecFmt fmt);
uint32_t vec_out_size(VecFmt fmt);
float    vec_widen(uint32_t code, VecFmt fmt);

// step 4 of the GEMM epilogue
uint32_t vec_encode(float y, VecFmt fmt, float out_scale);

// Output of a wide result: v rounded once for FP32 and BF16, and for FP8 and
// INT8 the value q that the code encodes, y x OUT_SCALE rounded once to FP32
// with a tie to the side of v. A finite y saturates at the largest finite
// value of the format. For BF16 the value is that of the BF16 code.
float    vec_output_value(const WideValue& y, VecFmt fmt, float out_scale);
uint32_t vec_encode_wide(const WideValue& y, VecFmt fmt, float out_scale);

// REQUANT rounding and saturation without the OUT_SCALE product
uint32_t vec_encode_direct(float y, VecFmt fmt);

// ============================================================================
// Whole command on the memory of one PU
// ============================================================================

// With values set, every FP8 or INT8 element is written as the FP32 value
// that its code encodes, four bytes per element, for the accuracy checks.
void vector_execute(const VectorBody& body, SparseMemory& memory, bool values = false);

}  // namespace gn
