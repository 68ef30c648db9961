// ============================================================================
// gn_collective_dump.cpp : model collective results and bounds as text
// ============================================================================

#include <cmath>
#include <cstdio>
#include <random>
#include <vector>

#include "gn_collective.h"
#include "gn_fp.h"
#include "gn_model.h"

using namespace gn;

namespace {

constexpr uint64_t kSource      = 0x10000;
constexpr uint64_t kDestination = 0x80000;

Model fresh_model(const Config& cfg) {
  Model model(cfg);
  model.cmd_size = 64;
  model.cpl_size = 64;
  return model;
}

Header header_of(uint8_t opcode, uint16_t mask) {
  Header header;
  header.opcode  = opcode;
  header.pu_mask = mask;
  return header;
}

void print_bytes(const std::vector<uint8_t>& bytes) {
  std::printf(" ");
  for (uint8_t value : bytes) {
    std::printf("%02x", value);
  }
}

uint64_t random_partial(std::mt19937_64& random) {
  std::uniform_int_distribution<int>      exponent(0, 51);
  std::uniform_int_distribution<uint64_t> bits;
  const int      width     = exponent(random);
  const uint64_t magnitude = width == 0 ? 0 : (bits(random) >> (64 - width));
  return (bits(random) & 1u) != 0 ? static_cast<uint64_t>(-static_cast<int64_t>(magnitude)) : magnitude;
}

// ============================================================================
// REDUCE sums and conversions
// ============================================================================

// Partials near plus and minus 2^51, at 2^59 and across the wrap, then random.
uint64_t pattern(unsigned column, unsigned index, std::mt19937_64& random) {
  const uint64_t top51 = (1ull << 51) - 1;
  const uint64_t low51 = static_cast<uint64_t>(-(1ll << 51));
  switch (column) {
    case 0: return top51;
    case 1: return low51;
    case 2: return index % 2 == 0 ? top51 : low51;
    case 3: return (1ull << 59) - 1;
    case 4: return static_cast<uint64_t>(-(1ll << 59));
    case 5: return 1ull << 59;
    case 6: return index == 0 ? 0x7FFFFFFFFFFFFFFFull : 1;
    case 7: return index == 0 ? 0x8000000000000000ull : static_cast<uint64_t>(-1ll);
    case 8: return top51 - index;
    case 9: return low51 + index;
    case 10: return index % 3 == 0 ? (1ull << 24) + 1 : 0;
    case 11: return index == 0 ? 3 : 0;
    default: return random_partial(random);
  }
}

void dump_reduce(std::mt19937_64& random, unsigned index, uint16_t mask, unsigned root, uint8_t dtype,
                 uint8_t out_fmt, float scale, float out_scale) {
  const Config cfg   = config_full();
  Model        model = fresh_model(cfg);
  ReduceArgs   args;
  args.rows      = 1;
  args.cols      = 48;
  args.root      = root;
  args.dtype     = dtype;
  args.out_fmt   = out_fmt;
  args.scale     = float_bits(scale);
  args.out_scale = float_bits(out_scale);
  args.src_addr  = kSource;
  args.dst_addr  = kDestination;

  std::printf("reduce %u %04x %u %u %u %08x %08x %u\n", index, mask, root, dtype, out_fmt, args.scale,
              args.out_scale, args.cols);
  unsigned member_index = 0;
  for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
    std::vector<uint8_t> row(8ull * args.cols);
    std::printf("partials %u", pu);
    for (unsigned c = 0; c < args.cols; ++c) {
      const uint64_t value = pattern(c, member_index, random);
      for (unsigned i = 0; i < 8; ++i) {
        row[8ull * c + i] = static_cast<uint8_t>(value >> (8 * i));
      }
      std::printf(" %016llx", static_cast<unsigned long long>(value));
    }
    std::printf("\n");
    model.hbm[pu].write_block(kSource, row);
    member_index += (mask >> pu) & 1u;
  }
  const Outcome outcome = model.execute(encode_reduce(header_of(kOpReduce, mask), args));
  const unsigned osize  = reduce_out_size(out_fmt);
  std::printf("status %u\n", outcome.record.status);
  std::printf("result");
  for (unsigned c = 0; c < args.cols; ++c) {
    print_bytes(model.hbm[root].read_block(kDestination + uint64_t{c} * osize, osize));
  }
  std::printf("\nend\n");
}

// ============================================================================
// BROADCAST and SHIFT placement
// ============================================================================

