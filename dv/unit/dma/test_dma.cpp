// ============================================================================
// test_dma.cpp : stream DMA unit tests against port models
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
#include <set>
#include <string>
#include <vector>

#include "Vgn_dma_tb.h"
#include "tb_flip.h"
#include "verilated.h"

namespace {

// ============================================================================
// Constants and helpers
// ============================================================================

constexpr int kBeat = 64;
constexpr int kBurst = 256;
constexpr int kMaxOutstanding = 64;
constexpr int kWfRows = 64;
constexpr int kBufBytes = 65536;
constexpr uint32_t kMemBytes = 1u << 24;
constexpr int kDiscardSettle = 4;
constexpr int kRreadyRun = 16;
constexpr int kReservedWait = 3;
constexpr int kReservedPipe = 12;
constexpr uint64_t kPaceLimit = 2 + kBurst / kBeat;
constexpr int kCollPipe = 16;

enum Class { kWeight = 0, kReserved = 1 };
enum Dest { kAbuf = 0, kAccbuf = 1 };

uint8_t pattern(uint32_t addr) {
  uint32_t value = addr * 2654435761u;
  return static_cast<uint8_t>((value >> 13) ^ (addr >> 8) ^ addr);
}

template <std::size_t N>
uint8_t get_byte(const VlWide<N>& wide, int index) {
  return static_cast<uint8_t>(wide[index / 4] >> ((index % 4) * 8));
}

template <std::size_t N>
void set_byte(VlWide<N>& wide, int index, uint8_t value) {
  uint32_t mask = 0xFFu << ((index % 4) * 8);
  wide[index / 4] = (wide[index / 4] & ~mask) | (uint32_t{value} << ((index % 4) * 8));
}

template <std::size_t N>
uint32_t get_field(const VlWide<N>& wide, int lsb, int bits) {
  uint64_t low = wide[lsb / 32];
  uint64_t high = (lsb / 32 + 1 < static_cast<int>(N)) ? wide[lsb / 32 + 1] : 0;
  uint64_t value = ((high << 32) | low) >> (lsb % 32);
  return static_cast<uint32_t>(value & ((bits >= 32) ? 0xFFFFFFFFull : ((1ull << bits) - 1)));
}

// ============================================================================
// Test description
// ============================================================================

struct Desc {
  uint32_t base = 0;
  uint32_t count[4] = {256, 1, 1, 1};
  uint32_t stride[4] = {0, 0, 0, 0};
  int cls = kReserved;
  int rot_step = 0;
  int dest = kAbuf;
  uint32_t land_base = 0;
  uint32_t land_stride[4] = {0, 0, 0, 0};
  bool last = false;
  int item = 0;
};

struct Piece {
  uint32_t addr;
  int nbytes;
  std::vector<uint8_t> data;
  bool last;
  int item;
};

struct ExpectBeat {
  int dest;
  uint32_t land;
  int desc;
};

struct ExpectWeight {
  uint32_t addr;
  int rot;
  int item;
  int desc;
};

struct Config {
  int latency = 150;
  int jitter = 16;
  int ar_ready_pct = 100;
  bool reorder = true;
  int land_ready_pct = 100;
  int wf_consume_pct = 100;
  int write_latency = 60;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int desc_gap_pct = 0;
  int piece_gap_pct = 0;
  bool pieces_before_next_item = false;
};

// ============================================================================
// Checker
// ============================================================================

struct Checker {
  long passed = 0;
  long failed = 0;
  long quiet_failures = 0;
  std::string test;

  bool expect(bool condition, const std::string& what) {
    if (condition) {
      passed++;
    } else {
      failed++;
      if (quiet_failures++ < 12) std::printf("  check failed [%s]: %s\n", test.c_str(), what.c_str());
    }
    return condition;
  }
};

Checker g_check;

// ============================================================================
// Bench: DUT plus port models
// ============================================================================

struct ReadBurst {
  uint64_t serial;
  int id;
  uint32_t addr;
  int len;
  int sent = 0;
  uint64_t ready_at;
  uint8_t resp;
  std::vector<uint8_t> data;
};

struct ReadPort {
  std::deque<ReadBurst> pending;
  bool presenting = false;
  uint64_t present_serial = 0;
  std::set<int> busy_ids;
  int outstanding = 0;
  int weight_outstanding = 0;
  int peak = 0;
  int peak_reserved = 0;
  bool full_mixed = false;
  int rready_low_run = 0;
  bool run_excused = false;
  uint64_t paced = 0;
  uint64_t last_ar = 0;
};

struct WriteBurst {
  uint32_t addr = 0;
  int len = 0;
  int beats = 0;
  uint64_t bytes = 0;
  std::vector<std::pair<uint32_t, uint8_t>> writes;
};

struct PendingB {
  uint64_t at;
  uint8_t resp;
  uint64_t bytes;
  std::vector<std::pair<uint32_t, uint8_t>> writes;
};

class Bench {
 public:
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vgn_dma_tb> top;
  std::mt19937_64 rng;
  Config cfg;
  uint64_t cycle = 0;

  std::vector<uint8_t> mem;
  std::vector<uint8_t> ref;
  ReadPort port[2];
  uint64_t serial = 0;
  std::map<uint32_t, uint8_t> read_errors;
  std::map<uint32_t, uint8_t> write_errors;

  std::deque<WriteBurst> aw_list;
  std::deque<std::pair<std::vector<uint8_t>, uint64_t>> w_orphans;
  std::deque<PendingB> b_queue;
  uint64_t aw_count = 0;
  uint64_t w_complete = 0;
  uint64_t b_bytes = 0;
  uint64_t w_beats = 0;

  std::vector<uint8_t> buffer[2];
  std::vector<int> land_count[2];

  struct Row {
    bool valid = false;
    int rot = 0;
    std::vector<uint8_t> data;
  } rows[kWfRows];
  unsigned wf_rd_seq = 0;
  uint64_t wf_released = 0;
  bool wf_consume = true;

  // stimulus and expectations
  std::vector<Desc> descs;
  std::vector<Piece> pieces;
  size_t next_desc = 0;
  size_t next_piece = 0;
  std::map<std::pair<int, uint32_t>, ExpectBeat> expect_land;
  std::vector<ExpectWeight> expect_weight;
  std::map<uint32_t, int> weight_index;
  std::map<uint32_t, int> read_item;
  std::map<uint32_t, int> beat_reads;
  std::vector<int> res_desc_list;
  std::vector<int> desc_beats_left;
  std::vector<uint64_t> item_write_bytes;
  std::vector<bool> item_read_started;
  int items = 0;
  int res_done_seen = 0;
  int wr_done_seen = 0;
  int last_pieces = 0;
  uint64_t weight_base = 0;

  // collective reads
  struct Flit {
    uint32_t addr;
    uint8_t mask;
    bool last;
  };
  struct CollReq {
    uint32_t base = 0;
    int rows = 0;
    int row_bytes = 0;
    uint32_t stride = 0;
    bool split = false;
  };
  CollReq coll_req;
  bool coll_pending = false;
  bool coll_fired = false;
  uint64_t coll_accept_cycle = 0;
  std::vector<Flit> coll_expect[2];
  size_t coll_got[2] = {0, 0};
  std::map<uint32_t, int> coll_chunk_len;
  std::map<uint32_t, int> coll_chunk_seen;
  uint64_t coll_bursts[2] = {0, 0};
  uint64_t flit_first[2] = {0, 0};
  uint64_t flit_last[2] = {0, 0};
  int flit_ready_pct = 100;
  bool flit_hold[2] = {false, false};
  uint64_t wf_single_total = 0;
  int coll_rows_written = 0;
  int inject_at_row = -1;
  int inject_bits = 0;
  bool injected = false;

  // error and stop state
  bool stopped = false;
  uint64_t stop_cycle = 0;
  int err_seen = 0;
  int err_code = 0;
  uint32_t err_addr = 0;

  // throughput
  uint64_t first_beat[2] = {0, 0};
  uint64_t last_beat[2] = {0, 0};
  uint64_t beats[2] = {0, 0};
  uint64_t first_w = 0;
  uint64_t last_w = 0;
  uint64_t first_desc_cycle = 0;
  uint64_t res_done_cycle = 0;

  Bench(uint64_t seed, const Config& config) : rng(seed), cfg(config) {
    context = std::make_unique<VerilatedContext>();
    const char* args[] = {"test_dma", "+verilator+rand+reset+2"};
    context->commandArgs(2, args);
    context->randSeed(static_cast<int>(seed & 0x7FFFFFFF));
    context->fatalOnError(false);
    top = std::make_unique<Vgn_dma_tb>(context.get());
    mem.resize(kMemBytes);
    for (uint32_t addr = 0; addr < kMemBytes; addr++) mem[addr] = pattern(addr);
    ref = mem;
    for (int dest = 0; dest < 2; dest++) {
      buffer[dest].assign(kBufBytes, 0);
      land_count[dest].assign(kBufBytes / kBeat, 0);
    }
    idle_inputs();
    top->rst_ni = 0;
    for (int index = 0; index < 4; index++) clock();
    top->rst_ni = 1;
    clock();
  }

  bool chance(int percent) { return static_cast<int>(rng() % 100) < percent; }

  void idle_inputs() {
    top->clk_i = 0;
    top->clear_i = 0;
    top->abort_i = 0;
    top->desc_valid_i = 0;
    top->ar_ready_i = 0;
    top->r_valid_i = 0;
    top->aw_ready_i = 0;
    top->w_ready_i = 0;
    top->b_valid_i = 0;
    top->land_ready_i = 0;
    top->wf_wr_ready_i = 0;
    top->wf_rd_seq_i = 0;
    top->wr_valid_i = 0;
    top->coll_valid_i = 0;
    top->flit_ready_i = 0;
  }

  void clock() {
    top->clk_i = 0;
    top->eval();
    context->timeInc(1);
    top->clk_i = 1;
    top->eval();
    context->timeInc(1);
    top->clk_i = 0;
    top->eval();
    cycle++;
  }

  // ==========================================================================
  // Stimulus setup
  // ==========================================================================

  void add_desc(Desc desc) {
    int index = static_cast<int>(descs.size());
    items = std::max(items, desc.item + 1);
    if (static_cast<int>(item_write_bytes.size()) < items) {
      item_write_bytes.resize(items, 0);
      item_read_started.resize(items, false);
    }
    int beats_total = 0;
    for (uint32_t i3 = 0; i3 < desc.count[3]; i3++) {
      for (uint32_t i2 = 0; i2 < desc.count[2]; i2++) {
        for (uint32_t i1 = 0; i1 < desc.count[1]; i1++) {
          uint32_t src = desc.base + i1 * desc.stride[1] + i2 * desc.stride[2] + i3 * desc.stride[3];
          uint32_t dst = desc.land_base + i1 * desc.land_stride[1] + i2 * desc.land_stride[2] +
                         i3 * desc.land_stride[3];
          for (uint32_t offset = 0; offset < desc.count[0]; offset += kBeat) {
            uint32_t beat_addr = src + offset;
            beat_reads[beat_addr] = 0;
            read_item[beat_addr] = desc.item;
            if (desc.cls == kReserved) {
              uint32_t land = (dst + offset) % kBufBytes;
              expect_land[{desc.dest, land}] = ExpectBeat{desc.dest, land, index};
              beats_total++;
            } else if (offset % kBurst == 0) {
              weight_index[beat_addr] = static_cast<int>(expect_weight.size());
              expect_weight.push_back(
                  ExpectWeight{beat_addr, static_cast<int>((i1 * desc.rot_step) % 8), desc.item, index});
            }
          }
        }
      }
    }
    desc_beats_left.push_back(beats_total);
    if (desc.cls == kReserved) {
      res_desc_list.push_back(index);
    }
    descs.push_back(desc);
  }

