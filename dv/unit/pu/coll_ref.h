// ============================================================================
// coll_ref.h : collective flit order and REDUCE results
// ============================================================================

#pragma once

#include <cmath>
#include <cstdint>
#include <cstring>
#include <vector>

#include "gemm_ref.h"

namespace coll_ref {

enum Opcode { kReduce = 4, kBroadcast = 5, kShift = 6 };
enum Role { kIdle = 0, kSource, kForward, kAdd, kCopy, kSink, kAddSink, kLoop };
enum { kOutInt64 = 4 };

// one flit of a stream: its row, first 8-byte element and element count
struct Flit {
  int row;
  int col;
  int lanes;
  bool last;
};

struct Block {
  int rows = 1;
  int width = 8;  // COLS for REDUCE, ROW_BYTES otherwise
  uint32_t src_addr = 0;
  uint32_t src_stride = 0;
};

// Flits of one stream in row order. A REDUCE stream carries the chunks (the part of a row in
// one aligned 256-byte range) whose address bit 8 equals the stream number; BROADCAST and
// SHIFT streams carry every 64-byte beat of the block.
inline std::vector<Flit> stream_flits(const Block& b, bool reduce, int stream) {
  std::vector<Flit> flits;
  const int elements = reduce ? b.width : b.width / 8;
  for (int row = 0; row < b.rows; row++) {
    for (int col = 0; col < elements; col += 8) {
      uint64_t addr = (uint64_t)b.src_addr + (uint64_t)row * b.src_stride + 8ull * col;
      if (reduce && (int)((addr >> 8) & 1) != stream) continue;
      flits.push_back(Flit{row, col, std::min(8, elements - col), false});
    }
  }
  if (!flits.empty()) flits.back().last = true;
  return flits;
}

inline int out_size(int ofmt) { return ofmt == kOutInt64 ? 8 : gemm_ref::out_size(ofmt); }

// steps 1, 2 and 4 of the epilogue on one sum, or the sum itself for INT64
inline void reduce_element(int64_t sum, int dtype, uint32_t scale, int ofmt, uint32_t out_scale,
                           uint8_t* dst) {
  if (ofmt == kOutInt64) {
    std::memcpy(dst, &sum, 8);
    return;
  }
  long double exact = (long double)sum;
  if (dtype == gemm_ref::kFp8) exact = std::ldexp(exact, -18);
  float f0 = (float)exact;
  float f1 = f0 * gemm_ref::bits_float(scale);
  gemm_ref::convert(f1, ofmt, gemm_ref::bits_float(out_scale), dst);
}

}  // namespace coll_ref
