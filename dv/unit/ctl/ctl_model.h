// ============================================================================
// ctl_model.h : command ring reference model for the control tests
// ============================================================================

#pragma once

#include <algorithm>
#include <cstdint>
#include <map>
#include <vector>

#include "gn_gemm.h"
#include "gn_moe.h"
#include "gn_partition.h"
#include "gn_vector.h"

namespace ctl {

// ============================================================================
// Encodings
// ============================================================================

enum Opcode : uint8_t {
  kNop       = 0x00,
  kGemm      = 0x01,
  kAttention = 0x02,
  kVector    = 0x03,
  kReduce    = 0x04,
  kBroadcast = 0x05,
  kShift     = 0x06,
  kMoe       = 0x07,
  kBarrier   = 0x08,
  kSemaphore = 0x09,
};

enum Status : uint8_t { kOk = 0, kFailed = 1, kAborted = 2, kUnsupported = 3 };

enum ErrCode : uint8_t {
  kErrNone     = 0x00,
  kErrRdSlverr = 0x01,
  kErrWrDecerr = 0x04,
  kErrRdDecerr = 0x02,
  kErrIllegal  = 0x06,
  kErrWatchdog = 0x07,
  kErrThermal  = 0x08,
  kErrPoison   = 0x09,
};

constexpr unsigned kDim  = 32;
constexpr unsigned kMaxK = 16384;

// ============================================================================
// Command slot
// ============================================================================

struct Slot {
  uint64_t word[16] = {};

