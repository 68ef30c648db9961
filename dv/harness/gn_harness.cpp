// ============================================================================
// gn_harness.cpp : Verilator harness around gn_top
// ============================================================================

#include "gn_harness.h"

#include <algorithm>
#include <cstdio>
#include <limits>

#include "Vgn_tb_top.h"

#ifdef GN_TB_COVERAGE
#include <unistd.h>

#include "verilated_cov.h"
#endif

namespace gn {

namespace {

constexpr unsigned kBeatBytes          = 64;
constexpr unsigned kMaxOutstanding     = 64;
constexpr unsigned kReservedStallLimit = 32;
constexpr unsigned kMsiResponseDelay   = 4;
constexpr unsigned kApbWaitLimit       = 16;
constexpr unsigned kHostTimeout        = 20000;
constexpr uint64_t kNever              = std::numeric_limits<uint64_t>::max();

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

// ============================================================================
// Construction and clocking
// ============================================================================

Harness::Harness(const Config& cfg, uint64_t seed)
    : cfg_(cfg),
      dut_(new Vgn_tb_top),
      random_(seed),
      hold_random_(seed ^ 0x5EEDull),
      profile_random_(seed ^ 0x9E3779B97F4A7C15ull),
      host_random_(seed ^ 0x4057ull),
      apb_req_(apb_.req_width),
      apb_rsp_(apb_.rsp_width),
      host_req_(host_.req_width),
      host_rsp_(host_.rsp_width),
      msi_req_(msi_.req_width),
      msi_rsp_(msi_.rsp_width),
      rd_req_(rd_.req_width * 2 * cfg.num_pu),
      rd_rsp_(rd_.rsp_width * 2 * cfg.num_pu),
      wr_req_(wr_.req_width * cfg.num_pu),
      wr_rsp_(wr_.rsp_width * cfg.num_pu),
      temp_in_(temp_.width * cfg.num_pu),
      msi_last_req_(msi_.req_width) {
  for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
    memory.emplace_back(pu + 1);
  }
  beat_reads.resize(cfg.num_pu);
  written_bytes.resize(cfg.num_pu);
  last_b_cycle.assign(cfg.num_pu, 0);
  first_ar_cycle.assign(cfg.num_pu, kNever);
  temp_script.resize(cfg.num_pu);
  ar_log.resize(2 * cfg.num_pu);
  r_beats.assign(cfg.num_pu, 0);
  last_r_cycle.assign(cfg.num_pu, 0);
  strobed_bytes.assign(cfg.num_pu, 0);
  ar_hold_until.assign(2 * cfg.num_pu, 0);
  write_hold_until.assign(cfg.num_pu, 0);
  write_stall_percent.assign(cfg.num_pu, 0);
  ar_held_cycles.assign(2 * cfg.num_pu, 0);
  write_held_cycles.assign(cfg.num_pu, 0);
  for (unsigned port = 0; port < 2 * cfg.num_pu; ++port) {
    ReadPort state;
    state.pu       = port / 2;
    state.channel  = port % 2;
    state.last_req = Bits(rd_.req_width);
    read_ports_.push_back(state);
  }
  for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
    WritePort state;
    state.last_req = Bits(wr_.req_width);
    write_ports_.push_back(state);
  }

  // RTL assertions are counted instead of stopping the run, so that one
  // failing test does not take the rest of the suite with it.
  Verilated::threadContextp()->errorLimit(1 << 30);
  assert_errors_ = Verilated::threadContextp()->errorCount();

  // A falling edge on rst_ni starts the asynchronous reset at time zero.
  dut_->clk_i  = 0;
  dut_->rst_ni = 1;
  drive_inputs();
  dut_->eval();
  dut_->rst_ni = 0;
  dut_->eval();
  reset_asserted_ = true;

  // Verilator clears a flop on the falling edge of its reset only. A reset
  // stage whose input starts low from the random power-up state never sees
  // that edge and keeps its random value until the first clock edge, which
  // the hardware's level-sensitive clear would not. Assertions are off for
  // that one edge.
  Verilated::threadContextp()->assertOn(false);
}

Harness::~Harness() {
  dut_->final();

#ifdef GN_TB_COVERAGE
  // The coverage points hold pointers into this model, so every test writes
  // its counts to its own file and drops the points before the model goes.
  // The process id keeps the files of parallel shards apart.
  static unsigned written = 0;
  VerilatedContext* context = Verilated::threadContextp();
  context->coveragep()->write(context->coverageFilename() + "." + std::to_string(getpid()) + "." +
                              std::to_string(written++));
  context->coveragep()->clear();
#endif
}

void Harness::fail(const std::string& text) {
  if (errors.size() < 50) {
    errors.push_back("cycle " + std::to_string(cycle_) + ": " + text);
  }
}

void Harness::tick() {
  drive_inputs();
  dut_->clk_i = 0;
  dut_->eval();
  sample_outputs();
  observe();
  dut_->clk_i = 1;
  dut_->eval();
  ++cycle_;
  if (cycle_ == 1) {
    Verilated::threadContextp()->assertOn(true);
  }
  advance();
  const int assertion_count = Verilated::threadContextp()->errorCount();
  if (assertion_count != assert_errors_) {
    fail("RTL assertion failed, see the %Error line printed above");
    assert_errors_ = assertion_count;
  }
  if (cycle_ >= watchdog_limit_) {
    throw WatchdogExpired("cycle watchdog expired at cycle " + std::to_string(cycle_));
  }
}

void Harness::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) {
    tick();
  }
}

void Harness::set_reset(bool asserted) {
  if (asserted && !reset_asserted_) {
    // The pseudo-channel models are reset together with the block.
    for (ReadPort& port : read_ports_) {
      port.bursts.clear();
      port.active          = -1;
      port.last_ar_pending = false;
      port.reserved_stall  = 0;
      port.r_held          = false;
      port.open_burst      = false;
    }
    for (WritePort& port : write_ports_) {
      port.awaiting_data.clear();
      port.responses.clear();
      port.last_aw_pending = false;
      port.last_w_pending  = false;
      port.b_held          = false;
    }
    msi_aw_seen_ = 0;
    msi_w_seen_  = 0;
    msi_b_due_.clear();
    msi_b_valid_         = false;
    msi_last_aw_pending_ = false;
    msi_last_w_pending_  = false;
    msi_aw_due_          = kNever;
    msi_w_due_           = kNever;
    rd_rsp_.clear();
    wr_rsp_.clear();
    msi_rsp_.clear();
  }
  if (!asserted && reset_asserted_) {
    reset_release_ = cycle_;
  }
  reset_asserted_ = asserted;
}

