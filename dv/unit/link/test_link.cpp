// ============================================================================
// test_link.cpp : link router test on rings and the 4x4 mesh
// ============================================================================

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgn_link_tb.h"
#include "verilated.h"

// ============================================================================
// Constants
// ============================================================================

static const int kRouters = 16;
static const int kLocals = 2;
static const int kStreams = 3;
static const int kLanes = 8;
static const int kFlitBits = 527;
static const int kCfgBits = 45;
static const int kStreamCfgBits = 13;
static const int kCreditDepth = 8;
static const int kHopCycles = 4;
static const uint64_t kWatchdog = 200000;

enum Port { kNone = 0, kNorth = 1, kEast = 2, kSouth = 3, kWest = 4 };
enum Role { kIdle = 0, kSource, kForward, kAdd, kCopy, kSink, kAddSink, kLoop };
enum Op { kOpData = 0, kOpReduce = 1, kOpBcast = 2, kOpShift = 3 };

static int opposite(int port) {
  switch (port) {
    case kNorth: return kSouth;
    case kSouth: return kNorth;
    case kEast: return kWest;
    case kWest: return kEast;
    default: return kNone;
  }
}

// ============================================================================
// Bit packing
// ============================================================================

template <typename W>
static void set_bits(W& wide, int bit, int bits, uint64_t value) {
  while (bits > 0) {
    int word = bit / 32;
    int shift = bit % 32;
    int take = std::min(bits, 32 - shift);
    uint32_t mask = (take == 32) ? ~0u : (((1u << take) - 1) << shift);
    wide[word] = (wide[word] & ~mask) | ((uint32_t)(value << shift) & mask);
    value >>= take;
    bit += take;
    bits -= take;
  }
}

template <typename W>
static uint64_t get_bits(const W& wide, int bit, int bits) {
  uint64_t value = 0;
  int done = 0;
  while (done < bits) {
    int word = bit / 32;
    int shift = bit % 32;
    int take = std::min(bits - done, 32 - shift);
    uint64_t part = (wide[word] >> shift) & ((take == 32) ? ~0u : ((1u << take) - 1));
    value |= part << done;
    done += take;
    bit += take;
  }
  return value;
}

// ============================================================================
// Flits and configuration
// ============================================================================

struct Flit {
  uint64_t data[kLanes] = {};
  uint8_t mask = 0xff;
  bool last = false;
  bool poison = false;
  uint8_t op = 0;
  uint8_t epoch = 0;
  uint8_t stream = 0;
};

template <typename W>
static void put_flit(W& wide, int base, const Flit& flit) {
  for (int lane = 0; lane < kLanes; lane++) set_bits(wide, base + 64 * lane, 64, flit.data[lane]);
  set_bits(wide, base + 512, 1, flit.poison);
  set_bits(wide, base + 513, 1, flit.last);
  set_bits(wide, base + 514, 8, flit.mask);
  set_bits(wide, base + 522, 1, flit.stream);
  set_bits(wide, base + 523, 1, flit.epoch);
  set_bits(wide, base + 524, 3, flit.op);
}

template <typename W>
static Flit take_flit(const W& wide, int base) {
  Flit flit;
  for (int lane = 0; lane < kLanes; lane++) flit.data[lane] = get_bits(wide, base + 64 * lane, 64);
  flit.poison = get_bits(wide, base + 512, 1);
  flit.last = get_bits(wide, base + 513, 1);
  flit.mask = get_bits(wide, base + 514, 8);
  flit.stream = get_bits(wide, base + 522, 1);
  flit.epoch = get_bits(wide, base + 523, 1);
  flit.op = get_bits(wide, base + 524, 3);
  return flit;
}

struct StreamCfg {
  int role = kIdle;
  int in = kNone;
  int out = kNone;
  int blocks = 0;
};

struct RouterCfg {
  int op = kOpData;
  int commit = 0;
  StreamCfg stream[kStreams];
};

// ============================================================================
// Topologies
// ============================================================================

// Chain positions and links. next and prev are the ports of each PU towards
// the next and the previous chain position.
struct Topology {
  std::string name;
  int pus = 0;
  int mesh_width = 0;
  std::vector<int> chain;
  int next[kRouters] = {};
  int prev[kRouters] = {};
  int peer_router[kRouters][5];
  int peer_port[kRouters][5];

  Topology() {
    for (int r = 0; r < kRouters; r++)
      for (int p = 0; p < 5; p++) peer_router[r][p] = -1, peer_port[r][p] = kNone;
  }
  void join(int a, int port_a, int b, int port_b) {
    peer_router[a][port_a] = b;
    peer_port[a][port_a] = port_b;
    peer_router[b][port_b] = a;
    peer_port[b][port_b] = port_a;
  }
  int position(int pu) const {
    return (int)(std::find(chain.begin(), chain.end(), pu) - chain.begin());
  }
  int at(int pos) const { return chain[((pos % pus) + pus) % pus]; }
};

