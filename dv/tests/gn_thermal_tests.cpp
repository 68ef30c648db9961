// ============================================================================
// gn_thermal_tests.cpp : thermal governor and counter tests of gn_top
// ============================================================================

// Included by gn_top_tests.cpp inside its unnamed namespace, after Bench.

// ============================================================================
// Sensors and counters
// ============================================================================

// The sensor scripts of the harness and the thermal model, driven together.
struct Sensors {
  Bench&       b;
  ThermalModel model;

  explicit Sensors(Bench& bench)
      : b(bench), model(bench.model.config().num_pu, Harness::kIdleTempCode) {
    model.power_on_reset(bench.hw.reset_release());
  }

  void reading(unsigned pu, uint64_t cycle, unsigned code, bool valid = true) {
    b.hw.temp_script[pu].push_back(TempStep{cycle, valid, code});
    model.drive(pu, cycle, valid, code);
  }

  void reading_in(unsigned pu, uint64_t delay, unsigned code, bool valid = true) {
    reading(pu, b.hw.cycle() + delay, code, valid);
  }

  // Only while the readings are steady, so that the few cycles between the
  // four writes change no flag.
  void write(const ThermalRegs& regs) {
    b.hw.apb_write(kRegThermWarn, regs.warn.word());
    b.hw.apb_write(kRegThermThrottle, regs.throttle.word());
    b.hw.apb_write(kRegThermCrit, regs.critical.word());
    b.hw.apb_write(kRegThermDuty, regs.duty);
    model.write_regs(b.hw.cycle(), regs);
  }

  void check_state(const std::string& label) {
    const uint32_t warn  = b.hw.apb_read(kRegThermStateWarn);
    const uint32_t throt = b.hw.apb_read(kRegThermStateThrot);
    const uint32_t crit  = b.hw.apb_read(kRegThermStateCrit);
    const uint64_t now   = b.hw.cycle();
    b.sb.check(warn == model.state_register(kFlagWarn, now) && throt == model.state_register(kFlagThrottle, now) &&
                   crit == model.state_register(kFlagCritical, now),
               label + ": state warn " + hex_text(warn) + " throttle " + hex_text(throt) + " critical " +
                   hex_text(crit) + ", expected " + hex_text(model.state_register(kFlagWarn, now)) + " " +
                   hex_text(model.state_register(kFlagThrottle, now)) + " " +
                   hex_text(model.state_register(kFlagCritical, now)));
    for (unsigned pu = 0; pu < b.model.config().num_pu; ++pu) {
      const uint32_t code = b.hw.apb_read(static_cast<uint16_t>(kRegThermCodeBase + 4 * pu));
      const uint32_t want = model.code_register(pu, b.hw.cycle());
      b.sb.check(code == want, label + ": THERM_CODE[" + std::to_string(pu) + "] " + hex_text(code) + " expected " +
                                   hex_text(want));
    }
  }
};

void run_until(Bench& b, uint64_t cycle) {
  if (b.hw.cycle() < cycle) {
    b.hw.run(cycle - b.hw.cycle());
  }
}

uint64_t read_counter(Bench& b, unsigned index, bool* slverr = nullptr) {
  bool           low_error  = false;
  bool           high_error = false;
  const uint64_t low        = b.hw.apb_read(perf_offset(index), &low_error);
  const uint64_t high       = b.hw.apb_read(static_cast<uint16_t>(perf_offset(index) + 4), &high_error);
  if (slverr != nullptr) {
    *slverr = low_error || high_error;
  }
  return low | (high << 32);
}

// The counters of section 5.2 that follow from the records, against the model.
CounterExpectation expected_counters(Bench& b) {
  const Config&      cfg = b.model.config();
  CounterExpectation expect(cfg.num_pu);
  const size_t       count = std::min(b.sb.outcomes.size(), b.sb.all_slots.size());
  for (size_t i = 0; i < count; ++i) {
    expect.add(cfg, b.sb.all_slots[i], b.sb.outcomes[i]);
  }
  return expect;
}

// Every read port of the PU stays within its allowance in [from, to), and
// at least one AR falls in that interval. The interval is shrunk by a few
// cycles on each side because the harness and the block count cycles from
// different edges.
void check_read_allowance(Bench& b, unsigned pu, uint32_t duty, uint64_t from, uint64_t to,
                          const std::string& label) {
  constexpr uint64_t kEdge    = 4;
  const uint64_t     begin    = from + kEdge;
  const uint64_t     end      = to > kEdge ? to - kEdge : 0;
  unsigned           observed = 0;
  for (unsigned port = 2 * pu; port < 2 * pu + 2; ++port) {
    std::vector<ArEvent> events;
    for (const ArEvent& event : b.hw.ar_log[port]) {
      if (event.cycle >= begin && event.cycle < end) {
        events.push_back(event);
      }
    }
    observed += static_cast<unsigned>(events.size());
    for (uint64_t span : {16ull, 64ull, 256ull, 1024ull}) {
      uint64_t worst = 0;
      for (size_t first = 0; first < events.size(); ++first) {
        uint64_t beats = 0;
        for (size_t next = first; next < events.size() && events[next].cycle < events[first].cycle + span; ++next) {
          beats += events[next].beats;
        }
        worst = std::max(worst, beats);
      }
      b.sb.check(worst <= read_beat_limit(span, duty),
                 label + ": port " + std::to_string(port) + " issued " + std::to_string(worst) + " beats in " +
                     std::to_string(span) + " throttled cycles, allowance " +
                     std::to_string(read_beat_limit(span, duty)));
    }
  }
  b.sb.check(observed > 0, label + ": the PU issued reads while throttled, so the gate was exercised");
}

unsigned ar_count(Bench& b, unsigned pu, uint64_t from, uint64_t to) {
  unsigned count = 0;
  for (unsigned port = 2 * pu; port < 2 * pu + 2; ++port) {
    for (const ArEvent& event : b.hw.ar_log[port]) {
      count += event.cycle >= from && event.cycle < to ? 1 : 0;
    }
  }
  return count;
}

// ============================================================================
// Registers and levels
// ============================================================================

void test_thermal_registers(Bench& b) {
  Sensors        s(b);
  const Config&  cfg   = b.model.config();
  const uint32_t seen  = Harness::kIdleTempCode | kThermCodeSeen;
  const ThermalRegs reset;

  b.sb.check(b.hw.apb_read(kRegThermWarn) == reset.warn.word(), "THERM_WARN reset value");
  b.sb.check(b.hw.apb_read(kRegThermThrottle) == reset.throttle.word(), "THERM_THROTTLE reset value");
  b.sb.check(b.hw.apb_read(kRegThermCrit) == reset.critical.word(), "THERM_CRIT reset value");
  b.sb.check(b.hw.apb_read(kRegThermDuty) == 8, "THERM_DUTY reset value");
  s.check_state("after reset with idle readings");
  b.sb.check(b.hw.apb_read(kRegThermCodeBase) == seen, "THERM_CODE[0] holds the idle reading with SEEN");
  b.sb.check((b.hw.apb_read(kRegIrqStatus) & kIrqThermalBit) == 0, "cool readings raise no THERMAL");

  // field widths and the duty clamp
  b.hw.apb_write(kRegThermWarn, 0xFFFFFFFFu);
  b.sb.check(b.hw.apb_read(kRegThermWarn) == 0x03FF07FFu, "THERM_WARN keeps [10:0] and [25:16]");
  b.hw.apb_write(kRegThermWarn, reset.warn.word());
  const std::pair<uint32_t, uint32_t> duties[] = {{0, 1}, {1, 1}, {16, 16}, {17, 16}, {0x28, 8}, {5, 5}};
  for (const auto& duty : duties) {
    b.hw.apb_write(kRegThermDuty, duty.first);
    const uint32_t value = b.hw.apb_read(kRegThermDuty);
    b.sb.check(value == duty.second && value == duty_after_write(duty.first),
               "THERM_DUTY write " + hex_text(duty.first) + " reads " + hex_text(value));
  }
  b.hw.apb_write(kRegThermDuty, 8);

  // read-only state, unmapped PUs
  bool slverr = false;
  b.hw.apb_write(kRegThermStateCrit, 0xFFFF, &slverr);
  b.sb.check(!slverr && b.hw.apb_read(kRegThermStateCrit) == 0, "state registers ignore writes");
  for (unsigned pu = cfg.num_pu; pu < 16; pu += 13) {
    const uint32_t value = b.hw.apb_read(static_cast<uint16_t>(kRegThermCodeBase + 4 * pu), &slverr);
    b.sb.check(slverr && value == 0, "THERM_CODE[" + std::to_string(pu) + "] is unmapped");
  }

  // counter numbering
  for (unsigned index : {kPerfFailed, kPerfAborted, kPerfAnyThrottled, kPerfAnyCritical, perf_throttled(0),
                         perf_items_done(cfg.num_pu - 1)}) {
    const uint64_t value = read_counter(b, index, &slverr);
    b.sb.check(!slverr && value == 0, "counter " + std::to_string(index) + " is mapped and zero");
  }
  for (unsigned index : {2 + 4 * cfg.num_pu, 119u, 124u, 127u, 128 + 4 * cfg.num_pu}) {
    if (perf_mapped(index, cfg.num_pu)) {
      continue;
    }
    const uint32_t value = b.hw.apb_read(perf_offset(index), &slverr);
    b.sb.check(slverr && value == 0, "counter " + std::to_string(index) + " is unmapped");
  }
}

