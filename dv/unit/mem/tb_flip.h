// ============================================================================
// tb_flip.h : bit error injection into behavioural macro contents
// ============================================================================

#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "verilated_vpi.h"

// Inverts one stored bit of gn_sram_1rw.mem through VPI. Returns false when
// the path or word does not resolve, so the caller can count a failure.
inline bool flip_stored_bit(const std::string& mem_path, unsigned word, unsigned bit) {
  vpiHandle array = vpi_handle_by_name(const_cast<PLI_BYTE8*>(mem_path.c_str()), nullptr);
  if (array == nullptr) return false;
  vpiHandle element = vpi_handle_by_index(array, static_cast<PLI_INT32>(word));
  if (element == nullptr) return false;
  const int width = vpi_get(vpiSize, element);
  if (width <= 0 || static_cast<int>(bit) >= width) return false;

  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(element, &value);
  const int chunks = (width + 31) / 32;
  std::vector<s_vpi_vecval> copy(value.value.vector, value.value.vector + chunks);
  copy[bit / 32].aval ^= (1u << (bit % 32));

  s_vpi_value update;
  update.format = vpiVectorVal;
  update.value.vector = copy.data();
  vpi_put_value(element, &update, nullptr, vpiNoDelay);
  return true;
}