void Harness::power_on_reset() {
  set_reset(true);
  run(8);
  set_reset(false);
  run(kResetCycles);
}

void Harness::mark_first_reads() {
  first_ar_cycle.assign(cfg_.num_pu, kNever);
}

unsigned Harness::weight_stalls(unsigned pu) const {
  return read_ports_[2 * pu].weight_stall_cycles + read_ports_[2 * pu + 1].weight_stall_cycles;
}

bool Harness::writes_open(unsigned pu) const {
  return !write_ports_[pu].awaiting_data.empty() || !write_ports_[pu].responses.empty();
}

unsigned Harness::reads_outstanding(unsigned pu) const {
  return static_cast<unsigned>(read_ports_[2 * pu].bursts.size() + read_ports_[2 * pu + 1].bursts.size());
}

bool Harness::quiet_ports() const {
  for (const ReadPort& port : read_ports_) {
    if (!port.bursts.empty()) {
      return false;
    }
  }
  for (const WritePort& port : write_ports_) {
    if (!port.awaiting_data.empty() || !port.responses.empty()) {
      return false;
    }
  }
  return true;
}

bool Harness::refreshing(unsigned port, uint64_t cycle) const {
  if (!profile.enabled || profile.refresh_period == 0 || profile.refresh_gap == 0) {
    return false;
  }
  const uint64_t period = profile.refresh_period;
  const uint64_t offset = (port % 2) * period / 2 + (port / 2) * period / (2 * cfg_.num_pu);
  const uint64_t shift  = (profile.refresh_start + offset) % period;
  return (cycle + period - shift) % period < profile.refresh_gap;
}

// ============================================================================
// Port transfer
// ============================================================================

void Harness::drive_inputs() {
  dut_->rst_ni = reset_asserted_ ? 0 : 1;
  apb_req_.store(dut_->apb_req_i);
  host_req_.store(dut_->host_req_i);
  msi_rsp_.store(dut_->msi_rsp_i);
  rd_rsp_.store(dut_->hbm_rd_rsp_i);
  wr_rsp_.store(dut_->hbm_wr_rsp_i);
  temp_in_.store(dut_->temp_i);
}

void Harness::sample_outputs() {
  apb_rsp_.load(dut_->apb_rsp_o);
  host_rsp_.load(dut_->host_rsp_o);
  msi_req_.load(dut_->msi_req_o);
  rd_req_.load(dut_->hbm_rd_req_o);
  wr_req_.load(dut_->hbm_wr_req_o);
}

void Harness::observe() {
  // Before the first clock edge the random initial state may hold internal
  // reset nets at 0, so they never see a falling edge. The reset check starts
  // once one edge has passed with rst_ni low.
  const bool quiet = reset_asserted_ || cycle_ < reset_release_ + kResetCycles;
  if (quiet) {
    if (cycle_ > 0) {
      check_reset_quiet();
    }
    return;
  }
  if (cycle_ == reset_release_ + kResetCycles) {
    record_first_ready();
  }
  observe_apb();
  observe_host();
  observe_msi();
  for (unsigned port = 0; port < 2 * cfg_.num_pu; ++port) {
    observe_read_port(port);
  }
  for (unsigned pu = 0; pu < cfg_.num_pu; ++pu) {
    observe_write_port(pu);
  }
}

void Harness::advance() {
  for (unsigned port = 0; port < 2 * cfg_.num_pu; ++port) {
    advance_read_port(port);
  }
  for (unsigned pu = 0; pu < cfg_.num_pu; ++pu) {
    advance_write_port(pu);
  }
  advance_msi();
  advance_temp();
}

void Harness::check_reset_quiet() {
  std::vector<std::string> high;
  if (apb_rsp_.get(apb_.pready)) high.push_back("apb pready");
  if (host_rsp_.get(host_.rsp_aw_ready)) high.push_back("host aw_ready");
  if (host_rsp_.get(host_.rsp_w_ready)) high.push_back("host w_ready");
  if (host_rsp_.get(host_.rsp_b_valid)) high.push_back("host b_valid");
  if (host_rsp_.get(host_.rsp_ar_ready)) high.push_back("host ar_ready");
  if (host_rsp_.get(host_.rsp_r_valid)) high.push_back("host r_valid");
  if (msi_req_.get(msi_.req_aw_valid)) high.push_back("msi aw_valid");
  if (msi_req_.get(msi_.req_w_valid)) high.push_back("msi w_valid");
  if (msi_req_.get(msi_.req_b_ready)) high.push_back("msi b_ready");
  for (unsigned port = 0; port < 2 * cfg_.num_pu; ++port) {
    const unsigned base = port * rd_.req_width;
    if (rd_req_.get(rd_.req_ar_valid, base)) high.push_back("hbm ar_valid " + std::to_string(port));
    if (rd_req_.get(rd_.req_r_ready, base)) high.push_back("hbm r_ready " + std::to_string(port));
  }
  for (unsigned pu = 0; pu < cfg_.num_pu; ++pu) {
    const unsigned base = pu * wr_.req_width;
    if (wr_req_.get(wr_.req_aw_valid, base)) high.push_back("hbm aw_valid " + std::to_string(pu));
    if (wr_req_.get(wr_.req_w_valid, base)) high.push_back("hbm w_valid " + std::to_string(pu));
    if (wr_req_.get(wr_.req_b_ready, base)) high.push_back("hbm b_ready " + std::to_string(pu));
  }
  if (!high.empty()) {
    std::string text = "cycle " + std::to_string(cycle_) + ": output high in reset:";
    for (const std::string& name : high) {
      text += " " + name;
    }
    if (reset_errors.size() < 20) {
      reset_errors.push_back(text);
    }
  }
}

