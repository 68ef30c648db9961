// ============================================================================
// test_track.cpp : random run of the tracker proof harness
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>

#include "Vgn_dma_track_fv.h"
#include "Vgn_dma_track_fv___024root.h"
#include "verilated.h"

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  auto top = std::make_unique<Vgn_dma_track_fv>(context.get());
  std::mt19937_64 rng(23);
  long passed = 0;
  long failed = 0;
  long allocs = 0;
  long full_cycles = 0;
  const long kCycles = 200000;

  auto clock = [&] {
    top->clk_i = 0;
    top->eval();
    context->timeInc(1);
    top->clk_i = 1;
    top->eval();
    context->timeInc(1);
  };

  top->rst_ni = 0;
  top->clear_i = 0;
  top->alloc_valid_i = 0;
  top->ret_req_i = 0;
  for (int cycle = 0; cycle < 3; cycle++) clock();
  top->rst_ni = 1;

  // the concurrent assertions in the harness and the tracker do the checking
  for (long cycle = 0; cycle < kCycles; cycle++) {
    top->clk_i = 0;
    top->alloc_valid_i = (rng() % 100) < 60;
    top->alloc_cls_i = rng() & 1;
    top->alloc_len_i = rng() & 1;
    top->alloc_res_i = rng() & 7;
    top->alloc_wgt_i = rng() & 7;
    top->ret_req_i = (rng() % 100) < 55;
    top->ret_id_i = rng() & 3;
    top->clear_i = (rng() % 1000) < 2;
    top->eval();
    if (top->alloc_valid_i && top->rootp->gn_dma_track_fv__DOT__alloc_ready) allocs++;
    if (top->rootp->gn_dma_track_fv__DOT__outstanding == 4) full_cycles++;
    clock();
    if (context->gotError()) {
      failed++;
      context->gotError(false);
    } else {
      passed++;
    }
  }

  std::printf("tracker_properties: %ld cycles, %ld allocations, %ld cycles with every tracker busy\n",
              kCycles, allocs, full_cycles);
  if (allocs < kCycles / 10) {
    std::printf("  too few allocations to exercise the tracker\n");
    failed++;
  }
  if (full_cycles < kCycles / 100) {
    std::printf("  the tracker was rarely full\n");
    failed++;
  }
  std::printf("checks: %ld passed, %ld failed\n", passed, failed);
  std::printf("%s: tracker_properties\n", failed == 0 ? "pass" : "FAIL");
  std::printf("%d passed, %d failed\n", failed == 0 ? 1 : 0, failed == 0 ? 0 : 1);
  return failed == 0 ? 0 : 1;
}
