// ============================================================================
// tb_pu.cpp : PU testbench with HBM port models and GEMM reference
// ============================================================================

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vgn_pu_tb.h"
#include "coll_ref.h"
#include "gemm_ref.h"
#include "gn_vector.h"
#include "gn_wide_cases.h"
#include "verilated.h"

using gemm_ref::Gemm;

// ============================================================================
// Constants
// ============================================================================

#ifndef GN_PU_DIM
#define GN_PU_DIM 32
#endif

static const int kDim = GN_PU_DIM;
static const int kBlockSteps = 256 / kDim;
static const int kLanes = 16;
static const size_t kMemBytes = 32u << 20;
static const uint64_t kWatchdog = 400000;
static const int kOutstanding = 64;
static const int kMaxReadLatency = 200;
static const int kWriteLatency = 60;
static const int kWriteJitter = 24;
static const int kWfifoBytes = 16384;
static const int kAccSlots = 4;

// Longest stretch without a handshake that the specification allows: a read's latency and a
// write's response with this testbench's jitter, the array working through a full weight
// FIFO at one panel row every other cycle, and the drain and epilogue of every result slot.
// It is doubled for margin.
static const uint64_t kQuietLimit =
    2 * (2 * (kMaxReadLatency + kWriteLatency + kWriteJitter) + 2 * kWfifoBytes / kDim +
         (2 * kDim + 32) + kAccSlots * kDim * kDim / kLanes);

// ============================================================================
// Signal helpers
// ============================================================================

template <typename W>
static void set_word(W& wide, int bit, int bits, uint64_t value) {
  for (int i = 0; i < bits; i++) {
    int b = bit + i;
    uint32_t mask = 1u << (b % 32);
    if ((value >> i) & 1) wide[b / 32] |= mask;
    else wide[b / 32] &= ~mask;
  }
}

template <typename W>
static uint64_t get_word(const W& wide, int bit, int bits) {
  uint64_t value = 0;
  for (int i = 0; i < bits; i++) {
    int b = bit + i;
    value |= (uint64_t)((wide[b / 32] >> (b % 32)) & 1) << i;
  }
  return value;
}

static uint64_t field(uint64_t value, int bit, int bits) {
  return (value >> bit) & ((bits == 64) ? ~0ull : ((1ull << bits) - 1));
}

// ============================================================================
// HBM model
// ============================================================================

struct ReadBurst {
  int id;
  uint64_t addr;
  int len;
  uint64_t ready;
  bool error;
  std::vector<uint8_t> data;
};

struct ReadPort {
  std::deque<ReadBurst> pending;
  int active = -1;
  int beat = 0;
};

struct WriteBurst {
  uint64_t addr;
  int len;
  int beat = 0;
};

struct Hbm {
  std::vector<uint8_t> mem;
  std::vector<uint8_t> writable;
  std::map<uint64_t, int> beat_reads;
  std::vector<uint64_t> error_bursts;
  std::vector<uint64_t> error_writes;
  uint64_t first_error_write = 0;
  ReadPort port[2];
  std::deque<WriteBurst> aw_queue;
  std::deque<std::pair<uint64_t, int>> b_queue;
  int latency = 150;
  // a port's own read latency in place of latency, when not negative
  int port_latency[2] = {-1, -1};
  int b_latency = 60;
  int writes_open = 0;
  std::mt19937 rng{1};
  std::vector<std::string> violations;
  uint64_t ar_count = 0;
  uint64_t aw_count = 0;

  Hbm() : mem(kMemBytes), writable(kMemBytes) {}

  void reset_traffic() {
    for (auto& p : port) {
      p.pending.clear();
      p.active = -1;
      p.beat = 0;
    }
    aw_queue.clear();
    b_queue.clear();
    writes_open = 0;
  }

  void violation(const std::string& text) {
    if (violations.size() < 20) violations.push_back(text);
  }
};

// ============================================================================
// Harness
// ============================================================================

// collective part of a work item
struct CollSetup {
  int opcode = coll_ref::kReduce;
  bool member = true;
  bool root = true;
  int roles[3] = {0, 0, 0};
  int blocks[3] = {0, 0, 0};
  int commit = 0;
  coll_ref::Block block;
  int steps = 1;
  int dtype = 0;
  int ofmt = 0;
  uint32_t scale = 0x3F800000;
  uint32_t out_scale = 0x3F800000;
  uint32_t dst_addr = 0;
  uint32_t dst_stride = 0;
  uint32_t dst_step = 0;

  // gn_link_cfg_t: op, commit, then streams 2 to 0 of role, in port, out port and blocks
  uint64_t link() const {
    static const int ops[8] = {0, 0, 0, 0, 1, 2, 3, 0};
    uint64_t value = ((uint64_t)ops[opcode & 7] << 42) | ((uint64_t)(commit & 7) << 39);
    for (int s = 0; s < 3; s++) {
      uint64_t stream = ((uint64_t)roles[s] << 10) | ((uint64_t)(roles[s] ? 1 : 0) << 7) |
                        ((uint64_t)(roles[s] ? 2 : 0) << 4) | (uint64_t)(blocks[s] & 15);
      value |= stream << (13 * s);
    }
    return value;
  }
};

struct Item {
  bool coll = false;
  CollSetup cs;
  Gemm g;
  bool vec = false;
  gn::VectorBody vb;
  uint32_t seq = 0;
  int cmd_id = 0;
  int opcode = 1;
  bool expect_done = true;
  bool expect_unsupported = false;
  bool expect_cancelled = false;
  int expect_error = 0;
  uint64_t expect_err_addr = 0;
  bool check_data = true;
  bool input_stationary = false;
  std::vector<uint8_t> expected;
};

struct Event {
  uint64_t cycle;
  int cmd_id;
  bool error;
  int code;
  bool unsupported;
  bool cancelled;
  uint32_t addr;
};

// gn_vec_t, packed from its last field up, 489 bits
template <typename W>
static void pack_vector(W& wide, const gn::VectorBody& b) {
  const uint64_t fields[][2] = {
      {b.y_stride, 32},
      {b.x2_stride, 32},
      {b.x_stride, 32},
      {b.aux_addr & 0xFFFFFFFFu, 32},
      {b.len_addr & 0xFFFFFFFFu, 32},
      {b.b_addr & 0xFFFFFFFFu, 32},
      {b.p_addr & 0xFFFFFFFFu, 32},
      {b.y_addr & 0xFFFFFFFFu, 32},
      {b.x2_addr & 0xFFFFFFFFu, 32},
      {b.x_addr & 0xFFFFFFFFu, 32},
      {gemm_ref::float_bits(b.out_scale), 32},
      {gemm_ref::float_bits(b.eps), 32},
      {gemm_ref::float_bits(b.scale), 32},
      {b.head_dim, 16},
      {b.cols, 16},
      {b.rows, 16},
      {b.y_layout, 2},
      {b.topk_k, 4},
      {b.topk_all, 1},
      {b.chan_en, 1},
      {b.len_en, 1},
      {(uint64_t)b.act, 2},
      {(uint64_t)b.out_fmt, 2},
      {(uint64_t)b.in2_fmt, 2},
      {(uint64_t)b.in_fmt, 2},
      {(uint64_t)b.op, 8},
  };
  int bit = 0;
  for (const auto& f : fields) {
    set_word(wide, bit, (int)f[1], f[0]);
    bit += (int)f[1];
  }
}

class Harness {
 public:
  VerilatedContext* context;
  std::unique_ptr<Vgn_pu_tb> top;
  Hbm hbm;
  uint64_t cycle = 0;
  std::deque<Item> to_send;
  std::vector<Event> events;
  std::vector<uint64_t> accepted;
  uint64_t steps = 0;
  bool backpressure = false;
  // share of cycles with the write address and data ready under backpressure
  int write_percent = 80;
  // the governor's critical flag, seen by the PU from the next cycle
  bool critical = false;
  // THERM_DUTY of a throttled PU, or -1 while the throttle flag is 0
  int duty = -1;
  // both read ports refuse AR while set
  bool ar_held = false;
  uint64_t last_progress = 0;
  // raised by run_items for the units of row operators
  uint64_t quiet_limit = kQuietLimit;
  int hold_reported = 0;
  uint64_t longest_quiet = 0;

  explicit Harness(VerilatedContext* ctx) : context(ctx) { renew(); }

  // A new model draws a new random initial state, buffer contents included, so no test
  // reads words that an earlier test left with valid check bits.
  void renew() {
    if (top) top->final();
    top = std::make_unique<Vgn_pu_tb>(context, "top");
  }

  void reset(int cycles = 5) {
    top->rst_ni = 0;
    top->clk_i = 0;
    drive_idle();
    top->eval();
    for (int i = 0; i < cycles; i++) {
      top->clk_i = 1;
      top->eval();
      top->clk_i = 0;
      top->eval();
    }
    top->rst_ni = 1;
    top->eval();
    hbm.reset_traffic();
    hold_reported = 0;
  }

  void drive_idle() {
    top->work_valid_i = 0;
    drive_gate();
    top->cancel_i = 0;
    top->clear_i = 0;
    top->ar_ready_i = 0;
    top->r_valid_i = 0;
    top->aw_ready_i = 0;
    top->w_ready_i = 0;
    top->b_valid_i = 0;
    top->acc_stall_i = 0;
    top->therm_critical_i = 0;
    top->coll_rd_ready_i = 0;
    top->coll_flit_valid_i = 0;
    top->link_src_ready_i = 0;
    top->link_sink_valid_i = 0;
  }

  void drive_work() {
    top->work_valid_i = !to_send.empty();
    if (to_send.empty()) return;
    const Item& it = to_send.front();
    const Gemm& g = it.g;
    top->work_cmd_id_i = it.cmd_id;
    top->work_seq_i = it.seq;
    top->work_opcode_i = it.opcode;
    top->work_dataflow_i = g.dataflow;
    top->work_dtype_i = g.dtype;
    top->work_out_fmt_i = g.ofmt;
    top->work_residual_en_i = g.residual;
    top->work_residual_bf16_i = g.residual_bf16;
    top->work_m_i = g.m;
    top->work_k_i = g.k;
    top->work_n_i = g.n;
    top->work_x_scale_i = g.x_scale;
    top->work_out_scale_i = g.out_scale;
    top->work_x_addr_i = g.x_addr;
    top->work_w_addr_i = g.w_addr;
    top->work_ws_addr_i = g.ws_addr;
    top->work_r_addr_i = g.r_addr;
    top->work_y_addr_i = g.y_addr;
    top->work_x_stride_i = g.x_stride;
    top->work_y_stride_i = g.y_stride;
    top->work_r_stride_i = g.r_stride;
    const CollSetup& cs = it.cs;
    top->work_coll_link_i = it.coll ? cs.link() : 0;
    top->work_coll_member_i = it.coll && cs.member;
    top->work_coll_root_i = it.coll && cs.root;
    top->work_coll_rows_i = it.coll ? cs.block.rows : 0;
    top->work_coll_width_i = it.coll ? cs.block.width : 0;
    top->work_coll_steps_i = it.coll ? cs.steps : 0;
    top->work_coll_dtype_i = cs.dtype;
    top->work_coll_out_fmt_i = cs.ofmt;
    top->work_coll_scale_i = cs.scale;
    top->work_coll_out_scale_i = cs.out_scale;
    top->work_coll_src_addr_i = cs.block.src_addr;
    top->work_coll_dst_addr_i = cs.dst_addr;
    top->work_coll_src_stride_i = cs.block.src_stride;
    top->work_coll_dst_stride_i = cs.dst_stride;
    top->work_coll_dst_step_i = cs.dst_step;
    for (int w = 0; w < 16; w++) top->work_vec_i[w] = 0;
    if (it.vec) pack_vector(top->work_vec_i, it.vb);
  }

  bool random_ready(int percent) {
    return !backpressure || (int)(hbm.rng() % 100) < percent;
  }

  void drive_hbm() {
    uint8_t ar_ready = 0, r_valid = 0, r_last = 0;
    uint16_t r_id = 0;
    uint8_t r_resp = 0;
    for (int p = 0; p < 2; p++) {
      ReadPort& port = hbm.port[p];
      if ((int)port.pending.size() < kOutstanding && random_ready(85) && !ar_held) ar_ready |= 1 << p;
      if (port.active < 0) {
        std::vector<int> eligible;
        for (int i = 0; i < (int)port.pending.size(); i++) {
          const ReadBurst& b = port.pending[i];
          if (b.ready > cycle) continue;
          bool older = false;
          for (int j = 0; j < i; j++) older |= port.pending[j].id == b.id;
          if (!older) eligible.push_back(i);
        }
        if (!eligible.empty()) {
          port.active = eligible[hbm.rng() % eligible.size()];
          port.beat = 0;
        }
      }
      if (port.active >= 0) {
        const ReadBurst& b = port.pending[port.active];
        r_valid |= 1 << p;
        r_id |= (uint16_t)(b.id << (6 * p));
        r_resp |= (uint8_t)((b.error ? 2 : 0) << (2 * p));
        if (port.beat == b.len) r_last |= 1 << p;
        auto& data = p == 0 ? top->r0_data_i : top->r1_data_i;
        for (int w = 0; w < 16; w++) {
          uint32_t word;
          std::memcpy(&word, &b.data[port.beat * 64 + 4 * w], 4);
          data[w] = word;
        }
      }
    }
    top->ar_ready_i = ar_ready;
    top->r_valid_i = r_valid;
    top->r_id_i = r_id;
    top->r_resp_i = r_resp;
    top->r_last_i = r_last;

    top->aw_ready_i = random_ready(write_percent);
    top->w_ready_i = !hbm.aw_queue.empty() && random_ready(write_percent);
    top->b_valid_i = !hbm.b_queue.empty() && hbm.b_queue.front().first <= cycle;
    top->b_id_i = 0;
    top->b_resp_i = hbm.b_queue.empty() ? 0 : hbm.b_queue.front().second;
  }

  // ==========================================================================
  // Collective read stand-in and router stand-in
  // ==========================================================================

  struct LinkFlit {
    std::array<uint8_t, 64> data{};
    uint8_t mask = 0;
    bool last = false;
    bool poison = false;
    uint64_t ready = 0;
  };

  // One local stream of the router. A Source or Add stream checks the PU's flits against
  // expect; an AddSink stream returns each of them plus others, a Loop stream returns it, and
  // a Copy or Sink stream delivers the flits queued in sink.
  struct RouterStream {
    int role = coll_ref::kIdle;
    bool takes_source = false;
    std::vector<LinkFlit> expect;
    std::vector<std::array<int64_t, 8>> others;
    std::vector<bool> others_poison;
    size_t taken = 0;
    size_t poisoned = 0;
    size_t first_poison = SIZE_MAX;
    std::deque<LinkFlit> sink;
    // flits of the next collective, which the router delivers right after this stream's own
    std::vector<LinkFlit> next;
    size_t sunk = 0;
    uint64_t sink_start = 0;
    // the other members' flits reach the router this many cycles after the local flits
    uint64_t source_delay = 0;
    uint64_t first_offer = UINT64_MAX;
    std::vector<std::string> errors;
  };

  RouterStream router[2];
  std::deque<LinkFlit> dma_flits[2];
  bool dma_offered[2] = {false, false};
  bool sink_offered[2] = {false, false};
  int coll_reads = 0;
  uint32_t coll_rd_fields[5] = {0, 0, 0, 0, 0};
  bool abort_seen = false;
  int ended_count = 0;
  uint64_t coll_active_cycles = 0;

  void reset_coll() {
    for (auto& r : router) r = RouterStream{};
    for (auto& q : dma_flits) q.clear();
    dma_offered[0] = dma_offered[1] = false;
    sink_offered[0] = sink_offered[1] = false;
    coll_reads = 0;
    abort_seen = false;
  }

  static bool local_source(int role) {
    return role == coll_ref::kSource || role == coll_ref::kAdd || role == coll_ref::kAddSink ||
           role == coll_ref::kLoop;
  }

  void drive_coll() {
    top->coll_rd_ready_i = random_ready(70);
    uint8_t flit_valid = 0, src_ready = 0, sink_valid = 0, sink_last = 0, sink_poison = 0;
    uint16_t flit_mask = 0, sink_mask = 0;
    uint8_t flit_last = 0;
    for (int s = 0; s < 2; s++) {
      auto& q = dma_flits[s];
      // an offered flit stays offered until taken, as the DMA and the router hold it
      if (!q.empty() && q.front().ready <= cycle && (dma_offered[s] || random_ready(85))) {
        dma_offered[s] = true;
        flit_valid |= 1 << s;
        flit_mask |= (uint16_t)(q.front().mask << (8 * s));
        flit_last |= (uint8_t)(q.front().last << s);
        auto& data = s == 0 ? top->coll_flit0_data_i : top->coll_flit1_data_i;
        for (int w = 0; w < 16; w++) std::memcpy(&data[w], &q.front().data[4 * w], 4);
      }
      RouterStream& r = router[s];
      if (r.takes_source && ((top->link_src_valid_o >> s) & 1)) r.first_offer = std::min(r.first_offer, cycle);
      if (r.takes_source && cycle >= r.first_offer + r.source_delay && random_ready(85)) src_ready |= 1 << s;
      if (!r.sink.empty() && r.sink.front().ready <= cycle && cycle >= r.sink_start &&
          (sink_offered[s] || random_ready(85))) {
        const LinkFlit& f = r.sink.front();
        sink_offered[s] = true;
        sink_valid |= 1 << s;
        sink_mask |= (uint16_t)(f.mask << (8 * s));
        sink_last |= (uint8_t)(f.last << s);
        sink_poison |= (uint8_t)(f.poison << s);
        auto& data = s == 0 ? top->link_sink0_data_i : top->link_sink1_data_i;
        for (int w = 0; w < 16; w++) std::memcpy(&data[w], &f.data[4 * w], 4);
      }
    }
    top->coll_flit_valid_i = flit_valid;
    top->coll_flit_mask_i = flit_mask;
    top->coll_flit_last_i = flit_last;
    top->link_src_ready_i = src_ready;
    top->link_sink_valid_i = sink_valid;
    top->link_sink_mask_i = sink_mask;
    top->link_sink_last_i = sink_last;
    top->link_sink_poison_i = sink_poison;
    top->link_ended_count_i = ended_count & 7;
  }

  struct CollSampled {
    bool rd, flit[2], src[2], sink[2], abort;
    LinkFlit src_flit[2];
  };

  CollSampled sample_coll() {
    CollSampled c{};
    c.rd = top->coll_rd_valid_o && top->coll_rd_ready_i;
    if (c.rd) {
      coll_rd_fields[0] = top->coll_rd_base_o;
      coll_rd_fields[1] = top->coll_rd_rows_o;
      coll_rd_fields[2] = top->coll_rd_row_bytes_o;
      coll_rd_fields[3] = top->coll_rd_stride_o;
      coll_rd_fields[4] = top->coll_rd_split_o;
    }
    c.abort = top->dma_abort_o;
    for (int s = 0; s < 2; s++) {
      c.flit[s] = ((top->coll_flit_valid_i >> s) & 1) && ((top->coll_flit_ready_o >> s) & 1);
      c.src[s] = ((top->link_src_valid_o >> s) & 1) && ((top->link_src_ready_i >> s) & 1);
      c.sink[s] = ((top->link_sink_valid_i >> s) & 1) && ((top->link_sink_ready_o >> s) & 1);
      if (c.src[s]) {
        LinkFlit& f = c.src_flit[s];
        const auto& data = s == 0 ? top->link_src0_data_o : top->link_src1_data_o;
        for (int w = 0; w < 16; w++) std::memcpy(&f.data[4 * w], &data[w], 4);
        f.mask = (uint8_t)(top->link_src_mask_o >> (8 * s));
        f.last = (top->link_src_last_o >> s) & 1;
        f.poison = (top->link_src_poison_o >> s) & 1;
      }
    }
    return c;
  }

  // a collective read lands its first flit after the HBM latency, then one flit a cycle
  void start_coll_read() {
    coll_reads++;
    bool split = coll_rd_fields[4];
    coll_ref::Block b;
    b.rows = (int)coll_rd_fields[1];
    b.width = split ? (int)coll_rd_fields[2] / 8 : (int)coll_rd_fields[2];
    b.src_addr = coll_rd_fields[0];
    b.src_stride = coll_rd_fields[3];
    for (int s = 0; s < (split ? 2 : 1); s++) {
      uint64_t ready = cycle + hbm.latency;
      for (const coll_ref::Flit& f : coll_ref::stream_flits(b, split, s)) {
        LinkFlit lf;
        uint64_t addr = (uint64_t)b.src_addr + (uint64_t)f.row * b.src_stride + 8ull * f.col;
        uint64_t beat = addr & ~63ull;
        std::memcpy(lf.data.data(), &hbm.mem[beat], 64);
        lf.mask = (uint8_t)((1u << f.lanes) - 1);
        lf.last = f.last;
        lf.ready = ready++;
        dma_flits[s].push_back(lf);
      }
    }
  }

