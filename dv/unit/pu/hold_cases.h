// ============================================================================
// hold_cases.h : held requests across stops and closed gate cycles
// ============================================================================

// Included by tb_pu.cpp after the other case files, so it uses their helpers.

// One item cancelled once wait() returns true, with a spared item queued behind it, whose
// data is checked. Unless the wait must come first, the cancelled item may also finish
// before the cancel, and then its data is checked.
static void cancel_when(Harness& h, Checker& c, const std::string& what, const Gemm& first,
                        const Gemm& second, uint32_t seq, const std::function<bool(uint64_t)>& wait,
                        bool wait_first) {
  std::vector<uint8_t> model = h.hbm.mem;
  Item a = make_item(first, seq);
  Item b = make_item(second, seq - 1);
  a.input_stationary = rule_input_stationary(first);
  b.input_stationary = rule_input_stationary(second);
  a.expected = gemm_ref::compute(first, model, a.input_stationary, kDim);
  b.expected = gemm_ref::compute(second, model, b.input_stationary, kDim);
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
  while (h.to_send.size() == 2) h.tick();
  const uint64_t taken = h.cycle;
  while (!wait(h.cycle - taken) && h.events.empty() && h.cycle - taken < kWatchdog) h.tick();
  if (wait_first && !h.events.empty()) c.fail("%s: item ended before the cancel", what.c_str());
  const uint64_t cancel_cycle = h.cycle;
  h.top->cancel_i = 1;
  h.top->cancel_seq_i = a.seq;
  h.tick();
  if (!run_until_events(h, 2, kWatchdog)) {
    c.fail("%s: watchdog", what.c_str());
    return;
  }
  const Event& ea = h.events[0];
  const Event& eb = h.events[1];
  if (ea.cmd_id != a.cmd_id || eb.cmd_id != b.cmd_id) c.fail("%s: event order", what.c_str());
  if (ea.error || ea.unsupported) c.fail("%s: first item error or unsupported", what.c_str());
  if (!ea.cancelled) {
    if (ea.cycle > cancel_cycle) c.fail("%s: first item done after its cancel", what.c_str());
    check_item_data(c, h, a);
  }
  if (eb.cancelled || eb.error || eb.unsupported) c.fail("%s: second item not done", what.c_str());
  check_item_data(c, h, b);
  check_violations(c, h);
  std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
}

// a wait that ends in the n-th cycle, from 0, in which a request waits
static std::function<bool(uint64_t)> at_stall(Harness& h, bool stat, int cycle) {
  auto count = std::make_shared<int>(0);
  return [&h, stat, cycle, count](uint64_t) {
    const bool now = stat ? h.top->stat_stall_o : h.top->desc_stall_o;
    return now && (*count)++ == cycle;
  };
}

// A cancel in the first cycles of an OS item with a residual, whose descriptors fill the DMA
// queue, at read latency 20. The short case cancels in the first cycle in which a descriptor
// waits for room, the sweep in each of the first 24 cycles.
static bool cancel_descriptor_case(Harness& h, const std::string& name, bool sweep) {
  h.hbm.latency = 20;
  Allocator alloc;
  Checker c{name};
  static const int shapes[][2] = {{1, 32}, {5, 72}, {8, 128}};
  std::vector<int> points{0};
  if (sweep) {
    points.clear();
    for (int o = 0; o < 24; o++) points.push_back(o);
  }
  uint32_t seq = 400;
  int cancels = 0;
  for (const auto& shape : shapes) {
    Gemm first = place(alloc, h.hbm, shape[0], shape[1], 32, kInt8, kOutFp32, true, false, 1);
    Gemm second = place(alloc, h.hbm, 4, 40, 36, kFp8, kOutBf16, true, false, 2);
    for (int point : points) {
      if (c.failures) break;
      char what[64];
      std::snprintf(what, sizeof what, "m%d_k%d %s %d", shape[0], shape[1], sweep ? "offset" : "stall",
                    point);
      auto wait = sweep ? std::function<bool(uint64_t)>([point](uint64_t since) { return (int)since >= point; })
                        : at_stall(h, false, point);
      cancel_when(h, c, what, first, second, seq, wait, !sweep);
      seq += 2;
      cancels++;
    }
  }
  std::printf("  [%s] %d cancels\n", name.c_str(), cancels);
  h.hbm.latency = 150;
  return c.failures == 0;
}

