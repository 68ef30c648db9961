// ============================================================================
// vec_model.h : reference epilogue arithmetic for the vector core
// ============================================================================

#pragma once

#include <cfloat>
#include <cmath>
#include <cstdint>
#include <cstring>
#include <algorithm>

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

// gn_vec_side_t: side of the exact value of a wide result, by magnitude
enum Side : uint32_t { kSideExact = 0, kSideAbove = 1, kSideBelow = 2 };

struct Config {
  Dtype dtype;
  Ofmt ofmt;
  bool residual;
  uint32_t xscale;
  uint32_t oscale;
  // the low 32 bits of the lane input are an FP32 value that skips the converter
  bool direct = false;
  // the lane inputs are operands of wide results and carry a side
  bool wide = false;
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

// ============================================================================
// Wide results
// ============================================================================

struct Rounded {
  double value;
  Side side;
};

// Rounds the exact value hi + lo to a grid of `bits` significant bits with
// subnormals from 2^-126 and overflow from 2^128, a tie going to `tie`. hi
// is nonzero and finite and the double nearest the exact value, so where hi
// is not the midpoint it lies on the same side of it as the exact value.
inline Rounded round_grid(double hi, double lo, int bits, Side tie) {
  const bool negative = hi < 0;
  const double magnitude = std::fabs(hi);
  const double error = negative ? -lo : lo;
  auto quantum = [bits](double x) {
    int exponent;
    std::frexp(x, &exponent);
    return std::ldexp(1.0, std::max(exponent - 1, -126) - (bits - 1));
  };
  double step = quantum(magnitude);
  double low = std::floor(magnitude / step) * step;
  if (low == magnitude && error == 0) return {hi, kSideExact};
  if (low == magnitude && error < 0) {
    step = quantum(std::nextafter(magnitude, 0.0));
    low = magnitude - step;
  }
  const double middle = low + step / 2;
  const int order = magnitude != middle ? (magnitude > middle ? 1 : -1) : (error > 0 ? 1 : -1);
  const bool tied = magnitude == middle && error == 0;
  const bool odd = std::fmod(low / step, 2.0) == 1.0;
  const bool up = tied ? (tie == kSideAbove || (tie == kSideExact && odd)) : order > 0;
  double value = up ? low + step : low;
  if (value >= std::ldexp(1.0, 128)) value = INFINITY;
  return {negative ? -value : value, up ? kSideBelow : kSideAbove};
}

// Side of the exact f1 x wscale + addend against its FP32 rounding. The
// product is exact in double and the sum is split into its rounded double
// and the exact error.
inline Side fma_side(int64_t acc, uint32_t wscale, uint32_t resid, const Config& cfg) {
  const float f1 = scaled(acc, cfg);
  const float addend = cfg.residual ? as_float(resid) : -0.0f;
  const float weight = as_float(wscale);
  if (!std::isfinite(f1) || !std::isfinite(weight) || !std::isfinite(addend)) return kSideExact;
  const double product = static_cast<double>(f1) * static_cast<double>(weight);
  const double sum = product + static_cast<double>(addend);
  const double back = sum - product;
  const double error = (product - (sum - back)) + (static_cast<double>(addend) - back);
  if (sum == 0.0) return kSideExact;
  return round_grid(sum, error, 24, kSideExact).side;
}

// y as the lane forms it, then q rounded with a tie to the side of the
// exact value, which comes from the FMA where it rounded and else from the
// lane input. BF16 takes its tie from the side of q.
inline uint32_t wide_epilogue(int64_t acc, uint32_t wscale, uint32_t resid, const Config& cfg,
                              int dexp, Side side) {
  const float y = pre_output(acc, wscale, resid, cfg);
  const Side rounded = fma_side(acc, wscale, resid, cfg);
  const Side tie = rounded != kSideExact ? rounded : side;
  const float scale = output_scale(cfg);
  float q;
  Side q_side;
  if (std::isfinite(y) && std::isfinite(scale) && y != 0.0f && scale != 0.0f) {
    const double exact = std::ldexp(static_cast<double>(y) * static_cast<double>(scale), dexp);
    const Rounded result = round_grid(exact, 0.0, 24, tie);
    q = static_cast<float>(result.value);
    q_side = result.side == kSideExact ? tie : result.side;

    // a finite wide result saturates instead of overflowing
    if (std::isinf(q)) {
      q = std::copysign(FLT_MAX, q);
      q_side = kSideAbove;
    }
  } else {
    q = offset_product(y, scale, dexp);
    q_side = std::isnan(q) ? kSideExact : tie;
  }
  switch (cfg.ofmt) {
    case kOfmtFp32: return as_bits(q);
    case kOfmtBf16: {
      if (std::isnan(q)) return 0x7FC0u;
      if (std::isinf(q) || q == 0.0f) return as_bits(q) >> 16;
      const Rounded result = round_grid(q, 0.0, 8, q_side);
      if (std::isinf(result.value)) return (as_bits(q) >> 16 & 0x8000u) | 0x7F7Fu;
      return as_bits(static_cast<float>(result.value)) >> 16;
    }
    case kOfmtFp8: return to_e4m3(q);
    default:       return to_int8(q);
  }
}

inline uint32_t lane_output(int64_t acc, uint32_t wscale, uint32_t resid, const Config& cfg,
                            int dexp, Side side) {
  if (cfg.wide) return wide_epilogue(acc, wscale, resid, cfg, dexp, side);
  return epilogue(acc, wscale, resid, cfg, dexp);
}

}  // namespace vec_model