// Ring of n PUs joined E to W, independent of any mesh
static Topology make_ring(int n) {
  Topology topo;
  topo.name = "ring" + std::to_string(n);
  topo.pus = n;
  for (int i = 0; i < n; i++) topo.chain.push_back(i);
  if (n == 2) {
    topo.join(0, kEast, 1, kWest);
    topo.next[0] = topo.prev[0] = kEast;
    topo.next[1] = topo.prev[1] = kWest;
    topo.mesh_width = 2;
    return topo;
  }
  for (int i = 0; i < n; i++) {
    topo.join(i, kEast, (i + 1) % n, kWest);
    topo.next[i] = kEast;
    topo.prev[i] = kWest;
  }
  return topo;
}

// The 4x4 mesh of GnCfgFull with its chain, ports computed from the geometry
static Topology make_mesh() {
  Topology topo;
  topo.name = "mesh4x4";
  topo.pus = 16;
  topo.mesh_width = 4;
  topo.chain = {0, 1, 2, 3, 7, 6, 5, 9, 10, 11, 15, 14, 13, 12, 8, 4};
  for (int pu = 0; pu < 16; pu++) {
    if (pu % 4 != 3) topo.join(pu, kEast, pu + 1, kWest);
    if (pu / 4 != 3) topo.join(pu, kSouth, pu + 4, kNorth);
  }
  auto port_to = [](int a, int b) {
    if (b == a + 1) return (int)kEast;
    if (b == a - 1) return (int)kWest;
    if (b == a + 4) return (int)kSouth;
    if (b == a - 4) return (int)kNorth;
    fprintf(stderr, "chain step %d to %d is not a mesh link\n", a, b);
    exit(2);
  };
  for (int pos = 0; pos < 16; pos++) {
    int pu = topo.at(pos);
    topo.next[pu] = port_to(pu, topo.at(pos + 1));
    topo.prev[pu] = port_to(pu, topo.at(pos - 1));
  }
  return topo;
}

// ============================================================================
// Collective plans (roles of the Microarchitecture, section 8.4)
// ============================================================================

struct Plan {
  int op = kOpData;
  std::vector<RouterCfg> cfg;
  // flits each local source gives at the start, and the flits each sink must deliver
  std::vector<std::deque<Flit>> source[kLocals];
  std::vector<std::vector<Flit>> expect[kLocals];
  // SHIFT: a member passes on every received block but the last
  std::vector<int> echo_blocks;
  // throughput probes: first take of a source and the hops to a sink
  int probe_source_pu = -1, probe_source = 0, probe_sink_pu = -1, probe_sink = 0, probe_hops = 0;
  int probe_flits = 0;
};

static std::mt19937_64 rng(11);

static uint64_t rand_lane() {
  switch (rng() % 4) {
    case 0: return (uint64_t)1 << 63 | (rng() & 0xffff);  // near the wrap
    case 1: return ~(uint64_t)0 - (rng() & 0xff);
    default: return rng();
  }
}

// one block of flits with random masks and last on its final flit
static std::vector<Flit> random_block(int flits) {
  std::vector<Flit> block(flits);
  for (int i = 0; i < flits; i++) {
    for (int lane = 0; lane < kLanes; lane++) block[i].data[lane] = rand_lane();
    block[i].mask = (rng() % 3 == 0) ? (uint8_t)(rng() | 1) : 0xff;
    block[i].last = i == flits - 1;
  }
  return block;
}

static Plan empty_plan(int op) {
  Plan plan;
  plan.op = op;
  plan.cfg.resize(kRouters);
  for (int l = 0; l < kLocals; l++) {
    plan.source[l].resize(kRouters);
    plan.expect[l].resize(kRouters);
  }
  plan.echo_blocks.assign(kRouters, 0);
  for (auto& cfg : plan.cfg) cfg.op = op;
  return plan;
}

static void set_stream(Plan& plan, int pu, int s, int role, int in, int out, int blocks) {
  plan.cfg[pu].stream[s] = StreamCfg{role, in, out, blocks};
}