// Only subordinate ports can accept a transfer the testbench starts, so the
// host address channels are checked here and APB by the test itself.
void Harness::record_first_ready() {
  first_cycle_low.clear();
  if (host_req_.get(host_.req_aw_valid) && !host_rsp_.get(host_.rsp_aw_ready)) {
    first_cycle_low.push_back("host aw_ready");
  }
  if (host_req_.get(host_.req_ar_valid) && !host_rsp_.get(host_.rsp_ar_ready)) {
    first_cycle_low.push_back("host ar_ready");
  }
  first_cycle_checked = true;
}

// ============================================================================
// APB manager
// ============================================================================

void Harness::observe_apb() {
  if (apb_req_.get(apb_.psel) && apb_req_.get(apb_.penable) && apb_rsp_.get(apb_.pready)) {
    apb_done_   = true;
    apb_rdata_  = static_cast<uint32_t>(apb_rsp_.get(apb_.prdata));
    apb_slverr_ = apb_rsp_.get(apb_.pslverr) != 0;
  }
}

// A transfer starts no earlier than the first cycle in which the ports
// accept (interface specification, section 4.2).
void Harness::apb_wait_release() {
  while (!reset_asserted_ && cycle_ < reset_release_ + kResetCycles) {
    tick();
  }
}

uint32_t Harness::apb_read(uint16_t address, bool* slverr) {
  apb_wait_release();
  apb_req_.set(apb_.paddr, address);
  apb_req_.set(apb_.pwrite, 0);
  apb_req_.set(apb_.pwdata, 0);
  apb_req_.set(apb_.pstrb, 0);
  apb_req_.set(apb_.pprot, 0);
  apb_req_.set(apb_.psel, 1);
  apb_req_.set(apb_.penable, 0);
  tick();
  apb_req_.set(apb_.penable, 1);
  apb_done_ = false;
  unsigned waits = 0;
  while (!apb_done_) {
    tick();
    if (!apb_done_ && ++waits == 1) {
      fail("APB wait state on read of " + hex(address));
    }
    if (waits > kApbWaitLimit) {
      fail("APB read of " + hex(address) + " never completed");
      break;
    }
  }
  apb_req_.set(apb_.psel, 0);
  apb_req_.set(apb_.penable, 0);
  if (slverr != nullptr) {
    *slverr = apb_slverr_;
  }
  return apb_rdata_;
}

void Harness::apb_write(uint16_t address, uint32_t data, bool* slverr) {
  apb_wait_release();
  apb_req_.set(apb_.paddr, address);
  apb_req_.set(apb_.pwrite, 1);
  apb_req_.set(apb_.pwdata, data);
  apb_req_.set(apb_.pstrb, 0xF);
  apb_req_.set(apb_.pprot, 0);
  apb_req_.set(apb_.psel, 1);
  apb_req_.set(apb_.penable, 0);
  tick();
  apb_req_.set(apb_.penable, 1);
  apb_done_ = false;
  unsigned waits = 0;
  while (!apb_done_) {
    tick();
    if (!apb_done_ && ++waits == 1) {
      fail("APB wait state on write of " + hex(address));
    }
    if (waits > kApbWaitLimit) {
      fail("APB write of " + hex(address) + " never completed");
      break;
    }
  }
  apb_req_.set(apb_.psel, 0);
  apb_req_.set(apb_.penable, 0);
  apb_req_.set(apb_.pwrite, 0);
  if (slverr != nullptr) {
    *slverr = apb_slverr_;
  }
}

// ============================================================================
// Host AXI4 manager
// ============================================================================

void Harness::observe_host() {
  // write address and data
  if (host_aw_pending_ && host_req_.get(host_.req_aw_valid) && host_rsp_.get(host_.rsp_aw_ready)) {
    host_aw_pending_ = false;
  }
  if (host_w_pending_ && host_req_.get(host_.req_w_valid) && host_rsp_.get(host_.rsp_w_ready)) {
    ++host_w_beat_;
    host_w_pending_ = host_w_beat_ < host_w_beats_;
  }

  // write response
  if (host_stall.enabled && ready_due(host_b_due_, host_rsp_.get(host_.rsp_b_valid) != 0,
                                      host_req_.get(host_.req_b_ready) != 0, host_stall.ready_delay)) {
    ++host_stalls.b_ready_low;
  }
  if (host_rsp_.get(host_.rsp_b_valid) && host_req_.get(host_.req_b_ready)) {
    const unsigned base = host_.rsp_b.lsb;
    if (host_b_seen_ || host_w_beats_ == 0 || host_w_beat_ < host_w_beats_) {
      fail("host B without a completed write");
    }
    if (host_rsp_.get(host_.b.id, base) != host_id_) {
      fail("host BID mismatch");
    }
    host_b_resp_ = static_cast<uint8_t>(host_rsp_.get(host_.b.resp, base));
    host_b_seen_ = true;
  }

  // read address and data
  if (host_ar_pending_ && host_req_.get(host_.req_ar_valid) && host_rsp_.get(host_.rsp_ar_ready)) {
    host_ar_pending_ = false;
  }
  if (host_stall.enabled && ready_due(host_r_due_, host_rsp_.get(host_.rsp_r_valid) != 0,
                                      host_req_.get(host_.req_r_ready) != 0, host_stall.ready_delay)) {
    ++host_stalls.r_ready_low;
  }
  if (host_rsp_.get(host_.rsp_r_valid) && host_req_.get(host_.req_r_ready)) {
    const unsigned base = host_.rsp_r.lsb;
    if (host_r_expected_ == 0 || host_r_beats_ >= host_r_expected_) {
      fail("host R beat without a request");
    } else {
      if (host_rsp_.get(host_.r.id, base) != host_id_) {
        fail("host RID mismatch");
      }
      const bool last = host_rsp_.get(host_.r.last, base) != 0;
      if (last != (host_r_beats_ + 1 == host_r_expected_)) {
        fail("host RLAST on beat " + std::to_string(host_r_beats_));
      }
      uint8_t beat[kBeatBytes];
      host_rsp_.get_bytes(base + host_.r.data.lsb, kBeatBytes, beat);
      host_r_data_.insert(host_r_data_.end(), beat, beat + kBeatBytes);
      host_r_resp_ |= static_cast<uint8_t>(host_rsp_.get(host_.r.resp, base));
      ++host_r_beats_;
      host_r_last_ = last;
    }
  }
}

