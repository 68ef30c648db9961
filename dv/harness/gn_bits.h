// ============================================================================
// gn_bits.h : wide port vectors and gn_pkg struct layouts
// ============================================================================

#pragma once

#include <algorithm>
#include <cstdint>
#include <initializer_list>
#include <type_traits>
#include <vector>

#include "verilated.h"

namespace gn {

// ============================================================================
// Bit vector
// ============================================================================

struct Field {
  unsigned lsb;
  unsigned width;
};

class Bits {
 public:
  explicit Bits(unsigned width = 0) : width_(width), words_((width + 31) / 32, 0) {}

  unsigned width() const { return width_; }

  // Fields are read and written a 32-bit word at a time, because the harness
  // moves every port's payload through these calls on every cycle.
  uint64_t get(unsigned lsb, unsigned width) const {
    uint64_t value = 0;
    unsigned done  = 0;
    while (done < width) {
      const unsigned bit   = lsb + done;
      const unsigned shift = bit % 32;
      const unsigned take  = std::min(32u - shift, width - done);
      const uint32_t mask  = take == 32 ? ~0u : ((1u << take) - 1u);
      value |= static_cast<uint64_t>((words_[bit / 32] >> shift) & mask) << done;
      done += take;
    }
    return value;
  }

  void set(unsigned lsb, unsigned width, uint64_t value) {
    unsigned done = 0;
    while (done < width) {
      const unsigned bit   = lsb + done;
      const unsigned shift = bit % 32;
      const unsigned take  = std::min(32u - shift, width - done);
      const uint32_t mask  = (take == 32 ? ~0u : ((1u << take) - 1u)) << shift;
      const uint32_t part  = static_cast<uint32_t>(value >> done) << shift;
      words_[bit / 32]     = (words_[bit / 32] & ~mask) | (part & mask);
      done += take;
    }
  }

  uint64_t get(const Field& field, unsigned base = 0) const { return get(base + field.lsb, field.width); }
  void     set(const Field& field, uint64_t value, unsigned base = 0) { set(base + field.lsb, field.width, value); }

  // byte i of a wide data field at bits [lsb + 8i +: 8]
  void get_bytes(unsigned lsb, unsigned count, uint8_t* out) const {
    for (unsigned i = 0; i < count; ++i) {
      out[i] = static_cast<uint8_t>(get(lsb + 8 * i, 8));
    }
  }

  void set_bytes(unsigned lsb, unsigned count, const uint8_t* in) {
    for (unsigned i = 0; i < count; ++i) {
      set(lsb + 8 * i, 8, in[i]);
    }
  }

  bool same(const Bits& other, unsigned lsb, unsigned width) const {
    for (unsigned offset = 0; offset < width; offset += 64) {
      const unsigned chunk = width - offset < 64 ? width - offset : 64;
      if (get(lsb + offset, chunk) != other.get(lsb + offset, chunk)) {
        return false;
      }
    }
    return true;
  }

  void clear() {
    for (auto& word : words_) {
      word = 0;
    }
  }

  // ==========================================================================
  // Verilated port access
  // ==========================================================================

  template <std::size_t N>
  void load(const VlWide<N>& port) {
    for (std::size_t i = 0; i < N && i < words_.size(); ++i) {
      words_[i] = port[i];
    }
  }

  template <std::size_t N>
  void store(VlWide<N>& port) const {
    for (std::size_t i = 0; i < N && i < words_.size(); ++i) {
      port[i] = words_[i];
    }
  }

  template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
  void load(const T& port) {
    const uint64_t value = static_cast<uint64_t>(port);
    words_[0]            = static_cast<uint32_t>(value);
    if (words_.size() > 1) {
      words_[1] = static_cast<uint32_t>(value >> 32);
    }
  }

  template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
  void store(T& port) const {
    uint64_t value = words_[0];
    if (words_.size() > 1) {
      value |= static_cast<uint64_t>(words_[1]) << 32;
    }
    port = static_cast<T>(value);
  }

 private:
  unsigned              width_;
  std::vector<uint32_t> words_;
};

// Packed structs list fields MSB first, so the last field sits at bit 0.
inline std::vector<Field> pack_msb_first(std::initializer_list<unsigned> widths) {
  std::vector<Field> fields(widths.size());
  unsigned           lsb   = 0;
  std::size_t        index = widths.size();
  for (auto width = widths.end(); width != widths.begin();) {
    --width;
    --index;
    fields[index] = Field{lsb, *width};
    lsb += *width;
  }
  return fields;
}

inline unsigned packed_width(const std::vector<Field>& fields) {
  return fields.empty() ? 0 : fields.front().lsb + fields.front().width;
}

// ============================================================================
// gn_pkg layouts
// ============================================================================

// gn_hbm_ax_t, gn_host_ax_t and gn_msi_ax_t differ in the ID width only
struct AxLayout {
  Field    id, addr, len, size, burst, lock, cache, prot, qos;
  unsigned width;

  explicit AxLayout(unsigned id_bits) {
    const auto f = pack_msb_first({id_bits, 64, 8, 3, 2, 1, 4, 3, 4});
    id = f[0], addr = f[1], len = f[2], size = f[3], burst = f[4];
    lock = f[5], cache = f[6], prot = f[7], qos = f[8];
    width = packed_width(f);
  }
};

// read data with ID, data, resp, last
struct RLayout {
  Field    id, data, resp, last;
  unsigned width;