// PU 1 is ramped through every level and back while idle.
void test_thermal_levels(Bench& b) {
  Sensors        s(b);
  const unsigned pu    = b.model.config().num_pu - 1;
  const uint64_t start = b.hw.cycle();
  b.hw.apb_write(kRegIrqMask, kIrqErrorBit | kIrqThermalBit);
  b.model.write_irq_mask(kIrqErrorBit | kIrqThermalBit);
  const unsigned msi_before = b.hw.msi_count;

  struct Plateau {
    unsigned    code;
    const char* what;
  };
  const Plateau plateaus[] = {
      {505, "warn"},
      {545, "throttle"},
      {525, "throttle held between RELEASE and SET"},
      {585, "critical"},
      {565, "critical held"},
      {555, "critical released, throttle held"},
      {515, "throttle released, warn held"},
      {470, "every level released"},
  };
  constexpr uint64_t kPlateau = 400;
  uint64_t           at       = start + 100;
  for (const Plateau& plateau : plateaus) {
    s.reading(pu, at, plateau.code);
    at += kPlateau;
  }

  // readings stop, then resume cool: flags and code hold meanwhile
  s.reading(pu, at, 0, false);
  s.reading(pu, at + 200, Harness::kIdleTempCode);
  const uint64_t last = at + 200;

  at = start + 100;
  for (const Plateau& plateau : plateaus) {
    run_until(b, at + kPlateau / 2);
    s.check_state(plateau.what);
    at += kPlateau;
  }
  run_until(b, at + 100);
  s.check_state("readings stopped");
  run_until(b, last + 50);
  s.check_state("readings resumed");

  // the critical level of an idle PU fails nothing
  b.sb.check((b.hw.apb_read(kRegStatus) & kStatusErrHalt) == 0, "critical on an idle PU leaves the ring running");
  b.sb.check(b.hw.apb_read(kRegErrCount) == 0, "critical on an idle PU logs nothing");

  // THERMAL, W1C and set again by the next change
  const uint64_t now     = b.hw.cycle();
  const unsigned changes = static_cast<unsigned>(s.model.changes(start, now).size());
  b.sb.check(changes == 6, "six flag changes expected by the model, got " + std::to_string(changes));
  b.sb.check((b.hw.apb_read(kRegIrqStatus) & kIrqThermalBit) != 0, "THERMAL set by the changes");
  b.model.raise(kIrqThermal);
  const unsigned msi = b.hw.msi_count - msi_before;
  b.sb.check(msi == 1, "one MSI while THERMAL stayed set, got " + std::to_string(msi));
  b.hw.apb_write(kRegIrqStatus, kIrqThermalBit);
  b.model.write_irq_status(kIrqThermalBit);
  b.sb.check((b.hw.apb_read(kRegIrqStatus) & kIrqThermalBit) == 0, "THERMAL cleared by W1C");
  s.reading_in(pu, 10, 510);
  b.hw.run(40);
  b.sb.check((b.hw.apb_read(kRegIrqStatus) & kIrqThermalBit) != 0, "THERMAL set again by the next change");
  b.model.raise(kIrqThermal);
  s.reading_in(pu, 10, Harness::kIdleTempCode);
  b.hw.run(40);
  b.sb.check(b.hw.msi_count - msi_before == 2, "a second MSI after the W1C");
  b.hw.apb_write(kRegIrqStatus, kIrqThermalBit);
  b.model.write_irq_status(kIrqThermalBit);

  // counters of the level time, exact
  const uint64_t end = b.hw.cycle();
  for (unsigned p = 0; p < b.model.config().num_pu; ++p) {
    const uint64_t want = s.model.cycles_with(p, kFlagThrottle, 0, end);
    const uint64_t got  = read_counter(b, perf_throttled(p));
    b.sb.check(got == want, "throttled cycles of PU " + std::to_string(p) + ": " + std::to_string(got) +
                                " expected " + std::to_string(want));
  }
  const uint64_t any_throttled = read_counter(b, kPerfAnyThrottled);
  const uint64_t any_critical  = read_counter(b, kPerfAnyCritical);
  b.sb.check(any_throttled == s.model.cycles_with_any(kFlagThrottle, 0, end),
             "cycles with a PU throttled: " + std::to_string(any_throttled));
  b.sb.check(any_critical == s.model.cycles_with_any(kFlagCritical, 0, end),
             "cycles with a PU critical: " + std::to_string(any_critical));

  // a lower threshold applies to the steady reading, and the change sets
  // THERMAL again, which the unmasked cause sends as an MSI
  ThermalRegs regs;
  regs.warn = {250, 240};
  s.write(regs);
  b.hw.run(20);
  s.check_state("warn SET below the idle reading");
  b.sb.check((b.hw.apb_read(kRegIrqStatus) & kIrqThermalBit) != 0, "THERMAL set by a threshold write");
  b.model.raise(kIrqThermal);
  s.write(ThermalRegs{});
  s.reading_in(pu, 5, 200);
  b.hw.run(20);
  s.check_state("warn released after the thresholds were restored");
}

// ============================================================================
// Throttling
// ============================================================================

// Throttle, hold between the thresholds and release, all during one GEMM.
void test_thermal_throttle_mid_gemm(Bench& b) {
  Sensors s(b);
  b.hw.log_reads = true;
  const CmdSlot slot = b.sb.gemm(spec(8, 2048, 256, kInt8, kOutBf16, 1), 0x2100);
  b.sb.stage(slot);
  b.sb.doorbell();
  const uint64_t start = b.hw.cycle();
  s.reading(0, start + 1500, 545);
  s.reading(0, start + 3000, 528);
  s.reading(0, start + 5000, 500);
  b.model.throttle_duty = s.model.regs_at(start).duty;
  b.sb.drain(1, kDrainBudget);
  b.model.throttle_duty = 0;

  const uint64_t from = start + 1500 + kThermalLatency;
  const uint64_t to   = start + 5000 + kThermalLatency;
  b.sb.check(s.model.first_with(0, kFlagThrottle, start) == from && (s.model.flags_at(0, to - 1) & kFlagThrottle) &&
                 s.model.flags_at(0, to) == kFlagWarn,
             "model places the throttled interval");
  const uint64_t done = b.hw.cycle();
  check_read_allowance(b, 0, 8, from, std::min(to, done), "mid-GEMM duty 8");
  b.sb.check(ar_count(b, 0, to + 4, done) > 0, "reads continue after the release");
  run_until(b, to + 10);
  b.sb.check(read_counter(b, perf_throttled(0)) == to - from, "throttled cycles of PU 0");
  const CounterExpectation expect = expected_counters(b);
  const uint64_t           dim    = b.model.config().array_dim;
  b.sb.check(expect.steps[0] == 4096 && read_counter(b, perf_macs(0)) == expect.steps[0] * dim * dim,
             "MAC count of the throttled GEMM");
  s.check_state("after the release");
}