// REDUCE of one block per direction, flits[0] and flits[1] per stream
static Plan plan_reduce(const Topology& topo, const std::vector<bool>& member, int root,
                        const int flits[2], double poison) {
  Plan plan = empty_plan(kOpReduce);
  int P = topo.pus;
  std::vector<int> members;
  for (int pu = 0; pu < P; pu++)
    if (member[pu]) members.push_back(pu);

  // the partials of every member and their sums
  std::vector<Flit> sum[2];
  for (int s = 0; s < 2; s++) {
    std::vector<Flit> shape = random_block(flits[s]);
    sum[s] = shape;
    for (auto& flit : sum[s])
      for (int lane = 0; lane < kLanes; lane++) flit.data[lane] = 0;
    for (int pu : members) {
      for (int i = 0; i < flits[s]; i++) {
        Flit flit = shape[i];
        for (int lane = 0; lane < kLanes; lane++) flit.data[lane] = rand_lane();
        flit.poison = (rng() % 1000) < poison * 1000;
        for (int lane = 0; lane < kLanes; lane++) sum[s][i].data[lane] += flit.data[lane];
        sum[s][i].poison = sum[s][i].poison || flit.poison;
        plan.source[s][pu].push_back(flit);
      }
    }
    plan.expect[s][root] = sum[s];
  }

  if (members.size() == 1) {
    for (int s = 0; s < 2; s++)
      if (flits[s]) set_stream(plan, root, s, kLoop, kNone, kNone, 1);
    return plan;
  }
  if (P == 2) {
    int other = 1 - root;
    for (int s = 0; s < 2; s++) {
      if (!flits[s]) continue;
      set_stream(plan, other, s, kSource, kNone, topo.next[other], 1);
      set_stream(plan, root, s, kAddSink, topo.next[root], kNone, 1);
    }
    plan.probe_hops = 1;
    return plan;
  }

  int root_pos = topo.position(root);
  for (int s = 0; s < 2; s++) {
    if (!flits[s]) continue;
    int step = (s == 0) ? 1 : -1;
    int head_pos = root_pos + step;
    while (!member[topo.at(head_pos)]) head_pos += step;
    int hops = 0;
    for (int pos = head_pos;; pos += step) {
      int pu = topo.at(pos);
      int in = (s == 0) ? topo.prev[pu] : topo.next[pu];
      int out = (s == 0) ? topo.next[pu] : topo.prev[pu];
      if (pu == root) {
        set_stream(plan, pu, s, kAddSink, in, kNone, 1);
        break;
      }
      hops++;
      if (pos == head_pos) set_stream(plan, pu, s, kSource, kNone, out, 1);
      else if (member[pu]) set_stream(plan, pu, s, kAdd, in, out, 1);
      else set_stream(plan, pu, s, kForward, in, out, 1);
    }
    if (s == 0) {
      plan.probe_source_pu = topo.at(head_pos);
      plan.probe_sink_pu = root;
      plan.probe_hops = hops;
      plan.probe_flits = flits[0];
    }
  }
  return plan;
}

// BROADCAST of one block from src along the open chain
static Plan plan_bcast(const Topology& topo, const std::vector<bool>& member, int src, int flits,
                       double poison) {
  Plan plan = empty_plan(kOpBcast);
  std::vector<Flit> block = random_block(flits);
  for (auto& flit : block) flit.poison = (rng() % 1000) < poison * 1000;
  for (auto& flit : block) plan.source[0][src].push_back(flit);

  int src_pos = topo.position(src);
  for (int s = 0; s < 2; s++) {
    int step = (s == 0) ? 1 : -1;
    int end = -1;
    for (int pos = src_pos + step; pos >= 0 && pos < topo.pus; pos += step)
      if (member[topo.at(pos)]) end = pos;
    if (end < 0) continue;
    int hops = 0;
    for (int pos = src_pos;; pos += step) {
      int pu = topo.at(pos);
      int in = (s == 0) ? topo.prev[pu] : topo.next[pu];
      int out = (s == 0) ? topo.next[pu] : topo.prev[pu];
      if (pos == src_pos) {
        set_stream(plan, pu, s, kSource, kNone, out, 1);
        continue;
      }
      hops++;
      if (pos == end) {
        set_stream(plan, pu, s, kSink, in, kNone, 1);
        plan.expect[s][pu] = block;
        if (plan.probe_sink_pu < 0) {
          plan.probe_source_pu = src;
          plan.probe_source = 0;
          plan.probe_sink_pu = pu;
          plan.probe_sink = s;
          plan.probe_hops = hops;
          plan.probe_flits = flits;
        }
        break;
      }
      if (member[pu]) {
        set_stream(plan, pu, s, kCopy, in, out, 1);
        plan.expect[s][pu] = block;
      } else {
        set_stream(plan, pu, s, kForward, in, out, 1);
      }
    }
  }
  return plan;
}

