// ============================================================================
// mut_seq_cases.h : stop timing cases of the PU sequencer
// ============================================================================

#pragma once

// Included by tb_pu.cpp after the GEMM helpers, so it uses them as they are.

// order of the critical flag and the cancel of a running item
enum class FlagOrder { SameCycle, FlagFirst, CancelFirst };

static const char* flag_order_label(FlagOrder order) {
  if (order == FlagOrder::SameCycle) return "same cycle";
  if (order == FlagOrder::FlagFirst) return "flag first";
  return "cancel first";
}

// The governor's flag takes effect in the PU one cycle after critical_next_i, so the flag
// is raised one tick ahead of the cycle in which it must meet the cancel.
static void flag_and_cancel(Harness& h, FlagOrder order, uint32_t seq) {
  auto cancel = [&h, seq]() {
    h.top->cancel_i = 1;
    h.top->cancel_seq_i = seq;
  };

  if (order == FlagOrder::CancelFirst) {
    h.critical = true;
    cancel();
    h.tick();
    h.tick();
    return;
  }

  h.critical = true;
  h.tick();
  if (order == FlagOrder::FlagFirst) h.tick();
  cancel();
  h.tick();
}

static void add_mut_seq_tests(std::vector<Test>& list) {
  // A running item meets the critical flag and a cancel in one cycle, or one cycle apart in
  // either order, once while its operands load and once while the array runs. Only a flag
  // that takes effect before the cancel fails it (code 0x08). A clean item follows each group.
  list.push_back({"thermal_cancel_order", [](Harness& h) {
    Checker c{"thermal_cancel_order"};
    Allocator alloc;
    bool ok = true;
    const FlagOrder orders[] = {FlagOrder::SameCycle, FlagOrder::FlagFirst, FlagOrder::CancelFirst};
    uint32_t seq = 600;

    for (int dataflow = 1; dataflow <= 2; dataflow++) {
      const char* flow = dataflow == 1 ? "OS" : "IS";
      for (int running = 0; running < 2; running++) {
        const char* phase = running ? "array running" : "loading";
        for (FlagOrder order : orders) {
          Gemm g = dataflow == 1 ? place(alloc, h.hbm, 8, 1024, 256, kInt8, kOutFp32, false, false, 1)
                                 : place(alloc, h.hbm, 16, 64, 512, kFp8, kOutBf16, false, false, 2);
          Item it = make_item(g, (int)seq);
          it.expect_done = false;
          if (order == FlagOrder::FlagFirst) {
            it.expect_error = 0x08;
          } else {
            it.expect_cancelled = true;
          }

          allow_y(h.hbm, g);
          h.events.clear();
          h.accepted.clear();
          h.hbm.violations.clear();
          h.to_send.push_back(it);

          // loading: 40 cycles after the PU took the item; running: after its 64th step
          const uint64_t limit = h.cycle + kWatchdog;
          const uint64_t steps_before = h.steps;
          while (h.accepted.empty() && h.cycle < limit) h.tick();
          if (running) {
            while (h.steps < steps_before + 64 && h.events.empty() && h.cycle < limit) h.tick();
          } else {
            for (int i = 0; i < 40; i++) h.tick();
            if (h.steps != steps_before) c.fail("%s, %s: steps before the flag", flow, phase);
          }
          if (!h.events.empty() || h.cycle >= limit)
            c.fail("%s, %s, %s: item ended before the flag", flow, phase, flag_order_label(order));
          flag_and_cancel(h, order, it.seq);
          for (int i = 0; i < 6; i++) h.tick();
          h.critical = false;

          if (!run_until_events(h, 1, kWatchdog))
            c.fail("%s, %s, %s: watchdog waiting for the event", flow, phase, flag_order_label(order));
          std::vector<Item> items{it};
          const int before = c.failures;
          check_events(c, h, items);
          if (c.failures != before)
            std::printf("  [thermal_cancel_order] above: %s, %s, %s\n", flow, phase, flag_order_label(order));
          for (int i = 0; i < 100; i++) h.tick();
          check_violations(c, h);
          std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
          seq++;
        }

        Gemm after = place(alloc, h.hbm, 5, 96, 72, kFp8, kOutFp32, true, false, dataflow);
        std::vector<Item> next{make_item(after, (int)seq)};
        seq++;
        ok = run_items(h, "thermal_cancel_order/after", next) && ok;
      }
    }
    return ok && c.failures == 0;
  }});

  // A GEMM that leaves the queue while the flag is in effect fails at once (code 0x08) and
  // issues no read and no write, also when the flag lasts only for the cycle in which the
  // sequencer takes the item (the cycle after the work handshake), that cycle and the next,
  // or the next alone.
  list.push_back({"thermal_flag_at_take", [](Harness& h) {
    Checker c{"thermal_flag_at_take"};
    Allocator alloc;
    bool ok = true;
    struct Pulse {
      const char* name;
      int lead;
      int delay;
      int cycles;
    };
    const Pulse pulses[] = {{"take cycle only", 0, 0, 1},
                            {"take cycle and the next", 0, 0, 2},
                            {"from before the handshake", 1, 0, 4},
                            {"cycle after the take only", 0, 1, 1}};
    uint32_t seq = 640;

    for (int dataflow = 1; dataflow <= 2; dataflow++) {
      const char* flow = dataflow == 1 ? "OS" : "IS";
      for (const Pulse& pulse : pulses) {
        Gemm g = place(alloc, h.hbm, 8, 128, 96, kInt8, kOutFp32, false, false, dataflow);
        Item it = make_item(g, (int)seq);
        it.expect_done = false;
        it.expect_error = 0x08;
        seq++;

        allow_y(h.hbm, g);
        h.events.clear();
        h.accepted.clear();
        h.hbm.violations.clear();
        for (int i = 0; i < 10 && !h.top->idle_o; i++) h.tick();
        if (!h.top->idle_o) c.fail("%s, %s: PU not idle before the item", flow, pulse.name);
        const uint64_t reads = h.hbm.ar_count;
        const uint64_t writes = h.hbm.aw_count;

        // the flag is in effect from the cycle after critical_next_i is set
        h.critical = pulse.delay == 0;
        for (int i = 0; i < pulse.lead; i++) h.tick();
        h.to_send.push_back(it);
        h.tick();
        if (h.accepted.size() != 1) c.fail("%s, %s: item not accepted at once", flow, pulse.name);
        for (int i = 1; i < pulse.delay; i++) h.tick();
        h.critical = true;
        for (int i = 1; i < pulse.cycles - pulse.lead + (pulse.delay != 0 ? 1 : 0); i++) h.tick();
        h.critical = false;

        if (!run_until_events(h, 1, kWatchdog))
          c.fail("%s, %s: watchdog waiting for the event", flow, pulse.name);
        std::vector<Item> items{it};
        const int before = c.failures;
        check_events(c, h, items);
        if (h.hbm.ar_count != reads || h.hbm.aw_count != writes)
          c.fail("%s, %s: %" PRIu64 " reads and %" PRIu64 " writes issued, want none", flow, pulse.name,
                 h.hbm.ar_count - reads, h.hbm.aw_count - writes);
        if (c.failures != before)
          std::printf("  [thermal_flag_at_take] above: %s, %s\n", flow, pulse.name);
        for (int i = 0; i < 50; i++) h.tick();
        check_violations(c, h);
        std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
      }

      Gemm after = place(alloc, h.hbm, 6, 64, 40, kInt8, kOutBf16, false, false, dataflow);
      std::vector<Item> next{make_item(after, (int)seq)};
      seq++;
      ok = run_items(h, "thermal_flag_at_take/after", next) && ok;
    }
    return ok && c.failures == 0;
  }});

  // A cancel at every cycle of an item's start and end and every third cycle between, at read
  // and write latencies of one to four cycles, with a second item queued behind it that the
  // cancel spares. At these latencies the last reads and write responses of the stopped item
  // return inside the first cycles of the stop sequence.
  list.push_back({"cancel_sweep_short_latency", [](Harness& h) {
    Checker c{"cancel_sweep_short_latency"};
    Allocator alloc;
    const int saved_latency = h.hbm.latency;
    const int saved_b_latency = h.hbm.b_latency;
    Gemm first = place(alloc, h.hbm, 8, 64, 64, kInt8, kOutFp32, false, false, 1);
    Gemm second = place(alloc, h.hbm, 4, 40, 36, kFp8, kOutBf16, true, false, 2);
    std::vector<uint8_t> model = h.hbm.mem;
    std::vector<uint8_t> first_y = gemm_ref::compute(first, model, false, kDim);
    std::vector<uint8_t> second_y = gemm_ref::compute(second, model, true, kDim);
    const int latencies[][2] = {{1, 1}, {2, 4}, {4, 2}};
    uint32_t seq = 1000;
    std::size_t runs = 0;

    for (const auto& latency : latencies) {
      h.hbm.latency = latency[0];
      h.hbm.b_latency = latency[1];

      // length of the item alone at this latency
      int length = 0;
      {
        Item alone = make_item(first, (int)seq++);
        h.events.clear();
        allow_y(h.hbm, first);
        h.to_send.push_back(alone);
        const uint64_t start = h.cycle;
        if (!run_until_events(h, 1, kWatchdog)) c.fail("latency %d: watchdog on the uncancelled run", latency[0]);
        length = (int)(h.cycle - start);
      }

      std::vector<int> offsets;
      for (int o = 0; o < 32; o++) offsets.push_back(o);
      for (int o = 32; o < length - 16; o += 3) offsets.push_back(o);
      for (int o = std::max(32, length - 16); o < length + 4; o++) offsets.push_back(o);

      for (int offset : offsets) {
        seq += 2;
        Item a = make_item(first, (int)seq);
        Item b = make_item(second, (int)seq - 1);
        a.expected = first_y;
        b.expected = second_y;
        b.input_stationary = true;
        for (const Item* it : {&a, &b}) {
          const int size = gemm_ref::out_size(it->g.ofmt);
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
        runs++;
        if (!run_until_events(h, 2, kWatchdog)) {
          c.fail("latency %d, offset %d: watchdog", latency[0], offset);
          break;
        }
        const Event& ea = h.events[0];
        const Event& eb = h.events[1];
        if (ea.cmd_id != a.cmd_id || eb.cmd_id != b.cmd_id)
          c.fail("latency %d, offset %d: event order", latency[0], offset);
        if (ea.error || ea.unsupported) c.fail("latency %d, offset %d: first item error or unsupported", latency[0], offset);
        if (!ea.cancelled) {
          if (ea.cycle > cancel_cycle) c.fail("latency %d, offset %d: first item done after its cancel", latency[0], offset);
          check_item_data(c, h, a);
        }
        if (eb.cancelled || eb.error || eb.unsupported)
          c.fail("latency %d, offset %d: second item not done", latency[0], offset);
        check_item_data(c, h, b);
        check_violations(c, h);
        std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
        if (c.failures) break;
      }
      if (c.failures) break;
    }

    h.hbm.latency = saved_latency;
    h.hbm.b_latency = saved_b_latency;
    std::printf("  [cancel_sweep_short_latency] %zu cancels at read latencies of 1, 2 and 4 cycles\n", runs);
    return c.failures == 0;
  }});
}
