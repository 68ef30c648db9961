// ============================================================================
// gn_memory.cpp : sparse byte memory of one PU
// ============================================================================

#include "gn_memory.h"

namespace gn {

uint8_t SparseMemory::background(uint64_t address) const {
  uint64_t hash = (address ^ (static_cast<uint64_t>(salt_) << 40)) * 0x9E3779B97F4A7C15ull;
  hash ^= hash >> 29;
  hash *= 0xBF58476D1CE4E5B9ull;
  hash ^= hash >> 32;
  return static_cast<uint8_t>(hash);
}

const SparseMemory::Page* SparseMemory::find(uint64_t page) const {
  // a copied memory must not use the cache of its source
  if (page != cached_number_ || cached_owner_ != this) {
    const auto found = pages_.find(page);
    cached_owner_    = this;
    cached_number_   = page;
    cached_page_     = found == pages_.end() ? nullptr : &found->second;
  }
  return cached_page_;
}

uint8_t SparseMemory::read(uint64_t address) const {
  const Page* page = find(address / kPageBytes);
  if (page == nullptr) {
    return background(address);
  }
  return page->bytes[address % kPageBytes];
}

void SparseMemory::write(uint64_t address, uint8_t value) {
  const uint64_t page  = address / kPageBytes;
  auto           found = pages_.find(page);
  if (found == pages_.end()) {
    Page fresh;
    for (uint64_t i = 0; i < kPageBytes; ++i) {
      fresh.bytes[i] = background(page * kPageBytes + i);
    }
    found          = pages_.emplace(page, fresh).first;
    cached_number_ = ~0ull;
  }
  found->second.bytes[address % kPageBytes] = value;
}

void SparseMemory::write_block(uint64_t address, const std::vector<uint8_t>& bytes) {
  for (uint64_t i = 0; i < bytes.size(); ++i) {
    write(address + i, bytes[i]);
  }
}

std::vector<uint8_t> SparseMemory::read_block(uint64_t address, uint64_t count) const {
  std::vector<uint8_t> bytes(count);
  for (uint64_t i = 0; i < count; ++i) {
    bytes[i] = read(address + i);
  }
  return bytes;
}

uint32_t SparseMemory::read_u32(uint64_t address) const {
  uint32_t value = 0;
  for (unsigned i = 0; i < 4; ++i) {
    value |= static_cast<uint32_t>(read(address + i)) << (8 * i);
  }
  return value;
}

void SparseMemory::write_u32(uint64_t address, uint32_t value) {
  for (unsigned i = 0; i < 4; ++i) {
    write(address + i, static_cast<uint8_t>(value >> (8 * i)));
  }
}

std::vector<uint64_t> SparseMemory::pages() const {
  std::vector<uint64_t> list;
  for (const auto& entry : pages_) {
    list.push_back(entry.first);
  }
  return list;
}

bool SparseMemory::page_present(uint64_t page) const {
  return pages_.count(page) != 0;
}

}  // namespace gn