uint8_t Harness::host_write(uint64_t address, const std::vector<uint8_t>& bytes, uint8_t burst, unsigned size) {
  const uint64_t start = address & ~uint64_t{kBeatBytes - 1};
  const unsigned beats =
      static_cast<unsigned>((address + bytes.size() - start + kBeatBytes - 1) / kBeatBytes);
  host_w_data_.assign(uint64_t{beats} * kBeatBytes, 0);
  host_w_strb_.assign(uint64_t{beats} * kBeatBytes, 0);
  for (uint64_t i = 0; i < bytes.size(); ++i) {
    host_w_data_[address - start + i] = bytes[i];
    host_w_strb_[address - start + i] = 1;
  }
  ++host_id_;
  host_b_due_ = kNever;
  host_stalls.writes += host_stall.enabled ? 1 : 0;
  host_w_beats_    = beats;
  host_w_beat_     = 0;
  host_b_seen_     = false;
  host_aw_pending_ = true;
  host_w_pending_  = true;

  const unsigned aw = host_.req_aw.lsb;
  host_req_.set(host_.ax.id, host_id_, aw);
  host_req_.set(host_.ax.addr, start, aw);
  host_req_.set(host_.ax.len, beats - 1, aw);
  host_req_.set(host_.ax.size, size, aw);
  host_req_.set(host_.ax.burst, burst, aw);
  host_req_.set(host_.ax.lock, 0, aw);
  host_req_.set(host_.ax.cache, 0, aw);
  host_req_.set(host_.ax.prot, 0, aw);
  host_req_.set(host_.ax.qos, 0, aw);
  host_req_.set(host_.req_b_ready, 1);

  // AW and every W beat wait for their own start cycle in the stall mode
  const uint64_t aw_start  = cycle_ + host_delay();
  uint64_t       w_start   = cycle_ + host_delay();
  unsigned       beat_seen = 0;
  unsigned       waited    = 0;
  while (!host_b_seen_) {
    const bool aw_now = host_aw_pending_ && cycle_ >= aw_start;
    const bool w_now  = host_w_pending_ && cycle_ >= w_start;
    host_stalls.aw_delayed += host_aw_pending_ && !aw_now ? 1 : 0;
    host_stalls.w_delayed += host_w_pending_ && !w_now ? 1 : 0;
    host_req_.set(host_.req_aw_valid, aw_now ? 1 : 0);
    host_req_.set(host_.req_w_valid, w_now ? 1 : 0);
    host_req_.set(host_.req_b_ready, !host_stall.enabled || cycle_ >= host_b_due_ ? 1 : 0);
    if (w_now) {
      const unsigned w    = host_.req_w.lsb;
      const uint64_t from = uint64_t{host_w_beat_} * kBeatBytes;
      host_req_.set_bytes(w + host_.w.data.lsb, kBeatBytes, &host_w_data_[from]);
      for (unsigned i = 0; i < kBeatBytes; ++i) {
        host_req_.set(w + host_.w.strb.lsb + i, 1, host_w_strb_[from + i]);
      }
      host_req_.set(host_.w.last, host_w_beat_ + 1 == host_w_beats_ ? 1 : 0, w);
    }
    tick();
    if (host_w_beat_ != beat_seen) {
      beat_seen = host_w_beat_;
      w_start   = cycle_ + host_delay();
    }
    if (++waited > kHostTimeout) {
      fail("host write to " + hex(address) + " got no response");
      break;
    }
  }
  host_req_.set(host_.req_aw_valid, 0);
  host_req_.set(host_.req_w_valid, 0);
  host_req_.set(host_.req_b_ready, 0);
  host_w_beats_ = 0;
  return host_b_resp_;
}

std::vector<uint8_t> Harness::host_read(uint64_t address, unsigned count, uint8_t* resp) {
  const uint64_t start = address & ~uint64_t{kBeatBytes - 1};
  const unsigned beats = static_cast<unsigned>((address + count - start + kBeatBytes - 1) / kBeatBytes);
  ++host_id_;
  host_r_due_ = kNever;
  host_stalls.reads += host_stall.enabled ? 1 : 0;
  host_r_data_.clear();
  host_r_beats_    = 0;
  host_r_expected_ = beats;
  host_r_resp_     = 0;
  host_r_last_     = false;
  host_ar_pending_ = true;

  const unsigned ar = host_.req_ar.lsb;
  host_req_.set(host_.ax.id, host_id_, ar);
  host_req_.set(host_.ax.addr, start, ar);
  host_req_.set(host_.ax.len, beats - 1, ar);
  host_req_.set(host_.ax.size, 6, ar);
  host_req_.set(host_.ax.burst, 1, ar);
  host_req_.set(host_.ax.lock, 0, ar);
  host_req_.set(host_.ax.cache, 0, ar);
  host_req_.set(host_.ax.prot, 0, ar);
  host_req_.set(host_.ax.qos, 0, ar);
  host_req_.set(host_.req_r_ready, 1);

  const uint64_t ar_start = cycle_ + host_delay();
  unsigned       waited   = 0;
  while (!host_r_last_) {
    const bool ar_now = host_ar_pending_ && cycle_ >= ar_start;
    host_stalls.ar_delayed += host_ar_pending_ && !ar_now ? 1 : 0;
    host_req_.set(host_.req_ar_valid, ar_now ? 1 : 0);
    host_req_.set(host_.req_r_ready, !host_stall.enabled || cycle_ >= host_r_due_ ? 1 : 0);
    tick();
    if (++waited > kHostTimeout) {
      fail("host read of " + hex(address) + " got no data");
      break;
    }
  }
  host_req_.set(host_.req_ar_valid, 0);
  host_req_.set(host_.req_r_ready, 0);
  host_r_expected_ = 0;
  if (resp != nullptr) {
    *resp = host_r_resp_;
  }
  std::vector<uint8_t> bytes(count, 0);
  for (unsigned i = 0; i < count && address - start + i < host_r_data_.size(); ++i) {
    bytes[i] = host_r_data_[address - start + i];
  }
  return bytes;
}

// ============================================================================
// MSI sink
// ============================================================================