  void take_source(int s, const LinkFlit& f) {
    RouterStream& r = router[s];
    char text[160];
    if (r.taken >= r.expect.size()) {
      r.errors.push_back("source flit beyond the stream");
      return;
    }
    const LinkFlit& want = r.expect[r.taken];
    if (f.mask != want.mask || f.last != want.last) {
      std::snprintf(text, sizeof text, "source %d flit %zu mask %02x last %d, want %02x %d", s,
                    r.taken, f.mask, f.last, want.mask, want.last);
      r.errors.push_back(text);
    }
    // The PU poisons exactly the flits that its router takes after it stopped its HBM traffic,
    // and the SHIFT flits that it passes on from a poisoned received flit on.
    if (f.poison != (abort_seen || want.poison)) {
      std::snprintf(text, sizeof text, "source %d flit %zu poison %d after the abort %d", s, r.taken,
                    f.poison, abort_seen);
      r.errors.push_back(text);
    }
    if (f.poison) {
      r.poisoned++;
      r.first_poison = std::min(r.first_poison, r.taken);
    } else {
      for (int lane = 0; lane < 8; lane++) {
        if (!((want.mask >> lane) & 1)) continue;
        if (std::memcmp(&f.data[8 * lane], &want.data[8 * lane], 8) != 0) {
          std::snprintf(text, sizeof text, "source %d flit %zu lane %d data differs", s, r.taken, lane);
          r.errors.push_back(text);
          break;
        }
      }
    }
    if (r.role == coll_ref::kAddSink || r.role == coll_ref::kLoop) {
      LinkFlit out = f;
      out.mask = want.mask;
      out.last = want.last;
      if (r.role == coll_ref::kAddSink) {
        for (int lane = 0; lane < 8; lane++) {
          uint64_t local, sum;
          std::memcpy(&local, &f.data[8 * lane], 8);
          sum = local + (uint64_t)r.others[r.taken][lane];
          std::memcpy(&out.data[8 * lane], &sum, 8);
        }
        out.poison = f.poison || r.others_poison[r.taken];
      }
      out.ready = cycle + 2;
      r.sink.push_back(out);
      if (r.taken + 1 == r.expect.size()) {
        for (LinkFlit f : r.next) {
          f.ready = cycle + 3;
          r.sink.push_back(f);
        }
      }
    }
    r.taken++;
  }

  struct Sampled {
    bool ar[2], r[2], aw, w, b, work, evt;
  };

  Sampled sample() {
    Sampled s;
    for (int p = 0; p < 2; p++) {
      s.ar[p] = ((top->ar_valid_o >> p) & 1) && ((top->ar_ready_i >> p) & 1);
      s.r[p] = ((top->r_valid_i >> p) & 1) && ((top->r_ready_o >> p) & 1);
    }
    s.aw = top->aw_valid_o && top->aw_ready_i;
    s.w = top->w_valid_o && top->w_ready_i;
    s.b = top->b_valid_i && top->b_ready_o;
    s.work = top->work_valid_i && top->work_ready_o;
    s.evt = top->evt_valid_o;
    return s;
  }

  void accept_read(int p) {
    hbm.ar_count++;
    uint64_t addr = get_word(top->ar_addr_o, 64 * p, 64);
    int id = (int)field(top->ar_id_o, 6 * p, 6);
    int len = (int)field(top->ar_len_o, 8 * p, 8);
    int size = (int)field(top->ar_size_o, 3 * p, 3);
    int burst = (int)field(top->ar_burst_o, 2 * p, 2);
    char text[160];
    if (size != 6 || burst != 1 || len > 3 || (addr & 63) || (addr >> 32) ||
        ((addr & 255) + 64 * (len + 1) > 256) || (int)((addr >> 8) & 1) != p) {
      std::snprintf(text, sizeof text, "bad AR port %d addr %" PRIx64 " len %d size %d burst %d",
                    p, addr, len, size, burst);
      hbm.violation(text);
      return;
    }
    for (const ReadBurst& b : hbm.port[p].pending) {
      if (id != 0 && b.id == id) {
        std::snprintf(text, sizeof text, "AR id %d reused while outstanding", id);
        hbm.violation(text);
      }
    }
    ReadBurst b;
    b.id = id;
    b.addr = addr;
    b.len = len;
    b.ready = cycle + (hbm.port_latency[p] >= 0 ? hbm.port_latency[p] : hbm.latency);
    b.error = std::find(hbm.error_bursts.begin(), hbm.error_bursts.end(), addr) !=
              hbm.error_bursts.end();
    b.data.assign(hbm.mem.begin() + addr, hbm.mem.begin() + addr + 64 * (len + 1));
    for (int i = 0; i <= len; i++) hbm.beat_reads[addr + 64 * i]++;
    hbm.port[p].pending.push_back(b);
  }

  void accept_write_data() {
    WriteBurst& wb = hbm.aw_queue.front();
    uint64_t addr = wb.addr + 64 * wb.beat;
    bool last = top->w_last_o;
    for (int i = 0; i < 64; i++) {
      if (!((top->w_strb_o >> i) & 1)) continue;
      uint64_t a = addr + i;
      if (a >= kMemBytes || !hbm.writable[a]) {
        char text[96];
        std::snprintf(text, sizeof text, "write outside Y at %" PRIx64, a);
        hbm.violation(text);
        continue;
      }
      hbm.mem[a] = (uint8_t)get_word(top->w_data_o, 8 * i, 8);
    }
    if (last != (wb.beat == wb.len)) hbm.violation("WLAST does not match AWLEN");
    wb.beat++;
    if (wb.beat > wb.len) {
      hbm.aw_queue.pop_front();
      bool error = false;
      for (uint64_t a : hbm.error_writes) error |= a >= wb.addr && a < wb.addr + 64ull * (wb.len + 1);
      if (error && !hbm.first_error_write) hbm.first_error_write = wb.addr;
      hbm.b_queue.push_back({cycle + hbm.b_latency + (backpressure ? hbm.rng() % 24 : 0), error ? 2 : 0});
    }
  }

  // the window phase is the cycle count modulo 16, and the next cycle is open below the duty
  void drive_gate() {
    top->critical_next_i = critical;
    top->throttle_next_i = duty >= 0;
    top->closed_next_i = duty >= 0 && (int)((cycle + 1) % 16) >= duty;
  }

  void tick() {
    drive_gate();
    drive_work();
    drive_hbm();
    drive_coll();
    top->clk_i = 0;
    top->eval();
    Sampled s = sample();
    CollSampled cs = sample_coll();
    if (top->perf_step_o) steps++;
    Event e{};
    if (s.evt) {
      e = Event{cycle,
                (int)top->evt_cmd_id_o,
                (bool)top->evt_error_o,
                (int)top->evt_err_code_o,
                (bool)top->evt_unsupported_o,
                (bool)top->evt_cancelled_o,
                top->evt_err_addr_o};
    }
    uint64_t aw_addr = top->aw_addr_o;
    int aw_len = top->aw_len_o;
    int aw_size = top->aw_size_o;
    for (int p = 0; p < 2; p++) {
      if (s.ar[p]) accept_read(p);
    }
    if (s.w) accept_write_data();
    top->clk_i = 1;
    top->eval();

    if (cs.rd && top->coll_standin_o) start_coll_read();
    abort_seen = abort_seen || cs.abort;
    for (int p = 0; p < 2; p++) {
      if (cs.flit[p]) {
        dma_flits[p].pop_front();
        dma_offered[p] = false;
      }
      if (cs.src[p]) take_source(p, cs.src_flit[p]);
      if (cs.sink[p]) {
        sink_offered[p] = false;
        router[p].sink.pop_front();
        router[p].sunk++;
      }
    }
    // an abort ends the stand-in's collective reads, as the DMA's drain does
    if (cs.abort) {
      for (auto& q : dma_flits) q.clear();
      dma_offered[0] = dma_offered[1] = false;
      abort_seen = true;
    }
    if (top->coll_active_o) coll_active_cycles++;

    for (int p = 0; p < 2; p++) {
      ReadPort& port = hbm.port[p];
      if (s.r[p]) {
        if (port.beat == port.pending[port.active].len) {
          port.pending.erase(port.pending.begin() + port.active);
          port.active = -1;
        } else {
          port.beat++;
        }
      }
    }
    if (s.aw) {
      if ((aw_addr & 63) || aw_len > 3 || aw_size != 6 || (aw_addr & 255) + 64 * (aw_len + 1) > 256)
        hbm.violation("bad AW");
      WriteBurst wb;
      wb.addr = aw_addr;
      wb.len = aw_len;
      hbm.aw_count++;
      hbm.aw_queue.push_back(wb);
      hbm.writes_open++;
    }
    if (s.b) {
      hbm.b_queue.pop_front();
      hbm.writes_open--;
    }
    if (s.work) {
      accepted.push_back(cycle);
      to_send.pop_front();
    }
    if (s.evt) {
      if (!e.cancelled && !e.unsupported && hbm.writes_open != 0)
        hbm.violation("event before every B response");
      events.push_back(e);
    }
    top->cancel_i = 0;
    top->clear_i = 0;
    if (s.ar[0] || s.ar[1] || s.r[0] || s.r[1] || s.aw || s.w || s.b || s.work || s.evt || cs.rd ||
        cs.flit[0] || cs.flit[1] || cs.src[0] || cs.src[1] || cs.sink[0] || cs.sink[1])
      last_progress = cycle;
    cycle++;
  }

  bool stalled() const { return cycle - last_progress > quiet_limit; }
};

// ============================================================================
// Test construction
// ============================================================================

static uint32_t round_up(uint32_t value, uint32_t to) { return (value + to - 1) / to * to; }

static int shape_rows(int m) { return m <= kDim / 4 ? kDim / 4 : (m <= kDim / 2 ? kDim / 2 : kDim); }

// dataflow for the PU shard after the rule, never using M
static bool rule_input_stationary(const Gemm& g) {
  if (g.dataflow == 1) return false;
  if (g.dataflow == 2) return true;
  uint64_t k = g.k, n = g.n;
  if (k > 4 * (uint64_t)kDim) return false;
  if (2 * k >= 3 * n) return false;
  if (2 * n >= 3 * k) return true;
  uint64_t kp = round_up(g.k, 8), np = round_up(g.n, 8);
  uint64_t os_cost = ((g.n + kDim - 1) / kDim + 3) / 4 * kp;
  uint64_t is_cost = ((g.k + kDim - 1) / kDim + 3) / 4 * np;
  return !(os_cost <= is_cost);
}

// the GEMM bound of the cycle model in the interface specification
// a GEMM the PU runs rather than reporting UNSUPPORTED
static bool supported(const Gemm& g) {
  const bool is = rule_input_stationary(g);
  const uint32_t c = kDim * kDim / shape_rows(g.m);
  const uint32_t span = is ? round_up(g.n, 8) : round_up(g.k, 8);
  const uint32_t rsize = g.residual_bf16 ? 2 : 4;
  const bool k_tiles_whole = c * kDim >= 256;
  if (g.m < 1 || g.m > kDim || (is && (uint32_t)g.k > c && !k_tiles_whole) || span % kBlockSteps)
    return false;
  if ((uint64_t)g.m * round_up(g.k, 64) > 65536) return false;
  return round_up(4 * g.n, 64) + (g.residual ? g.m * round_up(g.n * rsize, 64) : 0) <= 32768;
}

static uint64_t cycle_bound(const Gemm& g, int read_latency) {
  const uint64_t r = shape_rows(g.m), c = (uint64_t)kDim * kDim / r, groups = c / kDim;
  const uint64_t rsize = g.residual_bf16 ? 2 : 4, osize = gemm_ref::out_size(g.ofmt);
  const uint64_t m = g.m, kp = round_up(g.k, 8), np = round_up(g.n, 8);
  uint64_t bres = m * round_up(g.k, 64) + round_up(4 * g.n, 64) +
                  (g.residual ? m * round_up(g.n * rsize, 64) : 0);
  uint64_t tres = (bres + 127) / 128;

  // per full tile: compute, drain, epilogue at 16 lanes and accumulator buffer bytes
  uint64_t vectors = m * ((c + 15) / 16);
  uint64_t reads = vectors + (c + 15) / 16 + (g.residual ? vectors : 0);
  uint64_t ttile = 0;
  uint64_t tsteps;
  if (!rule_input_stationary(g)) {
    uint64_t p = (g.n + kDim - 1) / kDim, tiles = (p + groups - 1) / groups;
    // each written drain beat takes every bank, then the epilogue reads lanes, scales and residual
    ttile = std::max({kp, r + kDim, m * c / kDim + reads});
    tsteps = std::max(kp + (tiles - 1) * ttile, (p * kp * kDim + 127) / 128);
  } else if ((uint64_t)g.k > c) {
    // K tiles: every pass charged at least 4D, its epilogue traffic inside the pass
    uint64_t s = std::max<uint64_t>(1, r / 8), tiles = (g.n + c - 1) / c;
    uint64_t ktiles = (g.k + c - 1) / c;
    auto tpass = [&](uint64_t width) { return std::max<uint64_t>(width * s, 4 * kDim); };
    tsteps = ktiles * ((tiles - 1) * tpass(c) + tpass(np - (tiles - 1) * c));
  } else {
    uint64_t s = std::max<uint64_t>(1, r / 16), tiles = (g.n + c - 1) / c;
    ttile = std::max(c * s, (c + 3) / 4 * ((m + 7) / 8) + reads);
    tsteps = (tiles - 1) * ttile + (np - (tiles - 1) * c) * s;
  }
  uint64_t cols = std::min<uint64_t>(c, g.n);
  uint64_t ttail = (r * cols + 15) / 16 + ((uint64_t)g.m * round_up(cols * osize, 64) + 63) / 64;
  return 64 + tres + 2 * read_latency + tsteps + (2 * kDim + 32) + ttail + 60 + 64;
}

class Allocator {
 public:
  uint32_t next = 0x10000;
  uint32_t take(uint32_t bytes, uint32_t align) {
    next = round_up(next, align);
    uint32_t base = next;
    next += round_up(bytes, 64) + 256;
    return base;
  }
};

struct Test {
  std::string name;
  std::function<bool(Harness&)> body;
  std::string known_issue;
};

static std::mt19937 g_rng;

static float random_scale(float lo, float hi) {
  std::uniform_real_distribution<float> dist(lo, hi);
  float value = dist(g_rng);
  return (g_rng() & 1) ? -value : value;
}

// place operands for one GEMM and fill them with random values
static Gemm place(Allocator& alloc, Hbm& hbm, int m, int k, int n, int dtype, int ofmt,
                  bool residual, bool residual_bf16, int dataflow) {
  Gemm g;
  g.m = m;
  g.k = k;
  g.n = n;
  g.dtype = dtype;
  g.ofmt = ofmt;
  g.residual = residual;
  g.residual_bf16 = residual_bf16;
  g.dataflow = dataflow;
  const bool is = rule_input_stationary(g);
  g.x_stride = round_up(k, 64) + 64;
  g.x_addr = alloc.take(g.x_stride * m, 64);
  uint32_t w_bytes = is ? round_up(k, kDim) * round_up(n, 8) : round_up(n, kDim) * round_up(k, 8);
  g.w_addr = alloc.take(w_bytes, 256);
  g.ws_addr = alloc.take(4 * n, 64);
  int rsize = residual_bf16 ? 2 : 4;
  g.r_stride = round_up(n * rsize, 64) + 64;
  g.r_addr = alloc.take(g.r_stride * m, 64);
  g.y_stride = round_up(n * gemm_ref::out_size(ofmt), 64) + 64;
  g.y_addr = alloc.take(g.y_stride * m, 64);

  for (uint32_t i = 0; i < g.x_stride * m; i++) hbm.mem[g.x_addr + i] = (uint8_t)g_rng();
  for (uint32_t i = 0; i < w_bytes; i++) hbm.mem[g.w_addr + i] = (uint8_t)g_rng();
  for (int i = 0; i < n; i++) {
    uint32_t bits = gemm_ref::float_bits(random_scale(0.25f, 2.0f));
    std::memcpy(&hbm.mem[g.ws_addr + 4 * i], &bits, 4);
  }
  for (int row = 0; row < m; row++) {
    for (int col = 0; col < n; col++) {
      uint32_t bits = gemm_ref::float_bits(random_scale(0.0f, 1000.0f));
      if (residual_bf16) {
        uint16_t half = (uint16_t)(bits >> 16);
        std::memcpy(&hbm.mem[g.r_addr + row * g.r_stride + 2 * col], &half, 2);
      } else {
        std::memcpy(&hbm.mem[g.r_addr + row * g.r_stride + 4 * col], &bits, 4);
      }
    }
  }
  float x_scale = dtype == gemm_ref::kInt8 ? 1.0f / 64.0f : 0.5f;
  g.x_scale = gemm_ref::float_bits(x_scale);
  g.out_scale = gemm_ref::float_bits(ofmt == gemm_ref::kOutInt8 ? 1.0f / 256.0f : 1.0f / 32.0f);
  return g;
}

static void allow_y(Hbm& hbm, const Gemm& g) {
  int size = gemm_ref::out_size(g.ofmt);
  for (int row = 0; row < g.m; row++)
    for (int b = 0; b < g.n * size; b++) hbm.writable[g.y_addr + row * g.y_stride + b] = 1;
}

// every 64-byte beat the item must read exactly once
static void expected_beats(const Gemm& g, std::map<uint64_t, int>& beats) {
  const bool is = rule_input_stationary(g);
  for (int row = 0; row < g.m; row++)
    for (uint32_t b = 0; b < round_up(g.k, 64); b += 64) beats[g.x_addr + row * g.x_stride + b]++;
  for (uint32_t b = 0; b < round_up(4 * g.n, 64); b += 64) beats[g.ws_addr + b]++;
  if (g.residual) {
    int rsize = g.residual_bf16 ? 2 : 4;
    for (int row = 0; row < g.m; row++)
      for (uint32_t b = 0; b < round_up(g.n * rsize, 64); b += 64)
        beats[g.r_addr + row * g.r_stride + b]++;
  }
  uint32_t w_bytes = is ? round_up(g.k, kDim) * round_up(g.n, 8) : round_up(g.n, kDim) * round_up(g.k, 8);
  for (uint32_t b = 0; b < w_bytes; b += 64) beats[g.w_addr + b]++;
}

// ============================================================================
// Checks
// ============================================================================

struct Checker {
  std::string name;
  int failures = 0;
  void fail(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    if (failures < 12) std::printf("  [%s] %s\n", name.c_str(), text);
    failures++;
  }
};

// Gives up after limit cycles, or earlier when no handshake has been seen for kQuietLimit.
static bool run_until_events(Harness& h, size_t count, uint64_t limit) {
  uint64_t start = h.cycle;
  h.last_progress = h.cycle;
  while (h.events.size() < count) {
    h.tick();
    h.longest_quiet = std::max(h.longest_quiet, h.cycle - h.last_progress);
    if (h.stalled()) {
      std::printf("  no handshake for %" PRIu64 " cycles at cycle %" PRIu64 "\n", h.quiet_limit,
                  h.cycle);
      return false;
    }
    if (h.cycle - start > limit) return false;
  }
  return true;
}

static void check_item_data(Checker& c, Harness& h, const Item& it) {
  const Gemm& g = it.g;
  int size = gemm_ref::out_size(g.ofmt);
  int shown = 0;
  std::map<int, int> bad_cols;
  for (int row = 0; row < g.m; row++) {
    for (int col = 0; col < g.n; col++) {
      for (int b = 0; b < size; b++) {
        uint8_t got = h.hbm.mem[g.y_addr + row * g.y_stride + col * size + b];
        uint8_t want = it.expected[((size_t)row * g.n + col) * size + b];
        if (got != want) {
          bad_cols[col]++;
          if (shown++ < 4)
            c.fail("item %d Y[%d,%d] byte %d got %02x want %02x", it.cmd_id, row, col, b, got, want);
          else
            c.failures++;
        }
      }
    }
  }
  if (!bad_cols.empty()) {
    std::string list;
    for (const auto& [col, count] : bad_cols) {
      if (list.size() > 200) break;
      list += " " + std::to_string(col) + "x" + std::to_string(count);
    }
    c.fail("item %d: %zu columns wrong (column x bytes):%s", it.cmd_id, bad_cols.size(), list.c_str());
  }
}

static void check_events(Checker& c, Harness& h, const std::vector<Item>& items) {
  if (h.events.size() != items.size()) {
    c.fail("%zu events for %zu items", h.events.size(), items.size());
    return;
  }
  for (size_t i = 0; i < items.size(); i++) {
    const Item& it = items[i];
    const Event& e = h.events[i];
    if (e.cmd_id != it.cmd_id) c.fail("event %zu cmd_id %d want %d", i, e.cmd_id, it.cmd_id);
    if (e.unsupported != it.expect_unsupported)
      c.fail("item %d unsupported %d want %d", it.cmd_id, e.unsupported, it.expect_unsupported);
    if (e.cancelled != it.expect_cancelled)
      c.fail("item %d cancelled %d want %d", it.cmd_id, e.cancelled, it.expect_cancelled);
    bool want_error = it.expect_error != 0;
    if (e.error != want_error || (want_error && e.code != it.expect_error))
      c.fail("item %d error %d code %02x want %d code %02x", it.cmd_id, e.error, e.code, want_error,
             it.expect_error);
    if (want_error && e.addr != it.expect_err_addr)
      c.fail("item %d error address %08x want %08" PRIx64, it.cmd_id, e.addr, it.expect_err_addr);
  }
}

static void check_violations(Checker& c, Harness& h) {
  for (const std::string& v : h.hbm.violations) c.fail("%s", v.c_str());
  int withdrawn = (int)h.top->hold_errors_o - h.hold_reported;
  if (withdrawn > 0) c.fail("%d stalled buffer or FIFO requests withdrawn or changed", withdrawn);
  h.hold_reported = h.top->hold_errors_o;
}

static void vector_beats(const gn::VectorBody& b, const std::vector<uint8_t>& image,
                         std::map<uint64_t, int>& beats);

