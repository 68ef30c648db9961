// ============================================================================
// gn_collective.cpp : REDUCE, BROADCAST and SHIFT reference model
// ============================================================================

#include "gn_collective.h"

#include <algorithm>

#include "gn_fp.h"

namespace gn {

namespace {

constexpr uint64_t kBeatBytes     = 64;
constexpr uint64_t kChunkBytes    = 256;
constexpr uint64_t kLaneBytes     = 8;
constexpr uint64_t kAddressLimit  = 1ull << 32;
constexpr uint64_t kStagingBytes  = 65536;
constexpr uint64_t kPortLimit     = 64;
constexpr uint64_t kHopCycles     = 4;
constexpr uint64_t kEntryCycles   = 64;
constexpr uint64_t kLocalCycles   = 48;
constexpr uint64_t kRetireCycles  = 64;
constexpr uint64_t kShiftPassOver = 16;

uint64_t field(uint64_t word, unsigned lsb, unsigned width) {
  const uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  return (word >> lsb) & mask;
}

void put(uint64_t& word, unsigned lsb, unsigned width, uint64_t value) {
  const uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  word = (word & ~(mask << lsb)) | ((value & mask) << lsb);
}

bool member(uint16_t mask, unsigned pu) {
  return ((mask >> pu) & 1u) != 0;
}

// One burst per row piece inside an aligned 256-byte range, on the port of
// address bit 8.
void count_bursts(uint64_t start, uint64_t bytes, uint64_t per_port[2]) {
  uint64_t address = start;
  while (address < start + bytes) {
    const uint64_t next = std::min(start + bytes, round_up(address + 1, kChunkBytes));
    ++per_port[(address >> 8) & 1u];
    address = next;
  }
}

bool overlaps(const std::vector<Range>& ranges, const Range& range) {
  for (const Range& other : ranges) {
    if (range.begin < other.end && other.begin < range.end) {
      return true;
    }
  }
  return false;
}

}  // namespace

// ============================================================================
// Encodings
// ============================================================================

bool is_collective(uint8_t opcode) {
  return opcode == kOpReduce || opcode == kOpBroadcast || opcode == kOpShift;
}

unsigned reduce_out_size(uint8_t out_fmt) {
  return out_fmt == kOutInt64 ? 8 : out_size(out_fmt);
}

CmdSlot encode_reduce(const Header& header, const ReduceArgs& args) {
  CmdSlot slot = encode_header(header);
  put(slot.words[3], 0, 16, args.rows);
  put(slot.words[3], 16, 16, args.cols);
  put(slot.words[3], 32, 8, args.root);
  put(slot.words[3], 40, 2, args.dtype);
  put(slot.words[3], 44, 3, args.out_fmt);
  put(slot.words[4], 0, 32, args.scale);
  put(slot.words[4], 32, 32, args.out_scale);
  slot.words[5] = args.src_addr;
  slot.words[6] = args.dst_addr;
  put(slot.words[7], 0, 32, args.src_stride);
  put(slot.words[7], 32, 32, args.dst_stride);
  return slot;
}

CmdSlot encode_broadcast(const Header& header, const BroadcastArgs& args) {
  CmdSlot slot = encode_header(header);
  put(slot.words[3], 0, 16, args.rows);
  put(slot.words[3], 16, 16, args.row_bytes);
  put(slot.words[3], 32, 8, args.src_pu);
  slot.words[4] = args.src_addr;
  slot.words[5] = args.dst_addr;
  put(slot.words[6], 0, 32, args.src_stride);
  put(slot.words[6], 32, 32, args.dst_stride);
  return slot;
}

CmdSlot encode_shift(const Header& header, const ShiftArgs& args) {
  CmdSlot slot = encode_header(header);
  put(slot.words[3], 0, 16, args.rows);
  put(slot.words[3], 16, 16, args.row_bytes);
  put(slot.words[3], 32, 4, args.steps);
  put(slot.words[3], 36, 2, args.topo);
  put(slot.words[3], 38, 1, args.reverse);
  slot.words[4] = args.src_addr;
  slot.words[5] = args.dst_addr;
  put(slot.words[6], 0, 32, args.src_stride);
  put(slot.words[6], 32, 32, args.dst_stride);
  put(slot.words[7], 0, 32, args.dst_step);
  return slot;
}

ReduceArgs decode_reduce(const CmdSlot& slot) {
  ReduceArgs args;
  args.rows       = static_cast<uint32_t>(field(slot.words[3], 0, 16));
  args.cols       = static_cast<uint32_t>(field(slot.words[3], 16, 16));
  args.root       = static_cast<unsigned>(field(slot.words[3], 32, 8));
  args.dtype      = static_cast<uint8_t>(field(slot.words[3], 40, 2));
  args.out_fmt    = static_cast<uint8_t>(field(slot.words[3], 44, 3));
  args.scale      = static_cast<uint32_t>(field(slot.words[4], 0, 32));
  args.out_scale  = static_cast<uint32_t>(field(slot.words[4], 32, 32));
  args.src_addr   = slot.words[5];
  args.dst_addr   = slot.words[6];
  args.src_stride = static_cast<uint32_t>(field(slot.words[7], 0, 32));
  args.dst_stride = static_cast<uint32_t>(field(slot.words[7], 32, 32));
  return args;
}

BroadcastArgs decode_broadcast(const CmdSlot& slot) {
  BroadcastArgs args;
  args.rows       = static_cast<uint32_t>(field(slot.words[3], 0, 16));
  args.row_bytes  = static_cast<uint32_t>(field(slot.words[3], 16, 16));
  args.src_pu     = static_cast<unsigned>(field(slot.words[3], 32, 8));
  args.src_addr   = slot.words[4];
  args.dst_addr   = slot.words[5];
  args.src_stride = static_cast<uint32_t>(field(slot.words[6], 0, 32));
  args.dst_stride = static_cast<uint32_t>(field(slot.words[6], 32, 32));
  return args;
}

ShiftArgs decode_shift(const CmdSlot& slot) {
  ShiftArgs args;
  args.rows       = static_cast<uint32_t>(field(slot.words[3], 0, 16));
  args.row_bytes  = static_cast<uint32_t>(field(slot.words[3], 16, 16));
  args.steps      = static_cast<unsigned>(field(slot.words[3], 32, 4));
  args.topo       = static_cast<uint8_t>(field(slot.words[3], 36, 2));
  args.reverse    = field(slot.words[3], 38, 1) != 0;
  args.src_addr   = slot.words[4];
  args.dst_addr   = slot.words[5];
  args.src_stride = static_cast<uint32_t>(field(slot.words[6], 0, 32));
  args.dst_stride = static_cast<uint32_t>(field(slot.words[6], 32, 32));
  args.dst_step   = static_cast<uint32_t>(field(slot.words[7], 0, 32));
  return args;
}

// ============================================================================
// Topology
// ============================================================================

std::vector<unsigned> chain_order(const Config& cfg) {
  if (cfg.num_pu == 16 && cfg.mesh_width == 4) {
    return {0, 1, 2, 3, 7, 6, 5, 9, 10, 11, 15, 14, 13, 12, 8, 4};
  }
  std::vector<unsigned> order;
  for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
    order.push_back(pu);
  }
  return order;
}

