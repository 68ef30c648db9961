// ============================================================================
// test_bankbuf.cpp : banked buffer against a lane model and arbiter model
// ============================================================================

#include <algorithm>
#include <array>
#include <initializer_list>
#include <map>
#include <cstdint>
#include <deque>
#include <memory>
#include <string>

#include "tb_common.h"
#include "tb_fields.h"
#include "tb_flip.h"

#ifdef BANKBUF_ACC
#include "Vgn_accbuf.h"
using Top = Vgn_accbuf;
static const char* const kBankPath = "TOP.gn_accbuf.u_bankbuf.gen_bank[";
static const char* const kSlotPath = "TOP.gn_accbuf.u_bankbuf.slot_valid_q";
#else
#include "Vgn_abuf.h"
using Top = Vgn_abuf;
static const char* const kBankPath = "TOP.gn_abuf.u_bankbuf.gen_bank[";
static const char* const kSlotPath = "TOP.gn_abuf.u_bankbuf.slot_valid_q";
#endif

#ifndef NUM_PORTS
#define NUM_PORTS 3
#endif

#ifndef PRIORITY_PORTS
#define PRIORITY_PORTS 0
#endif

constexpr unsigned kPorts = NUM_PORTS;
constexpr unsigned kPriority = PRIORITY_PORTS;
constexpr unsigned kRoundRobin = kPorts - kPriority;
constexpr unsigned kWaitBound = 2 * kRoundRobin - 1;
constexpr unsigned kDrainRows = 32;
constexpr unsigned kRows = 256;
constexpr unsigned kBanks = 8;
constexpr unsigned kLanesPerBank = 4;
constexpr unsigned kLanes = kBanks * kLanesPerBank;
constexpr unsigned kLatency = 3;

enum class Error : uint8_t { kNone, kSingle, kDouble };

struct Request {
  bool write = false;
  unsigned row = 0;
  unsigned banks = 0;
  uint32_t lanes = 0;
  std::array<uint64_t, kLanes> data{};
};

struct Response {
  uint64_t due = 0;
  unsigned banks = 0;
  std::array<uint64_t, kLanes> data{};
  std::array<bool, kLanes> compare{};
  bool single = false;
  bool double_error = false;
};

struct Traffic {
  unsigned request_percent = 0;
  unsigned priority_percent = 0;
  unsigned write_percent = 50;
  unsigned partial_percent = 50;
};

struct Scrub {
  unsigned row = 0;
  uint64_t ready = 0;
};

constexpr unsigned kScrubSlots = 4;
constexpr unsigned kScrubDelay = 3;

// ============================================================================
// Bench
// ============================================================================

class Bench {
 public:
  Bench(int argc, char** argv) : context_(new VerilatedContext), watchdog_(600000), rng_(0xba4c) {
    context_->commandArgs(argc, argv);
    checker.watch_assertions(context_.get());
    top_.reset(new Top(context_.get()));
  }

  Checker checker;
  long grants[kPorts] = {};
  long read_grants = 0;
  long write_grants = 0;
  long partial_grants = 0;
  long injected = 0;
  long singles_seen = 0;
  long doubles_seen = 0;
  long corrected_pulses = 0;
  long conflicts = 0;
  long longest_wait[kPorts] = {};
  uint64_t last_grant[kPorts] = {};

  void reset() {
    top_->rst_ni = 0;
    top_->clk_i = 0;
    top_->req_valid_i = 0;
    top_->eval();
    for (int cycle = 0; cycle < 3; cycle++) tick(top_.get(), context_.get(), watchdog_);
    top_->rst_ni = 1;
    drop_in_flight();
  }

  // Writes and scrubs granted shortly before a reset may or may not have
  // landed, so those words are written again before they are read.
  void reset_in_traffic() {
    std::deque<Request> rewrites;
    for (unsigned row = 0; row < kRows; row++) {
      for (unsigned bank = 0; bank < kBanks; bank++) {
        if (last_write_[row][bank] + 4 > cycle_) rewrites.push_back(whole_write(row, 1u << bank));
      }
    }
    reset();
    for (auto& request : rewrites) directed_[0].push_back(request);
    rewrites_after_reset += rewrites.size();
  }

  long rewrites_after_reset = 0;

