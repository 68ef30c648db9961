// ============================================================================
// mut_seq_cases.h : critical flag timing cases of the PU sequencer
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
}