// A cancel of an IS item across K tiles (M 2, K 152, N 64) at read latency 20. The short case
// cancels in four of the cycles in which the array holds the stationary load of K tile 1,
// the sweep in every cycle of the early passes and in every seventh cycle after them. A
// clean K-tiled item follows.
static bool cancel_stationary_case(Harness& h, const std::string& name, bool sweep) {
  h.hbm.latency = 20;
  Allocator alloc;
  Checker c{name};
  Gemm first = place(alloc, h.hbm, 2, 152, 64, kFp8, kOutBf16, false, false, 2);
  Gemm second = place(alloc, h.hbm, 3, 40, 36, kInt8, kOutFp32, false, false, 2);
  std::vector<int> points;
  if (sweep) {
    for (int o = 40; o < 140; o++) points.push_back(o);
    for (int o = 140; o < 520; o += 7) points.push_back(o);
  } else {
    points = {0, 5, 20, 40};
  }
  uint32_t seq = 600;
  for (int point : points) {
    if (c.failures) break;
    auto wait = sweep ? std::function<bool(uint64_t)>([point](uint64_t since) { return (int)since >= point; })
                      : at_stall(h, true, point);
    cancel_when(h, c, (sweep ? "offset " : "stall ") + std::to_string(point), first, second, seq, wait,
                !sweep);
    seq += 2;
  }
  std::printf("  [%s] %zu cancels\n", name.c_str(), points.size());
  h.hbm.latency = 150;
  std::vector<Item> after{make_item(place(alloc, h.hbm, 2, 152, 64, kFp8, kOutBf16, false, false, 2), 9)};
  return run_items(h, name + "/after", after) && c.failures == 0;
}

// IS across K tiles (M 2, DATAFLOW 2) on a throttled PU, at THERM_DUTY 8 and 1. The gate
// closes while steps wait and while the next K tile is loaded, and the results must not
// change. The bound does not apply to a throttled PU.
static bool throttled_case(Harness& h, const std::string& name, const std::vector<int>& ks) {
  Allocator alloc;
  bool ok = true;
  for (int duty : {8, 1}) {
    h.duty = duty;
    std::vector<Item> items;
    int id = 1;
    for (int k : ks)
      items.push_back(make_item(place(alloc, h.hbm, 2, k, 40 + k / 8, k % 3 ? kFp8 : kInt8, kOutBf16,
                                      k == 300, false, 2), id++));
    ok = run_items(h, name + "/duty" + std::to_string(duty), items, false) && ok;
    h.backpressure = true;
    std::vector<Item> again{make_item(place(alloc, h.hbm, 2, ks.front(), 40, kFp8, kOutFp32, true, true, 2), id++)};
    ok = run_items(h, name + "/duty" + std::to_string(duty) + "/backpressure", again, false) && ok;
    h.backpressure = false;
  }
  h.duty = -1;
  return ok;
}

// ROTARY K entries as columns with heads shorter than 32 elements, whose groups hold fewer
// than 16 lanes. The 128 one-byte pieces of a column entry exceed the bound.
static bool column_heads_case(Harness& h, const std::string& name, const std::vector<uint32_t>& dims) {
  Allocator alloc;
  Checker c{name};
  const uint64_t k_cache = round_up(alloc.take(2 * 4096 + 4096, 4096), 4096);
  std::vector<Item> items;
  int id = 1100;
  uint32_t token = 5;
  for (uint32_t head_dim : dims) {
    Item it = rotary_item(alloc, h.hbm, id++, 1, head_dim, 128 / head_dim, (int)(token % 4), 2);
    gn::VectorBody& b = it.vb;
    b.y_layout = gn::kVecLayoutColumn;
    b.out_scale = 4.0f;
    b.x_stride = 0;
    b.y_addr = k_cache + 4096ull * (token / 32) + token % 32;
    b.y_stride = 0;
    items.push_back(it);
    token += 17;
  }
  std::vector<uint8_t> image = h.hbm.mem;
  for (const Item& it : items) vector_reference(it.vb, image);
  bool ok = run_items(h, name, items, false);
  check_cache(c, h.hbm, image, k_cache, 2 * 4096);
  return ok && c.failures == 0;
}