// SHIFT on the chain ring (topo 0) or along mesh rows (1) or columns (2)
static Plan plan_shift(const Topology& topo, const std::vector<bool>& member, int mode, int dir,
                       int steps, int flits, double poison) {
  Plan plan = empty_plan(kOpShift);
  std::vector<std::vector<int>> groups;

  if (mode == 0) {
    std::vector<int> group;
    for (int i = 0; i < topo.pus; i++) {
      int pos = dir ? (topo.pus - i) % topo.pus : i;
      if (member[topo.at(pos)]) group.push_back(topo.at(pos));
    }
    groups.push_back(group);
    for (int pu = 0; pu < topo.pus; pu++) {
      int next = dir ? topo.prev[pu] : topo.next[pu];
      int prev = dir ? topo.next[pu] : topo.prev[pu];
      if (member[pu]) {
        set_stream(plan, pu, 0, kSource, kNone, next, steps);
        set_stream(plan, pu, 1, kSink, prev, kNone, steps);
      } else {
        set_stream(plan, pu, 0, kForward, prev, next, steps);
      }
    }
  } else {
    int width = topo.mesh_width;
    int lines = topo.pus / width;
    int ahead = (mode == 1) ? kEast : kSouth;
    int back = (mode == 1) ? kWest : kNorth;
    if (dir) std::swap(ahead, back);
    for (int line = 0; line < lines; line++) {
      std::vector<int> group;
      for (int i = 0; i < width; i++) {
        int index = dir ? width - 1 - i : i;
        group.push_back(mode == 1 ? line * width + index : index * width + line);
      }
      groups.push_back(group);
      for (int i = 0; i < width; i++) {
        int pu = group[i];
        if (i == 0) {
          set_stream(plan, pu, 0, kSource, kNone, ahead, steps);
          set_stream(plan, pu, 1, kSink, ahead, kNone, steps);
        } else if (i == width - 1) {
          set_stream(plan, pu, 0, kSource, kNone, back, steps);
          set_stream(plan, pu, 1, kSink, back, kNone, steps);
        } else {
          set_stream(plan, pu, 0, kSource, kNone, ahead, steps);
          set_stream(plan, pu, 1, kSink, back, kNone, steps);
          set_stream(plan, pu, 2, kForward, ahead, back, steps);
        }
      }
    }
  }

  for (auto& group : groups) {
    int n = (int)group.size();
    std::vector<std::vector<Flit>> blocks(n);
    for (int i = 0; i < n; i++) {
      blocks[i] = random_block(flits);
      for (auto& flit : blocks[i]) flit.poison = (rng() % 1000) < poison * 1000;
      for (auto& flit : blocks[i]) plan.source[0][group[i]].push_back(flit);
      plan.echo_blocks[group[i]] = steps - 1;
    }
    for (int i = 0; i < n; i++)
      for (int j = 1; j <= steps; j++)
        for (auto& flit : blocks[((i - j) % n + n) % n]) plan.expect[1][group[i]].push_back(flit);
  }
  return plan;
}