  RLayout(unsigned id_bits, unsigned data_bits) {
    const auto f = pack_msb_first({id_bits, data_bits, 2, 1});
    id = f[0], data = f[1], resp = f[2], last = f[3];
    width = packed_width(f);
  }
};

struct WLayout {
  Field    data, strb, last;
  unsigned width;

  explicit WLayout(unsigned data_bits) {
    const auto f = pack_msb_first({data_bits, data_bits / 8, 1});
    data = f[0], strb = f[1], last = f[2];
    width = packed_width(f);
  }
};

struct BLayout {
  Field    id, resp;
  unsigned width;

  explicit BLayout(unsigned id_bits) {
    const auto f = pack_msb_first({id_bits, 2});
    id = f[0], resp = f[1];
    width = packed_width(f);
  }
};

// gn_hbm_rd_req_t and gn_hbm_rd_rsp_t
struct HbmRdLayout {
  AxLayout ax{6};
  RLayout  r{6, 512};
  Field    req_ar, req_ar_valid, req_r_ready;
  Field    rsp_ar_ready, rsp_r, rsp_r_valid;
  unsigned req_width, rsp_width;

  HbmRdLayout() {
    const auto q = pack_msb_first({ax.width, 1, 1});
    req_ar = q[0], req_ar_valid = q[1], req_r_ready = q[2];
    req_width    = packed_width(q);
    const auto s = pack_msb_first({1, r.width, 1});
    rsp_ar_ready = s[0], rsp_r = s[1], rsp_r_valid = s[2];
    rsp_width = packed_width(s);
  }
};

// gn_hbm_wr_req_t and gn_hbm_wr_rsp_t
struct HbmWrLayout {
  AxLayout ax{6};
  WLayout  w{512};
  BLayout  b{6};
  Field    req_aw, req_aw_valid, req_w, req_w_valid, req_b_ready;
  Field    rsp_aw_ready, rsp_w_ready, rsp_b, rsp_b_valid;
  unsigned req_width, rsp_width;

  HbmWrLayout() {
    const auto q = pack_msb_first({ax.width, 1, w.width, 1, 1});
    req_aw = q[0], req_aw_valid = q[1], req_w = q[2], req_w_valid = q[3], req_b_ready = q[4];
    req_width    = packed_width(q);
    const auto s = pack_msb_first({1, 1, b.width, 1});
    rsp_aw_ready = s[0], rsp_w_ready = s[1], rsp_b = s[2], rsp_b_valid = s[3];
    rsp_width = packed_width(s);
  }
};

// gn_host_req_t and gn_host_rsp_t
struct HostLayout {
  AxLayout ax{8};
  WLayout  w{512};
  BLayout  b{8};
  RLayout  r{8, 512};
  Field    req_aw, req_aw_valid, req_w, req_w_valid, req_b_ready, req_ar, req_ar_valid, req_r_ready;
  Field    rsp_aw_ready, rsp_w_ready, rsp_b, rsp_b_valid, rsp_ar_ready, rsp_r, rsp_r_valid;
  unsigned req_width, rsp_width;

  HostLayout() {
    const auto q = pack_msb_first({ax.width, 1, w.width, 1, 1, ax.width, 1, 1});
    req_aw = q[0], req_aw_valid = q[1], req_w = q[2], req_w_valid = q[3];
    req_b_ready = q[4], req_ar = q[5], req_ar_valid = q[6], req_r_ready = q[7];
    req_width    = packed_width(q);
    const auto s = pack_msb_first({1, 1, b.width, 1, 1, r.width, 1});
    rsp_aw_ready = s[0], rsp_w_ready = s[1], rsp_b = s[2], rsp_b_valid = s[3];
    rsp_ar_ready = s[4], rsp_r = s[5], rsp_r_valid = s[6];
    rsp_width = packed_width(s);
  }
};

// gn_msi_req_t and gn_msi_rsp_t
struct MsiLayout {
  AxLayout ax{4};
  WLayout  w{32};
  BLayout  b{4};
  Field    req_aw, req_aw_valid, req_w, req_w_valid, req_b_ready;
  Field    rsp_aw_ready, rsp_w_ready, rsp_b, rsp_b_valid;
  unsigned req_width, rsp_width;

  MsiLayout() {
    const auto q = pack_msb_first({ax.width, 1, w.width, 1, 1});
    req_aw = q[0], req_aw_valid = q[1], req_w = q[2], req_w_valid = q[3], req_b_ready = q[4];
    req_width    = packed_width(q);
    const auto s = pack_msb_first({1, 1, b.width, 1});
    rsp_aw_ready = s[0], rsp_w_ready = s[1], rsp_b = s[2], rsp_b_valid = s[3];
    rsp_width = packed_width(s);
  }
};

// gn_apb_req_t and gn_apb_rsp_t
struct ApbLayout {
  Field    paddr, psel, penable, pwrite, pwdata, pstrb, pprot;
  Field    pready, prdata, pslverr;
  unsigned req_width, rsp_width;

  ApbLayout() {
    const auto q = pack_msb_first({16, 1, 1, 1, 32, 4, 3});
    paddr = q[0], psel = q[1], penable = q[2], pwrite = q[3], pwdata = q[4], pstrb = q[5], pprot = q[6];
    req_width    = packed_width(q);
    const auto s = pack_msb_first({1, 32, 1});
    pready = s[0], prdata = s[1], pslverr = s[2];
    rsp_width = packed_width(s);
  }
};

// gn_temp_t
struct TempLayout {
  Field    valid, code;
  unsigned width;

  TempLayout() {
    const auto f = pack_msb_first({1, 10});
    valid = f[0], code = f[1];
    width = packed_width(f);
  }
};

}  // namespace gn
