// ============================================================================
// test_wfifo.cpp : weight FIFO against a row and macro model
// ============================================================================

#include <array>
#include <cstdint>
#include <initializer_list>
#include <deque>
#include <memory>
#include <string>

#include "Vgn_wfifo.h"
#include "tb_common.h"
#include "tb_flip.h"

constexpr unsigned kRows = 64;
constexpr unsigned kMacros = 8;
constexpr unsigned kLanes = 4;
constexpr unsigned kSeqMod = 128;

using Burst = std::array<uint64_t, kMacros * kLanes>;

enum class Error : uint8_t { kNone, kSingle, kDouble };

// ============================================================================
// Model
// ============================================================================

struct Model {
  uint64_t data[kRows][kMacros][kLanes] = {};
  Error error[kRows][kMacros][kLanes] = {};
  bool valid[kRows] = {};
  unsigned rd_seq = 0;

  void clear() {
    for (auto& row : valid) row = false;
    rd_seq = 0;
  }

  void write(unsigned seq, unsigned rot, const Burst& burst) {
    const unsigned row = seq % kRows;
    for (unsigned word = 0; word < kMacros; word++) {
      const unsigned macro = (word + rot) % kMacros;
      for (unsigned lane = 0; lane < kLanes; lane++) {
        data[row][macro][lane] = burst[word * kLanes + lane];
        error[row][macro][lane] = Error::kNone;
      }
    }
    valid[row] = true;
  }

  bool row_free(unsigned seq) const { return ((seq - rd_seq) % kSeqMod) < kRows; }

  unsigned releasable(const std::array<unsigned, kMacros>* pending) const {
    unsigned count = 0;
    while (count < 15 && valid[(rd_seq + count) % kRows]) {
      const unsigned row = (rd_seq + count) % kRows;
      bool targeted = false;
      if (pending != nullptr) {
        for (unsigned macro = 0; macro < kMacros; macro++) targeted |= ((*pending)[macro] == row);
      }
      if (targeted) break;
      count++;
    }
    return count;
  }

  void release(unsigned count) {
    for (unsigned index = 0; index < count; index++) valid[(rd_seq + index) % kRows] = false;
    rd_seq = (rd_seq + count) % kSeqMod;
  }
};

struct WriteRequest {
  unsigned seq;
  unsigned rot;
  Burst data;
};

struct ReadRequest {
  std::array<unsigned, kMacros> rows;
  // directed panel reads: expected burst word per macro, or -1
  int panels = 0;
  int step_base = 0;
  std::array<Burst, 4> panel_data{};
};

struct Expected {
  bool valid = false;
  uint64_t data[kMacros][kLanes];
  bool compare[kMacros][kLanes];
  unsigned singles = 0;
  bool double_error = false;
  ReadRequest request;
};

// ============================================================================
// Bench
// ============================================================================

class Bench {
 public:
  Bench(int argc, char** argv) : context_(new VerilatedContext), watchdog_(400000), rng_(0x3f1f0) {
    context_->commandArgs(argc, argv);
    checker.watch_assertions(context_.get());
    top_.reset(new Vgn_wfifo(context_.get()));
  }

  Checker checker;

  void reset() {
    top_->rst_ni = 0;
    top_->clk_i = 0;
    top_->wr_valid_i = 0;
    top_->rd_valid_i = 0;
    top_->release_i = 0;
    top_->clear_i = 0;
    // the collective read mode is tested with the DMA (make test-dma)
    top_->coll_i = 0;
    top_->coll_rd_valid_i = 0;
    top_->coll_release_i = 0;
    top_->eval();
    for (int cycle = 0; cycle < 3; cycle++) tick(top_.get(), context_.get(), watchdog_);
    top_->rst_ni = 1;
    forget();
  }

  // Drops everything in flight, as after reset or clear.
  void forget() {
    model_.clear();
    writes_.clear();
    reads_.clear();
    write_pending_ = false;
    read_pending_ = false;
    expected_.valid = false;
    next_seq_ = 0;
    next_read_seq_ = 0;
    read_slot_ = false;
  }