  void cycle(const Traffic& traffic) {
    for (unsigned port = 0; port < kPorts; port++) {
      if (pending_[port]) continue;
      const unsigned percent = port < kPriority ? traffic.priority_percent : traffic.request_percent;
      if (!directed_[port].empty()) {
        request_[port] = directed_[port].front();
        directed_[port].pop_front();
        pending_[port] = true;
      } else if (percent > 0 && chance(rng_, percent)) {
        request_[port] = random_request(traffic);
        pending_[port] = true;
      }
    }

    drive();
    top_->clk_i = 0;
    top_->eval();

    // Ready model: a port takes a request while its entry is empty, and a
    // priority port is also held back while any bank writes back a
    // read-modify-write.
    const bool write_back = held_ != 0;
    bool ready[kPorts] = {};
    bool arbitrated[kPorts] = {};
    const Request* front[kPorts] = {};
    for (unsigned port = 0; port < kPorts; port++) {
      ready[port] = !stored_[port] && (port >= kPriority || !write_back);
      checker.expect(((top_->req_ready_o >> port) & 1) == ready[port], "req_ready_o matches the entry model");
      arbitrated[port] = stored_[port] || (pending_[port] && ready[port]);
      front[port] = stored_[port] ? &entry_[port] : &request_[port];
    }
    bool hold_rmw = false;
    for (unsigned port = 0; port < kPriority; port++) {
      if ((pending_[port] || stored_[port]) && write_back) hold_rmw = true;
    }

    // arbiter model: priority ports in order, then queued scrubs, then the
    // round-robin requests in port order. Priority ports claim their banks
    // whenever they ask. The oldest round-robin request claims its banks from
    // every other, and each claims its banks from younger requests of its own
    // row.
    unsigned taken = held_;
    bool grant[kPorts] = {};
    for (unsigned port = 0; port < kPriority; port++) {
      if (arbitrated[port]) {
        grant[port] = (front[port]->banks & taken) == 0 && !(hold_rmw && rmw(*front[port]));
        taken |= front[port]->banks;
      } else if (pending_[port]) {
        taken |= request_[port].banks;
      }
    }
    unsigned waiting = 0;
    for (unsigned bank = 0; bank < kBanks; bank++) {
      if (!scrub_[bank].empty() && scrub_[bank].front().ready <= cycle_) waiting |= 1u << bank;
    }
    const unsigned scrubs = hold_rmw ? 0 : waiting & ~taken;
    taken |= waiting;
    bool oldest[kPorts] = {};
    for (unsigned port = kPriority; port < kPorts; port++) {
      oldest[port] = arbitrated[port];
      for (unsigned other = kPriority; other < kPorts; other++) {
        if (other != port && arbitrated[other] && older(other, port)) oldest[port] = false;
      }
    }
    for (unsigned port = kPriority; port < kPorts; port++) {
      if (!arbitrated[port]) continue;
      unsigned claimed = taken;
      for (unsigned other = kPriority; other < kPorts; other++) {
        if (other == port || !arbitrated[other] || !older(other, port)) continue;
        if (oldest[other] || front[other]->row == front[port]->row) claimed |= front[other]->banks;
      }
      grant[port] = (front[port]->banks & claimed) == 0 && !(hold_rmw && rmw(*front[port]));
      if (grant[port]) taken |= front[port]->banks;
    }
    for (unsigned port = 0; port < kPorts; port++) {
      if (arbitrated[port] && !grant[port]) conflicts++;
    }
    check_responses();

    // waits of the request at the front of each port, from the first cycle
    // that its entry is empty until its grant
    for (unsigned port = 0; port < kPorts; port++) {
      if (!stored_[port] && !pending_[port]) continue;
      if (grant[port]) {
        longest_wait[port] = std::max(longest_wait[port], wait_[port]);
        wait_[port] = 0;
      } else {
        wait_[port]++;
      }
    }

    unsigned held = scrubs;
    for (unsigned bank = 0; bank < kBanks; bank++) {
      if ((scrubs >> bank) & 1) apply_scrub(bank);
    }
    for (unsigned port = 0; port < kPorts; port++) {
      if (!grant[port]) continue;
      const Request& request = *front[port];
      grants[port]++;
      last_grant[port] = cycle_;
      if (request.write) {
        write_grants++;
        held |= apply_write(request);
      } else {
        read_grants++;
        expected_[port].push_back(expect_read(request, port >= kPriority));
      }
      for (unsigned bank = 0; bank < kBanks; bank++) {
        if ((request.banks >> bank) & 1) {
          last_access_[request.row][bank] = cycle_;
          if (request.write) last_write_[request.row][bank] = cycle_;
        }
      }
    }

    // entries: a taken request that is not granted waits in its entry
    for (unsigned port = 0; port < kPorts; port++) {
      if (stored_[port]) {
        if (grant[port]) stored_[port] = false;
      } else if (arbitrated[port]) {
        if (!grant[port]) {
          stored_[port] = true;
          entry_[port] = request_[port];
          stamp_[port] = cycle_;
        }
        pending_[port] = false;
      }
    }
    held_ = held;

    tick(top_.get(), context_.get(), watchdog_);
    cycle_++;
  }

  // Inverts one or two bits of a lane that no request touches nearby.
  void inject(bool double_error) {
    for (int attempt = 0; attempt < 16; attempt++) {
      const unsigned row = rng_() % kRows;
      const unsigned lane = rng_() % kLanes;
      const unsigned bank = lane / kLanesPerBank;
      if (last_access_[row][bank] + 5 > cycle_ || error_[row][lane] != Error::kNone) continue;
      if (in_flight(row, bank)) continue;
      const unsigned first = rng_() % 72;
      unsigned second = rng_() % 71;
      if (second >= first) second++;
      bool ok = flip(row, lane, first);
      if (double_error) ok = flip(row, lane, second) && ok;
      checker.expect(ok, "error injection path resolves");
      error_[row][lane] = double_error ? Error::kDouble : Error::kSingle;
      injected++;
      return;
    }
  }