  void add_pieces(uint32_t base, int total, int item, bool aligned, bool last = true) {
    if (static_cast<int>(item_write_bytes.size()) <= item) {
      items = std::max(items, item + 1);
      item_write_bytes.resize(items, 0);
      item_read_started.resize(items, false);
    }
    uint32_t addr = base;
    int written = 0;
    while (written < total) {
      int nbytes;
      if (aligned) {
        nbytes = kBeat;
      } else {
        static const int kSizes[] = {16, 32, 64, 4, 48};
        nbytes = chance(60) ? kSizes[rng() % 5] : static_cast<int>(1 + rng() % 64);
      }
      nbytes = std::min(nbytes, total - written);
      Piece piece{addr, nbytes, {}, false, item};
      for (int index = 0; index < nbytes; index++) {
        uint8_t value = static_cast<uint8_t>(rng());
        piece.data.push_back(value);
        ref[addr + index] = value;
      }
      pieces.push_back(piece);
      item_write_bytes[item] += nbytes;
      addr += nbytes;
      written += nbytes;
      if (!aligned && chance(8)) addr += 1 + rng() % 200;
    }
    if (!last) return;
    if (!pieces.empty() && pieces.back().item == item) {
      pieces.back().last = true;
    } else {
      pieces.push_back(Piece{base, 0, {}, true, item});
    }
    last_pieces++;
  }

  // count groups of run adjacent pieces of nbytes each, the groups stride bytes apart, the
  // last piece closing the item
  void add_strided(uint32_t base, int nbytes, int run, uint32_t stride, int count, int item) {
    if (static_cast<int>(item_write_bytes.size()) <= item) {
      items = std::max(items, item + 1);
      item_write_bytes.resize(items, 0);
      item_read_started.resize(items, false);
    }
    for (int index = 0; index < count * run; index++) {
      uint32_t addr = base + index / run * stride + index % run * nbytes;
      Piece piece{addr, nbytes, {}, index + 1 == count * run, item};
      for (int byte = 0; byte < nbytes; byte++) {
        uint8_t value = static_cast<uint8_t>(rng());
        piece.data.push_back(value);
        ref[addr + byte] = value;
      }
      pieces.push_back(piece);
      item_write_bytes[item] += nbytes;
    }
    last_pieces++;
  }

  void add_marker(int item) {
    pieces.push_back(Piece{0, 0, {}, true, item});
    last_pieces++;
  }

  // ==========================================================================
  // One cycle: drive, sample handshakes, clock, update models
  // ==========================================================================

  void drive_requests() {
    // descriptors
    bool desc_held = top->desc_valid_i && !desc_fired;
    desc_fired = false;
    top->desc_valid_i = 0;
    if (next_desc < descs.size() && (desc_held || !chance(cfg.desc_gap_pct))) {
      const Desc& desc = descs[next_desc];
      bool gated = false;
      if (cfg.pieces_before_next_item && desc.item > 0) {
        for (size_t index = next_piece; index < pieces.size(); index++) {
          if (pieces[index].item < desc.item) gated = true;
        }
      }
      if (!gated) {
        top->desc_valid_i = 1;
        top->desc_base_i = desc.base;
        uint64_t count = 0;
        uint64_t land_stride = 0;
        for (int dim = 0; dim < 4; dim++) {
          count |= uint64_t{desc.count[dim] & 0xFFFF} << (16 * dim);
          land_stride |= uint64_t{desc.land_stride[dim] & 0xFFFF} << (16 * dim);
          top->desc_stride_i[dim] = desc.stride[dim];
        }
        top->desc_count_i = count;
        top->desc_land_stride_i = land_stride;
        top->desc_cls_i = desc.cls;
        top->desc_rot_step_i = desc.rot_step;
        top->desc_dest_i = desc.dest;
        top->desc_land_base_i = desc.land_base;
        top->desc_last_i = desc.last;
      }
    }

    // pieces
    bool piece_held = top->wr_valid_i && !piece_fired;
    piece_fired = false;
    top->wr_valid_i = 0;
    if (next_piece < pieces.size() && (piece_held || !chance(cfg.piece_gap_pct))) {
      const Piece& piece = pieces[next_piece];
      top->wr_valid_i = 1;
      top->piece_addr_i = piece.addr;
      top->piece_nbytes_i = piece.nbytes;
      top->piece_last_i = piece.last;
      if (!piece_held) {
        for (int index = 0; index < 16; index++) top->piece_data_i[index] = static_cast<uint32_t>(rng());
        for (int index = 0; index < piece.nbytes; index++) set_byte(top->piece_data_i, index, piece.data[index]);
      }
    }

    // collective request, held until taken
    top->coll_valid_i = coll_pending;
    top->coll_base_i = coll_req.base;
    top->coll_rows_i = static_cast<uint16_t>(coll_req.rows);
    top->coll_row_bytes_i = static_cast<uint32_t>(coll_req.row_bytes);
    top->coll_stride_i = coll_req.stride;
    top->coll_split_i = coll_req.split;

    // read data
    for (int p = 0; p < 2; p++) drive_read_port(p);

    // B channel
    top->b_valid_i = 0;
    if (!b_queue.empty() && b_queue.front().at <= cycle) {
      top->b_valid_i = 1;
      top->b_resp_i = b_queue.front().resp;
    }
  }

  void drive_read_port(int p) {
    ReadPort& rp = port[p];
    ReadBurst* chosen = nullptr;
    if (rp.presenting) {
      for (auto& burst : rp.pending) {
        if (burst.serial == rp.present_serial) chosen = &burst;
      }
    } else {
      std::vector<ReadBurst*> eligible;
      std::set<int> seen;
      ReadBurst* started = nullptr;
      for (auto& burst : rp.pending) {
        bool oldest_of_id = !seen.count(burst.id);
        seen.insert(burst.id);
        if (!oldest_of_id || burst.ready_at > cycle) continue;
        if (burst.sent > 0 && !started) started = &burst;
        eligible.push_back(&burst);
      }
      if (!eligible.empty()) {
        if (!cfg.reorder) {
          chosen = started ? started : eligible.front();
        } else if (started && chance(50)) {
          chosen = started;
        } else {
          chosen = eligible[rng() % eligible.size()];
        }
      }
    }
    uint16_t ids = top->r_id_i;
    uint8_t resp = top->r_resp_i;
    uint8_t last = top->r_last_i;
    uint8_t valid = top->r_valid_i;
    VlWide<16>& data = (p == 0) ? top->r_data0_i : top->r_data1_i;
    if (chosen) {
      valid |= (1 << p);
      ids = static_cast<uint16_t>((ids & ~(0x3F << (6 * p))) | (chosen->id << (6 * p)));
      resp = static_cast<uint8_t>((resp & ~(3 << (2 * p))) | (chosen->resp << (2 * p)));
      last = static_cast<uint8_t>((last & ~(1 << p)) | ((chosen->sent == chosen->len) << p));
      for (int index = 0; index < kBeat; index++) set_byte(data, index, chosen->data[chosen->sent * kBeat + index]);
      rp.presenting = true;
      rp.present_serial = chosen->serial;
    } else {
      valid &= ~(1 << p);
    }
    top->r_valid_i = valid;
    top->r_id_i = ids;
    top->r_resp_i = resp;
    top->r_last_i = last;
  }

  void drive_readies() {
    uint8_t ar_ready = 0;
    for (int p = 0; p < 2; p++) {
      if (chance(cfg.ar_ready_pct)) ar_ready |= (1 << p);
    }
    top->ar_ready_i = ar_ready;
    top->aw_ready_i = chance(cfg.aw_ready_pct);
    top->w_ready_i = chance(cfg.w_ready_pct);
    uint8_t land_ready = 0;
    for (int index = 0; index < 4; index++) {
      if (chance(cfg.land_ready_pct)) land_ready |= (1 << index);
    }
    top->land_ready_i = land_ready;
    uint8_t flit_ready = 0;
    for (int stream = 0; stream < 2; stream++) {
      if (!flit_hold[stream] && chance(flit_ready_pct)) flit_ready |= (1 << stream);
    }
    top->flit_ready_i = flit_ready;
    top->wf_rd_seq_i = wf_rd_seq & 0x7F;
    unsigned distance = (top->wf_wr_seq_o - wf_rd_seq) & 0x7F;
    top->wf_wr_ready_i = (cycle % 2 == 0) && distance < kWfRows;
  }

  void step() {
    drive_requests();
    top->eval();
    drive_readies();
    top->eval();

    // sample handshakes before the edge
    bool desc_fire = top->desc_valid_i && top->desc_ready_o;
    bool piece_fire = top->wr_valid_i && top->wr_ready_o;
    bool ar_fire[2];
    bool r_fire[2];
    for (int p = 0; p < 2; p++) {
      ar_fire[p] = ((top->ar_valid_o >> p) & 1) && ((top->ar_ready_i >> p) & 1);
      r_fire[p] = ((top->r_valid_i >> p) & 1) && ((top->r_ready_o >> p) & 1);
    }
    bool aw_fire = top->aw_valid_o && top->aw_ready_i;
    bool w_fire = top->w_valid_o && top->w_ready_i;
    bool b_fire = top->b_valid_i && top->b_ready_o;
    bool wf_fire = top->wf_wr_valid_o && top->wf_wr_ready_i;
    bool land_fire[4];
    for (int index = 0; index < 4; index++) {
      land_fire[index] = ((top->land_valid_o >> index) & 1) && ((top->land_ready_i >> index) & 1);
    }
    bool coll_fire = top->coll_valid_i && top->coll_ready_o;
    bool flit_fire[2];
    for (int stream = 0; stream < 2; stream++) {
      flit_fire[stream] = ((top->flit_valid_o >> stream) & 1) && ((top->flit_ready_i >> stream) & 1);
    }
    bool fifo_write = top->wf_fifo_write_o;
    wf_single_total += top->wf_single_o;

    check_rready();
    for (int p = 0; p < 2; p++) {
      if (ar_fire[p]) on_ar(p);
    }
    for (int p = 0; p < 2; p++) {
      if (r_fire[p]) on_r(p);
      else if (!((top->r_valid_i >> p) & 1)) port[p].presenting = false;
    }
    if (aw_fire) on_aw();
    if (w_fire) on_w();
    if (b_fire) on_b();
    if (wf_fire) on_wf();
    for (int index = 0; index < 4; index++) {
      if (land_fire[index]) on_land(index);
    }
    if (desc_fire) on_desc();
    if (piece_fire) on_piece();
    if (coll_fire) on_coll();
    for (int stream = 0; stream < 2; stream++) {
      if (flit_fire[stream]) on_flit(stream);
    }
    consume_rows();
    int fifo_row = top->wf_fifo_row_o;

    clock();
    if (fifo_write) {
      if (coll_rows_written == inject_at_row && !injected) inject(fifo_row);
      coll_rows_written++;
    }
    if (context->gotError()) {
      g_check.expect(false, "RTL assertion failed at cycle " + std::to_string(cycle));
      context->gotError(false);
    }

    if (top->res_done_o) on_res_done();
    if (top->wr_done_o) on_wr_done();
    if (top->err_valid_o) on_err();
  }

  // ==========================================================================
  // Handshake models
  // ==========================================================================