static void check_fetch_once(Checker& c, Harness& h, const std::vector<Item>& items) {
  std::map<uint64_t, int> want;
  for (const Item& it : items) {
    if (!it.expect_done) continue;
    if (it.vec) vector_beats(it.vb, h.hbm.mem, want);
    else expected_beats(it.g, want);
  }
  for (const auto& [addr, count] : h.hbm.beat_reads) {
    auto found = want.find(addr);
    int expected = found == want.end() ? 0 : found->second;
    if (count != expected) c.fail("beat %08" PRIx64 " read %d times, want %d", addr, count, expected);
  }
  for (const auto& [addr, count] : want)
    if (!h.hbm.beat_reads.count(addr)) c.fail("beat %08" PRIx64 " never read", addr);
}

// ============================================================================
// VECTOR reference
// ============================================================================

static uint32_t vector_y_row_bytes(const gn::VectorBody& b) { return b.cols * gn::vec_out_size(b.out_fmt); }

// address of byte i of Y row r, a KV cache entry byte with a nonzero Y_LAYOUT
static uint64_t vector_y_byte(const gn::VectorBody& b, uint32_t r, uint32_t i) {
  if (b.y_layout != gn::kVecLayoutRows) return gn::vector_entry_address(b, i);
  return b.y_addr + (uint64_t)r * b.y_stride + i;
}

static bool vector_uses_x2(const gn::VectorBody& b) {
  return b.op == gn::VecOp::kAdd || b.op == gn::VecOp::kMul;
}

static bool vector_uses_params(const gn::VectorBody& b) {
  return ((b.op == gn::VecOp::kDequant || b.op == gn::VecOp::kRequant) && b.chan_en) ||
         b.op == gn::VecOp::kRmsNorm || b.op == gn::VecOp::kLayerNorm;
}

// the operators that this PU runs, the others complete UNSUPPORTED
static bool vector_runnable(const gn::VectorBody& b) {
  return b.op == gn::VecOp::kAdd || b.op == gn::VecOp::kDequant || b.op == gn::VecOp::kRequant ||
         b.op == gn::VecOp::kMul || b.op == gn::VecOp::kSilu || b.op == gn::VecOp::kGelu ||
         b.op == gn::VecOp::kRotary || b.op == gn::VecOp::kRmsNorm || b.op == gn::VecOp::kSoftmax;
}

// elements of a ROTARY unit, the whole heads that fit in 2,048
static uint32_t rotary_unit(const gn::VectorBody& b) { return 2048 / b.head_dim * b.head_dim; }

// the table row of row r, bits above 31 dropped
static uint64_t rotary_table(const gn::VectorBody& b, const std::vector<uint8_t>& image, uint32_t r) {
  uint32_t position;
  std::memcpy(&position, &image[b.aux_addr + 4ull * r], 4);
  return (b.p_addr + (uint64_t)position * 4 * b.head_dim) & 0xFFFFFFFFull;
}

// Runs the model on the bytes the body reads and returns the Y rows, which it also
// writes into image.
static std::vector<uint8_t> vector_reference(const gn::VectorBody& b, std::vector<uint8_t>& image) {
  gn::SparseMemory memory;
  auto copy = [&](uint64_t addr, uint64_t bytes) {
    memory.write_block(addr, std::vector<uint8_t>(image.begin() + addr, image.begin() + addr + bytes));
  };
  const uint32_t x_row = round_up(b.cols * gn::vec_in_size(b.in_fmt), 64);
  const uint32_t x2_row = round_up(b.cols * gn::vec_in_size(b.in2_fmt), 64);
  const uint32_t y_row = vector_y_row_bytes(b);
  for (uint32_t r = 0; r < b.rows; r++) {
    copy(b.x_addr + (uint64_t)r * b.x_stride, x_row);
    if (vector_uses_x2(b)) copy(b.x2_addr + (uint64_t)r * b.x2_stride, x2_row);
    for (uint32_t i = 0; i < y_row; i++) copy(vector_y_byte(b, r, i), 1);
  }
  if (vector_uses_params(b)) copy(b.p_addr, round_up(4 * b.cols, 64));
  if (b.len_en) copy(b.len_addr, round_up(4 * b.rows, 64));
  if (b.op == gn::VecOp::kRotary) {
    copy(b.aux_addr, round_up(4 * b.rows, 64));
    for (uint32_t r = 0; r < b.rows; r++) copy(rotary_table(b, image, r), 4 * b.head_dim);
  }
  gn::vector_execute(b, memory);
  std::vector<uint8_t> y;
  for (uint32_t r = 0; r < b.rows; r++) {
    for (uint32_t i = 0; i < y_row; i++) {
      const uint64_t addr = vector_y_byte(b, r, i);
      image[addr] = memory.read(addr);
      y.push_back(image[addr]);
    }
  }
  return y;
}

static void allow_vector_y(Hbm& hbm, const gn::VectorBody& b) {
  for (uint32_t r = 0; r < b.rows; r++)
    for (uint32_t i = 0; i < vector_y_row_bytes(b); i++) hbm.writable[vector_y_byte(b, r, i)] = 1;
}

// every 64-byte beat of X, X2, P and LEN, read exactly once
static void vector_beats(const gn::VectorBody& b, const std::vector<uint8_t>& image,
                         std::map<uint64_t, int>& beats) {
  auto span = [&](uint64_t addr, uint64_t bytes) {
    for (uint64_t a = addr; a < addr + bytes; a += 64) beats[a]++;
  };
  for (uint32_t r = 0; r < b.rows; r++) {
    const uint64_t row = b.x_addr + (uint64_t)r * b.x_stride;
    const uint32_t size = gn::vec_in_size(b.in_fmt);
    // a ROTARY unit of whole heads may start inside a beat, which both units then read
    if (b.op == gn::VecOp::kRotary) {
      for (uint32_t first = 0; first < b.cols; first += rotary_unit(b)) {
        const uint32_t last = std::min(b.cols, first + rotary_unit(b));
        span(row + first * size / 64 * 64, round_up(last * size, 64) - first * size / 64 * 64);
      }
    } else {
      span(row, round_up(b.cols * size, 64));
    }
    if (vector_uses_x2(b))
      span(b.x2_addr + (uint64_t)r * b.x2_stride, round_up(b.cols * gn::vec_in_size(b.in2_fmt), 64));
  }
  if (vector_uses_params(b)) span(b.p_addr, round_up(4 * b.cols, 64));
  if (b.len_en) span(b.len_addr, round_up(4 * b.rows, 64));
  // the positions once, and the table row once for every unit of its row
  if (b.op == gn::VecOp::kRotary) {
    span(b.aux_addr, round_up(4 * b.rows, 64));
    const uint32_t units = (b.cols + rotary_unit(b) - 1) / rotary_unit(b);
    for (uint32_t r = 0; r < b.rows; r++) {
      const uint64_t table = rotary_table(b, image, r);
      for (uint32_t u = 0; u < units; u++) span(table & ~63ull, round_up(table % 64 + 4 * b.head_dim, 64));
    }
  }
}

static void check_vector_data(Checker& c, Harness& h, const Item& it) {
  const gn::VectorBody& b = it.vb;
  const uint32_t y_row = vector_y_row_bytes(b);
  const uint32_t osize = gn::vec_out_size(b.out_fmt);
  int shown = 0;
  for (uint32_t r = 0; r < b.rows; r++) {
    for (uint32_t i = 0; i < y_row; i++) {
      uint8_t got = h.hbm.mem[vector_y_byte(b, r, i)];
      uint8_t want = it.expected[(size_t)r * y_row + i];
      if (got != want) {
        if (shown++ < 6)
          c.fail("item %d Y[%u,%u] byte %u got %02x want %02x", it.cmd_id, r, i / osize, i % osize, got, want);
        else
          c.failures++;
      }
    }
  }
}

// queue items, run them and check events, data, fetch-once and the cycle bound
// The sources of a row operator's unit land before it computes for up to Tu cycles (interface
// specification, section 12.2), and only its last pass writes, so the ports can be quiet for
// most of Tu. The bound of the largest unit run alone covers Tu.
static uint64_t row_unit_quiet(const gn::VectorBody& b) {
  using gn::VecOp;
  if (b.op != VecOp::kSoftmax && b.op != VecOp::kSoftmaxBlock && b.op != VecOp::kRmsNorm &&
      b.op != VecOp::kLayerNorm && b.op != VecOp::kTopk)
    return 0;
  if (b.rows == 0 || b.cols == 0) return 0;
  const uint32_t row_bytes = round_up(b.cols * gn::vec_in_size(b.in_fmt), 64);
  uint32_t rows = 16;
  while (rows > 1 && rows * row_bytes > 32768) rows /= 2;
  gn::VectorBody unit = b;
  unit.rows = std::min(rows, b.rows);
  return gn::vector_bound(unit, 0, 0);
}

static bool run_items(Harness& h, const std::string& name, std::vector<Item>& items,
                      bool check_bound = true, bool check_reads = true) {
  Checker c{name};
  uint64_t unit_quiet = 0;
  for (const Item& it : items)
    if (it.vec) unit_quiet = std::max(unit_quiet, row_unit_quiet(it.vb));
  h.quiet_limit = kQuietLimit + unit_quiet;
  std::vector<uint8_t> model = h.hbm.mem;
  uint64_t bound = 0;
  for (Item& it : items) {
    it.input_stationary = rule_input_stationary(it.g);
    if (it.vec && it.expect_done) {
      it.expected = vector_reference(it.vb, model);
      bound += gn::vector_bound(it.vb, h.hbm.latency, kWriteLatency);
      allow_vector_y(h.hbm, it.vb);
    } else if (it.expect_done) {
      it.expected = gemm_ref::compute(it.g, model, it.input_stationary, kDim);
      int size = gemm_ref::out_size(it.g.ofmt);
      for (int row = 0; row < it.g.m; row++)
        std::memcpy(&model[it.g.y_addr + row * it.g.y_stride],
                    &it.expected[(size_t)row * it.g.n * size], (size_t)it.g.n * size);
      bound += cycle_bound(it.g, h.hbm.latency);
    } else {
      bound += 200;
    }
    if (!it.vec) allow_y(h.hbm, it.g);
    h.to_send.push_back(it);
  }
  h.events.clear();
  h.accepted.clear();
  h.hbm.beat_reads.clear();
  h.hbm.violations.clear();
  const uint64_t start = h.cycle;
  bool finished = run_until_events(h, items.size(), kWatchdog);
  if (!finished)
    c.fail("watchdog: %zu of %zu events after %" PRIu64 " cycles", h.events.size(), items.size(),
           h.cycle - start);
  for (int i = 0; i < 50; i++) h.tick();
  check_events(c, h, items);
  check_violations(c, h);
  if (finished) {
    for (const Item& it : items) {
      if (!it.expect_done || !it.check_data) continue;
      if (it.vec) check_vector_data(c, h, it);
      else check_item_data(c, h, it);
    }
    if (check_reads) check_fetch_once(c, h, items);
    uint64_t cycles = h.events.back().cycle - h.accepted.front();
    std::printf("  [%s] %" PRIu64 " cycles, bound %" PRIu64 "\n", name.c_str(), cycles, bound);
    if (check_bound && cycles > bound) c.fail("%" PRIu64 " cycles exceed the bound %" PRIu64, cycles, bound);
  }
  std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
  h.quiet_limit = kQuietLimit;
  return c.failures == 0;
}

static Item make_item(const Gemm& g, int cmd_id) {
  Item it;
  it.g = g;
  it.cmd_id = cmd_id & 15;
  it.seq = (uint32_t)cmd_id;
  return it;
}

// ============================================================================
// Tests
// ============================================================================

using gemm_ref::kFp8;
using gemm_ref::kInt8;
using gemm_ref::kOutBf16;
using gemm_ref::kOutFp32;
using gemm_ref::kOutFp8;
using gemm_ref::kOutInt8;

// one item at full rate against the bound, then a fresh copy under backpressure
static bool single(Harness& h, const std::string& name, int m, int k, int n, int dtype, int ofmt,
                   bool residual = false, bool bf16 = false, int dataflow = 0) {
  Allocator alloc;
  std::vector<Item> items{make_item(place(alloc, h.hbm, m, k, n, dtype, ofmt, residual, bf16, dataflow), 1)};
  bool ok = run_items(h, name, items);
  h.backpressure = true;
  std::vector<Item> again{make_item(place(alloc, h.hbm, m, k, n, dtype, ofmt, residual, bf16, dataflow), 2)};
  ok = run_items(h, name + "/backpressure", again, false) && ok;
  h.backpressure = false;
  return ok;
}

static bool random_gemm_bounds(Harness& h, const char* label, uint32_t seed, int count) {
  std::mt19937 rng(seed);
  Allocator alloc;
  bool ok = true;
  for (int i = 0; i < count; i++) {
    Gemm draw;
    do {
      draw.m = 1 + (int)(rng() % kDim);
      draw.k = (rng() % 2) ? 1 + (int)(rng() % 24) : 1 + (int)(rng() % 700);
      draw.n = 1 + (int)(rng() % 400);
      draw.dtype = (int)(rng() % 2);
      draw.ofmt = (int)(rng() % 4);
      draw.residual = rng() % 2;
      draw.residual_bf16 = rng() % 2;
      draw.dataflow = (int)(rng() % 3);
    } while (!supported(draw));
    // the allocator starts over, so that 500 draws fit the HBM model
    if (i % 24 == 0) alloc = Allocator{};
    Gemm g = place(alloc, h.hbm, draw.m, draw.k, draw.n, draw.dtype, draw.ofmt, draw.residual,
                   draw.residual_bf16, draw.dataflow);
    std::vector<Item> items{make_item(g, 200 + i)};
    char name[112];
    std::snprintf(name, sizeof name, "%s/m%d_k%d_n%d_%s_df%d", label, g.m, g.k, g.n,
                  g.dtype == kFp8 ? "fp8" : "int8", g.dataflow);
    ok = run_items(h, name, items) && ok;
  }
  return ok;
}