  void queue(unsigned port, const Request& request) { directed_[port].push_back(request); }

  // Inverts the given bits (0 to 71) of one stored lane and records the error.
  void inject_bits(unsigned row, unsigned lane, std::initializer_list<unsigned> bits) {
    bool ok = true;
    for (unsigned bit : bits) ok = flip(row, lane, bit) && ok;
    checker.expect(ok, "error injection path resolves");
    error_[row][lane] = bits.size() == 1 ? Error::kSingle : Error::kDouble;
    injected++;
  }

  // Lanes that the buffer has reported corrected since the start of the run.
  long counted() const { return corrected_pulses; }
  bool last_single(unsigned port) const { return last_single_[port]; }
  bool last_double(unsigned port) const { return last_double_[port]; }

  // Forgets requests that were queued but not yet presented.
  void drop_queued(unsigned port) { directed_[port].clear(); }

  void clear_waits() {
    for (unsigned port = 0; port < kPorts; port++) longest_wait[port] = 0;
  }

  Request partial_write(unsigned row, unsigned bank) {
    Request request = whole_write(row, 1u << bank);
    request.lanes = 0x1u << (bank * kLanesPerBank);
    return request;
  }

  bool quiet() const {
    for (unsigned port = 0; port < kPorts; port++) {
      if (pending_[port] || stored_[port] || !directed_[port].empty() || !expected_[port].empty()) {
        return false;
      }
    }
    for (unsigned bank = 0; bank < kBanks; bank++) {
      if (!scrub_[bank].empty()) return false;
    }
    return count_due_.empty();
  }

  long scrubs_done = 0;
  long scrubs_dropped = 0;

  Request whole_write(unsigned row, unsigned banks) {
    Request request;
    request.write = true;
    request.row = row;
    request.banks = banks;
    request.lanes = lanes_of(banks);
    for (auto& lane : request.data) lane = rng_();
    return request;
  }

  Request read(unsigned row, unsigned banks) {
    Request request;
    request.row = row;
    request.banks = banks;
    return request;
  }

  static uint32_t lanes_of(unsigned banks) {
    uint32_t lanes = 0;
    for (unsigned bank = 0; bank < kBanks; bank++) {
      if ((banks >> bank) & 1) lanes |= 0xfu << (bank * kLanesPerBank);
    }
    return lanes;
  }

  // scrubs queued in one bank of the design, read through VPI
  unsigned scrub_occupancy(unsigned bank) {
    vpiHandle handle = vpi_handle_by_name(const_cast<PLI_BYTE8*>(kSlotPath), nullptr);
    checker.expect(handle != nullptr, "scrub queue state resolves");
    if (handle == nullptr) return 0;
    s_vpi_value value;
    value.format = vpiVectorVal;
    vpi_get_value(handle, &value);
    const uint32_t slots = (value.value.vector[0].aval >> (bank * kScrubSlots)) & 0xfu;
    return static_cast<unsigned>(__builtin_popcount(slots));
  }

  bool watchdog_expired() const { return watchdog_.expired(); }
  uint64_t now() const { return cycle_; }
  void final() { top_->final(); }

 private:
  // A write that replaces part of a word in any of its banks.
  static bool rmw(const Request& request) {
    if (!request.write) return false;
    for (unsigned bank = 0; bank < kBanks; bank++) {
      const unsigned nibble = (request.lanes >> (bank * kLanesPerBank)) & 0xf;
      if (((request.banks >> bank) & 1) && nibble != 0xf) return true;
    }
    return false;
  }

  // Round-robin request of port first ranks ahead of that of port second. A
  // waiting entry ranks by the cycle it was taken, and ahead of a request
  // taken in this cycle. Requests taken in the same cycle rank in port order.
  bool older(unsigned first, unsigned second) const {
    if (stored_[first] && stored_[second]) {
      return stamp_[first] < stamp_[second] || (stamp_[first] == stamp_[second] && first < second);
    }
    if (stored_[first] || stored_[second]) return stored_[first];
    return first < second;
  }

  Request random_request(const Traffic& traffic) {
    Request request;
    request.write = chance(rng_, traffic.write_percent);
    request.row = rng_() % kRows;
    const unsigned shape = rng_() % 10;
    if (shape < 3) {
      request.banks = 0xff;
    } else if (shape < 6) {
      request.banks = 1u << (rng_() % kBanks);
    } else {
      request.banks = 1 + rng_() % 0xff;
    }
    for (auto& lane : request.data) lane = rng_();
    request.lanes = 0;
    for (unsigned bank = 0; bank < kBanks; bank++) {
      uint32_t nibble = 0xf;
      if (chance(rng_, traffic.partial_percent)) nibble = rng_() % 16;
      request.lanes |= nibble << (bank * kLanesPerBank);
    }
    // lanes outside the requested banks are ignored by the buffer
    if (chance(rng_, 50)) request.lanes &= lanes_of(request.banks);
    return request;
  }

