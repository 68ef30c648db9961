// ============================================================================
// test_ctl.cpp : command processor, ring, registers and interrupt tests
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgn_ctl_tb.h"
#include "ctl_model.h"
#include "verilated.h"
#include "verilated_vpi.h"

using namespace ctl;

namespace {

#ifndef CTL_PUS
#define CTL_PUS 4
#endif

constexpr unsigned kPus = CTL_PUS;
constexpr uint32_t kAllPus = (1u << kPus) - 1;

// cycles from the rise of rst_ni to the first cycle in which the ports accept
constexpr unsigned kResetCycles = 3;

// ============================================================================
// Register offsets
// ============================================================================

enum Reg : uint16_t {
  kRegId = 0x000,
  kRegVersion = 0x004,
  kRegConfig = 0x008,
  kRegCtrl = 0x010,
  kRegStatus = 0x014,
  kRegCmdBase = 0x020,
  kRegCmdSize = 0x024,
  kRegCmdTail = 0x028,
  kRegCmdHead = 0x02C,
  kRegCplBase = 0x030,
  kRegCplSize = 0x034,
  kRegCplTail = 0x038,
  kRegCplHead = 0x03C,
  kRegMsiLo = 0x040,
  kRegMsiHi = 0x044,
  kRegMsiData = 0x048,
  kRegIrqStatus = 0x050,
  kRegIrqMask = 0x054,
  kRegCoalCount = 0x058,
  kRegCoalTimer = 0x05C,
  kRegWatchdog = 0x060,
  kRegErrCount = 0x070,
  kRegErrOverflow = 0x074,
  kRegErrPop = 0x078,
  kRegErrRec0 = 0x080,
  kRegErrRec1 = 0x084,
  kRegErrRec2 = 0x088,
  kRegErrRec3 = 0x08C,
  kRegSem = 0x100,
  kRegPerf = 0x400,
};

constexpr uint32_t kCtrlEnable = 1;
constexpr uint32_t kCtrlHalt = 2;
constexpr uint32_t kCtrlEngReset = 4;
constexpr uint32_t kCtrlClearError = 8;

constexpr uint32_t kCmdBase = 0x0000;
constexpr uint32_t kCmdSize = 16;
constexpr uint32_t kCplBase = 0x2000;
constexpr uint32_t kCplSize = 64;

// ============================================================================
// Checker
// ============================================================================

struct Checker {
  long passed = 0;
  long failed = 0;
  std::string test = "none";

  bool expect(bool condition, const std::string& what) {
    if (condition) {
      passed++;
    } else {
      failed++;
      if (failed <= 40) std::printf("FAIL %s: %s\n", test.c_str(), what.c_str());
    }
    return condition;
  }