static std::vector<Test> tests() {
  std::vector<Test> list;
  list.push_back({"int8_m1_one_tile", [](Harness& h) { return single(h, "int8_m1_one_tile", 1, 64, 32, kInt8, kOutFp32); }});
  list.push_back({"int8_m8_two_tiles", [](Harness& h) { return single(h, "int8_m8_two_tiles", 8, 256, 256, kInt8, kOutFp32); }});
  list.push_back({"int8_m16_odd_kn", [](Harness& h) { return single(h, "int8_m16_odd_kn", 16, 100, 200, kInt8, kOutBf16, false, false, 1); }});
  list.push_back({"int8_m32_odd_kn", [](Harness& h) { return single(h, "int8_m32_odd_kn", 32, 72, 70, kInt8, kOutInt8); }});
  list.push_back({"fp8_m5_stream_x_fp8_out_resid", [](Harness& h) { return single(h, "fp8_m5_stream_x_fp8_out_resid", 5, 300, 96, kFp8, kOutFp8, true, false); }});
  list.push_back({"fp8_m12_bf16_resid", [](Harness& h) { return single(h, "fp8_m12_bf16_resid", 12, 40, 33, kFp8, kOutFp32, true, true, 1); }});
  list.push_back({"fp8_m32_k1_int8_out", [](Harness& h) { return single(h, "fp8_m32_k1_int8_out", 32, 1, 45, kFp8, kOutInt8, false, false, 1); }});
  list.push_back({"os_by_rule_m8", [](Harness& h) { return single(h, "os_by_rule_m8", 8, 512, 160, kInt8, kOutBf16); }});
  list.push_back({"os_override_n_heavy", [](Harness& h) { return single(h, "os_override_n_heavy", 3, 40, 300, kInt8, kOutFp32, false, false, 1); }});

  list.push_back({"int8_m32_k8_many_tiles", [](Harness& h) { return single(h, "int8_m32_k8_many_tiles", 32, 8, 320, kInt8, kOutFp32, false, false, 1); }});

  list.push_back({"shard_m8_k4096_n256", [](Harness& h) { return single(h, "shard_m8_k4096_n256", 8, 4096, 256, kInt8, kOutFp32); }});
  list.push_back({"is_override_m8", [](Harness& h) { return single(h, "is_override_m8", 8, 100, 64, kInt8, kOutFp32, false, false, 2); }});
  list.push_back({"is_rule_m16_fp8", [](Harness& h) { return single(h, "is_rule_m16_fp8", 16, 48, 256, kFp8, kOutBf16); }});
  list.push_back({"is_override_m32_resid", [](Harness& h) { return single(h, "is_override_m32_resid", 32, 30, 77, kInt8, kOutFp8, true, false, 2); }});
  list.push_back({"is_rule_m3_int8_out", [](Harness& h) { return single(h, "is_rule_m3_int8_out", 3, 128, 600, kInt8, kOutInt8, true, true); }});
  list.push_back({"is_k_over_c_two_k_tiles", [](Harness& h) {
    Allocator alloc;
    std::vector<Item> items{make_item(place(alloc, h.hbm, 32, 64, 128, kInt8, kOutFp32, false, false, 2), 2)};
    return run_items(h, "is_k_over_c_two_k_tiles", items);
  }});
  list.push_back({"abuf_limit_unsupported", [](Harness& h) {
    Allocator alloc;
    Item it = make_item(place(alloc, h.hbm, 32, 4096, 32, kInt8, kOutFp32, false, false, 1), 3);
    it.expect_done = false;
    it.expect_unsupported = true;
    std::vector<Item> items{it};
    return run_items(h, "abuf_limit_unsupported", items);
  }});

  list.push_back({"back_to_back_shapes", [](Harness& h) {
    Allocator alloc;
    std::vector<Item> items;
    items.push_back(make_item(place(alloc, h.hbm, 32, 96, 64, kInt8, kOutFp32, false, false, 1), 4));
    items.push_back(make_item(place(alloc, h.hbm, 8, 64, 200, kFp8, kOutBf16, true, false, 1), 5));
    items.push_back(make_item(place(alloc, h.hbm, 16, 130, 64, kInt8, kOutFp8, false, false, 1), 6));
    items.push_back(make_item(place(alloc, h.hbm, 1, 8, 8, kInt8, kOutInt8, true, true, 1), 7));
    items.push_back(make_item(place(alloc, h.hbm, 20, 33, 40, kFp8, kOutFp32, false, false, 1), 8));
    h.backpressure = true;
    bool ok = run_items(h, "back_to_back_shapes", items, false);
    h.backpressure = false;
    return ok;
  }});

  list.push_back({"shape_and_dataflow_changes", [](Harness& h) {
    Allocator alloc;
    std::vector<Item> items;
    items.push_back(make_item(place(alloc, h.hbm, 32, 64, 40, kInt8, kOutFp32, false, false, 1), 50));
    items.push_back(make_item(place(alloc, h.hbm, 8, 64, 300, kInt8, kOutFp32, false, false, 1), 51));
    items.push_back(make_item(place(alloc, h.hbm, 32, 32, 64, kFp8, kOutBf16, false, false, 1), 52));
    items.push_back(make_item(place(alloc, h.hbm, 8, 120, 96, kFp8, kOutFp32, false, false, 2), 53));
    items.push_back(make_item(place(alloc, h.hbm, 16, 64, 64, kInt8, kOutInt8, false, false, 2), 54));
    items.push_back(make_item(place(alloc, h.hbm, 8, 256, 64, kInt8, kOutFp32, true, false, 1), 55));
    items.push_back(make_item(place(alloc, h.hbm, 32, 20, 50, kInt8, kOutFp32, false, false, 2), 56));
    return run_items(h, "shape_and_dataflow_changes", items);
  }});
  list.push_back({"random_items", [](Harness& h) {
    Allocator alloc;
    std::vector<Item> items;
    for (int i = 0; i < 12; i++) {
      int m = 1 + (int)(g_rng() % 32), k = 1 + (int)(g_rng() % 600), n = 1 + (int)(g_rng() % 400);
      int dataflow = (int)(g_rng() % 3);
      Gemm g = place(alloc, h.hbm, m, k, n, (int)(g_rng() % 2), (int)(g_rng() % 4), g_rng() % 2,
                     g_rng() % 2, dataflow);
      Item it = make_item(g, 60 + i);
      if (!supported(g)) {
        it.expect_done = false;
        it.expect_unsupported = true;
      }
      items.push_back(it);
    }
    return run_items(h, "random_items", items);
  }});

  // every GEMM alone against its own bound, short K drawn as often as long K
  list.push_back({"random_gemm_bounds", [](Harness& h) { return random_gemm_bounds(h, "random_gemm_bounds", 20261, 24); }});

  list.push_back({"cancel_queued_only", [](Harness& h) {
    Allocator alloc;
    Item running = make_item(place(alloc, h.hbm, 8, 512, 128, kInt8, kOutFp32, false, false, 1), 80);
    Item second = make_item(place(alloc, h.hbm, 4, 64, 64, kInt8, kOutFp32, false, false, 1), 81);
    Item third = make_item(place(alloc, h.hbm, 4, 64, 64, kInt8, kOutFp32, false, false, 1), 82);
    second.expect_done = false;
    second.expect_cancelled = true;
    third.expect_done = false;
    third.expect_cancelled = true;
    std::vector<Item> items{running, second, third};
    Checker c{"cancel_queued_only"};
    for (Item& it : items) {
      it.input_stationary = rule_input_stationary(it.g);
      allow_y(h.hbm, it.g);
      h.to_send.push_back(it);
    }
    items[0].expected = gemm_ref::compute(items[0].g, h.hbm.mem, false, kDim);
    h.events.clear();
    h.hbm.violations.clear();
    for (int i = 0; i < 600; i++) h.tick();
    h.top->cancel_i = 1;
    h.top->cancel_seq_i = 81;
    h.tick();
    if (!run_until_events(h, 3, kWatchdog)) c.fail("watchdog waiting for events");
    check_events(c, h, items);
    check_violations(c, h);
    check_item_data(c, h, items[0]);
    std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
    return c.failures == 0;
  }});

  list.push_back({"read_after_write", [](Harness& h) {
    Allocator alloc;
    int saved = h.hbm.latency;
    h.hbm.latency = 20;
    Gemm first = place(alloc, h.hbm, 4, 64, 64, kInt8, kOutInt8, false, false, 1);
    Gemm second = place(alloc, h.hbm, 4, 64, 32, kInt8, kOutFp32, false, false, 1);
    second.x_addr = first.y_addr;
    second.x_stride = first.y_stride;
    std::vector<Item> items{make_item(first, 9), make_item(second, 10)};
    bool ok = run_items(h, "read_after_write", items, true, false);
    h.hbm.latency = saved;
    return ok;
  }});

  list.push_back({"slverr_mid_operator", [](Harness& h) {
    Allocator alloc;
    Gemm bad = place(alloc, h.hbm, 8, 512, 256, kInt8, kOutFp32, false, false, 1);
    Gemm clean = place(alloc, h.hbm, 8, 64, 64, kInt8, kOutFp32, false, false, 1);
    uint64_t burst = bad.w_addr + 128 * 256;
    h.hbm.error_bursts = {burst};
    Item failing = make_item(bad, 11);
    failing.expect_done = false;
    failing.expect_error = 0x01;
    failing.expect_err_addr = burst;
    h.backpressure = true;
    std::vector<Item> items{failing, make_item(clean, 12)};
    bool ok = run_items(h, "slverr_mid_operator", items, false, false);
    h.backpressure = false;
    h.hbm.error_bursts.clear();
    Gemm after = place(alloc, h.hbm, 12, 96, 80, kFp8, kOutBf16, true, false, 1);
    std::vector<Item> next{make_item(after, 13)};
    return run_items(h, "slverr_mid_operator/after", next) && ok;
  }});

  list.push_back({"cancel_mid_operator", [](Harness& h) {
    Allocator alloc;
    Gemm big = place(alloc, h.hbm, 8, 2048, 512, kInt8, kOutFp32, false, false, 1);
    Gemm queued = place(alloc, h.hbm, 4, 64, 64, kInt8, kOutFp32, false, false, 1);
    Gemm after = place(alloc, h.hbm, 4, 128, 96, kInt8, kOutBf16, false, false, 1);
    Checker c{"cancel_mid_operator"};
    allow_y(h.hbm, big);
    allow_y(h.hbm, queued);
    h.events.clear();
    h.hbm.violations.clear();
    Item first = make_item(big, 20);
    Item second = make_item(queued, 21);
    h.backpressure = true;
    h.to_send.push_back(first);
    h.to_send.push_back(second);
    for (int i = 0; i < 3000; i++) h.tick();
    if (!h.events.empty()) c.fail("event before the cancel");
    h.top->cancel_i = 1;
    h.top->cancel_seq_i = 20;
    h.tick();
    if (!run_until_events(h, 2, kWatchdog)) c.fail("watchdog waiting for cancelled events");
    for (const Event& e : h.events)
      if (!e.cancelled || e.error || e.unsupported) c.fail("item %d not reported cancelled", e.cmd_id);
    if (h.steps == 0) c.fail("cancelled item issued no steps before the cancel");
    check_violations(c, h);
    h.backpressure = false;
    std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
    std::vector<Item> items{make_item(after, 22)};
    bool ok = run_items(h, "cancel_mid_operator/after", items, true, false);
    return ok && c.failures == 0;
  }});

  list.push_back({"reset_mid_operator", [](Harness& h) {
    Allocator alloc;
    Gemm big = place(alloc, h.hbm, 16, 1024, 256, kInt8, kOutFp32, false, false, 1);
    Gemm after = place(alloc, h.hbm, 2, 64, 40, kFp8, kOutFp32, true, false, 1);
    allow_y(h.hbm, big);
    h.backpressure = true;
    h.to_send.push_back(make_item(big, 30));
    for (int i = 0; i < 1500; i++) h.tick();
    h.to_send.clear();
    h.reset(3);
    h.backpressure = false;
    std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
    std::vector<Item> items{make_item(after, 31)};
    return run_items(h, "reset_mid_operator/after", items);
  }});

  list.push_back({"engine_clear_when_idle", [](Harness& h) {
    Allocator alloc;
    Gemm g = place(alloc, h.hbm, 9, 200, 150, kInt8, kOutFp8, false, false, 1);
    for (int i = 0; i < 10 && !h.top->idle_o; i++) h.tick();
    Checker c{"engine_clear_when_idle"};
    if (!h.top->idle_o) c.fail("PU not idle before the clear");
    h.top->clear_i = 1;
    h.tick();
    std::vector<Item> items{make_item(g, 40)};
    return run_items(h, "engine_clear_when_idle", items) && c.failures == 0;
  }});

  list.push_back({"gemv_int8_m1_k300_os", [](Harness& h) { return single(h, "gemv_int8_m1_k300_os", 1, 300, 72, kInt8, kOutFp32); }});
  list.push_back({"gemv_fp8_m1_k200_os", [](Harness& h) { return single(h, "gemv_fp8_m1_k200_os", 1, 200, 20, kFp8, kOutFp32); }});
  list.push_back({"gemv_int8_m1_k100_is", [](Harness& h) { return single(h, "gemv_int8_m1_k100_is", 1, 100, 72, kInt8, kOutBf16); }});
  list.push_back({"is_rule_m8_fp8_n100", [](Harness& h) { return single(h, "is_rule_m8_fp8_n100", 8, 32, 100, kFp8, kOutBf16); }});
  list.push_back({"is_override_m8_k40_n40", [](Harness& h) { return single(h, "is_override_m8_k40_n40", 8, 40, 40, kInt8, kOutFp8, false, false, 2); }});

  // cancel while result writes are held back, then a clean item
  for (int variant = 0; variant < 2; variant++) {
    std::string name = variant == 0 ? "stop_during_stalled_result_write_os"
                                    : "stop_during_stalled_result_write_is";
    list.push_back({name, [name, variant](Harness& h) {
      Allocator alloc;
      Checker c{name};
      Gemm g = variant == 0 ? place(alloc, h.hbm, 32, 64, 256, kInt8, kOutFp32, false, false, 1)
                            : place(alloc, h.hbm, 32, 30, 77, kInt8, kOutFp32, false, false, 2);
      Gemm after = place(alloc, h.hbm, 16, 96, 70, kFp8, kOutBf16, true, false, 1);
      allow_y(h.hbm, g);
      h.events.clear();
      h.hbm.violations.clear();
      Item it = make_item(g, 110 + variant);
      it.expect_done = false;
      it.expect_cancelled = true;
      h.to_send.push_back(it);
      const uint8_t mask = variant == 0 ? 0x01 : 0x0F;
      bool seen = false;
      for (int i = 0; i < 20000 && !seen && h.events.empty(); i++) {
        h.tick();
        seen = (h.top->acc_wr_valid_o & mask) != 0;
      }
      if (!seen) c.fail("no result write seen before the item ended");
      h.top->acc_stall_i = 0xFF;
      for (int i = 0; i < 3; i++) h.tick();
      h.top->cancel_i = 1;
      h.top->cancel_seq_i = it.seq;
      h.tick();
      for (int i = 0; i < 6; i++) h.tick();
      h.top->acc_stall_i = 0;
      if (!run_until_events(h, 1, kWatchdog)) c.fail("watchdog waiting for the cancelled event");
      std::vector<Item> items{it};
      check_events(c, h, items);
      check_violations(c, h);
      std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
      std::vector<Item> next{make_item(after, 112 + variant)};
      bool ok = run_items(h, name + "/after", next);
      return ok && c.failures == 0;
    }});
  }

  // Cancel one item at every few cycles of its life, with a second item queued behind it
  // that the cancel spares, so each phase of the stop sequence meets a running successor.
  list.push_back({"cancel_sweep", [](Harness& h) {
    Checker c{"cancel_sweep"};
    Allocator alloc;
    Gemm first = place(alloc, h.hbm, 8, 64, 64, kInt8, kOutFp32, false, false, 1);
    Gemm second = place(alloc, h.hbm, 4, 40, 36, kFp8, kOutBf16, true, false, 2);
    std::vector<uint8_t> model = h.hbm.mem;
    std::vector<uint8_t> first_y = gemm_ref::compute(first, model, false, kDim);
    std::vector<uint8_t> second_y = gemm_ref::compute(second, model, true, kDim);
    int length = 0;
    {
      Item alone = make_item(first, 120);
      h.events.clear();
      allow_y(h.hbm, first);
      h.to_send.push_back(alone);
      uint64_t start = h.cycle;
      if (!run_until_events(h, 1, kWatchdog)) c.fail("watchdog on the uncancelled run");
      length = (int)(h.cycle - start);
    }
    std::vector<int> offsets;
    for (int o = 0; o < 24; o++) offsets.push_back(o);
    for (int o = 24; o < length + 8; o += 5) offsets.push_back(o);
    for (int o = length - 12; o < length + 4; o++) offsets.push_back(o);
    uint32_t seq = 200;
    for (int offset : offsets) {
      Item a = make_item(first, seq);
      Item b = make_item(second, seq - 1);
      a.expected = first_y;
      b.expected = second_y;
      b.input_stationary = true;
      seq += 2;
      for (const Item* it : {&a, &b}) {
        int size = gemm_ref::out_size(it->g.ofmt);
        for (int row = 0; row < it->g.m; row++)
          for (int col = 0; col < it->g.n * size; col++)
            h.hbm.mem[it->g.y_addr + row * it->g.y_stride + col] =
                (uint8_t)~it->expected[(size_t)row * it->g.n * size + col];
      }
      allow_y(h.hbm, first);
      allow_y(h.hbm, second);
      h.events.clear();
      h.hbm.violations.clear();
      h.to_send.push_back(a);
      h.to_send.push_back(b);
      while (!h.to_send.empty() && h.to_send.size() == 2) h.tick();
      for (int i = 0; i < offset; i++) h.tick();
      const uint64_t cancel_cycle = h.cycle;
      h.top->cancel_i = 1;
      h.top->cancel_seq_i = a.seq;
      h.tick();
      if (!run_until_events(h, 2, kWatchdog)) {
        c.fail("offset %d: watchdog", offset);
        break;
      }
      const Event& ea = h.events[0];
      const Event& eb = h.events[1];
      if (ea.cmd_id != a.cmd_id || eb.cmd_id != b.cmd_id) c.fail("offset %d: event order", offset);
      if (ea.error || ea.unsupported) c.fail("offset %d: first item error or unsupported", offset);
      if (!ea.cancelled) {
        if (ea.cycle > cancel_cycle) c.fail("offset %d: first item done after its cancel", offset);
        check_item_data(c, h, a);
      }
      if (eb.cancelled || eb.error || eb.unsupported) c.fail("offset %d: second item not done", offset);
      check_item_data(c, h, b);
      check_violations(c, h);
      std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
      if (c.failures) break;
    }
    std::printf("  [cancel_sweep] %zu cancel offsets over a %d-cycle item\n", offsets.size(), length);
    return c.failures == 0;
  }});

  list.push_back({"cancel_across_seq_wrap", [](Harness& h) {
    Allocator alloc;
    bool ok = true;

    // a cancel from 1 spares the items numbered just below the wrap
    {
      Checker c{"cancel_across_seq_wrap/below"};
      const uint32_t seqs[4] = {0xFFFFFFFFu, 0x0u, 0x1u, 0x2u};
      std::vector<Item> items;
      for (int i = 0; i < 4; i++) {
        Gemm g = place(alloc, h.hbm, i == 0 ? 8 : 4, i == 0 ? 512 : 64, i == 0 ? 128 : 64, kInt8,
                       kOutFp32, false, false, 1);
        Item it = make_item(g, 90 + i);
        it.seq = seqs[i];
        if (i >= 2) {
          it.expect_done = false;
          it.expect_cancelled = true;
        }
        items.push_back(it);
      }
      std::vector<uint8_t> model = h.hbm.mem;
      for (Item& it : items) {
        allow_y(h.hbm, it.g);
        if (it.expect_done) it.expected = gemm_ref::compute(it.g, model, false, kDim);
        h.to_send.push_back(it);
      }
      h.events.clear();
      h.hbm.violations.clear();
      for (int i = 0; i < 600; i++) h.tick();
      if (!h.events.empty()) c.fail("event before the cancel");
      h.top->cancel_i = 1;
      h.top->cancel_seq_i = 0x1u;
      h.tick();
      if (!run_until_events(h, 4, kWatchdog)) c.fail("watchdog waiting for events");
      check_events(c, h, items);
      check_violations(c, h);
      for (const Item& it : items)
        if (it.expect_done) check_item_data(c, h, it);
      std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
      ok = c.failures == 0 && ok;
    }

    // a cancel from 0xFFFFFFFF takes the items numbered past the wrap
    {
      Checker c{"cancel_across_seq_wrap/above"};
      const uint32_t seqs[4] = {0xFFFFFFFEu, 0xFFFFFFFFu, 0x0u, 0x1u};
      std::vector<Item> items;
      for (int i = 0; i < 4; i++) {
        Gemm g = place(alloc, h.hbm, i == 0 ? 8 : 4, i == 0 ? 512 : 64, i == 0 ? 128 : 64, kInt8,
                       kOutFp32, false, false, 1);
        Item it = make_item(g, 100 + i);
        it.seq = seqs[i];
        if (i >= 1) {
          it.expect_done = false;
          it.expect_cancelled = true;
        }
        items.push_back(it);
      }
      items[0].expected = gemm_ref::compute(items[0].g, h.hbm.mem, false, kDim);
      for (Item& it : items) {
        allow_y(h.hbm, it.g);
        h.to_send.push_back(it);
      }
      h.events.clear();
      h.hbm.violations.clear();
      for (int i = 0; i < 600; i++) h.tick();
      if (!h.events.empty()) c.fail("event before the cancel");
      h.top->cancel_i = 1;
      h.top->cancel_seq_i = 0xFFFFFFFFu;
      h.tick();
      if (!run_until_events(h, 4, kWatchdog)) c.fail("watchdog waiting for events");
      check_events(c, h, items);
      check_violations(c, h);
      check_item_data(c, h, items[0]);
      std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
      ok = c.failures == 0 && ok;
    }
    return ok;
  }});
  return list;
}

// ============================================================================
// Collective items
// ============================================================================

struct CollCase {
  CollSetup cs;
  int cmd_id = 1;
  int expect_error = 0;
  uint64_t expect_err_addr = 0;
  bool expect_cancelled = false;
  bool expect_unsupported = false;
  bool check_bound = true;
  bool cancel_in_queue = false;
  uint64_t cancel_after = 0;
  int poison_flit = -1;
  int error_write_piece = -1;
  uint64_t ended_after = 0;
  int ended_step = 1;
  size_t ahead = 0;
  uint64_t reset_after = 0;
  uint64_t source_delay[2] = {0, 0};
  // critical flag: set this many cycles before the item is offered (-1 for never), set after
  // critical_after cycles, set once every source flit has left or every result byte is in
  // memory, and cleared after critical_for cycles (0 for at the end of the item)
  int critical_lead = -1;
  uint64_t critical_after = 0;
  uint64_t critical_for = 0;
  bool critical_after_sources = false;
  bool critical_after_writes = false;
  bool expect_no_traffic = false;
  std::vector<int64_t> others;
  // flits of the next collective behind each sink stream's own, which the item must leave
  int next_flits[2] = {0, 0};
};

static int64_t random_partial() {
  switch (g_rng() % 4) {
    case 0: return (int64_t)(g_rng() % 2000) - 1000;
    case 1: return ((int64_t)g_rng() << 8) - ((int64_t)1 << 39);
    case 2: return (((int64_t)g_rng() << 19) ^ g_rng()) - ((int64_t)1 << 50);
    default: return (int64_t)(g_rng() % 64) - 32;
  }
}

// the flits of one local stream of the PU, with their bytes taken from memory
static std::vector<Harness::LinkFlit> block_flits(const std::vector<uint8_t>& mem, const coll_ref::Block& b,
                                                  bool reduce, int stream, int blocks = 1) {
  std::vector<Harness::LinkFlit> out;
  for (int k = 0; k < blocks; k++) {
    for (const coll_ref::Flit& f : coll_ref::stream_flits(b, reduce, stream)) {
      Harness::LinkFlit lf;
      uint64_t addr = (uint64_t)b.src_addr + (uint64_t)f.row * b.src_stride + 8ull * f.col;
      std::memcpy(lf.data.data(), &mem[addr & ~63ull], 64);
      lf.mask = (uint8_t)((1u << f.lanes) - 1);
      lf.last = f.last;
      out.push_back(lf);
    }
  }
  return out;
}

// the PU's part of the bound of section 12.1: the first 64 cycles (fetch, decode, commit) and
// the hops are outside the PU, so H is 0
static uint64_t coll_bound(const CollSetup& cs, int read_latency, int write_latency) {
  const coll_ref::Block& b = cs.block;
  const bool reduce = cs.opcode == coll_ref::kReduce;
  uint64_t tstream = 0, bursts[2] = {0, 0};
  if (reduce) {
    uint64_t flits[2] = {0, 0}, wb = 0;
    for (int s = 0; s < 2; s++) flits[s] = coll_ref::stream_flits(b, true, s).size();
    for (int row = 0; row < b.rows; row++) {
      for (int chunk = 0; 32 * chunk < b.width; chunk++) {
        int e = std::min(32, b.width - 32 * chunk);
        wb += (e * coll_ref::out_size(cs.ofmt) + 63) / 64;
        uint64_t addr = (uint64_t)b.src_addr + (uint64_t)row * b.src_stride + 256ull * chunk;
        bursts[(addr >> 8) & 1]++;
      }
    }
    tstream = std::max(std::max(flits[0], flits[1]), wb);
  } else {
    uint64_t f = (uint64_t)b.rows * ((b.width + 63) / 64);
    for (int row = 0; row < b.rows; row++) {
      uint64_t first = ((uint64_t)b.src_addr + (uint64_t)row * b.src_stride) >> 8;
      uint64_t last = ((uint64_t)b.src_addr + (uint64_t)row * b.src_stride + b.width - 1) >> 8;
      for (uint64_t range = first; range <= last; range++) bursts[range & 1]++;
    }
    tstream = f;
  }
  uint64_t bp = std::max(bursts[0], bursts[1]);
  uint64_t tr = (bp + 63) / 64 * (read_latency + 1);
  tstream = std::max(tstream, tr);
  return read_latency + tstream + 48 + write_latency + 64;
}

