// ============================================================================
// gn_model_dump.cpp : model conversions and GEMM results as text
// ============================================================================

#include <cmath>
#include <cstdio>
#include <random>
#include <vector>

#include "gn_fp.h"
#include "gn_gemm.h"
#include "gn_model.h"

using namespace gn;

namespace {

// ============================================================================
// FP8 conversions
// ============================================================================

void dump_fp8(std::mt19937_64& random) {
  for (unsigned code = 0; code < 256; ++code) {
    std::printf("fp8_decode %02x %08x\n", code, float_bits(fp8_decode(static_cast<uint8_t>(code))));
  }

  std::vector<uint32_t> values = {0x00000000u, 0x80000000u, 0x7F800000u, 0xFF800000u, 0x7FC00000u,
                                  0xFFC00001u, 0x7F7FFFFFu, 0x00000001u, 0x43E00000u, 0x43E80000u,
                                  0x43E7FFFFu, 0xC3E80000u};

  // midpoints between neighbouring codes and their neighbours
  for (unsigned code = 0; code < 0x7E; ++code) {
    const float low  = fp8_decode(static_cast<uint8_t>(code));
    const float high = fp8_decode(static_cast<uint8_t>(code + 1));
    const uint32_t middle = float_bits((low + high) / 2);
    for (uint32_t bits : {middle - 1, middle, middle + 1}) {
      values.push_back(bits);
      values.push_back(bits | 0x80000000u);
    }
  }

  // random values across and beyond the FP8 range
  std::uniform_int_distribution<int>      exponent(-14, 10);
  std::uniform_int_distribution<uint32_t> mantissa(0, 0x7FFFFF);
  std::uniform_int_distribution<uint32_t> sign(0, 1);
  for (unsigned i = 0; i < 20000; ++i) {
    const uint32_t biased = static_cast<uint32_t>(exponent(random) + 127);
    values.push_back((sign(random) << 31) | (biased << 23) | mantissa(random));
  }
  for (uint32_t bits : values) {
    std::printf("fp8_encode %08x %02x\n", bits, fp8_encode(bits_float(bits)));
  }
}

// ============================================================================
// GEMM results
// ============================================================================

struct Case {
  uint32_t m;
  uint32_t k;
  uint32_t n;
  uint8_t  dtype;
  uint8_t  out_fmt;
  bool     residual_en;
  bool     residual_bf16;
};

float random_scale(std::mt19937_64& random, int low, int high) {
  std::uniform_int_distribution<int>      exponent(low, high);
  std::uniform_int_distribution<uint32_t> mantissa(0, 0x7FFFFF);
  std::uniform_int_distribution<uint32_t> sign(0, 1);
  const uint32_t biased = static_cast<uint32_t>(exponent(random) + 127);
  return bits_float((sign(random) << 31) | (biased << 23) | mantissa(random));
}

void dump_gemm(std::mt19937_64& random, const Case& c, unsigned index) {
  GemmArgs args;
  args.m             = c.m;
  args.k             = c.k;
  args.n             = c.n;
  args.dtype         = c.dtype;
  args.out_fmt       = c.out_fmt;
  args.residual_en   = c.residual_en;
  args.residual_bf16 = c.residual_bf16;
  args.x_addr        = 0x10000;
  args.w_addr        = 0x20000;
  args.ws_addr       = 0x30000;
  args.r_addr        = 0x40000;
  args.y_addr        = 0x50000;
  args.x_stride      = static_cast<uint32_t>(round_up(c.k, 64));
  args.y_stride      = static_cast<uint32_t>(round_up(c.n * out_size(c.out_fmt), 64));
  args.r_stride      = static_cast<uint32_t>(round_up(c.n * 4, 64));
  args.x_scale       = float_bits(random_scale(random, c.dtype == kInt8 ? -12 : -4, c.dtype == kInt8 ? -6 : 0));
  args.out_scale     = float_bits(random_scale(random, c.out_fmt == kOutInt8 ? 0 : -4, 4));

  SparseMemory                       memory(99);
  std::uniform_int_distribution<int> byte(0, 255);
  std::vector<uint8_t>               x(uint64_t{c.m} * c.k);
  std::vector<uint8_t>               w(uint64_t{c.k} * c.n);
  for (auto& value : x) {
    value = static_cast<uint8_t>(byte(random));
  }
  for (auto& value : w) {
    value = static_cast<uint8_t>(byte(random));
  }
  for (uint32_t m = 0; m < c.m; ++m) {
    memory.write_block(args.x_addr + uint64_t{m} * args.x_stride,
                       std::vector<uint8_t>(x.begin() + m * c.k, x.begin() + (m + 1) * c.k));
  }
  WorkItem item{0, 0, c.n, kDfOs};
  store_weights(memory, args.w_addr, 32, kDfOs, c.k, c.n, w);
  std::vector<uint32_t> scales(c.n);
  for (uint32_t n = 0; n < c.n; ++n) {
    scales[n] = float_bits(random_scale(random, -8, -2));
    memory.write_u32(args.ws_addr + 4ull * n, scales[n]);
  }
  std::vector<uint32_t> residual(uint64_t{c.m} * c.n);
  for (uint32_t m = 0; m < c.m; ++m) {
    for (uint32_t n = 0; n < c.n; ++n) {
      const uint32_t bits = float_bits(random_scale(random, -4, 6));
      const uint64_t row  = args.r_addr + uint64_t{m} * args.r_stride;
      if (c.residual_bf16) {
        residual[m * c.n + n] = bits >> 16;
        memory.write(row + 2ull * n, static_cast<uint8_t>(bits >> 16));
        memory.write(row + 2ull * n + 1, static_cast<uint8_t>(bits >> 24));
      } else {
        residual[m * c.n + n] = bits;
        memory.write_u32(row + 4ull * n, bits);
      }
    }
  }
  execute_gemm(args, 32, item, memory);

  std::printf("gemm %u %u %u %u %u %u %u %u %08x %08x\n", index, c.m, c.k, c.n, c.dtype, c.out_fmt,
              c.residual_en ? 1 : 0, c.residual_bf16 ? 1 : 0, args.x_scale, args.out_scale);
  for (uint32_t m = 0; m < c.m; ++m) {
    std::printf("x");
    for (uint32_t k = 0; k < c.k; ++k) {
      std::printf(" %02x", x[m * c.k + k]);
    }
    std::printf("\n");
  }
  for (uint32_t k = 0; k < c.k; ++k) {
    std::printf("w");
    for (uint32_t n = 0; n < c.n; ++n) {
      std::printf(" %02x", w[k * c.n + n]);
    }
    std::printf("\n");
  }
  std::printf("ws");
  for (uint32_t n = 0; n < c.n; ++n) {
    std::printf(" %08x", scales[n]);
  }
  std::printf("\n");
  for (uint32_t m = 0; m < c.m; ++m) {
    std::printf("r");
    for (uint32_t n = 0; n < c.n; ++n) {
      std::printf(" %08x", residual[m * c.n + n]);
    }
    std::printf("\n");
  }
  const unsigned size = out_size(c.out_fmt);
  for (uint32_t m = 0; m < c.m; ++m) {
    std::printf("y");
    const uint64_t row = args.y_addr + uint64_t{m} * args.y_stride;
    for (uint32_t n = 0; n < c.n; ++n) {
      uint32_t value = 0;
      for (unsigned i = 0; i < size; ++i) {
        value |= static_cast<uint32_t>(memory.read(row + n * size + i)) << (8 * i);
      }
      std::printf(" %0*x", size * 2, value);
    }
    std::printf("\n");
  }
  std::printf("end\n");
}

}  // namespace

int main() {
  std::mt19937_64 random(20261220);
  dump_fp8(random);
  const std::vector<Case> cases = {
      {1, 70, 40, kInt8, kOutFp32, false, false}, {8, 96, 33, kInt8, kOutBf16, true, false},
      {8, 64, 48, kInt8, kOutInt8, false, false}, {3, 45, 20, kInt8, kOutFp8, true, true},
      {1, 70, 40, kFp8, kOutFp32, false, false},  {8, 96, 33, kFp8, kOutBf16, true, true},
      {16, 40, 24, kFp8, kOutFp8, false, false},  {5, 130, 17, kFp8, kOutInt8, true, false},
  };
  for (unsigned i = 0; i < cases.size(); ++i) {
    dump_gemm(random, cases[i], i);
  }
  return 0;
}