std::vector<std::vector<unsigned>> shift_groups(const Config& cfg, uint16_t pu_mask, const ShiftArgs& args) {
  std::vector<std::vector<unsigned>> groups;
  const unsigned width  = cfg.mesh_width;
  const unsigned height = cfg.num_pu / width;
  if (args.topo == kTopoChain) {
    std::vector<unsigned> group;
    for (unsigned pu : chain_order(cfg)) {
      if (member(pu_mask, pu)) {
        group.push_back(pu);
      }
    }
    groups.push_back(group);
  } else if (args.topo == kTopoRows) {
    for (unsigned row = 0; row < height; ++row) {
      std::vector<unsigned> group;
      for (unsigned column = 0; column < width; ++column) {
        group.push_back(row * width + column);
      }
      groups.push_back(group);
    }
  } else {
    for (unsigned column = 0; column < width; ++column) {
      std::vector<unsigned> group;
      for (unsigned row = 0; row < height; ++row) {
        group.push_back(row * width + column);
      }
      groups.push_back(group);
    }
  }
  if (args.reverse) {
    for (auto& group : groups) {
      std::reverse(group.begin(), group.end());
    }
  }
  return groups;
}

// ============================================================================
// Plan, legality and bound
// ============================================================================

CollectivePlan plan_collective(const Config& cfg, const CmdSlot& slot, const Latency& latency) {
  CollectivePlan plan;
  const Header   header = decode_header(slot);
  const unsigned count  = cfg.num_pu;
  plan.reads.resize(count);
  plan.sources.resize(count);
  plan.writes.resize(count);
  plan.members = header.pu_mask;

  auto illegal = [&](const char* reason) {
    plan.illegal = true;
    plan.reason  = reason;
    return plan;
  };

  // reserved body fields
  const uint64_t body = slot.words[3];
  unsigned       first_reserved_word = 8;
  if (header.opcode == kOpReduce) {
    if (field(body, 42, 2) != 0 || field(body, 47, 17) != 0) {
      return illegal("reserved body bits");
    }
  } else if (header.opcode == kOpBroadcast) {
    first_reserved_word = 7;
    if (field(body, 40, 24) != 0) {
      return illegal("reserved body bits");
    }
  } else {
    if (field(body, 39, 25) != 0 || field(slot.words[7], 32, 32) != 0) {
      return illegal("reserved body bits");
    }
  }
  for (unsigned w = first_reserved_word; w < 16; ++w) {
    if (slot.words[w] != 0) {
      return illegal("reserved word");
    }
  }

  // header
  const uint32_t valid_pus = (1u << count) - 1u;
  if (header.pu_mask == 0 || (header.pu_mask & ~valid_pus) != 0) {
    return illegal("pu mask");
  }
  if (header.dataflow != 0 || header.policy != 0) {
    return illegal("dataflow or policy");
  }

  // common operand fields
  uint32_t rows;
  uint64_t src_addr, dst_addr, src_stride, dst_stride, src_width, dst_width;
  uint64_t dst_extra = 0;
  if (header.opcode == kOpReduce) {
    const ReduceArgs args = decode_reduce(slot);
    rows       = args.rows;
    src_addr   = args.src_addr;
    dst_addr   = args.dst_addr;
    src_stride = args.src_stride;
    dst_stride = args.dst_stride;
    src_width  = kLaneBytes * args.cols;
    dst_width  = uint64_t{args.cols} * reduce_out_size(args.out_fmt);
  } else if (header.opcode == kOpBroadcast) {
    const BroadcastArgs args = decode_broadcast(slot);
    rows       = args.rows;
    src_addr   = args.src_addr;
    dst_addr   = args.dst_addr;
    src_stride = args.src_stride;
    dst_stride = args.dst_stride;
    src_width  = args.row_bytes;
    dst_width  = args.row_bytes;
  } else {
    const ShiftArgs args = decode_shift(slot);
    rows       = args.rows;
    src_addr   = args.src_addr;
    dst_addr   = args.dst_addr;
    src_stride = args.src_stride;
    dst_stride = args.dst_stride;
    src_width  = args.row_bytes;
    dst_width  = args.row_bytes;
    dst_extra  = args.steps == 0 ? 0 : uint64_t{args.steps - 1} * args.dst_step;
  }
  if (rows == 0) {
    return illegal("ROWS");
  }
  if ((src_addr >> 32) != 0 || (dst_addr >> 32) != 0) {
    return illegal("address above bit 31");
  }
  const bool widths_known = src_width != 0 && dst_width != 0;
  if (widths_known && (src_addr + uint64_t{rows - 1} * src_stride + src_width - 1 >= kAddressLimit ||
                       dst_addr + uint64_t{rows - 1} * dst_stride + dst_width - 1 + dst_extra >= kAddressLimit)) {
    return illegal("byte at or above 2^32");
  }
  if (dst_addr % kBeatBytes != 0 || dst_stride % kBeatBytes != 0) {
    return illegal("destination alignment");
  }

  // per command
  CollectiveTerms& terms = plan.terms;
  uint64_t         per_port[2] = {0, 0};
  if (header.opcode == kOpReduce) {
    const ReduceArgs args = decode_reduce(slot);
    if (args.cols == 0) {
      return illegal("COLS");
    }
    if (args.root >= count || !member(header.pu_mask, args.root)) {
      return illegal("ROOT");
    }
    if (args.dtype > kFp8 || args.out_fmt > kOutInt64) {
      return illegal("DTYPE or OUT_FMT");
    }
    if (args.src_addr % kChunkBytes != 0 || args.src_stride % kChunkBytes != 0) {
      return illegal("source alignment");
    }
    const uint64_t osize = reduce_out_size(args.out_fmt);
    if (args.rows > 1 && (args.src_stride < kLaneBytes * args.cols || args.dst_stride < args.cols * osize)) {
      return illegal("stride below the row");
    }
    for (uint32_t r = 0; r < args.rows; ++r) {
      const uint64_t row = args.src_addr + uint64_t{r} * args.src_stride;
      const uint64_t out = args.dst_addr + uint64_t{r} * args.dst_stride;
      for (unsigned pu = 0; pu < count; ++pu) {
        if (member(header.pu_mask, pu)) {
          plan.reads[pu].push_back({row, row + round_up(kLaneBytes * args.cols, kBeatBytes)});
          plan.sources[pu].push_back({row, row + kLaneBytes * args.cols});
        }
      }
      plan.writes[args.root].push_back({out, out + args.cols * osize});
      for (uint64_t chunk = 0; 32 * chunk < args.cols; ++chunk) {
        const uint64_t elements = std::min<uint64_t>(32, args.cols - 32 * chunk);
        const uint64_t address  = row + chunk * kChunkBytes;
        const uint64_t flits    = ceil_div(elements, 8);
        ((address >> 8) & 1u ? terms.f1 : terms.f0) += flits;
        ++per_port[(address >> 8) & 1u];
        terms.wb += ceil_div(elements * osize, kBeatBytes);
      }
    }
    terms.fd    = count >= 3 ? std::max(terms.f0, terms.f1) : terms.f0 + terms.f1;
    terms.hops  = count - 1;
  } else {
    // BROADCAST and SHIFT share their row rules
    const bool     shift     = header.opcode == kOpShift;
    const uint32_t row_bytes = shift ? decode_shift(slot).row_bytes : decode_broadcast(slot).row_bytes;
    if (src_addr % kBeatBytes != 0 || src_stride % kBeatBytes != 0) {
      return illegal("source alignment");
    }
    if (row_bytes == 0 || row_bytes % kLaneBytes != 0) {
      return illegal("ROW_BYTES");
    }
    if (rows > 1 && (src_stride < row_bytes || dst_stride < row_bytes)) {
      return illegal("stride below the row");
    }
    terms.flits = uint64_t{rows} * ceil_div(row_bytes, kBeatBytes);

    if (!shift) {
      const BroadcastArgs args = decode_broadcast(slot);
      if (args.src_pu >= count || !member(header.pu_mask, args.src_pu)) {
        return illegal("SRC_PU");
      }
      const bool own_copy = !(args.dst_addr == args.src_addr && args.dst_stride == args.src_stride);
      for (uint32_t r = 0; r < rows; ++r) {
        const uint64_t row = args.src_addr + uint64_t{r} * args.src_stride;
        const uint64_t out = args.dst_addr + uint64_t{r} * args.dst_stride;
        plan.reads[args.src_pu].push_back({row, row + round_up(row_bytes, kBeatBytes)});
        plan.sources[args.src_pu].push_back({row, row + row_bytes});
        count_bursts(row, row_bytes, per_port);
        for (unsigned pu = 0; pu < count; ++pu) {
          if (member(header.pu_mask, pu) && (pu != args.src_pu || own_copy)) {
            plan.writes[pu].push_back({out, out + row_bytes});
          }
        }
      }
      terms.hops = count - 1;
    } else {
      const ShiftArgs args = decode_shift(slot);
      if (args.topo > kTopoColumns) {
        return illegal("TOPO");
      }
      if (args.topo != kTopoChain && header.pu_mask != valid_pus) {
        return illegal("mesh SHIFT without every PU");
      }
      if (args.dst_step % kBeatBytes != 0) {
        return illegal("DST_STEP alignment");
      }
      const auto groups = shift_groups(cfg, header.pu_mask, args);
      for (const auto& group : groups) {
        if (args.steps == 0 || args.steps >= group.size()) {
          return illegal("STEPS");
        }
      }
      if (args.steps > 1) {
        const uint64_t span    = uint64_t{rows - 1} * args.dst_stride + row_bytes;
        const uint64_t staging = uint64_t{args.steps - 1} *
                                 round_up(uint64_t{rows} * round_up(row_bytes, kBeatBytes), kChunkBytes);
        if (args.dst_step < span || staging > kStagingBytes) {
          return illegal("DST_STEP or staging");
        }
      }
      for (uint32_t r = 0; r < rows; ++r) {
        const uint64_t row = args.src_addr + uint64_t{r} * args.src_stride;
        count_bursts(row, row_bytes, per_port);
        for (const auto& group : groups) {
          for (unsigned pu : group) {
            plan.reads[pu].push_back({row, row + round_up(row_bytes, kBeatBytes)});
            plan.sources[pu].push_back({row, row + row_bytes});
            for (unsigned step = 1; step <= args.steps; ++step) {
              const uint64_t out = args.dst_addr + uint64_t{step - 1} * args.dst_step + uint64_t{r} * args.dst_stride;
              plan.writes[pu].push_back({out, out + row_bytes});
            }
          }
        }
      }

      // longest hop count between neighbours of a group
      if (args.topo == kTopoChain) {
        const std::vector<unsigned> order = chain_order(cfg);
        std::vector<unsigned>       position(count);
        for (unsigned index = 0; index < count; ++index) {
          position[order[index]] = index;
        }
        const auto& group = groups.front();
        for (size_t i = 0; i < group.size(); ++i) {
          const unsigned here = position[group[i]];
          const unsigned next = position[group[(i + 1) % group.size()]];
          const unsigned hops = args.reverse ? (here + count - next) % count : (next + count - here) % count;
          terms.hs            = std::max<uint64_t>(terms.hs, hops);
        }
      } else {
        terms.hs = groups.front().size() - 1;
      }
      terms.hops = terms.hs;
    }
  }

  // stream terms and the bound of section 12.1
  terms.bursts = std::max(per_port[0], per_port[1]);
  terms.tr     = ceil_div(terms.bursts, kPortLimit) * (latency.read + 1);
  if (header.opcode == kOpReduce) {
    terms.stream = std::max({terms.fd, terms.wb, terms.tr});
  } else if (header.opcode == kOpBroadcast) {
    terms.stream = std::max(terms.flits, terms.tr);
  } else {
    const uint64_t pass  = kHopCycles * terms.hs + kShiftPassOver;
    const unsigned steps = decode_shift(slot).steps;
    terms.stream         = std::max({terms.flits, terms.tr, pass}) + uint64_t{steps - 1} * std::max(terms.flits, pass);
  }
  terms.bound = kEntryCycles + latency.read + kHopCycles * terms.hops + terms.stream + kLocalCycles +
                latency.response + kRetireCycles;
  return plan;
}