// PU 1 throttled at duty 4 for a whole OS-S GEMM, PU 0 not, then released.
void test_thermal_throttle_duty4(Bench& b) {
  Sensors     s(b);
  ThermalRegs regs;
  regs.duty = 4;
  s.write(regs);
  b.sb.check(b.hw.apb_read(kRegThermDuty) == 4, "THERM_DUTY holds 4");
  b.hw.log_reads = true;
  s.reading_in(1, 10, 550);
  b.hw.run(60);
  s.check_state("PU 1 throttled before the command");

  GemmSpec g    = spec(8, 512, 512, kInt8, kOutFp32, 3);
  g.policy      = kPolOsS;
  const CmdSlot slot = b.sb.gemm(g, 0x2200);
  b.model.throttle_duty = 4;
  b.single(slot);
  b.model.throttle_duty = 0;

  // PU 1 reads 512 x 256 weight bytes, half on each port, besides X and scales
  const uint64_t beats_per_port = 512 * 256 / 64 / 2;
  const uint64_t slowest        = (beats_per_port - kReadAllowance) / 4 * kThermalWindow;
  const uint64_t taken          = b.sb.measured.empty() ? 0 : b.sb.measured.back();
  b.sb.check(taken >= slowest, "duty 4 holds PU 1 to its allowance: " + std::to_string(taken) + " cycles, at least " +
                                   std::to_string(slowest));
  check_read_allowance(b, 1, 4, b.hw.cycle() - taken, b.hw.cycle(), "whole GEMM duty 4");

  // released through hysteresis, the next GEMM has the plain bound
  s.reading_in(1, 10, 530);
  b.hw.run(40);
  s.check_state("between RELEASE and SET");
  s.reading_in(1, 10, 519);
  b.hw.run(40);
  s.check_state("released");
  b.single(b.sb.gemm(g, 0x2201));
}

// PU 1 is throttled at duty 1 during a GEMM, and THERM_DUTY is written to 16
// in mid-GEMM. The reads before the write keep the duty-1 allowance, and the
// new duty acts within the current window, so more than the duty-1
// allowance of beats is issued in the 16 cycles that start 7 cycles after the
// write. The cycle a + 3 itself is not resolved, because the harness and the
// block count cycles from different edges, and a design that waited for the
// next window could still pass when the write falls late in a window.
void test_thermal_duty_write_timing(Bench& b) {
  Sensors     s(b);
  ThermalRegs regs;
  regs.duty = 1;
  s.write(regs);
  b.hw.log_reads = true;
  s.reading_in(1, 10, 550);
  b.hw.run(60);
  s.check_state("PU 1 throttled at duty 1");

  const CmdSlot slot = b.sb.gemm(spec(8, 2048, 256, kInt8, kOutFp32, 2, kDfOs), 0x3F20);
  b.model.throttle_duty = 1;
  b.sb.stage(slot);
  b.sb.doorbell();
  const uint64_t start = b.hw.cycle();
  b.hw.run(1500);
  regs.duty = 16;
  s.write(regs);
  const uint64_t written = b.hw.cycle();
  b.sb.drain(1, kDrainBudget);
  b.model.throttle_duty = 0;

  check_read_allowance(b, 1, 1, start + 300, written, "duty 1 before the write");
  check_read_allowance(b, 1, 16, written + kDutyDelay, b.hw.cycle(), "duty 16 after the write");
  uint64_t beats = 0;
  for (unsigned port = 2; port < 4; ++port) {
    for (const ArEvent& event : b.hw.ar_log[port]) {
      beats += event.cycle >= written + 7 && event.cycle < written + 23 ? event.beats : 0;
    }
  }
  b.sb.check(beats > 2 * read_beat_limit(16, 1), "the new duty acts at once: " + std::to_string(beats) +
                                                  " beats in 16 cycles on PU 1, duty-1 allowance " +
                                                  std::to_string(2 * read_beat_limit(16, 1)) + " on two ports");

  s.reading_in(1, 10, Harness::kIdleTempCode);
  b.hw.run(40);
  s.check_state("released");
}

// Throttle entered and left during a GEMM while the HBM models apply
// backpressure. The cycle bound is not checked under backpressure.
void test_thermal_throttle_backpressure(Bench& b) {
  Sensors s(b);
  b.hw.log_reads = true;
  b.sb.stage(b.sb.gemm(spec(8, 1024, 256, kInt8, kOutBf16, 1), 0x2800));
  b.sb.doorbell();
  const uint64_t start = b.hw.cycle();
  s.reading(0, start + 600, 545);
  s.reading(0, start + 2600, 500);
  b.sb.drain(1, kDrainBudget);

  const uint64_t from = start + 600 + kThermalLatency;
  const uint64_t to   = start + 2600 + kThermalLatency;
  check_read_allowance(b, 0, 8, from, std::min(to, b.hw.cycle()), "duty 8 under backpressure");
  run_until(b, to + 10);
  b.sb.check(read_counter(b, perf_throttled(0)) == to - from, "throttled cycles of PU 0 under backpressure");
  b.sb.check(b.hw.stalls.ar_stalls > 0, "AR backpressure was applied");
}

// Levels and thresholds survive an engine reset in mid-GEMM. rst_ni in
// mid-GEMM clears them, and the next readings set the levels again.
void test_thermal_resets(Bench& b) {
  Sensors s(b);
  b.sb.irregular = true;
  ThermalRegs regs;
  regs.duty = 5;
  s.write(regs);
  s.reading_in(1, 10, 550);
  b.hw.run(60);
  s.check_state("throttled before the resets");

  b.sb.stage(b.sb.gemm(spec(8, 1024, 128, kInt8, kOutFp32, 2), 0x2700), false);
  b.sb.doorbell();
  b.hw.run(600);
  b.hw.apb_write(kRegCtrl, kCtrlEnable | kCtrlEngReset);
  uint64_t waited = 0;
  while ((b.hw.apb_read(kRegCtrl) & kCtrlEngReset) != 0 && ++waited < kDrainBudget) {
  }
  b.sb.check(waited < kDrainBudget, "engine reset completed");
  for (const Submitted& entry : b.sb.queue) {
    b.model.cancel(entry.slot);
  }
  b.sb.queue.clear();
  b.model.engine_reset(b.sb.cmd_tail);
  s.check_state("levels kept through an engine reset");
  b.sb.check(b.hw.apb_read(kRegThermDuty) == 5 && b.hw.apb_read(kRegThermThrottle) == regs.throttle.word(),
             "thermal registers kept through an engine reset");

  b.sb.stage(b.sb.gemm(spec(8, 1024, 128, kInt8, kOutFp32, 2), 0x2701), false);
  b.sb.doorbell();
  b.hw.run(400);
  b.hw.set_reset(true);
  b.hw.run(5);
  b.hw.set_reset(false);
  b.hw.run(2);
  for (const Submitted& entry : b.sb.queue) {
    b.model.cancel(entry.slot);
  }
  b.sb.queue.clear();
  b.model.power_on_reset();
  s.model.power_on_reset(b.hw.reset_release());
  b.sb.cmd_tail = 0;
  b.sb.cpl_head = 0;
  b.sb.check(b.hw.apb_read(kRegThermDuty) == 8, "THERM_DUTY back to its reset value after rst_ni");
  b.sb.setup();
  b.hw.run(20);
  s.check_state("throttle set again by the readings after rst_ni");

  s.reading_in(1, 10, Harness::kIdleTempCode);
  b.hw.run(40);
  s.check_state("released after rst_ni");
  const uint64_t now = b.hw.cycle();
  b.sb.check(read_counter(b, perf_throttled(1)) == s.model.cycles_with(1, kFlagThrottle, 0, now),
             "throttled cycles count from rst_ni");
  b.single(b.sb.gemm(spec(8, 1024, 128, kInt8, kOutFp32, 2), 0x2702));
}

