// ============================================================================
// tb_fields.h : bit-field access on Verilator port types
// ============================================================================

#pragma once

#include <cstdint>

#include "verilated.h"

template <typename Word>
inline void set_field(Word& signal, unsigned lsb, unsigned width, uint64_t value) {
  const uint64_t mask = (width >= 64) ? ~uint64_t{0} : ((uint64_t{1} << width) - 1);
  uint64_t current = static_cast<uint64_t>(signal);
  current = (current & ~(mask << lsb)) | ((value & mask) << lsb);
  signal = static_cast<Word>(current);
}

template <std::size_t Words>
inline void set_field(VlWide<Words>& signal, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; bit++) {
    const unsigned position = lsb + bit;
    const uint32_t mask = 1u << (position % 32);
    if ((value >> bit) & 1) {
      signal[position / 32] |= mask;
    } else {
      signal[position / 32] &= ~mask;
    }
  }
}

template <typename Word>
inline uint64_t get_field(const Word& signal, unsigned lsb, unsigned width) {
  const uint64_t mask = (width >= 64) ? ~uint64_t{0} : ((uint64_t{1} << width) - 1);
  return (static_cast<uint64_t>(signal) >> lsb) & mask;
}

template <std::size_t Words>
inline uint64_t get_field(const VlWide<Words>& signal, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; bit++) {
    const unsigned position = lsb + bit;
    value |= uint64_t{(signal[position / 32] >> (position % 32)) & 1u} << bit;
  }
  return value;
}

// whole 64-bit lanes at 64-bit aligned positions
template <std::size_t Words>
inline void set_lane(VlWide<Words>& signal, unsigned lane, uint64_t value) {
  signal[2 * lane] = static_cast<uint32_t>(value);
  signal[2 * lane + 1] = static_cast<uint32_t>(value >> 32);
}

template <std::size_t Words>
inline uint64_t get_lane(const VlWide<Words>& signal, unsigned lane) {
  return uint64_t{signal[2 * lane]} | (uint64_t{signal[2 * lane + 1]} << 32);
}