static bool run_coll(Harness& h, const std::string& name, CollCase& cc, Allocator& alloc,
                     bool backpressure = false) {
  Checker c{name};
  CollSetup& cs = cc.cs;
  const bool reduce = cs.opcode == coll_ref::kReduce;
  const bool bcast = cs.opcode == coll_ref::kBroadcast;
  coll_ref::Block& b = cs.block;
  h.reset_coll();
  h.backpressure = backpressure;

  // operands
  const int elements = reduce ? b.width : b.width / 8;
  const int osize = reduce ? coll_ref::out_size(cs.ofmt) : 1;
  const int row_out = reduce ? b.width * osize : b.width;
  if (b.src_addr == 0) {
    if (b.src_stride == 0) b.src_stride = round_up(8 * elements, reduce ? 256 : 64) + (reduce ? 256 : 64);
    b.src_addr = alloc.take(b.src_stride * b.rows, 512) + (reduce ? 0 : 64);
  }
  if (cs.dst_addr == 0) {
    if (cs.dst_stride == 0) cs.dst_stride = round_up(row_out, 64) + 64;
    if (cs.opcode == coll_ref::kShift && cs.dst_step == 0) cs.dst_step = cs.dst_stride * b.rows + 64;
    cs.dst_addr = alloc.take(std::max(cs.dst_stride * b.rows, cs.dst_step) * std::max(1, cs.steps), 64);
  }
  if (reduce) {
    for (int row = 0; row < b.rows; row++)
      for (int col = 0; col < b.width; col++) {
        int64_t v = random_partial();
        std::memcpy(&h.hbm.mem[b.src_addr + (size_t)row * b.src_stride + 8 * col], &v, 8);
      }
  }
  std::vector<uint8_t> before = h.hbm.mem;

  // router streams
  const bool member = cs.member;
  std::vector<coll_ref::Block> shift_remote;
  for (int s = 0; s < 2; s++) {
    Harness::RouterStream& r = h.router[s];
    r.role = cs.roles[s];
    r.source_delay = cc.source_delay[s];
    if (!member) continue;
    if (reduce) {
      // the distributor makes a direction without chunks Idle, and the test follows it
      if ((r.role != coll_ref::kIdle) != !coll_ref::stream_flits(b, true, s).empty())
        c.fail("test setup: stream %d role %d does not match its chunks", s, r.role);
      r.takes_source = Harness::local_source(r.role);
      if (r.takes_source) r.expect = block_flits(h.hbm.mem, b, true, s);
      if (r.role == coll_ref::kAddSink) {
        for (const coll_ref::Flit& f : coll_ref::stream_flits(b, true, s)) {
          std::array<int64_t, 8> lanes{};
          for (int lane = 0; lane < f.lanes; lane++)
            lanes[lane] = cc.others[(size_t)f.row * b.width + f.col + lane];
          r.others.push_back(lanes);
          r.others_poison.push_back(s == 0 && (int)r.others.size() - 1 == cc.poison_flit);
        }
      }
    } else if (bcast) {
      r.takes_source = s == 0 && cs.root && (cs.roles[0] == coll_ref::kSource || cs.roles[1] == coll_ref::kSource);
      if (r.takes_source) r.expect = block_flits(h.hbm.mem, b, false, 0);
      if (r.role == coll_ref::kCopy || r.role == coll_ref::kSink) {
        int k = 0;
        for (Harness::LinkFlit f : block_flits(h.hbm.mem, b, false, 0)) {
          f.poison = k++ == cc.poison_flit;
          r.sink.push_back(f);
        }
        r.sink_start = h.cycle + 40;
      }
    } else {
      // The predecessor's blocks come from their own region. The source sends the own block,
      // then each received block but the last, poisoned from a poisoned received flit on.
      r.takes_source = s == 0 && r.role == coll_ref::kSource;
      if (shift_remote.empty()) {
        for (int k = 0; k < cs.steps; k++) {
          coll_ref::Block rb = b;
          rb.src_addr = alloc.take(b.src_stride * b.rows, 64);
          for (uint32_t i = 0; i < b.src_stride * b.rows; i++) h.hbm.mem[rb.src_addr + i] = (uint8_t)g_rng();
          shift_remote.push_back(rb);
        }
      }
      if (r.takes_source) {
        r.expect = block_flits(h.hbm.mem, b, false, 0);
        for (int k = 0; k + 1 < cs.steps; k++) {
          bool poisoned = false;
          int index = 0;
          for (Harness::LinkFlit f : block_flits(h.hbm.mem, shift_remote[k], false, 0)) {
            poisoned = poisoned || (k == 0 && index++ == cc.poison_flit);
            f.poison = poisoned;
            r.expect.push_back(f);
          }
        }
      }
      if (r.role == coll_ref::kSink) {
        for (int k = 0; k < cs.steps; k++) {
          int index = 0;
          for (Harness::LinkFlit f : block_flits(h.hbm.mem, shift_remote[k], false, 0)) {
            f.poison = k == 0 && index++ == cc.poison_flit;
            r.sink.push_back(f);
          }
        }
        r.sink_start = h.cycle + 20;
      }
    }
  }

  // The next collective's flits follow at once, in blocks of four with last on the fourth.
  for (int s = 0; s < 2; s++) {
    Harness::RouterStream& r = h.router[s];
    for (int i = 0; i < cc.next_flits[s]; i++) {
      Harness::LinkFlit f;
      for (uint8_t& byte : f.data) byte = (uint8_t)g_rng();
      f.mask = 0xFF;
      f.last = i % 4 == 3 || i + 1 == cc.next_flits[s];
      r.next.push_back(f);
    }
    if (!r.next.empty() && !(r.role == coll_ref::kAddSink || r.role == coll_ref::kLoop)) {
      if (r.sink.empty()) c.fail("test setup: stream %d has no sink flits to follow", s);
      for (Harness::LinkFlit f : r.next) r.sink.push_back(f);
    }
  }

  // expected destination bytes, and the bytes of a poisoned flit that must stay untouched
  std::map<uint64_t, uint8_t> want;
  std::set<uint64_t> keep;
  if (member && reduce && (cs.roles[0] == coll_ref::kAddSink || cs.roles[0] == coll_ref::kLoop ||
                           cs.roles[1] == coll_ref::kAddSink || cs.roles[1] == coll_ref::kLoop)) {
    for (int row = 0; row < b.rows; row++) {
      for (int col = 0; col < b.width; col++) {
        int64_t own;
        std::memcpy(&own, &h.hbm.mem[b.src_addr + (size_t)row * b.src_stride + 8 * col], 8);
        uint64_t addr = (uint64_t)b.src_addr + (uint64_t)row * b.src_stride + 8ull * col;
        int stream = (int)((addr >> 8) & 1);
        int64_t sum = (int64_t)((uint64_t)own +
                                (cs.roles[stream] == coll_ref::kAddSink ? (uint64_t)cc.others[(size_t)row * b.width + col] : 0));
        uint8_t bytes[8];
        coll_ref::reduce_element(sum, cs.dtype, cs.scale, cs.ofmt, cs.out_scale, bytes);
        for (int i = 0; i < osize; i++) want[cs.dst_addr + (uint64_t)row * cs.dst_stride + col * osize + i] = bytes[i];
      }
    }
    if (cc.poison_flit >= 0) {
      const auto flits = coll_ref::stream_flits(b, true, 0);
      const coll_ref::Flit& f = flits[cc.poison_flit];
      for (int i = 0; i < f.lanes * osize; i++)
        keep.insert(cs.dst_addr + (uint64_t)f.row * cs.dst_stride + (uint64_t)f.col * osize + i);
    }
  } else if (member && bcast) {
    bool own_copy = cs.root && !(cs.dst_addr == b.src_addr && cs.dst_stride == b.src_stride);
    bool sinks = cs.roles[0] == coll_ref::kCopy || cs.roles[0] == coll_ref::kSink ||
                 cs.roles[1] == coll_ref::kCopy || cs.roles[1] == coll_ref::kSink;
    if (own_copy || sinks) {
      for (int row = 0; row < b.rows; row++)
        for (int i = 0; i < b.width; i++)
          want[cs.dst_addr + (uint64_t)row * cs.dst_stride + i] = h.hbm.mem[b.src_addr + (uint64_t)row * b.src_stride + i];
    }
    if (cc.poison_flit >= 0) {
      const auto flits = coll_ref::stream_flits(b, false, 0);
      const coll_ref::Flit& f = flits[cc.poison_flit];
      for (int i = 0; i < f.lanes * 8; i++) keep.insert(cs.dst_addr + (uint64_t)f.row * cs.dst_stride + 8ull * f.col + i);
    }
  } else if (member && !reduce && !bcast && cs.roles[1] == coll_ref::kSink) {
    for (int k = 0; k < cs.steps; k++)
      for (int row = 0; row < b.rows; row++)
        for (int i = 0; i < b.width; i++)
          want[cs.dst_addr + (uint64_t)k * cs.dst_step + (uint64_t)row * cs.dst_stride + i] =
              h.hbm.mem[shift_remote[k].src_addr + (uint64_t)row * b.src_stride + i];
    if (cc.poison_flit >= 0) {
      const auto flits = coll_ref::stream_flits(b, false, 0);
      const coll_ref::Flit& f = flits[cc.poison_flit];
      for (int i = 0; i < f.lanes * 8; i++) keep.insert(cs.dst_addr + (uint64_t)f.row * cs.dst_stride + 8ull * f.col + i);
    }
  }
  for (const auto& [addr, value] : want) h.hbm.writable[addr] = 1;
  uint64_t error_addr = 0;
  if (cc.error_write_piece >= 0 && !want.empty()) {
    auto it = want.begin();
    std::advance(it, std::min<size_t>(want.size() - 1, (size_t)cc.error_write_piece * 64));
    error_addr = it->first & ~63ull;
    h.hbm.error_writes = {error_addr};
    h.hbm.first_error_write = 0;
  }

  // run
  Item it;
  it.coll = true;
  it.cs = cs;
  it.cmd_id = cc.cmd_id & 15;
  it.seq = (uint32_t)cc.cmd_id;
  it.opcode = cs.opcode;
  it.expect_error = cc.expect_error;
  it.expect_err_addr = cc.expect_err_addr;
  it.expect_cancelled = cc.expect_cancelled;
  it.expect_unsupported = cc.expect_unsupported;
  if (!cc.ahead) {
    h.events.clear();
    h.accepted.clear();
  }
  h.hbm.violations.clear();
  h.coll_active_cycles = 0;
  const int ended_start = h.ended_count;
  if (cc.critical_lead >= 0) {
    h.critical = true;
    for (int i = 0; i < cc.critical_lead; i++) h.tick();
  }
  const uint64_t ar_before = h.hbm.ar_count, aw_before = h.hbm.aw_count;
  uint64_t critical_set = cc.critical_lead >= 0 ? h.cycle : UINT64_MAX;
  h.to_send.push_back(it);
  if (cc.cancel_in_queue) {
    h.top->cancel_i = 1;
    h.top->cancel_seq_i = (uint32_t)cc.cmd_id;
  }
  const uint64_t start = h.cycle;
  h.last_progress = h.cycle;
  bool finished = true;
  while (h.events.size() < cc.ahead + 1) {
    if (cc.cancel_after && h.cycle == start + cc.cancel_after) {
      h.top->cancel_i = 1;
      h.top->cancel_seq_i = (uint32_t)cc.cmd_id;
    }
    if (cc.ended_after && h.cycle == start + cc.ended_after) h.ended_count = ended_start + cc.ended_step;
    if (critical_set == UINT64_MAX) {
      bool sources_out = cc.critical_after_sources;
      for (const Harness::RouterStream& r : h.router)
        sources_out = sources_out && r.taken == r.expect.size();
      bool written = cc.critical_after_writes && !want.empty();
      for (auto w = want.begin(); written && w != want.end(); ++w) written = h.hbm.mem[w->first] == w->second;
      if ((cc.critical_after && h.cycle == start + cc.critical_after) || sources_out || written) {
        h.critical = true;
        critical_set = h.cycle;
      }
    }
    if (cc.critical_for && h.critical && h.cycle == critical_set + cc.critical_for) h.critical = false;
    // rst_ni in mid-item ends the test's part here, and the caller runs a clean item next
    if (cc.reset_after && h.cycle == start + cc.reset_after) {
      h.reset();
      h.reset_coll();
      h.to_send.clear();
      h.hbm.violations.clear();
      if (!h.events.empty()) c.fail("event before the reset");
      std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
      h.backpressure = false;
      return c.failures == 0;
    }
    h.tick();
    if (h.cycle - start > kWatchdog || (h.stalled() && !cc.ended_after)) {
      finished = false;
      break;
    }
  }
  if (!finished) c.fail("watchdog: no event after %" PRIu64 " cycles", h.cycle - start);
  if ((cc.critical_lead >= 0 || cc.critical_after || cc.critical_after_sources || cc.critical_after_writes) &&
      critical_set == UINT64_MAX)
    c.fail("the critical flag was never set");
  if (cc.expect_no_traffic && (h.hbm.ar_count != ar_before || h.hbm.aw_count != aw_before))
    c.fail("%" PRIu64 " reads and %" PRIu64 " writes issued, want none", h.hbm.ar_count - ar_before,
           h.hbm.aw_count - aw_before);
  const uint64_t event_cycle = finished ? h.events.back().cycle : h.cycle;
  for (int i = 0; i < 200; i++) h.tick();
  if (cc.ahead && h.events.size() > cc.ahead) {
    h.events.erase(h.events.begin(), h.events.begin() + cc.ahead);
    h.accepted.erase(h.accepted.begin(), h.accepted.begin() + std::min(cc.ahead, h.accepted.size()));
  }

  // checks
  std::vector<Item> items{it};
  // the error address is the one of the burst that holds the failing beat
  if (cc.error_write_piece >= 0) {
    if (!h.hbm.first_error_write) c.fail("no write met the injected error");
    items[0].expect_err_addr = h.hbm.first_error_write;
  }
  check_events(c, h, items);
  check_violations(c, h);
  if (cc.ended_after && finished && event_cycle < start + cc.ended_after)
    c.fail("forward-only item finished before its router ended the collective");
  bool clean = !cc.expect_error && !cc.expect_cancelled && !cc.expect_unsupported;
  bool poison_expected = !clean && cc.expect_error != 0x09;
  if (poison_expected && member && !h.abort_seen) c.fail("the PU never stopped its HBM traffic");
  if (!poison_expected && h.abort_seen) c.fail("the PU stopped its HBM traffic");
  for (int s = 0; s < 2; s++) {
    Harness::RouterStream& r = h.router[s];
    for (const std::string& e : r.errors) c.fail("%s", e.c_str());
    if (r.taken != r.expect.size())
      c.fail("source %d sent %zu flits, the stream has %zu", s, r.taken, r.expect.size());
    size_t forwarded = 0;
    for (const Harness::LinkFlit& f : r.expect) forwarded += f.poison;
    if (!poison_expected && r.poisoned != forwarded)
      c.fail("source %d sent %zu poisoned flits, want %zu", s, r.poisoned, forwarded);
    if (r.sink.size() != (size_t)cc.next_flits[s])
      c.fail("sink %d left %zu flits untaken, want the %d of the next collective", s, r.sink.size(),
             cc.next_flits[s]);
  }
  if (!member && h.coll_reads) c.fail("non-member read its block");
  if (cc.cancel_in_queue && h.coll_reads) c.fail("an item cancelled before it ran read its block");
  if (h.coll_reads > 1) c.fail("%d block reads", h.coll_reads);
  int shown = 0;
  for (const auto& [addr, value] : want) {
    uint8_t got = h.hbm.mem[addr];
    bool ok = keep.count(addr) ? got == before[addr] : (clean ? got == value : (got == value || got == before[addr]));
    if (!ok && shown++ < 6)
      c.fail("byte %08" PRIx64 " got %02x want %02x (before %02x)%s", addr, got, value, before[addr],
             keep.count(addr) ? ", inside a poisoned flit" : "");
  }
  if (shown > 6) c.fail("%d wrong bytes in all", shown);
  if (finished) {
    uint64_t cycles = event_cycle - h.accepted.front();
    uint64_t bound = coll_bound(cs, h.hbm.latency, h.hbm.b_latency) +
                     std::max(cc.source_delay[0], cc.source_delay[1]);
    std::printf("  [%s] %" PRIu64 " cycles, bound %" PRIu64 "%s\n", name.c_str(), cycles, bound,
                clean && cc.check_bound && !backpressure ? "" : " (not checked)");
    if (clean && cc.check_bound && !backpressure && cycles > bound)
      c.fail("%" PRIu64 " cycles exceed the bound %" PRIu64, cycles, bound);
    // the item leaves the queue in the cycle after it is written
    if (!cc.ahead && h.coll_active_cycles + 1 < cycles)
      c.fail("coll_active high for %" PRIu64 " of %" PRIu64 " cycles", h.coll_active_cycles, cycles);
  }
  std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
  h.hbm.error_writes.clear();
  h.backpressure = false;
  h.critical = false;
  h.tick();
  return c.failures == 0;
}

static CollCase reduce_case(int rows, int cols, int role0, int role1, int dtype, int ofmt) {
  CollCase cc;
  cc.cs.opcode = coll_ref::kReduce;
  cc.cs.roles[0] = role0;
  cc.cs.roles[1] = role1;
  cc.cs.blocks[0] = role0 ? 1 : 0;
  cc.cs.blocks[1] = role1 ? 1 : 0;
  cc.cs.root = role0 == coll_ref::kAddSink || role0 == coll_ref::kLoop || role1 == coll_ref::kAddSink ||
               role1 == coll_ref::kLoop;
  cc.cs.block.rows = rows;
  cc.cs.block.width = cols;
  cc.cs.dtype = dtype;
  cc.cs.ofmt = ofmt;
  cc.cs.scale = gemm_ref::float_bits(dtype == kFp8 ? 3.0f : 1.0f / 1024.0f);
  cc.cs.out_scale = gemm_ref::float_bits(ofmt == kOutInt8 ? 1.0f / 4096.0f : 1.0f / 64.0f);
  for (int i = 0; i < rows * cols; i++) cc.others.push_back(random_partial());
  return cc;
}

static CollCase bcast_case(int rows, int row_bytes, bool root, int role0, int role1) {
  CollCase cc;
  cc.cs.opcode = coll_ref::kBroadcast;
  cc.cs.root = root;
  cc.cs.roles[0] = role0;
  cc.cs.roles[1] = role1;
  cc.cs.blocks[0] = role0 ? 1 : 0;
  cc.cs.blocks[1] = role1 ? 1 : 0;
  cc.cs.block.rows = rows;
  cc.cs.block.width = row_bytes;
  return cc;
}