// ============================================================================
// Critical temperature
// ============================================================================

// With hold_ar, ARREADY of PU 1 is low from 100 cycles before the flag takes
// effect to 27 cycles after, so an AR raised before the flag is accepted
// after it.
void critical_mid_gemm(Bench& b, bool hold_ar) {
  Sensors s(b);
  b.sb.irregular = true;
  b.hw.log_reads = true;
  GemmSpec g     = spec(8, 2048, 512, kInt8, kOutFp32, 3);
  g.policy       = kPolOsS;
  const CmdSlot hot_slot = b.sb.gemm(g, 0x2300);
  b.sb.stage(hot_slot, false);
  b.sb.stage(plain(kOpNop, 0x2301), false);
  b.sb.stage(b.sb.gemm(spec(8, 64, 64, kInt8, kOutFp32, 1), 0x2302), false);
  b.sb.doorbell();
  const uint64_t start = b.hw.cycle();
  s.reading(1, start + 1500, 590);
  b.model.critical_pus.push_back(1);
  if (hold_ar) {
    run_until(b, start + 1403);
    b.hw.ar_hold_until[2] = start + 1530;
    b.hw.ar_hold_until[3] = start + 1530;
  }

  // The critical PU is also throttled, so the throttled bound applies, and
  // the failed record is due within it (section 12.3).
  b.model.throttle_duty = s.model.regs_at(start).duty;
  b.sb.drain_halted(b.model.cycle_bound(hot_slot) + 2000);

  b.model.throttle_duty = 0;

  const uint64_t critical = s.model.first_with(1, kFlagCritical, start);
  b.sb.check(critical == start + 1503, "model places the critical reading");
  b.sb.check(!b.sb.outcomes.empty() && b.sb.outcomes.front().record.err_code == kErrThermal,
             "the running GEMM fails with code 0x08");
  const uint32_t irq = b.hw.apb_read(kRegIrqStatus);
  b.sb.check((irq & kIrqErrorBit) != 0 && (irq & kIrqThermalBit) != 0, "ERROR and THERMAL raised");
  b.sb.check((b.hw.apb_read(kRegStatus) & kStatusErrHalt) != 0, "ring halted");
  b.sb.check(ar_count(b, 1, critical + 2, b.hw.cycle()) == 0, "PU 1 issues no AR once critical");

  if (hold_ar) {
    b.sb.check(b.hw.ar_held_cycles[2] + b.hw.ar_held_cycles[3] > 0, "an AR of PU 1 waited across the flag");
  }

  // retire bound of a command failed by a critical temperature, at full rate
  if (!b.sb.measured.empty() && b.sb.full_rate) {
    const Latency  latency = b.model.latency;
    const uint32_t duty    = s.model.throttle_duty(0x3, start, start + b.sb.measured.front());
    const uint64_t bound   = gemm_throttled_bound(decode_gemm(hot_slot), b.model.config().array_dim,
                                                  plan_gemm(b.model.config(), hot_slot), latency, duty);
    const uint64_t limit   = std::max(bound, critical - start + latency.read + latency.response + 400);
    b.sb.check(b.sb.measured.front() <= limit, "failed record after " + std::to_string(b.sb.measured.front()) +
                                                   " cycles, limit " + std::to_string(limit));
  }
  s.check_state("critical after the failure");

  // recovery: cool down, read the log, clear the error, run again
  s.reading_in(1, 10, Harness::kIdleTempCode);
  b.hw.run(40);
  b.sb.check(b.hw.apb_read(kRegThermStateCrit) == 0, "no PU critical after cooling");
  b.sb.check_error_log();
  b.sb.clear_error();
  b.sb.drain(static_cast<unsigned>(b.sb.queue.size()), kDrainBudget);
  b.hw.apb_write(kRegIrqStatus, kIrqErrorBit | kIrqThermalBit);
  b.model.write_irq_status(kIrqErrorBit);
  b.single(b.sb.gemm(g, 0x2303));
}

void test_thermal_critical_mid_gemm(Bench& b) {
  critical_mid_gemm(b, false);
}

void test_thermal_critical_mid_gemm_backpressure(Bench& b) {
  critical_mid_gemm(b, true);
  check_stalls(b);
}

// A read SLVERR on PU 0's GEMM aborts the later GEMM on PU 1, and PU 1's
// critical flag takes effect while that item still reads, before the cancel
// reaches it. PU 1's report of code 0x08 reaches the command processor after
// the abort and is dropped, so one record is pushed, for PU 0's error, and
// the GEMM on PU 1 retires ABORTED with zero error fields.
void test_thermal_critical_during_abort(Bench& b) {
  Sensors s(b);
  b.sb.irregular = true;
  b.hw.log_reads = true;
  const CmdSlot first = b.sb.gemm(spec(8, 1024, 128, kInt8, kOutFp32, 1), 0x3B00);
  b.sb.stage(first, false);
  b.sb.stage(b.sb.gemm(spec(8, 2048, 256, kInt8, kOutFp32, 2), 0x3B01), false);
  b.sb.stage(plain(kOpNop, 0x3B02), false);

  PortFault fault;
  fault.armed   = true;
  fault.pu      = 0;
  fault.resp    = 2;
  fault.address = decode_gemm(first).w_addr + 32 * 1024;
  b.hw.faults   = {fault};
  b.sb.doorbell();
  uint64_t waited = 0;
  while (!b.hw.faults[0].hit && waited++ < kDrainBudget) {
    b.hw.tick();
  }
  b.sb.check(b.hw.faults[0].hit && b.hw.faults[0].hit_id == 0, "the failing weight burst of PU 0 was issued");
  b.model.faults.push_back(HbmFault{0, fault.address, kErrRdSlverr, b.hw.faults[0].hit_addr});

  // The error reaches PU 1 soon after the SLVERR beat, Lr after the hit,
  // and its outstanding reads take about Lr more to return.
  const uint64_t hot_at = b.hw.faults[0].hit_cycle + b.hw.read_latency + 80;
  s.reading(1, hot_at, 590);
  const uint64_t critical = s.model.first_with(1, kFlagCritical, b.hw.cycle());
  b.sb.check(critical == hot_at + kThermalLatency, "model places the critical reading");
  run_until(b, hot_at + kThermalLatency);
  b.sb.check(b.hw.reads_outstanding(1) > 0, "PU 1 still drained reads when its flag took effect, " +
                                                std::to_string(b.hw.reads_outstanding(1)) + " outstanding");
  b.sb.drain_halted(kDrainBudget);
  b.sb.check(b.sb.outcomes.size() >= 2 && b.sb.outcomes[1].record.status == kStatusAborted,
             "the cancelled GEMM on PU 1 is expected ABORTED");
  b.sb.check(ar_count(b, 1, critical + 2, b.hw.cycle()) == 0, "PU 1 issues no AR once critical");

  s.reading_in(1, 10, Harness::kIdleTempCode);
  b.hw.run(40);
  b.sb.check(b.hw.apb_read(kRegThermStateCrit) == 0, "no PU critical after cooling");
  b.hw.apb_write(kRegIrqStatus, kIrqThermalBit);
  check_halt_and_recover(b, 1);
  b.single(b.sb.gemm(spec(8, 256, 64, kInt8, kOutFp32, 2), 0x3B03));
}

