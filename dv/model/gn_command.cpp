// ============================================================================
// gn_command.cpp : command slots, completion and error records
// ============================================================================

#include "gn_command.h"

#include <algorithm>
#include <cstdio>

namespace gn {

namespace {

uint64_t field(uint64_t word, unsigned lsb, unsigned width) {
  const uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  return (word >> lsb) & mask;
}

void put(uint64_t& word, unsigned lsb, unsigned width, uint64_t value) {
  const uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  word = (word & ~(mask << lsb)) | ((value & mask) << lsb);
}

uint64_t load_le(const uint8_t* bytes, unsigned count) {
  uint64_t value = 0;
  for (unsigned i = 0; i < count; ++i) {
    value |= static_cast<uint64_t>(bytes[i]) << (8 * i);
  }
  return value;
}

void store_le(std::vector<uint8_t>& bytes, unsigned offset, unsigned count, uint64_t value) {
  for (unsigned i = 0; i < count; ++i) {
    bytes[offset + i] = static_cast<uint8_t>(value >> (8 * i));
  }
}

}  // namespace

// ============================================================================
// Configuration
// ============================================================================

Config config_full() {
  return Config{16, 32, 16, 4, 16384, 32, 16, 16, 16384};
}

Config config_dual() {
  return Config{2, 32, 16, 2, 16384, 32, 16, 16, 16384};
}

bool set_features(Config& cfg, const std::string& list, std::string* unknown) {
  size_t start = 0;
  while (start <= list.size()) {
    const size_t      end  = std::min(list.find(',', start), list.size());
    const std::string name = list.substr(start, end - start);
    if (name == "k_tiles") {
      cfg.k_tiles = true;
    } else if (name == "chunked_loads") {
      cfg.chunked_loads = true;
    } else if (name == "policy_table") {
      cfg.policy_table = true;
    } else if (name == "moe_legality") {
      cfg.moe_legality = true;
    } else if (!name.empty()) {
      *unknown = name;
      return false;
    }
    start = end + 1;
  }
  return true;
}

unsigned out_size(uint8_t out_fmt) {
  switch (out_fmt) {
    case kOutFp32: return 4;
    case kOutBf16: return 2;
    default:       return 1;
  }
}

// ============================================================================
// Command slot
// ============================================================================

std::vector<uint8_t> CmdSlot::bytes() const {
  std::vector<uint8_t> out(128);
  for (unsigned w = 0; w < 16; ++w) {
    store_le(out, 8 * w, 8, words[w]);
  }
  return out;
}

CmdSlot encode_header(const Header& header) {
  CmdSlot slot;
  uint64_t& word = slot.words[0];
  put(word, 0, 8, header.opcode);
  put(word, 8, 1, header.irq);
  put(word, 9, 1, header.sem_wait_en);
  put(word, 10, 1, header.sem_signal_en);
  put(word, 16, 5, header.sem_wait_idx);
  put(word, 24, 5, header.sem_signal_idx);
  put(word, 32, 16, header.pu_mask);
  put(word, 48, 2, header.dataflow);
  put(word, 50, 3, header.policy);
  slot.words[1] = header.tag;
  put(slot.words[2], 0, 32, header.sem_wait_value);
  put(slot.words[2], 32, 32, header.sem_signal_amount);
  return slot;
}

CmdSlot encode_gemm(const Header& header, const GemmArgs& gemm) {
  CmdSlot slot = encode_header(header);
  put(slot.words[3], 0, 16, gemm.m);
  put(slot.words[3], 16, 16, gemm.k);
  put(slot.words[3], 32, 32, gemm.n);
  put(slot.words[4], 0, 2, gemm.dtype);
  put(slot.words[4], 4, 2, gemm.out_fmt);
  put(slot.words[4], 8, 1, gemm.residual_en);
  put(slot.words[4], 9, 1, gemm.residual_bf16);
  put(slot.words[4], 10, 1, gemm.x_gather);
  put(slot.words[4], 32, 32, gemm.x_scale);
  slot.words[5] = gemm.x_addr;
  slot.words[6] = gemm.w_addr;
  slot.words[7] = gemm.ws_addr;
  slot.words[8] = gemm.r_addr;
  slot.words[9] = gemm.y_addr;
  put(slot.words[10], 0, 32, gemm.x_stride);
  put(slot.words[10], 32, 32, gemm.y_stride);
  put(slot.words[11], 0, 32, gemm.r_stride);
  put(slot.words[11], 32, 32, gemm.out_scale);
  return slot;
}

CmdSlot encode_semaphore(const Header& header, const SemArgs& sem) {
  CmdSlot slot = encode_header(header);
  put(slot.words[3], 0, 32, sem.value);
  put(slot.words[3], 32, 2, sem.op);
  put(slot.words[3], 38, 5, sem.idx);
  return slot;
}

Header decode_header(const CmdSlot& slot) {
  Header header;
  const uint64_t word = slot.words[0];
  header.opcode            = static_cast<uint8_t>(field(word, 0, 8));
  header.irq               = field(word, 8, 1) != 0;
  header.sem_wait_en       = field(word, 9, 1) != 0;
  header.sem_signal_en     = field(word, 10, 1) != 0;
  header.sem_wait_idx      = static_cast<unsigned>(field(word, 16, 5));
  header.sem_signal_idx    = static_cast<unsigned>(field(word, 24, 5));
  header.pu_mask           = static_cast<uint16_t>(field(word, 32, 16));
  header.dataflow          = static_cast<uint8_t>(field(word, 48, 2));
  header.policy            = static_cast<uint8_t>(field(word, 50, 3));
  header.tag               = slot.words[1];
  header.sem_wait_value    = static_cast<uint32_t>(field(slot.words[2], 0, 32));
  header.sem_signal_amount = static_cast<uint32_t>(field(slot.words[2], 32, 32));
  return header;
}

GemmArgs decode_gemm(const CmdSlot& slot) {
  GemmArgs gemm;
  gemm.m             = static_cast<uint32_t>(field(slot.words[3], 0, 16));
  gemm.k             = static_cast<uint32_t>(field(slot.words[3], 16, 16));
  gemm.n             = static_cast<uint32_t>(field(slot.words[3], 32, 32));
  gemm.dtype         = static_cast<uint8_t>(field(slot.words[4], 0, 2));
  gemm.out_fmt       = static_cast<uint8_t>(field(slot.words[4], 4, 2));
  gemm.residual_en   = field(slot.words[4], 8, 1) != 0;
  gemm.residual_bf16 = field(slot.words[4], 9, 1) != 0;
  gemm.x_gather      = field(slot.words[4], 10, 1) != 0;
  gemm.x_scale       = static_cast<uint32_t>(field(slot.words[4], 32, 32));
  gemm.x_addr        = slot.words[5];
  gemm.w_addr        = slot.words[6];
  gemm.ws_addr       = slot.words[7];
  gemm.r_addr        = slot.words[8];
  gemm.y_addr        = slot.words[9];
  gemm.x_stride      = static_cast<uint32_t>(field(slot.words[10], 0, 32));
  gemm.y_stride      = static_cast<uint32_t>(field(slot.words[10], 32, 32));
  gemm.r_stride      = static_cast<uint32_t>(field(slot.words[11], 0, 32));
  gemm.out_scale     = static_cast<uint32_t>(field(slot.words[11], 32, 32));
  return gemm;
}

SemArgs decode_semaphore(const CmdSlot& slot) {
  SemArgs sem;
  sem.value = static_cast<uint32_t>(field(slot.words[3], 0, 32));
  sem.op    = static_cast<uint8_t>(field(slot.words[3], 32, 2));
  sem.idx   = static_cast<unsigned>(field(slot.words[3], 38, 5));
  return sem;
}

// ============================================================================
// Completion and error records
// ============================================================================

CplRecord CplRecord::unpack(const uint8_t* bytes) {
  CplRecord record;
  record.tag         = load_le(bytes + 0, 8);
  record.seq         = static_cast<uint32_t>(load_le(bytes + 8, 4));
  record.opcode      = bytes[12];
  record.status      = bytes[13] & 0x7u;
  record.flags_rsvd  = (bytes[13] >> 3) & 0xFu;
  record.phase       = (bytes[13] & 0x80u) != 0;
  record.err_code    = bytes[14];
  record.rsvd15      = bytes[15];
  record.err_pu_mask = static_cast<uint16_t>(load_le(bytes + 16, 2));
  record.rsvd18      = static_cast<uint16_t>(load_le(bytes + 18, 2));
  record.cycles      = static_cast<uint32_t>(load_le(bytes + 20, 4));
  record.err_addr    = load_le(bytes + 24, 8);
  return record;
}

std::vector<uint8_t> CplRecord::pack() const {
  std::vector<uint8_t> bytes(32, 0);
  store_le(bytes, 0, 8, tag);
  store_le(bytes, 8, 4, seq);
  bytes[12] = opcode;
  bytes[13] = static_cast<uint8_t>((status & 0x7u) | ((flags_rsvd & 0xFu) << 3) | (phase ? 0x80u : 0u));
  bytes[14] = err_code;
  bytes[15] = rsvd15;
  store_le(bytes, 16, 2, err_pu_mask);
  store_le(bytes, 18, 2, rsvd18);
  store_le(bytes, 20, 4, cycles);
  store_le(bytes, 24, 8, err_addr);
  return bytes;
}

std::string CplRecord::describe() const {
  char text[200];
  std::snprintf(text, sizeof(text),
                "tag=%016llx seq=%u op=%02x status=%u phase=%d err=%02x pu_mask=%04x addr=%llx cycles=%u",
                static_cast<unsigned long long>(tag), seq, opcode, status, phase ? 1 : 0, err_code,
                err_pu_mask, static_cast<unsigned long long>(err_addr), cycles);
  return text;
}

bool same_record(const CplRecord& expected, const CplRecord& observed, std::string* why) {
  std::string text;
  auto compare = [&](const char* name, uint64_t want, uint64_t got) {
    if (want != got) {
      char line[120];
      std::snprintf(line, sizeof(line), " %s expected %llx observed %llx;", name,
                    static_cast<unsigned long long>(want), static_cast<unsigned long long>(got));
      text += line;
    }
  };
  compare("tag", expected.tag, observed.tag);
  compare("seq", expected.seq, observed.seq);
  compare("opcode", expected.opcode, observed.opcode);
  compare("status", expected.status, observed.status);
  compare("phase", expected.phase, observed.phase);
  compare("flags_rsvd", 0, observed.flags_rsvd);
  compare("err_code", expected.err_code, observed.err_code);
  compare("rsvd15", 0, observed.rsvd15);
  compare("err_pu_mask", expected.err_pu_mask, observed.err_pu_mask);
  compare("rsvd18", 0, observed.rsvd18);
  compare("err_addr", expected.err_addr, observed.err_addr);
  if (why != nullptr) {
    *why = text;
  }
  return text.empty();
}

std::string ErrRecord::describe() const {
  char text[160];
  std::snprintf(text, sizeof(text), "code=%02x opcode=%02x pu=%02x seq=%u addr=%llx", code, opcode, pu, seq,
                static_cast<unsigned long long>(addr));
  return text;
}

}  // namespace gn