void Harness::observe_msi() {
  const unsigned aw = msi_.req_aw.lsb;
  const unsigned w  = msi_.req_w.lsb;
  const bool     aw_valid = msi_req_.get(msi_.req_aw_valid) != 0;
  const bool     w_valid  = msi_req_.get(msi_.req_w_valid) != 0;

  // payload stable while waiting
  if (msi_last_aw_pending_ && (!aw_valid || !msi_req_.same(msi_last_req_, aw, msi_.ax.width))) {
    fail("MSI AW dropped or changed while waiting");
  }
  if (msi_last_w_pending_ && (!w_valid || !msi_req_.same(msi_last_req_, w, msi_.w.width))) {
    fail("MSI W dropped or changed while waiting");
  }
  const bool aw_ready = msi_rsp_.get(msi_.rsp_aw_ready) != 0;
  const bool w_ready  = msi_rsp_.get(msi_.rsp_w_ready) != 0;
  if (host_stall.enabled) {
    host_stalls.msi_aw_stalls += ready_due(msi_aw_due_, aw_valid, aw_ready, host_stall.msi_ready_delay) ? 1 : 0;
    host_stalls.msi_w_stalls += ready_due(msi_w_due_, w_valid, w_ready, host_stall.msi_ready_delay) ? 1 : 0;
  }
  msi_last_aw_pending_ = aw_valid && !aw_ready;
  msi_last_w_pending_  = w_valid && !w_ready;
  msi_last_req_        = msi_req_;

  if (aw_valid && aw_ready) {
    if (msi_req_.get(msi_.ax.addr, aw) != msi_address) {
      fail("MSI address " + hex(msi_req_.get(msi_.ax.addr, aw)) + " expected " + hex(msi_address));
    }
    if (msi_req_.get(msi_.ax.id, aw) != 0 || msi_req_.get(msi_.ax.len, aw) != 0 ||
        msi_req_.get(msi_.ax.size, aw) != 2) {
      fail("MSI AW must be ID 0, single beat, size 2");
    }
    ++msi_aw_seen_;
  }
  if (w_valid && w_ready) {
    if (msi_req_.get(msi_.w.data, w) != msi_data) {
      fail("MSI data " + hex(msi_req_.get(msi_.w.data, w)) + " expected " + hex(msi_data));
    }
    if (msi_req_.get(msi_.w.last, w) != 1 || msi_req_.get(msi_.w.strb, w) != 0xF) {
      fail("MSI W must be one full last beat");
    }
    ++msi_w_seen_;
  }
  while (msi_aw_seen_ > 0 && msi_w_seen_ > 0) {
    --msi_aw_seen_;
    --msi_w_seen_;
    ++msi_count;
    unsigned extra = 0;
    if (host_stall.enabled && host_stall.msi_b_delay > 0) {
      std::uniform_int_distribution<unsigned> draw(1, host_stall.msi_b_delay);
      extra = draw(host_random_);
      host_stalls.msi_b_delayed += extra > 0 ? 1 : 0;
    }
    msi_b_due_.push_back(cycle_ + kMsiResponseDelay + extra);
  }
  if (msi_b_valid_ && msi_req_.get(msi_.req_b_ready)) {
    msi_b_valid_ = false;
    msi_b_due_.pop_front();
  }
}

void Harness::advance_msi() {
  const bool quiet = reset_asserted_ || cycle_ < reset_release_ + kResetCycles;
  const bool aw_stall = host_stall.enabled && cycle_ < msi_aw_due_;
  const bool w_stall  = host_stall.enabled && cycle_ < msi_w_due_;
  msi_rsp_.set(msi_.rsp_aw_ready, quiet || aw_stall ? 0 : 1);
  msi_rsp_.set(msi_.rsp_w_ready, quiet || w_stall ? 0 : 1);
  if (!msi_b_valid_ && !msi_b_due_.empty() && msi_b_due_.front() <= cycle_) {
    msi_b_valid_ = true;
  }
  msi_rsp_.set(msi_.rsp_b_valid, msi_b_valid_ ? 1 : 0);
  msi_rsp_.set(msi_.b.id, 0, msi_.rsp_b.lsb);
  msi_rsp_.set(msi_.b.resp, msi_inject_resp, msi_.rsp_b.lsb);
}

// ============================================================================
// Fault injection
// ============================================================================

bool Harness::inject(bool write, unsigned pu, uint64_t address, unsigned beats, uint8_t id, unsigned count,
                     uint8_t* resp, unsigned* delay) {
  for (PortFault& fault : faults) {
    if (!fault.armed || fault.write != write || fault.pu != pu) {
      continue;
    }
    const bool hit = fault.by_address
                         ? (fault.address >= address && fault.address < address + beats * kBeatBytes)
                         : (count == fault.burst_count);
    if (!hit) {
      continue;
    }
    fault.armed     = false;
    fault.hit       = true;
    fault.hit_addr  = address;
    fault.hit_id    = id;
    fault.hit_cycle = cycle_;
    *resp           = fault.resp;
    *delay          = fault.delay;
    return true;
  }
  return false;
}

// Drawn once per cycle and PU, from its own generator, so that a test
// without holds sees the same random stream as before.
bool Harness::write_held(unsigned pu) {
  bool held = cycle_ < write_hold_until[pu];
  if (!held && write_stall_percent[pu] != 0) {
    std::uniform_int_distribution<unsigned> draw(0, 99);
    held = draw(hold_random_) < write_stall_percent[pu];
  }
  write_ports_[pu].hold_now = held;
  return held;
}

bool Harness::stall(unsigned percent) {
  if (!backpressure.enabled || percent == 0) {
    return false;
  }
  std::uniform_int_distribution<unsigned> draw(0, 99);
  return draw(random_) < percent;
}

unsigned Harness::host_delay() {
  if (!host_stall.enabled || host_stall.valid_delay == 0) {
    return 0;
  }
  std::uniform_int_distribution<unsigned> draw(1, host_stall.valid_delay);
  return draw(host_random_);
}