  void drive() {
    uint64_t valid = 0;
    uint64_t write = 0;
    for (unsigned port = 0; port < kPorts; port++) {
      const Request& request = request_[port];
      valid |= uint64_t{pending_[port]} << port;
      write |= uint64_t{request.write} << port;
      set_field(top_->req_row_i, port * 8, 8, request.row);
      set_field(top_->req_banks_i, port * kBanks, kBanks, request.banks);
      set_field(top_->req_lanes_i, port * kLanes, kLanes, request.lanes);
      for (unsigned lane = 0; lane < kLanes; lane++) {
        set_lane(top_->req_wdata_i, port * kLanes + lane, request.data[lane]);
      }
    }
    top_->req_valid_i = valid;
    top_->req_write_i = write;
  }

  // A read-modify-write counts the corrected lanes it keeps, unless a scrub of
  // the row is queued, and writes them back corrected.
  unsigned apply_write(const Request& request) {
    unsigned rmw = 0;
    long counted = 0;
    for (unsigned bank = 0; bank < kBanks; bank++) {
      if (((request.banks >> bank) & 1) == 0) continue;
      const unsigned nibble = (request.lanes >> (bank * kLanesPerBank)) & 0xf;
      if (nibble != 0xf) rmw |= 1u << bank;
      const bool pending = scrub_queued(bank, request.row);
      for (unsigned offset = 0; offset < kLanesPerBank; offset++) {
        const unsigned lane = bank * kLanesPerBank + offset;
        if ((nibble >> offset) & 1) {
          data_[request.row][lane] = request.data[lane];
          error_[request.row][lane] = Error::kNone;
        } else if (error_[request.row][lane] == Error::kSingle) {
          counted += !pending;
          error_[request.row][lane] = Error::kNone;
        }
      }
    }
    if (rmw != 0) partial_grants++;
    if (counted != 0) count_due_[cycle_ + kScrubDelay] += counted;
    return rmw;
  }

  bool scrub_queued(unsigned bank, unsigned row) const {
    for (const Scrub& scrub : scrub_[bank]) {
      if (scrub.row == row) return true;
    }
    return false;
  }

  // A scrub rewrites its word with every single-bit error corrected.
  void apply_scrub(unsigned bank) {
    const unsigned row = scrub_[bank].front().row;
    scrub_[bank].pop_front();
    for (unsigned offset = 0; offset < kLanesPerBank; offset++) {
      Error& error = error_[row][bank * kLanesPerBank + offset];
      if (error == Error::kSingle) error = Error::kNone;
    }
    last_access_[row][bank] = cycle_;
    last_write_[row][bank] = cycle_;
    scrubs_done++;
  }

  // A read counts its corrected lanes, unless a scrub of the row is already
  // queued. A round-robin read that counts a lane queues a scrub of the row.
  Response expect_read(const Request& request, bool queues_scrub) {
    Response response;
    response.due = cycle_ + kLatency;
    response.banks = request.banks;
    long counted = 0;
    for (unsigned bank = 0; bank < kBanks; bank++) {
      if (((request.banks >> bank) & 1) == 0) continue;
      unsigned singles = 0;
      for (unsigned offset = 0; offset < kLanesPerBank; offset++) {
        const unsigned lane = bank * kLanesPerBank + offset;
        const Error error = error_[request.row][lane];
        response.data[lane] = data_[request.row][lane];
        response.compare[lane] = error != Error::kDouble;
        response.single |= error == Error::kSingle;
        response.double_error |= error == Error::kDouble;
        singles += error == Error::kSingle;
      }
      if (singles == 0 || scrub_queued(bank, request.row)) continue;
      counted += singles;
      if (!queues_scrub) continue;
      if (scrub_[bank].size() < kScrubSlots) {
        scrub_[bank].push_back(Scrub{request.row, cycle_ + kScrubDelay});
      } else {
        scrubs_dropped++;
      }
    }
    if (counted != 0) count_due_[cycle_ + kScrubDelay] += counted;
    return response;
  }

  void check_responses() {
    for (unsigned port = 0; port < kPorts; port++) {
      const bool valid = (top_->rsp_valid_o >> port) & 1;
      const bool due = !expected_[port].empty() && expected_[port].front().due == cycle_;
      checker.expect(valid == due, "rsp_valid_o exactly three cycles after a read grant");
      if (!due) continue;
      const Response& response = expected_[port].front();
      bool match = true;
      for (unsigned lane = 0; lane < kLanes; lane++) {
        if (!response.compare[lane] || ((response.banks >> (lane / kLanesPerBank)) & 1) == 0) {
          continue;
        }
        match &= get_lane(top_->rsp_rdata_o, port * kLanes + lane) == response.data[lane];
      }
      const bool single = (top_->rsp_single_o >> port) & 1;
      const bool double_error = (top_->rsp_double_o >> port) & 1;
      checker.expect(match, "read data matches model after correction");
      checker.expect(single == response.single, "rsp_single_o flags a corrected lane");
      checker.expect(double_error == response.double_error, "rsp_double_o flags a double error");
      singles_seen += single;
      doubles_seen += double_error;
      last_single_[port] = single;
      last_double_[port] = double_error;
      expected_[port].pop_front();
    }
    long due = 0;
    auto found = count_due_.find(cycle_);
    if (found != count_due_.end()) {
      due = found->second;
      count_due_.erase(found);
    }
    checker.expect(static_cast<long>(top_->ecc_corrected_o) == due,
                   "ecc_corrected_o counts the corrected lanes three cycles after the grant");
    corrected_pulses += top_->ecc_corrected_o;
  }

