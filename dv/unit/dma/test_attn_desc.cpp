// ============================================================================
// test_attn_desc.cpp : attention reads through the address generator
// ============================================================================

#include <cinttypes>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <vector>

#include "Vgn_attn_desc_tb.h"
#include "gn_attention.h"
#include "verilated.h"

namespace {

// ============================================================================
// Settings
// ============================================================================

constexpr unsigned kCommands    = 400;
constexpr unsigned kRowBytes    = 128;
constexpr unsigned kBurstBytes  = 256;
constexpr unsigned kBeatBytes   = 64;
constexpr unsigned kBlock       = 256;
constexpr unsigned kSeqMask     = 127;
constexpr unsigned kFifoRows    = 64;
constexpr uint64_t kSpan        = 1ull << 32;
constexpr uint64_t kWatchdog    = 200000;
constexpr unsigned kMaxReports  = 10;
constexpr uint64_t kSeed        = 0xA7DE5C;

struct Burst {
  uint64_t addr;
  unsigned bytes;
  unsigned land;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : dut_(std::make_unique<Vgn_attn_desc_tb>()), rng_(seed) {}

  uint64_t below(uint64_t n) { return std::uniform_int_distribution<uint64_t>(0, n - 1)(rng_); }
  bool     coin(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }

  void reset() {
    dut_->rst_ni  = 0;
    dut_->start_i = 0;
    for (unsigned i = 0; i < 4; i++) tick();
    dut_->rst_ni = 1;
    tick();
  }

  gn::AttentionBody random_body() {
    static const unsigned kEdges[] = {1, 2, 3, 255, 256, 257, 511, 512, 513, 767, 32767, 32768};
    gn::AttentionBody body;
    body.heads    = 1 + static_cast<uint32_t>(below(8));
    body.ctx      = coin(0.5) ? kEdges[below(12)] : 1 + static_cast<uint32_t>(below(32768));
    body.len_en   = coin(0.5);
    body.head_dim = kRowBytes;
    body.q_stride = static_cast<uint32_t>(body.heads > 1 ? 128 + 64 * below(64) : 64 * below(4));
    body.q_addr   = 64 * below(1 << 20);
    body.len_addr = body.len_en ? 64 * below(1 << 20) : 0;
    const uint64_t kv = 128ull * ((body.ctx + 1) / 2 * 2);
    body.k_addr   = 256 * below((kSpan - kv) / 256 + 1);
    body.v_addr   = 256 * below((kSpan - kv) / 256 + 1);
    return body;
  }

  // one command, returns the number of mismatches
  unsigned run(const gn::AttentionBody& body) {
    errors_ = 0;
    reserved_.clear();
    weights_.clear();
    dut_->heads_i    = body.heads;
    dut_->len_en_i   = body.len_en;
    dut_->ctx_i      = body.ctx;
    dut_->q_addr_i   = static_cast<uint32_t>(body.q_addr);
    dut_->q_stride_i = body.q_stride;
    dut_->k_addr_i   = static_cast<uint32_t>(body.k_addr);
    dut_->v_addr_i   = static_cast<uint32_t>(body.v_addr);
    dut_->len_addr_i = static_cast<uint32_t>(body.len_addr);
    q_land_          = static_cast<unsigned>(64 * below(256));
    len_land_        = static_cast<unsigned>(32768 + 64 * below(256));
    dut_->q_land_i   = q_land_;
    dut_->len_land_i = len_land_;
    dut_->start_i    = 1;
    tick();
    dut_->start_i = 0;
    uint64_t cycles = 0;
    while (dut_->busy_o || !dut_->idle_o || !landing_.empty() || consumed_ != issued_) {
      tick();
      if (++cycles > kWatchdog) {
        std::printf("  watchdog after %" PRIu64 " cycles\n", cycles);
        return errors_ + 1;
      }
    }
    check(body);
    return errors_;
  }

 private:
  // ==========================================================================
  // Clock, ports and the two consumers
  // ==========================================================================

  void tick() {
    dut_->clk_i = 0;
    dut_->eval();
    if (dut_->rst_ni) drive();
    dut_->eval();
    if (dut_->rst_ni) take();
    dut_->clk_i = 1;
    dut_->eval();
  }

  void drive() {
    dut_->burst_ready_i = coin(0.7);
    dut_->pair_ready_i  = coin(0.7);
    dut_->land_done_i   = 0;
    for (unsigned port = 0; port < 2 && !landing_.empty() && coin(0.6); port++) {
      dut_->land_done_i |= 1u << port;
      const unsigned tag = landing_.front();
      landing_.pop_front();
      if (port == 0) {
        dut_->land_done_tag_i = (dut_->land_done_tag_i & ~3u) | tag;
      } else {
        dut_->land_done_tag_i = (dut_->land_done_tag_i & 3u) | (tag << 2);
      }
    }
    // the array frees FIFO rows in order
    if (consumed_ != issued_ && coin(0.5)) consumed_++;
    dut_->wf_rd_seq_i = consumed_ & kSeqMask;
  }