  void on_desc() {
    const Desc& desc = descs[next_desc];
    if (next_desc == 0) first_desc_cycle = cycle;
    if (!stopped) {
      bool first_of_item = (next_desc == 0) || descs[next_desc - 1].item != desc.item;
      if (first_of_item) {
        uint64_t before = 0;
        for (int item = 0; item < desc.item; item++) before += item_write_bytes[item];
        raw_need[desc.item] = before;
      }
    }
    next_desc++;
    desc_fired = true;
  }

  std::map<int, uint64_t> raw_need;

  void on_piece() {
    next_piece++;
    piece_fired = true;
  }

  bool piece_fired = false;
  bool desc_fired = false;

  void on_ar(int p) {
    ReadPort& rp = port[p];
    int id = (top->ar_id_o >> (6 * p)) & 0x3F;
    uint32_t addr = static_cast<uint32_t>(top->ar_addr_o >> (32 * p));
    uint32_t addr_high = get_field(top->ar_addr_full_o, 64 * p + 32, 32);
    int len = (top->ar_len_o >> (8 * p)) & 0xFF;
    int size = (top->ar_size_o >> (3 * p)) & 7;
    int burst_type = (top->ar_burst_o >> (2 * p)) & 3;
    char where[96];
    std::snprintf(where, sizeof where, "port %d AR addr 0x%08x len %d id %d", p, addr, len, id);
    g_check.expect(addr_high == 0, std::string(where) + ": upper address bits zero");
    g_check.expect(len <= 3 && size == 6 && burst_type == 1, std::string(where) + ": INCR size 6 len<=3");
    g_check.expect(addr % kBeat == 0 && (addr % kBurst) + (len + 1) * kBeat <= kBurst,
                   std::string(where) + ": inside one 256-byte window");
    g_check.expect(((addr >> 8) & 1) == static_cast<uint32_t>(p), std::string(where) + ": address bit 8 picks the port");
    bool weight = weight_index.count(addr) > 0;
    bool coll = coll_chunk_len.count(addr) > 0;
    if (coll) {
      weight = true;
      g_check.expect(id == 0, std::string(where) + ": collective burst uses ARID 0");
      g_check.expect(len == coll_chunk_len[addr], std::string(where) + ": collective burst is one whole chunk");
      coll_chunk_seen[addr]++;
    } else if (weight) {
      g_check.expect(id == 0, std::string(where) + ": weight burst uses ARID 0");
      g_check.expect(len == 3, std::string(where) + ": weight burst is four beats");
    } else {
      g_check.expect(id >= 1 && id <= 63, std::string(where) + ": reserved ARID in 1..63");
      g_check.expect(!rp.busy_ids.count(id), std::string(where) + ": reserved ARID not outstanding");
      rp.busy_ids.insert(id);
    }
    // issue pacing: the requested beats, less two per cycle, stay within one burst of two
    if (cfg.ar_ready_pct == 100) {
      const uint64_t drained = 2 * (cycle - rp.last_ar);
      rp.paced = (rp.paced > drained ? rp.paced - drained : 0) + len + 1;
      rp.last_ar = cycle;
      g_check.expect(rp.paced <= kPaceLimit, std::string(where) + ": requests paced to two beats per cycle");
    }
    rp.outstanding++;
    if (weight) rp.weight_outstanding++;
    int reserved_outstanding = rp.outstanding - rp.weight_outstanding;
    rp.peak = std::max(rp.peak, rp.outstanding);
    rp.peak_reserved = std::max(rp.peak_reserved, reserved_outstanding);
    if (rp.outstanding == kMaxOutstanding && rp.weight_outstanding > 0 && reserved_outstanding > 0) {
      rp.full_mixed = true;
    }
    g_check.expect(rp.outstanding <= kMaxOutstanding, std::string(where) + ": at most 64 outstanding");

    // fetch once and read-after-write
    for (int beat = 0; beat <= len; beat++) {
      auto found = beat_reads.find(addr + beat * kBeat);
      if (g_check.expect(found != beat_reads.end(), std::string(where) + ": beat was requested by a descriptor")) {
        found->second++;
      }
    }
    auto item_found = read_item.find(addr);
    if (item_found != read_item.end()) {
      int item = item_found->second;
      if (!item_read_started[item]) {
        item_read_started[item] = true;
        g_check.expect(b_bytes >= raw_need[item],
                       "item " + std::to_string(item) + " read before B of earlier writes");
      }
      // reserved reads of the same work item that precede this weight descriptor
      bool reserved_pending = false;
      if (weight) {
        int desc_index = expect_weight[weight_index[addr]].desc;
        for (int earlier = 0; earlier < desc_index; earlier++) {
          if (descs[earlier].item == item && descs[earlier].cls == kReserved && desc_beats_left[earlier] > 0) {
            reserved_pending = true;
          }
        }
      }
      if (reserved_pending) {
        uint64_t seq = weight_base + weight_index[addr];
        g_check.expect(seq < wf_released + kWfRows,
                       "hold rule: weight burst beyond free rows issued before reserved reads landed");
      }
    }

    ReadBurst burst;
    burst.serial = serial++;
    burst.id = id;
    burst.addr = addr;
    burst.len = len;
    burst.ready_at = cycle + cfg.latency + (cfg.jitter ? rng() % cfg.jitter : 0);
    burst.resp = read_errors.count(addr) ? read_errors[addr] : 0;
    uint64_t end = uint64_t{addr} + (len + 1) * kBeat;
    if (g_check.expect(end <= kMemBytes, std::string(where) + ": inside the modelled memory")) {
      burst.data.assign(mem.begin() + addr, mem.begin() + end);
    } else {
      burst.data.assign((len + 1) * kBeat, 0);
    }
    rp.pending.push_back(burst);
  }

  int reserved_while_full = 0;

  void on_r(int p) {
    ReadPort& rp = port[p];
    if (((top->r_id_i >> (6 * p)) & 0x3F) != 0) {
      int rows_held = 0;
      for (auto& row : rows) rows_held += row.valid;
      if (rows_held == kWfRows) reserved_while_full++;
    }
    for (auto it = rp.pending.begin(); it != rp.pending.end(); ++it) {
      if (it->serial != rp.present_serial) continue;
      it->sent++;
      if (it->sent > it->len) {
        if (it->id != 0) rp.busy_ids.erase(it->id);
        if (it->id == 0) rp.weight_outstanding--;
        rp.outstanding--;
        rp.pending.erase(it);
      }
      break;
    }
    rp.presenting = false;
    if (beats[p] == 0) first_beat[p] = cycle;
    last_beat[p] = cycle;
    beats[p]++;
  }

  void on_aw() {
    uint64_t addr = top->aw_addr_o;
    int len = top->aw_len_o;
    char where[80];
    std::snprintf(where, sizeof where, "AW addr 0x%08llx len %d", static_cast<unsigned long long>(addr), len);
    g_check.expect(top->aw_id_o == 0 && top->aw_size_o == 6 && top->aw_burst_o == 1 && len <= 3,
                   std::string(where) + ": AWID 0, INCR, size 6, len<=3");
    g_check.expect(addr % kBeat == 0 && (addr % kBurst) + (len + 1) * kBeat <= kBurst,
                   std::string(where) + ": inside one 256-byte window");
    WriteBurst burst;
    burst.addr = static_cast<uint32_t>(addr);
    burst.len = len;
    aw_list.push_back(burst);
    aw_count++;
    drain_orphans();
  }

  void on_w() {
    std::vector<uint8_t> beat(kBeat + 8);
    for (int index = 0; index < kBeat; index++) beat[index] = get_byte(top->w_data_o, index);
    uint64_t strb = top->w_strb_o;
    std::memcpy(&beat[kBeat], &strb, 8);
    w_orphans.push_back({beat, top->w_last_o});
    if (w_beats == 0) first_w = cycle;
    last_w = cycle;
    w_beats++;
    drain_orphans();
  }

  void drain_orphans() {
    while (!w_orphans.empty()) {
      WriteBurst* target = nullptr;
      for (auto& burst : aw_list) {
        if (burst.beats <= burst.len) {
          target = &burst;
          break;
        }
      }
      if (!target) return;
      auto [beat, last] = w_orphans.front();
      w_orphans.pop_front();
      uint64_t strb;
      std::memcpy(&strb, &beat[kBeat], 8);
      g_check.expect(strb != 0, "W beat has at least one strobe");
      uint32_t base = target->addr + target->beats * kBeat;
      for (int index = 0; index < kBeat; index++) {
        if ((strb >> index) & 1) {
          target->writes.push_back({base + index, beat[index]});
          target->bytes++;
        }
      }
      g_check.expect(last == (target->beats == target->len), "WLAST marks exactly the last beat");
      target->beats++;
      if (target->beats > target->len) {
        // the write becomes visible only with its B, the latest the protocol allows
        uint8_t resp = write_errors.count(target->addr) ? write_errors[target->addr] : 0;
        b_queue.push_back(PendingB{cycle + cfg.write_latency, resp, target->bytes, target->writes});
        w_complete++;
        while (!aw_list.empty() && aw_list.front().beats > aw_list.front().len) aw_list.pop_front();
      }
    }
  }

  void on_b() {
    for (auto& [addr, value] : b_queue.front().writes) mem[addr] = value;
    b_bytes += b_queue.front().bytes;
    b_queue.pop_front();
  }

  void on_wf() {
    unsigned seq = top->wf_wr_seq_o;
    unsigned distance = (seq - wf_rd_seq) & 0x7F;
    g_check.expect(distance < kWfRows, "weight write only to a free row");
    Row& row = rows[seq % kWfRows];
    g_check.expect(!row.valid, "weight row not overwritten");
    row.valid = true;
    row.rot = top->wf_wr_rot_o;
    row.data.resize(kBurst);
    for (int index = 0; index < kBurst; index++) row.data[index] = get_byte(top->wf_wr_data_o, index);
  }

  void consume_rows() {
    Row& row = rows[wf_rd_seq % kWfRows];
    if (!wf_consume || !row.valid || !chance(cfg.wf_consume_pct)) return;
    uint64_t index = wf_released - weight_base;
    if (g_check.expect(index < expect_weight.size(), "weight row expected")) {
      const ExpectWeight& want = expect_weight[index];
      bool same = std::equal(row.data.begin(), row.data.end(), mem.begin() + want.addr);
      char where[96];
      std::snprintf(where, sizeof where, "weight burst %llu at 0x%08x", static_cast<unsigned long long>(index),
                    want.addr);
      g_check.expect(same, std::string(where) + ": data in issue order");
      g_check.expect(row.rot == want.rot, std::string(where) + ": rotation tag");
    }
    row.valid = false;
    wf_rd_seq = (wf_rd_seq + 1) & 0x7F;
    wf_released++;
  }

  void on_land(int index) {
    int dest = index / 2;
    uint32_t row = (top->land_row_o >> (8 * index)) & 0xFF;
    uint32_t banks = (top->land_banks_o >> (8 * index)) & 0xFF;
    uint32_t lanes = get_field(top->land_lanes_o, 32 * index, 32);
    g_check.expect(((top->land_write_o >> index) & 1) == 1, "landing request is a write");
    int low = -1;
    for (int bank = 0; bank < 8; bank++) {
      if ((banks >> bank) & 1) {
        low = bank;
        break;
      }
    }
    bool shape = low >= 0 && low % 2 == 0 && banks == (3u << low) && lanes == (0xFFu << (4 * low));
    g_check.expect(shape, "landing touches two adjacent banks with all their lanes");
    if (!shape) return;
    const VlWide<64>& wdata = (index == 0)   ? top->land_wdata0_o
                              : (index == 1) ? top->land_wdata1_o
                              : (index == 2) ? top->land_wdata2_o
                                             : top->land_wdata3_o;
    uint32_t land = row * 256 + low * 32;
    for (int byte = 0; byte < kBeat; byte++) buffer[dest][land + byte] = get_byte(wdata, low * 32 + byte);
    land_count[dest][land / kBeat]++;
    auto found = expect_land.find({dest, land});
    if (g_check.expect(found != expect_land.end(), "landing address was requested")) {
      desc_beats_left[found->second.desc]--;
    }
  }

