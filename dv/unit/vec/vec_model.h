// ============================================================================
// vec_model.h : reference epilogue arithmetic for the vector core
// ============================================================================

#pragma once

#include <cmath>
#include <cstdint>
#include <cstring>

namespace vec_model {

// ============================================================================
// Formats
// ============================================================================

enum Dtype : uint32_t { kDtInt8 = 0, kDtFp8 = 1 };
enum Ofmt : uint32_t { kOfmtFp32 = 0, kOfmtBf16 = 1, kOfmtFp8 = 2, kOfmtInt8 = 3 };

constexpr uint32_t kCanonNan = 0x7FC00000u;
constexpr int kFp8LsbExp = -18;

inline float as_float(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, sizeof value);
  return value;
}

inline uint32_t as_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  return bits;
}

inline float canon(float value) { return std::isnan(value) ? as_float(kCanonNan) : value; }

inline unsigned out_size(Ofmt ofmt) {
  switch (ofmt) {
    case kOfmtFp32: return 4;
    case kOfmtBf16: return 2;
    default:        return 1;
  }
}

// ============================================================================
// Output conversions
// ============================================================================

// Scales |x| to a whole number of BF16 steps and rounds that in double.
inline uint32_t to_bf16(float x) {
  if (std::isnan(x)) return 0x7FC0u;
  const uint32_t sign = as_bits(x) >> 31;
  const double magnitude = std::fabs(static_cast<double>(x));
  if (std::isinf(x) || magnitude == 0.0) return as_bits(x) >> 16;
  int exponent;
  std::frexp(magnitude, &exponent);
  const int step_exp = (exponent - 1 < -126) ? -126 - 7 : exponent - 1 - 7;
  const double steps = std::nearbyint(std::ldexp(magnitude, -step_exp));
  const float rounded = static_cast<float>(std::ldexp(steps, step_exp));
  return (sign << 15) | (as_bits(rounded) >> 16);
}

inline double e4m3_value(unsigned code) {
  const unsigned exponent = code >> 3;
  const unsigned mantissa = code & 7u;
  if (exponent == 0) return std::ldexp(mantissa / 8.0, -6);
  return std::ldexp(1.0 + mantissa / 8.0, static_cast<int>(exponent) - 7);
}

// Nearest of the 127 finite magnitudes, ties to the even code.
inline uint32_t to_e4m3(float x) {
  if (std::isnan(x)) return 0x7Fu;
  const uint32_t sign = (as_bits(x) >> 31) << 7;
  const double magnitude = std::fabs(static_cast<double>(x));
  if (std::isinf(x) || magnitude >= 448.0) return sign | 0x7Eu;
  unsigned best = 0;
  double best_distance = magnitude;
  for (unsigned code = 1; code <= 0x7Eu; ++code) {
    const double distance = std::fabs(e4m3_value(code) - magnitude);
    if (distance < best_distance || (distance == best_distance && (code & 1u) == 0)) {
      best = code;
      best_distance = distance;
    }
  }
  return sign | best;
}

inline uint32_t to_int8(float x) {
  if (std::isnan(x)) return 0;
  double rounded = std::nearbyint(static_cast<double>(x));
  if (rounded > 127.0) rounded = 127.0;
  if (rounded < -128.0) rounded = -128.0;
  return static_cast<uint32_t>(static_cast<int32_t>(rounded)) & 0xFFu;
}

// ============================================================================
// Epilogue
// ============================================================================

struct Config {
  Dtype dtype;
  Ofmt ofmt;
  bool residual;
  uint32_t xscale;
  uint32_t oscale;
  // the low 32 bits of the lane input are an FP32 value that skips the converter
  bool direct = false;
};

inline float fixed_to_float(int64_t acc, Dtype dtype) {
  const float value = static_cast<float>(acc);
  return std::ldexp(value, dtype == kDtFp8 ? kFp8LsbExp : 0);
}

inline float scaled(int64_t acc, const Config& cfg) {
  const float value = cfg.direct ? as_float(static_cast<uint32_t>(acc)) : fixed_to_float(acc, cfg.dtype);
  return canon(value * as_float(cfg.xscale));
}

inline float pre_output(int64_t acc, uint32_t wscale, uint32_t resid, const Config& cfg) {
  const float f1 = scaled(acc, cfg);
  if (cfg.residual) return canon(std::fmaf(f1, as_float(wscale), as_float(resid)));
  return canon(f1 * as_float(wscale));
}

inline float output_scale(const Config& cfg) {
  return (cfg.ofmt == kOfmtFp8 || cfg.ofmt == kOfmtInt8) ? as_float(cfg.oscale) : 1.0f;
}

// The product of two floats is exact in double, and so is the power of two,
// because every result lies from 2^-810 to 2^767. The conversion to float is
// then the one rounding, subnormal results and overflow included.
inline float offset_product(float y, float scale, int dexp) {
  const double product = static_cast<double>(y) * static_cast<double>(scale);
  return canon(static_cast<float>(std::ldexp(product, dexp)));
}

inline uint32_t epilogue(int64_t acc, uint32_t wscale, uint32_t resid, const Config& cfg,
                         int dexp = 0) {
  const float q = offset_product(pre_output(acc, wscale, resid, cfg), output_scale(cfg), dexp);
  switch (cfg.ofmt) {
    case kOfmtFp32: return as_bits(q);
    case kOfmtBf16: return to_bf16(q);
    case kOfmtFp8:  return to_e4m3(q);
    default:        return to_int8(q);
  }
}

}  // namespace vec_model
