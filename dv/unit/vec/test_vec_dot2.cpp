// ============================================================================
// test_vec_dot2.cpp : exact two-product unit against a fixed-point sum
// ============================================================================

#include <array>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vgn_vec_dot2.h"
#include "verilated.h"

namespace {

// ============================================================================
// Settings
// ============================================================================

constexpr unsigned kLatency       = 11;
constexpr uint64_t kSeed          = 0xD072'5EEDull;
constexpr unsigned kRandomVectors = 400000;
constexpr unsigned kGroupVectors  = 60000;
constexpr unsigned kMaxReports    = 12;
constexpr unsigned kResetCycles   = 3;
constexpr uint64_t kWatchdog      = 8;
constexpr int      kExpMin        = -298;
constexpr int      kExpMax        = 256;

// gn_wide_t: sign, NaN, infinity, zero, 10-bit exponent, 23-bit fraction
constexpr unsigned kFractionBits = 23;
constexpr unsigned kExponentLow  = 23;
constexpr unsigned kZeroBit      = 33;
constexpr unsigned kInfBit       = 34;
constexpr unsigned kNanBit       = 35;
constexpr unsigned kSignBit      = 36;

// gn_vec_side_t
constexpr unsigned kSideExact = 0;
constexpr unsigned kSideAbove = 1;
constexpr unsigned kSideBelow = 2;

uint32_t float_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  return bits;
}

float bits_float(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, sizeof value);
  return value;
}

// ============================================================================
// Wide values
// ============================================================================

struct Wide {
  bool     nan      = false;
  bool     infinite = false;
  bool     zero     = false;
  bool     sign     = false;
  int      exponent = 0;
  uint32_t fraction = 0;
  // the rounding carried into a new binade, not part of the value
  bool     carry    = false;
  // side of the exact value by magnitude, as gn_vec_side_t encodes it
  unsigned side     = kSideExact;

  bool operator==(const Wide& other) const {
    return nan == other.nan && infinite == other.infinite && zero == other.zero && sign == other.sign &&
           exponent == other.exponent && fraction == other.fraction;
  }
  bool finite_nonzero() const { return !nan && !infinite && !zero; }

  std::string text() const {
    char buffer[64];
    if (nan) return "NaN";
    if (infinite) return sign ? "-inf" : "+inf";
    if (zero) return sign ? "-0" : "+0";
    std::snprintf(buffer, sizeof buffer, "%c0x%06x x 2^%d", sign ? '-' : '+', 0x800000u | fraction, exponent - 23);
    return buffer;
  }
};

Wide decode(uint64_t raw) {
  Wide wide;
  wide.fraction = static_cast<uint32_t>(raw & ((1u << kFractionBits) - 1));
  int exponent  = static_cast<int>((raw >> kExponentLow) & 0x3FFu);
  wide.exponent = exponent >= 512 ? exponent - 1024 : exponent;
  wide.zero     = (raw >> kZeroBit) & 1u;
  wide.infinite = (raw >> kInfBit) & 1u;
  wide.nan      = (raw >> kNanBit) & 1u;
  wide.sign     = (raw >> kSignBit) & 1u;
  return wide;
}

// ============================================================================
// Exact sum in fixed point
// ============================================================================

// Both products as signed integers in units of 2^-298, in two's complement
// over 640 bits. Every product of two FP32 values is such an integer below
// 2^555, so the sum is exact and is rounded once from all of its bits.
constexpr unsigned kLimbs     = 20;
constexpr int      kFixedBias = 298;

using Fixed = std::array<uint32_t, kLimbs>;

Fixed fixed_product(uint32_t x, uint32_t y) {
  Fixed          value{};
  const uint32_t x_field = (x >> 23) & 0xFFu;
  const uint32_t y_field = (y >> 23) & 0xFFu;
  const uint64_t x_sig   = (x & 0x7FFFFFu) | (x_field != 0 ? 0x800000u : 0u);
  const uint64_t y_sig   = (y & 0x7FFFFFu) | (y_field != 0 ? 0x800000u : 0u);
  const unsigned place   = std::max(x_field, 1u) + std::max(y_field, 1u) - 2;
  const unsigned __int128 shifted = static_cast<unsigned __int128>(x_sig * y_sig) << (place % 32);
  for (unsigned limb = 0; limb < 3 && place / 32 + limb < kLimbs; limb++) {
    value[place / 32 + limb] = static_cast<uint32_t>(shifted >> (32 * limb));
  }
  return value;
}