  void on_res_done() {
    if (g_check.expect(res_done_seen < static_cast<int>(res_desc_list.size()), "res_done has a descriptor")) {
      int desc = res_desc_list[res_done_seen];
      g_check.expect(desc_beats_left[desc] == 0,
                     "res_done " + std::to_string(res_done_seen) + " after every beat landed");
    }
    res_done_seen++;
    res_done_cycle = cycle;
  }

  void on_wr_done() {
    uint64_t need = 0;
    for (int item = 0; item < static_cast<int>(item_write_bytes.size()) && item <= wr_done_seen; item++) {
      need += item_write_bytes[item];
    }
    g_check.expect(b_bytes >= need, "wr_done " + std::to_string(wr_done_seen) + " after B of its writes");
    wr_done_seen++;
  }

  void on_err() {
    err_seen++;
    err_code = top->err_code_o;
    err_addr = top->err_addr_o;
    if (!stopped) {
      stopped = true;
      stop_cycle = cycle;
    }
  }

  void check_rready() {
    for (int p = 0; p < 2; p++) {
      ReadPort& rp = port[p];
      bool valid = (top->r_valid_i >> p) & 1;
      bool ready = (top->r_ready_o >> p) & 1;
      bool weight = ((top->r_id_i >> (6 * p)) & 0x3F) == 0;
      if (stopped && cycle > stop_cycle + kDiscardSettle) {
        g_check.expect(ready, "RREADY high in discard mode");
      }
      if (!valid || ready) {
        rp.rready_low_run = 0;
        rp.run_excused = false;
        continue;
      }
      rp.rready_low_run++;
      if (weight) {
        int rows_held = 0;
        for (auto& row : rows) rows_held += row.valid;
        if (!wf_consume || cfg.wf_consume_pct < 100 || rows_held >= kWfRows - 8) rp.run_excused = true;
        if (top->wf_coll_o) rp.run_excused = true;
        if (rp.rready_low_run == kRreadyRun && !rp.run_excused) {
          g_check.expect(false, "RREADY low on a weight beat while the weight FIFO had room");
        }
      } else {
        if (top->land_ready_i != 0xF) rp.run_excused = true;
        if (rp.rready_low_run == kReservedWait && !rp.run_excused) {
          g_check.expect(false, "RREADY low on a reserved beat with every landing port ready");
        }
      }
    }
  }

  // ==========================================================================
  // Collective reads
  // ==========================================================================

  // The model of the specification: chunks in row order, each one burst on the port of its bit 8,
  // and with split the chunks of bit 8 equal to s on stream s.
  void add_coll(const CollReq& req) {
    coll_req = req;
    coll_pending = true;
    for (int stream = 0; stream < 2; stream++) {
      coll_expect[stream].clear();
      coll_got[stream] = 0;
      coll_bursts[stream] = 0;
      flit_first[stream] = flit_last[stream] = 0;
    }
    coll_chunk_len.clear();
    coll_chunk_seen.clear();
    for (int row = 0; row < req.rows; row++) {
      uint32_t row_addr = req.base + static_cast<uint32_t>(row) * req.stride;
      uint32_t row_end = row_addr + static_cast<uint32_t>(req.row_bytes);
      uint32_t addr = row_addr;
      while (addr < row_end) {
        uint32_t chunk_end = std::min(row_end, (addr & ~uint32_t{kBurst - 1}) + kBurst);
        int beats = static_cast<int>((chunk_end - addr + kBeat - 1) / kBeat);
        int port = (addr >> 8) & 1;
        int stream = req.split ? port : 0;
        coll_chunk_len[addr] = beats - 1;
        coll_bursts[port]++;
        for (int beat = 0; beat < beats; beat++) {
          uint32_t beat_addr = addr + static_cast<uint32_t>(beat * kBeat);
          uint32_t lanes = std::min<uint32_t>(8, (chunk_end - beat_addr) / 8);
          uint8_t mask = lanes == 8 ? 0xFF : static_cast<uint8_t>((1u << lanes) - 1);
          coll_expect[stream].push_back(Flit{beat_addr, mask, false});
          beat_reads[beat_addr] = 0;
        }
        addr = chunk_end;
      }
    }
    for (auto& list : coll_expect) {
      if (!list.empty()) list.back().last = true;
    }
  }

  void on_coll() {
    coll_pending = false;
    coll_accept_cycle = cycle;
  }

  void on_flit(int stream) {
    size_t index = coll_got[stream]++;
    char where[80];
    std::snprintf(where, sizeof where, "stream %d flit %zu", stream, index);
    if (!g_check.expect(index < coll_expect[stream].size(), std::string(where) + ": inside the stream")) return;
    const Flit& want = coll_expect[stream][index];
    const VlWide<16>& data = stream == 0 ? top->flit_data0_o : top->flit_data1_o;
    uint8_t mask = (top->flit_mask_o >> (8 * stream)) & 0xFF;
    bool last = (top->flit_last_o >> stream) & 1;
    bool other = (top->flit_other_o >> stream) & 1;
    int bad = 0;
    for (int byte = 0; byte < kBeat; byte++) {
      if (((want.mask >> (byte / 8)) & 1) && get_byte(data, byte) != mem[want.addr + byte]) bad++;
    }
    g_check.expect(bad == 0, std::string(where) + ": data of its beat in stream order");
    g_check.expect(mask == want.mask, std::string(where) + ": lane mask");
    g_check.expect(last == want.last, std::string(where) + ": last on the final flit only");
    g_check.expect(!other, std::string(where) + ": op, epoch, stream and poison zero");
    if (index == 0) flit_first[stream] = cycle;
    flit_last[stream] = cycle;
  }

  void inject(int row) {
    injected = true;
    const std::string path = "TOP.gn_dma_tb.u_wfifo.gen_macro[0].u_data.mem";
    bool ok = flip_stored_bit(path, static_cast<unsigned>(row), 5);
    if (inject_bits > 1) ok = flip_stored_bit(path, static_cast<unsigned>(row), 40) && ok;
    g_check.expect(ok, "bit error injected into weight FIFO row " + std::to_string(row));
  }

  bool coll_done() {
    return !coll_pending && coll_got[0] >= coll_expect[0].size() && coll_got[1] >= coll_expect[1].size() &&
           top->drained_o && !top->wf_coll_o;
  }

  void coll_checks(const std::string& what) {
    for (int stream = 0; stream < 2; stream++) {
      g_check.expect(coll_got[stream] == coll_expect[stream].size(),
                     what + ": stream " + std::to_string(stream) + " delivered every flit once");
    }
    int wrong = 0;
    for (auto& [addr, len] : coll_chunk_len) {
      auto found = coll_chunk_seen.find(addr);
      if (found == coll_chunk_seen.end() || found->second != 1) wrong++;
    }
    g_check.expect(wrong == 0, what + ": every chunk read as exactly one burst (" + std::to_string(wrong) + " not)");
    int beats_wrong = 0;
    for (auto& [addr, count] : beat_reads) {
      if (count != 1) beats_wrong++;
    }
    g_check.expect(beats_wrong == 0, what + ": every beat read exactly once (" + std::to_string(beats_wrong) + " not)");
  }

  // ==========================================================================
  // Control helpers
  // ==========================================================================

  void abort() {
    top->abort_i = 1;
    step();
    top->abort_i = 0;
    if (!stopped) {
      stopped = true;
      stop_cycle = cycle;
    }
  }

  bool stimulus_done() const { return next_desc >= descs.size() && next_piece >= pieces.size(); }

  bool all_done() {
    return stimulus_done() && top->drained_o && wf_released - weight_base == expect_weight.size() &&
           res_done_seen == static_cast<int>(res_desc_list.size()) && wr_done_seen == last_pieces &&
           b_queue.empty();
  }

  bool run_until(const std::function<bool()>& done, uint64_t budget, const std::string& what) {
    uint64_t start = cycle;
    while (!done()) {
      if (cycle - start >= budget) {
        g_check.expect(false, "cycle watchdog expired waiting for " + what);
        return false;
      }
      step();
    }
    return true;
  }

  void clear_engine() {
    g_check.expect(top->drained_o, "drained before clear");
    top->clear_i = 1;
    step();
    top->clear_i = 0;
    for (auto& row : rows) row.valid = false;
    wf_rd_seq = 0;
    weight_base = wf_released = 0;
    stopped = false;
  }

  // pieces and descriptors of a new phase after a drain
  void reset_expectations() {
    descs.clear();
    pieces.clear();
    next_desc = next_piece = 0;
    expect_land.clear();
    expect_weight.clear();
    weight_index.clear();
    read_item.clear();
    beat_reads.clear();
    res_desc_list.clear();
    desc_beats_left.clear();
    item_write_bytes.clear();
    item_read_started.clear();
    raw_need.clear();
    coll_chunk_len.clear();
    coll_chunk_seen.clear();
    for (auto& list : coll_expect) list.clear();
    coll_got[0] = coll_got[1] = 0;
    items = 0;
    res_done_seen = wr_done_seen = last_pieces = 0;
    b_bytes = 0;
    for (int dest = 0; dest < 2; dest++) land_count[dest].assign(kBufBytes / kBeat, 0);
  }