  uint8_t  opcode() const { return word[0] & 0xff; }
  bool     irq() const { return (word[0] >> 8) & 1; }
  bool     wait_en() const { return (word[0] >> 9) & 1; }
  bool     signal_en() const { return (word[0] >> 10) & 1; }
  unsigned wait_idx() const { return (word[0] >> 16) & 0x1f; }
  unsigned signal_idx() const { return (word[0] >> 24) & 0x1f; }
  unsigned pu_mask() const { return (word[0] >> 32) & 0xffff; }
  unsigned dataflow() const { return (word[0] >> 48) & 3; }
  unsigned policy() const { return (word[0] >> 50) & 7; }
  uint64_t tag() const { return word[1]; }
  uint32_t wait_value() const { return word[2] & 0xffffffffu; }
  uint32_t signal_amount() const { return word[2] >> 32; }
};

inline Slot make_header(uint8_t opcode, uint64_t tag, unsigned pu_mask = 0) {
  Slot slot;
  slot.word[0] = opcode | (uint64_t(pu_mask) << 32);
  slot.word[1] = tag;
  return slot;
}

inline void set_wait(Slot& slot, unsigned idx, uint32_t value) {
  slot.word[0] |= (1ull << 9) | (uint64_t(idx) << 16);
  slot.word[2] = (slot.word[2] & ~0xffffffffull) | value;
}

inline void set_signal(Slot& slot, unsigned idx, uint32_t amount) {
  slot.word[0] |= (1ull << 10) | (uint64_t(idx) << 24);
  slot.word[2] = (slot.word[2] & 0xffffffffull) | (uint64_t(amount) << 32);
}

inline Slot make_gemm(uint64_t tag, unsigned pu_mask, unsigned m, unsigned k, uint32_t n,
                      unsigned policy = 0) {
  Slot slot = make_header(kGemm, tag, pu_mask);
  slot.word[0] |= uint64_t(policy) << 50;
  slot.word[3] = m | (uint64_t(k) << 16) | (uint64_t(n) << 32);
  slot.word[4] = uint64_t(0x3f800000) << 32;
  slot.word[5] = 0x1000;
  slot.word[6] = 0x10000;
  slot.word[7] = 0x2000;
  slot.word[8] = 0x3000;
  slot.word[9] = 0x4000 + (tag & 0xff) * 0x100;
  slot.word[10] = 64 | (uint64_t(4096) << 32);
  slot.word[11] = 64 | (uint64_t(0x3f800000) << 32);
  return slot;
}

inline Slot make_semaphore(uint64_t tag, unsigned op, unsigned idx, uint32_t value,
                           unsigned pu_mask = 0) {
  Slot slot = make_header(kSemaphore, tag, pu_mask);
  slot.word[3] = value | (uint64_t(op) << 32) | (uint64_t(idx) << 38);
  return slot;
}

inline unsigned popcount(unsigned value) { return __builtin_popcount(value); }

// ============================================================================
// Collective bodies (interface specification, sections 9.3 to 9.5)
// ============================================================================

struct Reduce {
  unsigned rows = 1, cols = 8, root = 0, dtype = 0, out_fmt = 0;
  uint32_t scale = 0x3f800000, out_scale = 0x3f800000;
  uint64_t src = 0x10000, dst = 0x40000;
  uint32_t src_stride = 0x2000, dst_stride = 0x1000;
};

struct Broadcast {
  unsigned rows = 1, row_bytes = 64, src_pu = 0;
  uint64_t src = 0x10000, dst = 0x40000;
  uint32_t src_stride = 0x400, dst_stride = 0x400;
};

struct Shift {
  unsigned rows = 1, row_bytes = 64, steps = 1, topo = 0, dir = 0;
  uint64_t src = 0x10000, dst = 0x40000;
  uint32_t src_stride = 0x400, dst_stride = 0x400, dst_step = 0x400;
};

inline Slot make_reduce(uint64_t tag, unsigned pu_mask, const Reduce& body) {
  Slot slot = make_header(kReduce, tag, pu_mask);
  slot.word[3] = body.rows | (uint64_t(body.cols) << 16) | (uint64_t(body.root) << 32) |
                 (uint64_t(body.dtype) << 40) | (uint64_t(body.out_fmt) << 44);
  slot.word[4] = body.scale | (uint64_t(body.out_scale) << 32);
  slot.word[5] = body.src;
  slot.word[6] = body.dst;
  slot.word[7] = body.src_stride | (uint64_t(body.dst_stride) << 32);
  return slot;
}

inline Slot make_broadcast(uint64_t tag, unsigned pu_mask, const Broadcast& body) {
  Slot slot = make_header(kBroadcast, tag, pu_mask);
  slot.word[3] = body.rows | (uint64_t(body.row_bytes) << 16) | (uint64_t(body.src_pu) << 32);
  slot.word[4] = body.src;
  slot.word[5] = body.dst;
  slot.word[6] = body.src_stride | (uint64_t(body.dst_stride) << 32);
  return slot;
}

inline Slot make_shift(uint64_t tag, unsigned pu_mask, const Shift& body) {
  Slot slot = make_header(kShift, tag, pu_mask);
  slot.word[3] = body.rows | (uint64_t(body.row_bytes) << 16) | (uint64_t(body.steps) << 32) |
                 (uint64_t(body.topo) << 36) | (uint64_t(body.dir) << 38);
  slot.word[4] = body.src;
  slot.word[5] = body.dst;
  slot.word[6] = body.src_stride | (uint64_t(body.dst_stride) << 32);
  slot.word[7] = body.dst_step;
  return slot;
}

// Shared work-item fields of a collective, as the PUs must see them
struct CollFields {
  unsigned rows = 0, width = 0, steps = 0, dtype = 0, out_fmt = 0;
  uint32_t scale = 0, out_scale = 0, src = 0, dst = 0, src_stride = 0, dst_stride = 0;
  uint32_t dst_step = 0;
  bool operator==(const CollFields& other) const {
    return rows == other.rows && width == other.width && steps == other.steps &&
           dtype == other.dtype && out_fmt == other.out_fmt && scale == other.scale &&
           out_scale == other.out_scale && src == other.src && dst == other.dst &&
           src_stride == other.src_stride && dst_stride == other.dst_stride &&
           dst_step == other.dst_step;
  }
};

inline bool is_collective(uint8_t opcode) {
  return opcode == kReduce || opcode == kBroadcast || opcode == kShift;
}

inline CollFields coll_fields(const Slot& slot) {
  CollFields fields;
  const uint64_t w3 = slot.word[3];
  fields.rows = w3 & 0xffff;
  fields.width = (w3 >> 16) & 0xffff;
  fields.steps = 1;
  if (slot.opcode() == kReduce) {
    fields.dtype = (w3 >> 40) & 3;
    fields.out_fmt = (w3 >> 44) & 7;
    fields.scale = uint32_t(slot.word[4]);
    fields.out_scale = uint32_t(slot.word[4] >> 32);
    fields.src = uint32_t(slot.word[5]);
    fields.dst = uint32_t(slot.word[6]);
    fields.src_stride = uint32_t(slot.word[7]);
    fields.dst_stride = uint32_t(slot.word[7] >> 32);
  } else {
    fields.src = uint32_t(slot.word[4]);
    fields.dst = uint32_t(slot.word[5]);
    fields.src_stride = uint32_t(slot.word[6]);
    fields.dst_stride = uint32_t(slot.word[6] >> 32);
    if (slot.opcode() == kShift) {
      fields.steps = (w3 >> 32) & 0xf;
      fields.dst_step = uint32_t(slot.word[7]);
    }
  }
  return fields;
}

// Mesh of a build: 4x4 for 16 PUs, one row of two, or the 2x2 of the
// four-PU control testbench
struct Mesh {
  unsigned pus, width;
  std::vector<unsigned> chain;
  explicit Mesh(unsigned num_pu) : pus(num_pu) {
    if (num_pu == 16) {
      width = 4;
      chain = {0, 1, 2, 3, 7, 6, 5, 9, 10, 11, 15, 14, 13, 12, 8, 4};
    } else if (num_pu == 4) {
      width = 2;
      chain = {0, 1, 3, 2};
    } else {
      width = 2;
      chain = {0, 1};
    }
  }
  unsigned rows() const { return pus / width; }
  unsigned position(unsigned pu) const {
    for (unsigned i = 0; i < pus; ++i)
      if (chain[i] == pu) return i;
    return ~0u;
  }
};

// One PU's part of a collective at its own router
enum Role : uint8_t { kIdle, kSource, kForward, kAdd, kCopy, kSink, kAddSink, kLoop };
enum Port : uint8_t { kNone, kNorth, kEast, kSouth, kWest };

struct StreamCfg {
  uint8_t role = kIdle, in = kNone, out = kNone, blocks = 0;
  bool operator==(const StreamCfg& other) const {
    return role == other.role && in == other.in && out == other.out && blocks == other.blocks;
  }
};

struct PuCfg {
  StreamCfg stream[3];
  bool member = false, root = false;
};

inline uint8_t port_between(const Mesh& mesh, unsigned from, unsigned to) {
  const int row_from = from / mesh.width, col_from = from % mesh.width;
  const int row_to = to / mesh.width, col_to = to % mesh.width;
  if (row_from == row_to && col_to == col_from + 1) return kEast;
  if (row_from == row_to && col_to + 1 == col_from) return kWest;
  if (col_from == col_to && row_to == row_from + 1) return kSouth;
  if (col_from == col_to && row_to + 1 == row_from) return kNorth;
  return kNone;
}

// Which directions of a REDUCE hold a chunk, by walking its rows. A chunk is
// the part of a row in one aligned 256-byte range, and row parities repeat
// after two rows.
inline unsigned reduce_halves(const Slot& slot) {
  const CollFields fields = coll_fields(slot);
  unsigned halves = 0;
  const unsigned rows = std::min(fields.rows, 4u);
  for (unsigned r = 0; r < rows; ++r) {
    const uint64_t start = uint64_t(fields.src) + uint64_t(r) * fields.src_stride;
    const uint64_t end = start + 8ull * fields.width;
    for (uint64_t chunk = start & ~255ull; chunk < end; chunk += 256)
      halves |= 1u << ((chunk >> 8) & 1);
  }
  return halves;
}

// Router streams of every PU for a legal collective, from the stream table
// of the Microarchitecture, by walking the paths on the chain
inline std::vector<PuCfg> expect_streams(const Slot& slot, const Mesh& mesh) {
  std::vector<PuCfg> out(mesh.pus);
  const unsigned mask = slot.pu_mask();
  const unsigned p = mesh.pus;
  auto at = [&](unsigned position) -> PuCfg& { return out[mesh.chain[position % p]]; };
  auto next_port = [&](unsigned position) {
    return port_between(mesh, mesh.chain[position % p], mesh.chain[(position + 1) % p]);
  };
  auto prev_port = [&](unsigned position) {
    return port_between(mesh, mesh.chain[position % p], mesh.chain[(position + p - 1) % p]);
  };
  auto is_member = [&](unsigned position) { return (mask >> mesh.chain[position % p]) & 1; };
  for (unsigned pu = 0; pu < p; ++pu) out[pu].member = (mask >> pu) & 1;

  const uint64_t w3 = slot.word[3];
  if (slot.opcode() == kReduce) {
    const unsigned root = (w3 >> 32) & 0xff;
    out[root].root = true;
    const unsigned halves = reduce_halves(slot);
    const unsigned root_pos = mesh.position(root);
    if (__builtin_popcount(mask) == 1) {
      for (unsigned s = 0; s < 2; ++s)
        if ((halves >> s) & 1) out[root].stream[s] = {kLoop, kNone, kNone, 1};
      return out;
    }
    for (unsigned s = 0; s < 2; ++s) {
      if (!((halves >> s) & 1)) continue;
      // stream 0 flows up the positions into ROOT, stream 1 down
      auto step = [&](unsigned position, int by) { return (position + p + by) % p; };
      const int flow = s == 0 ? 1 : -1;
      unsigned head = step(root_pos, flow);
      while (!is_member(head)) head = step(head, flow);
      for (unsigned position = head; position != root_pos; position = step(position, flow)) {
        const uint8_t ahead = s == 0 ? next_port(position) : prev_port(position);
        const uint8_t behind = s == 0 ? prev_port(position) : next_port(position);
        StreamCfg& cfg = at(position).stream[s];
        if (position == head) cfg = {kSource, kNone, ahead, 1};
        else cfg = {uint8_t(is_member(position) ? kAdd : kForward), behind, ahead, 1};
      }
      out[root].stream[s] = {kAddSink, uint8_t(s == 0 ? prev_port(root_pos) : next_port(root_pos)),
                             kNone, 1};
    }
  } else if (slot.opcode() == kBroadcast) {
    const unsigned source = (w3 >> 32) & 0xff;
    out[source].root = true;
    const unsigned source_pos = mesh.position(source);
    int highest = -1, lowest = int(p);
    for (unsigned position = 0; position < p; ++position) {
      if (!is_member(position)) continue;
      highest = std::max(highest, int(position));
      lowest = std::min(lowest, int(position));
    }
    if (highest > int(source_pos)) {
      at(source_pos).stream[0] = {kSource, kNone, next_port(source_pos), 1};
      for (unsigned position = source_pos + 1; position <= unsigned(highest); ++position) {
        uint8_t role = is_member(position) ? kCopy : kForward;
        if (position == unsigned(highest)) role = kSink;
        at(position).stream[0] = {role, prev_port(position),
                                  uint8_t(role == kSink ? kNone : next_port(position)), 1};
      }
    }
    if (lowest < int(source_pos)) {
      at(source_pos).stream[1] = {kSource, kNone, prev_port(source_pos), 1};
      for (int position = int(source_pos) - 1; position >= lowest; --position) {
        uint8_t role = is_member(position) ? kCopy : kForward;
        if (position == lowest) role = kSink;
        at(position).stream[1] = {role, next_port(position),
                                  uint8_t(role == kSink ? kNone : prev_port(position)), 1};
      }
    }
  } else {
    const unsigned steps = (w3 >> 32) & 0xf;
    const unsigned topo = (w3 >> 36) & 3;
    const bool reverse = (w3 >> 38) & 1;
    if (topo == 0) {
      for (unsigned position = 0; position < p; ++position) {
        const uint8_t ahead = reverse ? prev_port(position) : next_port(position);
        const uint8_t behind = reverse ? next_port(position) : prev_port(position);
        if (is_member(position)) {
          at(position).stream[0] = {kSource, kNone, ahead, uint8_t(steps)};
          at(position).stream[1] = {kSink, behind, kNone, uint8_t(steps)};
        } else {
          at(position).stream[0] = {kForward, behind, ahead, uint8_t(steps)};
        }
      }
    } else {
      // group members in DIR 0 order, the wrap hop back along the group
      const unsigned size = topo == 1 ? mesh.width : mesh.rows();
      for (unsigned pu = 0; pu < p; ++pu) {
        const unsigned index = topo == 1 ? pu % mesh.width : pu / mesh.width;
        const unsigned order = reverse ? size - 1 - index : index;
        const unsigned stride = topo == 1 ? 1 : mesh.width;
        const unsigned next_pu = reverse ? pu - stride : pu + stride;
        const unsigned prev_pu = reverse ? pu + stride : pu - stride;
        const uint8_t toward_next = order + 1 < size ? port_between(mesh, pu, next_pu)
                                                     : port_between(mesh, pu, prev_pu);
        const uint8_t from_prev = order > 0 ? port_between(mesh, pu, prev_pu)
                                            : port_between(mesh, pu, next_pu);
        out[pu].stream[0] = {kSource, kNone, toward_next, uint8_t(steps)};
        out[pu].stream[1] = {kSink, from_prev, kNone, uint8_t(steps)};
        if (order > 0 && order + 1 < size)
          out[pu].stream[2] = {kForward, port_between(mesh, pu, next_pu),
                               port_between(mesh, pu, prev_pu), uint8_t(steps)};
      }
    }
  }
  return out;
}

// Legality of a collective body (interface specification, section 6.5)
inline bool collective_illegal(const Slot& slot, unsigned num_pu) {
  const Mesh mesh(num_pu);
  const unsigned all = (1u << num_pu) - 1;
  const unsigned mask = slot.pu_mask();
  const CollFields f = coll_fields(slot);
  const uint64_t w3 = slot.word[3];
  const uint8_t op = slot.opcode();
  auto in_mask = [&](unsigned pu) { return pu < 16 && ((mask >> pu) & 1); };
  bool bad = mask == 0 || (mask & ~all) != 0 || slot.dataflow() != 0 || slot.policy() != 0;
  const uint64_t src = op == kReduce ? slot.word[5] : slot.word[4];
  const uint64_t dst = op == kReduce ? slot.word[6] : slot.word[5];
  bad = bad || f.rows == 0 || (src >> 32) != 0 || (dst >> 32) != 0;
  static const unsigned osize_of[8] = {4, 2, 1, 1, 8, 0, 0, 0};
  const uint64_t w = op == kReduce ? 8ull * f.width : f.width;
  const uint64_t v = op == kReduce ? uint64_t(f.width) * osize_of[f.out_fmt] : f.width;
  if (f.rows != 0) {
    const uint64_t last_src = src + uint64_t(f.rows - 1) * f.src_stride + w - 1;
    uint64_t last_dst = dst + uint64_t(f.rows - 1) * f.dst_stride + v - 1;
    if (op == kShift && f.steps > 0) last_dst += uint64_t(f.steps - 1) * f.dst_step;
    bad = bad || (w && (last_src >> 32) != 0) || (v && (last_dst >> 32) != 0);
  }
  bad = bad || dst % 64 || f.dst_stride % 64 || (op == kShift && f.dst_step % 64);
  if (op == kReduce) {
    bad = bad || f.width == 0 || !in_mask((w3 >> 32) & 0xff) || f.dtype > 1 || f.out_fmt > 4;
    bad = bad || src % 256 || f.src_stride % 256;
    bad = bad || (f.rows > 1 && (f.src_stride < w || f.dst_stride < v));
    bad = bad || ((w3 >> 42) & 3) || (w3 >> 47);
    for (int word = 8; word < 16; ++word) bad = bad || slot.word[word];
  } else {
    bad = bad || src % 64 || f.src_stride % 64 || f.width == 0 || f.width % 8;
    bad = bad || (f.rows > 1 && (f.src_stride < f.width || f.dst_stride < f.width));
  }
  if (op == kBroadcast) {
    bad = bad || !in_mask((w3 >> 32) & 0xff) || (w3 >> 40);
    for (int word = 7; word < 16; ++word) bad = bad || slot.word[word];
  }
  if (op == kShift) {
    const unsigned topo = (w3 >> 36) & 3;
    bad = bad || topo == 3 || (topo != 0 && mask != all);
    const unsigned group = topo == 0 ? popcount(mask) : topo == 1 ? mesh.width : mesh.rows();
    bad = bad || f.steps == 0 || f.steps >= group;
    if (f.steps > 1 && f.rows > 0) {
      const uint64_t span = uint64_t(f.rows - 1) * f.dst_stride + f.width;
      const uint64_t slot_bytes = (uint64_t(f.rows) * ((f.width + 63) / 64 * 64) + 255) / 256 * 256;
      bad = bad || f.dst_step < span || uint64_t(f.steps - 1) * slot_bytes > 65536;
    }
    bad = bad || (w3 >> 39) || (slot.word[7] >> 32);
    for (int word = 8; word < 16; ++word) bad = bad || slot.word[word];
  }
  return bad;
}

// ============================================================================
// Legality, placement and shard width of a slot
// ============================================================================

struct Decoded {
  bool     illegal = false;
  bool     unsupported = false;
  bool     work = false;
  unsigned pu_set = 0;
  uint32_t shard_n = 0;
  unsigned policy = 0;
};

// Reference model configuration of the control testbench
inline gn::Config model_config(unsigned num_pu) {
  gn::Config cfg = gn::config_full();
  cfg.num_pu = num_pu;
  cfg.mesh_width = Mesh(num_pu).width;
  cfg.array_dim = kDim;
  cfg.max_k = kMaxK;
  return cfg;
}

inline gn::CmdSlot model_slot(const Slot& slot) {
  gn::CmdSlot out;
  for (int word = 0; word < 16; ++word) out.words[word] = slot.word[word];
  return out;
}

// ============================================================================
// GEMM placement policy (interface specification, sections 6.5 and 8.5)
// ============================================================================

enum Policy : unsigned { kAuto = 0, kSingle, kOsS, kIsS, kOsSt, kIsSt };

struct MaskGrid {
  bool grid = false;
  unsigned rows = 0, cols = 0;
};

inline MaskGrid mask_grid(unsigned mask, unsigned num_pu) {
  const Mesh mesh(num_pu);
  unsigned row_bits = 0, col_bits = 0;
  for (unsigned pu = 0; pu < num_pu; ++pu) {
    if ((mask >> pu) & 1) {
      row_bits |= 1u << (pu / mesh.width);
      col_bits |= 1u << (pu % mesh.width);
    }
  }
  MaskGrid grid;
  grid.rows = popcount(row_bits);
  grid.cols = popcount(col_bits);
  grid.grid = mask != 0 && popcount(mask) == grid.rows * grid.cols;
  return grid;
}

inline unsigned gemm_root(const Slot& slot) { return slot.word[12] & 0xff; }

// policy of the selection table, kAuto when no row applies
inline unsigned table_policy(const Slot& slot, unsigned num_pu) {
  const unsigned mask = slot.pu_mask();
  const uint64_t p = popcount(mask);
  const uint64_t m = slot.word[3] & 0xffff;
  const uint64_t k = (slot.word[3] >> 16) & 0xffff;
  const uint64_t n = slot.word[3] >> 32;
  const unsigned root = gemm_root(slot);
  const bool root_in = root < num_pu && ((mask >> root) & 1);
  const MaskGrid g = mask_grid(mask, num_pu);
  const bool gather = (slot.word[4] >> 10) & 1;
  if (p == 0) return kAuto;
  if (p == 1) return kSingle;
  if (gather) return kOsS;
  if (n % p == 0 && m * ((k + 63) / 64 * 64) <= 65536) return kOsS;
  if (root_in && k >= p * std::max<uint64_t>(kDim, 8 * m)) return kIsS;
  if (g.grid && n >= g.cols && k >= g.rows && ((n >= k) == (g.cols >= g.rows))) return kOsSt;
  if (g.grid && k >= g.cols && n >= g.rows && ((n >= k) != (g.cols >= g.rows))) return kIsSt;
  if (root_in && k >= p) return kIsS;
  return kAuto;
}


inline Decoded decode(const Slot& slot, unsigned num_pu) {
  Decoded result;
  const uint64_t header = slot.word[0];
  const unsigned all = (1u << num_pu) - 1;
  const bool header_reserved = (header >> 53) != 0 || ((header >> 29) & 7) != 0 ||
                               ((header >> 21) & 7) != 0 || ((header >> 11) & 0x1f) != 0;
  bool body_zero = true;
  for (int word = 3; word < 16; ++word) body_zero = body_zero && slot.word[word] == 0;

  switch (slot.opcode()) {
    case kNop:
    case kBarrier:
      result.illegal = !body_zero;
      result.pu_set = slot.pu_mask() ? (slot.pu_mask() & all) : all;
      break;
    case kSemaphore: {
      bool rest_zero = true;
      for (int word = 4; word < 16; ++word) rest_zero = rest_zero && slot.word[word] == 0;
      const uint64_t body = slot.word[3];
      const unsigned op = (body >> 32) & 3;
      result.illegal = !rest_zero || (body >> 43) != 0 || ((body >> 34) & 0xf) != 0 || op > 1;
      result.pu_set = slot.pu_mask() ? (slot.pu_mask() & all) : all;
      break;
    }
    case kGemm: {
      const unsigned mask = slot.pu_mask();
      const unsigned m = slot.word[3] & 0xffff;
      const unsigned k = (slot.word[3] >> 16) & 0xffff;
      const uint32_t n = slot.word[3] >> 32;
      const uint64_t mode = slot.word[4];
      bool bad = mask == 0 || (mask & ~all) != 0 || m == 0 || m > kDim || k == 0 || k > kMaxK ||
                 n == 0;
      for (int word = 5; word <= 9; ++word) bad = bad || (slot.word[word] >> 32) != 0;
      bad = bad || (slot.word[5] % 64) || (slot.word[6] % 256) || (slot.word[7] % 64) ||
            (slot.word[8] % 64) || (slot.word[9] % 64);
      bad = bad || ((slot.word[10] & 0xffffffff) % 64) || ((slot.word[10] >> 32) % 64) ||
            ((slot.word[11] & 0xffffffff) % 64);
      bad = bad || (mode & 3) > 1 || ((mode >> 11) & 0x1fffff) != 0 || ((mode >> 6) & 3) != 0 ||
            ((mode >> 2) & 3) != 0;
      bad = bad || (slot.word[12] >> 8) != 0;
      for (int word = 13; word < 16; ++word) bad = bad || slot.word[word] != 0;
      bad = bad || slot.dataflow() == 3 || slot.policy() > 5;

      // ROOT and the given policy
      const unsigned parts = popcount(mask);
      const unsigned root = gemm_root(slot);
      const bool root_in = root < num_pu && ((mask >> root) & 1);
      const MaskGrid g = mask_grid(mask, num_pu);
      const unsigned given = slot.policy();
      bad = bad || root >= num_pu;
      bad = bad || (root != 0 && (given == kSingle || given == kOsS || given == kOsSt ||
                                  given == kIsSt));
      if (given == kSingle) bad = bad || parts != 1;
      if (given == kIsS) bad = bad || parts < 2 || !root_in || k < parts;
      if (given == kOsSt) bad = bad || parts < 2 || !g.grid || n < g.cols || k < g.rows;
      if (given == kIsSt) bad = bad || parts < 2 || !g.grid || k < g.cols || n < g.rows;
      const unsigned policy = given != kAuto ? given : table_policy(slot, num_pu);
      bad = bad || policy == kAuto;
      if (policy == kOsS) bad = bad || parts == 0 || (n % parts) != 0;

      // X_STRIDE against the longest K part of a partitioned policy
      const uint64_t x_stride = slot.word[10] & 0xffffffff;
      const unsigned k_parts = policy == kIsS ? parts : policy == kOsSt ? g.rows : g.cols;
      const bool partitioned = policy == kIsS || policy == kOsSt || policy == kIsSt;
      if (partitioned && m > 1 && k_parts) bad = bad || x_stride < (k + k_parts - 1) / k_parts;

      // X_GATHER, whose shapes the reference model decides
      const bool gather = (mode >> 10) & 1;
      bool gather_unsupported = false;
      if (gather) {
        bad = bad || !(given == kAuto || given == kOsS) || parts < 2;
        if (!bad) {
          Slot plain = slot;
          plain.word[12] = 0;
          const gn::GemmPlan plan = gn::plan_gemm(model_config(num_pu), model_slot(plain));
          bad = plan.illegal;
          gather_unsupported = plan.unsupported && plan.reason.rfind("X_GATHER", 0) == 0;
        }
      }
      result.illegal = bad;
      result.unsupported = !bad && (partitioned || gather_unsupported);
      result.work = !bad && !result.unsupported;
      result.pu_set = gather ? all : mask;
      result.policy = policy;
      result.shard_n = policy == kOsS && parts ? n / parts : n;
      break;
    }
    case kReduce:
    case kBroadcast:
    case kShift:
      result.illegal = collective_illegal(slot, num_pu);
      result.work = !result.illegal;
      result.pu_set = all;
      break;
    case kVector: {
      const gn::VectorBody body = gn::vector_decode(slot.word);
      result.illegal = !gn::vector_legal(body, slot.word, uint16_t(slot.pu_mask()), slot.dataflow(),
                                         slot.policy(), num_pu);
      result.work = !result.illegal;
      result.pu_set = slot.pu_mask();
      break;
    }
    case kAttention:
      result.unsupported = true;
      break;
    case kMoe:
      result.illegal = gn::moe_check(model_config(num_pu), model_slot(slot)).illegal;
      result.unsupported = !result.illegal;
      break;
    default:
      result.illegal = true;
      break;
  }
  if (header_reserved) {
    result.illegal = true;
    result.unsupported = false;
    result.work = false;
  }
  return result;
}

// ============================================================================
// Completion record
// ============================================================================

struct Record {
  uint64_t tag = 0;
  uint32_t seq = 0;
  uint8_t  opcode = 0;
  uint8_t  status = 0;
  bool     phase = false;
  uint8_t  err_code = 0;
  uint16_t err_pu_mask = 0;
  uint64_t err_addr = 0;
  uint8_t  reserved = 0;