uint16_t poison_receivers(const Config& cfg, const CmdSlot& slot, unsigned failing_pu) {
  const Header header = decode_header(slot);
  uint16_t     mask   = 0;
  if (header.opcode == kOpReduce) {
    mask = static_cast<uint16_t>(1u << decode_reduce(slot).root);
  } else if (header.opcode == kOpBroadcast) {
    if (failing_pu == decode_broadcast(slot).src_pu) {
      mask = header.pu_mask;
    }
  } else {
    const ShiftArgs args = decode_shift(slot);
    for (const auto& group : shift_groups(cfg, header.pu_mask, args)) {
      const auto found = std::find(group.begin(), group.end(), failing_pu);
      if (found == group.end()) {
        continue;
      }
      const size_t index = static_cast<size_t>(found - group.begin());
      for (unsigned step = 1; step <= args.steps; ++step) {
        mask |= static_cast<uint16_t>(1u << group[(index + step) % group.size()]);
      }
    }
  }
  return static_cast<uint16_t>(mask & ~(1u << failing_pu));
}

// ============================================================================
// Results
// ============================================================================

std::vector<uint8_t> reduce_element(const ReduceArgs& args, int64_t sum) {
  if (args.out_fmt == kOutInt64) {
    std::vector<uint8_t> bytes(8);
    for (unsigned i = 0; i < 8; ++i) {
      bytes[i] = static_cast<uint8_t>(static_cast<uint64_t>(sum) >> (8 * i));
    }
    return bytes;
  }
  const int   lsb_exponent = args.dtype == kInt8 ? 0 : -18;
  const float f0           = fp32_from_fixed(sum, lsb_exponent);
  const float f1           = fp32_mul(f0, bits_float(args.scale));
  return encode_output(args.out_fmt, f1, args.out_scale);
}