static void add_coll_tests(std::vector<Test>& list) {
  using namespace coll_ref;
  struct Shape {
    const char* name;
    int rows, cols, role0, role1, dtype, ofmt;
    uint32_t stride;
  };
  static const Shape shapes[] = {
      {"reduce_loop_fp32", 4, 100, kLoop, kLoop, kInt8, kOutFp32, 0},
      {"reduce_root_bf16", 3, 200, kAddSink, kAddSink, kInt8, kOutBf16, 0},
      {"reduce_root_fp8_odd_stride", 5, 72, kAddSink, kAddSink, kFp8, kOutFp8, 768},
      {"reduce_root_int8_narrow", 6, 20, kAddSink, kAddSink, kInt8, kOutInt8, 256},
      {"reduce_root_int8_narrow_even", 3, 24, kAddSink, kIdle, kFp8, kOutInt8, 512},
      {"reduce_root_int64", 2, 130, kAddSink, kAddSink, kInt8, kOutInt64, 0},
      {"reduce_root_one_direction", 4, 32, kIdle, kAddSink, kInt8, kOutFp32, 512},
      {"reduce_member_add", 3, 90, kAdd, kSource, kInt8, kOutFp32, 0},
  };
  for (const Shape& shape : shapes) {
    list.push_back({shape.name, [shape](Harness& h) {
      Allocator alloc;
      bool ok = true;
      for (int pass = 0; pass < 2; pass++) {
        CollCase cc = reduce_case(shape.rows, shape.cols, shape.role0, shape.role1, shape.dtype, shape.ofmt);
        cc.cs.block.src_stride = shape.stride;
        cc.cmd_id = 1 + pass;
        if (shape.stride % 512 || shape.role0 == kIdle)
          cc.cs.block.src_addr = alloc.take(shape.stride * shape.rows, 512) + 256;
        ok = run_coll(h, std::string(shape.name) + (pass ? "/backpressure" : ""), cc, alloc, pass == 1) && ok;
      }
      return ok;
    }});
  }

  // ROOT's part of the reduce target's block (8 x 1024 partials, FP32 output), whose flits
  // arrive at one per cycle per direction
  list.push_back({"reduce_root_target_block", [](Harness& h) {
    Allocator alloc;
    CollCase cc = reduce_case(8, 1024, kAddSink, kAddSink, kInt8, kOutFp32);
    cc.cs.block.src_stride = 8192;
    return run_coll(h, "reduce_root_target_block", cc, alloc);
  }});

  // ROOT's part of the first REDUCE of the top-level short-row case. Every row is one chunk and
  // one piece, rows alternate between the ports, and Tr sets the bound. With COLS 8 the
  // pieces of neighbouring rows share no beat but extend one burst.
  list.push_back({"reduce_root_short_rows", [](Harness& h) {
    Allocator alloc;
    bool ok = true;
    for (int cols : {8, 16}) {
      CollCase cc = reduce_case(2048, cols, kAddSink, kAddSink, kInt8, kOutFp32);
      cc.cs.block.src_stride = 256;
      cc.cs.dst_stride = 64;
      cc.cmd_id = cols;
      ok = run_coll(h, "reduce_root_short_rows/" + std::to_string(cols), cc, alloc) && ok;
    }
    return ok;
  }});

  // ROOT 0 of a REDUCE over PUs 0 to 3 of the 4x4 mesh gets the downstream stream over 15 hops
  // and the upstream one over 3, so the upstream sums reach the converter lanes 48 cycles
  // ahead. ROOT 3 gets the reverse.
  list.push_back({"reduce_root_skewed_streams", [](Harness& h) {
    Allocator alloc;
    bool ok = true;
    for (int late = 0; late < 2; late++) {
      CollCase cc = reduce_case(8, 1024, kAddSink, kAddSink, kInt8, kOutFp32);
      cc.cs.block.src_stride = 8192;
      cc.source_delay[late] = 48;
      cc.cmd_id = 3 + late;
      ok = run_coll(h, "reduce_root_skewed_streams/" + std::to_string(late), cc, alloc) && ok;
    }
    return ok;
  }});

  // COLS above 8,191 make a source row of more than 65,535 bytes
  list.push_back({"reduce_wide_rows", [](Harness& h) {
    Allocator alloc;
    CollCase cc = reduce_case(2, 9000, kAddSink, kAddSink, kInt8, kOutBf16);
    return run_coll(h, "reduce_wide_rows", cc, alloc);
  }});

  list.push_back({"reduce_poisoned_partial", [](Harness& h) {
    Allocator alloc;
    CollCase cc = reduce_case(4, 64, kAddSink, kAddSink, kInt8, kOutFp32);
    cc.poison_flit = 3;
    cc.expect_error = 0x09;
    return run_coll(h, "reduce_poisoned_partial", cc, alloc);
  }});

  list.push_back({"reduce_write_error", [](Harness& h) {
    Allocator alloc;
    CollCase cc = reduce_case(8, 128, kAddSink, kAddSink, kInt8, kOutFp32);
    cc.error_write_piece = 2;
    cc.expect_error = 0x03;
    return run_coll(h, "reduce_write_error", cc, alloc);
  }});

  list.push_back({"reduce_cancel_running", [](Harness& h) {
    Allocator alloc;
    bool ok = true;
    const uint64_t offsets[] = {3, 60, 170, 200, 260};
    for (int i = 0; i < 5; i++) {
      CollCase cc = reduce_case(6, 160, i % 2 ? kAdd : kAddSink, kAddSink, kInt8, kOutBf16);
      cc.cmd_id = 4 + i;
      cc.cancel_after = offsets[i];
      cc.expect_cancelled = true;
      ok = run_coll(h, "reduce_cancel_running/" + std::to_string(offsets[i]), cc, alloc, i == 4) && ok;
    }
    return ok;
  }});

  list.push_back({"reduce_cancelled_in_queue", [](Harness& h) {
    Allocator alloc;
    CollCase cc = reduce_case(2, 40, kAddSink, kSource, kInt8, kOutFp32);
    cc.cancel_in_queue = true;
    cc.expect_cancelled = true;
    return run_coll(h, "reduce_cancelled_in_queue", cc, alloc);
  }});

  list.push_back({"forward_only", [](Harness& h) {
    Allocator alloc;
    bool ok = true;
    // the router ends this collective, then two later ones pass before the PU looks
    const int steps[] = {1, 3};
    for (int i = 0; i < 2; i++) {
      CollCase cc = reduce_case(2, 64, kForward, kForward, kInt8, kOutFp32);
      cc.cs.member = false;
      cc.cs.root = false;
      // the commit count includes this collective, which the router has not yet ended
      cc.cs.commit = (h.ended_count + 1) & 7;
      cc.cmd_id = 9 + i;
      cc.ended_after = 300;
      cc.ended_step = steps[i];
      ok = run_coll(h, "forward_only/" + std::to_string(steps[i]), cc, alloc) && ok;
    }
    return ok;
  }});

  list.push_back({"bcast_src_pu", [](Harness& h) {
    Allocator alloc;
    bool ok = true;
    for (int pass = 0; pass < 2; pass++) {
      CollCase cc = bcast_case(5, 200, true, kSource, kSource);
      cc.cmd_id = 1 + pass;
      ok = run_coll(h, pass ? "bcast_src_pu/backpressure" : "bcast_src_pu", cc, alloc, pass == 1) && ok;
    }
    CollCase same = bcast_case(3, 72, true, kIdle, kSource);
    same.cs.block.src_stride = 128;
    same.cs.block.src_addr = alloc.take(128 * 3, 64);
    same.cs.dst_addr = same.cs.block.src_addr;
    same.cs.dst_stride = 128;
    ok = run_coll(h, "bcast_src_pu/in_place", same, alloc) && ok;
    CollCase alone = bcast_case(2, 64, true, kIdle, kIdle);
    ok = run_coll(h, "bcast_src_pu/one_member", alone, alloc) && ok;
    CollCase idle = bcast_case(2, 64, true, kIdle, kIdle);
    idle.cs.block.src_stride = 64;
    idle.cs.block.src_addr = alloc.take(128, 64);
    idle.cs.dst_addr = idle.cs.block.src_addr;
    idle.cs.dst_stride = 64;
    ok = run_coll(h, "bcast_src_pu/one_member_in_place", idle, alloc) && ok;
    if (h.coll_reads) {
      std::printf("  [bcast_src_pu/one_member_in_place] read a block that goes nowhere\n");
      ok = false;
    }
    return ok;
  }});

  list.push_back({"bcast_copy_member", [](Harness& h) {
    Allocator alloc;
    bool ok = true;
    CollCase copy = bcast_case(4, 136, false, kCopy, kIdle);
    ok = run_coll(h, "bcast_copy_member", copy, alloc) && ok;
    CollCase sink = bcast_case(3, 64, false, kIdle, kSink);
    ok = run_coll(h, "bcast_copy_member/sink_backpressure", sink, alloc, true) && ok;
    CollCase poisoned = bcast_case(4, 136, false, kSink, kIdle);
    poisoned.poison_flit = 5;
    poisoned.expect_error = 0x09;
    ok = run_coll(h, "bcast_copy_member/poisoned", poisoned, alloc) && ok;
    return ok;
  }});

  list.push_back({"bcast_src_write_error", [](Harness& h) {
    Allocator alloc;
    CollCase cc = bcast_case(6, 256, true, kSource, kIdle);
    cc.error_write_piece = 3;
    cc.expect_error = 0x03;
    return run_coll(h, "bcast_src_write_error", cc, alloc);
  }});

  // The stand-in router delivers the predecessor's blocks on its own schedule, so the SHIFT
  // cycle counts depend on it and are not checked against the bound.
  struct ShiftShape {
    const char* name;
    int rows, row_bytes, steps, poison_flit;
    uint64_t cancel_after;
    bool backpressure;
  };
  static const ShiftShape shift_shapes[] = {
      {"shift_member", 2, 96, 3, -1, 0, false},
      {"shift_member_long", 5, 200, 4, -1, 0, true},
      {"shift_member_one_step", 3, 64, 1, -1, 0, false},
      {"shift_poisoned_block", 4, 136, 3, 5, 0, false},
      {"shift_cancel_running", 6, 256, 5, -1, 200, false},
  };
  for (const ShiftShape& shape : shift_shapes) {
    list.push_back({shape.name, [shape](Harness& h) {
      Allocator alloc;
      CollCase cc;
      cc.cs.opcode = coll_ref::kShift;
      cc.cs.roles[0] = kSource;
      cc.cs.roles[1] = kSink;
      cc.cs.blocks[0] = shape.steps;
      cc.cs.blocks[1] = shape.steps;
      cc.cs.steps = shape.steps;
      cc.cs.block.rows = shape.rows;
      cc.cs.block.width = shape.row_bytes;
      cc.check_bound = false;
      cc.poison_flit = shape.poison_flit;
      cc.cancel_after = shape.cancel_after;
      if (shape.poison_flit >= 0) cc.expect_error = 0x09;
      if (shape.cancel_after) cc.expect_cancelled = true;
      return run_coll(h, shape.name, cc, alloc, shape.backpressure);
    }});
  }

  // Critical flag of a member (interface specification, section 14.4). A member fails with
  // code 0x08 and poisons the rest of its streams. The flag never fails a cancelled item, a
  // forward-only item or an item whose flits and pieces have all been handed on.
  list.push_back({"coll_critical_member", [](Harness& h) {
    Allocator alloc;
    bool ok = true;
    CollCase add = reduce_case(8, 256, kAdd, kSource, kInt8, kOutFp32);
    add.cmd_id = 1;
    add.critical_after = 200;
    add.critical_for = 100;
    add.expect_error = 0x08;
    ok = run_coll(h, "coll_critical_member/add_source", add, alloc) && ok;

    CollCase root = reduce_case(8, 256, kAddSink, kAddSink, kInt8, kOutBf16);
    root.cmd_id = 2;
    root.critical_after = 230;
    root.expect_error = 0x08;
    ok = run_coll(h, "coll_critical_member/root", root, alloc) && ok;

    CollCase cast = bcast_case(8, 512, true, kSource, kSource);
    cast.cmd_id = 3;
    cast.critical_after = 190;
    cast.critical_for = 40;
    cast.expect_error = 0x08;
    ok = run_coll(h, "coll_critical_member/bcast_src_pu", cast, alloc) && ok;

    CollCase shift;
    shift.cs.opcode = coll_ref::kShift;
    shift.cs.roles[0] = kSource;
    shift.cs.roles[1] = kSink;
    shift.cs.blocks[0] = 4;
    shift.cs.blocks[1] = 4;
    shift.cs.steps = 4;
    shift.cs.block.rows = 6;
    shift.cs.block.width = 256;
    shift.check_bound = false;
    shift.cmd_id = 4;
    shift.critical_after = 210;
    shift.critical_for = 20;
    shift.expect_error = 0x08;
    ok = run_coll(h, "coll_critical_member/shift", shift, alloc) && ok;

    CollCase clean = reduce_case(8, 256, kAddSink, kAddSink, kInt8, kOutFp32);
    clean.cmd_id = 5;
    ok = run_coll(h, "coll_critical_member/after_release", clean, alloc) && ok;
    return ok;
  }});

  // a member item that leaves the queue under the flag fails at once and reads nothing
  list.push_back({"coll_critical_in_queue", [](Harness& h) {
    Allocator alloc;
    bool ok = true;
    for (int lead : {1, 0}) {
      CollCase root = reduce_case(4, 64, kAddSink, kSource, kInt8, kOutFp32);
      root.cmd_id = 6 + lead;
      root.critical_lead = lead;
      root.expect_error = 0x08;
      root.expect_no_traffic = true;
      ok = run_coll(h, "coll_critical_in_queue/reduce_lead" + std::to_string(lead), root, alloc) && ok;
    }
    CollCase pulse = reduce_case(4, 64, kAdd, kAddSink, kInt8, kOutFp32);
    pulse.cmd_id = 9;
    // The flag is in effect only in the cycle after the PU's queue takes the item, in which the
    // collective unit takes it from the queue.
    pulse.critical_lead = 0;
    pulse.critical_for = 1;
    pulse.expect_error = 0x08;
    pulse.expect_no_traffic = true;
    ok = run_coll(h, "coll_critical_in_queue/take_cycle_only", pulse, alloc) && ok;

    CollCase cast = bcast_case(3, 200, true, kSource, kIdle);
    cast.cmd_id = 8;
    cast.critical_lead = 3;
    cast.expect_error = 0x08;
    cast.expect_no_traffic = true;
    ok = run_coll(h, "coll_critical_in_queue/bcast_src_pu", cast, alloc) && ok;
    return ok;
  }});

  list.push_back({"coll_critical_exempt", [](Harness& h) {
    Allocator alloc;
    bool ok = true;
    // the cancel and the flag in the same cycle
    CollCase both = reduce_case(8, 256, kAddSink, kAdd, kInt8, kOutFp32);
    both.cmd_id = 9;
    both.cancel_after = 200;
    both.critical_after = 199;
    both.expect_cancelled = true;
    ok = run_coll(h, "coll_critical_exempt/same_cycle_cancel", both, alloc) && ok;

    // a cancel before the flag still wins
    CollCase cancelled = reduce_case(8, 256, kAdd, kSource, kInt8, kOutFp32);
    cancelled.cmd_id = 10;
    cancelled.cancel_after = 180;
    cancelled.critical_after = 185;
    cancelled.expect_cancelled = true;
    ok = run_coll(h, "coll_critical_exempt/cancel_first", cancelled, alloc) && ok;

    // forward-only item under the flag
    CollCase forward = reduce_case(2, 64, kForward, kForward, kInt8, kOutFp32);
    forward.cs.member = false;
    forward.cs.root = false;
    forward.cs.commit = (h.ended_count + 1) & 7;
    forward.cmd_id = 11;
    forward.ended_after = 120;
    forward.critical_lead = 1;
    ok = run_coll(h, "coll_critical_exempt/forward_only", forward, alloc) && ok;

    // the flag after the member's last flit has left
    CollCase sent = reduce_case(8, 256, kAdd, kSource, kInt8, kOutFp32);
    sent.cmd_id = 12;
    sent.critical_after_sources = true;
    ok = run_coll(h, "coll_critical_exempt/after_last_flit", sent, alloc) && ok;

    // the flag after ROOT's last result byte is in memory, with only B responses left
    CollCase written = reduce_case(4, 100, kAddSink, kAddSink, kInt8, kOutFp32);
    written.cmd_id = 13;
    written.critical_after_writes = true;
    ok = run_coll(h, "coll_critical_exempt/after_last_write", written, alloc) && ok;
    return ok;
  }});

  list.push_back({"collective_reset_mid_item", [](Harness& h) {
    Allocator alloc;
    bool ok = true;
    const uint64_t points[] = {2, 120, 230};
    for (int i = 0; i < 3; i++) {
      CollCase cut = reduce_case(8, 128, kAddSink, kAddSink, kInt8, kOutFp32);
      cut.cmd_id = 1 + i;
      cut.reset_after = points[i];
      ok = run_coll(h, "collective_reset_mid_item/reduce" + std::to_string(points[i]), cut, alloc, i == 2) && ok;
      CollCase after = reduce_case(3, 100, kAddSink, kAddSink, kInt8, kOutBf16);
      after.cmd_id = 4 + i;
      ok = run_coll(h, "collective_reset_mid_item/after" + std::to_string(points[i]), after, alloc) && ok;
    }
    CollCase shift;
    shift.cs.opcode = coll_ref::kShift;
    shift.cs.roles[0] = kSource;
    shift.cs.roles[1] = kSink;
    shift.cs.blocks[0] = 3;
    shift.cs.blocks[1] = 3;
    shift.cs.steps = 3;
    shift.cs.block.rows = 4;
    shift.cs.block.width = 192;
    shift.reset_after = 190;
    ok = run_coll(h, "collective_reset_mid_item/shift", shift, alloc) && ok;
    CollCase after = bcast_case(3, 128, true, kSource, kSource);
    after.cmd_id = 9;
    ok = run_coll(h, "collective_reset_mid_item/after_shift", after, alloc) && ok;
    return ok;
  }});

  // three SHIFT items pass more words through the slots than the buffer holds, so the slot
  // counters must start again with every item
  list.push_back({"shift_slots_refilled", [](Harness& h) {
    Allocator alloc;
    bool ok = true;
    for (int i = 0; i < 3; i++) {
      CollCase cc;
      cc.cs.opcode = coll_ref::kShift;
      cc.cs.roles[0] = kSource;
      cc.cs.roles[1] = kSink;
      cc.cs.blocks[0] = 5;
      cc.cs.blocks[1] = 5;
      cc.cs.steps = 5;
      cc.cs.block.rows = 48;
      cc.cs.block.width = 256;
      cc.check_bound = false;
      cc.cmd_id = 1 + i;
      ok = run_coll(h, "shift_slots_refilled/" + std::to_string(i), cc, alloc) && ok;
    }
    return ok;
  }});

  // items of one PU follow each other, so every counter of the unit starts again per item
  list.push_back({"collectives_back_to_back", [](Harness& h) {
    Allocator alloc;
    bool ok = true;
    const int shapes[3][3] = {{3, 200, 3}, {2, 72, 2}, {4, 128, 4}};
    for (int i = 0; i < 3; i++) {
      CollCase cc;
      cc.cs.opcode = coll_ref::kShift;
      cc.cs.roles[0] = kSource;
      cc.cs.roles[1] = kSink;
      cc.cs.blocks[0] = shapes[i][2];
      cc.cs.blocks[1] = shapes[i][2];
      cc.cs.steps = shapes[i][2];
      cc.cs.block.rows = shapes[i][0];
      cc.cs.block.width = shapes[i][1];
      cc.check_bound = false;
      cc.cmd_id = 1 + i;
      ok = run_coll(h, "collectives_back_to_back/shift" + std::to_string(i), cc, alloc) && ok;
      CollCase reduce = reduce_case(2 + i, 40 + 30 * i, kAddSink, kAddSink, kInt8, i);
      reduce.cmd_id = 5 + i;
      ok = run_coll(h, "collectives_back_to_back/reduce" + std::to_string(i), reduce, alloc) && ok;
    }
    return ok;
  }});

  // A member with no sink leaves both write walks unused. The narrow REDUCE
  // after it must find them idle, not at column 32 of the wide one.
  list.push_back({"reduce_narrow_after_member", [](Harness& h) {
    Allocator alloc;
    CollCase member = reduce_case(3, 90, kAdd, kSource, kInt8, kOutFp32);
    member.cmd_id = 1;
    bool ok = run_coll(h, "reduce_narrow_after_member/member", member, alloc);
    CollCase narrow = reduce_case(1, 20, kAddSink, kIdle, kInt8, kOutFp32);
    narrow.cmd_id = 2;
    ok = run_coll(h, "reduce_narrow_after_member/narrow", narrow, alloc) && ok;
    return ok;
  }});

  list.push_back({"gemm_reduce_gemm_order", [](Harness& h) {
    Allocator alloc;
    Checker c{"gemm_reduce_gemm_order"};
    std::vector<Item> gemms{make_item(place(alloc, h.hbm, 4, 64, 64, kInt8, kOutFp32, false, false, 1), 1),
                            make_item(place(alloc, h.hbm, 4, 64, 64, kInt8, kOutBf16, false, false, 1), 3)};
    for (Item& it : gemms) {
      it.expected = gemm_ref::compute(it.g, h.hbm.mem, false, kDim);
      allow_y(h.hbm, it.g);
    }
    h.to_send.push_back(gemms[0]);
    CollCase cc = reduce_case(2, 48, kLoop, kLoop, kInt8, kOutFp32);
    cc.cmd_id = 2;
    cc.check_bound = false;
    cc.ahead = 1;
    h.events.clear();
    h.accepted.clear();
    // the REDUCE waits behind the first GEMM in the queue, and the second GEMM behind it
    bool ok = run_coll(h, "gemm_reduce_gemm_order/reduce", cc, alloc);
    for (const Item& it : gemms) allow_y(h.hbm, it.g);
    check_item_data(c, h, gemms[0]);
    h.events.clear();
    h.to_send.push_back(gemms[1]);
    if (!run_until_events(h, 1, kWatchdog)) c.fail("watchdog on the last GEMM");
    for (int i = 0; i < 100; i++) h.tick();
    check_item_data(c, h, gemms[1]);
    std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
    return ok && c.failures == 0;
  }});
}

// random items for a small array, most with whole weight bursts per panel
static std::vector<Item> random_batch(Harness& h, Allocator& alloc, int count, int first_id) {
  std::vector<Item> items;
  for (int i = 0; i < count; i++) {
    const int c_max = kDim * kDim / (kDim / 4);
    int m = 1 + (int)(g_rng() % kDim);
    int dataflow = (int)(g_rng() % 3);
    int whole = (int)(g_rng() % 4) != 0;
    int k = whole ? kBlockSteps * (1 + (int)(g_rng() % 12)) - (int)(g_rng() % 8)
                  : 1 + (int)(g_rng() % 300);
    int n = whole ? kBlockSteps * (1 + (int)(g_rng() % 8)) - (int)(g_rng() % 8)
                  : 1 + (int)(g_rng() % 200);
    if (dataflow == 2 && whole) k = 1 + (int)(g_rng() % c_max);
    Gemm g = place(alloc, h.hbm, m, k, n, (int)(g_rng() % 2), (int)(g_rng() % 4), g_rng() % 2,
                   g_rng() % 2, dataflow);
    Item it = make_item(g, first_id + i);
    if (!supported(g)) {
      it.expect_done = false;
      it.expect_unsupported = true;
    }
    items.push_back(it);
  }
  return items;
}

static std::vector<Test> layout_tests() {
  std::vector<Test> list;
  list.push_back({"os_m1_gemv", [](Harness& h) { return single(h, "os_m1_gemv", 1, 64, 96, kInt8, kOutFp32, false, false, 1); }});
  list.push_back({"os_m8_stream_x", [](Harness& h) { return single(h, "os_m8_stream_x", 8, 256, 40, kFp8, kOutBf16, true, false, 1); }});
  list.push_back({"os_m2_many_tiles", [](Harness& h) { return single(h, "os_m2_many_tiles", 2, 32, 200, kInt8, kOutInt8, false, false, 1); }});
  list.push_back({"os_m4_fp8_out", [](Harness& h) { return single(h, "os_m4_fp8_out", 4, 96, 70, kFp8, kOutFp8, true, true, 1); }});
  list.push_back({"is_m8_k8", [](Harness& h) { return single(h, "is_m8_k8", 8, 8, 96, kInt8, kOutFp32, false, false, 2); }});
  list.push_back({"is_m2_k30_resid", [](Harness& h) { return single(h, "is_m2_k30_resid", 2, 30, 250, kFp8, kOutBf16, true, true, 2); }});
  list.push_back({"is_m3_k16", [](Harness& h) { return single(h, "is_m3_k16", 3, 16, 64, kInt8, kOutInt8); }});
  list.push_back({"burst_partial_unsupported", [](Harness& h) {
    Allocator alloc;
    Item it = make_item(place(alloc, h.hbm, 4, 40, 64, kInt8, kOutFp32, false, false, 1), 3);
    it.expect_done = false;
    it.expect_unsupported = true;
    std::vector<Item> items{it};
    return run_items(h, "burst_partial_unsupported", items);
  }});
  for (int batch = 0; batch < 3; batch++) {
    std::string name = "random_items_" + std::to_string(batch);
    list.push_back({name, [name, batch](Harness& h) {
      Allocator alloc;
      std::vector<Item> items = random_batch(h, alloc, 12, 16 * batch);
      int runs = 0;
      for (const Item& it : items) runs += it.expect_done;
      std::printf("  [%s] %d of %zu items run, the others are unsupported\n", name.c_str(), runs,
                  items.size());
      h.backpressure = batch == 2;
      bool ok = run_items(h, name, items, batch != 2);
      h.backpressure = false;
      return ok;
    }});
  }
  list.push_back({"cancel_mid_operator", [](Harness& h) {
    Allocator alloc;
    Gemm big = place(alloc, h.hbm, 8, 1024, 256, kInt8, kOutFp32, false, false, 1);
    Gemm after = place(alloc, h.hbm, 4, 128, 96, kInt8, kOutBf16, false, false, 1);
    Checker c{"cancel_mid_operator"};
    allow_y(h.hbm, big);
    h.events.clear();
    h.hbm.violations.clear();
    h.backpressure = true;
    h.to_send.push_back(make_item(big, 20));
    for (int i = 0; i < 3000; i++) h.tick();
    if (!h.events.empty()) c.fail("event before the cancel");
    h.top->cancel_i = 1;
    h.top->cancel_seq_i = 20;
    h.tick();
    if (!run_until_events(h, 1, kWatchdog)) c.fail("watchdog waiting for the cancelled event");
    for (const Event& e : h.events)
      if (!e.cancelled || e.error || e.unsupported) c.fail("item %d not reported cancelled", e.cmd_id);
    check_violations(c, h);
    h.backpressure = false;
    std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
    std::vector<Item> items{make_item(after, 22)};
    return run_items(h, "cancel_mid_operator/after", items) && c.failures == 0;
  }});
  return list;
}