void dump_move(std::mt19937_64& random, unsigned index, const Config& cfg, const CmdSlot& slot) {
  Model        model  = fresh_model(cfg);
  const Header header = decode_header(slot);
  const bool   shift  = header.opcode == kOpShift;
  uint32_t     rows, row_bytes, src_stride, dst_stride, steps = 1, dst_step = 0;
  uint64_t     src_addr, dst_addr;
  if (shift) {
    const ShiftArgs args = decode_shift(slot);
    rows = args.rows, row_bytes = args.row_bytes, src_stride = args.src_stride, dst_stride = args.dst_stride;
    steps = args.steps, dst_step = args.dst_step, src_addr = args.src_addr, dst_addr = args.dst_addr;
    std::printf("shift %u %u %u %04x %u %u %u %u %u\n", index, cfg.num_pu, cfg.mesh_width, header.pu_mask, rows,
                row_bytes, args.steps, args.topo, args.reverse ? 1 : 0);
  } else {
    const BroadcastArgs args = decode_broadcast(slot);
    rows = args.rows, row_bytes = args.row_bytes, src_stride = args.src_stride, dst_stride = args.dst_stride;
    src_addr = args.src_addr, dst_addr = args.dst_addr;
    std::printf("broadcast %u %u %u %04x %u %u %u %d\n", index, cfg.num_pu, cfg.mesh_width, header.pu_mask, rows,
                row_bytes, args.src_pu, src_addr == dst_addr && src_stride == dst_stride ? 1 : 0);
  }

  std::uniform_int_distribution<int> byte(0, 255);
  for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
    for (uint32_t r = 0; r < rows; ++r) {
      std::vector<uint8_t> row(row_bytes);
      for (auto& value : row) {
        value = static_cast<uint8_t>(byte(random));
      }
      model.hbm[pu].write_block(src_addr + uint64_t{r} * src_stride, row);
      std::printf("src %u %u", pu, r);
      print_bytes(row);
      std::printf("\n");
    }
  }

  // destination and the background of never-written bytes, on every PU
  const Outcome outcome = model.execute(slot);
  std::printf("status %u\n", outcome.record.status);
  for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
    for (uint32_t step = 1; step <= steps; ++step) {
      for (uint32_t r = 0; r < rows; ++r) {
        const uint64_t address = dst_addr + uint64_t{step - 1} * dst_step + uint64_t{r} * dst_stride;
        std::vector<uint8_t> background(row_bytes);
        for (uint32_t i = 0; i < row_bytes; ++i) {
          background[i] = model.hbm[pu].background(address + i);
        }
        std::printf("dst %u %u %u", pu, step, r);
        print_bytes(model.hbm[pu].read_block(address, row_bytes));
        print_bytes(background);
        std::printf("\n");
      }
    }
    unsigned count = 0;
    for (const Range& range : model.writable[pu]) {
      count += static_cast<unsigned>(range.end - range.begin);
    }
    std::printf("written %u %u\n", pu, count);
  }
  std::printf("end\n");
}

CmdSlot broadcast(uint16_t mask, unsigned src_pu, uint32_t rows, uint32_t row_bytes, bool in_place) {
  BroadcastArgs args;
  args.rows       = rows;
  args.row_bytes  = row_bytes;
  args.src_pu     = src_pu;
  args.src_addr   = kSource;
  args.src_stride = static_cast<uint32_t>(round_up(row_bytes, 64) + 64);
  args.dst_addr   = in_place ? kSource : kDestination;
  args.dst_stride = in_place ? args.src_stride : static_cast<uint32_t>(round_up(row_bytes, 64) + 128);
  return encode_broadcast(header_of(kOpBroadcast, mask), args);
}

CmdSlot shift(uint16_t mask, uint32_t rows, uint32_t row_bytes, unsigned steps, uint8_t topo, bool reverse) {
  ShiftArgs args;
  args.rows       = rows;
  args.row_bytes  = row_bytes;
  args.steps      = steps;
  args.topo       = topo;
  args.reverse    = reverse;
  args.src_addr   = kSource;
  args.src_stride = static_cast<uint32_t>(round_up(row_bytes, 64));
  args.dst_addr   = kDestination;
  args.dst_stride = static_cast<uint32_t>(round_up(row_bytes, 64) + 64);
  args.dst_step   = static_cast<uint32_t>(round_up(uint64_t{rows} * args.dst_stride, 64) + 192);
  return encode_shift(header_of(kOpShift, mask), args);
}

// ============================================================================
// Bounds of section 12.1
// ============================================================================

