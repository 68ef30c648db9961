// ============================================================================
// gn_fp.cpp : FP32, BF16, FP8 E4M3 and INT8 conversions
// ============================================================================

#include "gn_fp.h"

#include <cfenv>
#include <cmath>
#include <cstring>

namespace gn {

// ============================================================================
// FP32 bit access
// ============================================================================

uint32_t float_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, sizeof(bits));
  return bits;
}

float bits_float(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, sizeof(value));
  return value;
}

float canonical(float value) {
  return std::isnan(value) ? bits_float(kFp32CanonicalNan) : value;
}

// ============================================================================
// FP32 operations
// ============================================================================

// The host FPU runs in round-to-nearest-even with subnormals enabled. The
// model must not be built with -ffast-math or flush-to-zero flags.
float fp32_mul(float a, float b) {
  volatile float product = a * b;
  return canonical(product);
}

float fp32_fma(float a, float b, float c) {
  return canonical(std::fmaf(a, b, c));
}

float fp32_from_fixed(int64_t value, int exponent) {
  // The int64 to float conversion rounds once. Scaling by a power of two is
  // then exact because every nonzero result stays in the normal range.
  float rounded = static_cast<float>(value);
  return std::ldexp(rounded, exponent);
}

// ============================================================================
// FP8 E4M3
// ============================================================================

bool fp8_is_nan(uint8_t code) {
  return (code & 0x7Fu) == 0x7Fu;
}

float fp8_decode(uint8_t code) {
  if (fp8_is_nan(code)) {
    return bits_float(kFp32CanonicalNan);
  }
  const bool     negative = (code & 0x80u) != 0;
  const unsigned exponent = (code >> 3) & 0xFu;
  const unsigned mantissa = code & 0x7u;
  float magnitude;
  if (exponent == 0) {
    magnitude = std::ldexp(static_cast<float>(mantissa), -9);
  } else {
    magnitude = std::ldexp(static_cast<float>(8 + mantissa), static_cast<int>(exponent) - 10);
  }
  return negative ? -magnitude : magnitude;
}

int32_t fp8_operand_units(uint8_t code) {
  if (fp8_is_nan(code)) {
    return 0;
  }
  const bool     negative = (code & 0x80u) != 0;
  const unsigned exponent = (code >> 3) & 0xFu;
  const unsigned mantissa = code & 0x7u;
  int32_t units;
  if (exponent == 0) {
    units = static_cast<int32_t>(mantissa);
  } else {
    units = static_cast<int32_t>((8 + mantissa) << (exponent - 1));
  }
  return negative ? -units : units;
}

uint8_t fp8_encode(float value) {
  if (std::isnan(value)) {
    return kFp8PositiveNan;
  }
  const uint8_t sign      = std::signbit(value) ? 0x80u : 0x00u;
  const float   magnitude = std::fabs(value);
  if (magnitude >= kFp8MaxValue) {
    return sign | kFp8MaxPositive;
  }

  // subnormal range, step 2^-9
  if (magnitude < std::ldexp(1.0f, -6)) {
    const float steps = std::nearbyint(std::ldexp(magnitude, 9));
    return sign | static_cast<uint8_t>(steps);
  }

  // normal range, three mantissa bits
  int binade;
  std::frexp(magnitude, &binade);
  const int exponent = binade - 1;
  float     steps    = std::nearbyint(std::ldexp(magnitude, 3 - exponent));
  int       biased   = exponent + 7;
  if (steps >= 16.0f) {
    steps = 8.0f;
    biased += 1;
  }
  uint8_t code = static_cast<uint8_t>((biased << 3) | (static_cast<int>(steps) - 8));
  if (code > kFp8MaxPositive) {
    code = kFp8MaxPositive;
  }
  return sign | code;
}

// ============================================================================
// Output formats
// ============================================================================

uint16_t bf16_encode(float value) {
  if (std::isnan(value)) {
    return kBf16CanonicalNan;
  }
  const uint32_t bits     = float_bits(value);
  const uint32_t rounding = 0x7FFFu + ((bits >> 16) & 1u);
  return static_cast<uint16_t>((bits + rounding) >> 16);
}

float bf16_decode(uint16_t bits) {
  return bits_float(static_cast<uint32_t>(bits) << 16);
}

int8_t int8_encode(float value) {
  if (std::isnan(value)) {
    return 0;
  }
  if (value >= 127.0f) {
    return 127;
  }
  if (value <= -128.0f) {
    return -128;
  }
  return static_cast<int8_t>(std::nearbyint(value));
}

}  // namespace gn
