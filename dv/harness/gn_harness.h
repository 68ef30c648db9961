// ============================================================================
// gn_harness.h : Verilator harness around gn_top
// ============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "gn_bits.h"
#include "gn_command.h"
#include "gn_memory.h"

class Vgn_tb_top;

namespace gn {

// Thrown when a test runs past its cycle budget.
struct WatchdogExpired : std::runtime_error {
  explicit WatchdogExpired(const std::string& text) : std::runtime_error(text) {}
};

// ============================================================================
// Agent state
// ============================================================================

// one error response to inject on an HBM port
struct PortFault {
  bool     armed       = false;
  bool     write       = false;
  unsigned pu          = 0;
  bool     by_address  = true;
  uint64_t address     = 0;
  unsigned burst_count = 0;
  uint8_t  resp        = 2;
  unsigned delay       = 0;
  bool     hit         = false;
  uint64_t hit_addr    = 0;
  uint8_t  hit_id      = 0;
  uint64_t hit_cycle   = 0;
};

// Random stalls on the HBM ports. Every rule of the AXI handshake still holds:
// a valid beat is held until it is taken, bursts of one ID are never
// interleaved and ID 0 returns in issue order.
struct Backpressure {
  bool     enabled       = false;
  unsigned ar_stall      = 30;
  unsigned aw_stall      = 30;
  unsigned w_stall       = 30;
  unsigned r_gap         = 25;
  bool     interleave    = true;
  unsigned b_delay_limit = 120;
};

// Second HBM timing profile. Each read burst takes its own latency, drawn
// uniformly from latency_min to latency_max, so bursts of different IDs
// return out of order. Every pseudo-channel refreshes for refresh_gap cycles
// in every refresh_period. The gap of channel 0 of PU 0 starts at
// refresh_start, channel 1 of a PU half a period after channel 0, and PU p
// p / (2 num_pu) of a period after PU 0. In a gap the read port of the
// channel takes no AR and presents no new R beat, and the write port of its
// PU takes no AW and presents no new B for a burst on that channel.
struct HbmProfile {
  bool     enabled        = false;
  unsigned latency_min    = 100;
  unsigned latency_max    = 200;
  unsigned refresh_period = 1000;
  unsigned refresh_gap    = 80;
  uint64_t refresh_start  = 0;
};

struct ProfileCounts {
  uint64_t r_refresh_gaps  = 0;
  uint64_t ar_refresh_held = 0;
  uint64_t aw_refresh_held = 0;
  uint64_t b_refresh_held  = 0;
  uint64_t out_of_order    = 0;
  uint64_t overtakable     = 0;
  unsigned latency_low     = ~0u;
  unsigned latency_high    = 0;
};

// Stalls of the host model where it is the manager, and of the MSI sink, each
// drawn uniformly per transfer. The host raises its AW, every W beat and its
// AR 1 to valid_delay cycles after the previous step. It raises BREADY and
// RREADY only after it has seen the valid, 1 to ready_delay cycles later, on
// every B and R beat. The MSI sink does the same with AWREADY and WREADY (1
// to msi_ready_delay cycles) and returns every B 5 to 4 + msi_b_delay cycles
// after it has taken the write.
struct HostStall {
  bool     enabled         = false;
  unsigned valid_delay     = 8;
  unsigned ready_delay     = 6;
  unsigned msi_ready_delay = 8;
  unsigned msi_b_delay     = 80;
};

struct HostStallCounts {
  uint64_t writes        = 0;
  uint64_t reads         = 0;
  uint64_t aw_delayed    = 0;
  uint64_t w_delayed     = 0;
  uint64_t ar_delayed    = 0;
  uint64_t b_ready_low   = 0;
  uint64_t r_ready_low   = 0;
  uint64_t msi_aw_stalls = 0;
  uint64_t msi_w_stalls  = 0;
  uint64_t msi_b_delayed = 0;
};

// stall events seen on the ports, to show that a mode took effect
struct StallCounts {
  uint64_t ar_stalls   = 0;
  uint64_t aw_stalls   = 0;
  uint64_t w_stalls    = 0;
  uint64_t r_gaps      = 0;
  uint64_t interleaved = 0;
  uint64_t b_delayed   = 0;
};

struct ReadBurst {
  uint8_t              id;
  uint64_t             addr;
  unsigned             beats;
  uint64_t             ready_cycle;
  uint8_t              resp;
  unsigned             next_beat = 0;
  std::vector<uint8_t> data;
};

struct ReadPort {
  unsigned              pu;
  unsigned              channel;
  std::deque<ReadBurst> bursts;
  int                   active              = -1;
  unsigned              accepted            = 0;
  unsigned              reserved_stall      = 0;
  unsigned              weight_stall_cycles = 0;
  Bits                  last_req;
  bool                  last_ar_pending     = false;
  uint64_t              ar_raised           = 0;
  bool                  r_held              = false;
  uint64_t              held_addr           = 0;
  unsigned              held_beat           = 0;
  bool                  open_burst          = false;
  uint64_t              open_addr           = 0;
  uint8_t               open_id             = 0;
};

struct WriteBurst {
  uint64_t             addr;
  unsigned             beats;
  unsigned             received = 0;
  uint8_t              resp     = 0;
  unsigned             delay    = 0;
  std::vector<uint8_t> data;
  std::vector<uint8_t> strb;
};

struct PendingResponse {
  uint64_t   due;
  WriteBurst burst;
};

struct WritePort {
  std::deque<WriteBurst>      awaiting_data;
  std::deque<PendingResponse> responses;
  unsigned                    accepted = 0;
  Bits                        last_req;
  bool                        last_aw_pending = false;
  bool                        last_w_pending  = false;
  bool                        hold_now        = false;
  bool                        b_held          = false;
};

struct TempStep {
  uint64_t cycle;
  bool     valid;
  unsigned code;
};

struct ArEvent {
  uint64_t cycle;
  unsigned beats;
};

// ============================================================================
// Harness
// ============================================================================

class Harness {
 public:
  Harness(const Config& cfg, uint64_t seed);
  ~Harness();