void dump_bound(const Config& cfg, const CmdSlot& slot, unsigned read_latency) {
  const Latency        latency{read_latency, 60};
  const CollectivePlan plan = plan_collective(cfg, slot, latency);
  std::printf("bound %u %u %u", cfg.num_pu, cfg.mesh_width, read_latency);
  for (unsigned w = 0; w < 8; ++w) {
    std::printf(" %016llx", static_cast<unsigned long long>(slot.words[w]));
  }
  std::printf(" %d %llu\n", plan.illegal ? 1 : 0, static_cast<unsigned long long>(plan.terms.bound));
}

}  // namespace

int main() {
  std::mt19937_64 random(0xC011EC7);

  // every OUT_FMT and DTYPE, all members and subsets
  unsigned index = 0;
  for (uint8_t dtype : {kInt8, kFp8}) {
    for (uint8_t out_fmt = kOutFp32; out_fmt <= kOutInt64; ++out_fmt) {
      const unsigned root = (index * 5) % 16;
      dump_reduce(random, index++, 0xFFFF, root, dtype, out_fmt, std::ldexp(1.37f, -40), 3.0f);
      dump_reduce(random, index++, 0x0421, 5, dtype, out_fmt, 1.0f, std::ldexp(1.0f, -45));
    }
  }
  dump_reduce(random, index++, 0x0008, 3, kInt8, kOutFp32, -0.75f, 1.0f);
  dump_reduce(random, index++, 0xFFFF, 0, kFp8, kOutBf16, std::ldexp(1.0f, -120), 1.0f);

  // placement on both mesh sizes
  const Config full = config_full();
  const Config dual = config_dual();
  index             = 0;
  dump_move(random, index++, full, broadcast(0xFFFF, 0, 3, 200, false));
  dump_move(random, index++, full, broadcast(0xFFFF, 4, 2, 72, false));
  dump_move(random, index++, full, broadcast(0xFFFF, 9, 2, 64, true));
  dump_move(random, index++, full, broadcast(0x1211, 9, 1, 8, false));
  dump_move(random, index++, dual, broadcast(0x3, 1, 2, 136, false));
  dump_move(random, index++, full, shift(0xFFFF, 2, 72, 15, kTopoChain, false));
  dump_move(random, index++, full, shift(0xFFFF, 1, 8, 15, kTopoChain, true));
  dump_move(random, index++, full, shift(0x8421, 2, 200, 3, kTopoChain, false));
  dump_move(random, index++, full, shift(0x8421, 1, 64, 2, kTopoChain, true));
  dump_move(random, index++, full, shift(0xFFFF, 2, 16, 3, kTopoRows, false));
  dump_move(random, index++, full, shift(0xFFFF, 1, 16, 2, kTopoColumns, true));
  dump_move(random, index++, dual, shift(0x3, 2, 40, 1, kTopoChain, true));
  dump_move(random, index++, dual, shift(0x3, 1, 24, 1, kTopoRows, false));

  // bounds of assorted shapes
  for (const Config& cfg : {full, dual}) {
    for (unsigned latency : {150u, 200u}) {
      for (uint32_t cols : {1u, 7u, 33u, 100u, 1024u}) {
        for (uint32_t rows : {1u, 8u, 300u}) {
          ReduceArgs args;
          args.rows       = rows;
          args.cols       = cols;
          args.root       = cfg.num_pu - 1;
          args.out_fmt    = static_cast<uint8_t>((rows + cols) % 5);
          args.src_addr   = kSource + 256 * (cols % 2);
          args.dst_addr   = kDestination;
          args.src_stride = static_cast<uint32_t>(round_up(8ull * cols, 256) + 256 * (rows % 2));
          args.dst_stride = static_cast<uint32_t>(round_up(uint64_t{cols} * 8, 64));
          dump_bound(cfg, encode_reduce(header_of(kOpReduce, static_cast<uint16_t>((1u << cfg.num_pu) - 1)), args),
                     latency);
        }
      }
      for (uint32_t row_bytes : {8u, 64u, 200u, 512u, 4096u}) {
        for (uint32_t rows : {1u, 8u, 300u}) {
          const uint16_t every = static_cast<uint16_t>((1u << cfg.num_pu) - 1);
          dump_bound(cfg, broadcast(every, cfg.num_pu - 1, rows, row_bytes, false), latency);
          const unsigned steps = rows * round_up(row_bytes, 64) > 4096 ? 1 : cfg.num_pu - 1;
          dump_bound(cfg, shift(every, rows, row_bytes, steps, kTopoChain, rows % 2 == 1), latency);
          if (cfg.num_pu == 16) {
            dump_bound(cfg, shift(0x8421, rows, row_bytes, 1, kTopoChain, false), latency);
            dump_bound(cfg, shift(every, rows, row_bytes, 1, kTopoColumns, false), latency);
          }
        }
      }
    }
  }
  return 0;
}