Fixed fixed_add(const Fixed& a, const Fixed& b) {
  Fixed    sum{};
  uint64_t carry = 0;
  for (unsigned limb = 0; limb < kLimbs; limb++) {
    const uint64_t total = static_cast<uint64_t>(a[limb]) + b[limb] + carry;
    sum[limb]            = static_cast<uint32_t>(total);
    carry                = total >> 32;
  }
  return sum;
}

Fixed fixed_negate(const Fixed& a) {
  Fixed inverted;
  for (unsigned limb = 0; limb < kLimbs; limb++) inverted[limb] = ~a[limb];
  Fixed one{};
  one[0] = 1;
  return fixed_add(inverted, one);
}

bool fixed_bit(const Fixed& value, int bit) { return (value[bit / 32] >> (bit % 32)) & 1u; }

// The exact value of a x b - c x d, rounded to 24 bits with ties to even.
// Zeros, infinities and NaN follow IEEE 754 on the two terms, which a double
// holds exactly, because a product of two FP32 values has 48 bits and an
// exponent from -298 to 255.
Wide exact_dp(uint32_t a, uint32_t b, uint32_t c, uint32_t d) {
  Wide         wide;
  const double left  = static_cast<double>(bits_float(a)) * static_cast<double>(bits_float(b));
  const double right = -(static_cast<double>(bits_float(c)) * static_cast<double>(bits_float(d)));
  const double sum   = left + right;
  if (std::isnan(sum)) {
    wide.nan = true;
    return wide;
  }
  if (std::isinf(sum)) {
    wide.infinite = true;
    wide.sign     = sum < 0;
    return wide;
  }

  Fixed left_fixed  = fixed_product(a, b);
  Fixed right_fixed = fixed_product(c, d);
  if (left < 0 || (left == 0 && std::signbit(left))) left_fixed = fixed_negate(left_fixed);
  if (right < 0 || (right == 0 && std::signbit(right))) right_fixed = fixed_negate(right_fixed);
  Fixed      total    = fixed_add(left_fixed, right_fixed);
  const bool negative = fixed_bit(total, 32 * kLimbs - 1);
  if (negative) total = fixed_negate(total);

  int top = 32 * kLimbs - 1;
  while (top >= 0 && !fixed_bit(total, top)) top--;
  if (top < 0) {
    wide.zero = true;
    wide.sign = std::signbit(sum);
    return wide;
  }

  uint32_t kept = 0;
  for (int bit = top; bit > top - 24; bit--) kept = 2 * kept + (bit >= 0 && fixed_bit(total, bit) ? 1 : 0);
  bool guard  = top - 24 >= 0 && fixed_bit(total, top - 24);
  bool sticky = false;
  for (int bit = top - 25; bit >= 0 && !sticky; bit--) sticky = fixed_bit(total, bit);
  int exponent = top - kFixedBias;
  const bool up = guard && (sticky || (kept & 1u));
  if (guard || sticky) wide.side = up ? kSideBelow : kSideAbove;
  if (up) kept++;
  if (kept == (1u << 24)) {
    kept = 1u << 23;
    exponent++;
    wide.carry = true;
  }
  wide.sign     = negative;
  wide.exponent = exponent;
  wide.fraction = kept & 0x7FFFFFu;
  return wide;
}

// A value written as +0, -0 or an integer of at most 24 bits times 2^p
bool parse_value(const std::string& text, Wide& wide) {
  wide = Wide{};
  if (text == "+0" || text == "-0") {
    wide.zero = true;
    wide.sign = text[0] == '-';
    return true;
  }
  const size_t power = text.find('p');
  char*        end   = nullptr;
  long long    whole = std::strtoll(text.substr(0, power).c_str(), &end, 10);
  if (*end != '\0' || whole == 0 || std::llabs(whole) >= (1ll << 24)) return false;
  const int shift = power == std::string::npos ? 0 : std::atoi(text.c_str() + power + 1);
  wide.sign       = whole < 0;
  uint32_t value  = static_cast<uint32_t>(std::llabs(whole));
  int      top    = 31;
  while (!((value >> top) & 1u)) top--;
  wide.exponent = top + shift;
  wide.fraction = (value << (23 - top)) & 0x7FFFFFu;
  return true;
}

// ============================================================================
// Operands
// ============================================================================

struct Operands {
  uint32_t a;
  uint32_t b;
  uint32_t c;
  uint32_t d;
};

class Stimulus {
 public:
  explicit Stimulus(uint64_t seed) : rng_(seed) {}