// An engine reset cancels a GEMM on PU 1, and PU 1's critical flag takes
// effect while the item drains. No record, no error record and no halt
// follow, the flag is kept through the reset, and a GEMM runs once PU 1
// has cooled.
void test_thermal_critical_engine_reset(Bench& b) {
  Sensors s(b);
  b.sb.irregular = true;
  b.hw.log_reads = true;
  b.sb.stage(b.sb.gemm(spec(8, 2048, 256, kInt8, kOutFp32, 2), 0x3C00), false);
  b.sb.stage(plain(kOpNop, 0x3C01), false);
  b.sb.doorbell();
  b.hw.run(600);
  b.sb.check(b.hw.reads_outstanding(1) > 0, "PU 1 reads when the engine reset is written");
  const uint64_t written = b.hw.cycle();
  b.hw.apb_write(kRegCtrl, kCtrlEnable | kCtrlEngReset);
  s.reading(1, written + 20, 590);
  const uint64_t critical = s.model.first_with(1, kFlagCritical, written);
  b.sb.check(critical == written + 20 + kThermalLatency, "model places the critical reading");
  run_until(b, written + 20 + kThermalLatency);
  const unsigned draining = b.hw.reads_outstanding(1);
  const bool     resetting = (b.hw.apb_read(kRegStatus) & kStatusEngRst) != 0;
  b.sb.check(draining > 0 && resetting, "PU 1 drained " + std::to_string(draining) +
                                            " reads in the engine reset when its flag took effect");
  uint64_t waited = 0;
  while ((b.hw.apb_read(kRegStatus) & kStatusEngRst) != 0 && ++waited < kDrainBudget) {
  }
  b.sb.check(waited < kDrainBudget, "engine reset completed");
  for (const Submitted& entry : b.sb.queue) {
    b.model.cancel(entry.slot);
  }
  b.sb.queue.clear();
  b.model.engine_reset(b.sb.cmd_tail);
  b.sb.check(b.sb.cpl_tail_now() == b.model.cpl_tail, "no record for the cancelled commands");
  b.sb.check(b.hw.apb_read(kRegErrCount) == 0, "no error record for the flag");
  b.sb.check((b.hw.apb_read(kRegIrqStatus) & kIrqErrorBit) == 0, "no ERROR cause");
  b.sb.check((b.hw.apb_read(kRegStatus) & kStatusErrHalt) == 0, "no error halt");
  b.sb.check(b.hw.quiet_ports(), "PU 1 drained its AXI transactions");
  s.check_state("critical kept through the engine reset");

  s.reading_in(1, 10, Harness::kIdleTempCode);
  b.hw.run(40);
  s.check_state("cooled");
  b.hw.apb_write(kRegIrqStatus, kIrqThermalBit);
  b.single(b.sb.gemm(spec(8, 256, 64, kInt8, kOutFp32, 2), 0x3C02));
}

// An OS-S GEMM on both PUs gets a read SLVERR on PU 0 and a critical flag on
// PU 1, while the other PU's item still runs. Only later commands are
// cancelled, so both items fail. The lowest failing PU, PU 0, gives the code,
// the address and the record's PU in either order, and ERR_PU_MASK shows both
// PUs. With slverr_first the flag follows the halt by 50 cycles, otherwise
// the flag comes 400 cycles after the doorbell and the SLVERR on a weight
// burst that PU 0 reads much later.
void critical_with_slverr(Bench& b, Sensors& s, bool slverr_first, uint64_t tag) {
  GemmSpec g = spec(8, 2048, 512, kInt8, kOutFp32, 3);
  g.policy   = kPolOsS;
  const CmdSlot slot = b.sb.gemm(g, tag);
  b.sb.stage(slot, false);
  b.sb.stage(plain(kOpNop, tag + 1), false);

  PortFault fault;
  fault.armed   = true;
  fault.pu      = 0;
  fault.resp    = 2;
  fault.address = decode_gemm(slot).w_addr + (slverr_first ? 32 : 160) * 1024;
  b.hw.faults   = {fault};
  b.sb.doorbell();
  b.model.critical_pus.push_back(1);
  uint64_t hot_at = b.hw.cycle() + 400;
  if (slverr_first) {
    uint64_t waited = 0;
    while ((b.hw.apb_read(kRegStatus) & kStatusErrHalt) == 0 && waited++ < kDrainBudget) {
    }
    hot_at = b.hw.cycle() + 50;
  }
  s.reading(1, hot_at, 590);
  run_until(b, hot_at + kThermalLatency);
  b.sb.check(b.hw.reads_outstanding(1) > 0, "PU 1's item still read when its flag took effect");
  b.sb.check(((b.hw.apb_read(kRegStatus) & kStatusErrHalt) != 0) == slverr_first,
             slverr_first ? "the SLVERR halted the ring before the flag" : "no halt before the flag");
  uint64_t waited = 0;
  while (!b.hw.faults[0].hit && waited++ < kDrainBudget) {
    b.hw.tick();
  }
  b.sb.check(b.hw.faults[0].hit && b.hw.faults[0].hit_id == 0, "the failing weight burst of PU 0 was issued");
  b.model.faults.push_back(HbmFault{0, fault.address, kErrRdSlverr, b.hw.faults[0].hit_addr});
  b.sb.drain_halted(kDrainBudget);
  b.sb.check(slverr_first || b.hw.faults[0].hit_cycle > hot_at + kThermalLatency + 100,
             "PU 0 issued the failing burst well after the flag");
  b.sb.check(ar_count(b, 1, hot_at + kThermalLatency + 2, b.hw.cycle()) == 0, "PU 1 issues no AR once critical");

  s.reading_in(1, 10, Harness::kIdleTempCode);
  b.hw.run(40);
  b.hw.apb_write(kRegIrqStatus, kIrqThermalBit);
}

void test_thermal_critical_with_slverr(Bench& b) {
  Sensors s(b);
  b.sb.irregular = true;
  b.hw.log_reads = true;
  unsigned msi   = 0;
  for (bool slverr_first : {true, false}) {
    critical_with_slverr(b, s, slverr_first, slverr_first ? 0x3D00 : 0x3D10);
    check_halt_and_recover(b, ++msi);
  }
  b.single(b.sb.gemm(spec(8, 256, 64, kInt8, kOutFp32, 3), 0x3D20));
}