  // One clock cycle with the given traffic settings.
  void cycle(unsigned write_percent, unsigned read_percent, unsigned release_percent,
             bool sequential_reads, bool clear) {
    // producer
    if (!write_pending_ && !writes_.empty()) {
      pending_write_ = writes_.front();
      writes_.pop_front();
      write_pending_ = true;
    }
    if (!write_pending_ && write_percent > 0 && chance(rng_, write_percent)) {
      pending_write_.seq = next_seq_;
      pending_write_.rot = static_cast<unsigned>(rng_() % kMacros);
      for (auto& lane : pending_write_.data) lane = rng_();
      next_seq_ = (next_seq_ + 1) % kSeqMod;
      write_pending_ = true;
    }

    // consumer
    if (!read_pending_ && !reads_.empty() && rows_landed(reads_.front())) {
      pending_read_ = reads_.front();
      reads_.pop_front();
      read_pending_ = true;
    }
    if (!read_pending_ && read_percent > 0 && chance(rng_, read_percent)) {
      if (sequential_reads) {
        const unsigned row = next_read_seq_ % kRows;
        if (model_.valid[row] && ((next_read_seq_ - model_.rd_seq) % kSeqMod) < kRows) {
          pending_read_ = ReadRequest{};
          pending_read_.rows.fill(row);
          read_pending_ = true;
        }
      } else {
        pick_random_read();
      }
    }

    // release
    unsigned release_count = 0;
    if (release_percent > 0 && chance(rng_, release_percent)) {
      unsigned limit = model_.releasable(read_pending_ ? &pending_read_.rows : nullptr);
      if (sequential_reads) {
        const unsigned consumed = (next_read_seq_ - model_.rd_seq) % kSeqMod;
        limit = std::min(limit, consumed);
      }
      release_count = limit == 0 ? 0 : (sequential_reads ? limit : 1 + rng_() % limit);
    }

    drive(clear, release_count);
    top_->clk_i = 0;
    top_->eval();
    check_outputs(clear);

    // handshakes
    const bool write_fire = write_pending_ && top_->wr_ready_o;
    const bool read_fire = read_pending_ && top_->rd_ready_o;
    if (clear) {
      tick(top_.get(), context_.get(), watchdog_);
      top_->clear_i = 0;
      const bool slot = !read_slot_;
      forget();
      read_slot_ = slot;
      return;
    }
    if (write_fire) {
      model_.write(pending_write_.seq, pending_write_.rot, pending_write_.data);
      write_pending_ = false;
      bytes_written += 256;
    }
    Expected next;
    if (read_fire) {
      next = expect_read(pending_read_);
      read_pending_ = false;
      bytes_read += 256;
      if (sequential_reads) next_read_seq_ = (next_read_seq_ + 1) % kSeqMod;
    }
    if (release_count > 0) model_.release(release_count);

    tick(top_.get(), context_.get(), watchdog_);
    read_slot_ = !read_slot_;
    expected_ = next;
  }

  // Inverts one or two bits of a landed lane.
  void inject(bool double_error) {
    for (int attempt = 0; attempt < 16; attempt++) {
      const unsigned row = rng_() % kRows;
      const unsigned macro = rng_() % kMacros;
      const unsigned lane = rng_() % kLanes;
      if (!model_.valid[row] || model_.error[row][macro][lane] != Error::kNone) continue;
      const unsigned first = rng_() % 72;
      unsigned second = rng_() % 71;
      if (second >= first) second++;
      bool ok = flip(row, macro, lane, first);
      if (double_error) ok = flip(row, macro, lane, second) && ok;
      checker.expect(ok, "error injection path resolves");
      model_.error[row][macro][lane] = double_error ? Error::kDouble : Error::kSingle;
      injected++;
      return;
    }
  }

  // Inverts the given bits (0 to 71) of one stored lane and records the error.
  void inject_bits(unsigned row, unsigned macro, unsigned lane, std::initializer_list<unsigned> bits) {
    bool ok = true;
    for (unsigned bit : bits) ok = flip(row, macro, lane, bit) && ok;
    checker.expect(ok, "error injection path resolves");
    model_.error[row][macro][lane] = bits.size() == 1 ? Error::kSingle : Error::kDouble;
    injected++;
  }