  void final_checks(bool fetch_once) {
    for (auto& [key, want] : expect_land) {
      int dest = key.first;
      uint32_t land = key.second;
      int count = land_count[dest][land / kBeat];
      char where[64];
      std::snprintf(where, sizeof where, "buffer %d landing 0x%04x", dest, land);
      g_check.expect(count == 1, std::string(where) + ": landed exactly once");
    }
    int stray = 0;
    for (int dest = 0; dest < 2; dest++) {
      for (int slot = 0; slot < kBufBytes / kBeat; slot++) {
        if (land_count[dest][slot] && !expect_land.count({dest, static_cast<uint32_t>(slot * kBeat)})) stray++;
      }
    }
    g_check.expect(stray == 0, "no landing outside the descriptors");
    int data_bad = 0;
    for (size_t index = 0; index < descs.size(); index++) {
      const Desc& desc = descs[index];
      if (desc.cls != kReserved) continue;
      for (uint32_t i3 = 0; i3 < desc.count[3]; i3++) {
        for (uint32_t i2 = 0; i2 < desc.count[2]; i2++) {
          for (uint32_t i1 = 0; i1 < desc.count[1]; i1++) {
            uint32_t src = desc.base + i1 * desc.stride[1] + i2 * desc.stride[2] + i3 * desc.stride[3];
            uint32_t dst = desc.land_base + i1 * desc.land_stride[1] + i2 * desc.land_stride[2] +
                           i3 * desc.land_stride[3];
            for (uint32_t offset = 0; offset < desc.count[0]; offset++) {
              if (buffer[desc.dest][(dst + offset) % kBufBytes] != ref[src + offset]) data_bad++;
            }
          }
        }
      }
    }
    g_check.expect(data_bad == 0, "every landed byte matches memory (" + std::to_string(data_bad) + " wrong)");
    if (fetch_once) {
      int wrong = 0;
      for (auto& [addr, count] : beat_reads) {
        if (count != 1) wrong++;
      }
      g_check.expect(wrong == 0, "every requested beat read exactly once (" + std::to_string(wrong) + " not)");
    }
    int mem_bad = 0;
    for (uint32_t addr = 0; addr < kMemBytes; addr++) {
      if (mem[addr] != ref[addr]) mem_bad++;
    }
    g_check.expect(mem_bad == 0, "HBM contents match the written pieces (" + std::to_string(mem_bad) + " wrong)");
    g_check.expect(aw_count == w_complete && w_orphans.empty(), "every AW got exactly its W beats");
    g_check.expect(res_done_seen == static_cast<int>(res_desc_list.size()), "one res_done per reserved descriptor");
    g_check.expect(wr_done_seen == last_pieces, "one wr_done per last piece");
  }
};

// ============================================================================
// Descriptor builders
// ============================================================================

Desc reserved(uint32_t base, uint32_t run, uint32_t rows, uint32_t stride, int dest, uint32_t land, int item,
              bool last = false) {
  Desc desc;
  desc.base = base;
  desc.count[0] = run;
  desc.count[1] = rows;
  desc.stride[1] = stride;
  desc.cls = kReserved;
  desc.dest = dest;
  desc.land_base = land;
  desc.land_stride[1] = run;
  desc.item = item;
  desc.last = last;
  return desc;
}

// panels of G x 256-byte bursts, K steps, tiles, rot step 8/G
Desc weights(uint32_t base, int panels, int steps, int tiles, int item, bool last) {
  Desc desc;
  desc.base = base;
  desc.count[0] = kBurst;
  desc.count[1] = panels;
  desc.count[2] = steps;
  desc.count[3] = tiles;
  desc.stride[1] = steps * kBurst;
  desc.stride[2] = kBurst;
  desc.stride[3] = panels * steps * kBurst;
  desc.cls = kWeight;
  desc.rot_step = (8 / panels) % 8;
  desc.item = item;
  desc.last = last;
  return desc;
}

using TestFn = std::function<void()>;

uint64_t g_seed = 1;

// ============================================================================
// Tests
// ============================================================================

void test_reserved_landing() {
  Config cfg;
  cfg.latency = 40;
  cfg.jitter = 120;
  cfg.land_ready_pct = 70;
  cfg.ar_ready_pct = 80;
  cfg.desc_gap_pct = 30;
  Bench bench(g_seed++, cfg);
  bench.add_desc(reserved(0x10000, 512, 8, 4096, kAbuf, 0x0000, 0));
  bench.add_desc(reserved(0x20040, 192, 16, 640, kAccbuf, 0x1000, 0));
  Desc four_d = reserved(0x40000, 64, 3, 0x100, kAbuf, 0x2000, 0, true);
  four_d.count[2] = 4;
  four_d.stride[2] = 0x1000;
  four_d.land_stride[2] = 3 * 64;
  four_d.count[3] = 2;
  four_d.stride[3] = 0x10000;
  four_d.land_stride[3] = 12 * 64;
  bench.add_desc(four_d);
  bench.add_desc(reserved(0x80000, 256, 32, 256, kAccbuf, 0x8000, 1, true));
  bench.run_until([&] { return bench.all_done(); }, 40000, "reserved landing");
  bench.final_checks(true);
  g_check.expect(bench.err_seen == 0, "no error reported");
}

void test_weight_stream() {
  Config cfg;
  cfg.latency = 100;
  cfg.jitter = 60;
  cfg.wf_consume_pct = 30;
  cfg.desc_gap_pct = 20;
  Bench bench(g_seed++, cfg);
  bench.add_desc(weights(0x100000, 4, 24, 2, 0, false));
  bench.add_desc(weights(0x200000, 2, 16, 1, 0, false));
  bench.add_desc(weights(0x300000, 1, 40, 1, 0, true));
  uint64_t start = bench.cycle;
  bool stalled = false;
  bench.run_until(
      [&] {
        // one long consumer stall with the FIFO full
        if (!stalled && bench.cycle - start == 600) {
          bench.wf_consume = false;
          stalled = true;
        }
        if (stalled && bench.cycle - start == 2600) bench.wf_consume = true;
        return bench.all_done();
      },
      60000, "weight stream");
  bench.final_checks(true);
  g_check.expect(bench.err_seen == 0, "no error reported");
}

void test_mixed_outstanding() {
  Config cfg;
  cfg.latency = 200;
  cfg.jitter = 40;
  cfg.wf_consume_pct = 60;
  Bench bench(g_seed++, cfg);
  // 32 KB of activations needs every reserved ID on both ports
  bench.add_desc(reserved(0x400000, 4096, 8, 4096, kAbuf, 0x0000, 0));
  bench.add_desc(reserved(0x480000, 256, 32, 256, kAccbuf, 0x0000, 0));
  bench.add_desc(weights(0x500000, 4, 48, 2, 0, true));
  bench.add_desc(reserved(0x600000, 256, 64, 256, kAbuf, 0x8000, 1));
  bench.add_desc(weights(0x700000, 2, 64, 1, 1, true));
  bench.run_until([&] { return bench.all_done(); }, 80000, "mixed classes");
  bench.final_checks(true);
  for (int p = 0; p < 2; p++) {
    const ReadPort& rp = bench.port[p];
    std::printf("  port %d: peak %d outstanding, %d reserved, full with both classes: %s\n", p, rp.peak,
                rp.peak_reserved, rp.full_mixed ? "yes" : "no");
    g_check.expect(rp.peak == kMaxOutstanding, "port " + std::to_string(p) + " reached 64 outstanding");
    g_check.expect(rp.peak_reserved == kMaxOutstanding - 1, "port " + std::to_string(p) + " used all 63 IDs");
    g_check.expect(rp.full_mixed, "port " + std::to_string(p) + " held 64 bursts of both classes at once");
  }
  g_check.expect(bench.err_seen == 0, "no error reported");
}

// activations in two chunks, each followed by the weights that use it
void test_chunked_hold() {
  Config cfg;
  cfg.latency = 180;
  cfg.jitter = 40;
  cfg.wf_consume_pct = 40;
  cfg.land_ready_pct = 90;
  Bench bench(g_seed++, cfg);
  bench.add_desc(reserved(0x400000, 4096, 4, 4096, kAbuf, 0x0000, 0));
  bench.add_desc(weights(0x500000, 4, 40, 1, 0, false));
  bench.add_desc(reserved(0x440000, 4096, 4, 4096, kAbuf, 0x4000, 0));
  bench.add_desc(weights(0x540000, 4, 40, 1, 0, true));
  bench.run_until([&] { return bench.all_done(); }, 60000, "chunked activations");
  bench.final_checks(true);
  g_check.expect(bench.err_seen == 0, "no error reported");
}

// reserved beats keep landing while weight beats wait for a full FIFO
void test_reserved_past_blocked_weight() {
  Config cfg;
  cfg.latency = 100;
  cfg.jitter = 200;
  Bench bench(g_seed++, cfg);
  bench.wf_consume = false;
  bench.add_desc(reserved(0x400000, 4096, 1, 0, kAbuf, 0x0000, 0));
  bench.add_desc(weights(0x500000, 4, 25, 1, 0, false));
  bench.add_desc(reserved(0x440000, 4096, 4, 4096, kAbuf, 0x4000, 0));
  bench.add_desc(weights(0x540000, 4, 2, 1, 0, true));
  for (int cycles = 0; cycles < 3000; cycles++) bench.step();
  int rows_held = 0;
  for (auto& row : bench.rows) rows_held += row.valid;
  g_check.expect(rows_held == kWfRows, "weight FIFO full during the stall");
  std::printf("  reserved beats taken with the weight FIFO full: %d\n", bench.reserved_while_full);
  g_check.expect(bench.reserved_while_full > 0, "reserved beats taken while weight beats waited");
  bench.wf_consume = true;
  bench.run_until([&] { return bench.all_done(); }, 20000, "stream after the stall");
  bench.final_checks(true);
  g_check.expect(bench.err_seen == 0, "no error reported");
}

void test_write_coalesce() {
  Config cfg;
  cfg.aw_ready_pct = 70;
  cfg.w_ready_pct = 70;
  cfg.piece_gap_pct = 30;
  cfg.write_latency = 60;
  Bench bench(g_seed++, cfg);
  bench.add_pieces(0x900000, 3000, 0, false);
  bench.add_pieces(0x910010, 777, 1, false);
  bench.add_marker(2);
  bench.add_pieces(0x920000, 2048, 3, true);
  bench.run_until([&] { return bench.all_done(); }, 40000, "write coalescing");
  bench.final_checks(true);
  g_check.expect(bench.err_seen == 0, "no error reported");
}

void test_read_after_write() {
  Config cfg;
  cfg.latency = 20;
  cfg.jitter = 4;
  cfg.write_latency = 200;
  cfg.pieces_before_next_item = true;
  Bench bench(g_seed++, cfg);
  bench.add_pieces(0xA00000, 4096, 0, true);
  bench.add_desc(reserved(0xB00000, 256, 2, 256, kAbuf, 0x0000, 0, true));
  bench.add_desc(reserved(0xA00000, 4096, 1, 0, kAccbuf, 0x0000, 1, true));
  bench.run_until([&] { return bench.all_done(); }, 40000, "read after write");
  bench.final_checks(true);
  g_check.expect(bench.err_seen == 0, "no error reported");
}

// a partial beat with no last piece behind it must not hold back the next item's reads
void test_flush_on_hold() {
  Config cfg;
  cfg.latency = 30;
  cfg.jitter = 8;
  cfg.write_latency = 120;
  cfg.pieces_before_next_item = true;
  Bench bench(g_seed++, cfg);
  bench.add_pieces(0xA00000, 1000, 0, false, false);
  bench.add_desc(reserved(0xA00000, 1024, 1, 0, kAccbuf, 0x0000, 1, true));
  bench.run_until([&] { return bench.all_done(); }, 20000, "reads behind a partial beat");
  bench.final_checks(true);
  g_check.expect(bench.err_seen == 0, "no error reported");
}

void clean_item(Bench& bench, const std::string& what) {
  int errors_before = bench.err_seen;
  bench.reset_expectations();
  bench.add_desc(reserved(0xC00000, 1024, 4, 1024, kAbuf, 0x4000, 0));
  bench.add_desc(weights(0xD00000, 2, 8, 1, 0, true));
  bench.add_pieces(0xE00000, 640, 0, false);
  bench.run_until([&] { return bench.all_done(); }, 20000, what);
  bench.final_checks(true);
  g_check.expect(bench.err_seen == errors_before, what + ": no error");
}

void test_read_error_fifo_full() {
  Config cfg;
  cfg.latency = 150;
  cfg.jitter = 20;
  Bench bench(g_seed++, cfg);
  bench.wf_consume = false;
  bench.add_desc(reserved(0x400000, 4096, 4, 4096, kAbuf, 0x0000, 0));
  bench.add_desc(weights(0x500000, 4, 64, 2, 0, true));
  // burst 100 in stream order: step 25 of panel 0
  uint32_t bad = 0x500000 + 25 * kBurst;
  bench.read_errors[bad] = 2;
  bench.add_pieces(0xF00000, 4096, 0, true);
  for (int cycles = 0; cycles < 3000; cycles++) bench.step();
  g_check.expect(bench.wf_released == 0 && bench.rows[kWfRows - 1].valid, "weight FIFO full before the error");

  // the consumer trickles until the error, then stops as a failed item does
  bench.wf_consume = true;
  bench.cfg.wf_consume_pct = 3;
  bench.run_until([&] { return bench.err_seen > 0; }, 20000, "SLVERR with the FIFO full");
  bench.wf_consume = false;
  int rows_held = 0;
  for (auto& row : bench.rows) rows_held += row.valid;
  g_check.expect(rows_held >= kWfRows - 4, "weight FIFO nearly full when the error came");
  g_check.expect(bench.port[0].outstanding + bench.port[1].outstanding >= 100, "reads in flight at the error");
  g_check.expect(bench.err_code == 0x01, "read SLVERR reports code 0x01");
  g_check.expect(bench.err_addr == bad, "read error reports the burst address");
  bench.run_until([&] { return static_cast<bool>(bench.top->drained_o) && bench.b_queue.empty(); }, 4000,
                  "drain after read error");
  g_check.expect(bench.port[0].pending.empty() && bench.port[1].pending.empty(), "every read returned in discard");
  g_check.expect(bench.aw_count == bench.w_complete && bench.w_orphans.empty(),
                 "every started write burst got its W beats");
  for (int cycles = 0; cycles < 20; cycles++) bench.step();
  g_check.expect(bench.err_seen == 1, "exactly one error pulse");
  bench.clear_engine();
  bench.wf_consume = true;
  bench.cfg.wf_consume_pct = 100;
  bench.ref = bench.mem;
  clean_item(bench, "clean item after read error");
}

void test_reserved_decerr() {
  Config cfg;
  cfg.latency = 60;
  cfg.jitter = 60;
  Bench bench(g_seed++, cfg);
  bench.add_desc(reserved(0x400000, 1024, 16, 1024, kAccbuf, 0x0000, 0));
  bench.add_desc(weights(0x500000, 2, 32, 1, 0, true));
  uint32_t bad = 0x400000 + 5 * 1024 + 256;
  bench.read_errors[bad] = 3;
  bench.run_until([&] { return bench.err_seen > 0; }, 20000, "DECERR on a reserved burst");
  g_check.expect(bench.err_code == 0x02, "read DECERR reports code 0x02");
  g_check.expect(bench.err_addr == bad, "read DECERR reports the burst address");
  bench.run_until([&] { return static_cast<bool>(bench.top->drained_o); }, 4000, "drain after DECERR");
  g_check.expect(bench.top->desc_ready_o, "descriptors are taken and dropped while stopped");
  bench.clear_engine();
  clean_item(bench, "clean item after DECERR");
}

void test_write_error() {
  Config cfg;
  cfg.w_ready_pct = 80;
  Bench bench(g_seed++, cfg);
  bench.add_pieces(0x900000, 16384, 0, true);
  uint32_t bad = 0x900000 + 40 * kBurst;
  bench.write_errors[bad] = 2;
  bench.write_errors[bad + 2 * kBurst] = 3;
  bench.run_until([&] { return bench.err_seen > 0; }, 20000, "write SLVERR");
  g_check.expect(bench.err_code == 0x03, "write SLVERR reports code 0x03");
  g_check.expect(bench.err_addr == bad, "write error reports the burst address");
  bench.run_until([&] { return static_cast<bool>(bench.top->drained_o) && bench.b_queue.empty(); }, 4000,
                  "drain after write error");
  g_check.expect(bench.aw_count == bench.w_complete && bench.w_orphans.empty(),
                 "every AW got its W beats after the error");
  g_check.expect(bench.err_seen == 1, "a later error response raises no second report");
  bench.clear_engine();
  bench.ref = bench.mem;
  clean_item(bench, "clean item after write error");
}

void test_abort_mid_traffic() {
  Config cfg;
  cfg.ar_ready_pct = 70;
  cfg.latency = 120;
  cfg.jitter = 50;
  cfg.wf_consume_pct = 50;
  cfg.land_ready_pct = 80;
  cfg.w_ready_pct = 60;
  Bench bench(g_seed++, cfg);
  bench.add_desc(reserved(0x400000, 4096, 8, 4096, kAbuf, 0x0000, 0));
  bench.add_desc(weights(0x500000, 4, 64, 2, 0, true));
  bench.add_pieces(0xF00000, 8192, 0, false);
  for (int cycles = 0; cycles < 700; cycles++) bench.step();
  bench.abort();
  bench.run_until([&] { return static_cast<bool>(bench.top->drained_o) && bench.b_queue.empty(); }, 4000,
                  "drain after abort");
  g_check.expect(bench.err_seen == 0, "abort reports no error");
  g_check.expect(bench.port[0].pending.empty() && bench.port[1].pending.empty(), "every read returned in discard");
  g_check.expect(bench.aw_count == bench.w_complete && bench.w_orphans.empty(),
                 "every AW got its W beats after abort");
  bench.clear_engine();
  bench.ref = bench.mem;
  clean_item(bench, "clean item after abort");
}

void test_reset_mid_traffic() {
  Config cfg;
  cfg.latency = 100;
  cfg.jitter = 40;
  Bench bench(g_seed++, cfg);
  bench.add_desc(reserved(0x400000, 4096, 8, 4096, kAbuf, 0x0000, 0));
  bench.add_desc(weights(0x500000, 4, 64, 2, 0, true));
  bench.add_pieces(0xF00000, 8192, 0, true);
  for (int cycles = 0; cycles < 500; cycles++) bench.step();
  bench.top->rst_ni = 0;
  bench.clock();
  bench.idle_inputs();
  bench.top->r_valid_i = 3;
  bench.top->b_valid_i = 1;
  for (int cycles = 0; cycles < 3; cycles++) {
    bench.clock();
    g_check.expect(bench.top->r_ready_o == 0 && bench.top->b_ready_o == 0 && bench.top->ar_valid_o == 0 &&
                       bench.top->aw_valid_o == 0 && bench.top->w_valid_o == 0 && bench.top->land_valid_o == 0 &&
                       bench.top->wf_wr_valid_o == 0,
                   "no HBM, landing or FIFO handshake while in reset");
  }
  bench.top->rst_ni = 1;
  bench.top->eval();
  g_check.expect(bench.top->r_ready_o == 3 && bench.top->b_ready_o == 1 && bench.top->desc_ready_o &&
                     bench.top->wr_ready_o,
                 "every input port accepts in the first cycle after reset");
  bench.top->r_valid_i = 0;
  bench.top->b_valid_i = 0;
  // the port models forget everything that was in flight
  for (auto& rp : bench.port) rp = ReadPort{};
  bench.aw_list.clear();
  bench.w_orphans.clear();
  bench.b_queue.clear();
  bench.aw_count = bench.w_complete = 0;
  for (auto& row : bench.rows) row.valid = false;
  bench.wf_rd_seq = 0;
  bench.wf_released = bench.weight_base = 0;
  bench.ref = bench.mem;
  g_check.expect(bench.top->drained_o && !bench.top->err_valid_o, "idle and drained right after reset");
  clean_item(bench, "clean item after reset");
}

// sustained read rate on both ports, one run per class
void read_throughput(int latency) {
  Config cfg;
  cfg.latency = latency;
  cfg.jitter = 16;
  Bench bench(g_seed++, cfg);
  bench.add_desc(reserved(0x400000, 256, 256, 256, kAbuf, 0x0000, 0));
  bench.add_desc(reserved(0x480000, 256, 256, 256, kAccbuf, 0x0000, 0, true));
  bench.run_until([&] { return bench.all_done(); }, 20000, "reserved stream");
  bench.final_checks(true);
  for (int p = 0; p < 2; p++) {
    double rate = 64.0 * bench.beats[p] / (bench.last_beat[p] - bench.first_beat[p] + 1);
    std::printf("  reserved read port %d latency %d: %.2f B/cycle over %llu beats\n", p, latency, rate,
                static_cast<unsigned long long>(bench.beats[p]));
    g_check.expect(rate >= 63.0, "reserved read port " + std::to_string(p) + " sustains 64 B/cycle at latency " +
                                     std::to_string(latency));
  }
  Bench stream(g_seed++, cfg);
  stream.add_desc(weights(0x100000, 4, 256, 2, 0, true));
  stream.run_until([&] { return stream.all_done(); }, 40000, "weight stream");
  stream.final_checks(true);
  for (int p = 0; p < 2; p++) {
    double rate = 64.0 * stream.beats[p] / (stream.last_beat[p] - stream.first_beat[p] + 1);
    std::printf("  weight read port %d latency %d: %.2f B/cycle over %llu beats\n", p, latency, rate,
                static_cast<unsigned long long>(stream.beats[p]));
    g_check.expect(rate >= 63.0, "weight read port " + std::to_string(p) + " sustains 64 B/cycle at latency " +
                                     std::to_string(latency));
  }
}

// Reserved rows of at most three beats, with strides that spread them evenly over the ports. Tres
// charges 128 bytes per cycle, which needs a burst on each port in the same cycle. Each port must
// return its beats back to back, and the load must end within Tres + Lr and the pipeline.
void test_short_rows() {
  struct Shape {
    uint32_t row;
    uint32_t stride;
  };
  static const Shape kShapes[] = {{64, 64},   {64, 128},  {64, 192},  {64, 320},  {128, 128},
                                  {128, 192}, {128, 384}, {192, 192}, {192, 256}, {192, 448}};
  constexpr uint32_t kRows = 64;
  for (const Shape& shape : kShapes) {
    Config cfg;
    cfg.latency = 150;
    cfg.jitter = 0;
    Bench bench(g_seed++, cfg);
    bench.add_desc(reserved(0x400000, shape.row, kRows, shape.stride, kAbuf, 0x0000, 0, true));
    char what[96];
    std::snprintf(what, sizeof what, "%u-byte rows at stride %u", shape.row, shape.stride);
    bench.run_until([&] { return bench.all_done(); }, 20000, what);
    bench.final_checks(true);

    const uint64_t bres = uint64_t{kRows} * shape.row;
    const uint64_t tres = (bres + 127) / 128;
    g_check.expect(bench.beats[0] == bench.beats[1], std::string(what) + ": rows spread evenly over the ports");
    double rate = 0;
    for (int p = 0; p < 2; p++) {
      rate += 64.0 * bench.beats[p] / static_cast<double>(bench.last_beat[p] - bench.first_beat[p] + 1);
    }
    const uint64_t load = bench.res_done_cycle - bench.first_desc_cycle;
    std::printf("  %s: %.1f B/cycle over both ports, load %llu cycles against Tres %llu + Lr %d\n", what, rate,
                static_cast<unsigned long long>(load), static_cast<unsigned long long>(tres), cfg.latency);
    g_check.expect(rate >= 127.0, std::string(what) + ": both ports return a beat every cycle");
    g_check.expect(load <= tres + cfg.latency + kReservedPipe, std::string(what) + ": load within Tres + Lr");
    g_check.expect(bench.err_seen == 0, std::string(what) + ": no error reported");
  }
}

void test_read_throughput_150() { read_throughput(150); }
void test_read_throughput_200() { read_throughput(200); }

void test_write_throughput() {
  Config cfg;
  cfg.write_latency = 60;
  Bench bench(g_seed++, cfg);
  bench.add_pieces(0x900000, 256 * 1024, 0, true);
  bench.run_until([&] { return bench.all_done(); }, 20000, "write stream");
  bench.final_checks(true);
  double rate = 64.0 * bench.w_beats / (bench.last_w - bench.first_w + 1);
  std::printf("  write port: %.2f B/cycle over %llu beats\n", rate, static_cast<unsigned long long>(bench.w_beats));
  g_check.expect(rate >= 63.0, "write port sustains 64 B/cycle");
}

// A REDUCE ROOT hands over pieces that share no beat with their neighbours:
// 32-byte rows at a 64-byte stride, and FP32 chunks of 128 bytes that the two
// directions hand over out of order. Each must cost one W beat cycle, also a
// beat that fills its burst at once behind a burst that it cannot extend.
void test_write_sparse_pieces() {
  struct Pattern {
    const char* name;
    uint32_t base;
    int nbytes;
    int run;
    uint32_t stride;
    int count;
  };
  static const Pattern patterns[] = {
      {"32-byte pieces, 64-byte stride", 0x900000, 32, 1, 64, 2048},
      {"64-byte pieces, 128-byte stride", 0x900000, 64, 1, 128, 2048},
      {"64-byte pieces, 128-byte stride, odd beats", 0x900040, 64, 1, 128, 2048},
      {"two 64-byte pieces, 256-byte stride", 0x900000, 64, 2, 256, 1024},
  };
  for (const Pattern& pattern : patterns) {
    Config cfg;
    cfg.write_latency = 60;
    Bench bench(g_seed++, cfg);
    bench.add_strided(pattern.base, pattern.nbytes, pattern.run, pattern.stride, pattern.count, 0);
    bench.run_until([&] { return bench.all_done(); }, 20000, pattern.name);
    bench.final_checks(true);
    double rate = static_cast<double>(bench.w_beats) / (bench.last_w - bench.first_w + 1);
    std::printf("  %s: %.3f W beats per cycle over %llu beats\n", pattern.name, rate,
                static_cast<unsigned long long>(bench.w_beats));
    g_check.expect(rate >= 0.98, std::string(pattern.name) + " at one W beat per cycle");
  }
}

// ============================================================================
// Collective block reads
// ============================================================================

using CollReq = Bench::CollReq;

CollReq coll(uint32_t base, int rows, int row_bytes, uint32_t stride, bool split) {
  CollReq req;
  req.base = base;
  req.rows = rows;
  req.row_bytes = row_bytes;
  req.stride = stride;
  req.split = split;
  return req;
}

// random shapes under the alignment rules: REDUCE rows of 8 x COLS bytes at 256-byte bases and
// strides, BROADCAST and SHIFT rows of 8-byte multiples at 64-byte bases and strides
CollReq random_coll(std::mt19937_64& rng, bool split) {
  CollReq req;
  req.split = split;
  int shape = static_cast<int>(rng() % 4);
  req.rows = shape == 0 ? 1 : shape == 1 ? static_cast<int>(1 + rng() % 200) : static_cast<int>(1 + rng() % 40);
  int cols = shape == 1 ? static_cast<int>(1 + rng() % 40) : static_cast<int>(1 + rng() % 300);
  req.row_bytes = 8 * cols;
  uint32_t align = split ? 256 : 64;
  uint32_t min_stride = (static_cast<uint32_t>(req.row_bytes) + align - 1) / align * align;
  req.stride = min_stride + align * static_cast<uint32_t>(rng() % 4);
  req.base = 0x100000 + align * static_cast<uint32_t>(rng() % 4096);
  return req;
}

void run_coll(Bench& bench, const CollReq& req, const std::string& what, uint64_t budget = 60000) {
  bench.reset_expectations();
  bench.add_coll(req);
  bench.run_until([&] { return bench.coll_done(); }, budget, what);
  bench.coll_checks(what);
}

void test_coll_random() {
  Config cfg;
  cfg.latency = 90;
  cfg.jitter = 60;
  cfg.ar_ready_pct = 80;
  Bench bench(g_seed++, cfg);
  bench.flit_ready_pct = 70;
  for (int index = 0; index < 40; index++) {
    bool split = index % 2 == 0;
    CollReq req = random_coll(bench.rng, split);
    bench.cfg.latency = static_cast<int>(20 + bench.rng() % 180);
    bench.cfg.jitter = static_cast<int>(bench.rng() % 40);
    bench.flit_ready_pct = static_cast<int>(30 + bench.rng() % 71);
    char what[128];
    std::snprintf(what, sizeof what, "%s base 0x%06x rows %d row_bytes %d stride %u", split ? "split" : "whole",
                  req.base, req.rows, req.row_bytes, req.stride);
    run_coll(bench, req, what);
  }
  g_check.expect(bench.err_seen == 0, "no error reported");
}

// fixed corner shapes: one row with an idle stream, one-beat chunks, rows that end mid-beat
void test_coll_shapes() {
  Config cfg;
  cfg.latency = 60;
  cfg.jitter = 20;
  Bench bench(g_seed++, cfg);
  bench.flit_ready_pct = 80;
  const CollReq shapes[] = {
      coll(0x200000, 1, 256, 256, true),     coll(0x200100, 1, 256, 256, true),
      coll(0x200000, 1, 8, 256, true),       coll(0x200000, 9, 8, 256, true),
      coll(0x200000, 9, 264, 512, true),     coll(0x200100, 7, 520, 768, true),
      coll(0x200000, 16, 64, 512, true),     coll(0x200040, 5, 8, 64, false),
      coll(0x2000C0, 3, 200, 256, false),    coll(0x200000, 70, 64, 64, false),
      coll(0x200040, 2, 65528, 65536, false), coll(0x200000, 1, 65528, 65536, true),
  };
  for (const CollReq& req : shapes) {
    char what[128];
    std::snprintf(what, sizeof what, "%s base 0x%06x rows %d row_bytes %d stride %u", req.split ? "split" : "whole",
                  req.base, req.rows, req.row_bytes, req.stride);
    run_coll(bench, req, what, 200000);
  }
  CollReq one = coll(0x200000, 1, 256, 256, true);
  bench.reset_expectations();
  bench.add_coll(one);
  g_check.expect(bench.coll_expect[1].empty(), "one row at bit 8 zero leaves stream 1 without chunks");
  g_check.expect(bench.err_seen == 0, "no error reported");
}

// Full rate: HBM at latency 150, no jitter, every flit taken. Each stream must deliver within
// Lr + max(F, Tr) plus the DMA pipeline, with Tr = ceil(Bp / 64) x (Lr + 1).
void test_coll_rate() {
  struct Case {
    CollReq req;
    const char* name;
  };
  const Case cases[] = {
      {coll(0x100000, 8, 8192, 8192, true), "reduce target block 8x1024"},
      {coll(0x100000, 64, 512, 512, true), "split rows of two chunks"},
      {coll(0x100000, 256, 64, 256, true), "split rows of one beat"},
      {coll(0x100000, 128, 256, 256, true), "split rows of one chunk"},
      {coll(0x100000, 32, 1024, 1024, false), "whole rows of 1024 bytes"},
      {coll(0x100000, 512, 64, 64, false), "whole rows of one beat"},
      {coll(0x100000, 128, 200, 256, false), "whole rows of 200 bytes"},
      {coll(0x100040, 128, 128, 192, false), "whole rows of 128 bytes at stride 192"},
  };
  for (const Case& item : cases) {
    Config cfg;
    cfg.latency = 150;
    cfg.jitter = 0;
    Bench bench(g_seed++, cfg);
    run_coll(bench, item.req, item.name, 100000);
    uint64_t flits = std::max(bench.coll_expect[0].size(), bench.coll_expect[1].size());
    uint64_t bursts = std::max(bench.coll_bursts[0], bench.coll_bursts[1]);
    uint64_t tr = (bursts + 63) / 64 * (cfg.latency + 1);
    uint64_t stream = std::max(flits, tr);
    uint64_t end = 0;
    for (int s = 0; s < 2; s++) {
      if (!bench.coll_expect[s].empty()) end = std::max(end, bench.flit_last[s] - bench.coll_accept_cycle);
    }
    double rate[2] = {0, 0};
    for (int s = 0; s < 2; s++) {
      if (bench.coll_expect[s].size() > 1) {
        rate[s] = static_cast<double>(bench.coll_expect[s].size()) / (bench.flit_last[s] - bench.flit_first[s] + 1);
      }
    }
    std::printf("  %s: F %llu Bp %llu Tr %llu, last flit at %llu against Lr + max(F, Tr) = %llu, "
                "flits per cycle %.2f and %.2f\n",
                item.name, static_cast<unsigned long long>(flits), static_cast<unsigned long long>(bursts),
                static_cast<unsigned long long>(tr), static_cast<unsigned long long>(end),
                static_cast<unsigned long long>(cfg.latency + stream), rate[0], rate[1]);
    g_check.expect(end <= cfg.latency + stream + kCollPipe,
                   std::string(item.name) + ": last flit within Lr + max(F, Tr) + " + std::to_string(kCollPipe));
    g_check.expect(bench.err_seen == 0, std::string(item.name) + ": no error reported");
  }
}

// REDUCE rows of more than 8,191 columns, whose byte count needs more than 16 bits
void test_coll_wide_rows() {
  Config cfg;
  cfg.latency = 100;
  cfg.jitter = 20;
  Bench bench(g_seed++, cfg);
  bench.flit_ready_pct = 90;
  const CollReq shapes[] = {
      coll(0x100000, 3, 8 * 8192, 8 * 8192, true),
      coll(0x100000, 3, 8 * 12000, 8 * 12000, true),
      coll(0x100100, 2, 8 * 65535, 8 * 65536, true),
  };
  for (const CollReq& req : shapes) {
    char what[128];
    std::snprintf(what, sizeof what, "split base 0x%06x rows %d row_bytes %d stride %u", req.base, req.rows,
                  req.row_bytes, req.stride);
    run_coll(bench, req, what, 400000);
  }
  g_check.expect(bench.err_seen == 0, "no error reported");
}

// A stream whose consumer stops holds back only its own port, FIFO half and RREADY.
void test_coll_own_half() {
  Config cfg;
  cfg.latency = 120;
  cfg.jitter = 10;
  Bench bench(g_seed++, cfg);
  bench.reset_expectations();
  bench.add_coll(coll(0x300000, 16, 4096, 4096, true));
  bench.flit_hold[1] = true;
  bench.run_until([&] { return bench.coll_got[0] == bench.coll_expect[0].size(); }, 20000,
                  "stream 0 while stream 1 is held");
  g_check.expect(bench.coll_got[1] == 0, "stream 1 held back");
  g_check.expect(bench.port[1].pending.size() > 0 || bench.port[1].outstanding > 0,
                 "port 1 has reads waiting behind its full half");
  bench.flit_hold[1] = false;
  bench.run_until([&] { return bench.coll_done(); }, 20000, "stream 1 after release");
  bench.coll_checks("own half");
  g_check.expect(bench.err_seen == 0, "no error reported");
}

// A GEMM item and a collective read presented together run one after the other, and a descriptor
// that arrives during a collective read waits for its last flit.
void test_coll_with_gemm() {
  Config cfg;
  cfg.latency = 80;
  cfg.jitter = 30;
  Bench bench(g_seed++, cfg);
  bench.flit_ready_pct = 70;
  bench.reset_expectations();
  bench.add_desc(reserved(0xC00000, 1024, 4, 1024, kAbuf, 0x4000, 0));
  bench.add_desc(weights(0xD00000, 2, 8, 1, 0, true));
  bench.add_coll(coll(0x600100, 12, 1200, 1536, true));
  bench.run_until([&] { return bench.all_done() && bench.coll_done(); }, 40000, "GEMM item and collective read");
  bench.final_checks(true);
  bench.coll_checks("collective read after a GEMM item");

  bench.reset_expectations();
  bench.weight_base = bench.wf_released;
  bench.add_coll(coll(0x6400C0, 40, 328, 384, false));
  for (int cycles = 0; cycles < 30; cycles++) bench.step();
  g_check.expect(static_cast<bool>(bench.top->wf_coll_o), "collective read running");
  bench.add_desc(reserved(0xC80000, 512, 4, 512, kAccbuf, 0x0000, 0));
  bench.add_desc(weights(0xD80000, 2, 8, 1, 0, true));
  bench.run_until([&] { return bench.all_done() && bench.coll_done(); }, 40000, "GEMM item behind a collective");
  bench.final_checks(true);
  bench.coll_checks("collective read ahead of a GEMM item");
  g_check.expect(bench.err_seen == 0, "no error reported");
}

void clean_coll(Bench& bench, const std::string& what) {
  int errors_before = bench.err_seen;
  run_coll(bench, coll(0x600100, 6, 1200, 1536, true), what + " (split)");
  run_coll(bench, coll(0x6400C0, 5, 328, 384, false), what + " (whole)");
  g_check.expect(bench.err_seen == errors_before, what + ": no error");
}

void coll_read_error(uint8_t resp, bool split) {
  Config cfg;
  cfg.latency = 100;
  cfg.jitter = 30;
  Bench bench(g_seed++, cfg);
  bench.flit_ready_pct = 60;
  CollReq req = split ? coll(0x400000, 24, 2048, 2048, true) : coll(0x400040, 40, 520, 576, false);
  bench.reset_expectations();
  bench.add_coll(req);
  auto middle = bench.coll_chunk_len.begin();
  std::advance(middle, bench.coll_chunk_len.size() / 2);
  uint32_t bad = middle->first;
  bench.read_errors[bad] = resp;
  bench.run_until([&] { return bench.err_seen > 0; }, 40000, "collective read error");
  g_check.expect(bench.err_code == (resp == 2 ? 0x01 : 0x02), "read error code");
  g_check.expect(bench.err_addr == bad, "read error reports the chunk address");
  bench.run_until([&] { return static_cast<bool>(bench.top->drained_o); }, 4000, "drain after collective error");
  g_check.expect(bench.port[0].pending.empty() && bench.port[1].pending.empty(), "every read returned in discard");
  size_t got = bench.coll_got[0] + bench.coll_got[1];
  for (int cycles = 0; cycles < 50; cycles++) bench.step();
  g_check.expect(bench.coll_got[0] + bench.coll_got[1] <= got + 2, "no flit after the stop but the two held");
  g_check.expect(bench.err_seen == 1, "exactly one error pulse");
  bench.read_errors.clear();
  bench.clear_engine();
  clean_coll(bench, "clean collective after read error");
  clean_item(bench, "clean GEMM item after collective error");
}

void test_coll_slverr() { coll_read_error(2, true); }
void test_coll_decerr() { coll_read_error(3, false); }

void test_coll_abort() {
  Config cfg;
  cfg.latency = 140;
  cfg.jitter = 40;
  cfg.ar_ready_pct = 70;
  Bench bench(g_seed++, cfg);
  bench.flit_ready_pct = 50;
  for (int round = 0; round < 4; round++) {
    bool split = round % 2 == 0;
    bench.reset_expectations();
    bench.add_coll(split ? coll(0x500000, 32, 3000, 3072, true) : coll(0x500040, 64, 1000, 1024, false));
    int when = 100 + static_cast<int>(bench.rng() % 600);
    for (int cycles = 0; cycles < when; cycles++) bench.step();
    bench.abort();
    bench.run_until([&] { return static_cast<bool>(bench.top->drained_o); }, 4000, "drain after abort");
    g_check.expect(bench.err_seen == 0, "abort reports no error");
    g_check.expect(bench.port[0].pending.empty() && bench.port[1].pending.empty(),
                   "every read returned in discard");
    bench.clear_engine();
    g_check.expect(!bench.top->wf_coll_o, "clear leaves collective mode");
  }
  clean_coll(bench, "clean collective after abort");
  clean_item(bench, "clean GEMM item after abort");
  clean_coll(bench, "clean collective after a GEMM item");
}

void test_coll_reset() {
  Config cfg;
  cfg.latency = 100;
  cfg.jitter = 40;
  Bench bench(g_seed++, cfg);
  bench.flit_ready_pct = 60;
  bench.reset_expectations();
  bench.add_coll(coll(0x500000, 32, 3000, 3072, true));
  for (int cycles = 0; cycles < 400; cycles++) bench.step();
  g_check.expect(bench.coll_got[0] + bench.coll_got[1] > 0, "flits delivered before the reset");
  bench.top->rst_ni = 0;
  bench.clock();
  bench.idle_inputs();
  bench.top->r_valid_i = 3;
  bench.top->coll_valid_i = 1;
  bench.top->flit_ready_i = 3;
  for (int cycles = 0; cycles < 3; cycles++) {
    bench.clock();
    g_check.expect(bench.top->r_ready_o == 0 && bench.top->ar_valid_o == 0 && bench.top->flit_valid_o == 0 &&
                       bench.top->coll_ready_o == 0 && bench.top->wf_coll_o == 0,
                   "no HBM, request or flit handshake while in reset");
  }
  bench.top->rst_ni = 1;
  bench.top->coll_valid_i = 0;
  bench.top->eval();
  g_check.expect(bench.top->r_ready_o == 3 && bench.top->coll_ready_o, "ports accept in the first cycle after reset");
  bench.top->r_valid_i = 0;
  for (auto& rp : bench.port) rp = ReadPort{};
  bench.coll_pending = false;
  clean_coll(bench, "clean collective after reset");
}

void test_coll_ecc() {
  Config cfg;
  cfg.latency = 60;
  cfg.jitter = 0;
  {
    Bench bench(g_seed++, cfg);
    bench.inject_at_row = 5;
    bench.inject_bits = 1;
    run_coll(bench, coll(0x700000, 8, 2048, 2048, true), "single-bit error");
    g_check.expect(bench.injected, "single-bit error injected");
    g_check.expect(bench.wf_single_total == 1, "one corrected lane counted (" +
                                                   std::to_string(bench.wf_single_total) + ")");
    g_check.expect(bench.err_seen == 0, "a corrected error is not reported");
  }
  {
    Bench bench(g_seed++, cfg);
    bench.inject_at_row = 9;
    bench.inject_bits = 2;
    bench.reset_expectations();
    bench.add_coll(coll(0x700040, 40, 320, 384, false));
    bench.run_until([&] { return bench.err_seen > 0; }, 20000, "double-bit error");
    g_check.expect(bench.err_code == 0x05 && bench.err_addr == 0, "uncorrectable ECC error, code 0x05 at address 0");
    bench.run_until([&] { return static_cast<bool>(bench.top->drained_o); }, 4000, "drain after ECC error");
    bench.clear_engine();
    bench.inject_at_row = -1;
    clean_coll(bench, "clean collective after ECC error");
  }
}

// A descriptor that waits for room in the queue is withdrawn in the cycle of the abort, as
// a stopping item withdraws it. The queue must empty in that cycle and take no part of it.
void test_abort_withdraws_descriptor() {
  Config cfg;
  cfg.latency = 20;
  cfg.jitter = 0;
  for (int wait = 0; wait < 6; wait++) {
    Bench bench(g_seed++, cfg);
    bench.add_desc(reserved(0x400000, 1024, 4, 1024, kAbuf, 0x0000, 0));
    bench.add_desc(reserved(0x410000, 512, 2, 512, kAbuf, 0x1000, 0));
    bench.add_desc(reserved(0x420000, 256, 1, 256, kAbuf, 0x2000, 0));
    bench.add_desc(weights(0x500000, 2, 8, 1, 0, true));
    int stalled = 0;
    const std::string what = "descriptor withdrawn after " + std::to_string(wait) + " waiting cycles";
    if (!bench.run_until([&] { return bench.top->desc_valid_i && !bench.desc_fired && stalled++ >= wait; },
                         400, what + ": a descriptor waits"))
      continue;
    bench.next_desc = bench.descs.size();
    bench.abort();
    g_check.expect(!bench.top->desc_valid_i, what + ": withdrawn with the abort");
    bench.run_until([&] { return static_cast<bool>(bench.top->drained_o); }, 4000, what + ": drain");
    g_check.expect(bench.err_seen == 0, what + ": no error");
    bench.clear_engine();
    bench.ref = bench.mem;
    clean_item(bench, what + ": clean item after");
  }
}
}  // namespace