// A GEMM on PU 1 is timed once, with the HBM model answering in issue order
// so that the runs repeat. In a second run PU 1's critical flag takes
// effect after the item's last W beat, while only B responses remain, which
// fails nothing. In a third it takes effect 100 cycles before the item's
// last AR, which fails the GEMM.
void test_thermal_critical_at_finish(Bench& b) {
  Sensors s(b);
  b.sb.irregular = true;
  b.hw.log_reads = true;
  b.hw.reorder   = false;
  const GemmSpec g = spec(8, 512, 128, kInt8, kOutFp32, 2, kDfOs);

  b.sb.stage(b.sb.gemm(g, 0x3E00));
  b.sb.doorbell();
  const uint64_t bell = b.hw.cycle();
  b.sb.drain(1, kDrainBudget);
  const uint64_t last_w  = b.hw.last_b_cycle[1] - b.hw.write_latency - bell;
  uint64_t       last_ar = 0;
  for (unsigned port = 2; port < 4; ++port) {
    for (const ArEvent& event : b.hw.ar_log[port]) {
      last_ar = std::max(last_ar, event.cycle - bell);
    }
  }
  std::printf("thermal_critical_at_finish: last AR %llu, last W about %llu cycles after the doorbell\n",
              static_cast<unsigned long long>(last_ar), static_cast<unsigned long long>(last_w));

  // only B responses remain
  b.sb.stage(b.sb.gemm(g, 0x3E01), false);
  b.sb.doorbell();
  const uint64_t late = b.hw.cycle() + last_w + 5;
  s.reading(1, late, 590);
  run_until(b, late + kThermalLatency);
  b.sb.check(b.hw.writes_open(1), "a B response of PU 1 was outstanding when its flag took effect");
  b.sb.drain(1, kDrainBudget);
  b.sb.check(!b.sb.outcomes.empty() && b.sb.outcomes.back().record.status == kStatusOk,
             "a flag after the last W fails nothing");
  s.reading_in(1, 10, Harness::kIdleTempCode);
  b.hw.run(40);

  // before the last AR
  b.sb.stage(b.sb.gemm(g, 0x3E02), false);
  b.sb.stage(plain(kOpNop, 0x3E03), false);
  b.sb.doorbell();
  const uint64_t early = b.hw.cycle() + last_ar - 100;
  s.reading(1, early, 590);
  b.model.critical_pus.push_back(1);
  b.sb.drain_halted(kDrainBudget);
  b.sb.check(ar_count(b, 1, early + kThermalLatency + 2, b.hw.cycle()) == 0, "PU 1 issues no AR once critical");
  s.reading_in(1, 10, Harness::kIdleTempCode);
  b.hw.run(40);
  b.hw.apb_write(kRegIrqStatus, kIrqThermalBit);
  check_halt_and_recover(b, 1);
  b.single(b.sb.gemm(g, 0x3E04));
}

// ============================================================================
// Stall counters
// ============================================================================

struct StallDelta {
  uint64_t weight = 0;
  uint64_t result = 0;
  uint64_t busy   = 0;
};

// Runs one GEMM on PU 1, with a hold of the given kind starting some cycles
// after the doorbell, and returns the change of PU 1's counters.
StallDelta stalled_gemm(Bench& b, const GemmSpec& g, uint64_t tag, bool hold_reads, uint64_t from,
                        uint64_t length) {
  const uint64_t weight = read_counter(b, perf_weight_stall(1));
  const uint64_t result = read_counter(b, perf_result_stall(1));
  const uint64_t busy   = read_counter(b, perf_busy(1));
  b.sb.stage(b.sb.gemm(g, tag), length == 0);
  b.sb.doorbell();
  if (length != 0) {
    run_until(b, b.hw.cycle() + from);
    if (hold_reads) {
      b.hw.ar_hold_until[2] = b.hw.cycle() + length;
      b.hw.ar_hold_until[3] = b.hw.cycle() + length;
    } else {
      b.hw.write_hold_until[1] = b.hw.cycle() + length;
    }
  }
  b.sb.drain(1, kDrainBudget);
  b.hw.run(10);
  StallDelta delta;
  delta.weight = read_counter(b, perf_weight_stall(1)) - weight;
  delta.result = read_counter(b, perf_result_stall(1)) - result;
  delta.busy   = read_counter(b, perf_busy(1)) - busy;
  return delta;
}

void print_stalls(const char* name, const char* label, const StallDelta& delta) {
  std::printf("%s: %s, busy %llu, weight stalls %llu, result stalls %llu\n", name, label,
              static_cast<unsigned long long>(delta.busy), static_cast<unsigned long long>(delta.weight),
              static_cast<unsigned long long>(delta.result));
}

// Both read ports of PU 1 hold ARREADY low for 500 cycles in mid-stream,
// after the activations have landed. No weight arrives for about that long,
// so the weight stalls must grow by well over half of it against the same
// GEMM run without the hold.
void test_perf_stall_weight(Bench& b) {
  constexpr uint64_t kHold = 500;
  const GemmSpec     g     = spec(8, 2048, 256, kInt8, kOutFp32, 2, kDfOs);
  const StallDelta   clean = stalled_gemm(b, g, 0x3F00, true, 0, 0);
  const StallDelta   held  = stalled_gemm(b, g, 0x3F01, true, 800, kHold);
  print_stalls("perf_stall_weight", "clean", clean);
  print_stalls("perf_stall_weight", "reads held", held);
  b.sb.check(b.hw.ar_held_cycles[2] + b.hw.ar_held_cycles[3] > 0, "an AR of PU 1 waited on the hold");
  b.sb.check(held.weight >= clean.weight + kHold / 2, "weight stalls grow by at least half the hold");
  b.sb.check(held.result <= clean.result + kHold / 10, "the held reads are not counted as result stalls");
  for (const StallDelta& delta : {clean, held}) {
    b.sb.check(delta.weight + delta.result <= delta.busy, "stalls within busy cycles");
  }
}

// The write port of PU 1 takes nothing for 4,000 cycles while an OS GEMM
// with 32 output tiles of 32 rows runs, so the epilogue cannot hand over
// results, the accumulator buffer and the drain registers fill, and the
// array must wait for room. The result stalls must grow against the same
// GEMM without the hold.
void test_perf_stall_result(Bench& b) {
  constexpr uint64_t kHold = 4000;
  const GemmSpec     g     = spec(32, 256, 1024, kInt8, kOutFp32, 2, kDfOs);
  const StallDelta   clean = stalled_gemm(b, g, 0x3F10, false, 0, 0);
  const StallDelta   held  = stalled_gemm(b, g, 0x3F11, false, 400, kHold);
  print_stalls("perf_stall_result", "clean", clean);
  print_stalls("perf_stall_result", "writes held", held);
  b.sb.check(b.hw.write_held_cycles[1] > 0, "a write of PU 1 waited on the hold");
  b.sb.check(held.result >= clean.result + kHold / 4, "result stalls grow by at least a quarter of the hold");
  b.sb.check(held.weight <= clean.weight + kHold / 10, "the held writes are not counted as weight stalls");
  for (const StallDelta& delta : {clean, held}) {
    b.sb.check(delta.weight + delta.result <= delta.busy, "stalls within busy cycles");
  }
}

void test_thermal_critical_idle(Bench& b) {
  Sensors s(b);
  b.sb.irregular = true;
  b.hw.log_reads = true;
  s.reading_in(1, 10, 600);
  b.hw.run(100);
  s.check_state("PU 1 critical while idle");
  b.sb.check((b.hw.apb_read(kRegStatus) & kStatusErrHalt) == 0 && b.hw.apb_read(kRegErrCount) == 0,
             "no failure without a work item");
  b.sb.check((b.hw.apb_read(kRegIrqStatus) & (kIrqThermalBit | kIrqErrorBit)) == kIrqThermalBit,
             "THERMAL without ERROR");

  // the next item on the critical PU fails at its start and touches nothing
  const uint64_t written = b.hw.strobed_bytes[1];
  const uint64_t start   = b.hw.cycle();
  b.sb.stage(b.sb.gemm(spec(8, 256, 64, kInt8, kOutFp32, 2), 0x2400), false);
  b.sb.stage(b.sb.gemm(spec(8, 256, 64, kInt8, kOutFp32, 1), 0x2401), false);
  b.sb.doorbell();
  b.model.critical_pus.push_back(1);
  b.sb.drain_halted(5000);
  b.sb.check(ar_count(b, 1, start, b.hw.cycle()) == 0, "no read by the critical PU");
  b.sb.check(b.hw.strobed_bytes[1] == written, "no write by the critical PU");

  s.reading_in(1, 10, 450);
  b.hw.run(40);
  s.check_state("cooled");
  b.sb.check_error_log();
  b.sb.clear_error();
  b.sb.drain(static_cast<unsigned>(b.sb.queue.size()), kDrainBudget);
  b.hw.apb_write(kRegIrqStatus, kIrqErrorBit | kIrqThermalBit);
  b.model.write_irq_status(kIrqErrorBit);
  b.single(b.sb.gemm(spec(8, 256, 64, kInt8, kOutFp32, 2), 0x2402));
}