// ============================================================================
// VECTOR items
// ============================================================================

// element values: mostly moderate numbers, some special values and some random codes
static uint32_t vector_fp32_value() {
  static const uint32_t specials[] = {0x00000000u, 0x80000000u, 0x7F800000u, 0xFF800000u,
                                      0x7FC00000u, 0xFFA00001u, 0x00000001u, 0x807FFFFFu,
                                      0x7F7FFFFFu, 0xFF7FFFFFu, 0x3F800000u, 0x00800000u};
  uint32_t pick = g_rng() % 100;
  if (pick < 10) return specials[g_rng() % 12];
  if (pick < 20) return g_rng();
  uint32_t exponent = 110 + g_rng() % 36;
  return (g_rng() & 0x807FFFFFu) | (exponent << 23);
}

static void fill_vector_row(Hbm& hbm, uint64_t addr, uint32_t cols, gn::VecFmt fmt) {
  for (uint32_t i = 0; i < cols; i++) {
    uint32_t value = vector_fp32_value();
    switch (fmt) {
      case gn::VecFmt::kFp32: std::memcpy(&hbm.mem[addr + 4 * i], &value, 4); break;
      case gn::VecFmt::kBf16: {
        uint16_t half = (uint16_t)(value >> 16);
        std::memcpy(&hbm.mem[addr + 2 * i], &half, 2);
        break;
      }
      default: hbm.mem[addr + i] = (uint8_t)g_rng(); break;
    }
  }
}

// Positions below max_positions and their table rows, mostly moderate values with some
// special ones
static void fill_rotary(Allocator& alloc, Hbm& hbm, gn::VectorBody& b, uint32_t max_positions) {
  b.p_addr = alloc.take(4 * b.head_dim * max_positions, 64);
  for (uint32_t i = 0; i < b.head_dim * max_positions; i++) {
    uint32_t bits = g_rng() % 16 == 0 ? vector_fp32_value()
                                      : gemm_ref::float_bits(random_scale(0.0f, 1.0f) * (g_rng() % 2 ? 1 : -1));
    std::memcpy(&hbm.mem[b.p_addr + 4ull * i], &bits, 4);
  }
  b.aux_addr = alloc.take(4 * b.rows, 64);
  for (uint32_t r = 0; r < b.rows; r++) {
    uint32_t position = g_rng() % max_positions;
    std::memcpy(&hbm.mem[b.aux_addr + 4ull * r], &position, 4);
  }
}

// Shape of a VECTOR item, -1 for a random choice
struct VecShape {
  int rows = -1;
  int cols = -1;
  int in_fmt = -1;
  int in2_fmt = -1;
  int out_fmt = -1;
  int len_en = -1;
  int chan_en = -1;
  int act = -1;
};

// A legal VECTOR body with operands placed and filled. Its GEMM fields describe a runnable
// GEMM whose Y is not writable, so an item taken as a GEMM shows up as traffic and violations.
static Item vector_item(Allocator& alloc, Hbm& hbm, gn::VecOp op, int cmd_id, VecShape shape = {}) {
  auto choose = [](int given, uint32_t range) { return given >= 0 ? (uint32_t)given : g_rng() % range; };
  Item it;
  it.vec = true;
  it.opcode = 3;
  it.cmd_id = cmd_id & 15;
  it.seq = (uint32_t)cmd_id;
  it.g = place(alloc, hbm, 4, 64, 64, kInt8, kOutFp32, false, false, 1);
  gn::VectorBody& b = it.vb;
  const bool x2 = op == gn::VecOp::kAdd || op == gn::VecOp::kMul;
  const bool chan_op = op == gn::VecOp::kDequant || op == gn::VecOp::kRequant;
  b.op = op;
  b.in_fmt = (gn::VecFmt)choose(shape.in_fmt, 4);
  b.in2_fmt = x2 ? (gn::VecFmt)choose(shape.in2_fmt, 4) : gn::VecFmt::kFp32;
  b.out_fmt = (gn::VecFmt)choose(shape.out_fmt, 4);
  if (op == gn::VecOp::kRequant && b.out_fmt < gn::VecFmt::kFp8)
    b.out_fmt = (gn::VecFmt)(2 + (int)b.out_fmt);
  if (op == gn::VecOp::kTopk) b.out_fmt = gn::VecFmt::kFp32;
  b.rows = shape.rows >= 0 ? (uint32_t)shape.rows : 1 + g_rng() % 4;
  b.cols = shape.cols >= 0 ? (uint32_t)shape.cols : 1 + g_rng() % 300;
  if (op == gn::VecOp::kTopk) b.cols = std::min<uint32_t>(b.cols, 64);
  b.len_en = op != gn::VecOp::kRotary && choose(shape.len_en, 2);
  b.chan_en = chan_op && choose(shape.chan_en, 2);
  b.act = op == gn::VecOp::kMul ? (gn::VecAct)choose(shape.act, 3) : gn::VecAct::kNone;
  b.topk_k = op == gn::VecOp::kTopk ? 1 + g_rng() % std::min<uint32_t>(8, b.cols) : 0;
  b.head_dim = 0;
  if (op == gn::VecOp::kRotary) {
    static const uint32_t dims[] = {2, 6, 16, 24, 48, 64, 96, 128};
    b.head_dim = dims[g_rng() % 8];
    b.cols = b.head_dim * (1 + (b.cols - 1) / b.head_dim);
  }
  const bool uses_scale = op == gn::VecOp::kSoftmax || op == gn::VecOp::kSoftmaxBlock ||
                          op == gn::VecOp::kTopk || (chan_op && !b.chan_en);
  b.scale = uses_scale ? random_scale(0.25f, 4.0f) : 0.0f;
  b.eps = (op == gn::VecOp::kRmsNorm || op == gn::VecOp::kLayerNorm) ? 1e-5f : 0.0f;
  const bool narrow = b.out_fmt == gn::VecFmt::kFp8 || b.out_fmt == gn::VecFmt::kInt8;
  b.out_scale = narrow && op != gn::VecOp::kRequant && op != gn::VecOp::kTopk ? random_scale(1.0f / 64, 64.0f) : 0.0f;
  const uint32_t x_row = b.cols * gn::vec_in_size(b.in_fmt);
  const uint32_t x2_row = b.cols * gn::vec_in_size(b.in2_fmt);
  const uint32_t y_row = op == gn::VecOp::kTopk ? 8 * b.topk_k : b.cols * gn::vec_out_size(b.out_fmt);
  b.x_stride = round_up(x_row, 64) + 64 * (g_rng() % 2);
  b.y_stride = round_up(y_row, 64) + 64 * (g_rng() % 2);
  b.x_addr = alloc.take(b.x_stride * b.rows, 64);
  b.y_addr = alloc.take(b.y_stride * b.rows, 64);
  for (uint32_t r = 0; r < b.rows; r++) fill_vector_row(hbm, b.x_addr + (uint64_t)r * b.x_stride, b.cols, b.in_fmt);
  if (x2) {
    b.x2_stride = round_up(x2_row, 64) + 64 * (g_rng() % 2);
    b.x2_addr = alloc.take(b.x2_stride * b.rows, 64);
    for (uint32_t r = 0; r < b.rows; r++)
      fill_vector_row(hbm, b.x2_addr + (uint64_t)r * b.x2_stride, b.cols, b.in2_fmt);
  }
  if (b.chan_en || b.eps != 0.0f) {
    b.p_addr = alloc.take(4 * b.cols, 64);
    for (uint32_t i = 0; i < b.cols; i++) {
      uint32_t bits = g_rng() % 16 == 0 ? vector_fp32_value() : gemm_ref::float_bits(random_scale(0.25f, 4.0f));
      std::memcpy(&hbm.mem[b.p_addr + 4 * i], &bits, 4);
    }
  }
  if (op == gn::VecOp::kLayerNorm) b.b_addr = alloc.take(4 * b.cols, 64);
  if (b.len_en) {
    b.len_addr = alloc.take(4 * b.rows, 64);
    for (uint32_t r = 0; r < b.rows; r++) {
      uint32_t pick = g_rng() % 10;
      uint32_t length = pick == 0 ? 0 : (pick == 1 ? 0xFFFFFFFFu : g_rng() % (b.cols + 3));
      std::memcpy(&hbm.mem[b.len_addr + 4 * r], &length, 4);
    }
  }
  if (op == gn::VecOp::kSoftmaxBlock) b.aux_addr = alloc.take(16 * b.rows, 64);
  if (op == gn::VecOp::kRotary) fill_rotary(alloc, hbm, b, 8);
  it.expect_done = vector_runnable(b);
  it.expect_unsupported = !it.expect_done;
  return it;
}

static const gn::VecOp kVectorOps[] = {
    gn::VecOp::kSoftmax, gn::VecOp::kSoftmaxBlock, gn::VecOp::kRmsNorm, gn::VecOp::kLayerNorm,
    gn::VecOp::kSilu,    gn::VecOp::kGelu,         gn::VecOp::kRotary,  gn::VecOp::kDequant,
    gn::VecOp::kRequant, gn::VecOp::kAdd,          gn::VecOp::kMul,     gn::VecOp::kTopk};

static const std::pair<gn::VecOp, const char*> kElementwise[] = {{gn::VecOp::kAdd, "add"},
                                                                 {gn::VecOp::kMul, "mul"},
                                                                 {gn::VecOp::kDequant, "dequant"},
                                                                 {gn::VecOp::kRequant, "requant"}};

// Cancels a running VECTOR item, or resets the block under it, after the given
// cycles and checks the outcome and the traffic. Backpressure ends with it.
static void cut_vector_item(Harness& h, Checker& c, Item& big, int cycles, bool cancel) {
  for (int i = 0; i < cycles; i++) h.tick();
  if (!h.events.empty()) c.fail("event before the cancel or reset");
  if (cancel) {
    h.top->cancel_i = 1;
    h.top->cancel_seq_i = big.seq;
    h.tick();
    if (!run_until_events(h, 1, kWatchdog)) c.fail("watchdog waiting for the cancelled event");
    big.expect_done = false;
    big.expect_unsupported = false;
    big.expect_cancelled = true;
    std::vector<Item> items{big};
    check_events(c, h, items);
  } else {
    h.to_send.clear();
    h.reset(3);
  }
  for (int i = 0; i < 100; i++) h.tick();
  check_violations(c, h);
  h.backpressure = false;
}

static void add_vector_tests(std::vector<Test>& list) {
  // every operator between GEMM items, at full rate and under backpressure
  for (int variant = 0; variant < 2; variant++) {
    std::string name = variant == 0 ? "vector_between_gemms" : "vector_between_gemms/backpressure";
    list.push_back({name, [name, variant](Harness& h) {
      Allocator alloc;
      std::vector<Item> items;
      int id = 200;
      for (gn::VecOp op : kVectorOps) {
        if (items.size() % 3 == 0)
          items.push_back(make_item(place(alloc, h.hbm, 1 + g_rng() % kDim, 64, 40, kInt8,
                                          (int)(g_rng() % 4), false, false, 1), id++));
        items.push_back(vector_item(alloc, h.hbm, op, id++));
      }
      h.backpressure = variant == 1;
      bool ok = run_items(h, name, items, variant == 0);
      h.backpressure = false;
      return ok;
    }});
  }

  // VECTOR items only, back to back, with MUL under each activation. An unsupported item
  // counts 200 cycles in the bound, those of the specification for an UNSUPPORTED command.
  list.push_back({"vector_back_to_back", [](Harness& h) {
    Allocator alloc;
    std::vector<Item> items;
    for (int i = 0; i < 36; i++) {
      VecShape shape;
      shape.act = i / 12;
      items.push_back(vector_item(alloc, h.hbm, kVectorOps[i % 12], 300 + i, shape));
    }
    return run_items(h, "vector_back_to_back", items);
  }});

  // queued VECTOR items behind a running GEMM, cancelled from the first of them
  list.push_back({"vector_cancel_queued", [](Harness& h) {
    Allocator alloc;
    Checker c{"vector_cancel_queued"};
    Item running = make_item(place(alloc, h.hbm, 8, 512, 128, kInt8, kOutFp32, false, false, 1), 80);
    Item first = vector_item(alloc, h.hbm, gn::VecOp::kAdd, 81);
    Item gemm = make_item(place(alloc, h.hbm, 4, 64, 64, kInt8, kOutFp32, false, false, 1), 82);
    Item second = vector_item(alloc, h.hbm, gn::VecOp::kSoftmax, 83);
    for (Item* it : {&first, &gemm, &second}) {
      it->expect_done = false;
      it->expect_unsupported = false;
      it->expect_cancelled = true;
    }
    std::vector<Item> items{running, first, gemm, second};
    allow_y(h.hbm, running.g);
    items[0].expected = gemm_ref::compute(running.g, h.hbm.mem, rule_input_stationary(running.g), kDim);
    for (const Item& it : items) h.to_send.push_back(it);
    h.events.clear();
    h.hbm.violations.clear();
    for (int i = 0; i < 600; i++) h.tick();
    if (!h.events.empty()) c.fail("event before the cancel");
    h.top->cancel_i = 1;
    h.top->cancel_seq_i = 81;
    h.tick();
    if (!run_until_events(h, 4, kWatchdog)) c.fail("watchdog waiting for events");
    check_events(c, h, items);
    check_violations(c, h);
    check_item_data(c, h, items[0]);
    std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
    return c.failures == 0;
  }});

  // A cancel at every cycle around a VECTOR item's short life. Taken after the cancel, the
  // item is cancelled; taken before, it may end either way, but with one event.
  list.push_back({"vector_cancel_sweep", [](Harness& h) {
    Checker c{"vector_cancel_sweep"};
    for (int offset = 0; offset < 8; offset++) {
      Allocator alloc;
      Item v = vector_item(alloc, h.hbm, kVectorOps[offset % 7], 400 + 2 * offset);
      Item g = make_item(place(alloc, h.hbm, 4, 64, 36, kFp8, kOutBf16, true, false, 1), 401 + 2 * offset);
      g.expected = gemm_ref::compute(g.g, h.hbm.mem, rule_input_stationary(g.g), kDim);
      allow_y(h.hbm, g.g);
      h.events.clear();
      h.accepted.clear();
      h.hbm.violations.clear();
      h.hbm.beat_reads.clear();
      h.to_send.push_back(v);
      for (int i = 0; i < offset; i++) h.tick();
      const size_t taken_before = h.accepted.size();
      h.top->cancel_i = 1;
      h.top->cancel_seq_i = v.seq;
      h.tick();
      h.to_send.push_back(g);
      if (!run_until_events(h, 2, kWatchdog)) c.fail("offset %d: watchdog", offset);
      if (h.events.size() != 2) continue;
      const Event& ev = h.events[0];
      const Event& eg = h.events[1];
      if (ev.cmd_id != v.cmd_id || ev.error || ev.unsupported == ev.cancelled)
        c.fail("offset %d: VECTOR event id %d error %d unsupported %d cancelled %d", offset, ev.cmd_id,
               ev.error, ev.unsupported, ev.cancelled);
      if (taken_before == 0 && !ev.cancelled) c.fail("offset %d: item taken after the cancel ran", offset);
      if (eg.cmd_id != g.cmd_id || eg.error || eg.unsupported || eg.cancelled)
        c.fail("offset %d: GEMM after the VECTOR item not done", offset);
      for (int i = 0; i < 50; i++) h.tick();
      check_violations(c, h);
      check_item_data(c, h, g);
      std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
    }
    return c.failures == 0;
  }});

  // a failing GEMM, then a VECTOR item and a clean GEMM
  list.push_back({"vector_after_error", [](Harness& h) {
    Allocator alloc;
    Gemm bad = place(alloc, h.hbm, 8, 512, 256, kInt8, kOutFp32, false, false, 1);
    uint64_t burst = bad.w_addr + 128 * 256;
    h.hbm.error_bursts = {burst};
    Item failing = make_item(bad, 11);
    failing.expect_done = false;
    failing.expect_error = 0x01;
    failing.expect_err_addr = burst;
    std::vector<Item> items{failing, vector_item(alloc, h.hbm, gn::VecOp::kRmsNorm, 12),
                            make_item(place(alloc, h.hbm, 8, 64, 64, kInt8, kOutFp32, false, false, 1), 13)};
    h.backpressure = true;
    bool ok = run_items(h, "vector_after_error", items, false, false);
    h.backpressure = false;
    h.hbm.error_bursts.clear();
    return ok;
  }});

  // every input and output format of each element-wise operator, with rows that end inside a
  // group, at a group, at a unit and past it
  for (const auto& [op, label] : kElementwise) {
    std::string name = std::string("vector_") + label + "_formats";
    gn::VecOp chosen = op;
    list.push_back({name, [name, chosen](Harness& h) {
      static const int widths[] = {1, 15, 16, 17, 33, 100, 255, 2047, 2048, 2049, 4100, 300};
      Allocator alloc;
      std::vector<Item> items;
      int id = 600;
      for (int in = 0; in < 4; in++) {
        for (int out = 0; out < 4; out++) {
          if (chosen == gn::VecOp::kRequant && out < 2) continue;
          VecShape shape;
          shape.in_fmt = in;
          shape.out_fmt = out;
          shape.cols = widths[(4 * in + out) % 12];
          shape.rows = 1 + (int)(g_rng() % 3);
          shape.act = 0;
          items.push_back(vector_item(alloc, h.hbm, chosen, id++, shape));
        }
      }
      return run_items(h, name, items);
    }});
  }

  // ADD of 8 rows of 4,096 FP32 values, 16 units of 16 KB
  list.push_back({"vector_add_8x4096_fp32", [](Harness& h) {
    Allocator alloc;
    VecShape shape;
    shape.rows = 8;
    shape.cols = 4096;
    shape.in_fmt = shape.in2_fmt = shape.out_fmt = 0;
    shape.len_en = 0;
    std::vector<Item> items{vector_item(alloc, h.hbm, gn::VecOp::kAdd, 700, shape)};
    return run_items(h, "vector_add_8x4096_fp32", items);
  }});

  // long INT8 rows with per-channel scales and valid lengths, many units per row
  list.push_back({"vector_dequant_long_rows", [](Harness& h) {
    Allocator alloc;
    VecShape shape;
    shape.rows = 3;
    shape.cols = 9000;
    shape.in_fmt = 3;
    shape.out_fmt = 1;
    shape.len_en = 1;
    shape.chan_en = 1;
    std::vector<Item> items{vector_item(alloc, h.hbm, gn::VecOp::kDequant, 710, shape)};
    return run_items(h, "vector_dequant_long_rows", items);
  }});

  // random element-wise items and GEMMs under backpressure
  for (int batch = 0; batch < 2; batch++) {
    std::string name = "vector_random_backpressure_" + std::to_string(batch);
    list.push_back({name, [name, batch](Harness& h) {
      Allocator alloc;
      std::vector<Item> items;
      for (int i = 0; i < 10; i++) {
        if (i % 4 == 3) {
          items.push_back(make_item(place(alloc, h.hbm, 1 + g_rng() % kDim, 64, 48, kFp8, (int)(g_rng() % 4),
                                          g_rng() % 2, false, 1), 720 + 16 * batch + i));
          continue;
        }
        const auto& pick = kElementwise[g_rng() % 4];
        VecShape shape;
        shape.cols = 1 + (int)(g_rng() % 5000);
        shape.act = 0;
        items.push_back(vector_item(alloc, h.hbm, pick.first, 720 + 16 * batch + i, shape));
      }
      h.backpressure = true;
      bool ok = run_items(h, name, items, false);
      h.backpressure = false;
      return ok;
    }});
  }

  // SLVERR on an X2 burst of a later unit, then a clean item
  list.push_back({"vector_read_error", [](Harness& h) {
    Allocator alloc;
    VecShape shape;
    shape.rows = 4;
    shape.cols = 3000;
    shape.in_fmt = shape.in2_fmt = 0;
    shape.act = 0;
    Item bad = vector_item(alloc, h.hbm, gn::VecOp::kMul, 730, shape);
    const uint64_t burst = bad.vb.x2_addr + 2ull * bad.vb.x2_stride + 8192;
    h.hbm.error_bursts = {burst};
    bad.expect_done = false;
    bad.expect_error = 0x01;
    bad.expect_err_addr = burst;
    allow_vector_y(h.hbm, bad.vb);
    std::vector<Item> items{bad};
    h.backpressure = true;
    bool ok = run_items(h, "vector_read_error", items, false, false);
    h.backpressure = false;
    h.hbm.error_bursts.clear();
    std::vector<Item> next{vector_item(alloc, h.hbm, gn::VecOp::kAdd, 731)};
    return run_items(h, "vector_read_error/after", next) && ok;
  }});

  // SLVERR on a Y write burst, then a clean item
  list.push_back({"vector_write_error", [](Harness& h) {
    Allocator alloc;
    Checker c{"vector_write_error"};
    VecShape shape;
    shape.rows = 3;
    shape.cols = 700;
    shape.out_fmt = 0;
    Item bad = vector_item(alloc, h.hbm, gn::VecOp::kDequant, 740, shape);
    h.hbm.error_writes = {bad.vb.y_addr + bad.vb.y_stride + 256};
    h.hbm.first_error_write = 0;
    allow_vector_y(h.hbm, bad.vb);
    h.events.clear();
    h.hbm.violations.clear();
    h.to_send.push_back(bad);
    if (!run_until_events(h, 1, kWatchdog)) c.fail("watchdog waiting for the failed event");
    for (int i = 0; i < 100; i++) h.tick();
    bad.expect_done = false;
    bad.expect_error = 0x03;
    if (!h.hbm.first_error_write) c.fail("no write met the injected error");
    bad.expect_err_addr = h.hbm.first_error_write;
    std::vector<Item> items{bad};
    check_events(c, h, items);
    check_violations(c, h);
    h.hbm.error_writes.clear();
    std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
    std::vector<Item> next{vector_item(alloc, h.hbm, gn::VecOp::kRequant, 741)};
    return run_items(h, "vector_write_error/after", next) && c.failures == 0;
  }});

  // ADD of 8 rows of 4,096 FP32 values at the longest read latency that tests use
  list.push_back({"vector_add_latency_200", [](Harness& h) {
    Allocator alloc;
    VecShape shape;
    shape.rows = 8;
    shape.cols = 4096;
    shape.in_fmt = shape.in2_fmt = shape.out_fmt = 0;
    shape.len_en = 0;
    std::vector<Item> items{vector_item(alloc, h.hbm, gn::VecOp::kAdd, 705, shape)};
    const int saved = h.hbm.latency;
    h.hbm.latency = 200;
    bool ok = run_items(h, "vector_add_latency_200", items);
    h.hbm.latency = saved;
    return ok;
  }});

  // The critical flag in the middle of an item fails it with code 0x08. The flag also closes
  // the read ports, which the testbench does not model, so only the outcome is checked.
  list.push_back({"vector_thermal_critical", [](Harness& h) {
    Allocator alloc;
    Checker c{"vector_thermal_critical"};
    VecShape shape;
    shape.rows = 4;
    shape.cols = 4096;
    shape.act = 0;
    Item hot = vector_item(alloc, h.hbm, gn::VecOp::kMul, 770, shape);
    allow_vector_y(h.hbm, hot.vb);
    h.events.clear();
    h.hbm.violations.clear();
    h.to_send.push_back(hot);
    for (int i = 0; i < 600; i++) h.tick();
    if (!h.events.empty()) c.fail("event before the critical flag");
    h.top->therm_critical_i = 1;
    for (int i = 0; i < 4; i++) h.tick();
    h.top->therm_critical_i = 0;
    if (!run_until_events(h, 1, kWatchdog)) c.fail("watchdog waiting for the failed event");
    hot.expect_done = false;
    hot.expect_error = 0x08;
    hot.expect_err_addr = 0;
    std::vector<Item> items{hot};
    check_events(c, h, items);
    for (int i = 0; i < 100; i++) h.tick();
    check_violations(c, h);
    std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
    std::vector<Item> next{vector_item(alloc, h.hbm, gn::VecOp::kRequant, 771)};
    return run_items(h, "vector_thermal_critical/after", next) && c.failures == 0;
  }});

  // cancel and block reset in the middle of a long item, each followed by a clean item
  for (int variant = 0; variant < 2; variant++) {
    std::string name = variant == 0 ? "vector_cancel_mid_item" : "vector_reset_mid_item";
    list.push_back({name, [name, variant](Harness& h) {
      Allocator alloc;
      Checker c{name};
      VecShape shape;
      shape.rows = 6;
      shape.cols = 4096;
      shape.act = 0;
      Item big = vector_item(alloc, h.hbm, gn::VecOp::kAdd, 750 + 2 * variant, shape);
      allow_vector_y(h.hbm, big.vb);
      h.events.clear();
      h.hbm.violations.clear();
      h.backpressure = true;
      h.to_send.push_back(big);
      cut_vector_item(h, c, big, 1500, variant == 0);
      std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
      std::vector<Item> next{vector_item(alloc, h.hbm, gn::VecOp::kMul, 751 + 2 * variant, shape),
                             make_item(place(alloc, h.hbm, 8, 64, 64, kInt8, kOutFp32, false, false, 1),
                                       760 + variant)};
      return run_items(h, name + "/after", next) && c.failures == 0;
    }});
  }

  // engine clear and block reset between VECTOR items
  list.push_back({"vector_clear_and_reset", [](Harness& h) {
    Allocator alloc;
    Checker c{"vector_clear_and_reset"};
    std::vector<Item> first{vector_item(alloc, h.hbm, gn::VecOp::kTopk, 500),
                            vector_item(alloc, h.hbm, gn::VecOp::kMul, 501)};
    bool ok = run_items(h, "vector_clear_and_reset/first", first);
    for (int i = 0; i < 10 && !h.top->idle_o; i++) h.tick();
    if (!h.top->idle_o) c.fail("PU not idle before the clear");
    h.top->clear_i = 1;
    h.tick();
    std::vector<Item> second{vector_item(alloc, h.hbm, gn::VecOp::kAdd, 502),
                             make_item(place(alloc, h.hbm, 3, 96, 50, kFp8, kOutFp32, false, false, 1), 503)};
    ok = run_items(h, "vector_clear_and_reset/after_clear", second) && ok;
    for (int i = 0; i < 3; i++) h.to_send.push_back(vector_item(alloc, h.hbm, kVectorOps[i], 504 + i));
    h.tick();
    h.tick();
    h.to_send.clear();
    h.reset(3);
    h.events.clear();
    std::vector<Item> third{vector_item(alloc, h.hbm, gn::VecOp::kSilu, 510),
                            make_item(place(alloc, h.hbm, 5, 64, 70, kInt8, kOutBf16, false, false, 1), 511)};
    ok = run_items(h, "vector_clear_and_reset/after_reset", third) && ok;
    return ok && c.failures == 0;
  }});
}