// ============================================================================
// Main
// ============================================================================

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const std::vector<std::pair<std::string, TestFn>> tests = {
      {"reserved_landing", test_reserved_landing},
      {"weight_stream", test_weight_stream},
      {"mixed_outstanding", test_mixed_outstanding},
      {"chunked_hold", test_chunked_hold},
      {"reserved_past_blocked", test_reserved_past_blocked_weight},
      {"write_coalesce", test_write_coalesce},
      {"read_after_write", test_read_after_write},
      {"flush_on_hold", test_flush_on_hold},
      {"read_error_fifo_full", test_read_error_fifo_full},
      {"reserved_decerr", test_reserved_decerr},
      {"write_error", test_write_error},
      {"abort_mid_traffic", test_abort_mid_traffic},
      {"reset_mid_traffic", test_reset_mid_traffic},
      {"read_throughput_150", test_read_throughput_150},
      {"read_throughput_200", test_read_throughput_200},
      {"write_throughput", test_write_throughput},
      {"write_sparse_pieces", test_write_sparse_pieces},
      {"short_rows", test_short_rows},
      {"coll_random", test_coll_random},
      {"coll_shapes", test_coll_shapes},
      {"coll_rate", test_coll_rate},
      {"coll_wide_rows", test_coll_wide_rows},
      {"coll_own_half", test_coll_own_half},
      {"coll_slverr", test_coll_slverr},
      {"coll_decerr", test_coll_decerr},
      {"coll_abort", test_coll_abort},
      {"coll_with_gemm", test_coll_with_gemm},
      {"coll_ecc", test_coll_ecc},
      {"coll_reset", test_coll_reset},
      {"abort_withdraws_descriptor", test_abort_withdraws_descriptor},
  };
  std::string only = (argc > 1 && argv[argc - 1][0] != '+') ? argv[argc - 1] : "";
  if (only == "list") {
    for (auto& test : tests) std::printf("%s\n", test.first.c_str());
    return 0;
  }
  int cases_passed = 0;
  int cases_failed = 0;
  for (auto& [name, fn] : tests) {
    if (!only.empty() && only != name) continue;
    g_check.test = name;
    g_check.quiet_failures = 0;
    long before = g_check.failed;
    fn();
    if (g_check.failed == before) {
      std::printf("pass: %s\n", name.c_str());
      cases_passed++;
    } else {
      std::printf("FAIL: %s\n", name.c_str());
      cases_failed++;
    }
  }
  if (!only.empty() && cases_passed + cases_failed == 0) {
    std::printf("FAIL: %s (no such case)\n", only.c_str());
    cases_failed++;
  }
  std::printf("checks: %ld passed, %ld failed\n", g_check.passed, g_check.failed);
  std::printf("%d passed, %d failed\n", cases_passed, cases_failed);
  return cases_failed == 0 && g_check.failed == 0 ? 0 : 1;
}