// ============================================================================
// Throttling during a collective
// ============================================================================

// REDUCE of 8 x 1024 INT64 partials from every PU to PU 0, with the last PU
// throttled at duty 4 for the whole command. The sums are computed here from
// the partials, and the bound is that of sections 12.1 and 12.3.
void test_thermal_reduce_throttled(Bench& b) {
  Sensors        s(b);
  const Config&  cfg     = b.model.config();
  const unsigned hot     = cfg.num_pu - 1;
  const uint32_t rows    = 8;
  const uint32_t cols    = 1024;
  const uint64_t stride  = 8ull * cols;
  const uint64_t source  = b.sb.allocate(rows * stride);
  const uint64_t target  = b.sb.allocate(rows * stride);
  std::mt19937_64 random(0x7E3A1);

  std::vector<uint64_t> sums(uint64_t{rows} * cols, 0);
  for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
    for (uint64_t i = 0; i < sums.size(); ++i) {
      const uint64_t value = random() >> 5;
      sums[i] += value;
      for (unsigned byte = 0; byte < 8; ++byte) {
        const uint8_t part = static_cast<uint8_t>(value >> (8 * byte));
        b.hw.memory[pu].write(source + 8 * i + byte, part);
        b.model.hbm[pu].write(source + 8 * i + byte, part);
      }
    }
  }

  Header header;
  header.opcode  = kOpReduce;
  header.pu_mask = static_cast<uint16_t>((1u << cfg.num_pu) - 1);
  header.tag     = 0x2500;
  CmdSlot slot   = encode_header(header);
  slot.words[3]  = rows | (uint64_t{cols} << 16) | (0ull << 32) | (4ull << 44);
  slot.words[4]  = float_bits(1.0f) | (uint64_t{float_bits(1.0f)} << 32);
  slot.words[5]  = source;
  slot.words[6]  = target;
  slot.words[7]  = stride | (stride << 32);

  ThermalRegs regs;
  regs.duty = 4;
  s.write(regs);
  s.reading_in(hot, 10, 550);
  b.hw.run(60);
  b.hw.log_reads = true;
  b.sb.stage(slot, false);
  b.sb.doorbell();
  const uint64_t start = b.hw.cycle();
  b.sb.drain(1, kDrainBudget);
  const uint64_t taken = b.sb.measured.empty() ? 0 : b.sb.measured.back();
  s.reading_in(hot, 10, Harness::kIdleTempCode);
  b.hw.run(40);

  b.sb.check(!b.sb.outcomes.empty() && b.sb.outcomes.back().record.status == kStatusOk,
             "REDUCE with a throttled member completes OK");
  unsigned wrong = 0;
  for (uint64_t i = 0; i < sums.size(); ++i) {
    uint64_t got = 0;
    for (unsigned byte = 0; byte < 8; ++byte) {
      got |= uint64_t{b.hw.memory[0].read(target + 8 * i + byte)} << (8 * byte);
    }
    wrong += got != sums[i] ? 1 : 0;
  }
  b.sb.check(wrong == 0, "REDUCE sums at ROOT, " + std::to_string(wrong) + " wrong");

  // Each row is 32 chunks, half per direction, 4 flits and 4 write beats each.
  // P = 2 puts both directions on one channel.
  const uint64_t half    = uint64_t{rows} * 16 * 4;
  const uint64_t flits   = cfg.num_pu == 2 ? 2 * half : half;
  const uint64_t writes  = uint64_t{rows} * 32 * 4;
  const uint64_t bursts  = uint64_t{rows} * 16;
  const uint64_t reads   = ceil_div(bursts, 64) * (b.model.latency.read + 1);
  const uint64_t stream  = std::max({flits, writes, reads});
  const uint64_t bound   = collective_bound(cfg.num_pu - 1, stream, b.model.latency, 4);
  const uint64_t per_port = uint64_t{rows} * stride / 64 / 2;
  const uint64_t slowest  = (per_port - kReadAllowance) / 4 * kThermalWindow;
  b.sb.check(taken != 0 && taken <= bound,
             "throttled REDUCE took " + std::to_string(taken) + " cycles, bound " + std::to_string(bound));
  b.sb.check(taken >= slowest, "the throttled member held the REDUCE to its allowance: " + std::to_string(taken) +
                                   " cycles, at least " + std::to_string(slowest));
  check_read_allowance(b, hot, 4, start, start + taken, "REDUCE member at duty 4");
}

// ============================================================================
// Counters after a workload
// ============================================================================

void test_thermal_counters(Bench& b) {
  Sensors        s(b);
  const Config&  cfg  = b.model.config();
  const unsigned last = cfg.num_pu - 1;

  GemmSpec a  = spec(8, 256, 128, kInt8, kOutFp32, 1);
  a.residual  = true;
  b.single(b.sb.gemm(a, 0x2600));
  GemmSpec c  = spec(1, 300, 144, kFp8, kOutBf16, 3);
  c.policy    = kPolOsS;
  b.single(b.sb.gemm(c, 0x2601));

  // an IS GEMM on the last PU with a throttle window over it
  const CmdSlot is_slot = b.sb.gemm(spec(4, 64, 200, kInt8, kOutInt8, static_cast<uint16_t>(1u << last)), 0x2602);
  s.reading_in(last, 150, 545);
  s.reading_in(last, 700, 470);
  b.model.throttle_duty = 8;
  b.single(is_slot);
  b.model.throttle_duty = 0;
  b.hw.run(800);

  b.single(plain(kOpNop, 0x2603));
  b.single(plain(kOpBarrier, 0x2604));
  b.single(semaphore(kSemAdd, 3, 7, 0x2605));

  // one illegal command and the NOPs behind it
  CmdSlot bad = plain(kOpNop, 0x2606);
  bad.words[0] |= 1ull << 12;
  b.sb.stage(bad);
  b.sb.stage(plain(kOpNop, 0x2607));
  b.sb.stage(plain(kOpNop, 0x2608));
  b.sb.doorbell();
  b.sb.drain_halted(kDrainBudget);
  b.sb.check_error_log();
  b.sb.clear_error();
  b.sb.drain(static_cast<unsigned>(b.sb.queue.size()), kDrainBudget);
  b.hw.run(50);

  // exact counts
  const CounterExpectation expect = expected_counters(b);
  const uint64_t           end    = b.hw.cycle();
  const uint64_t           macs   = uint64_t{cfg.array_dim} * cfg.array_dim;
  b.sb.check(read_counter(b, kPerfCompleted) == expect.completed,
             "records written: " + std::to_string(expect.completed));
  b.sb.check(read_counter(b, kPerfFailed) == expect.failed && expect.failed == 1, "records FAILED");
  b.sb.check(read_counter(b, kPerfAborted) == expect.aborted, "records ABORTED: " + std::to_string(expect.aborted));
  b.sb.check(read_counter(b, kPerfAnyThrottled) == s.model.cycles_with_any(kFlagThrottle, 0, end),
             "cycles with a PU throttled");
  b.sb.check(read_counter(b, kPerfAnyCritical) == 0, "no critical cycle");

  uint64_t measured = 0;
  for (uint64_t taken : b.sb.measured) {
    measured += taken;
  }
  const uint64_t in_flight = read_counter(b, kPerfInFlight);
  b.sb.check(in_flight > 0 && in_flight <= measured,
             "in-flight cycles " + std::to_string(in_flight) + " within the commands' " + std::to_string(measured));

  for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
    const std::string name  = "PU " + std::to_string(pu) + " ";
    const uint64_t    read  = read_counter(b, perf_read_bytes(pu));
    const uint64_t    wrote = read_counter(b, perf_write_bytes(pu));
    const uint64_t    mac   = read_counter(b, perf_macs(pu));
    const uint64_t    items = read_counter(b, perf_items_done(pu));
    const uint64_t    busy  = read_counter(b, perf_busy(pu));
    const uint64_t    wait  = read_counter(b, perf_weight_stall(pu));
    const uint64_t    full  = read_counter(b, perf_result_stall(pu));
    const uint64_t    throt = read_counter(b, perf_throttled(pu));
    b.sb.check(expect.exact[pu], name + "ran only commands that retired OK");
    b.sb.check(read == expect.read_bytes[pu] && read == 64 * b.hw.r_beats[pu],
               name + "bytes read " + std::to_string(read) + ", model " + std::to_string(expect.read_bytes[pu]) +
                   ", port " + std::to_string(64 * b.hw.r_beats[pu]));
    b.sb.check(wrote == expect.write_bytes[pu] && wrote == b.hw.strobed_bytes[pu],
               name + "bytes written " + std::to_string(wrote) + ", model " +
                   std::to_string(expect.write_bytes[pu]) + ", port " + std::to_string(b.hw.strobed_bytes[pu]));
    b.sb.check(mac == expect.steps[pu] * macs, name + "MACs " + std::to_string(mac) + ", model " +
                                                   std::to_string(expect.steps[pu] * macs));
    b.sb.check(items == expect.items_done[pu], name + "work items done " + std::to_string(items));
    b.sb.check(throt == s.model.cycles_with(pu, kFlagThrottle, 0, end), name + "throttled cycles " +
                                                                            std::to_string(throt));
    b.sb.check(expect.steps[pu] + wait + full <= busy,
               name + "steps " + std::to_string(expect.steps[pu]) + " and stalls " + std::to_string(wait) + " + " +
                   std::to_string(full) + " exceed busy " + std::to_string(busy));
    b.sb.check(busy >= expect.steps[pu] + expect.items_done[pu] * b.model.latency.read,
               name + "busy " + std::to_string(busy) + " covers every step and the first read latency of each item");
    b.sb.check(busy <= in_flight, name + "busy within the in-flight cycles");
  }

  // kept through an engine reset
  const uint64_t completed = read_counter(b, kPerfCompleted);
  const uint64_t read_zero = read_counter(b, perf_read_bytes(0));
  b.hw.apb_write(kRegCtrl, kCtrlEnable | kCtrlEngReset);
  uint64_t waited = 0;
  while ((b.hw.apb_read(kRegCtrl) & kCtrlEngReset) != 0 && ++waited < kDrainBudget) {
  }
  b.model.engine_reset(b.sb.cmd_tail);
  b.sb.check(read_counter(b, kPerfCompleted) == completed && read_counter(b, perf_read_bytes(0)) == read_zero,
             "counters kept through an engine reset");
}