// A ready that follows its valid. The first cycle in which the valid waits
// draws the cycle at which the ready rises, and the handshake clears it.
bool Harness::ready_due(uint64_t& due, bool valid, bool ready, unsigned limit) {
  if (valid && ready) {
    due = kNever;
  } else if (valid && due == kNever) {
    std::uniform_int_distribution<unsigned> draw(1, std::max(1u, limit));
    due = cycle_ + draw(host_random_);
  }
  return valid && !ready;
}

// ============================================================================
// HBM read ports
// ============================================================================

void Harness::observe_read_port(unsigned index) {
  ReadPort&      port = read_ports_[index];
  const unsigned base = index * rd_.req_width;
  const unsigned ar   = base + rd_.req_ar.lsb;
  const bool     ar_valid = rd_req_.get(rd_.req_ar_valid, base) != 0;
  const bool     r_ready  = rd_req_.get(rd_.req_r_ready, base) != 0;
  const unsigned rsp      = index * rd_.rsp_width;
  const bool     ar_ready = rd_rsp_.get(rd_.rsp_ar_ready, rsp) != 0;
  const bool     r_valid  = rd_rsp_.get(rd_.rsp_r_valid, rsp) != 0;

  // AR payload stable while waiting
  if (port.last_ar_pending) {
    bool same = ar_valid;
    for (unsigned offset = 0; same && offset < rd_.ax.width; offset += 64) {
      const unsigned chunk = std::min(64u, rd_.ax.width - offset);
      same = rd_req_.get(ar + offset, chunk) == port.last_req.get(rd_.req_ar.lsb + offset, chunk);
    }
    if (!same) {
      fail("read port " + std::to_string(index) + " AR dropped or changed while waiting");
    }
  }
  // an AR is issued in the cycle in which its ARVALID rises
  if (ar_valid && !port.last_ar_pending) {
    port.ar_raised = cycle_;
  }
  port.last_ar_pending = ar_valid && !ar_ready;
  for (unsigned offset = 0; offset < rd_.req_width; offset += 64) {
    const unsigned chunk = std::min(64u, rd_.req_width - offset);
    port.last_req.set(offset, chunk, rd_req_.get(base + offset, chunk));
  }

  if (ar_valid && !ar_ready) {
    ++stalls.ar_stalls;
    profile_counts.ar_refresh_held += refreshing(index, cycle_) ? 1 : 0;
    ar_held_cycles[index] += cycle_ < ar_hold_until[index] ? 1 : 0;
  }

  // read address
  if (ar_valid && ar_ready) {
    const uint64_t address = rd_req_.get(rd_.ax.addr, ar);
    const unsigned len     = static_cast<unsigned>(rd_req_.get(rd_.ax.len, ar));
    const uint8_t  id      = static_cast<uint8_t>(rd_req_.get(rd_.ax.id, ar));
    const unsigned beats   = len + 1;
    const std::string name = "read port " + std::to_string(index) + " AR " + hex(address);
    if (rd_req_.get(rd_.ax.burst, ar) != 1 || rd_req_.get(rd_.ax.size, ar) != 6) {
      fail(name + " is not INCR size 6");
    }
    if (len > 3) {
      fail(name + " has len " + std::to_string(len));
    }
    if ((address >> 32) != 0 || address % kBeatBytes != 0) {
      fail(name + " is not a 64-byte aligned local address");
    }
    if ((address % 256) + uint64_t{beats} * kBeatBytes > 256) {
      fail(name + " crosses 256 bytes");
    }
    if (((address >> 8) & 1u) != port.channel) {
      fail(name + " on the wrong pseudo-channel");
    }
    for (const ReadBurst& older : port.bursts) {
      if (older.id != id && older.next_beat == 0) {
        ++profile_counts.overtakable;
        break;
      }
    }
    ReadBurst burst;
    burst.id          = id;
    burst.addr        = address;
    burst.beats       = std::min(beats, 4u);
    const bool own    = index < port_latency.size() && port_latency[index] != 0;
    unsigned latency  = own ? port_latency[index] : read_latency;
    if (profile.enabled) {
      std::uniform_int_distribution<unsigned> draw(profile.latency_min, profile.latency_max);
      latency                     = draw(profile_random_);
      profile_counts.latency_low  = std::min(profile_counts.latency_low, latency);
      profile_counts.latency_high = std::max(profile_counts.latency_high, latency);
    }
    burst.ready_cycle = cycle_ + latency;
    burst.resp        = 0;
    unsigned delay    = 0;
    inject(false, port.pu, address, burst.beats, id, port.accepted, &burst.resp, &delay);
    burst.ready_cycle += delay;
    ++port.accepted;
    if (log_reads) {
      ar_log[index].push_back(ArEvent{port.ar_raised, burst.beats});
    }
    burst.data = memory[port.pu].read_block(address, uint64_t{burst.beats} * kBeatBytes);
    for (unsigned beat = 0; beat < burst.beats; ++beat) {
      ++beat_reads[port.pu][address + uint64_t{beat} * kBeatBytes];
    }
    if (first_ar_cycle[port.pu] == kNever) {
      first_ar_cycle[port.pu] = cycle_;
    }
    port.bursts.push_back(burst);
    if (port.bursts.size() > kMaxOutstanding) {
      fail("read port " + std::to_string(index) + " has more than 64 bursts outstanding");
    }
  }

  // read data, a presented beat held until it is taken
  if (port.r_held && !(r_valid && port.active >= 0)) {
    fail("read port " + std::to_string(index) + " model dropped RVALID before the beat was taken");
  }
  port.r_held = false;
  if (r_valid && port.active >= 0) {
    ReadBurst& burst = port.bursts[static_cast<std::size_t>(port.active)];
    if (port.r_held && (burst.addr != port.held_addr || burst.next_beat != port.held_beat)) {
      fail("read port " + std::to_string(index) + " model changed an R beat that was not taken");
    }
    port.r_held    = !r_ready;
    port.held_addr = burst.addr;
    port.held_beat = burst.next_beat;
    if (r_ready) {
      if (port.open_burst && (burst.addr != port.open_addr || burst.id != port.open_id)) {
        ++stalls.interleaved;
      }
      port.reserved_stall = 0;
      profile_counts.out_of_order += burst.next_beat == 0 && port.active > 0 ? 1 : 0;
      ++r_beats[port.pu];
      last_r_cycle[port.pu] = cycle_;
      ++burst.next_beat;
      port.open_burst = burst.next_beat < burst.beats;
      port.open_addr  = burst.addr;
      port.open_id    = burst.id;
      if (burst.next_beat == burst.beats) {
        port.bursts.erase(port.bursts.begin() + port.active);
        port.active = -1;
      } else if (backpressure.enabled) {
        port.active = -1;
      }
    } else if (burst.id == 0) {
      ++port.weight_stall_cycles;
    } else {
      ++port.reserved_stall;
      if (port.reserved_stall == kReservedStallLimit) {
        fail("read port " + std::to_string(index) + " holds RREADY low on a reserved beat for " +
             std::to_string(kReservedStallLimit) + " cycles");
      }
    }
  }
}