static void add_hold_tests(std::vector<Test>& list) {
  list.push_back({"cancel_at_descriptor_stall", [](Harness& h) {
    return cancel_descriptor_case(h, "cancel_at_descriptor_stall", false);
  }});
  list.push_back({"cancel_at_start_resid_latency20", [](Harness& h) {
    return cancel_descriptor_case(h, "cancel_at_start_resid_latency20", true);
  }});
  list.push_back({"ktile_cancel_at_stationary_stall", [](Harness& h) {
    return cancel_stationary_case(h, "ktile_cancel_at_stationary_stall", false);
  }});
  list.push_back({"ktile_cancel_sweep_latency20", [](Harness& h) {
    return cancel_stationary_case(h, "ktile_cancel_sweep_latency20", true);
  }});
  list.push_back({"ktile_throttled", [](Harness& h) { return throttled_case(h, "ktile_throttled", {256}); }});
  list.push_back({"ktile_throttled_long", [](Harness& h) {
    return throttled_case(h, "ktile_throttled_long", {256, 300, 520, 768});
  }});
  list.push_back({"vector_rotary_column_short_heads", [](Harness& h) {
    return column_heads_case(h, "vector_rotary_column_short_heads", {16, 2});
  }});
  list.push_back({"vector_rotary_column_heads_4_8", [](Harness& h) {
    return column_heads_case(h, "vector_rotary_column_heads_4_8", {4, 8});
  }});
}

// Six GEMMs while both read ports refuse AR at read latency 30. The first item waits for its
// reads, four fill the queue and the sixth waits at the work port. The cancel withdraws the
// waiting offer in its own cycle, once from the first item's sequence number, as an engine
// reset sends it, and once from the fourth, as an abort sends it. Items below the cancel run
// to their results, the covered ones end cancelled, the withdrawn one never runs, and a
// clean item follows.
static bool withdrawn_offer_case(Harness& h, const std::string& name) {
  static const int shapes[6][3] = {{1, 32, 32}, {2, 64, 40}, {4, 96, 56},
                                   {5, 64, 64}, {7, 128, 80}, {8, 128, 96}};
  Checker c{name};
  Allocator alloc;
  h.hbm.latency = 30;
  uint32_t seq = 700;
  for (int first_cancelled : {0, 3}) {
    std::vector<Item> items;
    for (const auto& shape : shapes)
      items.push_back(make_item(place(alloc, h.hbm, shape[0], shape[1], shape[2], kInt8, kOutFp32,
                                      false, false, 1), seq++));
    const std::vector<uint8_t> model = h.hbm.mem;
    for (int i = 0; i < 6; i++) {
      Item& it = items[i];
      it.expect_done = i < first_cancelled;
      it.expect_cancelled = i >= first_cancelled;
      if (it.expect_done) it.expected = gemm_ref::compute(it.g, model, false, kDim);
      if (i < 5) allow_y(h.hbm, it.g);
      h.to_send.push_back(it);
    }
    h.events.clear();
    h.accepted.clear();
    h.hbm.violations.clear();

    h.ar_held = true;
    const uint64_t start = h.cycle;
    while (h.cycle - start < 200) h.tick();
    if (h.to_send.size() != 1 || h.top->work_ready_o || !h.events.empty())
      c.fail("cancel from item %d: the sixth item does not wait at the work port", first_cancelled);

    h.top->cancel_i = 1;
    h.top->cancel_seq_i = items[first_cancelled].seq;
    h.to_send.pop_front();
    h.tick();
    for (int i = 0; i < 5; i++) h.tick();
    h.ar_held = false;
    if (!run_until_events(h, 5, kWatchdog))
      c.fail("cancel from item %d: watchdog with %zu of 5 events", first_cancelled, h.events.size());
    for (int i = 0; i < 300; i++) h.tick();
    items.pop_back();
    check_events(c, h, items);
    check_violations(c, h);
    for (const Item& it : items)
      if (it.expect_done) check_item_data(c, h, it);
    std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
  }
  h.ar_held = false;
  h.hbm.latency = 150;
  std::vector<Item> after{make_item(place(alloc, h.hbm, 6, 64, 72, kInt8, kOutFp32, false, false, 1), 720)};
  return run_items(h, name + "/after", after) && c.failures == 0;
}

static void add_work_port_tests(std::vector<Test>& list) {
  list.push_back({"work_offer_withdrawn_by_cancel", [](Harness& h) {
    return withdrawn_offer_case(h, "work_offer_withdrawn_by_cancel");
  }});
}