void execute_collective(const Config& cfg, const CmdSlot& slot, std::vector<SparseMemory>& hbm,
                        std::vector<std::vector<Range>>& unspecified) {
  const Header         header = decode_header(slot);
  const CollectivePlan plan   = plan_collective(cfg, slot, Latency{});
  if (plan.illegal) {
    return;
  }

  // destination bytes, collected before any write
  struct Block {
    unsigned             pu;
    uint64_t             address;
    std::vector<uint8_t> bytes;
  };
  std::vector<Block> blocks;

  if (header.opcode == kOpReduce) {
    const ReduceArgs args  = decode_reduce(slot);
    const unsigned   osize = reduce_out_size(args.out_fmt);
    for (uint32_t r = 0; r < args.rows; ++r) {
      const uint64_t       row = args.src_addr + uint64_t{r} * args.src_stride;
      std::vector<uint8_t> out;
      out.reserve(uint64_t{args.cols} * osize);
      for (uint32_t c = 0; c < args.cols; ++c) {
        uint64_t sum = 0;
        for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
          if (member(header.pu_mask, pu)) {
            const std::vector<uint8_t> lane = hbm[pu].read_block(row + kLaneBytes * c, kLaneBytes);
            uint64_t                   value = 0;
            for (unsigned i = 0; i < kLaneBytes; ++i) {
              value |= uint64_t{lane[i]} << (8 * i);
            }
            sum += value;
          }
        }
        const std::vector<uint8_t> element = reduce_element(args, static_cast<int64_t>(sum));
        out.insert(out.end(), element.begin(), element.end());
      }
      blocks.push_back({args.root, args.dst_addr + uint64_t{r} * args.dst_stride, out});
    }
  } else if (header.opcode == kOpBroadcast) {
    const BroadcastArgs args = decode_broadcast(slot);
    for (uint32_t r = 0; r < args.rows; ++r) {
      const std::vector<uint8_t> row =
          hbm[args.src_pu].read_block(args.src_addr + uint64_t{r} * args.src_stride, args.row_bytes);
      const uint64_t out = args.dst_addr + uint64_t{r} * args.dst_stride;
      for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
        if (overlaps(plan.writes[pu], {out, out + args.row_bytes})) {
          blocks.push_back({pu, out, row});
        }
      }
    }
  } else {
    const ShiftArgs args = decode_shift(slot);
    for (const auto& group : shift_groups(cfg, header.pu_mask, args)) {
      for (size_t index = 0; index < group.size(); ++index) {
        for (unsigned step = 1; step <= args.steps; ++step) {
          const unsigned sender = group[(index + group.size() - step % group.size()) % group.size()];
          for (uint32_t r = 0; r < args.rows; ++r) {
            const std::vector<uint8_t> row =
                hbm[sender].read_block(args.src_addr + uint64_t{r} * args.src_stride, args.row_bytes);
            const uint64_t out =
                args.dst_addr + uint64_t{step - 1} * args.dst_step + uint64_t{r} * args.dst_stride;
            blocks.push_back({group[index], out, row});
          }
        }
      }
    }
  }

  // writes, with the bytes over a source of the same PU left unspecified
  for (const Block& block : blocks) {
    hbm[block.pu].write_block(block.address, block.bytes);
    for (const Range& source : plan.sources[block.pu]) {
      const uint64_t begin = std::max(source.begin, block.address);
      const uint64_t end   = std::min(source.end, block.address + block.bytes.size());
      if (begin < end) {
        unspecified[block.pu].push_back({begin, end});
      }
    }
  }
}

}  // namespace gn