  uint32_t bits32() { return static_cast<uint32_t>(rng_()); }
  unsigned below(unsigned limit) { return static_cast<unsigned>(rng_() % limit); }
  bool     chance(unsigned percent) { return below(100) < percent; }
  uint32_t sign() { return chance(50) ? 0x80000000u : 0u; }

  uint32_t finite(uint32_t low_field, uint32_t high_field) {
    const uint32_t field = low_field + below(high_field - low_field + 1);
    return sign() | (field << 23) | (bits32() & 0x7FFFFFu);
  }

  uint32_t subnormal() {
    const uint32_t fraction = chance(30) ? 1 + below(15) : 1 + below(0x7FFFFF);
    return sign() | fraction;
  }

  // an operand of any exponent class
  uint32_t operand() {
    const unsigned pick = below(100);
    if (pick < 4) return sign();
    if (pick < 14) return subnormal();
    if (pick < 20) return finite(1, 8);
    if (pick < 55) return finite(100, 154);
    if (pick < 72) return finite(0, 254);
    if (pick < 80) return finite(200, 254);
    if (pick < 84) return sign() | (0x7F7FFFFFu - below(4));
    if (pick < 89) return sign() | (finite(1, 254) & 0x7F800000u);
    if (pick < 92) return sign() | 0x7F800000u;
    if (pick < 94) return sign() | 0x7F800000u | (1 + below(0x7FFFFF));
    return bits32();
  }

  std::mt19937_64& rng() { return rng_; }

 private:
  std::mt19937_64 rng_;
};

// ============================================================================
// Coverage of the result classes
// ============================================================================

struct Coverage {
  unsigned nan             = 0;
  unsigned infinite        = 0;
  unsigned positive_zero   = 0;
  unsigned negative_zero   = 0;
  unsigned cancelled       = 0;
  unsigned near_cancelled  = 0;
  unsigned below_fp32      = 0;
  unsigned smallest        = 0;
  unsigned above_fp32      = 0;
  unsigned far_apart       = 0;
  unsigned subnormal_input = 0;
  unsigned carry_round     = 0;
  unsigned side_above      = 0;
  unsigned side_below      = 0;
  unsigned side_exact      = 0;

  static int product_exponent(uint32_t x, uint32_t y) {
    const double product = std::fabs(static_cast<double>(bits_float(x)) * static_cast<double>(bits_float(y)));
    return std::ilogb(product);
  }

  void count(const Operands& in, const Wide& result) {
    if (result.nan) nan++;
    if (result.infinite) infinite++;
    if (result.zero) {
      result.sign ? negative_zero++ : positive_zero++;
      const double left = static_cast<double>(bits_float(in.a)) * static_cast<double>(bits_float(in.b));
      if (left != 0.0) cancelled++;
      return;
    }
    if (!result.finite_nonzero()) return;
    const double left  = static_cast<double>(bits_float(in.a)) * static_cast<double>(bits_float(in.b));
    const double right = static_cast<double>(bits_float(in.c)) * static_cast<double>(bits_float(in.d));
    if (result.exponent < -149) below_fp32++;
    if (result.exponent == kExpMin) smallest++;
    if (result.exponent > 127) above_fp32++;
    if (result.carry) carry_round++;
    if (result.side == kSideAbove) side_above++;
    if (result.side == kSideBelow) side_below++;
    if (result.side == kSideExact) side_exact++;
    if (left != 0.0 && right != 0.0) {
      const int left_exp  = product_exponent(in.a, in.b);
      const int right_exp = product_exponent(in.c, in.d);
      if (result.exponent < std::max(left_exp, right_exp) - 24) near_cancelled++;
      if (std::abs(left_exp - right_exp) >= 3) far_apart++;
    }
    for (uint32_t word : {in.a, in.b, in.c, in.d}) {
      if ((word & 0x7F800000u) == 0 && (word & 0x7FFFFFu) != 0) {
        subnormal_input++;
        break;
      }
    }
  }

  bool complete() const {
    return nan && infinite && positive_zero && negative_zero && cancelled && near_cancelled && below_fp32 &&
           smallest && above_fp32 && far_apart && subnormal_input && carry_round && side_above && side_below &&
           side_exact;
  }

  void print() const {
    std::printf(
        "coverage: NaN %u, inf %u, +0 %u, -0 %u, cancelled %u, near cancellation %u, below FP32 %u, "
        "2^-298 %u, above FP32 %u, far apart %u, subnormal input %u, rounding carry %u, side above %u, "
        "side below %u, side exact %u\n",
        nan, infinite, positive_zero, negative_zero, cancelled, near_cancelled, below_fp32, smallest, above_fp32,
        far_apart, subnormal_input, carry_round, side_above, side_below, side_exact);
  }
};

