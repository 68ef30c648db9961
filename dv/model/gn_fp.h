// ============================================================================
// gn_fp.h : FP32, BF16, FP8 E4M3 and INT8 conversions
// ============================================================================

#pragma once

#include <cstdint>

namespace gn {

// ============================================================================
// FP32 bit access
// ============================================================================

constexpr uint32_t kFp32CanonicalNan = 0x7FC00000u;
constexpr uint16_t kBf16CanonicalNan = 0x7FC0u;
constexpr uint8_t  kFp8PositiveNan   = 0x7Fu;
constexpr uint8_t  kFp8MaxPositive   = 0x7Eu;
constexpr float    kFp8MaxValue      = 448.0f;

uint32_t float_bits(float value);
float    bits_float(uint32_t bits);

// Every FP32 operation of the block returns the canonical NaN.
float canonical(float value);

// ============================================================================
// FP32 operations, round to nearest even, subnormals kept
// ============================================================================

float fp32_mul(float a, float b);
float fp32_fma(float a, float b, float c);

// exact integer scaled by 2^exponent, one rounding
float fp32_from_fixed(int64_t value, int exponent);

// ============================================================================
// FP8 E4M3 (fn variant, no infinity, 0x7F and 0xFF are NaN)
// ============================================================================

bool   fp8_is_nan(uint8_t code);
float  fp8_decode(uint8_t code);

// GEMM operand value in units of 2^-9, NaN and -0 read as zero
int32_t fp8_operand_units(uint8_t code);

// round to nearest even, saturate to 448, NaN gives 0x7F, zero keeps sign
uint8_t fp8_encode(float value);

// ============================================================================
// Output formats
// ============================================================================

uint16_t bf16_encode(float value);
float    bf16_decode(uint16_t bits);

// round to nearest integer, ties to even, saturate, NaN gives 0
int8_t int8_encode(float value);

}  // namespace gn