void Harness::advance_read_port(unsigned index) {
  ReadPort&      port  = read_ports_[index];
  const unsigned rsp   = index * rd_.rsp_width;
  const bool     quiet = reset_asserted_ || cycle_ < reset_release_ + kResetCycles;
  const bool     held  = cycle_ < ar_hold_until[index];
  const bool     gap   = refreshing(index, cycle_);
  rd_rsp_.set(rd_.rsp_ar_ready, quiet || held || gap || stall(backpressure.ar_stall) ? 0 : 1, rsp);

  // A beat already presented stays valid through a refresh gap, and no new
  // beat starts in one.
  if (gap && !port.r_held) {
    const bool waiting = port.active >= 0 || std::any_of(port.bursts.begin(), port.bursts.end(),
                                                         [&](const ReadBurst& burst) {
                                                           return burst.ready_cycle <= cycle_;
                                                         });
    profile_counts.r_refresh_gaps += waiting ? 1 : 0;
    rd_rsp_.set(rd_.rsp_r_valid, 0, rsp);
    return;
  }

  // choose the next burst, oldest first within an ID
  if (port.active < 0 && !quiet) {
    std::vector<int> candidates;
    std::set<uint8_t> seen;
    int               started = -1;
    for (std::size_t i = 0; i < port.bursts.size(); ++i) {
      const ReadBurst& burst = port.bursts[i];
      if (seen.count(burst.id)) {
        continue;
      }
      seen.insert(burst.id);
      if (burst.next_beat > 0) {
        started = static_cast<int>(i);
      }
      if (burst.ready_cycle <= cycle_) {
        candidates.push_back(static_cast<int>(i));
      }
    }
    if (backpressure.enabled) {
      // Under backpressure each beat is chosen afresh, from the oldest burst
      // of any ID, unless a gap is drawn or interleaving is off.
      if (!backpressure.interleave && started >= 0) {
        candidates.assign(1, started);
      }
      if (!candidates.empty() && stall(backpressure.r_gap)) {
        ++stalls.r_gaps;
        candidates.clear();
      }
      if (!candidates.empty()) {
        std::uniform_int_distribution<std::size_t> pick(0, candidates.size() - 1);
        port.active = candidates[pick(random_)];
      }
    } else if (!candidates.empty()) {
      if (reorder) {
        std::uniform_int_distribution<std::size_t> pick(0, candidates.size() - 1);
        port.active = candidates[pick(random_)];
      } else {
        port.active = candidates.front();
      }
    }
  }

  if (port.active < 0) {
    rd_rsp_.set(rd_.rsp_r_valid, 0, rsp);
    return;
  }
  const ReadBurst& burst = port.bursts[static_cast<std::size_t>(port.active)];
  const unsigned   r     = rsp + rd_.rsp_r.lsb;
  rd_rsp_.set(rd_.rsp_r_valid, 1, rsp);
  rd_rsp_.set(rd_.r.id, burst.id, r);
  rd_rsp_.set(rd_.r.resp, burst.resp, r);
  rd_rsp_.set(rd_.r.last, burst.next_beat + 1 == burst.beats ? 1 : 0, r);
  rd_rsp_.set_bytes(r + rd_.r.data.lsb, kBeatBytes, &burst.data[uint64_t{burst.next_beat} * kBeatBytes]);
}

// ============================================================================
// HBM write ports
// ============================================================================