// ============================================================================
// Main
// ============================================================================

#include "vec_cases.h"
#include "vec_head_cases.h"
#include "vec_row_cases.h"
#include "vec_norm_cases.h"
#include "mut_vec_cases.h"
#include "gemm_long_cases.h"
#include "mut_seq_cases.h"
#include "hold_cases.h"
#include "vec_side_cases.h"

// Cases added after the lists above, so that the seeds of the earlier cases,
// which follow their positions, stay as they were
static void add_late_tests(std::vector<Test>& list) {
  // Enough short tiles to reach the steady state, in which the epilogue of
  // each tile waits for the result writes of the next
  list.push_back({"os_short_k_steady_32x32", [](Harness& h) { return single(h, "os_short_k_steady_32x32", 32, 8, 2048, kInt8, kOutFp32, false, false, 1); }});
  list.push_back({"os_short_k_steady_8x128", [](Harness& h) { return single(h, "os_short_k_steady_8x128", 8, 8, 4096, kInt8, kOutBf16, false, false, 1); }});
  list.push_back({"is_short_k_steady_32x32", [](Harness& h) { return single(h, "is_short_k_steady_32x32", 32, 14, 2048, kFp8, kOutFp32, false, false, 2); }});
  list.push_back({"is_short_k_steady_16x64", [](Harness& h) { return single(h, "is_short_k_steady_16x64", 16, 14, 4096, kFp8, kOutFp32, false, false, 2); }});
  list.push_back({"os_short_k_steady_resid", [](Harness& h) { return single(h, "os_short_k_steady_resid", 8, 16, 896, kInt8, kOutFp8, true, false, 1); }});
  list.push_back({"random_gemm_bounds_500", [](Harness& h) { return random_gemm_bounds(h, "random_gemm_bounds_500", 20262, 500); }});

  // vector_softmax_backpressure with the seed of position 179, whose second item
  // computes a unit of 16 SOFTMAX rows for longer than the quiet limit of a GEMM
  list.push_back({"vector_softmax_backpressure_seed179", [](Harness& h) {
    g_rng.seed(179);
    h.hbm.rng.seed(179 + 1000);
    for (size_t i = 0; i < kMemBytes; i += 4) {
      uint32_t value = g_rng();
      std::memcpy(&h.hbm.mem[i], &value, 4);
    }
    Allocator alloc;
    std::vector<Item> items;
    for (int i = 0; i < 12; i++) {
      const int id = 1050 + i;
      if (i % 4 == 3) {
        items.push_back(make_item(place(alloc, h.hbm, 1 + g_rng() % kDim, 64, 48, kFp8, (int)(g_rng() % 4),
                                        g_rng() % 2, false, 1), id));
        continue;
      }
      VecShape shape;
      shape.cols = 1 + (int)(g_rng() % 3000);
      shape.rows = 1 + (int)(g_rng() % 18);
      if (i % 4 == 2) {
        items.push_back(vector_item(alloc, h.hbm, i % 8 == 2 ? gn::VecOp::kRmsNorm : gn::VecOp::kSilu, id, shape));
        continue;
      }
      items.push_back(softmax_item(alloc, h.hbm, id, shape, i % 3 == 0));
    }
    h.backpressure = true;
    bool ok = run_items(h, "vector_softmax_backpressure_seed179", items, false);
    h.backpressure = false;
    return ok;
  }});

  // Rotary items whose writes are the bottleneck, so the lanes stall the pass
  // while its block register holds a lower group and the next block has joined.
  list.push_back({"vector_rotary_write_stall", [](Harness& h) {
    // the stimulus of position 119, where the case was written against M842
    g_rng.seed(120);
    h.hbm.rng.seed(120 + 1000);
    for (size_t i = 0; i < kMemBytes; i += 4) {
      uint32_t value = g_rng();
      std::memcpy(&h.hbm.mem[i], &value, 4);
    }
    Allocator alloc;
    std::vector<Item> items;
    static const uint32_t dims[] = {128, 32, 64, 96};
    for (int i = 0; i < 8; i++) {
      const uint32_t dim = dims[i % 4];
      items.push_back(rotary_item(alloc, h.hbm, 1040 + i, 2, dim, 2048 / dim, i % 2 ? 3 : 2, i < 4 ? 0 : i % 4));
    }
    h.backpressure = true;
    h.write_percent = 30;
    bool ok = run_items(h, "vector_rotary_write_stall", items, false);
    h.write_percent = 80;
    h.backpressure = false;
    return ok;
  }});

  // vector_softmax_edges with the stimulus of position 163, which it took
  // while another case stood ahead of it, and on which row 2 of one item
  // comes out +0 where the model gives 0x80
  list.push_back({"vector_softmax_edges_seed164", [](Harness& h) {
    g_rng.seed(164);
    h.hbm.rng.seed(164 + 1000);
    for (size_t i = 0; i < kMemBytes; i += 4) {
      uint32_t value = g_rng();
      std::memcpy(&h.hbm.mem[i], &value, 4);
    }
    return softmax_edges(h, "vector_softmax_edges_seed164");
  }, "row 2 of a SOFTMAX edge item differs from the model on this stimulus"});

  // The router delivers the next collective's flits to a sink stream as soon as this one has
  // ended there, while ROOT still converts and writes its sums. Each item takes exactly the
  // blocks of its own streams, also while it drains after a cancel.
  list.push_back({"coll_next_flits_held", [](Harness& h) {
    using namespace coll_ref;
    Allocator alloc;
    bool ok = true;
    int saved = h.hbm.latency;
    h.hbm.latency = 24;
    const int shapes[2][2] = {{1, 96}, {3, 200}};
    for (int i = 0; i < 2; i++) {
      CollCase root = reduce_case(shapes[i][0], shapes[i][1], kAddSink, kAddSink, kInt8, kOutFp32);
      root.cmd_id = 1 + i;
      root.next_flits[0] = 8;
      root.next_flits[1] = 6;
      root.check_bound = false;
      ok = run_coll(h, "coll_next_flits_held/reduce" + std::to_string(i), root, alloc) && ok;
    }
    CollCase loop = reduce_case(2, 70, kLoop, kLoop, kInt8, kOutBf16);
    loop.cmd_id = 3;
    loop.next_flits[1] = 4;
    loop.check_bound = false;
    ok = run_coll(h, "coll_next_flits_held/loop", loop, alloc) && ok;
    CollCase copy = bcast_case(2, 1008, false, kCopy, kIdle);
    copy.cmd_id = 4;
    copy.next_flits[0] = 5;
    copy.check_bound = false;
    ok = run_coll(h, "coll_next_flits_held/bcast", copy, alloc) && ok;
    CollCase shift;
    shift.cs.opcode = kShift;
    shift.cs.roles[0] = kSource;
    shift.cs.roles[1] = kSink;
    shift.cs.blocks[0] = 2;
    shift.cs.blocks[1] = 2;
    shift.cs.steps = 2;
    shift.cs.block.rows = 2;
    shift.cs.block.width = 192;
    shift.cmd_id = 5;
    shift.next_flits[1] = 7;
    shift.check_bound = false;
    ok = run_coll(h, "coll_next_flits_held/shift", shift, alloc) && ok;
    const uint64_t offsets[] = {20, 45, 90};
    for (int i = 0; i < 3; i++) {
      CollCase cut = reduce_case(3, 200, kAddSink, kAddSink, kInt8, kOutFp32);
      cut.cmd_id = 6 + i;
      cut.cancel_after = offsets[i];
      cut.expect_cancelled = true;
      cut.next_flits[0] = 4;
      cut.next_flits[1] = 4;
      ok = run_coll(h, "coll_next_flits_held/cancel" + std::to_string(offsets[i]), cut, alloc) && ok;
    }
    CollCase cut_copy = bcast_case(4, 256, false, kIdle, kSink);
    cut_copy.cmd_id = 9;
    cut_copy.cancel_after = 30;
    cut_copy.expect_cancelled = true;
    cut_copy.next_flits[1] = 4;
    ok = run_coll(h, "coll_next_flits_held/cancel_bcast", cut_copy, alloc) && ok;
    CollCase after = reduce_case(2, 100, kAddSink, kAddSink, kInt8, kOutBf16);
    after.cmd_id = 10;
    ok = run_coll(h, "coll_next_flits_held/after", after, alloc) && ok;
    h.hbm.latency = saved;
    return ok;
  }});

  // A REDUCE ROOT alone that meets a read error in mid-stream has sums in the converter lanes.
  // They must come out to the collective unit before it ends, so a GEMM that fails next and
  // one that runs clean after it both retire.
  list.push_back({"reduce_root_stop_then_gemm", [](Harness& h) {
    using namespace coll_ref;
    Allocator alloc;
    bool ok = true;
    int saved = h.hbm.latency;
    h.hbm.latency = 20;
    const int variants[4][3] = {{1, 31, 20}, {3, 35, 20}, {3, 47, 20}, {2, 24, 24}};
    for (int i = 0; i < 4; i++) {
      const int rows = variants[i][0];
      h.hbm.port_latency[0] = variants[i][1];
      h.hbm.port_latency[1] = variants[i][2];
      CollCase cc = reduce_case(rows, 93, kLoop, kLoop, kInt8, kOutFp32);
      cc.cmd_id = 1 + 3 * i;
      cc.cs.block.src_stride = 1024;
      cc.cs.block.src_addr = alloc.take(1024 * rows, 512) + 256;
      // the one burst of port 0, chunk 1 of row 0
      const uint64_t burst = cc.cs.block.src_addr + 256;
      h.hbm.error_bursts = {burst};
      cc.expect_error = 0x01;
      cc.expect_err_addr = burst;
      cc.check_bound = false;
      std::string name = "reduce_root_stop_then_gemm/" + std::to_string(i);
      ok = run_coll(h, name, cc, alloc) && ok;
      h.hbm.port_latency[0] = h.hbm.port_latency[1] = -1;
      Gemm bad = place(alloc, h.hbm, 4, 256, 64, kInt8, kOutFp32, false, false, 1);
      h.hbm.error_bursts = {bad.w_addr};
      Item failing = make_item(bad, 2 + 3 * i);
      failing.expect_done = false;
      failing.expect_error = 0x01;
      failing.expect_err_addr = bad.w_addr;
      std::vector<Item> items{failing, make_item(place(alloc, h.hbm, 4, 64, 64, kInt8, kOutFp32, false, false, 1),
                                                 3 + 3 * i)};
      ok = run_items(h, name + "/gemms", items, false, false) && ok;
      h.hbm.error_bursts.clear();
    }
    h.hbm.latency = saved;
    return ok;
  }});

  // A forward-only item never steps the walks of its streams, which must not hold column 32
  // of its upstream direction into the narrow REDUCE after it
  list.push_back({"reduce_forward_stream_then_narrow", [](Harness& h) {
    using namespace coll_ref;
    Allocator alloc;
    CollCase forward = reduce_case(1, 63, kForward, kForward, kInt8, kOutFp32);
    forward.cs.member = false;
    forward.cs.root = false;
    forward.cs.commit = (h.ended_count + 1) & 7;
    forward.cmd_id = 1;
    forward.ended_after = 60;
    bool ok = run_coll(h, "reduce_forward_stream_then_narrow/forward", forward, alloc);
    CollCase narrow = reduce_case(1, 32, kAddSink, kIdle, kInt8, kOutFp32);
    narrow.cmd_id = 2;
    ok = run_coll(h, "reduce_forward_stream_then_narrow/narrow", narrow, alloc) && ok;
    CollCase copy = bcast_case(2, 128, true, kSource, kSource);
    copy.cmd_id = 3;
    ok = run_coll(h, "reduce_forward_stream_then_narrow/bcast", copy, alloc) && ok;
    CollCase after = reduce_case(1, 20, kAddSink, kIdle, kInt8, kOutFp32);
    after.cmd_id = 4;
    ok = run_coll(h, "reduce_forward_stream_then_narrow/after_bcast", after, alloc) && ok;
    return ok;
  }});
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  std::string only;
  bool known = false;
  bool list_only = false;
  unsigned shard = 0, shards = 1;
  for (int i = 1; i < argc; i++) {
    if (std::string(argv[i]) == "+known") known = true;
    if (std::string(argv[i]) == "+list" || std::string(argv[i]) == "--list") list_only = true;
    if (std::string(argv[i]).rfind("+test=", 0) == 0) only = std::string(argv[i]).substr(6);
    if (std::string(argv[i]) == "--test" && i + 1 < argc) only = argv[i + 1];
    if (std::string(argv[i]) == "--shard" && i + 1 < argc &&
        std::sscanf(argv[i + 1], "%u/%u", &shard, &shards) != 2) {
      std::printf("bad --shard %s\n0 passed, 1 failed\n", argv[i + 1]);
      return 1;
    }
  }
  if (shards == 0 || shard >= shards) {
    std::printf("bad shard %u/%u\n0 passed, 1 failed\n", shard, shards);
    return 1;
  }
  Harness h(context.get());
  std::vector<Test> list = kDim == 32 ? tests() : layout_tests();
  add_coll_tests(list);
  add_vector_tests(list);
  add_vector_row_tests(list);
  add_vector_head_tests(list);
  add_vector_norm_tests(list);
  if (kDim == 32) add_long_gemm_tests(list);
  add_vector_softmax_tests(list);
  add_vector_unit_tests(list);
  if (kDim == 32) add_mut_seq_tests(list);
  if (kDim == 32) add_late_tests(list);
  if (kDim == 32) add_hold_tests(list);
  add_vector_act_edge_tests(list);
  add_work_port_tests(list);
  add_vector_wide_norm_tests(list);
  add_vector_wide_softmax_tests(list);
  add_vector_wide_edge_tests(list);
  add_vector_act_stop_tests(list);
  add_vector_rotary_wide_tests(list);
  add_vector_side_tests(list);
  // the queue of gn_run_shards.sh takes one test per process
  if (list_only) {
    for (const Test& t : list)
      if (only.empty() || t.name == only) std::printf("%s\n", t.name.c_str());
    return 0;
  }
  int passed = 0, failed = 0;
  int known_failed = 0;
  // K-tile cases run first, so that a run that stops at its first failure reaches them early.
  // Seeds still follow the position in the list.
  std::vector<size_t> order;
  for (size_t index = 0; index < list.size(); index++)
    if (list[index].name.rfind("ktile_", 0) == 0) order.push_back(index);
  for (size_t index = 0; index < list.size(); index++)
    if (list[index].name.rfind("ktile_", 0) != 0) order.push_back(index);
  for (size_t index : order) {
    const Test& t = list[index];
    if (list_only) {
      std::printf("%s\n", t.name.c_str());
      continue;
    }
    if (index % shards != shard) continue;
    if (!only.empty() && t.name != only) continue;
    if (known && t.known_issue.empty()) continue;
    // the seed follows the position in the list, so a shard or a single
    // case sees the stimulus of the full run
    const uint32_t seed = static_cast<uint32_t>(index) + 1;
    g_rng.seed(seed);
    h.hbm.rng.seed(seed + 1000);
    // items that a failed case left unsent must not reach the next case
    h.to_send.clear();
    h.events.clear();
    h.accepted.clear();
    h.renew();
    h.reset();
    for (size_t i = 0; i < kMemBytes; i += 4) {
      uint32_t value = g_rng();
      std::memcpy(&h.hbm.mem[i], &value, 4);
    }
    h.steps = 0;
    h.quiet_limit = kQuietLimit;
    bool ok = t.body(h);
    if (!ok && !t.known_issue.empty() && !known) {
      std::printf("KNOWN %s (%s)\n", t.name.c_str(), t.known_issue.c_str());
      known_failed++;
      continue;
    }
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", t.name.c_str());
    ok ? passed++ : failed++;
  }
  if (list_only) return 0;
  if (known_failed) std::printf("%d known issues, not counted\n", known_failed);
  std::printf("longest stretch without a handshake %" PRIu64 " cycles, limit %" PRIu64
              " and one row operator unit\n",
              h.longest_quiet, kQuietLimit);

  h.top->final();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