  const Config& config() const { return cfg_; }
  uint64_t      cycle() const { return cycle_; }
  uint64_t      reset_release() const { return reset_release_; }

  // cycles from the rise of rst_ni to the first cycle in which the ports accept
  static constexpr unsigned kResetCycles = 3;

  // clock, reset and budget
  void tick();
  void run(uint64_t cycles);
  void set_reset(bool asserted);
  void power_on_reset();
  void set_watchdog(uint64_t cycles) { watchdog_limit_ = cycle_ + cycles; }

  // APB manager
  uint32_t apb_read(uint16_t address, bool* slverr = nullptr);
  void     apb_write(uint16_t address, uint32_t data, bool* slverr = nullptr);

  // host AXI4 manager, one transaction at a time
  uint8_t              host_write(uint64_t address, const std::vector<uint8_t>& bytes, uint8_t burst = 1,
                                  unsigned size = 6);
  std::vector<uint8_t> host_read(uint64_t address, unsigned count, uint8_t* resp = nullptr);

  // HBM memories and models
  std::vector<SparseMemory>                 memory;
  std::vector<std::map<uint64_t, unsigned>> beat_reads;
  std::vector<std::set<uint64_t>>           written_bytes;
  std::vector<uint64_t>                     last_b_cycle;
  std::vector<uint64_t>                     first_ar_cycle;
  unsigned                                  read_latency  = 150;
  std::vector<unsigned>                     port_latency;  // per read port, 0 for read_latency
  unsigned                                  write_latency = 60;
  bool                                      reorder       = true;
  Backpressure                              backpressure;
  StallCounts                               stalls;
  std::vector<PortFault>                    faults;
  HbmProfile                                profile;
  ProfileCounts                             profile_counts;
  HostStall                                 host_stall;
  HostStallCounts                           host_stalls;

  // Holds on single ports, apart from the backpressure mode: ARREADY of a
  // read port low until a cycle, and AWREADY and WREADY of a PU's write port
  // low until a cycle and then on a share of the cycles. The held cycles in
  // which a valid was waiting are counted.
  std::vector<uint64_t> ar_hold_until;
  std::vector<uint64_t> write_hold_until;
  std::vector<unsigned> write_stall_percent;
  std::vector<uint64_t> ar_held_cycles;
  std::vector<uint64_t> write_held_cycles;

  // MSI sink
  unsigned msi_count       = 0;
  uint64_t msi_address     = 0;
  uint32_t msi_data        = 0;
  uint8_t  msi_inject_resp = 0;

  // temperature sensor scripts, one per PU, with this reading before a
  // PU's first step
  static constexpr unsigned          kIdleTempCode = 300;
  std::vector<std::vector<TempStep>> temp_script;