void Harness::observe_write_port(unsigned pu) {
  WritePort&     port = write_ports_[pu];
  const unsigned base = pu * wr_.req_width;
  const unsigned aw   = base + wr_.req_aw.lsb;
  const unsigned w    = base + wr_.req_w.lsb;
  const unsigned rsp  = pu * wr_.rsp_width;
  const bool     aw_valid = wr_req_.get(wr_.req_aw_valid, base) != 0;
  const bool     w_valid  = wr_req_.get(wr_.req_w_valid, base) != 0;
  const bool     b_ready  = wr_req_.get(wr_.req_b_ready, base) != 0;
  const bool     aw_ready = wr_rsp_.get(wr_.rsp_aw_ready, rsp) != 0;
  const bool     w_ready  = wr_rsp_.get(wr_.rsp_w_ready, rsp) != 0;
  const bool     b_valid  = wr_rsp_.get(wr_.rsp_b_valid, rsp) != 0;
  const std::string name  = "write port " + std::to_string(pu);

  // payloads stable while waiting
  auto unchanged = [&](unsigned lsb, unsigned local, unsigned width) {
    for (unsigned offset = 0; offset < width; offset += 64) {
      const unsigned chunk = std::min(64u, width - offset);
      if (wr_req_.get(lsb + offset, chunk) != port.last_req.get(local + offset, chunk)) {
        return false;
      }
    }
    return true;
  };
  if (port.last_aw_pending && (!aw_valid || !unchanged(aw, wr_.req_aw.lsb, wr_.ax.width))) {
    fail(name + " AW dropped or changed while waiting");
  }
  if (port.last_w_pending && (!w_valid || !unchanged(w, wr_.req_w.lsb, wr_.w.width))) {
    fail(name + " W dropped or changed while waiting");
  }
  port.last_aw_pending = aw_valid && !aw_ready;
  port.last_w_pending  = w_valid && !w_ready;
  if (port.last_aw_pending || port.last_w_pending) {
    write_held_cycles[pu] += port.hold_now ? 1 : 0;
  }
  stalls.aw_stalls += port.last_aw_pending ? 1 : 0;
  if (port.last_aw_pending && (refreshing(2 * pu, cycle_) || refreshing(2 * pu + 1, cycle_))) {
    ++profile_counts.aw_refresh_held;
  }
  stalls.w_stalls += port.last_w_pending && !port.awaiting_data.empty() ? 1 : 0;
  for (unsigned offset = 0; offset < wr_.req_width; offset += 64) {
    const unsigned chunk = std::min(64u, wr_.req_width - offset);
    port.last_req.set(offset, chunk, wr_req_.get(base + offset, chunk));
  }

  // write address
  if (aw_valid && aw_ready) {
    const uint64_t address = wr_req_.get(wr_.ax.addr, aw);
    const unsigned len     = static_cast<unsigned>(wr_req_.get(wr_.ax.len, aw));
    const unsigned beats   = std::min(len + 1, 4u);
    const std::string what = name + " AW " + hex(address);
    if (wr_req_.get(wr_.ax.burst, aw) != 1 || wr_req_.get(wr_.ax.size, aw) != 6 ||
        wr_req_.get(wr_.ax.id, aw) != 0) {
      fail(what + " is not INCR size 6 ID 0");
    }
    if (len > 3) {
      fail(what + " has len " + std::to_string(len));
    }
    if ((address >> 32) != 0 || address % kBeatBytes != 0) {
      fail(what + " is not a 64-byte aligned local address");
    }
    if ((address % 256) + uint64_t{beats} * kBeatBytes > 256) {
      fail(what + " crosses 256 bytes");
    }
    WriteBurst burst;
    burst.addr  = address;
    burst.beats = beats;
    burst.data.assign(uint64_t{beats} * kBeatBytes, 0);
    burst.strb.assign(uint64_t{beats} * kBeatBytes, 0);
    inject(true, pu, address, beats, 0, port.accepted, &burst.resp, &burst.delay);
    ++port.accepted;
    port.awaiting_data.push_back(burst);
  }

  // write data, accepted only behind an address
  if (w_valid && w_ready) {
    if (port.awaiting_data.empty()) {
      fail(name + " W accepted without an address");
    } else {
      WriteBurst&    burst = port.awaiting_data.front();
      const uint64_t from  = uint64_t{burst.received} * kBeatBytes;
      wr_req_.get_bytes(w + wr_.w.data.lsb, kBeatBytes, &burst.data[from]);
      for (unsigned i = 0; i < kBeatBytes; ++i) {
        burst.strb[from + i] = static_cast<uint8_t>(wr_req_.get(w + wr_.w.strb.lsb + i, 1));
      }
      const bool last = wr_req_.get(wr_.w.last, w) != 0;
      ++burst.received;
      if (last != (burst.received == burst.beats)) {
        fail(name + " WLAST on beat " + std::to_string(burst.received - 1) + " of " +
             std::to_string(burst.beats));
      }
      if (burst.received == burst.beats) {
        unsigned extra = burst.delay;
        if (backpressure.enabled && backpressure.b_delay_limit > 0) {
          std::uniform_int_distribution<unsigned> draw(0, backpressure.b_delay_limit);
          const unsigned drawn = draw(random_);
          extra += drawn;
          stalls.b_delayed += drawn > 0 ? 1 : 0;
        }
        port.responses.push_back(PendingResponse{cycle_ + write_latency + extra, burst});
        port.awaiting_data.pop_front();
      }
    }
  }

  // write response; data lands in memory with its B
  if (b_valid) {
    if (port.responses.empty()) {
      fail(name + " internal: B valid without a burst");
    } else if (b_ready) {
      const WriteBurst& burst = port.responses.front().burst;
      for (uint64_t i = 0; i < burst.data.size(); ++i) {
        if (burst.strb[i]) {
          memory[pu].write(burst.addr + i, burst.data[i]);
          written_bytes[pu].insert(burst.addr + i);
          ++strobed_bytes[pu];
        }
      }
      last_b_cycle[pu] = cycle_;
      port.responses.pop_front();
    }
  }
  port.b_held = b_valid && !b_ready;
}

void Harness::advance_write_port(unsigned pu) {
  WritePort&     port  = write_ports_[pu];
  const unsigned rsp   = pu * wr_.rsp_width;
  const bool     quiet = reset_asserted_ || cycle_ < reset_release_ + kResetCycles;
  const bool     held  = write_held(pu);

  // The write port carries both pseudo-channels of its PU, so it takes no AW
  // while either refreshes, and a B waits for the refresh of its own channel.
  const bool aw_gap = refreshing(2 * pu, cycle_) || refreshing(2 * pu + 1, cycle_);
  wr_rsp_.set(wr_.rsp_aw_ready, quiet || held || aw_gap || stall(backpressure.aw_stall) ? 0 : 1, rsp);
  const bool w_stall = held || stall(backpressure.w_stall);
  wr_rsp_.set(wr_.rsp_w_ready, (!quiet && !port.awaiting_data.empty() && !w_stall) ? 1 : 0, rsp);
  bool due = !quiet && !port.responses.empty() && port.responses.front().due <= cycle_;
  if (due && !port.b_held) {
    const uint64_t address = port.responses.front().burst.addr;
    if (refreshing(2 * pu + static_cast<unsigned>((address >> 8) & 1u), cycle_)) {
      ++profile_counts.b_refresh_held;
      due = false;
    }
  }
  wr_rsp_.set(wr_.rsp_b_valid, due ? 1 : 0, rsp);
  wr_rsp_.set(wr_.b.id, 0, rsp + wr_.rsp_b.lsb);
  wr_rsp_.set(wr_.b.resp, due ? port.responses.front().burst.resp : 0, rsp + wr_.rsp_b.lsb);
}

// ============================================================================
// Temperature sensors
// ============================================================================

void Harness::advance_temp() {
  for (unsigned pu = 0; pu < cfg_.num_pu; ++pu) {
    bool     valid = true;
    unsigned code  = kIdleTempCode;
    for (const TempStep& step : temp_script[pu]) {
      if (step.cycle <= cycle_) {
        valid = step.valid;
        code  = step.code;
      }
    }
    const unsigned base = pu * temp_.width;
    temp_in_.set(temp_.valid, valid ? 1 : 0, base);
    temp_in_.set(temp_.code, code, base);
  }
}

}  // namespace gn
