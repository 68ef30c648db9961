// ============================================================================
// gn_attn_run.cpp : runs ATTENTION cases through the reference model
// ============================================================================

#include <cstdint>
#include <fstream>
#include <iostream>
#include <string>
#include <vector>

#include "gn_attention.h"
#include "gn_memory.h"

namespace {

constexpr uint32_t kNumPu        = 16;
constexpr uint32_t kArrayDim     = 32;
constexpr uint32_t kReadLatency  = 150;
constexpr uint32_t kWriteLatency = 60;

template <typename T>
bool read_value(std::istream& in, T& value) {
  return static_cast<bool>(in.read(reinterpret_cast<char*>(&value), sizeof(value)));
}

template <typename T>
void write_value(std::ostream& out, const T& value) {
  out.write(reinterpret_cast<const char*>(&value), sizeof(value));
}

}  // namespace

// Each case is 16 command words, the memory blocks to load and the ranges to
// read back. The output per case is the legality, the cycle bound and the
// bytes of every range after the command.
int main(int argc, char** argv) {
  if (argc != 3) {
    std::cerr << "usage: gn_attn_run cases.bin results.bin\n";
    return 2;
  }
  std::ifstream in(argv[1], std::ios::binary);
  std::ofstream out(argv[2], std::ios::binary);
  uint32_t      cases = 0;
  if (!in || !out || !read_value(in, cases)) {
    std::cerr << "gn_attn_run: cannot open the case or result file\n";
    return 2;
  }

  for (uint32_t index = 0; index < cases; index++) {
    std::vector<uint64_t> words(16);
    for (uint64_t& word : words) {
      read_value(in, word);
    }
    gn::SparseMemory memory(index);
    uint32_t         blocks = 0;
    read_value(in, blocks);
    for (uint32_t block = 0; block < blocks; block++) {
      uint64_t address = 0;
      uint32_t length  = 0;
      read_value(in, address);
      read_value(in, length);
      std::vector<uint8_t> bytes(length);
      in.read(reinterpret_cast<char*>(bytes.data()), length);
      memory.write_block(address, bytes);
    }
    uint32_t ranges = 0;
    read_value(in, ranges);
    std::vector<std::pair<uint64_t, uint32_t>> spans(ranges);
    for (auto& span : spans) {
      read_value(in, span.first);
      read_value(in, span.second);
    }
    if (!in) {
      std::cerr << "gn_attn_run: case " << index << " is truncated\n";
      return 2;
    }

    const gn::AttentionBody body   = gn::attention_decode(words.data());
    const uint16_t          mask   = static_cast<uint16_t>(words[0] >> 32);
    const uint32_t          flow   = static_cast<uint32_t>((words[0] >> 48) & 3);
    const uint32_t          policy = static_cast<uint32_t>((words[0] >> 50) & 7);
    const uint32_t legal = gn::attention_legal(body, words.data(), mask, flow, policy, kNumPu) ? 1 : 0;
    uint64_t       bound = 0;
    if (legal != 0) {
      gn::attention_execute(body, memory);
      bound = gn::attention_bound(body, kArrayDim, kReadLatency, kWriteLatency).total;
    }
    write_value(out, legal);
    write_value(out, bound);
    for (const auto& span : spans) {
      const std::vector<uint8_t> bytes = memory.read_block(span.first, span.second);
      out.write(reinterpret_cast<const char*>(bytes.data()), span.second);
    }
  }
  return out ? 0 : 2;
}