  // AR handshakes per read port while log_reads is set, and R beats taken,
  // the cycle of the last one and strobed bytes written per PU since
  // construction
  bool                              log_reads = false;
  std::vector<std::vector<ArEvent>> ar_log;
  std::vector<uint64_t>             r_beats;
  std::vector<uint64_t>             last_r_cycle;
  std::vector<uint64_t>             strobed_bytes;

  // protocol and data check failures seen so far
  std::vector<std::string> errors;

  // outputs found high in reset, kept apart so that one reset fault does not
  // fail every test
  std::vector<std::string> reset_errors;
  void                     fail(const std::string& text);

  // ready outputs found low in the first cycle after the reset release
  std::vector<std::string> first_cycle_low;
  bool                     first_cycle_checked = false;

  void     mark_first_reads();
  unsigned weight_stalls(unsigned pu) const;
  unsigned write_bursts(unsigned pu) const { return write_ports_[pu].accepted; }
  bool     writes_open(unsigned pu) const;
  unsigned reads_outstanding(unsigned pu) const;
  bool quiet_ports() const;
  bool refreshing(unsigned port, uint64_t cycle) const;

 private:
  void drive_inputs();
  void sample_outputs();
  void observe();
  void advance();

  void observe_apb();
  void observe_host();
  void observe_msi();
  void observe_read_port(unsigned port);
  void observe_write_port(unsigned pu);
  void check_reset_quiet();
  void apb_wait_release();
  void record_first_ready();

  void advance_read_port(unsigned port);
  void advance_write_port(unsigned pu);
  void advance_msi();
  void advance_temp();

  bool inject(bool write, unsigned pu, uint64_t address, unsigned beats, uint8_t id, unsigned count,
              uint8_t* resp, unsigned* delay);
  bool stall(unsigned percent);
  unsigned host_delay();
  bool     ready_due(uint64_t& due, bool valid, bool ready, unsigned limit);
  bool write_held(unsigned pu);

  Config                      cfg_;
  std::unique_ptr<Vgn_tb_top> dut_;
  std::mt19937_64             random_;
  std::mt19937_64             hold_random_;
  std::mt19937_64             profile_random_;
  std::mt19937_64             host_random_;
  uint64_t                    cycle_          = 0;
  uint64_t                    watchdog_limit_ = 1000000;
  bool                        reset_asserted_ = true;
  int                         assert_errors_  = 0;
  uint64_t                    reset_release_  = 0;

  HbmRdLayout rd_;
  HbmWrLayout wr_;
  HostLayout  host_;
  MsiLayout   msi_;
  ApbLayout   apb_;
  TempLayout  temp_;

  Bits apb_req_, apb_rsp_;
  Bits host_req_, host_rsp_;
  Bits msi_req_, msi_rsp_;
  Bits rd_req_, rd_rsp_;
  Bits wr_req_, wr_rsp_;
  Bits temp_in_;

  std::vector<ReadPort>  read_ports_;
  std::vector<WritePort> write_ports_;

  // host manager state
  bool                 host_aw_pending_ = false;
  bool                 host_w_pending_  = false;
  bool                 host_ar_pending_ = false;
  bool                 host_b_seen_     = false;
  uint8_t              host_b_resp_     = 0;
  unsigned             host_w_beat_     = 0;
  std::vector<uint8_t> host_w_data_;
  std::vector<uint8_t> host_w_strb_;
  unsigned             host_w_beats_    = 0;
  unsigned             host_r_beats_    = 0;
  unsigned             host_r_expected_ = 0;
  std::vector<uint8_t> host_r_data_;
  uint8_t              host_r_resp_ = 0;
  bool                 host_r_last_ = false;
  uint8_t              host_id_     = 0;
  uint64_t             host_b_due_  = ~uint64_t{0};
  uint64_t             host_r_due_  = ~uint64_t{0};

  // APB state
  bool     apb_done_    = false;
  uint32_t apb_rdata_   = 0;
  bool     apb_slverr_  = false;

  // MSI state
  unsigned               msi_aw_seen_ = 0;
  unsigned               msi_w_seen_  = 0;
  std::deque<uint64_t>   msi_b_due_;
  bool                   msi_b_valid_ = false;
  Bits                   msi_last_req_;
  bool                   msi_last_aw_pending_ = false;
  bool                   msi_last_w_pending_  = false;
  uint64_t               msi_aw_due_          = ~uint64_t{0};
  uint64_t               msi_w_due_           = ~uint64_t{0};
};

}  // namespace gn
