// ============================================================================
// test_secded.cpp : SECDED code, correction and detection checks
// ============================================================================

#include <cstdint>
#include <memory>
#include <vector>

#include "Vgn_mem_secded_tb.h"
#include "tb_common.h"

// Independent model of the code: weight-3 columns ascending, then rotations of 0x1f
static std::vector<uint8_t> model_columns() {
  std::vector<uint8_t> columns;
  for (unsigned value = 0; value < 256; value++) {
    if (__builtin_popcount(value) == 3) columns.push_back(static_cast<uint8_t>(value));
  }
  for (unsigned shift = 0; shift < 8; shift++) {
    columns.push_back(static_cast<uint8_t>(((0x1fu << shift) | (0x1fu >> (8 - shift))) & 0xff));
  }
  return columns;
}

static uint8_t model_check(const std::vector<uint8_t>& columns, uint64_t data) {
  uint8_t check = 0;
  for (unsigned bit = 0; bit < 64; bit++) {
    if ((data >> bit) & 1) check ^= columns[bit];
  }
  return check;
}

static Watchdog watchdog(1000000);

static void apply(Vgn_mem_secded_tb* top, uint64_t data, unsigned flip_a, unsigned flip_b) {
  watchdog.cycles++;
  top->data_i = data;
  for (int word = 0; word < 3; word++) top->flip_i[word] = 0;
  for (unsigned bit : {flip_a, flip_b}) {
    if (bit < 72) top->flip_i[bit / 32] ^= (1u << (bit % 32));
  }
  top->eval();
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vgn_mem_secded_tb>(context.get());
  Checker checker;
  checker.watch_assertions(context.get());
  std::mt19937_64 rng(0x5ecded);
  const auto columns = model_columns();
  const unsigned none = 72;

  // clean words and code bits
  for (int trial = 0; trial < 2000; trial++) {
    uint64_t data = rng();
    if (trial == 0) data = 0;
    if (trial == 1) data = ~uint64_t{0};
    apply(top.get(), data, none, none);
    checker.expect(top->check_o == model_check(columns, data), "check bits match the Hsiao model");
    checker.expect(top->data_o == data && !top->single_o && !top->double_o, "clean word passes");
  }

  // every single flip
  for (int trial = 0; trial < 200; trial++) {
    uint64_t data = rng();
    for (unsigned bit = 0; bit < 72; bit++) {
      apply(top.get(), data, bit, none);
      checker.expect(top->data_o == data && top->single_o && !top->double_o,
                     "single flip of bit " + std::to_string(bit) + " corrected");
    }
  }

  // exhaustive double flips on a few words
  for (int trial = 0; trial < 8; trial++) {
    uint64_t data = rng();
    for (unsigned first = 0; first < 72; first++) {
      for (unsigned second = first + 1; second < 72; second++) {
        apply(top.get(), data, first, second);
        checker.expect(top->double_o && !top->single_o,
                       "double flip " + std::to_string(first) + "," + std::to_string(second) +
                           " detected");
      }
    }
  }

  checker.expect(!watchdog.expired(), "evaluation watchdog");
  top->final();
  return checker.finish();
}
