// ============================================================================
// gemm_long_cases.h : IS GEMM cases across several K tiles
// ============================================================================

#pragma once

// fills X and the stored W of an item with one byte value
static void fill_operands(Hbm& hbm, const Gemm& g, uint8_t x, uint8_t w) {
  for (int row = 0; row < g.m; row++)
    for (int col = 0; col < g.k; col++) hbm.mem[g.x_addr + (uint32_t)row * g.x_stride + col] = x;
  const uint32_t w_bytes = round_up(g.k, kDim) * round_up(g.n, 8);
  for (uint32_t i = 0; i < w_bytes; i++) hbm.mem[g.w_addr + i] = w;
}

// start of the weight run of output tile t and K tile j in the IS layout
static uint32_t pass_weight_addr(const Gemm& g, int t, int j) {
  const uint32_t c = kDim * kDim / shape_rows(g.m);
  return g.w_addr + (uint32_t)j * (c / kDim) * round_up(g.n, 8) * kDim + (uint32_t)t * c * kDim;
}

static void add_long_gemm_tests(std::vector<Test>& list) {
  struct Shape {
    const char* name;
    int m, k, n, dtype, ofmt;
    bool residual, bf16;
  };

  // K = C + 1, K = 2C and ragged K tiles in every shape, forced to IS
  static const Shape shapes[] = {
      {"ktile_m4_c_plus_1", 4, 129, 200, kInt8, kOutFp32, false, false},
      {"ktile_m12_c_plus_1", 12, 65, 96, kFp8, kOutBf16, true, true},
      {"ktile_m32_c_plus_1", 32, 33, 70, kInt8, kOutFp32, false, false},
      {"ktile_m8_two_c", 8, 256, 136, kInt8, kOutBf16, true, false},
      {"ktile_m16_two_c", 16, 128, 64, kFp8, kOutFp32, false, false},
      {"ktile_m32_two_c_fp8_out", 32, 64, 96, kFp8, kOutFp8, false, false},
      {"ktile_m32_ragged_k_and_n", 32, 100, 203, kInt8, kOutBf16, false, false},
      {"ktile_m16_ragged_fp8_resid", 16, 150, 70, kFp8, kOutFp32, true, true},
      {"ktile_m3_ragged_int8_out", 3, 300, 260, kInt8, kOutInt8, true, false},
      {"ktile_m8_many_tiles", 8, 520, 600, kInt8, kOutFp32, false, false},
      {"ktile_m1_gemv", 1, 1000, 136, kFp8, kOutBf16, false, false},
  };
  for (const Shape& s : shapes) {
    list.push_back({s.name, [s](Harness& h) {
      return single(h, s.name, s.m, s.k, s.n, s.dtype, s.ofmt, s.residual, s.bf16, 2);
    }});
  }

  // automatic IS with K from C + 1 to 4D, and OS by the first row of the rule above 4D
  list.push_back({"ktile_rule_auto_is", [](Harness& h) {
    Checker c{"ktile_rule_auto_is"};
    Gemm probe;
    probe.m = 32;
    probe.k = 100;
    probe.n = 400;
    if (!rule_input_stationary(probe)) c.fail("rule gives OS for M = 32, K = 100, N = 400");
    return single(h, "ktile_rule_auto_is", 32, 100, 400, kInt8, kOutFp32) && c.failures == 0;
  }});
  list.push_back({"ktile_rule_k_over_4d_os", [](Harness& h) {
    Checker c{"ktile_rule_k_over_4d_os"};
    Gemm probe;
    probe.m = 8;
    probe.k = 200;
    probe.n = 600;
    if (rule_input_stationary(probe)) c.fail("rule gives IS for K = 200 above 4D");
    return single(h, "ktile_rule_k_over_4d_os", 8, 200, 600, kInt8, kOutBf16) && c.failures == 0;
  }});

  // K = 16384 at the largest products, near the exactness limit of the lanes
  list.push_back({"ktile_k16384_fp8_max", [](Harness& h) {
    Allocator alloc;
    Gemm g = place(alloc, h.hbm, 4, 16384, 16, kFp8, kOutFp32, false, false, 2);
    fill_operands(h.hbm, g, 0x7E, 0x7E);
    std::vector<Item> items{make_item(g, 3)};
    bool ok = run_items(h, "ktile_k16384_fp8_max", items);
    Gemm neg = place(alloc, h.hbm, 4, 16384, 24, kFp8, kOutFp32, true, false, 2);
    fill_operands(h.hbm, neg, 0xFE, 0x7E);
    std::vector<Item> again{make_item(neg, 4)};
    return run_items(h, "ktile_k16384_fp8_max/negative", again) && ok;
  }});
  list.push_back({"ktile_k16384_int8", [](Harness& h) {
    Allocator alloc;
    Gemm g = place(alloc, h.hbm, 4, 16384, 40, kInt8, kOutBf16, false, false, 2);
    std::vector<Item> items{make_item(g, 5)};
    bool ok = run_items(h, "ktile_k16384_int8", items);
    Gemm low = place(alloc, h.hbm, 4, 16384, 8, kInt8, kOutFp32, false, false, 2);
    fill_operands(h.hbm, low, 0x80, 0x80);
    std::vector<Item> again{make_item(low, 6)};
    return run_items(h, "ktile_k16384_int8/minimum", again) && ok;
  }});

  // random K-tiled shards against the bound
  list.push_back({"ktile_random_bounds", [](Harness& h) {
    std::mt19937 rng(88001);
    Allocator alloc;
    bool ok = true;
    for (int i = 0; i < 12; i++) {
      Gemm draw;
      do {
        draw.m = 1 + (int)(rng() % kDim);
        draw.k = 1 + (int)(rng() % 700);
        draw.n = 1 + (int)(rng() % 300);
        draw.dtype = (int)(rng() % 2);
        draw.ofmt = (int)(rng() % 4);
        draw.residual = rng() % 2;
        draw.residual_bf16 = rng() % 2;
        draw.dataflow = 2;
      } while (!supported(draw) || (uint32_t)draw.k <= (uint32_t)(kDim * kDim / shape_rows(draw.m)));
      Gemm g = place(alloc, h.hbm, draw.m, draw.k, draw.n, draw.dtype, draw.ofmt, draw.residual,
                     draw.residual_bf16, 2);
      char name[96];
      std::snprintf(name, sizeof name, "ktile_random_bounds/m%d_k%d_n%d_%s", g.m, g.k, g.n,
                    g.dtype == kFp8 ? "fp8" : "int8");
      std::vector<Item> items{make_item(g, 300 + i)};
      ok = run_items(h, name, items) && ok;
    }
    return ok;
  }});

  // a read error on a weight burst of K tile 2, then clean items
  list.push_back({"ktile_slverr_later_pass", [](Harness& h) {
    Allocator alloc;
    Gemm bad = place(alloc, h.hbm, 8, 512, 256, kInt8, kOutFp32, false, false, 2);
    Gemm clean = place(alloc, h.hbm, 32, 100, 70, kInt8, kOutFp32, false, false, 2);
    uint64_t burst = pass_weight_addr(bad, 0, 2) + 256;
    h.hbm.error_bursts = {burst};
    Item failing = make_item(bad, 11);
    failing.expect_done = false;
    failing.expect_error = 0x01;
    failing.expect_err_addr = burst;
    h.backpressure = true;
    std::vector<Item> items{failing, make_item(clean, 12)};
    bool ok = run_items(h, "ktile_slverr_later_pass", items, false, false);
    h.backpressure = false;
    h.hbm.error_bursts.clear();
    Gemm after = place(alloc, h.hbm, 12, 96, 80, kFp8, kOutBf16, true, false, 2);
    std::vector<Item> next{make_item(after, 13)};
    return run_items(h, "ktile_slverr_later_pass/after", next) && ok;
  }});

  // a cancel in the fourth pass of a K-tiled item, then a clean K-tiled item
  list.push_back({"ktile_cancel_later_pass", [](Harness& h) {
    Allocator alloc;
    Gemm big = place(alloc, h.hbm, 32, 256, 256, kInt8, kOutFp32, false, false, 2);
    Gemm queued = place(alloc, h.hbm, 4, 200, 64, kInt8, kOutFp32, false, false, 2);
    Gemm after = place(alloc, h.hbm, 16, 130, 100, kInt8, kOutBf16, false, false, 2);
    Checker c{"ktile_cancel_later_pass"};
    allow_y(h.hbm, big);
    allow_y(h.hbm, queued);
    h.events.clear();
    h.hbm.violations.clear();
    h.to_send.push_back(make_item(big, 20));
    h.to_send.push_back(make_item(queued, 21));
    h.steps = 0;
    for (int i = 0; i < 40000 && h.steps < 3 * 32 + 5; i++) h.tick();
    if (h.steps < 3 * 32 + 5) c.fail("only %" PRIu64 " steps before the cancel", h.steps);
    if (!h.events.empty()) c.fail("event before the cancel");
    h.top->cancel_i = 1;
    h.top->cancel_seq_i = 20;
    h.tick();
    if (!run_until_events(h, 2, kWatchdog)) c.fail("watchdog waiting for cancelled events");
    for (const Event& e : h.events)
      if (!e.cancelled || e.error || e.unsupported) c.fail("item %d not reported cancelled", e.cmd_id);
    check_violations(c, h);
    std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
    std::vector<Item> items{make_item(after, 22)};
    bool ok = run_items(h, "ktile_cancel_later_pass/after", items);
    return ok && c.failures == 0;
  }});

  // a K-tiled item between short IS and OS items, under backpressure
  list.push_back({"ktile_between_items", [](Harness& h) {
    Allocator alloc;
    std::vector<Item> items;
    items.push_back(make_item(place(alloc, h.hbm, 8, 100, 64, kInt8, kOutFp32, false, false, 2), 40));
    items.push_back(make_item(place(alloc, h.hbm, 16, 200, 72, kFp8, kOutBf16, true, false, 2), 41));
    items.push_back(make_item(place(alloc, h.hbm, 32, 64, 40, kInt8, kOutFp32, false, false, 1), 42));
    items.push_back(make_item(place(alloc, h.hbm, 32, 70, 50, kInt8, kOutInt8, false, false, 2), 43));
    h.backpressure = true;
    bool ok = run_items(h, "ktile_between_items", items, false);
    h.backpressure = false;
    return ok;
  }});
}