  // bursts taken at the coming edge
  void take() {
    if (!(dut_->burst_valid_o && dut_->burst_ready_i)) return;
    const unsigned bytes = (dut_->burst_len_o + 1u) * kBeatBytes;
    if (dut_->burst_weight_o) {
      if (dut_->burst_seq_o != (issued_ & kSeqMask) || dut_->burst_rot_o != 0) {
        report("weight sequence", dut_->burst_addr_o, issued_ & kSeqMask, dut_->burst_seq_o);
      }
      if (issued_ - consumed_ >= kFifoRows && !landing_.empty()) {
        report("weight burst past the free rows", dut_->burst_addr_o, kFifoRows, issued_ - consumed_);
      }
      weights_.push_back({dut_->burst_addr_o, bytes, 0});
      issued_++;
      return;
    }
    if (dut_->burst_accbuf_o) report("landing buffer", dut_->burst_addr_o, 0, 1);
    reserved_.push_back({dut_->burst_addr_o, bytes, dut_->burst_land_o});
    landing_.push_back(dut_->burst_tag_o);
    if (dut_->pair_valid_o && dut_->pair_ready_i) {
      reserved_.push_back({dut_->pair_addr_o, (dut_->pair_len_o + 1u) * kBeatBytes, dut_->pair_land_o});
      landing_.push_back(dut_->pair_tag_o);
    }
  }

  // ==========================================================================
  // Reads of the interface specification, section 9.1.5
  // ==========================================================================

  void check(const gn::AttentionBody& body) {
    // Q rows and lengths: every byte once, at its landing address
    std::map<uint64_t, unsigned> expect;
    for (unsigned h = 0; h < body.heads; h++) {
      for (unsigned i = 0; i < kRowBytes; i++) {
        expect[(body.q_addr + static_cast<uint64_t>(h) * body.q_stride + i) % kSpan] = q_land_ + h * kRowBytes + i;
      }
    }
    if (body.len_en) {
      const unsigned bytes = (4 * body.heads + 63) / 64 * 64;
      for (unsigned i = 0; i < bytes; i++) expect[body.len_addr + i] = len_land_ + i;
    }
    std::map<uint64_t, unsigned> got;
    for (const Burst& burst : reserved_) {
      if ((burst.addr / kBurstBytes) != ((burst.addr + burst.bytes - 1) / kBurstBytes)) {
        report("reserved burst crosses 256 bytes", burst.addr, 0, burst.bytes);
      }
      for (unsigned i = 0; i < burst.bytes; i++) {
        if (!got.emplace(burst.addr + i, burst.land + i).second) report("byte read twice", burst.addr + i, 1, 2);
      }
    }
    if (got != expect) report("Q and length bytes", body.q_addr, static_cast<uint32_t>(expect.size()), got.size());

    // K and V in the order K0, K1, V0, K2, V1 and so on, in whole bursts
    const unsigned        blocks = (body.ctx + kBlock - 1) / kBlock;
    std::vector<uint64_t> order;
    auto add = [&](uint64_t base, unsigned b) {
      const unsigned tokens = std::min(kBlock, body.ctx - b * kBlock);
      const unsigned rows   = (tokens + 1) / 2 * 2;
      for (unsigned row = 0; row < rows; row += 2) order.push_back(base + 128ull * (b * kBlock + row));
    };
    add(body.k_addr, 0);
    for (unsigned b = 1; b < blocks; b++) {
      add(body.k_addr, b);
      add(body.v_addr, b - 1);
    }
    add(body.v_addr, blocks - 1);
    uint64_t bytes = 0;
    for (size_t index = 0; index < weights_.size(); index++) {
      bytes += weights_[index].bytes;
      if (weights_[index].bytes != kBurstBytes) report("weight burst size", weights_[index].addr, 256, weights_[index].bytes);
      if (index >= order.size() || weights_[index].addr != order[index]) {
        report("weight burst order", index, index < order.size() ? order[index] : 0, weights_[index].addr);
      }
    }
    if (weights_.size() != order.size()) report("weight bursts", 0, order.size(), weights_.size());
    if (bytes != gn::attention_kv_bytes(body)) report("K and V bytes", 0, gn::attention_kv_bytes(body), bytes);
  }

  void report(const char* what, uint64_t where, uint64_t expect, uint64_t got) {
    if (errors_ < kMaxReports) {
      std::printf("  %s at 0x%" PRIx64 ": expected %" PRIu64 " got %" PRIu64 "\n", what, where, expect, got);
    }
    errors_++;
  }

  std::unique_ptr<Vgn_attn_desc_tb> dut_;
  std::mt19937_64                   rng_;
  unsigned                          errors_   = 0;
  unsigned                          q_land_   = 0;
  unsigned                          len_land_ = 0;
  uint64_t                          issued_   = 0;
  uint64_t                          consumed_ = 0;
  std::deque<unsigned>              landing_;
  std::vector<Burst>                reserved_;
  std::vector<Burst>                weights_;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench(kSeed);
  bench.reset();
  unsigned failed    = 0;
  unsigned backwards = 0;
  for (unsigned index = 0; index < kCommands; index++) {
    const gn::AttentionBody body   = bench.random_body();
    const unsigned          errors = bench.run(body);
    backwards += body.v_addr < body.k_addr;
    if (errors) {
      std::printf("command %u: heads %u ctx %u len %d K 0x%" PRIx64 " V 0x%" PRIx64 ", %u mismatches\n", index,
                  body.heads, body.ctx, body.len_en, body.k_addr, body.v_addr, errors);
      failed++;
    }
  }
  std::printf("test-attn-desc: %u commands (%u with V below K), %u failed\n", kCommands, backwards, failed);
  std::printf("%u passed, %u failed\n", kCommands - failed, failed);
  return failed ? 1 : 0;
}