// ============================================================================
// Testbench
// ============================================================================

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vgn_link_tb> dut;
  uint64_t cycle = 0;
  int passed = 0, failed = 0;
  int case_errors = 0;
  int commit = 0;
  int ended_count[kRouters] = {};

  Bench(int argc, char** argv) : context(new VerilatedContext) {
    context->commandArgs(argc, argv);
    dut.reset(new Vgn_link_tb(context.get()));
  }

  void error(const char* format, ...) {
    if (case_errors++ > 8) return;
    va_list args;
    va_start(args, format);
    printf("  cycle %" PRIu64 ": ", cycle);
    vprintf(format, args);
    printf("\n");
    va_end(args);
  }

  void tick() {
    dut->clk_i = 1;
    dut->eval();
    dut->clk_i = 0;
    dut->eval();
    cycle++;
  }

  void set_topology(const Topology& topo) {
    for (int r = 0; r < kRouters; r++)
      for (int p = 1; p <= 4; p++) {
        uint64_t entry = 0;
        if (r < topo.pus && topo.peer_router[r][p] >= 0)
          entry = 0x40 | (topo.peer_router[r][p] << 2) | (topo.peer_port[r][p] - 1);
        set_bits(dut->peer_i, (r * 4 + p - 1) * 7, 7, entry);
      }
  }

  void idle_inputs() {
    dut->cfg_valid_i = 0;
    dut->clear_i = 0;
    dut->src_valid_i = 0;
    dut->sink_ready_i = 0;
  }

  void reset(int cycles) {
    idle_inputs();
    dut->rst_ni = 0;
    dut->clk_i = 0;
    dut->eval();
    for (int i = 0; i < cycles; i++) tick();
    dut->rst_ni = 1;
    dut->eval();
    commit = 0;
    for (int r = 0; r < kRouters; r++) ended_count[r] = 0;
  }

  bool ended(int r) { return (dut->ended_o >> r) & 1; }
  int count(int r) { return (int)((dut->ended_count_o >> (3 * r)) & 7); }

  // every router at rest: ended, buffers empty, counters full, links quiet
  void check_rest(const char* where) {
    for (int r = 0; r < kRouters; r++) {
      if (!ended(r)) error("%s: router %d not ended", where, r);
      if (!((dut->buffers_empty_o >> r) & 1)) error("%s: router %d buffer not empty", where, r);
      if (!((dut->credits_full_o >> r) & 1)) error("%s: router %d credits not home", where, r);
      if (count(r) != ended_count[r])
        error("%s: router %d ended count %d, expected %d", where, r, count(r), ended_count[r]);
    }
    if (dut->busy_o) error("%s: a link channel is busy", where);
  }

  struct Options {
    double valid = 1.0;
    double ready = 1.0;
    int reset_at = -1;  // cycle after the commit at which rst_ni falls
    bool check_rate = false;
  };

  // Commits the plan on every router, drives the local ports until every
  // router has ended, and checks every sink flit and the end rules.
  void run(const Topology& topo, Plan plan, const Options& opt) {
    for (int r = 0; r < kRouters; r++) {
      plan.cfg[r].commit = commit;
      uint64_t word = 0;
      for (int s = 0; s < kStreams; s++) {
        const StreamCfg& stream = plan.cfg[r].stream[s];
        uint64_t bits = ((uint64_t)stream.role << 10) | ((uint64_t)stream.in << 7) |
                        ((uint64_t)stream.out << 4) | (uint64_t)stream.blocks;
        word |= bits << (s * kStreamCfgBits);
      }
      word |= (uint64_t)(commit & 7) << 39;
      word |= (uint64_t)plan.op << 42;
      set_bits(dut->cfg_i, r * kCfgBits, kCfgBits, word);
    }
    int epoch = commit & 1;
    check_rest("before commit");
    idle_inputs();
    dut->cfg_valid_i = 1;
    dut->eval();
    tick();
    dut->cfg_valid_i = 0;
    commit = (commit + 1) & 7;
    dut->eval();
    for (int r = 0; r < kRouters; r++)
      if (ended(r)) error("router %d: ended_o high in the cycle after the commit", r);

    std::vector<size_t> got[kLocals];
    for (int l = 0; l < kLocals; l++) got[l].assign(kRouters, 0);
    std::vector<int> echoed(kRouters, 0);
    std::vector<bool> ended_seen(kRouters, false);
    bool valid_held[kRouters][kLocals] = {};
    bool shown[kRouters][kLocals] = {};
    int64_t first_take = -1, first_sink = -1, last_sink = -1;
    uint64_t start = cycle;

    while (true) {
      uint64_t elapsed = cycle - start;
      if (elapsed > kWatchdog) {
        printf("  cycle watchdog expired after %" PRIu64 " cycles\n", elapsed);
        case_errors++;
        break;
      }
      if (opt.reset_at >= 0 && (int)elapsed == opt.reset_at) {
        reset(3);
        tick();
        check_rest("after reset in traffic");
        return;
      }

      // drive sources and sinks
      uint32_t src_valid = 0, sink_ready = 0;
      for (int r = 0; r < topo.pus; r++) {
        for (int l = 0; l < kLocals; l++) {
          auto& queue = plan.source[l][r];
          if (!valid_held[r][l] && !queue.empty() &&
              std::uniform_real_distribution<double>(0, 1)(rng) < opt.valid)
            valid_held[r][l] = true;
          if (valid_held[r][l]) {
            src_valid |= 1u << (2 * r + l);
            if (!shown[r][l]) {
              put_flit(dut->src_flit_i, (2 * r + l) * kFlitBits, queue.front());
              shown[r][l] = true;
            }
          }
          if (std::uniform_real_distribution<double>(0, 1)(rng) < opt.ready)
            sink_ready |= 1u << (2 * r + l);
        }
      }
      // src_ready_o is a function of the router's state alone
      dut->src_valid_i = 0;
      dut->sink_ready_i = 0;
      dut->eval();
      uint32_t ready_before = dut->src_ready_o;
      dut->src_valid_i = src_valid;
      dut->sink_ready_i = sink_ready;
      dut->eval();

      uint32_t src_ready = dut->src_ready_o;
      if (src_ready != ready_before)
        error("src_ready_o %08x follows the local inputs in the same cycle (%08x without them)",
              src_ready, ready_before);
      uint32_t sink_valid = dut->sink_valid_o;
      for (int r = 0; r < kRouters; r++) {
        for (int l = 0; l < kLocals; l++) {
          int bit = 2 * r + l;
          if (((src_ready & src_valid) >> bit) & 1) {
            if (first_take < 0 && r == plan.probe_source_pu && l == plan.probe_source)
              first_take = (int64_t)cycle;
            plan.source[l][r].pop_front();
            valid_held[r][l] = false;
            shown[r][l] = false;
          }
          if (((sink_valid & sink_ready) >> bit) & 1) {
            Flit flit = take_flit(dut->sink_flit_o, bit * kFlitBits);
            auto& expect = plan.expect[l][r];
            if (got[l][r] >= expect.size()) {
              error("router %d sink %d: flit beyond the %zu expected", r, l, expect.size());
            } else {
              const Flit& want = expect[got[l][r]];
              bool bad = flit.mask != want.mask || flit.last != want.last ||
                         flit.poison != want.poison || flit.op != plan.op || flit.epoch != epoch;
              for (int lane = 0; lane < kLanes && !want.poison; lane++)
                bad = bad || flit.data[lane] != want.data[lane];
              if (bad)
                error("router %d sink %d flit %zu: lane0 %016" PRIx64 " mask %02x last %d poison "
                      "%d op %d epoch %d, expected %016" PRIx64 " %02x %d %d %d %d",
                      r, l, got[l][r], flit.data[0], flit.mask, flit.last, flit.poison, flit.op,
                      flit.epoch, want.data[0], want.mask, want.last, want.poison, plan.op, epoch);
              // a SHIFT member passes on what it receives, cut-through
              if (l == 1 && plan.op == kOpShift && echoed[r] < plan.echo_blocks[r]) {
                Flit again = want;
                again.op = again.epoch = again.stream = 0;
                again.poison = flit.poison;
                plan.source[0][r].push_back(again);
                if (flit.last) echoed[r]++;
              }
            }
            if (r == plan.probe_sink_pu && l == plan.probe_sink) {
              if (first_sink < 0) first_sink = (int64_t)cycle;
              last_sink = (int64_t)cycle;
            }
            got[l][r]++;
          }
        }
      }
      tick();

      // end rules
      bool all = true;
      for (int r = 0; r < kRouters; r++) {
        if (ended(r) && !ended_seen[r]) {
          ended_seen[r] = true;
          ended_count[r] = (ended_count[r] + 1) & 7;
          if (count(r) != ended_count[r])
            error("router %d: ended count %d, expected %d", r, count(r), ended_count[r]);
          if (!((dut->buffers_empty_o >> r) & 1) || !((dut->credits_full_o >> r) & 1))
            error("router %d: ended with a flit buffered or a credit away", r);
          for (int l = 0; l < kLocals; l++) {
            if (got[l][r] != plan.expect[l][r].size())
              error("router %d: ended with sink %d at %zu of %zu flits", r, l, got[l][r],
                    plan.expect[l][r].size());
            if (!plan.source[l][r].empty())
              error("router %d: ended with %zu flits left at source %d", r,
                    plan.source[l][r].size(), l);
          }
        } else if (!ended(r) && ended_seen[r]) {
          error("router %d: ended_o fell without a commit", r);
        }
        all = all && ended_seen[r];
      }
      if (all) break;
    }

    check_rest("after the collective");
    if (opt.check_rate && plan.probe_sink_pu >= 0) {
      int64_t latency = first_sink - first_take;
      int64_t span = last_sink - first_sink;
      int64_t bound = (int64_t)kHopCycles * plan.probe_hops + 1;
      printf("  rate: %d hops, first flit after %" PRId64 " cycles (bound %" PRId64
             "), %d flits in %" PRId64 " cycles\n",
             plan.probe_hops, latency, bound, plan.probe_flits, span + 1);
      if (first_take < 0 || first_sink < 0) error("rate probe saw no flit");
      if (latency > bound) error("first flit after %" PRId64 " cycles, bound %" PRId64, latency, bound);
      if (span + 1 != plan.probe_flits)
        error("%d flits took %" PRId64 " cycles at the sink", plan.probe_flits, span + 1);
    }
  }

  void report(const std::string& name) {
    if (case_errors) {
      failed++;
      printf("FAIL %s\n", name.c_str());
    } else {
      passed++;
      printf("pass %s\n", name.c_str());
    }
    case_errors = 0;
  }
};