  void queue_write(unsigned seq, unsigned rot, const Burst& data) { writes_.push_back({seq, rot, data}); }
  void queue_read(const ReadRequest& request) { reads_.push_back(request); }
  void set_next_seq(unsigned seq) { next_seq_ = seq; }
  bool idle() const { return writes_.empty() && reads_.empty() && !write_pending_ && !read_pending_; }
  bool watchdog_expired() const { return watchdog_.expired(); }
  unsigned rd_seq() const { return model_.rd_seq; }
  bool empty() const { return model_.rd_seq == next_seq_ && !write_pending_; }
  Burst random_burst() {
    Burst burst;
    for (auto& lane : burst) lane = rng_();
    return burst;
  }
  void final() { top_->final(); }

  long bytes_written = 0;
  long bytes_read = 0;
  long injected = 0;
  long singles_seen = 0;
  long lanes_counted = 0;
  long doubles_seen = 0;
  long panel_reads = 0;
  long full_stalls = 0;

 private:
  bool rows_landed(const ReadRequest& request) const {
    bool landed = true;
    for (unsigned row : request.rows) landed &= model_.valid[row];
    return landed;
  }

  bool flip(unsigned row, unsigned macro, unsigned lane, unsigned bit) {
    const std::string base = "TOP.gn_wfifo.gen_macro[" + std::to_string(macro) + "].";
    if (bit < 64) return flip_stored_bit(base + "u_data.mem", row, lane * 64 + bit);
    return flip_stored_bit(base + "u_check.mem", row, lane * 8 + (bit - 64));
  }

  void pick_random_read() {
    unsigned valid_rows[kRows];
    unsigned count = 0;
    for (unsigned row = 0; row < kRows; row++) {
      if (model_.valid[row]) valid_rows[count++] = row;
    }
    if (count == 0) return;
    pending_read_ = ReadRequest{};
    for (unsigned macro = 0; macro < kMacros; macro++) {
      pending_read_.rows[macro] = valid_rows[rng_() % count];
    }
    read_pending_ = true;
  }

  void drive(bool clear, unsigned release_count) {
    top_->clear_i = clear;
    top_->wr_valid_i = write_pending_;
    top_->wr_seq_i = pending_write_.seq;
    top_->wr_rot_i = pending_write_.rot;
    for (unsigned lane = 0; lane < kMacros * kLanes; lane++) {
      top_->wr_data_i[2 * lane] = static_cast<uint32_t>(pending_write_.data[lane]);
      top_->wr_data_i[2 * lane + 1] = static_cast<uint32_t>(pending_write_.data[lane] >> 32);
    }
    top_->rd_valid_i = read_pending_;
    uint64_t address = 0;
    for (unsigned macro = 0; macro < kMacros; macro++) {
      address |= uint64_t{pending_read_.rows[macro] & 63u} << (6 * macro);
    }
    top_->rd_addr_i = address;
    top_->release_i = release_count > 0;
    top_->release_rows_i = release_count;
  }

  Expected expect_read(const ReadRequest& request) {
    Expected next;
    next.valid = true;
    next.request = request;
    for (unsigned macro = 0; macro < kMacros; macro++) {
      for (unsigned lane = 0; lane < kLanes; lane++) {
        const unsigned row = request.rows[macro];
        const Error error = model_.error[row][macro][lane];
        next.data[macro][lane] = model_.data[row][macro][lane];
        next.compare[macro][lane] = error != Error::kDouble;
        next.singles += error == Error::kSingle;
        next.double_error |= error == Error::kDouble;
      }
    }
    return next;
  }