  template <typename A, typename B>
  bool equal(A actual, B expected, const std::string& what) {
    char text[256];
    std::snprintf(text, sizeof text, "%s: got 0x%llx, expected 0x%llx", what.c_str(),
                  (unsigned long long)actual, (unsigned long long)expected);
    return expect(uint64_t(actual) == uint64_t(expected), text);
  }
};

Checker check;

// ============================================================================
// PU model at the work and event ports
// ============================================================================

struct Item {
  uint32_t id;
  uint32_t seq;
  uint32_t n;
  bool cancelled;
  int remaining;
  bool coll = false;
  bool member = false;
  unsigned commit = 0;
  unsigned at_head = 0;
};

// 32-bit lanes of the flat per-PU ports, which are one 64-bit word on two PUs
inline uint32_t word_at(QData value, unsigned index) { return uint32_t(value >> (32 * index)); }
template <std::size_t Words>
uint32_t word_at(const VlWide<Words>& value, unsigned index) {
  return value[index];
}
inline void set_word(QData& value, unsigned index, uint32_t data) {
  value = (value & ~(0xffffffffull << (32 * index))) | (QData(data) << (32 * index));
}
template <std::size_t Words>
void set_word(VlWide<Words>& value, unsigned index, uint32_t data) {
  value[index] = data;
}

// Bit fields of the flat collective ports (gn_link_cfg_t and gn_coll_t)
template <typename Wide>
uint64_t field(const Wide& wide, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; ++i) {
    const unsigned bit = lsb + i;
    value |= uint64_t((wide[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

constexpr unsigned kLinkCfgBits = 45;
constexpr unsigned kCollBits = 312;

struct LinkCfg {
  unsigned op = 0, commit = 0;
  StreamCfg stream[3];
};

template <typename Wide>
LinkCfg link_cfg_at(const Wide& wide, unsigned base) {
  LinkCfg cfg;
  for (unsigned s = 0; s < 3; ++s) {
    const unsigned lsb = base + 13 * s;
    cfg.stream[s].blocks = field(wide, lsb, 4);
    cfg.stream[s].out = field(wide, lsb + 4, 3);
    cfg.stream[s].in = field(wide, lsb + 7, 3);
    cfg.stream[s].role = field(wide, lsb + 10, 3);
  }
  cfg.commit = field(wide, base + 39, 3);
  cfg.op = field(wide, base + 42, 3);
  return cfg;
}

struct WorkColl {
  LinkCfg link;
  bool member = false, root = false;
  CollFields fields;
};

template <typename Wide>
WorkColl work_coll_at(const Wide& wide, unsigned pu) {
  const unsigned base = pu * kCollBits;
  WorkColl coll;
  coll.fields.dst_step = field(wide, base + 0, 32);
  coll.fields.dst_stride = field(wide, base + 32, 32);
  coll.fields.src_stride = field(wide, base + 64, 32);
  coll.fields.dst = field(wide, base + 96, 32);
  coll.fields.src = field(wide, base + 128, 32);
  coll.fields.out_scale = field(wide, base + 160, 32);
  coll.fields.scale = field(wide, base + 192, 32);
  coll.fields.out_fmt = field(wide, base + 224, 3);
  coll.fields.dtype = field(wide, base + 227, 2);
  coll.fields.steps = field(wide, base + 229, 4);
  coll.fields.width = field(wide, base + 233, 16);
  coll.fields.rows = field(wide, base + 249, 16);
  coll.root = field(wide, base + 265, 1);
  coll.member = field(wide, base + 266, 1);
  coll.link = link_cfg_at(wide, base + 267);
  return coll;
}

// gn_vec_t fields in declaration order, the first at the most significant end
constexpr unsigned kVecWidths[] = {8,  2,  2,  2,  2,  1,  1,  1,  4,  2,  16, 16, 16,
                                   32, 32, 32, 32, 32, 32, 32, 32, 32, 32, 32, 32, 32};
constexpr unsigned kVecFieldCount = sizeof(kVecWidths) / sizeof(kVecWidths[0]);
constexpr const char* kVecNames[] = {
    "op",        "in_fmt",   "in2_fmt",  "out_fmt", "act",      "len_en",   "chan_en",
    "topk_all",  "topk_k",   "y_layout", "rows",    "cols",     "head_dim", "scale",    "eps",
    "out_scale", "x_addr",   "x2_addr",  "y_addr",  "p_addr",   "b_addr",   "len_addr",
    "aux_addr",  "x_stride", "x2_stride", "y_stride"};

constexpr unsigned vec_bits() {
  unsigned total = 0;
  for (unsigned width : kVecWidths) total += width;
  return total;
}

template <typename Wide>
std::vector<uint64_t> vec_at(const Wide& wide, unsigned pu) {
  std::vector<uint64_t> values;
  unsigned top = (pu + 1) * vec_bits();
  for (unsigned width : kVecWidths) {
    top -= width;
    values.push_back(field(wide, top, width));
  }
  return values;
}

// One commit as seen at the control ports
struct Commit {
  uint64_t cycle = 0;
  uint32_t seq = 0;
  uint8_t opcode = 0;
  unsigned number = 0;
  std::vector<LinkCfg> link;
  std::vector<WorkColl> work;
  unsigned started = 0;
  uint64_t all_started = 0;
  uint64_t last_start = 0;
};

// Router stand-in: ended_o drops in the cycle after the commit and rises
// once every PU has reached its item and a random delay has passed
struct Router {
  bool active = false;
  bool hold = false;
  unsigned ended_count = 0;
  unsigned delay = 0;
  int commit = -1;
};

struct Pushed {
  unsigned pu;
  uint32_t seq;
  uint32_t id;
  uint32_t n;
  uint64_t cycle;
  uint8_t opcode = 0;
  std::vector<uint64_t> vec;
};

struct EventSeen {
  unsigned pu;
  uint32_t seq;
  bool cancelled;
  bool error;
  uint64_t cycle;
};

// Work port of one PU in one cycle, with the cancel presented on it
struct PortSeen {
  uint64_t cycle;
  bool offer;
  uint32_t offer_seq;
  bool cancel;
  uint32_t cancel_seq;
};

struct PuModel {
  std::deque<Item> queue;
  int latency_min = 3;
  int latency_max = 30;
  unsigned ready_percent = 100;
  int cancel_drain = 3;
  bool unsigned_cancel = false;  // compares sequence numbers without wrap
  bool ready = true;
  bool taken = false;  // an item was pushed in the last cycle
  std::map<uint32_t, Fault> faults;  // by seq
  std::map<uint32_t, bool> hangs;    // by seq
  std::map<uint32_t, bool> unsupported;
  bool event_valid = false;
  Item event_item{};
  uint8_t event_code = 0;
  uint32_t event_addr = 0;
  bool event_error = false;
  bool event_unsupported = false;
  unsigned start_delay = 2;  // cycles as head before a collective item is active
};

// ============================================================================
// Testbench
// ============================================================================

struct Tb {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vgn_ctl_tb> top;
  std::mt19937_64 rng{2026};
  uint64_t cycle = 0;
  uint64_t budget = 0;
  bool timed_out = false;
  PuModel pu[kPus];
  std::vector<Pushed> pushed;
  std::vector<EventSeen> events;
  std::vector<uint32_t> cancels;
  Router router[kPus];
  std::vector<Commit> commits;
  unsigned commit_count = 0;
  unsigned router_min = 3, router_max = 20;
  uint64_t ended_low_cycles = 0;
  std::vector<uint64_t> cancel_cycles;
  unsigned clears = 0;
  bool trace_ports = false;
  std::vector<PortSeen> ports[kPus];
  int assertions_expected = 0;

  // MSI sink
  unsigned msi_count = 0;
  uint64_t msi_addr = 0;
  uint32_t msi_data = 0;
  uint8_t msi_resp = 0;
  bool msi_aw_seen = false;
  bool msi_w_seen = false;
  int msi_b_delay = -1;
  unsigned msi_ready_percent = 100;

  // performance inputs and their own totals
  bool perf_random = false;
  uint64_t perf_busy[kPus] = {}, perf_read[kPus] = {}, perf_written[kPus] = {};
  uint64_t perf_macs[kPus] = {}, perf_ecc = 0, perf_cycles_busy = 0;

  // sampled in the last cycle
  bool seen_aw_ready = false, seen_w_ready = false, seen_b_valid = false;
  bool seen_ar_ready = false, seen_r_valid = false;
  uint8_t seen_b_resp = 0, seen_r_resp = 0;
  bool seen_r_last = false;
  uint8_t seen_r_data[64] = {};
  bool seen_pready = false, seen_pslverr = false;
  uint32_t seen_prdata = 0;

  // called after every clock edge
  std::function<void()> on_cycle;

  Tb() : context(new VerilatedContext), top(new Vgn_ctl_tb{context.get()}) {}

  void watchdog(uint64_t cycles) {
    budget = cycle + cycles;
    timed_out = false;
  }

  // --------------------------------------------------------------------------
  // One clock cycle with the PU and MSI models
  // --------------------------------------------------------------------------

  void drive_models() {
    uint32_t evt_valid = 0, evt_error = 0, evt_unsup = 0, evt_cancel = 0, idle = 0, ready = 0;
    uint32_t busy = 0;
    for (unsigned p = 0; p < kPus; ++p) {
      PuModel& model = pu[p];
      // A PU's ready comes from its queue count, so once raised it stays high
      // until an item is pushed. The model withholds it at random before that.
      const bool drawn = (rng() % 100) < model.ready_percent;
      const bool kept = model.ready && !model.taken && model.ready_percent != 0;
      model.ready = model.queue.size() < 4 && (kept || drawn);
      model.taken = false;
      if (model.ready) ready |= 1u << p;
      if (model.queue.empty() && !model.event_valid) idle |= 1u << p;
      if (!model.queue.empty()) busy |= 1u << p;
      if (model.event_valid) {
        evt_valid |= 1u << p;
        if (model.event_error) evt_error |= 1u << p;
        if (model.event_unsupported) evt_unsup |= 1u << p;
        if (model.event_item.cancelled && !model.event_error) evt_cancel |= 1u << p;
      }
      reinterpret_cast<uint8_t*>(&top->evt_id_i)[p] = model.event_item.id;
      reinterpret_cast<uint8_t*>(&top->evt_code_i)[p] = model.event_code;
      set_word(top->evt_addr_i, p, model.event_addr);
    }
    uint32_t ended = 0, active = 0;
    for (unsigned p = 0; p < kPus; ++p) {
      if (!router[p].active) ended |= 1u << p;
      const PuModel& model = pu[p];
      if (!model.queue.empty() && model.queue.front().coll &&
          model.queue.front().at_head >= model.start_delay)
        active |= 1u << p;
    }
    top->link_ended_i = ended;
    top->coll_active_i = active;
    if (ended != kAllPus) ended_low_cycles++;
    top->evt_valid_i = evt_valid;
    top->evt_error_i = evt_error;
    top->evt_unsupported_i = evt_unsup;
    top->evt_cancelled_i = evt_cancel;
    top->idle_i = idle;
    top->work_ready_i = ready;
    top->perf_busy_i = busy;
    uint32_t rd_beat = 0, wr_beat = 0, step = 0, ecc = 0;
    if (perf_random) {
      for (unsigned p = 0; p < kPus; ++p) {
        const unsigned beats = rng() % 4;
        rd_beat |= beats << (2 * p);
        if (rng() % 2) wr_beat |= 1u << p;
        if (rng() % 3 == 0) step |= 1u << p;
        if (rng() % 50 == 0) ecc |= 1u << p;
        perf_read[p] += 64 * ((beats & 1) + (beats >> 1));
        perf_written[p] += 64 * ((wr_beat >> p) & 1);
        perf_macs[p] += 32 * 32 * ((step >> p) & 1);
        perf_ecc += (ecc >> p) & 1;
      }
    }
    for (unsigned p = 0; p < kPus; ++p) perf_busy[p] += (busy >> p) & 1;
    top->perf_rd_beat_i = rd_beat;
    top->perf_wr_beat_i = wr_beat;
    top->perf_step_i = step;
    top->perf_ecc_i = ecc;

    top->msi_aw_ready_i = !msi_aw_seen && (rng() % 100) < msi_ready_percent;
    top->msi_w_ready_i = !msi_w_seen && (rng() % 100) < msi_ready_percent;
    top->msi_b_valid_i = msi_b_delay == 0;
    top->msi_b_resp_i = msi_resp;
  }

  void update_models() {
    // commit of a collective
    if (top->link_cfg_valid_o) {
      Commit commit;
      commit.cycle = cycle;
      commit.seq = word_at(top->work_seq_o, 0);
      commit.opcode = reinterpret_cast<uint8_t*>(&top->work_opcode_o)[0];
      check.equal(top->link_ended_i, kAllPus, "commit only with every router ended");
      check.equal(top->work_valid_o, kAllPus, "commit pushes every PU");
      check.equal(top->work_ready_i, kAllPus, "commit only with room in every queue");
      commit_count = (commit_count + 1) % 8;
      for (unsigned p = 0; p < kPus; ++p) {
        commit.link.push_back(link_cfg_at(top->link_cfg_o, p * kLinkCfgBits));
        commit.work.push_back(work_coll_at(top->work_coll_o, p));
        const WorkColl& work = commit.work.back();
        check.equal(work.link.commit, commit.link.back().commit, "work item carries the commit");
        check.expect(work.link.stream[0] == commit.link.back().stream[0] &&
                         work.link.stream[1] == commit.link.back().stream[1] &&
                         work.link.stream[2] == commit.link.back().stream[2],
                     "work item carries the router streams");
        check.equal(word_at(top->work_seq_o, p), commit.seq, "one command in a commit");
        router[p].active = true;
        router[p].commit = int(commits.size());
        router[p].delay = router_min + rng() % (router_max - router_min + 1);
      }
      commit.number = commit.link[0].commit;
      check.equal(commit.number, commit_count, "commit number counts commits modulo 8");
      commits.push_back(commit);
    }

    // pushes
    for (unsigned p = 0; p < kPus; ++p) {
      if (((top->work_valid_o >> p) & 1) && pu[p].ready) {
        Item item;
        item.id = reinterpret_cast<uint8_t*>(&top->work_id_o)[p];
        item.seq = word_at(top->work_seq_o, p);
        item.n = word_at(top->work_n_o, p);
        item.cancelled = false;
        item.coll = is_collective(reinterpret_cast<uint8_t*>(&top->work_opcode_o)[p]);
        if (item.coll) {
          check.expect(top->link_cfg_valid_o, "collective item pushed only at a commit");
          const WorkColl work = work_coll_at(top->work_coll_o, p);
          item.member = work.member;
          item.commit = work.link.commit;
        }
        const int span = pu[p].latency_max - pu[p].latency_min + 1;
        item.remaining = pu[p].latency_min + int(rng() % span);
        pu[p].queue.push_back(item);
        pu[p].taken = true;
        pushed.push_back({p, item.seq, item.id, item.n, cycle});
        pushed.back().opcode = reinterpret_cast<uint8_t*>(&top->work_opcode_o)[p];
        if (pushed.back().opcode == kVector) pushed.back().vec = vec_at(top->work_vec_o, p);
      }
    }
  }

  void sample_cancel() {
    for (unsigned p = 0; p < kPus && trace_ports; ++p)
      ports[p].push_back({cycle, bool((top->work_valid_o >> p) & 1), word_at(top->work_seq_o, p),
                          bool((top->cancel_o >> p) & 1), word_at(top->cancel_seq_o, p)});
    for (unsigned p = 0; p < kPus; ++p) {
      if ((top->cancel_o >> p) & 1) {
        const uint32_t from = word_at(top->cancel_seq_o, p);
        if (p == 0) {
          cancels.push_back(from);
          cancel_cycles.push_back(cycle);
        }
        for (Item& item : pu[p].queue) {
          const bool hit =
              pu[p].unsigned_cancel ? item.seq >= from : int32_t(item.seq - from) >= 0;
          if (hit && !item.cancelled) {
            item.cancelled = true;
            item.remaining = std::min(item.remaining, 1 + int(rng() % pu[p].cancel_drain));
          }
        }
      }
    }
    if (top->clear_o) {
      clears++;
      for (unsigned p = 0; p < kPus; ++p) {
        check.expect(!router[p].active, "engine reset clears only ended routers");
        router[p].ended_count = 0;
      }
      commit_count = 0;
      for (unsigned p = 0; p < kPus; ++p) {
        check.expect(pu[p].queue.empty(), "clear only while the PU is idle");
        pu[p].queue.clear();
      }
    }
  }

  void advance_routers() {
    for (unsigned p = 0; p < kPus; ++p) {
      Router& link = router[p];
      if (!link.active || link.hold) continue;
      const Commit& commit = commits[link.commit];
      if (commit.started != kAllPus) continue;
      if (cycle >= commit.cycle + 2 && cycle >= commit.all_started + link.delay) {
        link.active = false;
        link.ended_count = (link.ended_count + 1) % 8;
      }
    }
  }

  void advance_pus() {
    for (unsigned p = 0; p < kPus; ++p) {
      PuModel& model = pu[p];
      model.event_valid = false;
      if (model.queue.empty()) continue;
      Item& head = model.queue.front();
      head.at_head++;
      for (auto commit = commits.rbegin(); head.coll && commit != commits.rend(); ++commit) {
        if (commit->seq != head.seq) continue;
        if (!((commit->started >> p) & 1)) {
          commit->started |= 1u << p;
          commit->last_start = cycle;
          if (commit->started == kAllPus) commit->all_started = cycle;
        }
        break;
      }
      // A forward-only item finishes once its router has ended its commit.
      const bool forward_wait =
          head.coll && !head.member && ((router[p].ended_count - head.commit + 8) % 8) >= 4;
      const bool hang = (model.hangs.count(head.seq) && !head.cancelled) || forward_wait;
      if (!hang && --head.remaining <= 0) {
        model.event_valid = true;
        model.event_item = head;
        model.event_error = false;
        model.event_unsupported = false;
        model.event_code = 0;
        model.event_addr = 0;
        if (model.faults.count(head.seq) &&
            (!head.cancelled || model.faults[head.seq].after_cancel)) {
          model.event_error = true;
          model.event_code = model.faults[head.seq].code;
          model.event_addr = model.faults[head.seq].addr;
        } else if (!head.cancelled && model.unsupported.count(head.seq)) {
          model.event_unsupported = true;
        }
        events.push_back({p, head.seq, head.cancelled, model.event_error, cycle});
        model.queue.pop_front();
      }
    }
  }

  void msi_step() {
    if (top->msi_aw_valid_o && top->msi_aw_ready_i) {
      msi_aw_seen = true;
      msi_addr = top->msi_aw_addr_o;
      check.equal(top->msi_aw_size_o, 2, "MSI size");
    }
    if (top->msi_w_valid_o && top->msi_w_ready_i) {
      msi_w_seen = true;
      msi_data = top->msi_w_data_o;
    }
    if (msi_b_delay == 0 && top->msi_b_ready_o) {
      msi_b_delay = -1;
      msi_aw_seen = false;
      msi_w_seen = false;
      msi_count++;
    } else if (msi_b_delay > 0) {
      msi_b_delay--;
    } else if (msi_b_delay < 0 && msi_aw_seen && msi_w_seen) {
      msi_b_delay = 3;
    }
  }

  void tick() {
    drive_models();
    top->clk_i = 0;
    top->eval();
    context->timeInc(1);

    seen_aw_ready = top->aw_ready_o;
    seen_w_ready = top->w_ready_o;
    seen_b_valid = top->b_valid_o;
    seen_b_resp = top->b_resp_o;
    seen_ar_ready = top->ar_ready_o;
    seen_r_valid = top->r_valid_o;
    seen_r_resp = top->r_resp_o;
    seen_r_last = top->r_last_o;
    std::memcpy(seen_r_data, &top->r_data_o, 64);
    seen_pready = top->pready_o;
    seen_pslverr = top->pslverr_o;
    seen_prdata = top->prdata_o;
    update_models();
    sample_cancel();
    msi_step();

    top->clk_i = 1;
    top->eval();
    context->timeInc(1);
    advance_pus();
    advance_routers();
    cycle++;
    if (on_cycle) on_cycle();
    if (budget && cycle > budget && !timed_out) {
      timed_out = true;
      check.expect(false, "cycle watchdog expired");
    }
  }

  void ticks(unsigned count) {
    for (unsigned i = 0; i < count; ++i) tick();
  }

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  void clear_inputs() {
    top->psel_i = 0;
    top->penable_i = 0;
    top->aw_valid_i = 0;
    top->w_valid_i = 0;
    top->b_ready_i = 0;
    top->ar_valid_i = 0;
    top->r_ready_i = 0;
  }

  void reset_models() {
    for (auto& model : pu) model = PuModel{};
    perf_random = false;
    for (unsigned p = 0; p < kPus; ++p)
      perf_busy[p] = perf_read[p] = perf_written[p] = perf_macs[p] = 0;
    perf_ecc = 0;
    pushed.clear();
    events.clear();
    for (auto& link : router) link = Router{};
    commits.clear();
    commit_count = 0;
    router_min = 3;
    router_max = 20;
    ended_low_cycles = 0;
    cancels.clear();
    cancel_cycles.clear();
    clears = 0;
    trace_ports = false;
    for (auto& port : ports) port.clear();
    msi_aw_seen = msi_w_seen = false;
    msi_b_delay = -1;
  }

  void reset(unsigned cycles = 4) {
    clear_inputs();
    top->rst_ni = 0;
    reset_models();
    for (unsigned i = 0; i < cycles; ++i) tick();
    top->rst_ni = 1;
    // synchronizer and reset stage cycles with every ready low
    for (unsigned i = 0; i < kResetCycles; ++i) {
      drive_models();
      top->clk_i = 0;
      top->eval();
      check.expect(!top->aw_ready_o && !top->ar_ready_o && !top->w_ready_o && !top->pready_o,
                   "ready outputs low during the reset release");
      tick();
    }
    drive_models();
    top->clk_i = 0;
    top->eval();
    check.expect(top->aw_ready_o && top->ar_ready_o, "host port ready in the first cycle after reset");
  }

  // --------------------------------------------------------------------------
  // APB
  // --------------------------------------------------------------------------

  bool apb(bool write, uint16_t addr, uint32_t data, uint32_t* rdata, uint8_t strb = 0xf) {
    top->psel_i = 1;
    top->penable_i = 0;
    top->pwrite_i = write;
    top->paddr_i = addr;
    top->pwdata_i = data;
    top->pstrb_i = write ? strb : 0;
    tick();
    top->penable_i = 1;
    tick();
    check.expect(seen_pready, "PREADY in the access phase");
    if (rdata) *rdata = seen_prdata;
    const bool error = seen_pslverr;
    top->psel_i = 0;
    top->penable_i = 0;
    return error;
  }

  void write_reg(uint16_t addr, uint32_t data) {
    const bool error = apb(true, addr, data, nullptr);
    char text[64];
    std::snprintf(text, sizeof text, "no PSLVERR writing 0x%03x", addr);
    check.expect(!error, text);
  }

  uint32_t read_reg(uint16_t addr) {
    uint32_t value = 0;
    const bool error = apb(false, addr, 0, &value);
    char text[64];
    std::snprintf(text, sizeof text, "no PSLVERR reading 0x%03x", addr);
    check.expect(!error, text);
    return value;
  }

  // --------------------------------------------------------------------------
  // Host AXI
  // --------------------------------------------------------------------------

  uint8_t host_write(uint64_t addr, unsigned len, unsigned size, unsigned burst,
                     const std::vector<std::vector<uint8_t>>& data,
                     const std::vector<uint64_t>& strb) {
    top->aw_valid_i = 1;
    top->aw_id_i = 0x5a;
    top->aw_addr_i = addr;
    top->aw_len_i = len;
    top->aw_size_i = size;
    top->aw_burst_i = burst;
    do tick(); while (!seen_aw_ready && !timed_out);
    top->aw_valid_i = 0;
    for (unsigned beat = 0; beat <= len && !timed_out; ++beat) {
      top->w_valid_i = 1;
      std::memcpy(&top->w_data_i, data[beat].data(), 64);
      top->w_strb_i = strb[beat];
      top->w_last_i = beat == len;
      do tick(); while (!seen_w_ready && !timed_out);
    }
    top->w_valid_i = 0;
    top->b_ready_i = 1;
    do tick(); while (!seen_b_valid && !timed_out);
    top->b_ready_i = 0;
    check.equal(top->b_id_o, 0x5a, "B id");
    return seen_b_resp;
  }

  uint8_t host_read(uint64_t addr, unsigned len, unsigned size, unsigned burst,
                    std::vector<std::vector<uint8_t>>* data) {
    top->ar_valid_i = 1;
    top->ar_id_i = 0x33;
    top->ar_addr_i = addr;
    top->ar_len_i = len;
    top->ar_size_i = size;
    top->ar_burst_i = burst;
    do tick(); while (!seen_ar_ready && !timed_out);
    top->ar_valid_i = 0;
    uint8_t worst = 0;
    for (unsigned beat = 0; beat <= len && !timed_out; ++beat) {
      top->r_ready_i = 0;
      while (rng() % 4 == 0) tick();
      top->r_ready_i = 1;
      do tick(); while (!seen_r_valid && !timed_out);
      if (data) data->emplace_back(seen_r_data, seen_r_data + 64);
      worst = std::max(worst, seen_r_resp);
      check.equal(seen_r_last, beat == len, "R last");
    }
    top->r_ready_i = 0;
    return worst;
  }

  void write_bytes(uint32_t offset, const uint8_t* bytes, unsigned count) {
    while (count) {
      const unsigned lane = offset % 64;
      const unsigned chunk = std::min(64 - lane, count);
      std::vector<uint8_t> beat(64, 0);
      uint64_t strb = 0;
      for (unsigned i = 0; i < chunk; ++i) {
        beat[lane + i] = bytes[i];
        strb |= 1ull << (lane + i);
      }
      const uint8_t resp = host_write(offset - lane, 0, 6, 1, {beat}, {strb});
      check.equal(resp, 0, "ring write OKAY");
      offset += chunk;
      bytes += chunk;
      count -= chunk;
    }
  }

  std::vector<uint8_t> read_bytes(uint32_t offset, unsigned count) {
    std::vector<uint8_t> out;
    while (count) {
      const unsigned lane = offset % 64;
      const unsigned chunk = std::min(64 - lane, count);
      std::vector<std::vector<uint8_t>> data;
      const uint8_t resp = host_read(offset - lane, 0, 6, 1, &data);
      check.equal(resp, 0, "ring read OKAY");
      for (unsigned i = 0; i < chunk; ++i) out.push_back(data.empty() ? 0 : data[0][lane + i]);
      offset += chunk;
      count -= chunk;
    }
    return out;
  }

  // --------------------------------------------------------------------------
  // Rings
  // --------------------------------------------------------------------------

  uint32_t tail = 0;
  uint32_t cpl_head = 0;
  uint32_t cpl_index = 0;

  void setup(uint32_t cpl_size = kCplSize, uint32_t coal = 1) {
    tail = 0;
    cpl_head = 0;
    cpl_index = 0;
    // every record slot is written once so that ECC check bits are valid
    std::vector<uint8_t> zero(cpl_size * 32, 0);
    write_bytes(kCplBase, zero.data(), zero.size());
    write_reg(kRegCmdBase, kCmdBase);
    write_reg(kRegCmdSize, kCmdSize);
    write_reg(kRegCmdTail, 0);
    write_reg(kRegCplBase, kCplBase);
    write_reg(kRegCplSize, cpl_size);
    write_reg(kRegCplHead, 0);
    write_reg(kRegCoalCount, coal);
    write_reg(kRegCtrl, kCtrlEnable);
  }

  void put_slot(const Slot& slot) {
    uint8_t bytes[128];
    for (int word = 0; word < 16; ++word) {
      for (int i = 0; i < 8; ++i) bytes[8 * word + i] = uint8_t(slot.word[word] >> (8 * i));
    }
    write_bytes(kCmdBase + tail * 128, bytes, 128);
    tail = (tail + 1) % kCmdSize;
  }

  void submit(const std::vector<Slot>& slots) {
    for (const Slot& slot : slots) put_slot(slot);
    write_reg(kRegCmdTail, tail);
  }

  // Waits until count records are visible and returns them, consuming them.
  std::vector<Record> collect(unsigned count, uint32_t cpl_size = kCplSize) {
    std::vector<Record> records;
    while (records.size() < count && !timed_out) {
      const uint32_t cpl_tail = read_reg(kRegCplTail);
      while (cpl_head != cpl_tail && records.size() < count) {
        const std::vector<uint8_t> bytes = read_bytes(kCplBase + cpl_head * 32, 32);
        Record record = Record::parse(bytes.data());
        check.equal(record.phase, ((cpl_index / cpl_size) % 2) == 0, "record phase");
        check.equal(record.reserved, 0, "record reserved bytes");
        records.push_back(record);
        cpl_index++;
        cpl_head = (cpl_head + 1) % cpl_size;
        write_reg(kRegCplHead, cpl_head);
      }
      if (records.size() < count) ticks(8);
    }
    return records;
  }

  void wait_status(uint32_t mask, uint32_t value, uint64_t limit = 20000) {
    const uint64_t end = cycle + limit;
    while (!timed_out && cycle < end) {
      if ((read_reg(kRegStatus) & mask) == value) return;
      ticks(4);
    }
    check.expect(false, "status did not reach the expected value");
  }
};

Tb* tb;

// Inverts one stored bit of a ring macro word through VPI.
bool flip_ring_bit(const char* macro, unsigned row, unsigned bit) {
  std::string path = std::string("TOP.gn_ctl_tb.u_ctl.u_ring.") + macro + ".mem";
  vpiHandle array = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path.c_str()), nullptr);
  if (!array) return false;
  vpiHandle word = vpi_handle_by_index(array, PLI_INT32(row));
  if (!word) return false;
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(word, &value);
  const int width = vpi_get(vpiSize, word);
  std::vector<s_vpi_vecval> bits(value.value.vector, value.value.vector + (width + 31) / 32);
  bits[bit / 32].aval ^= 1u << (bit % 32);
  s_vpi_value update;
  update.format = vpiVectorVal;
  update.value.vector = bits.data();
  vpi_put_value(word, &update, nullptr, vpiNoDelay);
  return true;
}

// Reads or deposits a scalar signal of up to 32 bits through VPI.
bool signal_handle(const char* path, vpiHandle* handle) {
  std::string name = std::string("TOP.gn_ctl_tb.u_ctl.") + path;
  *handle = vpi_handle_by_name(const_cast<PLI_BYTE8*>(name.c_str()), nullptr);
  return check.expect(*handle != nullptr, std::string("VPI handle for ") + path);
}

uint32_t peek(const char* path) {
  vpiHandle handle;
  if (!signal_handle(path, &handle)) return 0;
  s_vpi_value value;
  value.format = vpiIntVal;
  vpi_get_value(handle, &value);
  return uint32_t(value.value.integer);
}

void poke(const char* path, uint32_t data) {
  vpiHandle handle;
  if (!signal_handle(path, &handle)) return;
  s_vpi_value value;
  value.format = vpiIntVal;
  value.value.integer = PLI_INT32(data);
  vpi_put_value(handle, &value, nullptr, vpiNoDelay);
}

void expect_record(const Record& record, uint64_t tag, uint32_t seq, uint8_t opcode,
                   const Outcome& outcome, const std::string& what) {
  check.equal(record.tag, tag, what + " tag");
  check.equal(record.seq, seq, what + " seq");
  check.equal(record.opcode, opcode, what + " opcode");
  check.equal(record.status, outcome.status, what + " status");
  check.equal(record.err_code, outcome.err_code, what + " error code");
  check.equal(record.err_pu_mask, outcome.err_pu_mask, what + " error PU mask");
  check.equal(record.err_addr, outcome.err_addr, what + " error address");
}

std::string name_of(const char* prefix, unsigned index) {
  return std::string(prefix) + " " + std::to_string(index);
}

}  // namespace

// ============================================================================
// Tests
// ============================================================================

#include "ctl_coll_tests.h"
#include "ctl_vec_tests.h"
#include "ctl_policy_tests.h"
#include "ctl_tests.h"

int main(int argc, char** argv) {
  Tb bench;
  tb = &bench;
  bench.context->commandArgs(argc, argv);
  bench.context->randReset(2);
  const char* seed_arg = bench.context->commandArgsPlusMatch("tb_seed=");
  if (seed_arg && *seed_arg) bench.rng.seed(std::strtoull(seed_arg + 9, nullptr, 10));

  std::printf("configuration with %u PUs\n", kPus);

  // Failed assertions are counted rather than fatal, so that each one fails
  // its own test and a test can expect a deliberate one.
  bench.context->errorLimit(1 << 30);

  // +list prints the case names, +test=NAME runs that case alone
  const bool list = bench.context->commandArgsPlusMatch("list")[0] != '\0';
  const char* only_arg = bench.context->commandArgsPlusMatch("test=");
  const std::string only = (only_arg && *only_arg) ? only_arg + 6 : "";
  bool found = only.empty();
  for (const auto& test : all_tests()) {
    if (list) {
      std::printf("%s\n", test.first);
      continue;
    }
    if (!only.empty() && only != test.first) continue;
    found = true;
    check.test = test.first;
    const long failed_before = check.failed;
    const int errors_before = bench.context->errorCount();
    bench.assertions_expected = 0;
    bench.reset();
    bench.watchdog(400000);
    test.second();
    check.equal(bench.context->errorCount() - errors_before, bench.assertions_expected,
                "failed RTL assertions");
    std::printf("%-28s %s\n", test.first, check.failed == failed_before ? "ok" : "FAILED");
  }

  if (list) return 0;
  if (!found) {
    check.test = only;
    check.expect(false, "no such case in this build");
  }

  bench.top->final();
  std::printf("%ld passed, %ld failed\n", check.passed, check.failed);
  return check.failed == 0 ? 0 : 1;
}