// ============================================================================
// Cases
// ============================================================================

static std::vector<bool> random_members(int pus, int min_members) {
  while (true) {
    std::vector<bool> member(pus);
    int count = 0;
    for (int pu = 0; pu < pus; pu++) count += member[pu] = rng() % 2;
    if (count >= min_members) return member;
  }
}

int main(int argc, char** argv) {
  Bench bench(argc, argv);

  Topology ring2 = make_ring(2), ring3 = make_ring(3), ring4 = make_ring(4), mesh = make_mesh();
  const Topology* rings[] = {&ring2, &ring3, &ring4, &mesh};
  Bench::Options gaps;
  gaps.valid = 0.6;
  gaps.ready = 0.7;
  Bench::Options full;
  full.check_rate = true;

  bench.reset(4);

  // idle commit: ended_o low for one cycle, then the count advances
  {
    bench.set_topology(mesh);
    for (int i = 0; i < 3; i++) bench.run(mesh, empty_plan(kOpData), full);
    bench.report("idle_commits");
  }

  // reduce with every member, random roots, wrap-around sums and poison
  for (const Topology* topo : rings) {
    bench.set_topology(*topo);
    for (int iter = 0; iter < 4; iter++) {
      std::vector<bool> member(topo->pus, true);
      int flits[2] = {1 + (int)(rng() % 24), 1 + (int)(rng() % 24)};
      bench.run(*topo, plan_reduce(*topo, member, rng() % topo->pus, flits, 0.05), gaps);
    }
    bench.report("reduce_all_" + topo->name);
  }

  // reduce on subsets, through forwarding non-members, one direction idle
  for (const Topology* topo : rings) {
    bench.set_topology(*topo);
    for (int iter = 0; iter < 6; iter++) {
      std::vector<bool> member = random_members(topo->pus, 1);
      std::vector<int> members;
      for (int pu = 0; pu < topo->pus; pu++)
        if (member[pu]) members.push_back(pu);
      int root = members[rng() % members.size()];
      int flits[2] = {(int)(rng() % 20), 1 + (int)(rng() % 20)};
      if (iter % 2) std::swap(flits[0], flits[1]);
      bench.run(*topo, plan_reduce(*topo, member, root, flits, 0.05), gaps);
    }
    bench.report("reduce_subsets_" + topo->name);
  }

  // broadcast from the ends and the middle of the open chain
  for (const Topology* topo : rings) {
    bench.set_topology(*topo);
    for (int iter = 0; iter < 6; iter++) {
      std::vector<bool> member = random_members(topo->pus, 2);
      std::vector<int> members;
      for (int pu = 0; pu < topo->pus; pu++)
        if (member[pu]) members.push_back(pu);
      int src = (iter == 0) ? topo->chain.front()
                : (iter == 1) ? topo->chain.back()
                              : members[rng() % members.size()];
      member[src] = true;
      bench.run(*topo, plan_bcast(*topo, member, src, 1 + rng() % 30, 0.05), gaps);
    }
    bench.report("broadcast_" + topo->name);
  }

  // shift on the chain ring, both directions, member subsets
  for (const Topology* topo : rings) {
    bench.set_topology(*topo);
    for (int iter = 0; iter < 4; iter++) {
      std::vector<bool> member =
          (iter < 2) ? std::vector<bool>(topo->pus, true) : random_members(topo->pus, 1);
      int members = (int)std::count(member.begin(), member.end(), true);
      int steps = (iter == 0) ? std::max(1, members - 1) : 1 + (int)(rng() % 3);
      bench.run(*topo, plan_shift(*topo, member, 0, iter % 2, steps, 1 + rng() % 12, 0.03), gaps);
    }
    bench.report("shift_chain_" + topo->name);
  }

  // shift along mesh rows and columns
  bench.set_topology(mesh);
  for (int mode = 1; mode <= 2; mode++) {
    for (int dir = 0; dir < 2; dir++) {
      std::vector<bool> member(16, true);
      bench.run(mesh, plan_shift(mesh, member, mode, dir, 3, 1 + rng() % 10, 0.03), gaps);
      bench.run(mesh, plan_shift(mesh, member, mode, dir, 1 + rng() % 4, 1 + rng() % 10, 0.0),
                full);
    }
  }
  bench.report("shift_mesh_rows_columns");

  // full rate: one flit per cycle per hop and four cycles per hop
  {
    bench.set_topology(mesh);
    std::vector<bool> member(16, false);
    for (int pu = 0; pu < 4; pu++) member[pu] = true;
    int flits[2] = {96, 96};
    bench.run(mesh, plan_reduce(mesh, member, 0, flits, 0.0), full);
    std::vector<bool> everyone(16, true);
    bench.run(mesh, plan_reduce(mesh, everyone, 5, flits, 0.0), full);
    bench.run(mesh, plan_bcast(mesh, everyone, 0, 96, 0.0), full);
    bench.run(mesh, plan_bcast(mesh, member, 7, 96, 0.0), full);
    bench.report("full_rate_mesh4x4");

    bench.set_topology(ring2);
    bench.run(ring2, plan_reduce(ring2, std::vector<bool>(2, true), 1, flits, 0.0), full);
    bench.run(ring2, plan_bcast(ring2, std::vector<bool>(2, true), 0, 64, 0.0), full);
    bench.report("full_rate_ring2");
  }

  // rst_ni in mid-traffic, then a clean collective
  for (const Topology* topo : rings) {
    bench.set_topology(*topo);
    for (int iter = 0; iter < 3; iter++) {
      Bench::Options cut = gaps;
      cut.reset_at = 5 + rng() % 40;
      std::vector<bool> member(topo->pus, true);
      int flits[2] = {40, 40};
      if (iter == 2)
        bench.run(*topo, plan_shift(*topo, member, 0, 0, 2, 20, 0.0), cut);
      else
        bench.run(*topo, plan_reduce(*topo, member, rng() % topo->pus, flits, 0.0), cut);
      flits[0] = flits[1] = 8;
      bench.run(*topo, plan_reduce(*topo, member, rng() % topo->pus, flits, 0.0), gaps);
    }
    bench.report("reset_in_traffic_" + topo->name);
  }

  // engine reset between collectives clears the counts
  {
    bench.set_topology(ring3);
    int flits[2] = {5, 5};
    std::vector<bool> member(3, true);
    bench.run(ring3, plan_reduce(ring3, member, 0, flits, 0.0), gaps);
    bench.idle_inputs();
    bench.dut->clear_i = 1;
    bench.dut->eval();
    bench.tick();
    bench.dut->clear_i = 0;
    bench.dut->eval();
    bench.commit = 0;
    for (int r = 0; r < kRouters; r++) bench.ended_count[r] = 0;
    bench.tick();
    bench.check_rest("after the engine reset");
    bench.run(ring3, plan_reduce(ring3, member, 2, flits, 0.0), gaps);
    bench.report("engine_reset");
  }

  // eight commits wrap the ended count
  {
    bench.set_topology(ring4);
    for (int i = 0; i < 10; i++) {
      int flits[2] = {2, 3};
      bench.run(ring4, plan_reduce(ring4, std::vector<bool>(4, true), i % 4, flits, 0.1), gaps);
    }
    bench.report("ended_count_wrap");
  }

  // Protocol errors of the Microarchitecture, section 8.5. Each must fire a
  // router assertion, so the error limit is raised for this case alone and
  // the assertion messages printed here are expected.
  {
    VerilatedContext& context = *bench.context;
    int limit = context.errorLimit();
    context.errorLimit(1 << 30);
    printf("  protocol_errors: the assertion messages below are expected\n");

    auto drive = [&](int cycles, uint32_t src_valid, uint32_t sink_ready) {
      bench.dut->src_valid_i = src_valid;
      bench.dut->sink_ready_i = sink_ready;
      for (int i = 0; i < cycles; i++) {
        bench.dut->eval();
        bool taken = bench.dut->src_ready_o & 1;
        bench.tick();
        if (taken) bench.dut->src_valid_i &= ~1u;
      }
      bench.idle_inputs();
    };
    auto commit = [&](const Plan& plan, int second_commit) {
      for (int r = 0; r < kRouters; r++) {
        uint64_t word = 0;
        for (int s = 0; s < kStreams; s++) {
          const StreamCfg& stream = plan.cfg[r].stream[s];
          word |= (((uint64_t)stream.role << 10) | ((uint64_t)stream.in << 7) |
                   ((uint64_t)stream.out << 4) | (uint64_t)stream.blocks)
                  << (s * kStreamCfgBits);
        }
        word |= (uint64_t)((r == 1) ? second_commit : 0) << 39;
        word |= (uint64_t)plan.op << 42;
        set_bits(bench.dut->cfg_i, r * kCfgBits, kCfgBits, word);
      }
      Flit flit;
      flit.last = true;
      put_flit(bench.dut->src_flit_i, 0, flit);
      bench.dut->cfg_valid_i = 1;
      bench.dut->eval();
      bench.tick();
      bench.dut->cfg_valid_i = 0;
    };
    int fired[3];

    // a flit on a port that no stream takes input from
    bench.reset(3);
    bench.set_topology(ring3);
    Plan plan = empty_plan(kOpData);
    set_stream(plan, 0, 0, kSource, kNone, kEast, 1);
    int before = context.errorCount();
    commit(plan, 0);
    drive(20, 1, 0);
    fired[0] = context.errorCount() - before;

    // a flit whose epoch is not the receiver's
    bench.reset(3);
    set_stream(plan, 1, 0, kSink, kWest, kNone, 1);
    before = context.errorCount();
    commit(plan, 1);
    drive(20, 1, 0x4);
    fired[1] = context.errorCount() - before;

    // a credit returned to a full counter: router 1 takes the flits of
    // router 2 on W, and its credits reach router 0 on E
    bench.reset(3);
    Topology crossed = ring3;
    crossed.peer_router[1][kWest] = 2;
    crossed.peer_port[1][kWest] = kWest;
    crossed.peer_router[2][kWest] = -1;
    bench.set_topology(crossed);
    Plan cross = empty_plan(kOpData);
    set_stream(cross, 2, 0, kSource, kNone, kWest, 1);
    set_stream(cross, 1, 0, kSink, kWest, kNone, 1);
    before = context.errorCount();
    {
      Flit flit;
      flit.last = true;
      put_flit(bench.dut->src_flit_i, 4 * kFlitBits, flit);
    }
    commit(cross, 0);
    bench.dut->src_valid_i = 1u << 4;
    bench.dut->sink_ready_i = 1u << 2;
    for (int i = 0; i < 20; i++) {
      bench.dut->eval();
      bool taken = (bench.dut->src_ready_o >> 4) & 1;
      bench.tick();
      if (taken) bench.dut->src_valid_i = 0;
    }
    bench.idle_inputs();
    fired[2] = context.errorCount() - before;

    bench.reset(3);
    context.errorLimit(limit);
    printf("  protocol_errors: %d, %d and %d assertion failures\n", fired[0], fired[1], fired[2]);
    if (!fired[0]) bench.error("a flit on an unused port fired no assertion");
    if (!fired[1]) bench.error("a flit of another epoch fired no assertion");
    if (!fired[2]) bench.error("a credit to a full counter fired no assertion");
    bench.report("protocol_errors");
  }

  printf("%d passed, %d failed\n", bench.passed, bench.failed);
  bench.dut->final();
  return bench.failed ? 1 : 0;
}