// ============================================================================
// Bench
// ============================================================================

class Bench {
 public:
  Bench(VerilatedContext* context, Stimulus& stim) : context_(context), dut_(new Vgn_vec_dot2(context)), stim_(stim) {
    reset();
  }
  ~Bench() { dut_->final(); }

  void queue(const Operands& operands) { inputs_.push_back(operands); }

  // Runs until every queued input has left the unit. en_i is high in
  // enable_percent of the cycles and an input is offered in offer_percent.
  unsigned drain(const char* name, unsigned enable_percent, unsigned offer_percent) {
    const unsigned errors_before = errors_;
    const size_t   count         = inputs_.size();
    uint64_t       idle          = 0;
    name_                        = name;
    while (!inputs_.empty() || !flight_.empty()) {
      const bool enable = stim_.chance(enable_percent);
      const bool offer  = !inputs_.empty() && stim_.chance(offer_percent);
      drive(offer ? inputs_.front() : noise(), enable, offer);
      dut_->clk_i = 0;
      dut_->eval();

      if (dut_->valid_o && enable) {
        if (flight_.empty()) {
          report("result without an input");
        } else {
          check(flight_.front());
          flight_.pop_front();
        }
      }
      if (enable && offer) {
        flight_.push_back(Flight{inputs_.front(), edges_});
        inputs_.pop_front();
      }

      dut_->clk_i = 1;
      dut_->eval();
      if (enable) edges_++;
      idle = enable ? 0 : idle + 1;
      if (!flight_.empty() && edges_ > flight_.front().edge + kLatency + kWatchdog) {
        report("watchdog: no result " + std::to_string(kLatency + kWatchdog) + " enabled cycles after its input");
        flight_.clear();
        inputs_.clear();
      }
      if (context_->gotError()) {
        report("an assertion fired");
        context_->gotError(false);
      }
    }
    std::printf("[%s] %zu operand sets, %u errors\n", name, count, errors_ - errors_before);
    return errors_ - errors_before;
  }

  const Coverage& coverage() const { return coverage_; }

 private:
  struct Flight {
    Operands operands;
    uint64_t edge;
  };

  void reset() {
    drive(noise(), false, false);
    dut_->rst_ni = 0;
    for (unsigned i = 0; i < kResetCycles; i++) {
      dut_->clk_i = 0;
      dut_->eval();
      dut_->clk_i = 1;
      dut_->eval();
    }
    dut_->clk_i = 0;
    dut_->eval();
    dut_->rst_ni = 1;
    dut_->eval();
    if (dut_->valid_o) report("valid after reset");
  }

  Operands noise() { return Operands{stim_.bits32(), stim_.bits32(), stim_.bits32(), stim_.bits32()}; }

  void drive(const Operands& operands, bool enable, bool offer) {
    dut_->a_i     = operands.a;
    dut_->b_i     = operands.b;
    dut_->c_i     = operands.c;
    dut_->d_i     = operands.d;
    dut_->en_i    = enable;
    dut_->valid_i = offer;
  }

  void check(const Flight& flight) {
    const Operands& in     = flight.operands;
    const Wide      model  = exact_dp(in.a, in.b, in.c, in.d);
    const Wide      result = decode(dut_->result_o);
    coverage_.count(in, model);
    if (edges_ != flight.edge + kLatency) {
      report("result after " + std::to_string(edges_ - flight.edge) + " enabled cycles, expected " +
             std::to_string(kLatency));
    }
    if (model.finite_nonzero() && (model.exponent < kExpMin || model.exponent > kExpMax)) {
      report("exact result outside the range of dp: " + model.text());
    }
    const unsigned side = dut_->side_o;
    if (!(result == model) || side != model.side) {
      char text[256];
      std::snprintf(text, sizeof text, "dp(%08x, %08x, %08x, %08x): %s side %u, exact %s side %u", in.a, in.b,
                    in.c, in.d, result.text().c_str(), side, model.text().c_str(), model.side);
      report(text);
    }
  }

  void report(const std::string& text) {
    if (errors_++ < kMaxReports) std::printf("[%s] %s\n", name_.c_str(), text.c_str());
  }

