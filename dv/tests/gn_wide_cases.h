// ============================================================================
// gn_wide_cases.h : VECTOR inputs with wide results outside FP32
// ============================================================================

#pragma once

#include <cmath>
#include <cstdint>
#include <limits>
#include <random>
#include <string>
#include <vector>

#include "gn_fp.h"
#include "gn_vector.h"

namespace gn {

// One VECTOR command with FP32 inputs and packed rows
struct WideCase {
  std::string                     name;
  VecOp                           op        = VecOp::kRmsNorm;
  VecAct                          act       = VecAct::kNone;
  VecFmt                          out_fmt   = VecFmt::kFp32;
  bool                            chan_en   = false;
  float                           eps       = 0.0f;
  float                           scale     = 0.0f;
  float                           out_scale = 0.0f;
  int                             moved     = -1;
  std::vector<std::vector<float>> x;
  std::vector<std::vector<float>> x2;
  std::vector<float>              gain;
};

// ============================================================================
// Draws
// ============================================================================

inline double wide_uniform(std::mt19937_64& random, double low, double high) {
  return std::uniform_real_distribution<double>(low, high)(random);
}

inline float wide_sign(std::mt19937_64& random) {
  return (random() & 1) != 0 ? -1.0f : 1.0f;
}

// 2^u with u uniform from low to high, of random sign
inline double wide_power(std::mt19937_64& random, double low, double high) {
  return wide_sign(random) * std::exp2(wide_uniform(random, low, high));
}

// A subnormal x, half of them with at most 12 significant bits
inline float wide_subnormal(std::mt19937_64& random) {
  const uint32_t few  = 1 + static_cast<uint32_t>(random() % 4096);
  const uint32_t full = 1 + static_cast<uint32_t>(random() % 0x007FFFFFu);
  const uint32_t sign = (random() & 1) != 0 ? 0x80000000u : 0u;
  return bits_float(sign | ((random() & 1) != 0 ? few : full));
}

// ============================================================================
// RMSNORM products below the FP32 range
// ============================================================================

// The row of the edge-case table (x_0 = 1.5, x_i = i x 2^-149, P[i] = 2^127,
// EPS 2^-20) with three rows of subnormal x_i after a normal x_0 that sets g,
// then rows of 64 with P[i] from 2^100 to 2^127, each to FP32 and BF16.
inline std::vector<WideCase> wide_rmsnorm_cases() {
  std::mt19937_64       random(0x7149);
  std::vector<WideCase> cases;

  WideCase table;
  table.name = "table row";
  table.eps  = std::ldexp(1.0f, -20);
  for (float first : {1.5f, 0.75f, 20.0f, -3.0f}) {
    std::vector<float> row(16);
    row[0] = first;
    for (uint32_t i = 1; i < 16; ++i) {
      row[i] = table.x.empty() ? static_cast<float>(i) * bits_float(1) : wide_subnormal(random);
    }
    table.x.push_back(row);
  }
  table.gain.assign(16, std::ldexp(1.0f, 127));
  table.gain[0] = 1.0f;

  WideCase large;
  large.name = "P from 2^100 to 2^127";
  large.eps  = 1e-5f;
  for (float first : {0.05f, 200.0f, -1.5f}) {
    std::vector<float> row(64);
    row[0] = first;
    for (uint32_t i = 1; i < 64; ++i) {
      row[i] = wide_subnormal(random);
    }
    large.x.push_back(row);
  }
  large.gain.push_back(1.0f);
  for (uint32_t i = 1; i < 64; ++i) {
    const int exponent = 100 + static_cast<int>(random() % 28);
    large.gain.push_back(wide_sign(random) * std::ldexp(static_cast<float>(wide_uniform(random, 1.0, 1.99)), exponent));
  }

  for (const WideCase& base : {table, large}) {
    for (VecFmt out : {VecFmt::kFp32, VecFmt::kBf16}) {
      WideCase wide = base;
      wide.out_fmt  = out;
      wide.name += out == VecFmt::kFp32 ? ", FP32" : ", BF16";
      cases.push_back(wide);
    }
  }
  return cases;
}

// ============================================================================
// FP8 and INT8 outputs of results in the FP32 subnormal range
// ============================================================================

// y_w of every element of one row, from the model's operators
inline std::vector<WideValue> wide_results(const WideCase& wide, uint32_t row) {
  const std::vector<float>& x    = wide.x[row];
  const uint32_t            cols = static_cast<uint32_t>(x.size());
  std::vector<WideValue>    y(cols);
  switch (wide.op) {
    case VecOp::kRmsNorm: vec_rmsnorm(x.data(), cols, cols, wide.eps, wide.gain.data(), y.data()); break;
    case VecOp::kSoftmax: vec_softmax(x.data(), cols, cols, wide.scale, y.data()); break;
    default:
      for (uint32_t i = 0; i < cols; ++i) {
        switch (wide.op) {
          case VecOp::kSilu: y[i] = vec_silu_result(x[i]); break;
          case VecOp::kDequant: y[i] = vec_product_wide(x[i], wide.chan_en ? wide.gain[i] : wide.scale); break;
          default: y[i] = vec_mul_element(x[i], wide.x2[row][i], wide.act); break;
        }
      }
  }
  return y;
}

// Code boundaries of the output format: the midpoints between neighbouring
// positive FP8 E4M3 values, or the halves between INT8 steps
inline std::vector<double> wide_boundaries(VecFmt fmt) {
  std::vector<double> boundaries;
  if (fmt == VecFmt::kFp8) {
    for (uint8_t code = 0; code < kFp8MaxPositive; ++code) {
      boundaries.push_back(0.5 * (static_cast<double>(fp8_decode(code)) + fp8_decode(static_cast<uint8_t>(code + 1))));
    }
  } else {
    for (int step = 0; step < 127; ++step) {
      boundaries.push_back(step + 0.5);
    }
  }
  return boundaries;
}

// Picks an OUT_SCALE of at least 2^100 at which rounding y_w to FP32 before
// the scale would give another code for some element, and returns that
// element, or -1 when no element allows one. A y_w on a tie of the subnormal
// grid is passed over, because the product that it rounds may lie on either
// side of the tie.
inline int wide_moving_scale(const std::vector<WideValue>& y, VecFmt fmt, float& scale) {
  const float lowest = std::ldexp(1.0f, 100);
  for (size_t i = 0; i < y.size(); ++i) {
    const double    value   = std::fabs(y[i].value);
    const double    rounded = std::fabs(static_cast<double>(static_cast<float>(y[i].value)));
    const WideValue early   = {static_cast<float>(y[i].value), WideSide::kExact};
    const double units   = std::ldexp(value, 149);
    if (!(value > 0.0 && value < std::ldexp(1.0, -126)) || rounded == value || units - std::floor(units) == 0.5) {
      continue;
    }
    for (double boundary : wide_boundaries(fmt)) {
      const double low  = boundary / std::max(value, rounded);
      const double high = boundary / std::min(value, rounded);
      float        pick = static_cast<float>(low);
      if (static_cast<double>(pick) <= low) {
        pick = std::nextafter(pick, std::numeric_limits<float>::infinity());
      }
      if (std::isfinite(pick) && pick >= lowest && static_cast<double>(pick) < high &&
          vec_encode_wide(y[i], fmt, pick) != vec_encode_wide(early, fmt, pick)) {
        scale = pick;
        return static_cast<int>(i);
      }
    }
  }
  return -1;
}

// One row of 32 per command for RMSNORM, MUL with ACT 0 and 1, DEQUANT with
// CHAN_EN, SILU and SOFTMAX, each to FP8 and INT8. The results lie in the
// FP32 subnormal range, half of the MUL and DEQUANT results from 2^-128 to
// 2^-126, where an INT8 code of OUT_SCALE below 2^128 can move, and OUT_SCALE
// is chosen so that at least one code depends on the single rounding of
// y_w x OUT_SCALE.
inline std::vector<WideCase> wide_scale_cases() {
  constexpr uint32_t    kCols = 32;
  std::mt19937_64       random(0x7150);
  std::vector<WideCase> bases;

  // x_0 = 4 with EPS 0.5 gives v = 1 and g = 1 exactly, so that y_w is
  // rounded from the one product x_i P[i] and P[0] keeps y_0 subnormal
  WideCase norm;
  norm.name = "RMSNORM";
  norm.eps  = 0.5f;
  norm.x.assign(1, std::vector<float>(kCols));
  norm.x[0][0]  = 4.0f;
  norm.gain     = {std::ldexp(1.0f, -135)};
  for (uint32_t i = 1; i < kCols; ++i) {
    norm.x[0][i] = bits_float(1 + static_cast<uint32_t>(random() % 0x00400000u)) * wide_sign(random);
    norm.gain.push_back(wide_sign(random) * static_cast<float>(wide_uniform(random, 0.5, 1.99)));
  }
  bases.push_back(norm);

  for (VecAct act : {VecAct::kNone, VecAct::kSilu}) {
    WideCase mul;
    mul.name = act == VecAct::kNone ? "MUL ACT 0" : "MUL ACT 1";
    mul.op   = VecOp::kMul;
    mul.act  = act;
    mul.x.assign(1, std::vector<float>(kCols));
    mul.x2.assign(1, std::vector<float>(kCols));
    for (uint32_t i = 0; i < kCols; ++i) {
      const float  x      = act == VecAct::kNone ? static_cast<float>(wide_power(random, -80, -60))
                                                 : static_cast<float>(wide_uniform(random, -40.0, 20.0));
      const double factor = act == VecAct::kNone ? x : vec_silu_wide(x);
      mul.x[0][i]  = x;
      mul.x2[0][i] = static_cast<float>(wide_power(random, i % 2 != 0 ? -150 : -128, -126) / std::fabs(factor));
    }
    bases.push_back(mul);
  }

  WideCase dequant;
  dequant.name    = "DEQUANT";
  dequant.op      = VecOp::kDequant;
  dequant.chan_en = true;
  dequant.x.assign(1, std::vector<float>(kCols));
  for (uint32_t i = 0; i < kCols; ++i) {
    dequant.x[0][i] = static_cast<float>(wide_power(random, -70, -60));
    const double target = wide_power(random, i % 2 != 0 ? -150 : -128, -126);
    dequant.gain.push_back(static_cast<float>(target / std::fabs(dequant.x[0][i])));
  }
  bases.push_back(dequant);

  WideCase silu;
  silu.name = "SILU";
  silu.op   = VecOp::kSilu;
  silu.x.assign(1, std::vector<float>(kCols));
  for (float& x : silu.x[0]) {
    x = static_cast<float>(wide_uniform(random, -104.0, -92.0));
  }
  bases.push_back(silu);

  WideCase soft;
  soft.name  = "SOFTMAX";
  soft.op    = VecOp::kSoftmax;
  soft.scale = 1.0f;
  soft.x.assign(1, std::vector<float>(kCols));
  soft.x[0][0] = 0.0f;
  soft.x[0][1] = -0.5f;
  soft.x[0][2] = -1.25f;
  for (uint32_t i = 3; i < kCols; ++i) {
    soft.x[0][i] = static_cast<float>(wide_uniform(random, -96.0, -86.0));
  }
  bases.push_back(soft);

  std::vector<WideCase> cases;
  for (const WideCase& base : bases) {
    for (VecFmt out : {VecFmt::kFp8, VecFmt::kInt8}) {
      WideCase wide = base;
      wide.out_fmt  = out;
      wide.name += out == VecFmt::kFp8 ? ", FP8" : ", INT8";
      wide.out_scale = std::ldexp(1.0f, 127);
      wide.moved     = wide_moving_scale(wide_results(wide, 0), out, wide.out_scale);
      cases.push_back(wide);
    }
  }
  return cases;
}

// ============================================================================
// ROTARY results beyond and below the FP32 range
// ============================================================================

// One ROTARY command with FP32 inputs, its table rows and the position of
// each row
struct RotaryCase {
  std::string                     name;
  VecFmt                          out_fmt   = VecFmt::kFp32;
  float                           out_scale = 0.0f;
  uint32_t                        head_dim  = 32;
  int                             moved     = -1;
  std::vector<std::vector<float>> x;
  std::vector<float>              table;
  std::vector<uint32_t>           positions;
};

inline std::vector<WideValue> rotary_results(const RotaryCase& rotary, uint32_t row) {
  const std::vector<float>& x = rotary.x[row];
  std::vector<WideValue>    y(x.size());
  vec_rotary(x.data(), static_cast<uint32_t>(x.size()), rotary.head_dim,
             &rotary.table[rotary.positions[row] * rotary.head_dim], y.data());
  return y;
}

// table rows of random angles, cosines then sines
inline std::vector<float> rotary_angles(std::mt19937_64& random, uint32_t rows, uint32_t head_dim) {
  std::vector<float> table;
  for (uint32_t p = 0; p < rows; ++p) {
    std::vector<float> sines;
    for (uint32_t j = 0; j < head_dim / 2; ++j) {
      const double turn = wide_uniform(random, 0.0, 6.283);
      table.push_back(static_cast<float>(std::cos(turn)));
      sines.push_back(static_cast<float>(std::sin(turn)));
    }
    table.insert(table.end(), sines.begin(), sines.end());
  }
  return table;
}

// The row of the edge-case table: heads 0 and 1 hold 2.5e38 + j x 3e36 in
// both halves and table row 0 holds 0x3F3504F3, so every upper element lies
// beyond FP32. Heads 2 and 3 hold ordinary values. FP8 at OUT_SCALE 2^-126,
// INT8 at 2^-123 and FP32.
inline std::vector<RotaryCase> rotary_beyond_cases() {
  std::mt19937_64    random(0x7590);
  std::vector<float> row(128);
  for (uint32_t head = 0; head < 4; ++head) {
    for (uint32_t j = 0; j < 16; ++j) {
      const float big          = static_cast<float>(2.5e38 + j * 3e36);
      row[32 * head + j]       = head < 2 ? big : static_cast<float>(wide_power(random, -20, 20));
      row[32 * head + j + 16]  = head < 2 ? big : static_cast<float>(wide_power(random, -20, 20));
    }
  }
  RotaryCase base;
  base.x         = {row};
  base.table     = std::vector<float>(32, bits_float(0x3F3504F3u));
  base.positions = {0};

  std::vector<RotaryCase> cases;
  const struct {
    VecFmt      fmt;
    float       out_scale;
    const char* name;
  } outputs[] = {{VecFmt::kFp8, std::ldexp(1.0f, -126), "FP8 at 2^-126"},
                 {VecFmt::kInt8, std::ldexp(1.0f, -123), "INT8 at 2^-123"},
                 {VecFmt::kFp32, 0.0f, "FP32"}};
  for (const auto& output : outputs) {
    RotaryCase rotary = base;
    rotary.name       = std::string("ROTARY beyond FP32, ") + output.name;
    rotary.out_fmt    = output.fmt;
    rotary.out_scale  = output.out_scale;
    cases.push_back(rotary);
  }
  return cases;
}

// Rows of two heads of 32 whose products lie in the FP32 subnormal range:
// row 0 of subnormal and small normal x, row 1 of b = a c_j / s_j nudged by
// up to two FP32 steps, so that the products nearly cancel, and row 2 with
// the worked operands a = 0x00000001, c_j = 0x3EFF0000 and b = +0 at element
// 0. FP8 and INT8 at the FP32 maximum of OUT_SCALE and at three OUT_SCALEs
// of 2^100 or more that each move a code of one row. Then products of a
// subnormal factor that nearly cancel, and FP32 and BF16 of rows beyond the
// FP32 range and in its subnormal range.
inline std::vector<RotaryCase> rotary_subnormal_cases() {
  constexpr uint32_t kHeadDim = 32;
  constexpr uint32_t kCols    = 64;
  constexpr uint32_t kHalf    = kHeadDim / 2;
  std::mt19937_64    random(0x75A0);

  RotaryCase small;
  small.head_dim  = kHeadDim;
  small.table     = rotary_angles(random, 3, kHeadDim);
  small.table[2 * kHeadDim] = bits_float(0x3EFF0000u);
  small.positions = {0, 1, 2};
  small.x.assign(3, std::vector<float>(kCols));
  for (uint32_t r = 0; r < 3; ++r) {
    const float* cosine = &small.table[small.positions[r] * kHeadDim];
    for (uint32_t head = 0; head < kCols; head += kHeadDim) {
      for (uint32_t j = 0; j < kHalf; ++j) {
        auto draw = [&]() {
          return (random() & 1) != 0 ? wide_subnormal(random) : static_cast<float>(wide_power(random, -140, -126));
        };
        const float a = draw();
        float       b = draw();
        if (r == 1 && cosine[kHalf + j] != 0.0f) {
          b = static_cast<float>(static_cast<double>(a) * cosine[j] / cosine[kHalf + j]);
          for (uint64_t step = random() % 5; step > 0; --step) {
            b = std::nextafter(b, step % 2 != 0 ? std::numeric_limits<float>::infinity() : 0.0f);
          }
        }
        small.x[r][head + j]         = a;
        small.x[r][head + j + kHalf] = b;
      }
    }
  }
  small.x[2][0]     = bits_float(1);
  small.x[2][kHalf] = 0.0f;

  std::vector<RotaryCase> cases;
  for (VecFmt out : {VecFmt::kFp8, VecFmt::kInt8}) {
    const char* format = out == VecFmt::kFp8 ? "FP8" : "INT8";
    RotaryCase  largest = small;
    largest.name        = std::string("ROTARY subnormal products, ") + format + " at 0x7F7FFFFF";
    largest.out_fmt     = out;
    largest.out_scale   = bits_float(0x7F7FFFFFu);
    cases.push_back(largest);

    // one OUT_SCALE from each row, each a command of its own
    for (uint32_t r = 0; r < 3; ++r) {
      RotaryCase moving = small;
      moving.name       = std::string("ROTARY subnormal products, ") + format + " at an OUT_SCALE moved by row " +
                    std::to_string(r);
      moving.out_fmt    = out;
      moving.out_scale  = std::ldexp(1.0f, 127);
      moving.moved      = wide_moving_scale(rotary_results(moving, r), out, moving.out_scale);
      cases.push_back(moving);
    }
  }

  // A product with a subnormal factor has leading zeros in its 48 bits, so a
  // product of normal factors whose exponent is up to 24 lower can nearly
  // cancel it. Row 0 element 0 gives -(1 - 2^-23) x 2^-46 exactly
  // (0xA87FFFFE in FP32).
  RotaryCase cancel;
  cancel.head_dim  = kHeadDim;
  cancel.positions = {0, 1};
  cancel.x.assign(2, std::vector<float>(kCols));
  for (uint32_t p = 0; p < 2; ++p) {
    for (uint32_t j = 0; j < kHalf; ++j) {
      const uint32_t few = 1 + static_cast<uint32_t>(random() % 8);
      cancel.table.push_back(bits_float(((random() & 1) != 0 ? 0x80000000u : 0u) | few));
    }
    for (uint32_t j = 0; j < kHalf; ++j) {
      cancel.table.push_back(wide_sign(random) * static_cast<float>(wide_uniform(random, 0.5, 1.0)));
    }
  }
  cancel.table[0]     = bits_float(0x00000001u);
  cancel.table[kHalf] = bits_float(0x397FFFFFu);
  for (uint32_t r = 0; r < 2; ++r) {
    const float* cosine = &cancel.table[r * kHeadDim];
    for (uint32_t head = 0; head < kCols; head += kHeadDim) {
      for (uint32_t j = 0; j < kHalf; ++j) {
        const float a = wide_sign(random) * std::ldexp(static_cast<float>(wide_uniform(random, 1.0, 2.0)),
                                                       120 + static_cast<int>(random() % 7));
        float       b = static_cast<float>(static_cast<double>(a) * cosine[j] / cosine[kHalf + j]);
        for (uint64_t step = random() % 5; step > 0; --step) {
          b = std::nextafter(b, step % 2 != 0 ? std::numeric_limits<float>::infinity() : 0.0f);
        }
        cancel.x[r][head + j]         = a;
        cancel.x[r][head + j + kHalf] = b;
      }
    }
  }
  cancel.x[0][0]     = bits_float(0x7F000000u);
  cancel.x[0][kHalf] = bits_float(0x3A800001u);
  const struct {
    VecFmt      fmt;
    float       out_scale;
    const char* name;
  } cancel_outputs[] = {{VecFmt::kFp32, 0.0f, "FP32"},
                        {VecFmt::kFp8, std::ldexp(1.0f, 50), "FP8 at 2^50"},
                        {VecFmt::kInt8, std::ldexp(1.0f, 51), "INT8 at 2^51"}};
  for (const auto& output : cancel_outputs) {
    RotaryCase near = cancel;
    near.name       = std::string("ROTARY subnormal factors that nearly cancel, ") + output.name;
    near.out_fmt    = output.fmt;
    near.out_scale  = output.out_scale;
    cases.push_back(near);
  }

  RotaryCase range;
  range.head_dim  = kHeadDim;
  range.table     = rotary_angles(random, 2, kHeadDim);
  range.positions = {0, 1};
  range.x.assign(2, std::vector<float>(kCols));
  for (uint32_t i = 0; i < kCols; ++i) {
    range.x[0][i] = static_cast<float>(wide_power(random, 126, 127.99));
    range.x[1][i] = (random() & 1) != 0 ? wide_subnormal(random) : static_cast<float>(wide_power(random, -130, -120));
  }
  for (VecFmt out : {VecFmt::kFp32, VecFmt::kBf16}) {
    RotaryCase wide = range;
    wide.name       = std::string("ROTARY beyond and below FP32, ") + (out == VecFmt::kFp32 ? "FP32" : "BF16");
    wide.out_fmt    = out;
    cases.push_back(wide);
  }
  return cases;
}

}  // namespace gn