  bool in_flight(unsigned row, unsigned bank) const {
    for (unsigned port = 0; port < kPorts; port++) {
      if (pending_[port] && request_[port].row == row && ((request_[port].banks >> bank) & 1)) {
        return true;
      }
      if (stored_[port] && entry_[port].row == row && ((entry_[port].banks >> bank) & 1)) {
        return true;
      }
    }
    return false;
  }

  bool flip(unsigned row, unsigned lane, unsigned bit) {
    const unsigned bank = lane / kLanesPerBank;
    const unsigned offset = lane % kLanesPerBank;
    const std::string base = std::string(kBankPath) + std::to_string(bank) + "].";
    if (bit < 64) return flip_stored_bit(base + "u_data.mem", row, offset * 64 + bit);
    return flip_stored_bit(base + "u_check.mem", row, offset * 8 + (bit - 64));
  }

  void drop_in_flight() {
    for (unsigned port = 0; port < kPorts; port++) {
      pending_[port] = false;
      stored_[port] = false;
      wait_[port] = 0;
      directed_[port].clear();
      expected_[port].clear();
    }
    for (auto& queue : scrub_) queue.clear();
    count_due_.clear();
    held_ = 0;
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Top> top_;
  Watchdog watchdog_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 100;
  uint64_t data_[kRows][kLanes] = {};
  Error error_[kRows][kLanes] = {};
  uint64_t last_access_[kRows][kBanks] = {};
  uint64_t last_write_[kRows][kBanks] = {};
  unsigned held_ = 0;
  std::deque<Scrub> scrub_[kBanks];
  std::map<uint64_t, long> count_due_;
  bool last_single_[kPorts] = {};
  bool last_double_[kPorts] = {};
  long wait_[kPorts] = {};
  bool pending_[kPorts] = {};
  bool stored_[kPorts] = {};
  uint64_t stamp_[kPorts] = {};
  Request request_[kPorts];
  Request entry_[kPorts];
  std::deque<Request> directed_[kPorts];
  std::deque<Response> expected_[kPorts];
};

// ============================================================================
// Scenarios
// ============================================================================

static void settle(Bench& bench) {
  const Traffic idle;
  while (!bench.quiet() && !bench.watchdog_expired()) bench.cycle(idle);
  for (unsigned cycle = 0; cycle < kLatency + 1; cycle++) bench.cycle(idle);
}

// Grants per cycle for back-to-back requests on port 0.
static double stream_rate(Bench& bench, const Request& pattern, unsigned count) {
  for (unsigned index = 0; index < count; index++) {
    Request request = pattern;
    request.row = index % kRows;
    bench.queue(0, request);
  }
  const uint64_t start = bench.now();
  const long before = bench.grants[0];
  const Traffic idle;
  while (bench.grants[0] - before < static_cast<long>(count) && !bench.watchdog_expired()) {
    bench.cycle(idle);
  }
  const double rate = static_cast<double>(count) / static_cast<double>(bench.now() - start);
  settle(bench);
  return rate;
}

// Longest wait of each port while the round-robin ports all write part of bank 0 back to back, so
// that every grant holds the bank for two cycles, or with the two-bank pattern of wide. The
// priority ports add the pattern given by priority(), and the run ends with every queue drained.
template <typename Pattern>
static void contend(Bench& bench, unsigned cycles, Pattern priority, bool wide = false) {
  const Traffic idle;
  bench.clear_waits();
  const uint64_t start = bench.now();
  while (bench.now() - start < cycles && !bench.watchdog_expired()) {
    for (unsigned port = kPriority; port < kPorts; port++) {
      const unsigned row = (bench.now() + port) % kRows;
      const uint64_t time = bench.now() - start;
      if (!wide) {
        bench.queue(port, bench.partial_write(row, 0));
      } else if (port == kPorts - 1 && time >= 2) {
        Request request = bench.partial_write(row, 0);
        request.banks = 0x3;
        bench.queue(port, request);
      } else if (port - kPriority < 2 && time >= port - kPriority) {
        bench.queue(port, bench.partial_write(row, port - kPriority));
      }
    }
    priority(bench.now() - start);
    bench.cycle(idle);
    for (unsigned port = kPriority; port < kPorts; port++) bench.drop_queued(port);
  }
  settle(bench);
}

static long longest(const Bench& bench, unsigned first, unsigned last) {
  long worst = 0;
  for (unsigned port = first; port < last; port++) worst = std::max(worst, bench.longest_wait[port]);
  return worst;
}

static void arbitration(Bench& bench) {
  contend(bench, 4000, [](uint64_t) {});
  const long rr_only = longest(bench, kPriority, kPorts);
  std::printf("longest round-robin wait, %u clients on one bank: %ld cycles (bound %u)\n", kRoundRobin,
              rr_only, kWaitBound);
  bench.checker.expect(rr_only == static_cast<long>(kWaitBound),
                       "round-robin clients wait exactly the bound in the worst case");

  // One client writes part of banks 0 and 1. Two others, started a cycle apart, write part of bank 0
  // and of bank 1, so the two banks are never free together unless the client claims them.
  contend(bench, 4000, [](uint64_t) {}, true);
  const long wide = longest(bench, kPorts - 1, kPorts);
  std::printf("longest wait of a two-bank client among one-bank clients: %ld cycles (bound %u)\n", wide,
              kWaitBound);
  bench.checker.expect(wide <= static_cast<long>(kWaitBound), "a two-bank client is not starved");
  if (kPriority == 0) return;

  // output-stationary drain: port 0 writes whole rows for 32 cycles of every 73
  contend(bench, 6000, [&bench](uint64_t time) {
    if (time % 73 == 0) {
      for (unsigned row = 0; row < kDrainRows; row++) bench.queue(0, bench.whole_write(row, 0xff));
    }
  });
  const long os_drain = longest(bench, kPriority, kPorts);
  std::printf("longest round-robin wait with a %u-row drain: %ld cycles (bound %u)\n", kDrainRows,
              os_drain, kWaitBound + kDrainRows);
  bench.checker.expect(os_drain <= static_cast<long>(kWaitBound + kDrainRows),
                       "round-robin wait within the bound plus one drain");
  bench.checker.expect(longest(bench, 0, 1) <= 1, "the drain waits at most one cycle");

  // input-stationary drain: port p writes bank p for 4 cycles of every 8
  contend(bench, 6000, [&bench](uint64_t time) {
    if (time % 8 == 0) {
      for (unsigned port = 0; port < kPriority; port++) {
        for (unsigned step = 0; step < 4; step++) {
          bench.queue(port, bench.whole_write((time / 8 + step) % kRows, 1u << (port % 8)));
        }
      }
    }
  });
  const long is_drain = longest(bench, kPriority, kPorts);
  std::printf("longest round-robin wait with input-stationary drains: %ld cycles (bound %u), "
              "longest priority wait %ld\n", is_drain, kWaitBound + 12, longest(bench, 0, kPriority));
  bench.checker.expect(is_drain <= static_cast<long>(kWaitBound + 12),
                       "round-robin wait within the bound plus three drain windows");
  bench.checker.expect(longest(bench, 0, kPriority) <= 1, "priority clients wait at most one cycle");
}

// Injected single-bit errors are counted once per lane, in one word, in several words read in the
// same cycle, and across re-reads. A corrected word is written back, so a later read finds it clean.
static void corrected_counts(Bench& bench) {
  const unsigned first = kPorts - 1;
  const unsigned second = kPorts - 2;
  const unsigned spare = 8;
  settle(bench);

  // three lanes of the word in bank 5 and one in bank 1, one of them a check bit
  const unsigned one_word = 10;
  bench.queue(0, bench.whole_write(one_word, 0xff));
  settle(bench);
  bench.inject_bits(one_word, 5 * 4 + 0, {3});
  bench.inject_bits(one_word, 5 * 4 + 2, {70});
  bench.inject_bits(one_word, 5 * 4 + 3, {63});
  bench.inject_bits(one_word, 1 * 4 + 1, {17});
  long before = bench.counted();
  bench.queue(first, bench.read(one_word, 0xff));
  settle(bench);
  std::printf("one read of four corrected lanes in two words counted %ld\n", bench.counted() - before);
  bench.checker.expect(bench.counted() - before == 4, "every corrected lane of a read is counted");
  bench.checker.expect(bench.last_single(first), "the read reports a corrected lane");
  for (unsigned cycle = 0; cycle < spare; cycle++) bench.cycle(Traffic{});
  before = bench.counted();
  bench.queue(first, bench.read(one_word, 0xff));
  settle(bench);
  bench.checker.expect(bench.counted() == before, "a scrubbed word is not counted again");
  bench.checker.expect(!bench.last_single(first), "a scrubbed word reads back clean");

  // five lanes in four words read by two ports in one cycle, then read again at once, and a
  // double-bit lane that must stay visible
  const unsigned two_ports = 20;
  bench.queue(0, bench.whole_write(two_ports, 0xff));
  settle(bench);
  bench.inject_bits(two_ports, 0 * 4 + 0, {0});
  bench.inject_bits(two_ports, 2 * 4 + 0, {40});
  bench.inject_bits(two_ports, 2 * 4 + 1, {66});
  bench.inject_bits(two_ports, 4 * 4 + 3, {12});
  bench.inject_bits(two_ports, 7 * 4 + 2, {55});
  bench.inject_bits(two_ports, 6 * 4 + 1, {5, 9});
  before = bench.counted();
  bench.queue(first, bench.read(two_ports, 0x0f));
  bench.queue(second, bench.read(two_ports, 0xf0));
  bench.queue(first, bench.read(two_ports, 0x0f));
  bench.queue(second, bench.read(two_ports, 0xf0));
  settle(bench);
  std::printf("two reads of five corrected lanes in four words, each read twice, counted %ld\n",
              bench.counted() - before);
  bench.checker.expect(bench.counted() - before == 5, "each stored single-bit error is counted once");
  for (unsigned cycle = 0; cycle < spare; cycle++) bench.cycle(Traffic{});
  before = bench.counted();
  bench.queue(second, bench.read(two_ports, 0xf0));
  settle(bench);
  bench.checker.expect(bench.counted() == before, "scrubbed words are not counted again");
  bench.checker.expect(!bench.last_single(second), "scrubbed words read back clean");
  bench.checker.expect(bench.last_double(second), "a double-bit error survives the scrub");

  // a partial write keeps a corrected lane and replaces another
  const unsigned partial = 30;
  bench.queue(0, bench.whole_write(partial, 0xff));
  settle(bench);
  bench.inject_bits(partial, 3 * 4 + 1, {21});
  bench.inject_bits(partial, 3 * 4 + 2, {68});
  before = bench.counted();
  Request write = bench.whole_write(partial, 1u << 3);
  write.lanes = 0x3u << (3 * 4);
  bench.queue(first, write);
  settle(bench);
  bench.checker.expect(bench.counted() - before == 1, "a partial write counts the lane it keeps");
  before = bench.counted();
  bench.queue(first, bench.read(partial, 1u << 3));
  settle(bench);
  bench.checker.expect(bench.counted() == before && !bench.last_single(first),
                       "a partial write scrubs the lanes it keeps");
}

// The scrub queue of one bank at its limit. Three round-robin reads of rows with a corrected lane
// are granted back to back, and a priority port then holds the bank, so the three scrubs wait
// together. A priority read counts a corrected lane each time and queues no scrub.
static void scrub_queue_limit(Bench& bench) {
  if (kPriority == 0) return;
  const unsigned reader = kPorts - 1;
  const unsigned rows[3] = {40, 41, 42};
  settle(bench);
  for (unsigned row : rows) bench.queue(0, bench.whole_write(row, 0xff));
  settle(bench);
  for (unsigned row : rows) bench.inject_bits(row, 1, {7});
  const long before = bench.counted();
  for (unsigned row : rows) bench.queue(reader, bench.read(row, 0x01));
  unsigned peak = 0;
  const Traffic idle;
  for (unsigned cycle = 0; cycle < 16; cycle++) {
    if (cycle == 3) {
      for (unsigned step = 0; step < 8; step++) bench.queue(0, bench.whole_write(100 + step, 0x01));
    }
    bench.cycle(idle);
    peak = std::max(peak, bench.scrub_occupancy(0));
  }
  settle(bench);
  std::printf("scrub queue of bank 0 behind a priority port: %u of %u slots\n", peak, kScrubSlots);
  bench.checker.expect(peak == 3, "three round-robin reads fill the scrub queue to its bound of three");
  bench.checker.expect(bench.counted() - before == 3, "each of the three reads counts its lane");
  bench.checker.expect(bench.scrub_occupancy(0) == 0, "the queued scrubs drain once the bank is free");

  const unsigned row = 50;
  bench.queue(0, bench.whole_write(row, 0xff));
  settle(bench);
  bench.inject_bits(row, 1 * 4 + 2, {30});
  long mark = bench.counted();
  bench.queue(1, bench.read(row, 0x02));
  settle(bench);
  bench.queue(1, bench.read(row, 0x02));
  settle(bench);
  bench.checker.expect(bench.counted() - mark == 2, "a priority read counts the lane each time");
  bench.checker.expect(bench.last_single(1), "a priority read leaves the lane unscrubbed");
  mark = bench.counted();
  bench.queue(reader, bench.read(row, 0x02));
  settle(bench);
  bench.queue(reader, bench.read(row, 0x02));
  settle(bench);
  bench.checker.expect(bench.counted() - mark == 1, "a round-robin read counts the lane and scrubs it");
  bench.checker.expect(!bench.last_single(reader), "the round-robin read's scrub corrects the word");
}

// A write that waits in its entry behind a read-modify-write of bank 0 is
// granted ahead of a read of its row that another port asks for one cycle
// later, and the read returns the written data.
static void taken_order(Bench& bench) {
  const unsigned blocker = kPorts - 3;
  const unsigned writer = kPorts - 1;
  const unsigned reader = kPorts - 2;
  const unsigned row = 60;
  settle(bench);
  bench.queue(blocker, bench.partial_write(row + 1, 0));
  bench.queue(writer, bench.whole_write(row, 0x01));
  const Traffic idle;
  bench.cycle(idle);
  bench.queue(reader, bench.read(row, 0x01));
  settle(bench);
  std::printf("write taken behind a read-modify-write granted at +%llu, later read at +%llu\n",
              static_cast<unsigned long long>(bench.last_grant[writer] - bench.last_grant[blocker]),
              static_cast<unsigned long long>(bench.last_grant[reader] - bench.last_grant[blocker]));
  bench.checker.expect(bench.last_grant[writer] > bench.last_grant[blocker],
                       "the write waits in its entry behind the read-modify-write");
  bench.checker.expect(bench.last_grant[reader] > bench.last_grant[writer],
                       "a later read of another port does not overtake a waiting write");
}

#ifdef BANKBUF_ACC
// Vector slots: the lane read of port 10 takes one slot's four banks every cycle while landing
// ports 8 and 9 write two banks each of the other slot, and no port may wait.
static void vector_slots(Bench& bench) {
  constexpr unsigned kLaneRead = 10;
  constexpr unsigned kReads = 512;
  for (unsigned slot = 0; slot < 2; slot++) {
    const unsigned computing = 0xfu << (4 * slot);
    const unsigned loading = 0xfu << (4 * (1 - slot));
    const unsigned low_pair = loading & 0x33u;
    const unsigned high_pair = loading & 0xccu;
    for (unsigned index = 0; index < kReads; index++) {
      bench.queue(kLaneRead, bench.read(index % kRows, computing));
      bench.queue(8, bench.whole_write(index % kRows, low_pair));
      bench.queue(9, bench.whole_write(index % kRows, high_pair));
    }
    bench.clear_waits();
    const uint64_t start = bench.now();
    const long before = bench.grants[kLaneRead];
    const Traffic idle;
    while (bench.grants[kLaneRead] - before < static_cast<long>(kReads) && !bench.watchdog_expired()) {
      bench.cycle(idle);
    }
    const uint64_t cycles = bench.now() - start;
    settle(bench);
    const long wait = std::max({bench.longest_wait[8], bench.longest_wait[9], bench.longest_wait[kLaneRead]});
    std::printf("vector slot %u: %u lane reads of 128 B in %llu cycles beside two landing ports, longest "
                "wait %ld\n", slot, kReads, static_cast<unsigned long long>(cycles), wait);
    bench.checker.expect(wait == 0, "lane read and landing ports on separate banks never wait");
    bench.checker.expect(cycles <= kReads + 1, "lane read of one slot at one grant per cycle");
  }
}
#endif

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  bench.reset();