  VerilatedContext*             context_;
  std::unique_ptr<Vgn_vec_dot2> dut_;
  Stimulus&                     stim_;
  std::deque<Operands>          inputs_;
  std::deque<Flight>            flight_;
  Coverage                      coverage_;
  uint64_t                      edges_  = 0;
  unsigned                      errors_ = 0;
  std::string                   name_   = "reset";
};

// ============================================================================
// Groups of operands
// ============================================================================

// Directed cases from the case file. A hand-worked result is checked against
// the exact sum first, so a fault of the checker shows as well.
bool directed(Bench& bench, const std::string& path, unsigned& lines) {
  std::ifstream file(path);
  if (!file) {
    std::printf("FAIL: cannot read the case file '%s'\n", path.c_str());
    return false;
  }
  bool        ok = true;
  std::string line;
  unsigned    number = 0;
  while (std::getline(file, line)) {
    number++;
    line = line.substr(0, line.find('#'));
    std::istringstream words(line);
    std::string        word[4];
    if (!(words >> word[0])) continue;
    for (unsigned i = 1; i < 4; i++) words >> word[i];
    Operands in{};
    uint32_t* fields[4] = {&in.a, &in.b, &in.c, &in.d};
    for (unsigned i = 0; i < 4; i++) {
      char* end  = nullptr;
      *fields[i] = static_cast<uint32_t>(std::strtoul(word[i].c_str(), &end, 16));
      if (word[i].empty() || *end != '\0') {
        std::printf("FAIL: case file line %u not understood\n", number);
        return false;
      }
    }
    std::string equals;
    std::string value;
    if (words >> equals) {
      Wide stated;
      if (equals != "=" || !(words >> value) || !parse_value(value, stated)) {
        std::printf("FAIL: case file line %u not understood\n", number);
        return false;
      }
      const Wide exact = exact_dp(in.a, in.b, in.c, in.d);
      if (!(exact == stated)) {
        std::printf("case file line %u: stated %s, exact sum %s\n", number, stated.text().c_str(),
                    exact.text().c_str());
        ok = false;
      }
    }
    bench.queue(in);
    lines++;
  }
  return ok;
}

// every combination of signed zeros, units and the smallest subnormal
void signed_zero_grid(Bench& bench) {
  const uint32_t values[] = {0x00000000u, 0x80000000u, 0x3F800000u, 0xBF800000u, 0x00000001u, 0x80000001u};
  for (uint32_t a : values)
    for (uint32_t b : values)
      for (uint32_t c : values)
        for (uint32_t d : values) bench.queue(Operands{a, b, c, d});
}

// every combination of infinities, NaN, zeros and the range ends
void special_grid(Bench& bench) {
  const uint32_t values[] = {0x00000000u, 0x80000000u, 0x3F800000u, 0xBF800000u, 0x7F800000u, 0xFF800000u,
                             0x7FC00000u, 0xFF800001u, 0x00000001u, 0x7F7FFFFFu, 0xFF7FFFFFu};
  for (uint32_t a : values)
    for (uint32_t b : values)
      for (uint32_t c : values)
        for (uint32_t d : values) bench.queue(Operands{a, b, c, d});
}

void random_classes(Bench& bench, Stimulus& stim, unsigned count) {
  for (unsigned i = 0; i < count; i++) {
    bench.queue(Operands{stim.operand(), stim.operand(), stim.operand(), stim.operand()});
  }
}

// d is a x b / c moved by a few FP32 steps, so the products nearly cancel
void near_cancellation(Bench& bench, Stimulus& stim, unsigned count) {
  for (unsigned i = 0; i < count; i++) {
    const uint32_t low  = i % 4 == 0 ? 0 : 30;
    const uint32_t high = i % 4 == 1 ? 254 : 220;
    Operands       in{stim.finite(low, high), stim.finite(low, high), stim.finite(low, high), 0};
    if (i % 8 == 2) in.c = in.a + stim.below(3) - 1;
    const double quotient = static_cast<double>(bits_float(in.a)) * static_cast<double>(bits_float(in.b)) /
                            static_cast<double>(bits_float(in.c));
    const float  nearest  = static_cast<float>(quotient);
    if (!std::isfinite(nearest) || nearest == 0.0f) continue;
    in.d = float_bits(nearest) + stim.below(7) - 3;
    if (((in.d ^ float_bits(nearest)) & 0xFF800000u) != 0) continue;
    bench.queue(in);
  }
}

