// ============================================================================
// gn_vec_run.cpp : runs VECTOR cases through the reference model
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <fstream>
#include <iostream>
#include <string>
#include <vector>

#include "gn_fp.h"
#include "gn_memory.h"
#include "gn_vector.h"

namespace {

constexpr uint32_t kNumPu       = 16;
constexpr uint32_t kReadLatency = 150;
constexpr uint32_t kWriteLatency = 60;

template <typename T>
bool read_value(std::istream& in, T& value) {
  return static_cast<bool>(in.read(reinterpret_cast<char*>(&value), sizeof(value)));
}

template <typename T>
void write_value(std::ostream& out, const T& value) {
  out.write(reinterpret_cast<const char*>(&value), sizeof(value));
}

// EXP, RECIP and RSQRT of each FP32 input, for the special-function sweep
int run_functions(const char* input_path, const char* output_path) {
  std::ifstream in(input_path, std::ios::binary);
  std::ofstream out(output_path, std::ios::binary);
  uint32_t      count = 0;
  if (!in || !out || !read_value(in, count)) {
    std::cerr << "gn_vec_run: cannot open the input or output file\n";
    return 2;
  }
  for (uint32_t index = 0; index < count; index++) {
    uint32_t bits = 0;
    if (!read_value(in, bits)) {
      std::cerr << "gn_vec_run: input " << index << " is missing\n";
      return 2;
    }
    const float x = gn::bits_float(bits);
    write_value(out, gn::float_bits(gn::vec_exp(x)));
    write_value(out, gn::float_bits(gn::vec_recip(x)));
    write_value(out, gn::float_bits(gn::vec_rsqrt(x)));
  }
  return out ? 0 : 2;
}

// FP32 of each 64-bit lane value times 2^exponent, for the converter check
int run_fixed(const char* input_path, const char* output_path) {
  std::ifstream in(input_path, std::ios::binary);
  std::ofstream out(output_path, std::ios::binary);
  uint32_t      count = 0;
  if (!in || !out || !read_value(in, count)) {
    std::cerr << "gn_vec_run: cannot open the input or output file\n";
    return 2;
  }
  for (uint32_t index = 0; index < count; index++) {
    int64_t value    = 0;
    int32_t exponent = 0;
    if (!read_value(in, value) || !read_value(in, exponent)) {
      std::cerr << "gn_vec_run: input " << index << " is missing\n";
      return 2;
    }
    write_value(out, gn::float_bits(gn::fp32_from_fixed(value, exponent)));
  }
  return out ? 0 : 2;
}

}  // namespace

// Each case is 16 command words, the memory blocks to load and the ranges to
// read back. The output per case is the legality, the cycle bound and the
// bytes of every range after the command. With --values an FP8 or INT8 Y
// holds the FP32 value of each code instead, four bytes per element.
int main(int argc, char** argv) {
  if (argc == 4 && std::string(argv[1]) == "--functions") {
    return run_functions(argv[2], argv[3]);
  }
  if (argc == 4 && std::string(argv[1]) == "--fixed") {
    return run_fixed(argv[2], argv[3]);
  }
  const bool values = argc == 4 && std::string(argv[1]) == "--values";
  if (argc != 3 && !values) {
    std::cerr << "usage: gn_vec_run [--values] cases.bin results.bin | --functions|--fixed inputs.bin outputs.bin\n";
    return 2;
  }
  std::ifstream in(argv[argc - 2], std::ios::binary);
  std::ofstream out(argv[argc - 1], std::ios::binary);
  uint32_t      cases = 0;
  if (!in || !out || !read_value(in, cases)) {
    std::cerr << "gn_vec_run: cannot open the case or result file\n";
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
      std::cerr << "gn_vec_run: case " << index << " is truncated\n";
      return 2;
    }

    const gn::VectorBody body   = gn::vector_decode(words.data());
    const uint16_t       mask   = static_cast<uint16_t>(words[0] >> 32);
    const uint32_t       flow   = static_cast<uint32_t>((words[0] >> 48) & 3);
    const uint32_t       policy = static_cast<uint32_t>((words[0] >> 50) & 7);
    const uint32_t legal = gn::vector_legal(body, words.data(), mask, flow, policy, kNumPu) ? 1 : 0;
    uint64_t       bound = 0;
    if (legal != 0) {
      gn::vector_execute(body, memory, values);
      bound = gn::vector_bound(body, kReadLatency, kWriteLatency);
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