  // fill every row with whole-word writes
  for (unsigned row = 0; row < kRows; row++) bench.queue(0, bench.whole_write(row, 0xff));
  settle(bench);

  // bandwidth of one port
  const double read_rate = stream_rate(bench, bench.read(0, 0xff), 512);
  const double write_rate = stream_rate(bench, bench.whole_write(0, 0xff), 512);
  Request partial = bench.whole_write(0, 0xff);
  partial.lanes = 0x77777777u;
  const double partial_rate = stream_rate(bench, partial, 512);
  std::printf("port 0 rows per cycle: read %.3f, whole write %.3f, partial write %.3f\n",
              read_rate, write_rate, partial_rate);
  bench.checker.expect(read_rate > 0.99, "full-row reads every cycle (256 B/cycle)");
  bench.checker.expect(write_rate > 0.99, "whole-word writes every cycle (256 B/cycle)");
  bench.checker.expect(partial_rate > 0.49 && partial_rate < 0.51,
                       "partial writes hold their banks for two cycles");

  arbitration(bench);
  corrected_counts(bench);
  scrub_queue_limit(bench);
  taken_order(bench);
#ifdef BANKBUF_ACC
  vector_slots(bench);
#endif

  // random traffic with contention on every port, errors injected
  Traffic busy;
  busy.request_percent = 70;
  busy.priority_percent = 15;
  Traffic light;
  light.request_percent = 25;
  light.priority_percent = 10;
  const uint64_t reset_at = bench.now() + 40000;
  for (int cycle = 0; cycle < 80000 && !bench.watchdog_expired(); cycle++) {
    const bool near_reset = bench.now() + 20 > reset_at && bench.now() < reset_at + 200;
    bench.cycle(((cycle / 2000) % 2) ? busy : light);
    if (!near_reset && cycle % 41 == 5) bench.inject(false);
    if (!near_reset && cycle % 211 == 9) bench.inject(true);
    if (bench.now() == reset_at) {
      bench.reset_in_traffic();
      settle(bench);
    }
  }