// products from 0 to 120 binades apart, the far one on either side
void far_apart(Bench& bench, Stimulus& stim, unsigned count) {
  for (unsigned i = 0; i < count; i++) {
    Operands  in{stim.finite(60, 190), stim.finite(60, 190), stim.finite(60, 190), 0};
    const int apart = static_cast<int>(stim.below(121)) - 60;
    const int field = static_cast<int>((in.a >> 23) & 0xFFu) + static_cast<int>((in.b >> 23) & 0xFFu) -
                      static_cast<int>((in.c >> 23) & 0xFFu) - apart;
    if (field < 0 || field > 254) continue;
    in.d = stim.finite(static_cast<uint32_t>(field), static_cast<uint32_t>(field));
    bench.queue(in);
  }
}

// a x b exactly on a tie at 24 bits, with a second product far below it
void far_ties(Bench& bench, Stimulus& stim, unsigned count) {
  for (unsigned i = 0; i < count; i++) {
    // two odd 13-bit significands whose product has 25 bits
    uint32_t x;
    uint32_t y;
    do {
      x = 0x1000u | stim.below(0x1000) | 1u;
      y = 0x1000u | stim.below(0x1000) | 1u;
    } while (x * y < (1u << 24));
    Operands in{};
    in.a = stim.sign() | ((100 + stim.below(50)) << 23) | ((x << 11) & 0x7FFFFFu);
    in.b = stim.sign() | ((100 + stim.below(50)) << 23) | ((y << 11) & 0x7FFFFFu);
    switch (stim.below(4)) {
      case 0: in.c = stim.subnormal(); break;
      case 1: in.c = stim.finite(1, 60); break;
      case 2: in.c = stim.sign(); break;
      default: in.c = stim.finite(40, 90); break;
    }
    in.d = stim.chance(50) ? stim.subnormal() : stim.finite(1, 80);
    if (stim.chance(50)) {
      std::swap(in.a, in.c);
      std::swap(in.b, in.d);
    }
    bench.queue(in);
  }
}

// subnormal operands, zeros beside them and products of subnormal size
void subnormals(Bench& bench, Stimulus& stim, unsigned count) {
  for (unsigned i = 0; i < count; i++) {
    Operands in{stim.subnormal(), stim.finite(0, 254), stim.subnormal(), stim.finite(0, 254)};
    if (i % 8 == 0) in.b = stim.sign();
    if (i % 8 == 1) in.d = stim.sign();
    if (i % 4 == 2) in.b = stim.finite(0, 130);
    if (i % 4 == 3) in.d = stim.subnormal();
    if (stim.chance(50)) std::swap(in.a, in.b);
    if (stim.chance(50)) std::swap(in.c, in.d);
    bench.queue(in);
  }
}

}  // namespace

// ============================================================================
// Main
// ============================================================================

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  const char*       cases_arg = context->commandArgsPlusMatch("cases=");
  const std::string cases     = cases_arg[0] ? cases_arg + 7 : "";

  Stimulus stim(kSeed);
  unsigned passed = 0;
  unsigned failed = 0;
  auto     score  = [&](const char* name, bool ok) {
    if (ok) {
      passed++;
    } else {
      failed++;
      std::printf("FAIL %s\n", name);
    }
  };

  {
    Bench bench(context.get(), stim);

    unsigned   lines  = 0;
    const bool stated = directed(bench, cases, lines);
    score("directed", bench.drain("directed", 80, 90) == 0 && stated && lines > 0);

    signed_zero_grid(bench);
    score("signed_zero_grid", bench.drain("signed_zero_grid", 75, 85) == 0);

    special_grid(bench);
    score("special_grid", bench.drain("special_grid", 85, 90) == 0);

    random_classes(bench, stim, kRandomVectors);
    score("random_classes", bench.drain("random_classes", 80, 85) == 0);

    near_cancellation(bench, stim, kGroupVectors);
    score("near_cancellation", bench.drain("near_cancellation", 70, 95) == 0);

    far_apart(bench, stim, kGroupVectors);
    score("far_apart", bench.drain("far_apart", 90, 80) == 0);

    far_ties(bench, stim, kGroupVectors);
    score("far_ties", bench.drain("far_ties", 60, 100) == 0);

    subnormals(bench, stim, kGroupVectors);
    score("subnormals", bench.drain("subnormals", 85, 75) == 0);

    // back to back at full rate
    random_classes(bench, stim, 20000);
    score("full_rate", bench.drain("full_rate", 100, 100) == 0);

    bench.coverage().print();
    score("coverage", bench.coverage().complete());
  }

  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? EXIT_SUCCESS : EXIT_FAILURE;
}