  void check_outputs(bool clear) {
    checker.expect(top_->rd_seq_o == model_.rd_seq, "rd_seq_o matches model");
    uint64_t valid = 0;
    for (unsigned row = 0; row < kRows; row++) valid |= uint64_t{model_.valid[row]} << row;
    checker.expect(top_->row_valid_o == valid, "row_valid_o matches model");
    if (write_pending_) {
      const bool ready = !read_slot_ && !clear && model_.row_free(pending_write_.seq);
      if (!read_slot_ && !clear && !model_.row_free(pending_write_.seq)) full_stalls++;
      checker.expect(top_->wr_ready_o == ready, "wr_ready_o on even slot and free row only");
    }
    checker.expect(top_->rd_ready_o == (read_slot_ && !clear), "rd_ready_o on odd slot only");

    checker.expect(top_->rdata_valid_o == expected_.valid, "rdata_valid_o one cycle after grant");
    if (!expected_.valid || !top_->rdata_valid_o) return;
    bool match = true;
    uint64_t words[kMacros][kLanes];
    for (unsigned macro = 0; macro < kMacros; macro++) {
      for (unsigned lane = 0; lane < kLanes; lane++) {
        const unsigned index = macro * kLanes + lane;
        words[macro][lane] = uint64_t{top_->rdata_o[2 * index]} |
                             (uint64_t{top_->rdata_o[2 * index + 1]} << 32);
        if (expected_.compare[macro][lane]) match &= words[macro][lane] == expected_.data[macro][lane];
      }
    }
    checker.expect(match, "read data matches model after correction");
    checker.expect(top_->rdata_single_o == expected_.singles, "count of corrected lanes");
    checker.expect(top_->rdata_double_o == expected_.double_error, "double-error flag");
    singles_seen += top_->rdata_single_o != 0;
    lanes_counted += top_->rdata_single_o;
    doubles_seen += top_->rdata_double_o;

    // panel layout: every panel delivers steps base .. base + 8/G - 1 in one read
    const ReadRequest& request = expected_.request;
    if (request.panels > 0) {
      const unsigned steps = kMacros / request.panels;
      bool layout = true;
      for (int panel = 0; panel < request.panels; panel++) {
        for (unsigned offset = 0; offset < steps; offset++) {
          const unsigned step = request.step_base + offset;
          const unsigned macro = (panel * steps + step) % kMacros;
          for (unsigned lane = 0; lane < kLanes; lane++) {
            layout &= words[macro][lane] == request.panel_data[panel][step * kLanes + lane];
          }
        }
      }
      checker.expect(layout, "panel read returns consecutive steps of every panel");
      panel_reads++;
    }
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vgn_wfifo> top_;
  Watchdog watchdog_;
  std::mt19937_64 rng_;
  Model model_;
  std::deque<WriteRequest> writes_;
  std::deque<ReadRequest> reads_;
  bool write_pending_ = false;
  bool read_pending_ = false;
  WriteRequest pending_write_{};
  ReadRequest pending_read_{};
  Expected expected_;
  unsigned next_seq_ = 0;
  unsigned next_read_seq_ = 0;
  bool read_slot_ = false;
};

// ============================================================================
// Scenarios
// ============================================================================

// Panels of one tile land with rot = (8 / G) * g and are read back 8 / G steps at a time.
static void panel_tile(Bench& bench, unsigned panels) {
  const unsigned steps = kMacros / panels;
  const unsigned base_seq = bench.rd_seq();
  ReadRequest request;
  request.panels = static_cast<int>(panels);
  for (unsigned panel = 0; panel < panels; panel++) {
    request.panel_data[panel] = bench.random_burst();
    bench.queue_write((base_seq + panel) % kSeqMod, (steps * panel) % kMacros,
                      request.panel_data[panel]);
  }
  bench.set_next_seq((base_seq + panels) % kSeqMod);
  for (unsigned read = 0; read < panels; read++) {
    request.step_base = static_cast<int>(read * steps);
    for (unsigned macro = 0; macro < kMacros; macro++) {
      const unsigned panel = ((macro / steps) + panels - read) % panels;
      request.rows[macro] = (base_seq + panel) % kRows;
    }
    bench.queue_read(request);
  }
  while (!bench.idle() && !bench.watchdog_expired()) bench.cycle(0, 0, 0, false, false);
  bench.cycle(0, 0, 0, false, false);
  while (!bench.empty() && !bench.watchdog_expired()) bench.cycle(0, 0, 100, false, false);
}

// Four lanes of one word and one lane in each of two more words, read in one cycle: the read
// counts every corrected lane, and a double-bit lane in the same read is flagged and not counted.
static void corrected_counts(Bench& bench) {
  const unsigned seq = bench.rd_seq();
  const unsigned row = seq % kRows;
  bench.queue_write(seq, 0, bench.random_burst());
  bench.set_next_seq((seq + 1) % kSeqMod);
  while (!bench.idle() && !bench.watchdog_expired()) bench.cycle(0, 0, 0, false, false);
  bench.inject_bits(row, 2, 0, {1});
  bench.inject_bits(row, 2, 1, {64});
  bench.inject_bits(row, 2, 2, {33});
  bench.inject_bits(row, 2, 3, {71});
  bench.inject_bits(row, 5, 0, {8});
  bench.inject_bits(row, 7, 3, {50});
  bench.inject_bits(row, 0, 1, {2, 3});
  const long before = bench.lanes_counted;
  ReadRequest request;
  request.rows.fill(row);
  bench.queue_read(request);
  while (!bench.idle() && !bench.watchdog_expired()) bench.cycle(0, 0, 0, false, false);
  bench.cycle(0, 0, 0, false, false);
  std::printf("one read of six corrected lanes in three words counted %ld\n", bench.lanes_counted - before);
  bench.checker.expect(bench.lanes_counted - before == 6, "every corrected lane of a read is counted");
  while (!bench.empty() && !bench.watchdog_expired()) bench.cycle(0, 0, 100, false, false);
}

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  bench.reset();