// ============================================================================
// Recovery and the 32x32 shape
// ============================================================================

// PU 1 reads 600 once and its sensor then stops. Disabled levels release the
// held code, and restored thresholds set the levels again without a reading.
void test_thermal_sensor_silent(Bench& b) {
  Sensors s(b);
  b.sb.irregular = true;
  const uint64_t at = b.hw.cycle() + 10;
  s.reading(1, at, 600);
  s.reading(1, at + 1, 0, false);
  b.hw.run(100);
  s.check_state("critical held by one reading");

  ThermalRegs off;
  off.critical = {2047, 560};
  s.write(off);
  b.hw.run(20);
  s.check_state("critical SET of 2047 releases the silent sensor");
  b.sb.check(b.hw.apb_read(kRegThermStateCrit) == 0 && (b.hw.apb_read(kRegThermStateThrot) & 2u) != 0,
             "PU 1 left critical and stays throttled");

  // a GEMM on PU 1 runs throttled and completes
  b.model.throttle_duty = off.duty;
  b.single(b.sb.gemm(spec(8, 256, 128, kInt8, kOutFp32, 2), 0x2900));
  b.model.throttle_duty = 0;

  ThermalRegs none = off;
  none.throttle    = {2047, 520};
  none.warn        = {2047, 480};
  s.write(none);
  b.hw.run(20);
  s.check_state("every level disabled");
  b.sb.check(b.hw.apb_read(kRegThermStateWarn) == 0, "no PU warm with every level disabled");

  s.write(ThermalRegs{});
  b.hw.run(20);
  s.check_state("restored thresholds set the levels from the held code");
  b.sb.check((b.hw.apb_read(kRegThermStateCrit) & 2u) != 0, "critical again from the held code");

  s.reading_in(1, 10, Harness::kIdleTempCode);
  b.hw.run(40);
  s.check_state("cooled");
  b.hw.apb_write(kRegIrqStatus, kIrqThermalBit);
}

// Throttle entered at 545 and held at 530, then disabled by a SET of 2047.
void test_thermal_disable_while_set(Bench& b) {
  Sensors s(b);
  s.reading_in(0, 10, 545);
  s.reading_in(0, 40, 530);
  b.hw.run(100);
  s.check_state("throttled at 530");
  b.sb.check((b.hw.apb_read(kRegThermStateThrot) & 1u) != 0, "PU 0 throttled");

  ThermalRegs off;
  off.throttle = {2047, 520};
  s.write(off);
  b.hw.run(20);
  s.check_state("SET of 2047 leaves the level with the code above RELEASE");
  b.sb.check((b.hw.apb_read(kRegThermStateThrot) & 1u) == 0, "PU 0 no longer throttled");

  // the GEMM now has the plain bound
  b.single(b.sb.gemm(spec(8, 512, 128, kInt8, kOutFp32, 1), 0x2A00));

  s.write(ThermalRegs{});
  b.hw.run(20);
  s.check_state("throttled again from the held code");
  s.reading_in(0, 10, Harness::kIdleTempCode);
  b.hw.run(40);
  s.check_state("released");
  b.hw.apb_write(kRegIrqStatus, kIrqThermalBit);
}

// A GEMM with M = 32 runs in the 32x32 shape on PU 1 throttled at duty 4. A
// step there takes 32 weight bytes, so the read allowance covers far more
// than four steps a window, and only the step gate holds the rate.
void test_thermal_throttle_m32(Bench& b) {
  Sensors     s(b);
  ThermalRegs regs;
  regs.duty = 4;
  s.write(regs);
  b.hw.log_reads = true;
  s.reading_in(1, 10, 550);
  b.hw.run(60);
  s.check_state("PU 1 throttled before the command");

  const CmdSlot slot = b.sb.gemm(spec(32, 256, 128, kInt8, kOutFp32, 2), 0x2B00);
  b.model.throttle_duty = 4;
  b.single(slot);
  b.model.throttle_duty = 0;

  const CounterExpectation expect = expected_counters(b);
  const uint64_t           dim    = b.model.config().array_dim;
  const uint64_t           steps  = expect.steps[1];
  const uint64_t           taken  = b.sb.measured.empty() ? 0 : b.sb.measured.back();
  b.sb.check(steps > 0 && read_counter(b, perf_macs(1)) == steps * dim * dim,
             "MAC count of the 32x32 GEMM, " + std::to_string(steps) + " steps");
  b.sb.check(taken >= steps * kThermalWindow / 4,
             "duty 4 holds the steps to four a window: " + std::to_string(taken) + " cycles for " +
                 std::to_string(steps) + " steps");
  check_read_allowance(b, 1, 4, b.hw.cycle() - taken, b.hw.cycle(), "32x32 GEMM duty 4");

  s.reading_in(1, 10, Harness::kIdleTempCode);
  b.hw.run(40);
  s.check_state("released");
  b.hw.apb_write(kRegIrqStatus, kIrqThermalBit);
}
