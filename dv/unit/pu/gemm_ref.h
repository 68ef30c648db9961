// ============================================================================
// gemm_ref.h : GEMM reference model for the PU testbench
// ============================================================================

#pragma once

#include <cmath>
#include <cstdint>
#include <cstring>
#include <vector>

namespace gemm_ref {

enum Dtype { kInt8 = 0, kFp8 = 1 };
enum Ofmt { kOutFp32 = 0, kOutBf16 = 1, kOutFp8 = 2, kOutInt8 = 3 };

inline uint32_t float_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, 4);
  return bits;
}

inline float bits_float(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, 4);
  return value;
}

inline int out_size(int ofmt) {
  switch (ofmt) {
    case kOutFp32: return 4;
    case kOutBf16: return 2;
    default: return 1;
  }
}

// E4M3 operand in units of 2^-9; NaN and -0 count as zero
inline int64_t fp8_units(uint8_t code) {
  if ((code & 0x7F) == 0x7F) return 0;
  const int sign = code >> 7;
  const int exponent = (code >> 3) & 0xF;
  const int mantissa = code & 7;
  int64_t magnitude = exponent == 0 ? mantissa : (int64_t)(8 + mantissa) << (exponent - 1);
  return sign ? -magnitude : magnitude;
}

inline int64_t product(int dtype, uint8_t x, uint8_t w) {
  if (dtype == kInt8) return (int64_t)(int8_t)x * (int64_t)(int8_t)w;
  return fp8_units(x) * fp8_units(w);
}

inline uint8_t fp8_encode(float q) {
  if (std::isnan(q)) return 0x7F;
  const uint8_t sign = std::signbit(q) ? 0x80 : 0x00;
  double magnitude = std::fabs((double)q);
  if (std::isinf(magnitude)) return sign | 0x7E;
  if (magnitude == 0.0) return sign;
  double quantum;
  if (magnitude < std::ldexp(1.0, -6)) {
    quantum = std::ldexp(1.0, -9);
  } else {
    int exponent = (int)std::floor(std::log2(magnitude));
    while (std::ldexp(1.0, exponent) > magnitude) exponent--;
    while (std::ldexp(1.0, exponent + 1) <= magnitude) exponent++;
    quantum = std::ldexp(1.0, exponent - 3);
  }
  double rounded = std::nearbyint(magnitude / quantum) * quantum;
  if (rounded > 448.0) rounded = 448.0;
  if (rounded == 0.0) return sign;
  if (rounded < std::ldexp(1.0, -6)) {
    return sign | (uint8_t)std::lround(rounded / std::ldexp(1.0, -9));
  }
  int exponent = (int)std::floor(std::log2(rounded));
  while (std::ldexp(1.0, exponent) > rounded) exponent--;
  while (std::ldexp(1.0, exponent + 1) <= rounded) exponent++;
  int mantissa = (int)std::lround(rounded / std::ldexp(1.0, exponent) * 8.0) - 8;
  return sign | (uint8_t)((exponent + 7) << 3) | (uint8_t)mantissa;
}

inline uint8_t int8_encode(float q) {
  if (std::isnan(q)) return 0;
  float rounded = std::nearbyintf(q);
  if (rounded > 127.0f) rounded = 127.0f;
  if (rounded < -128.0f) rounded = -128.0f;
  return (uint8_t)(int8_t)rounded;
}

// step 4 of the epilogue, the output conversion
inline void convert(float y, int ofmt, float out_scale, uint8_t* dst) {
  switch (ofmt) {
    case kOutFp32: {
      uint32_t bits = std::isnan(y) ? 0x7FC00000u : float_bits(y);
      std::memcpy(dst, &bits, 4);
      break;
    }
    case kOutBf16: {
      uint32_t bits = float_bits(y);
      uint16_t half = std::isnan(y) ? 0x7FC0 : (uint16_t)((bits + 0x7FFF + ((bits >> 16) & 1)) >> 16);
      std::memcpy(dst, &half, 2);
      break;
    }
    case kOutFp8: *dst = fp8_encode(y * out_scale); break;
    default: *dst = int8_encode(y * out_scale); break;
  }
}

struct Gemm {
  int m = 1, k = 1, n = 1;
  int dtype = kInt8, ofmt = kOutFp32;
  bool residual = false, residual_bf16 = false;
  uint32_t x_scale = 0x3F800000, out_scale = 0x3F800000;
  uint32_t x_addr = 0, w_addr = 0, ws_addr = 0, r_addr = 0, y_addr = 0;
  uint32_t x_stride = 64, y_stride = 64, r_stride = 64;
  int dataflow = 0;
};

// weight element W[k, n] in the stored layout of the chosen dataflow
inline uint32_t weight_addr(const Gemm& g, bool input_stationary, int dim, int k, int n) {
  if (!input_stationary) {
    uint32_t kp = (g.k + 7) / 8 * 8;
    return g.w_addr + (uint32_t)(n / dim) * kp * dim + (uint32_t)k * dim + n % dim;
  }
  uint32_t np = (g.n + 7) / 8 * 8;
  return g.w_addr + (uint32_t)(k / dim) * np * dim + (uint32_t)n * dim + k % dim;
}

// Y as bytes in output format, row by row (M x N x size)
inline std::vector<uint8_t> compute(const Gemm& g, const std::vector<uint8_t>& mem,
                                    bool input_stationary, int dim) {
  const int size = out_size(g.ofmt);
  std::vector<uint8_t> out((size_t)g.m * g.n * size);
  const float x_scale = bits_float(g.x_scale);
  const float out_scale = bits_float(g.out_scale);
  for (int row = 0; row < g.m; row++) {
    for (int col = 0; col < g.n; col++) {
      int64_t acc = 0;
      for (int kk = 0; kk < g.k; kk++) {
        uint8_t x = mem[g.x_addr + (size_t)row * g.x_stride + kk];
        uint8_t w = mem[weight_addr(g, input_stationary, dim, kk, col)];
        acc += product(g.dtype, x, w);
      }
      float f0 = (float)acc;
      if (g.dtype == kFp8) f0 = std::ldexp(f0, -18);
      float f1 = f0 * x_scale;
      uint32_t scale_bits;
      std::memcpy(&scale_bits, &mem[g.ws_addr + 4 * (size_t)col], 4);
      float scale = bits_float(scale_bits);
      float y;
      if (g.residual) {
        float r;
        if (g.residual_bf16) {
          uint16_t half;
          std::memcpy(&half, &mem[g.r_addr + (size_t)row * g.r_stride + 2 * (size_t)col], 2);
          r = bits_float((uint32_t)half << 16);
        } else {
          uint32_t bits;
          std::memcpy(&bits, &mem[g.r_addr + (size_t)row * g.r_stride + 4 * (size_t)col], 4);
          r = bits_float(bits);
        }
        y = std::fmaf(f1, scale, r);
      } else {
        y = f1 * scale;
      }
      convert(y, g.ofmt, out_scale, &out[((size_t)row * g.n + col) * size]);
    }
  }
  return out;
}

}  // namespace gemm_ref