  // rotation for four, two and one panels per tile
  for (int repeat = 0; repeat < 4; repeat++) {
    for (unsigned panels : {4u, 2u, 1u}) panel_tile(bench, panels);
  }
  bench.checker.expect(bench.panel_reads == 4 * (4 + 2 + 1), "all panel reads returned");
  corrected_counts(bench);

  // random traffic with backpressure and random per-macro rows
  for (int cycle = 0; cycle < 60000; cycle++) {
    const bool busy = (cycle / 1000) % 2;
    bench.cycle(busy ? 90 : 40, busy ? 40 : 90, 30, false, cycle % 15013 == 15000);
    if (cycle % 97 == 3) bench.inject(false);
    if (cycle % 389 == 7) bench.inject(true);
  }
  std::printf("injected %ld errors, %ld reads with %ld corrected lanes, %ld flagged double\n",
              bench.injected, bench.singles_seen, bench.lanes_counted, bench.doubles_seen);
  bench.checker.expect(bench.injected > 500, "errors were injected");
  bench.checker.expect(bench.singles_seen > 50, "single errors were seen and corrected");
  bench.checker.expect(bench.doubles_seen > 10, "double errors were seen and flagged");

  // full FIFO: writes wait for released rows
  for (int cycle = 0; cycle < 20000; cycle++) {
    const bool drain = (cycle / 500) % 2;
    bench.cycle(100, drain ? 60 : 10, drain ? 20 : 1, false, false);
  }
  std::printf("writes held by a full FIFO on %ld write slots\n", bench.full_stalls);
  bench.checker.expect(bench.full_stalls > 1000, "writes were held while the FIFO was full");

  // reset in mid-traffic, then traffic resumes from sequence 0
  bench.reset();
  for (int cycle = 0; cycle < 5000; cycle++) bench.cycle(70, 70, 30, false, false);

  // sustained rate: full producer, in-order consumer releasing every row it has read
  bench.reset();
  for (int cycle = 0; cycle < 500; cycle++) bench.cycle(100, 100, 100, true, false);
  const long written_before = bench.bytes_written;
  const long read_before = bench.bytes_read;
  const long window = 10000;
  for (long cycle = 0; cycle < window; cycle++) bench.cycle(100, 100, 100, true, false);
  const long write_rate = (bench.bytes_written - written_before) / window;
  const long read_rate = (bench.bytes_read - read_before) / window;
  std::printf("sustained rate: %ld B/cycle in, %ld B/cycle out over %ld cycles\n", write_rate,
              read_rate, window);
  bench.checker.expect(bench.bytes_written - written_before >= 128 * window - 256,
                       "write side sustains 128 B/cycle");
  bench.checker.expect(bench.bytes_read - read_before >= 128 * window - 256,
                       "read side sustains 128 B/cycle");

  bench.checker.expect(!bench.watchdog_expired(), "cycle watchdog");
  bench.final();
  return bench.checker.finish();
}