  std::printf("grants per port:");
  for (unsigned port = 0; port < kPorts; port++) std::printf(" %ld", bench.grants[port]);
  std::printf("\nreads %ld, writes %ld (partial %ld), blocked %ld, rewrites after reset %ld\n",
              bench.read_grants, bench.write_grants, bench.partial_grants, bench.conflicts,
              bench.rewrites_after_reset);
  std::printf("injected %ld errors, %ld responses single, %ld double, %ld lanes counted, %ld scrubs\n",
              bench.injected, bench.singles_seen, bench.doubles_seen, bench.corrected_pulses,
              bench.scrubs_done);
  for (unsigned port = 0; port < kPorts; port++) {
    bench.checker.expect(bench.grants[port] > 1000, "every port was granted");
  }
  bench.checker.expect(bench.partial_grants > 5000, "partial writes were exercised");
  bench.checker.expect(bench.conflicts > 5000, "bank conflicts were exercised");
  bench.checker.expect(bench.singles_seen > 100, "single errors were seen and corrected");
  bench.checker.expect(bench.doubles_seen > 20, "double errors were seen and flagged");
  bench.checker.expect(bench.scrubs_done > 100, "corrected words were scrubbed");
  bench.checker.expect(bench.scrubs_dropped == 0, "no scrub was dropped");
  bench.checker.expect(!bench.watchdog_expired(), "cycle watchdog");
  bench.final();
  return bench.checker.finish();
}
