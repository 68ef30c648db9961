// ============================================================================
// test_fifo.cpp : flop FIFO against a queue model
// ============================================================================

#include <cstdint>
#include <deque>
#include <memory>

#include "Vgn_mem_fifo_tb.h"
#include "tb_common.h"

struct Producer {
  bool valid = false;
  uint32_t data = 0;
};

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vgn_mem_fifo_tb>(context.get());
  Checker checker;
  checker.watch_assertions(context.get());
  Watchdog watchdog(200000);
  std::mt19937_64 rng(0xf1f0);
  const unsigned depth[2] = {5, 1};
  std::deque<uint32_t> model[2];
  Producer producer[2];
  long pushes[2] = {0, 0};
  long pops[2] = {0, 0};

  // reset
  top->rst_ni = 0;
  top->clk_i = 0;
  top->eval();
  for (int cycle = 0; cycle < 3; cycle++) tick(top.get(), context.get(), watchdog);
  top->rst_ni = 1;

  for (int cycle = 0; cycle < 100000 && !watchdog.expired(); cycle++) {
    // phases alternate between filling and draining pressure
    const unsigned fill = ((cycle / 500) % 2) ? 80 : 30;
    const bool reset_now = (cycle % 20011) == 20000;
    uint8_t clear = 0;

    for (int f = 0; f < 2; f++) {
      if (!producer[f].valid && chance(rng, fill)) {
        producer[f].valid = true;
        producer[f].data = static_cast<uint32_t>(rng());
      }
      if (chance(rng, 1)) clear |= (1 << f);
    }
    top->clear_i = clear;
    top->in_valid_i = (producer[0].valid ? 1 : 0) | (producer[1].valid ? 2 : 0);
    top->in_i = (uint64_t{producer[1].data} << 32) | producer[0].data;
    top->out_ready_i = static_cast<uint8_t>(random_bits(rng, 2) & (chance(rng, 100 - fill / 2) ? 3 : 0));
    top->clk_i = 0;
    top->eval();

    for (int f = 0; f < 2; f++) {
      const bool in_ready = (top->in_ready_o >> f) & 1;
      const bool out_valid = (top->out_valid_o >> f) & 1;
      const bool out_ready = (top->out_ready_i >> f) & 1;
      const unsigned count = (f == 0) ? (top->count_o & 7) : ((top->count_o >> 3) & 7);
      checker.expect(count == model[f].size(), "count matches model");
      checker.expect(in_ready == (model[f].size() < depth[f]), "in_ready reflects free space");
      checker.expect(out_valid == !model[f].empty(), "out_valid reflects contents");
      if (out_valid && !model[f].empty()) {
        checker.expect(static_cast<uint32_t>(top->out_o >> (32 * f)) == model[f].front(), "head data matches model");
      }
      if ((clear >> f) & 1) {
        model[f].clear();
        producer[f].valid = false;
        continue;
      }
      const bool push = producer[f].valid && in_ready;
      const bool pop = out_valid && out_ready;
      if (pop && checker.expect(!model[f].empty(), "pop only from a non-empty FIFO")) {
        model[f].pop_front();
        pops[f]++;
      }
      if (push) {
        model[f].push_back(producer[f].data);
        producer[f].valid = false;
        pushes[f]++;
      }
    }

    tick(top.get(), context.get(), watchdog);

    // reset in mid-traffic drops contents and pending requests
    if (reset_now) {
      top->rst_ni = 0;
      top->eval();
      for (int f = 0; f < 2; f++) {
        model[f].clear();
        producer[f].valid = false;
      }
      top->in_valid_i = 0;
      tick(top.get(), context.get(), watchdog);
      top->rst_ni = 1;
    }
  }

  for (int f = 0; f < 2; f++) {
    checker.expect(pushes[f] > 10000 && pops[f] > 10000, "traffic reached both ends");
  }
  checker.expect(!watchdog.expired(), "cycle watchdog");
  top->final();
  return checker.finish();
}