  static Record parse(const uint8_t* bytes) {
    Record record;
    for (int i = 0; i < 8; ++i) record.tag |= uint64_t(bytes[i]) << (8 * i);
    for (int i = 0; i < 4; ++i) record.seq |= uint32_t(bytes[8 + i]) << (8 * i);
    record.opcode = bytes[12];
    record.status = bytes[13] & 7;
    record.phase = (bytes[13] >> 7) & 1;
    record.err_code = bytes[14];
    record.err_pu_mask = bytes[16] | (bytes[17] << 8);
    for (int i = 0; i < 8; ++i) record.err_addr |= uint64_t(bytes[24 + i]) << (8 * i);
    record.reserved = bytes[15] | bytes[18] | bytes[19] | (bytes[13] & 0x78);
    return record;
  }
};

// ============================================================================
// Expected outcome of a command sequence
// ============================================================================

struct Fault {
  unsigned pu = 0;
  uint8_t  code = kErrRdSlverr;
  uint32_t addr = 0;
  bool     after_cancel = false;  // reported even when the item was cancelled
};

// Commands from the failing one up to the halt head are aborted. The halt
// head is the CMD_HEAD value the test reads once the halt has settled.
struct Outcome {
  uint8_t  status = kOk;
  uint8_t  err_code = 0;
  uint16_t err_pu_mask = 0;
  uint64_t err_addr = 0;
};

inline Outcome expect_outcome(const Slot& slot, unsigned num_pu, bool aborted,
                              const std::map<unsigned, Fault>* faults) {
  Outcome outcome;
  const Decoded decoded = decode(slot, num_pu);
  if (aborted) {
    outcome.status = kAborted;
    return outcome;
  }
  if (decoded.illegal) {
    outcome.status = kFailed;
    outcome.err_code = kErrIllegal;
    return outcome;
  }
  if (decoded.unsupported) {
    outcome.status = kUnsupported;
    return outcome;
  }
  if (faults && !faults->empty()) {
    const Fault& fault = faults->begin()->second;
    outcome.status = kFailed;
    outcome.err_code = fault.code;
    outcome.err_pu_mask = uint16_t(1u << fault.pu);
    outcome.err_addr = fault.addr;
  }
  return outcome;
}

}  // namespace ctl
