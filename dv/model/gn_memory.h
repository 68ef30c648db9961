// ============================================================================
// gn_memory.h : sparse byte memory of one PU
// ============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <vector>

namespace gn {

// Bytes never written read back as a hash of the address, so that padding and
// out-of-bounds reads carry nonzero garbage that a test can notice.
class SparseMemory {
 public:
  static constexpr uint64_t kPageBytes = 4096;

  explicit SparseMemory(uint32_t salt = 0) : salt_(salt) {}

  uint8_t read(uint64_t address) const;
  void    write(uint64_t address, uint8_t value);

  void                 write_block(uint64_t address, const std::vector<uint8_t>& bytes);
  std::vector<uint8_t> read_block(uint64_t address, uint64_t count) const;

  uint32_t read_u32(uint64_t address) const;
  void     write_u32(uint64_t address, uint32_t value);

  uint8_t background(uint64_t address) const;

  // every page that holds written data, for comparisons
  std::vector<uint64_t> pages() const;
  bool                  page_present(uint64_t page) const;

 private:
  struct Page {
    std::array<uint8_t, kPageBytes> bytes;
  };

  const Page* find(uint64_t page) const;

  uint32_t                 salt_;
  std::map<uint64_t, Page> pages_;

  // last page looked up, to avoid a map search per byte
  mutable const SparseMemory* cached_owner_  = nullptr;
  mutable uint64_t            cached_number_ = ~0ull;
  mutable const Page*         cached_page_   = nullptr;
};

}  // namespace gn
