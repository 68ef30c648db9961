// ============================================================================
// gn_vector.cpp : vector-core operators of the VECTOR command
// ============================================================================

#include "gn_vector.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <limits>
#include <numeric>

#include "gn_fp.h"
#include "gn_vec_tables.h"

namespace gn {

namespace {

constexpr uint32_t kPartials    = 128;
constexpr uint32_t kUnitElems   = 2048;
constexpr uint32_t kMaxUnitRows = 16;
constexpr uint32_t kSlotBytes   = 32768;
constexpr uint32_t kParamBytes  = 65536;
constexpr uint32_t kNoExpert    = 0xFFFFFFFFu;
constexpr uint32_t kMaxExperts  = 64;
constexpr uint32_t kMaxTopk     = 8;
constexpr uint32_t kMaxHeadDim  = 512;
constexpr uint64_t kAddressSpan = 1ull << 32;

const float kInf = std::numeric_limits<float>::infinity();
const float kNan = bits_float(kFp32CanonicalNan);

float table_value(uint32_t bits) {
  return bits_float(bits);
}

uint64_t up_to(uint64_t value, uint64_t step) {
  return (value + step - 1) / step * step;
}

uint64_t div_up(uint64_t value, uint64_t step) {
  return (value + step - 1) / step;
}

// floor(value / 2^shift) for either sign
int64_t floor_shift(int64_t value, int64_t shift) {
  const int64_t step = int64_t{1} << shift;
  return value >= 0 ? value / step : -((-value + step - 1) / step);
}

uint64_t field(uint64_t word, unsigned low, unsigned width) {
  return (word >> low) & ((width == 64) ? ~0ull : ((1ull << width) - 1));
}

// ============================================================================
// Fixed reduction order
// ============================================================================

using Partials = std::array<float, kPartials>;

template <typename Combine>
float combine_tree(Partials& part, Combine combine) {
  for (uint32_t width = kPartials / 2; width >= 1; width /= 2) {
    for (uint32_t p = 0; p < width; p++) {
      part[p] = combine(part[p], part[p + width]);
    }
  }
  return part[0];
}

float tree_sum(const std::vector<float>& values, uint32_t n) {
  Partials part;
  part.fill(0.0f);
  for (uint32_t i = 0; i < n; i++) {
    part[i % kPartials] = part[i % kPartials] + values[i];
  }
  return combine_tree(part, [](float a, float b) { return a + b; });
}

float tree_sum_squares(const std::vector<float>& values, uint32_t n) {
  Partials part;
  part.fill(0.0f);
  for (uint32_t i = 0; i < n; i++) {
    part[i % kPartials] = std::fmaf(values[i], values[i], part[i % kPartials]);
  }
  return combine_tree(part, [](float a, float b) { return a + b; });
}

struct Pair {
  float value;
  float residual;
};

Pair two_sum(float a, float b) {
  const float sum       = a + b;
  const float b_virtual = sum - a;
  const float a_virtual = sum - b_virtual;
  return {sum, (a - a_virtual) + (b - b_virtual)};
}

Pair tree_compensated_sum(const float* values, uint32_t n) {
  std::array<Pair, kPartials> part;
  part.fill({0.0f, 0.0f});
  for (uint32_t i = 0; i < n; i++) {
    Pair&      slot   = part[i % kPartials];
    const Pair summed = two_sum(slot.value, values[i]);
    slot              = {summed.value, slot.residual + summed.residual};
  }
  for (uint32_t width = kPartials / 2; width >= 1; width /= 2) {
    for (uint32_t p = 0; p < width; p++) {
      const Pair summed = two_sum(part[p].value, part[p + width].value);
      part[p]           = {summed.value, (part[p].residual + part[p + width].residual) + summed.residual};
    }
  }
  return two_sum(part[0].value, part[0].residual);
}

// ============================================================================
// Softmax helpers
// ============================================================================

// scaled logit and its rounding error, compared as one value
struct Logit {
  float value;
  float residual;
};

Logit logit_of(float x, float scale) {
  const float s = x * scale;
  if (std::isinf(s) || std::isnan(s)) {
    return {s, 0.0f};
  }
  return {s, std::fmaf(x, scale, -s)};
}

bool logit_above(const Logit& a, const Logit& b) {
  if (a.value != b.value) {
    return a.value > b.value;
  }
  if (std::signbit(a.value) != std::signbit(b.value)) {
    return !std::signbit(a.value);
  }
  return a.residual > b.residual ||
         (a.residual == b.residual && !std::signbit(a.residual) && std::signbit(b.residual));
}

Logit logit_max(const Logit& a, const Logit& b) {
  if (std::isnan(a.value) || std::isnan(b.value)) {
    return {kNan, kNan};
  }
  return logit_above(b, a) ? b : a;
}

Logit tree_logit_max(const std::vector<Logit>& values, uint32_t n) {
  std::array<Logit, kPartials> part;
  part.fill({-kInf, 0.0f});
  for (uint32_t i = 0; i < n; i++) {
    part[i % kPartials] = logit_max(part[i % kPartials], values[i]);
  }
  for (uint32_t width = kPartials / 2; width >= 1; width /= 2) {
    for (uint32_t p = 0; p < width; p++) {
      part[p] = logit_max(part[p], part[p + width]);
    }
  }
  return part[0];
}

std::vector<Logit> logits_of(const float* x, uint32_t n, float scale) {
  std::vector<Logit> s(n);
  for (uint32_t i = 0; i < n; i++) {
    s[i] = logit_of(x[i], scale);
  }
  return s;
}

// The residual of the maximum is subtracted in the input stage of the
// special-function unit, so the largest logit gets d = 0 however large m is.
float shifted(float x, float scale, const Logit& s, const Logit& m) {
  if (std::isinf(m.value)) {
    return s.value == m.value ? 0.0f : -kInf;
  }
  return std::fmaf(x, scale, -m.value) - m.residual;
}

}  // namespace

// ============================================================================
// Special functions
// ============================================================================

namespace {

// T of EXP and the fraction of the others in units of 2^-23
constexpr int64_t kFractionBits = 23;

// c0 + t (c1 + t c2) in fixed point, each product floored after its shift
int64_t sfu_poly(const int64_t (&c)[3], int64_t t, int64_t t_bits) {
  const int64_t a = (c[2] * t) >> t_bits;
  const int64_t b = c[1] + a;
  return c[0] + floor_shift(b * t, t_bits);
}

// y x 2^-frac_bits rounded to 24 significant bits, y below 2^53
float sfu_round(int64_t y, int64_t frac_bits) {
  return static_cast<float>(std::ldexp(static_cast<double>(y), -static_cast<int>(frac_bits)));
}

// fix(POLY) of EXP and the exponent n of step 4
float exp_parts(float x, int64_t& n) {
  using namespace vec_tables;

  // T = |x| log2(e) truncated, then signed
  const uint32_t bits  = float_bits(x);
  const uint32_t field = (bits >> 23) & 0xFFu;
  const uint64_t sig   = (bits & 0x7FFFFFu) | (field != 0 ? 0x800000u : 0u);
  const uint32_t shift = 158 - std::max(field, 1u);
  int64_t        t     = shift < 64 ? static_cast<int64_t>((sig * kExpLog2e) >> shift) : 0;
  if ((bits >> 31) != 0) {
    t = -t;
  }

  n                      = floor_shift(t, kFractionBits);
  const int64_t fraction = t - n * (int64_t{1} << kFractionBits);
  const int64_t j        = fraction >> kExpTBits;
  const int64_t u        = fraction & ((int64_t{1} << kExpTBits) - 1);
  return sfu_round(sfu_poly(kExpPoly[j], u, kExpTBits), kExpFracBits);
}

// The exact value + residual to 24 significant bits, ties to even, with no
// exponent bound and no subnormal grid, and the side of the exact value. The
// residual is at most half a double ulp of value, so it decides only a value
// that lies on a tie.
WideValue round_wide(double value, double residual = 0.0) {
  if (value == 0.0 || !std::isfinite(value)) {
    return {value, WideSide::kExact};
  }
  int           exponent;
  const double  fraction = std::frexp(std::fabs(value), &exponent);
  const int64_t whole    = static_cast<int64_t>(std::ldexp(fraction, 53));
  const int64_t half     = int64_t{1} << 28;
  const int64_t rest     = whole & (2 * half - 1);
  int64_t       kept     = whole >> 29;
  const bool    above    = residual != 0.0 && std::signbit(residual) == std::signbit(value);
  const bool    tie_up   = residual == 0.0 ? (kept & 1) != 0 : above;
  const bool    up       = rest > half || (rest == half && tie_up);
  if (up) {
    kept++;
  }
  WideSide side = up ? WideSide::kBelow : WideSide::kAbove;
  if (rest == 0) {
    side = residual == 0.0 ? WideSide::kExact : (above ? WideSide::kAbove : WideSide::kBelow);
  }
  return {std::copysign(std::ldexp(static_cast<double>(kept), exponent - 24), value), side};
}

// exact a x b + c to 24 significant bits, a and b of 24 significant bits, so
// that the product is exact in a double and two_sum gives the exact sum
WideValue fma_wide(double a, double b, double c) {
  const double product = a * b;
  const double sum     = product + c;
  if (sum == 0.0 || !std::isfinite(sum)) {
    return {sum, WideSide::kExact};
  }
  const double c_virtual = sum - product;
  const double residual  = (product - (sum - c_virtual)) + (c - c_virtual);
  return round_wide(sum, residual);
}

}  // namespace

float vec_exp(float x) {
  if (std::isnan(x)) {
    return kNan;
  }
  if (x > 128.0f) {
    return kInf;
  }
  if (x < -128.0f) {
    return 0.0f;
  }
  int64_t     n;
  const float v = exp_parts(x, n);
  return std::ldexp(v, static_cast<int>(n));
}

float vec_recip(float x) {
  using namespace vec_tables;
  if (std::isnan(x)) {
    return kNan;
  }
  if (x == 0.0f) {
    return std::copysign(kInf, x);
  }
  if (std::isinf(x)) {
    return std::copysign(0.0f, x);
  }
  int         binade;
  const float m        = 2.0f * std::frexp(std::fabs(x), &binade);
  const int   e        = binade - 1;
  const auto  fraction = static_cast<int64_t>(std::ldexp(m - 1.0f, kFractionBits));
  const int64_t j      = fraction >> kRecipTBits;
  const int64_t u      = fraction & ((int64_t{1} << kRecipTBits) - 1);
  const float   v      = sfu_round(sfu_poly(kRecipPoly[j], u, kRecipTBits), kRecipFracBits);
  return std::copysign(std::ldexp(v, -e), x);
}

float vec_rsqrt(float x) {
  using namespace vec_tables;
  if (std::isnan(x)) {
    return kNan;
  }
  if (x == 0.0f) {
    return std::copysign(kInf, x);
  }
  if (x < 0.0f) {
    return kNan;
  }
  if (std::isinf(x)) {
    return 0.0f;
  }

  // x = m 2^(2e), the fraction of x and the parity of its exponent pick the segment
  int           binade;
  const float   mantissa = 2.0f * std::frexp(x, &binade);
  const int     exponent = binade - 1;
  const bool    odd      = (exponent & 1) != 0;
  const int     e        = odd ? (exponent - 1) / 2 : exponent / 2;
  const auto    fraction = static_cast<int64_t>(std::ldexp(mantissa - 1.0f, kFractionBits));
  const int64_t j        = (odd ? int64_t{1} << (kFractionBits - kRsqrtTBits) : 0) + (fraction >> kRsqrtTBits);
  const int64_t u        = fraction & ((int64_t{1} << kRsqrtTBits) - 1);
  const float   v        = sfu_round(sfu_poly(kRsqrtPoly[j], u, kRsqrtTBits), kRsqrtFracBits);
  return std::ldexp(v, -e);
}

// ============================================================================
// Wide activations
// ============================================================================

// Wide values are doubles of 24 significant bits. Every product below is of
// two such values, so it is exact in a double before round_wide.
WideValue vec_product_wide(double a, double b) {
  return round_wide(a * b);
}

double vec_mul_wide(double a, double b) {
  return round_wide(a * b).value;
}

WideValue vec_add_wide(float a, float b) {
  return fma_wide(a, 1.0, b);
}

double vec_exp_wide(float x) {
  if (std::isnan(x)) {
    return std::numeric_limits<double>::quiet_NaN();
  }
  if (x > 128.0f) {
    return std::numeric_limits<double>::infinity();
  }
  if (x <= -288.0f) {
    return 0.0;
  }
  int64_t     n;
  const float v = exp_parts(x, n);
  return std::ldexp(static_cast<double>(v), static_cast<int>(n));
}

double vec_sigmoid_wide(float z) {
  const double e = vec_exp_wide(-std::fabs(z));

  // 1 + e is exact in a double for every e from 2^-24, and rounds to 1 below
  const float sum = e < 0x1p-24 ? 1.0f : static_cast<float>(1.0 + e);
  const float v   = vec_recip(sum);
  return z >= 0.0f ? static_cast<double>(v) : round_wide(e * v).value;
}

WideValue vec_silu_result(float x) {
  if (x == -kInf) {
    return {-0.0, WideSide::kExact};
  }
  return round_wide(x * vec_sigmoid_wide(x));
}

WideValue vec_gelu_result(float x) {
  using namespace vec_tables;
  if (x == -kInf) {
    return {-0.0, WideSide::kExact};
  }
  const float w = x * x;
  const float a = std::fmaf(table_value(kGeluC2), w, table_value(kGeluC1));
  const float z = x * a;
  return round_wide(x * vec_sigmoid_wide(z));
}

double vec_silu_wide(float x) {
  return vec_silu_result(x).value;
}

double vec_gelu_wide(float x) {
  return vec_gelu_result(x).value;
}

float vec_sigmoid(float z) {
  return static_cast<float>(vec_sigmoid_wide(z));
}

float vec_silu(float x) {
  return vec_output_value(vec_silu_result(x), VecFmt::kFp32, 0.0f);
}

float vec_gelu(float x) {
  return vec_output_value(vec_gelu_result(x), VecFmt::kFp32, 0.0f);
}

WideValue vec_mul_element(float x, float x2, VecAct act) {
  if (act == VecAct::kNone) {
    return vec_product_wide(x, x2);
  }

  // The clamp of EXPW can leave the activation of a finite nonzero x at zero,
  // but its real value is never zero, so an infinite X2 gives an infinity.
  if (std::isinf(x2) && std::isfinite(x) && x != 0.0f) {
    return {std::signbit(x) != std::signbit(x2) ? -kInf : kInf, WideSide::kExact};
  }
  const double f = act == VecAct::kSilu ? vec_silu_wide(x) : vec_gelu_wide(x);
  return vec_product_wide(f, x2);
}

// ============================================================================
// Row operators
// ============================================================================

void vec_softmax(const float* x, uint32_t n, uint32_t cols, float scale, WideValue* y) {
  std::fill(y, y + cols, WideValue{});
  if (n == 0) {
    return;
  }
  const std::vector<Logit> s = logits_of(x, n, scale);
  const Logit              m = tree_logit_max(s, n);
  if (std::isnan(m.value)) {
    std::fill(y, y + n, WideValue{kNan, WideSide::kExact});
    return;
  }
  if (m.value == -kInf) {
    return;
  }

  // l sums the FP32 exponentials, and each result takes the wide one
  std::vector<float> d(n);
  std::vector<float> e(n);
  for (uint32_t i = 0; i < n; i++) {
    d[i] = shifted(x[i], scale, s[i], m);
    e[i] = vec_exp(d[i]);
  }
  const float r = vec_recip(tree_sum(e, n));
  for (uint32_t i = 0; i < n; i++) {
    y[i] = vec_product_wide(vec_exp_wide(d[i]), r);
  }
}

void vec_softmax_block(const float* x, uint32_t n, uint32_t cols, float scale, SoftmaxState& state,
                       WideValue* y) {
  std::fill(y, y + cols, WideValue{});
  const std::vector<Logit> s      = logits_of(x, n, scale);
  const Logit              m_prev = {state.m, state.r};
  const Logit              m_new  = logit_max(m_prev, tree_logit_max(s, n));
  if (std::isnan(m_new.value)) {
    std::fill(y, y + n, WideValue{kNan, WideSide::kExact});
    state = {kNan, kNan, kNan, kNan};
    return;
  }
  if (m_new.value == -kInf) {
    state = {-kInf, state.l, 1.0f, 0.0f};
    return;
  }

  const bool  same  = m_prev.value == m_new.value && m_prev.residual == m_new.residual;
  const float t     = same ? 0.0f : ((m_prev.value - m_new.value) + m_prev.residual) - m_new.residual;
  const float alpha = vec_exp(t);
  std::vector<float> e(n);
  for (uint32_t i = 0; i < n; i++) {
    const float d = shifted(x[i], scale, s[i], m_new);
    e[i]          = vec_exp(d);
    y[i]          = {vec_exp_wide(d), WideSide::kExact};
  }
  const float sum = tree_sum(e, n);
  state           = {m_new.value, std::fmaf(state.l, alpha, sum), alpha, m_new.residual};
}

void vec_rmsnorm(const float* x, uint32_t n, uint32_t cols, float eps, const float* gain, WideValue* y) {
  std::fill(y, y + cols, WideValue{});
  if (n == 0) {
    return;
  }
  const std::vector<float> values(x, x + n);
  const float              squares = tree_sum_squares(values, n);
  const float              v       = std::fmaf(squares, vec_recip(static_cast<float>(n)), eps);
  const float              g       = vec_rsqrt(v);
  for (uint32_t i = 0; i < n; i++) {
    y[i] = vec_product_wide(vec_mul_wide(x[i], g), gain[i]);
  }
}

void vec_layernorm(const float* x, uint32_t n, uint32_t cols, float eps, const float* gain,
                   const float* bias, WideValue* y) {
  std::fill(y, y + cols, WideValue{});
  if (n == 0) {
    return;
  }
  const Pair  sum     = tree_compensated_sum(x, n);
  const float count   = static_cast<float>(n);
  const float rn      = vec_recip(count);
  const float mean_hi = sum.value * rn;
  const float t       = std::fmaf(-mean_hi, count, sum.value);
  const float mean_lo = (t + sum.residual) * rn;

  std::vector<float> d(n);
  for (uint32_t i = 0; i < n; i++) {
    d[i] = (x[i] - mean_hi) - mean_lo;
  }
  const float v = std::fmaf(tree_sum_squares(d, n), rn, eps);
  const float g = vec_rsqrt(v);
  for (uint32_t i = 0; i < n; i++) {
    y[i] = fma_wide(vec_mul_wide(d[i], g), gain[i], bias[i]);
  }
}

// ============================================================================
// Rotary dot difference
// ============================================================================

namespace {

// nonzero exact product of two FP32 magnitudes, significand x 2^exponent with
// the significand normalized to bit 47
struct Product {
  uint64_t significand;
  int      exponent;
};

Product product_of(float a, float b) {
  auto split = [](float value, uint64_t& significand, int& exponent) {
    const uint32_t bits  = float_bits(value);
    const int      field = static_cast<int>((bits >> 23) & 0xFFu);
    significand          = (bits & 0x7FFFFFu) | (field != 0 ? 0x800000u : 0u);
    exponent             = std::max(field, 1) - 150;
  };
  uint64_t a_sig, b_sig;
  int      a_exp, b_exp;
  split(a, a_sig, a_exp);
  split(b, b_sig, b_exp);
  Product product{a_sig * b_sig, a_exp + b_exp};
  while ((product.significand >> 47) == 0) {
    product.significand <<= 1;
    product.exponent--;
  }
  return product;
}

// The larger term sits 72 bits up in the sum. A smaller term more than 72
// bits below it is kept only as a sticky 1, which rounds as its exact value
// would, because the rounding point is then at least 2^22 above the window.
constexpr int kDotWindow = 72;

}  // namespace

WideValue vec_dot_result(float a, float b, float c, float d) {
  const double inf = std::numeric_limits<double>::infinity();
  const double nan = std::numeric_limits<double>::quiet_NaN();
  if (std::isnan(a) || std::isnan(b) || std::isnan(c) || std::isnan(d)) {
    return {nan, WideSide::kExact};
  }

  // the terms a x b and -(c x d)
  const bool left_negative  = std::signbit(a) != std::signbit(b);
  const bool right_negative = std::signbit(c) == std::signbit(d);
  const bool left_inf       = std::isinf(a) || std::isinf(b);
  const bool right_inf      = std::isinf(c) || std::isinf(d);
  const bool left_zero      = a == 0.0f || b == 0.0f;
  const bool right_zero     = c == 0.0f || d == 0.0f;

  // infinities, invalid products and zeros
  if ((left_inf && left_zero) || (right_inf && right_zero)) {
    return {nan, WideSide::kExact};
  }
  if (left_inf && right_inf && left_negative != right_negative) {
    return {nan, WideSide::kExact};
  }
  if (left_inf || right_inf) {
    return {(left_inf ? left_negative : right_negative) ? -inf : inf, WideSide::kExact};
  }
  if (left_zero && right_zero) {
    return {left_negative && right_negative ? -0.0 : 0.0, WideSide::kExact};
  }

  // order the nonzero terms by magnitude
  Product large = left_zero ? product_of(c, d) : product_of(a, b);
  bool    large_negative = left_zero ? right_negative : left_negative;
  Product small{0, 0};
  bool    small_negative = false;
  if (!left_zero && !right_zero) {
    small          = product_of(c, d);
    small_negative = right_negative;
    if (small.exponent > large.exponent ||
        (small.exponent == large.exponent && small.significand > large.significand)) {
      std::swap(large, small);
      std::swap(large_negative, small_negative);
    }
  }

  // exact sum in the window, the far term as a sticky 1
  using Bits          = unsigned __int128;
  const Bits     top  = static_cast<Bits>(large.significand) << kDotWindow;
  const int      gap  = large.exponent - small.exponent;
  Bits           rest = 0;
  if (small.significand != 0) {
    rest = gap <= kDotWindow ? static_cast<Bits>(small.significand) << (kDotWindow - gap) : Bits{1};
  }
  const Bits sum = small_negative == large_negative ? top + rest : top - rest;
  if (sum == 0) {
    return {0.0, WideSide::kExact};
  }

  // one rounding to 24 significant bits, ties to even
  int width = 0;
  while (width < 128 && (sum >> width) != 0) {
    width++;
  }
  const int shift = std::max(width - 24, 0);
  Bits      kept  = sum >> shift;
  WideSide  side  = WideSide::kExact;
  if (shift > 0) {
    const Bits dropped = sum & ((Bits{1} << shift) - 1);
    const Bits half    = Bits{1} << (shift - 1);
    const bool up      = dropped > half || (dropped == half && (kept & 1) != 0);
    if (up) {
      kept++;
    }
    if (dropped != 0) {
      side = up ? WideSide::kBelow : WideSide::kAbove;
    }
  }
  const double magnitude =
      std::ldexp(static_cast<double>(static_cast<uint64_t>(kept)), large.exponent - kDotWindow + shift);
  return {large_negative ? -magnitude : magnitude, side};
}

double vec_dot_difference(float a, float b, float c, float d) {
  return vec_dot_result(a, b, c, d).value;
}

void vec_rotary(const float* x, uint32_t cols, uint32_t head_dim, const float* table, WideValue* y) {
  const uint32_t half = head_dim / 2;
  for (uint32_t head = 0; head + head_dim <= cols; head += head_dim) {
    for (uint32_t j = 0; j < half; j++) {
      const float a      = x[head + j];
      const float b      = x[head + j + half];
      const float cosine = table[j];
      const float sine   = table[half + j];
      y[head + j]        = vec_dot_result(a, cosine, b, sine);
      y[head + j + half] = vec_dot_result(b, cosine, -a, sine);
    }
  }
}

void vec_topk(const float* x, uint32_t n, uint32_t cols, float scale, uint32_t k, bool all_experts,
              uint32_t* index, float* weight) {
  (void)cols;
  for (uint32_t rank = 0; rank < k; rank++) {
    index[rank]  = kNoExpert;
    weight[rank] = 0.0f;
  }
  if (n == 0) {
    return;
  }
  // masked experts (-inf) take no rank
  const std::vector<Logit> s = logits_of(x, n, scale);
  std::vector<uint32_t>    order;
  for (uint32_t i = 0; i < n; i++) {
    if (s[i].value != -kInf) {
      order.push_back(i);
    }
  }
  if (order.empty()) {
    return;
  }
  std::stable_sort(order.begin(), order.end(), [&](uint32_t a, uint32_t b) {
    const bool a_nan = std::isnan(s[a].value);
    const bool b_nan = std::isnan(s[b].value);
    if (a_nan || b_nan) {
      return !a_nan && b_nan;
    }
    // +0 ranks above -0 in either word of the pair
    const auto above = [](float x, float y) {
      return x > y || (x == y && !std::signbit(x) && std::signbit(y));
    };
    if (s[a].value == s[b].value && std::signbit(s[a].value) == std::signbit(s[b].value)) {
      return above(s[a].residual, s[b].residual);
    }
    return above(s[a].value, s[b].value);
  });
  const Logit    m        = s[order[0]];
  const bool     any_nan  = std::any_of(s.begin(), s.end(), [](const Logit& value) { return std::isnan(value.value); });
  const uint32_t selected = std::min<uint32_t>(k, static_cast<uint32_t>(order.size()));
  std::vector<float> e(selected);
  float              total = 0.0f;
  for (uint32_t rank = 0; rank < selected; rank++) {
    const uint32_t expert = order[rank];
    e[rank]               = vec_exp(shifted(x[expert], scale, s[expert], m));
    total                 = (rank == 0) ? e[rank] : total + e[rank];
  }

  // softmax over every expert, in the fixed reduction order
  if (all_experts) {
    std::vector<float> every(n);
    for (uint32_t i = 0; i < n; i++) {
      every[i] = vec_exp(shifted(x[i], scale, s[i], m));
    }
    total = tree_sum(every, n);
  }
  const float r = vec_recip(total);
  for (uint32_t rank = 0; rank < selected; rank++) {
    index[rank]  = order[rank];
    weight[rank] = any_nan ? kNan : e[rank] * r;
  }
}

// ============================================================================
// Formats
// ============================================================================

uint32_t vec_in_size(VecFmt fmt) {
  switch (fmt) {
    case VecFmt::kFp32: return 4;
    case VecFmt::kBf16: return 2;
    default: return 1;
  }
}

uint32_t vec_out_size(VecFmt fmt) {
  return vec_in_size(fmt);
}

float vec_widen(uint32_t code, VecFmt fmt) {
  switch (fmt) {
    case VecFmt::kFp32: return bits_float(code);
    case VecFmt::kBf16: return bf16_decode(static_cast<uint16_t>(code));
    case VecFmt::kFp8: return fp8_decode(static_cast<uint8_t>(code));
    default: return static_cast<float>(static_cast<int8_t>(code));
  }
}

uint32_t vec_encode(float y, VecFmt fmt, float out_scale) {
  switch (fmt) {
    case VecFmt::kFp32: return float_bits(canonical(y));
    case VecFmt::kBf16: return bf16_encode(y);
    default: return vec_encode_direct(fp32_mul(y, out_scale), fmt);
  }
}

namespace {

// One double step toward the side of v. A value of at most 48 significant
// bits that lies off a midpoint of the FP32 or BF16 grid is many double steps
// away from it, so the step changes the rounding of a tie only.
double toward_side(double value, WideSide side) {
  if (side == WideSide::kExact || value == 0.0 || !std::isfinite(value)) {
    return value;
  }
  return std::nextafter(value, side == WideSide::kAbove ? std::copysign(HUGE_VAL, value) : 0.0);
}

// BF16 code of a double rounded once, ties to even, subnormals kept
uint16_t bf16_of_double(double value) {
  if (std::isnan(value)) {
    return kBf16CanonicalNan;
  }
  const uint16_t sign      = std::signbit(value) ? 0x8000u : 0u;
  const double   magnitude = std::fabs(value);
  if (std::isinf(magnitude)) {
    return sign | 0x7F80u;
  }
  int quantum = -133;
  if (magnitude >= 0x1p-126) {
    int binade;
    std::frexp(magnitude, &binade);
    quantum = binade - 8;
  }
  const double rounded = std::ldexp(std::nearbyint(std::ldexp(magnitude, -quantum)), quantum);
  if (rounded >= 0x1p128) {
    return sign | 0x7F80u;
  }
  return sign | static_cast<uint16_t>(float_bits(static_cast<float>(rounded)) >> 16);
}

// BF16 code of a wide result, saturated at 0x7F7F when y_w is finite
uint16_t bf16_of_wide(const WideValue& y) {
  if (std::isnan(y.value)) {
    return kBf16CanonicalNan;
  }
  const uint16_t code = bf16_of_double(toward_side(y.value, y.side));
  if ((code & 0x7FFFu) == 0x7F80u && std::isfinite(y.value)) {
    return (code & 0x8000u) | 0x7F7Fu;
  }
  return code;
}

}  // namespace

float vec_output_value(const WideValue& y, VecFmt fmt, float out_scale) {
  if (std::isnan(y.value)) {
    return kNan;
  }
  if (fmt == VecFmt::kBf16) {
    return bf16_decode(bf16_of_wide(y));
  }
  if (fmt == VecFmt::kFp32) {
    const float value = static_cast<float>(toward_side(y.value, y.side));
    if (std::isinf(value) && std::isfinite(y.value)) {
      return std::copysign(std::numeric_limits<float>::max(), value);
    }
    return value;
  }

  // y and OUT_SCALE hold 24 significant bits each, so their product is exact
  // in a double. The side of v x OUT_SCALE is that of v by magnitude.
  const double product = y.value * static_cast<double>(out_scale);
  const float  q       = canonical(static_cast<float>(toward_side(product, y.side)));
  if (std::isinf(q) && std::isfinite(product)) {
    return std::copysign(std::numeric_limits<float>::max(), q);
  }
  return q;
}

uint32_t vec_encode_wide(const WideValue& y, VecFmt fmt, float out_scale) {
  switch (fmt) {
    case VecFmt::kFp32: return float_bits(vec_output_value(y, fmt, out_scale));
    case VecFmt::kBf16: return bf16_of_wide(y);
    default: return vec_encode_direct(vec_output_value(y, fmt, out_scale), fmt);
  }
}

uint32_t vec_encode_direct(float y, VecFmt fmt) {
  if (fmt == VecFmt::kFp8) {
    return fp8_encode(y);
  }
  return static_cast<uint8_t>(int8_encode(y));
}

// ============================================================================
// Body, legality and bound
// ============================================================================

VectorBody vector_decode(const uint64_t* words) {
  VectorBody body;
  const uint64_t w3 = words[3];
  body.op        = static_cast<VecOp>(field(w3, 0, 8));
  body.in_fmt    = static_cast<VecFmt>(field(w3, 8, 2));
  body.in2_fmt   = static_cast<VecFmt>(field(w3, 10, 2));
  body.out_fmt   = static_cast<VecFmt>(field(w3, 12, 2));
  body.act       = static_cast<VecAct>(field(w3, 14, 2));
  body.len_en    = field(w3, 16, 1) != 0;
  body.chan_en   = field(w3, 17, 1) != 0;
  body.topk_k    = static_cast<uint32_t>(field(w3, 20, 4));
  body.topk_all  = field(w3, 18, 1) != 0;
  body.rows      = static_cast<uint32_t>(field(w3, 32, 16));
  body.cols      = static_cast<uint32_t>(field(words[4], 0, 16));
  body.head_dim  = static_cast<uint32_t>(field(words[4], 16, 16));
  body.scale     = bits_float(static_cast<uint32_t>(field(words[4], 32, 32)));
  body.eps       = bits_float(static_cast<uint32_t>(field(words[5], 0, 32)));
  body.out_scale = bits_float(static_cast<uint32_t>(field(words[5], 32, 32)));
  body.x_addr    = words[6];
  body.x2_addr   = words[7];
  body.y_addr    = words[8];
  body.p_addr    = words[9];
  body.b_addr    = words[10];
  body.len_addr  = words[11];
  body.aux_addr  = words[12];
  body.x_stride  = static_cast<uint32_t>(field(words[13], 0, 32));
  body.x2_stride = static_cast<uint32_t>(field(words[13], 32, 32));
  body.y_stride  = static_cast<uint32_t>(field(words[14], 0, 32));
  body.y_layout  = static_cast<uint32_t>(field(w3, 24, 2));
  return body;
}

uint64_t vector_entry_address(const VectorBody& body, uint32_t i) {
  if (body.y_layout == kVecLayoutColumn) {
    return body.y_addr + 32ull * i;
  }
  return body.y_addr + static_cast<uint64_t>(body.y_stride) * (i / 32) + i % 32;
}

namespace {

struct Uses {
  bool row       = false;
  bool x2        = false;
  bool scale     = false;
  bool eps       = false;
  bool params    = false;
  bool table     = false;
  bool bias      = false;
  bool lengths   = false;
  bool state     = false;
  bool positions = false;
  bool head_dim  = false;
  bool act       = false;
  bool chan      = false;
  bool topk      = false;
  bool out_scale = false;
};

bool known_op(uint64_t op) {
  return op >= 0x01 && op <= 0x0C;
}

Uses uses_of(const VectorBody& body) {
  Uses uses;
  const VecOp op = body.op;
  uses.row     = op == VecOp::kSoftmax || op == VecOp::kSoftmaxBlock || op == VecOp::kRmsNorm ||
             op == VecOp::kLayerNorm || op == VecOp::kTopk;
  uses.x2      = op == VecOp::kAdd || op == VecOp::kMul;
  uses.chan    = op == VecOp::kDequant || op == VecOp::kRequant;
  uses.scale   = op == VecOp::kSoftmax || op == VecOp::kSoftmaxBlock || op == VecOp::kTopk ||
               (uses.chan && !body.chan_en);
  uses.eps     = op == VecOp::kRmsNorm || op == VecOp::kLayerNorm;
  uses.params  = uses.eps || (uses.chan && body.chan_en);
  uses.table   = op == VecOp::kRotary;
  uses.bias    = op == VecOp::kLayerNorm;
  uses.lengths = op != VecOp::kRotary && body.len_en;
  uses.state   = op == VecOp::kSoftmaxBlock;
  uses.positions = op == VecOp::kRotary;
  uses.head_dim  = op == VecOp::kRotary;
  uses.act       = op == VecOp::kMul;
  uses.topk      = op == VecOp::kTopk;
  uses.out_scale = op != VecOp::kRequant && op != VecOp::kTopk &&
                   (body.out_fmt == VecFmt::kFp8 || body.out_fmt == VecFmt::kInt8);
  return uses;
}

uint64_t y_row_bytes(const VectorBody& body) {
  if (body.op == VecOp::kTopk) {
    return 8ull * body.topk_k;
  }
  return static_cast<uint64_t>(body.cols) * vec_out_size(body.out_fmt);
}

bool finite_nonzero(float value) {
  return std::isfinite(value) && value != 0.0f;
}

}  // namespace

bool vector_legal(const VectorBody& body, const uint64_t* words, uint16_t pu_mask, uint32_t dataflow,
                  uint32_t policy, uint32_t num_pu) {
  if (pu_mask == 0 || (num_pu < 16 && (pu_mask >> num_pu) != 0) || dataflow != 0 || policy != 0) {
    return false;
  }
  const uint64_t w3 = words[3];
  if (!known_op(field(w3, 0, 8)) || field(w3, 19, 1) != 0 || field(w3, 26, 6) != 0 ||
      field(w3, 48, 16) != 0 || field(words[14], 32, 32) != 0 || words[15] != 0) {
    return false;
  }
  const Uses uses = uses_of(body);

  // unused fields must be zero
  if ((!uses.x2 && (field(w3, 10, 2) != 0 || body.x2_addr != 0 || body.x2_stride != 0)) ||
      (!uses.act && field(w3, 14, 2) != 0) ||
      (body.op == VecOp::kRotary && body.len_en) || (!uses.lengths && body.len_addr != 0) ||
      (!uses.chan && body.chan_en) || (!uses.topk && (body.topk_k != 0 || body.topk_all)) ||
      (!uses.head_dim && body.head_dim != 0) ||
      (!uses.scale && field(words[4], 32, 32) != 0) || (!uses.eps && field(words[5], 0, 32) != 0) ||
      (!uses.out_scale && field(words[5], 32, 32) != 0) ||
      (!uses.params && !uses.table && body.p_addr != 0) || (!uses.bias && body.b_addr != 0) ||
      (!uses.state && !uses.positions && body.aux_addr != 0)) {
    return false;
  }
  if (body.rows == 0 || body.cols == 0 || field(w3, 14, 2) == 3) {
    return false;
  }

  // KV cache entry layouts
  const bool entry = body.y_layout != kVecLayoutRows;
  if (body.y_layout == 3 ||
      (entry && ((body.op != VecOp::kRotary && body.op != VecOp::kRequant) || body.rows != 1 ||
                 body.cols != 128 || body.out_fmt != VecFmt::kFp8))) {
    return false;
  }
  if (body.y_layout == kVecLayoutColumn && (body.y_addr % 4096 >= 32 || body.y_stride != 0)) {
    return false;
  }
  if (body.y_layout == kVecLayoutPieces &&
      (body.y_addr % 32 != 0 || body.y_stride == 0 || body.y_stride % 256 != 0)) {
    return false;
  }

  // addresses, alignment and strides
  const uint64_t addresses[] = {body.x_addr, body.x2_addr,  body.p_addr,
                                body.b_addr, body.len_addr, body.aux_addr};
  for (uint64_t address : addresses) {
    if ((address >> 32) != 0 || address % 64 != 0) {
      return false;
    }
  }
  if ((body.y_addr >> 32) != 0 || (!entry && body.y_addr % 64 != 0)) {
    return false;
  }
  if (body.x_stride % 64 != 0 || body.x2_stride % 64 != 0 || (!entry && body.y_stride % 64 != 0)) {
    return false;
  }
  const uint64_t x_row  = static_cast<uint64_t>(body.cols) * vec_in_size(body.in_fmt);
  const uint64_t x2_row = static_cast<uint64_t>(body.cols) * vec_in_size(body.in2_fmt);
  const uint64_t y_row  = y_row_bytes(body);
  const uint64_t last   = body.rows - 1;
  if (body.rows > 1 &&
      (body.x_stride < x_row || (uses.x2 && body.x2_stride < x2_row) || body.y_stride < y_row)) {
    return false;
  }
  struct Span {
    bool     used;
    uint64_t end;
  };
  const Span spans[] = {
      {true, body.x_addr + last * body.x_stride + x_row},
      {uses.x2, body.x2_addr + last * body.x2_stride + x2_row},
      {true, entry ? vector_entry_address(body, body.cols - 1) + 1 : body.y_addr + last * body.y_stride + y_row},
      {uses.params, body.p_addr + 4ull * body.cols},
      {uses.bias, body.b_addr + 4ull * body.cols},
      {uses.lengths, body.len_addr + 4ull * body.rows},
      {uses.state, body.aux_addr + 16ull * body.rows},
      {uses.positions, body.aux_addr + 4ull * body.rows},
  };
  for (const Span& span : spans) {
    if (span.used && span.end > kAddressSpan) {
      return false;
    }
  }

  // buffer capacity
  if (uses.row && up_to(x_row, 64) + (uses.state ? 64 : 0) > kSlotBytes) {
    return false;
  }
  uint64_t preload = 0;
  preload += uses.params ? up_to(4ull * body.cols, 64) : 0;
  preload += uses.bias ? up_to(4ull * body.cols, 64) : 0;
  preload += uses.lengths ? up_to(4ull * body.rows, 64) : 0;
  preload += uses.positions ? up_to(4ull * body.rows, 64) : 0;
  if (preload > kParamBytes) {
    return false;
  }

  // operator fields
  if (uses.scale && !finite_nonzero(body.scale)) {
    return false;
  }
  if (uses.out_scale && !finite_nonzero(body.out_scale)) {
    return false;
  }
  if (uses.eps && !(std::isfinite(body.eps) && body.eps > 0.0f)) {
    return false;
  }
  if (body.op == VecOp::kRequant && body.out_fmt != VecFmt::kFp8 && body.out_fmt != VecFmt::kInt8) {
    return false;
  }
  if (body.op == VecOp::kTopk &&
      (body.out_fmt != VecFmt::kFp32 || body.cols > kMaxExperts || body.topk_k == 0 ||
       body.topk_k > kMaxTopk || body.topk_k > body.cols)) {
    return false;
  }
  if (body.op == VecOp::kRotary && (body.head_dim == 0 || body.head_dim % 2 != 0 ||
                                    body.head_dim > kMaxHeadDim || body.cols % body.head_dim != 0)) {
    return false;
  }
  return true;
}

namespace {

struct OpCost {
  uint32_t issue;
  uint32_t passes;
  uint32_t gap;
  uint32_t tail;
  uint32_t row_step;
};

OpCost cost_of(const VectorBody& body) {
  switch (body.op) {
    case VecOp::kSoftmax: return {5, 3, 96, 128, 0};
    case VecOp::kSoftmaxBlock: return {3, 2, 80, 96, 0};
    case VecOp::kRmsNorm: return {3, 2, 96, 96, 0};
    case VecOp::kLayerNorm: return {14, 3, 160, 128, 0};
    case VecOp::kSilu: return {3, 1, 0, 128, 0};
    case VecOp::kGelu: return {6, 1, 0, 128, 0};
    case VecOp::kRotary: return {4, 1, 0, 64, 0};
    case VecOp::kMul:
      if (body.act == VecAct::kSilu) {
        return {4, 1, 0, 128, 0};
      }
      if (body.act == VecAct::kGelu) {
        return {7, 1, 0, 128, 0};
      }
      return {1, 1, 0, 64, 0};
    case VecOp::kTopk: return body.topk_all ? OpCost{18, 2, 96, 192, 64} : OpCost{16, 1, 0, 192, 64};
    default: return {1, 1, 0, 64, 0};
  }
}

// 64-byte beats touched by bytes [begin, end) of a 64-byte aligned row
uint64_t beats(uint64_t begin, uint64_t end) {
  return end <= begin ? 0 : div_up(end, 64) - begin / 64;
}

// rows per unit of a row operator, a power of two up to 16
uint32_t rows_per_unit(const VectorBody& body, bool state) {
  const uint64_t row_bytes = up_to(static_cast<uint64_t>(body.cols) * vec_in_size(body.in_fmt), 64);
  uint32_t       rows      = kMaxUnitRows;
  while (rows > 1 && rows * row_bytes + (state ? 64 * div_up(rows, 4) : 0) > kSlotBytes) {
    rows /= 2;
  }
  return rows;
}

struct Unit {
  uint64_t bytes;
  uint64_t elements;
  uint32_t rows;
};

}  // namespace

uint64_t vector_bound(const VectorBody& body, uint32_t read_latency, uint32_t write_latency) {
  const Uses   uses = uses_of(body);
  const OpCost cost = cost_of(body);

  uint64_t preload = 0;
  preload += uses.params ? up_to(4ull * body.cols, 64) : 0;
  preload += uses.bias ? up_to(4ull * body.cols, 64) : 0;
  preload += uses.lengths ? up_to(4ull * body.rows, 64) : 0;
  preload += uses.positions ? up_to(4ull * body.rows, 64) : 0;

  // units in order: bytes loaded, elements per row, rows
  std::vector<Unit> units;
  const uint64_t    x_size  = vec_in_size(body.in_fmt);
  const uint64_t    x2_size = vec_in_size(body.in2_fmt);
  if (uses.row) {
    const uint32_t per_unit = rows_per_unit(body, uses.state);
    for (uint32_t first = 0; first < body.rows; first += per_unit) {
      const uint32_t rows  = std::min(per_unit, body.rows - first);
      uint64_t       bytes = rows * 64 * beats(0, body.cols * x_size);
      if (uses.state) {
        bytes += 64 * beats(16ull * first, 16ull * (first + rows));
      }
      units.push_back({bytes, body.cols, rows});
    }
  } else {
    const uint32_t unit_elems =
        (body.op == VecOp::kRotary) ? (kUnitElems / body.head_dim) * body.head_dim : kUnitElems;
    for (uint32_t row = 0; row < body.rows; row++) {
      for (uint32_t first = 0; first < body.cols; first += unit_elems) {
        const uint32_t last  = std::min(body.cols, first + unit_elems);
        uint64_t       bytes = 64 * beats(first * x_size, last * x_size);
        if (uses.x2) {
          // X and X2 land through their own read ports
          bytes = 2 * std::max(bytes, 64 * beats(first * x2_size, last * x2_size));
        }
        if (uses.table) {
          const uint64_t table_bytes = 4ull * body.head_dim;
          bytes += 64 * (div_up(table_bytes, 64) + (table_bytes % 64 != 0 ? 1 : 0));
        }
        units.push_back({bytes, last - first, 1});
      }
    }
  }

  auto compute = [&](const Unit& unit) {
    const uint64_t groups = div_up(unit.elements, 16);
    const uint64_t issue  = std::max<uint64_t>(cost.issue * groups, cost.row_step);
    const uint64_t hidden = (unit.rows - 1) * groups;
    const uint64_t stall  = cost.gap > hidden ? cost.gap - hidden : 0;
    return unit.rows * issue + (cost.passes - 1) * stall + cost.tail;
  };
  uint64_t total = 64 + read_latency + div_up(preload, 128) + div_up(units[0].bytes, 128);
  for (size_t u = 0; u + 1 < units.size(); u++) {
    total += std::max<uint64_t>(compute(units[u]), read_latency + div_up(units[u + 1].bytes, 128));
  }
  total += compute(units.back()) + (body.y_layout == kVecLayoutColumn ? 80 : 16) + write_latency + 64;
  return total;
}

// ============================================================================
// Whole command
// ============================================================================

namespace {

std::vector<float> read_values(const SparseMemory& memory, uint64_t address, uint32_t count, VecFmt fmt) {
  std::vector<float> values(count);
  const uint32_t     size = vec_in_size(fmt);
  for (uint32_t i = 0; i < count; i++) {
    uint32_t code = 0;
    for (uint32_t byte = 0; byte < size; byte++) {
      code |= static_cast<uint32_t>(memory.read(address + i * size + byte)) << (8 * byte);
    }
    values[i] = vec_widen(code, fmt);
  }
  return values;
}

void write_code(SparseMemory& memory, uint64_t address, uint32_t code, uint32_t size) {
  for (uint32_t byte = 0; byte < size; byte++) {
    memory.write(address + byte, static_cast<uint8_t>(code >> (8 * byte)));
  }
}

}  // namespace

void vector_execute(const VectorBody& body, SparseMemory& memory, bool values) {
  const Uses         uses  = uses_of(body);
  const uint32_t     cols  = body.cols;
  std::vector<float> gain  = uses.params ? read_values(memory, body.p_addr, cols, VecFmt::kFp32)
                                         : std::vector<float>();
  std::vector<float> bias  = uses.bias ? read_values(memory, body.b_addr, cols, VecFmt::kFp32)
                                       : std::vector<float>();
  const bool         narrow = body.out_fmt == VecFmt::kFp8 || body.out_fmt == VecFmt::kInt8;
  const uint32_t     osize  = values && narrow ? 4 : vec_out_size(body.out_fmt);

  for (uint32_t row = 0; row < body.rows; row++) {
    const std::vector<float> x =
        read_values(memory, body.x_addr + static_cast<uint64_t>(row) * body.x_stride, cols, body.in_fmt);
    const uint32_t n =
        uses.lengths ? std::min(memory.read_u32(body.len_addr + 4ull * row), cols) : cols;
    const uint64_t      y_row = body.y_addr + static_cast<uint64_t>(row) * body.y_stride;
    std::vector<WideValue> y(cols);

    switch (body.op) {
      case VecOp::kSoftmax: vec_softmax(x.data(), n, cols, body.scale, y.data()); break;
      case VecOp::kSoftmaxBlock: {
        const uint64_t address = body.aux_addr + 16ull * row;
        SoftmaxState   state{bits_float(memory.read_u32(address)), bits_float(memory.read_u32(address + 4)),
                           0.0f, bits_float(memory.read_u32(address + 12))};
        vec_softmax_block(x.data(), n, cols, body.scale, state, y.data());
        memory.write_u32(address, float_bits(canonical(state.m)));
        memory.write_u32(address + 4, float_bits(canonical(state.l)));
        memory.write_u32(address + 8, float_bits(canonical(state.alpha)));
        memory.write_u32(address + 12, float_bits(canonical(state.r)));
        break;
      }
      case VecOp::kRmsNorm: vec_rmsnorm(x.data(), n, cols, body.eps, gain.data(), y.data()); break;
      case VecOp::kLayerNorm:
        vec_layernorm(x.data(), n, cols, body.eps, gain.data(), bias.data(), y.data());
        break;
      case VecOp::kRotary: {
        const uint32_t position = memory.read_u32(body.aux_addr + 4ull * row);
        const uint64_t table = (body.p_addr + static_cast<uint64_t>(position) * 4 * body.head_dim) %
                               kAddressSpan;
        std::vector<float> entries(body.head_dim);
        for (uint32_t i = 0; i < body.head_dim; i++) {
          entries[i] = bits_float(memory.read_u32((table + 4ull * i) % kAddressSpan));
        }
        vec_rotary(x.data(), cols, body.head_dim, entries.data(), y.data());
        break;
      }
      case VecOp::kTopk: {
        std::vector<uint32_t> index(body.topk_k);
        std::vector<float>    weight(body.topk_k);
        vec_topk(x.data(), n, cols, body.scale, body.topk_k, body.topk_all, index.data(), weight.data());
        for (uint32_t rank = 0; rank < body.topk_k; rank++) {
          memory.write_u32(y_row + 8ull * rank, index[rank]);
          memory.write_u32(y_row + 8ull * rank + 4, float_bits(canonical(weight[rank])));
        }
        continue;
      }
      default: {
        std::vector<float> x2;
        if (uses.x2) {
          x2 = read_values(memory, body.x2_addr + static_cast<uint64_t>(row) * body.x2_stride, cols,
                           body.in2_fmt);
        }
        for (uint32_t i = 0; i < n; i++) {
          const float k = body.chan_en ? gain[i] : body.scale;
          switch (body.op) {
            case VecOp::kSilu: y[i] = vec_silu_result(x[i]); break;
            case VecOp::kGelu: y[i] = vec_gelu_result(x[i]); break;
            case VecOp::kDequant: y[i] = vec_product_wide(x[i], k); break;
            case VecOp::kRequant: y[i] = {fp32_mul(x[i], k), WideSide::kExact}; break;
            case VecOp::kAdd: y[i] = vec_add_wide(x[i], x2[i]); break;
            default: y[i] = vec_mul_element(x[i], x2[i], body.act); break;
          }
        }
        break;
      }
    }

    // REQUANT holds FP32 products, encoded without OUT_SCALE
    for (uint32_t i = 0; i < cols; i++) {
      const bool requant = body.op == VecOp::kRequant;
      const bool masked  = i >= n && body.op != VecOp::kRotary;
      uint32_t   code;
      if (masked) {
        code = 0;
      } else if (values && narrow) {
        code = float_bits(requant ? canonical(static_cast<float>(y[i].value))
                                  : vec_output_value(y[i], body.out_fmt, body.out_scale));
      } else if (requant) {
        code = vec_encode_direct(static_cast<float>(y[i].value), body.out_fmt);
      } else {
        code = vec_encode_wide(y[i], body.out_fmt, body.out_scale);
      }
      const uint64_t address = body.y_layout == kVecLayoutRows || values
                                   ? y_row + static_cast<uint64_t>(i) * osize
                                   : vector_entry_address(body, i);
      write_code(memory, address, code, osize);
    }
  }
}

}  // namespace gn
