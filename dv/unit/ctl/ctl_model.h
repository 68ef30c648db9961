// ============================================================================
// ctl_model.h : command ring reference model for the control tests
// ============================================================================

#pragma once

#include <cstdint>
#include <map>
#include <vector>

namespace ctl {

// ============================================================================
// Encodings
// ============================================================================

enum Opcode : uint8_t {
  kNop       = 0x00,
  kGemm      = 0x01,
  kAttention = 0x02,
  kMoe       = 0x07,
  kBarrier   = 0x08,
  kSemaphore = 0x09,
};

enum Status : uint8_t { kOk = 0, kFailed = 1, kAborted = 2, kUnsupported = 3 };

enum ErrCode : uint8_t {
  kErrNone     = 0x00,
  kErrRdSlverr = 0x01,
  kErrWrDecerr = 0x04,
  kErrIllegal  = 0x06,
  kErrWatchdog = 0x07,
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

// ============================================================================
// Legality, placement and shard width of a slot
// ============================================================================

struct Decoded {
  bool     illegal = false;
  bool     unsupported = false;
  bool     work = false;
  unsigned pu_set = 0;
  uint32_t shard_n = 0;
};

inline unsigned popcount(unsigned value) { return __builtin_popcount(value); }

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
      bad = bad || (mode & 3) > 1 || ((mode >> 10) & 0x3fffff) != 0 || ((mode >> 6) & 3) != 0 ||
            ((mode >> 2) & 3) != 0;
      for (int word = 12; word < 16; ++word) bad = bad || slot.word[word] != 0;
      bad = bad || slot.dataflow() == 3 || slot.policy() > 5;
      const unsigned parts = popcount(mask);
      if (slot.policy() == 1 && parts != 1) bad = true;
      const bool split = slot.policy() == 2 || (slot.policy() == 0 && parts > 1);
      if (!bad && split && (n % parts) != 0) bad = true;
      result.illegal = bad;
      result.unsupported = !bad && slot.policy() > 2;
      result.work = !bad && !result.unsupported;
      result.pu_set = mask;
      result.shard_n = split && parts ? n / parts : n;
      break;
    }
    case kAttention:
    case 0x03:
    case 0x04:
    case 0x05:
    case 0x06:
    case kMoe:
      result.unsupported = true;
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
