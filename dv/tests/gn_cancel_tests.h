// ============================================================================
// gn_cancel_tests.h : cancels over held offers and paired failures
// ============================================================================

// Included by gn_top_tests.cpp inside its anonymous namespace, after the
// collective order tests, whose helpers it uses.

// ============================================================================
// Clean commands with their byte counts
// ============================================================================

// One command on an idle block, within its bound, with the bytes read and
// written on every PU's ports and in its counters equal to the model's.
void single_counted(Bench& b, const CmdSlot& slot, const std::string& label) {
  const Config&         cfg   = b.model.config();
  const unsigned        count = cfg.num_pu;
  std::vector<uint64_t> beats(count), strobed(count), read(count), wrote(count);
  for (unsigned pu = 0; pu < count; ++pu) {
    beats[pu]   = b.hw.r_beats[pu];
    strobed[pu] = b.hw.strobed_bytes[pu];
    read[pu]    = read_counter(b, perf_read_bytes(pu));
    wrote[pu]   = read_counter(b, perf_write_bytes(pu));
  }
  const size_t before = b.sb.outcomes.size();
  b.single(slot);
  if (b.sb.outcomes.size() != before + 1) {
    b.sb.check(false, label + ": no record");
    return;
  }
  const Outcome& outcome = b.sb.outcomes.back();
  b.sb.check(outcome.record.status == kStatusOk, label + ": the model expects OK");

  CounterExpectation expect(count);
  expect.add(cfg, slot, outcome);
  for (unsigned pu = 0; pu < count; ++pu) {
    const std::string name       = label + ", PU " + std::to_string(pu);
    const uint64_t    port_read  = 64 * (b.hw.r_beats[pu] - beats[pu]);
    const uint64_t    port_wrote = b.hw.strobed_bytes[pu] - strobed[pu];
    const uint64_t    counted_read  = read_counter(b, perf_read_bytes(pu)) - read[pu];
    const uint64_t    counted_wrote = read_counter(b, perf_write_bytes(pu)) - wrote[pu];
    b.sb.check(port_read == expect.read_bytes[pu] && counted_read == port_read,
               name + ": bytes read " + std::to_string(port_read) + ", counter " + std::to_string(counted_read) +
                   ", model " + std::to_string(expect.read_bytes[pu]));
    b.sb.check(port_wrote == expect.write_bytes[pu] && counted_wrote == port_wrote,
               name + ": bytes written " + std::to_string(port_wrote) + ", counter " +
                   std::to_string(counted_wrote) + ", model " + std::to_string(expect.write_bytes[pu]));
  }
}

// ============================================================================
// Engine reset over a withheld work offer
// ============================================================================

// M 1 to 8, K 32 to 128, N 32 to 96 (even, so that OS-S splits it), DATAFLOW 1
GemmSpec offer_spec(std::mt19937_64& random, uint16_t mask) {
  std::uniform_int_distribution<uint32_t> rows(1, 8);
  std::uniform_int_distribution<uint32_t> depth(32, 128);
  std::uniform_int_distribution<uint32_t> half(16, 48);
  std::uniform_int_distribution<unsigned> pick(0, 3);
  const uint8_t dtypes[]  = {kInt8, kFp8, kInt8, kFp8};
  const uint8_t formats[] = {kOutFp32, kOutBf16, kOutFp8, kOutInt8};
  const uint32_t m        = rows(random);
  const uint32_t k        = depth(random);
  const uint32_t n        = 2 * half(random);
  return spec(m, k, n, dtypes[pick(random)], formats[pick(random)], mask, kDfOs);
}

// Commands of one reset point. The first always has an item on PU 0, so
// nothing can retire while PU 0's reads are held, and at least six items
// go to PU 0, one running, four queued and one offered.
std::vector<CmdSlot> offer_commands(Bench& b, std::mt19937_64& random, bool mix, uint64_t tag) {
  std::vector<CmdSlot> slots;
  if (!mix) {
    for (unsigned i = 0; i < 6; ++i) {
      slots.push_back(b.sb.gemm(offer_spec(random, bit(0)), tag + i));
    }
    return slots;
  }

  // masks first, drawn again until PU 0 has six items
  const Config&                           cfg = b.model.config();
  std::uniform_int_distribution<unsigned> kind(0, 9);
  std::uniform_int_distribution<unsigned> length(8, 11);
  std::uniform_int_distribution<unsigned> source(0, cfg.num_pu - 1);
  std::vector<uint16_t>                   masks;
  unsigned                                broadcast = 0;
  unsigned                                on_first  = 0;
  while (on_first < 6) {
    const unsigned total = length(random);
    std::uniform_int_distribution<unsigned> place(2, total - 2);
    broadcast = place(random);
    masks.assign(total, bit(0));
    on_first = 0;
    for (unsigned i = 0; i < total; ++i) {
      const unsigned draw = kind(random);
      if (i == broadcast) {
        masks[i] = all_pus(cfg);
      } else if (i > 0) {
        masks[i] = draw < 5 ? bit(0) : draw < 8 ? bit(1) : all_pus(cfg);
      }
      on_first += is_member(masks[i], 0) ? 1 : 0;
    }
  }

  for (unsigned i = 0; i < masks.size(); ++i) {
    if (i == broadcast) {
      MoveSpec cast = short_broadcast(cfg);
      cast.src_pu   = source(random);
      slots.push_back(broadcast_command(b, cast, tag + i));
    } else {
      slots.push_back(b.sb.gemm(offer_spec(random, masks[i]), tag + i));
    }
  }
  return slots;
}

// Both read ports of PU 0 take no AR while the commands of one point are
// fetched, so PU 0's first item waits for its reads, its queue fills and the
// next item for PU 0 is offered and not taken. CTRL.ENG_RESET is written
// delay cycles after the doorbell, the ports accept again a few cycles
// later, and the reset must then end with no record, no error and quiet
// ports. One GEMM on each PU follows, checked in full.
void reset_over_offer(Bench& b, uint64_t delay, bool mix, uint64_t tag) {
  const std::string at    = (mix ? "mix, delay " : "delay ") + std::to_string(delay);
  const Config&     cfg   = b.model.config();
  std::mt19937_64   random(0x6F00 + delay * 2 + (mix ? 1 : 0));
  b.hw.set_watchdog(kTestWatchdog);

  const std::vector<CmdSlot> slots = offer_commands(b, random, mix, tag);
  unsigned                   offer = 0;
  for (unsigned i = 0, on_first = 0; i < slots.size(); ++i) {
    on_first += is_member(decode_header(slots[i]).pu_mask, 0) ? 1 : 0;
    if (on_first == 6 && offer == 0) {
      offer = i;
    }
  }
  if (mix) {
    std::string kinds;
    for (const CmdSlot& slot : slots) {
      const Header header = decode_header(slot);
      kinds += header.opcode == kOpBroadcast ? " BROADCAST" : " GEMM/" + std::to_string(header.pu_mask);
    }
    std::printf("%s: commands (GEMM/PU_MASK)%s, the sixth item for PU 0 in command %u\n", at.c_str(), kinds.c_str(),
                offer);
  }
  const uint32_t start = b.sb.cmd_tail;
  for (const CmdSlot& slot : slots) {
    b.sb.stage(slot, false);
  }
  const uint64_t held_before = b.hw.ar_held_cycles[0] + b.hw.ar_held_cycles[1];
  b.hw.ar_hold_until[0]      = std::numeric_limits<uint64_t>::max();
  b.hw.ar_hold_until[1]      = std::numeric_limits<uint64_t>::max();
  b.sb.doorbell();
  const uint64_t bell = b.hw.cycle();

  // state at the reset
  run_until(b, bell + delay);
  const uint32_t fetched = (b.hw.apb_read(kRegCmdHead) + b.sb.cmd_size - start) % b.sb.cmd_size;
  b.sb.check(fetched > offer, at + ": " + std::to_string(fetched) +
                                 " commands fetched before the reset, the sixth item for PU 0 among them");
  b.sb.check(b.sb.cpl_tail_now() == b.model.cpl_tail, at + ": no record while PU 0's reads are held");
  b.sb.check(b.hw.ar_held_cycles[0] + b.hw.ar_held_cycles[1] > held_before,
             at + ": an AR of PU 0 waited on the held ports");
  b.hw.apb_write(kRegCtrl, kCtrlEnable | kCtrlEngReset);
  b.sb.check((b.hw.apb_read(kRegStatus) & kStatusEngRst) != 0, at + ": STATUS.ENG_RESET while the reset runs");

  // The waiting AR must stay valid until it is taken, so the reset cannot
  // end before the ports accept again.
  b.hw.run(4);
  b.sb.check((b.hw.apb_read(kRegCtrl) & kCtrlEngReset) != 0, at + ": the reset waits for the held AR");
  b.hw.ar_hold_until[0] = b.hw.cycle();
  b.hw.ar_hold_until[1] = b.hw.cycle();
  if (!engine_reset_within(b, kDrainBudget)) {
    return;
  }

  for (const Submitted& entry : b.sb.queue) {
    b.sb.cancel(entry.slot);
  }
  b.sb.queue.clear();
  b.model.engine_reset(b.sb.cmd_tail);
  b.sb.check(b.sb.cpl_tail_now() == b.model.cpl_tail, at + ": no record for the cancelled commands");
  b.sb.check(b.hw.apb_read(kRegCmdHead) == b.sb.cmd_tail, at + ": CMD_HEAD at the tail after the reset");
  b.sb.check(b.hw.apb_read(kRegErrCount) == b.model.err_log.size(), at + ": no error record for the reset");
  b.sb.check(b.hw.apb_read(kRegStatus) == kStatusIdle, at + ": idle without an error halt after the reset");
  b.sb.check(b.hw.quiet_ports(), at + ": the cancelled items drained their AXI transactions");

  // one clean GEMM on each PU
  for (unsigned pu = 0; pu < cfg.num_pu && !b.sb.hung; ++pu) {
    single_counted(b, b.sb.gemm(offer_spec(random, bit(pu)), tag + 0x40 + pu),
                   at + ", GEMM on PU " + std::to_string(pu));
  }
  if (mix && !b.sb.hung) {
    MoveSpec cast = short_broadcast(cfg);
    cast.src_pu   = cfg.num_pu - 1;
    b.single(broadcast_command(b, cast, tag + 0x48));
  }
}

void reset_over_offer_points(Bench& b, const std::vector<uint64_t>& delays, bool mix) {
  b.sb.irregular = true;
  uint64_t tag   = 0x6F000;
  for (uint64_t delay : delays) {
    if (b.sb.hung) {
      return;
    }
    reset_over_offer(b, delay, mix, tag);
    tag += 0x100;
  }
}

void test_eng_reset_withdrawn_offer(Bench& b) {
  reset_over_offer_points(b, {150, 275, 400}, false);
}

void test_eng_reset_withdrawn_offer_sweep(Bench& b) {
  std::vector<uint64_t> delays;
  for (uint64_t delay = 150; delay <= 400; delay += 10) {
    delays.push_back(delay);
  }
  reset_over_offer_points(b, delays, false);
}

void test_eng_reset_withdrawn_offer_mix(Bench& b) {
  reset_over_offer_points(b, {180, 330}, true);
}

// ============================================================================
// Read error beside a critical flag
// ============================================================================

// Halt of one pair, its error log and CTRL.CLEAR_ERROR
void recover_pair(Bench& b, unsigned expected_msi, const std::string& at) {
  b.sb.drain_halted(kDrainBudget);
  b.sb.check(b.hw.msi_count == expected_msi,
             at + ": MSI writes " + std::to_string(b.hw.msi_count) + " expected " + std::to_string(expected_msi));
  b.sb.check((b.hw.apb_read(kRegIrqStatus) & kIrqErrorBit) != 0, at + ": ERROR cause raised");
  b.sb.check_error_log();
  b.sb.check(b.hw.quiet_ports(), at + ": the stopped items drained their AXI transactions");
  b.sb.clear_error();
  b.hw.apb_write(kRegIrqStatus, kIrqErrorBit | kIrqThermalBit);
  b.model.write_irq_status(kIrqErrorBit);
}

// GEMM A on PU 0 gets SLVERR on its first activation read, and GEMM B on
// PU 1 meets a critical reading (600) taken offset cycles after the doorbell
// and cleared by a reading of 400 40 cycles later. A must fail with its own
// fields, B may retire ABORTED or FAILED with code 0x08, and the error log
// must hold exactly the FAILED records in the order of the failures. B's
// operands start layout bytes past a 4 KB boundary, 0 or 64, because the
// layout moves the offset at which B's outcome changes by one cycle.
void read_error_pair(Bench& b, Sensors& s, unsigned offset, uint64_t layout, uint64_t tag, unsigned msi,
                     std::string& outcomes) {
  constexpr uint64_t kHotCycles = 40;
  const std::string  at         = "d " + std::to_string(offset) + ", B at +" + std::to_string(layout);
  b.hw.set_watchdog(kTestWatchdog);
  const CmdSlot a_slot = b.sb.gemm(spec(7, 96, 96, kInt8, kOutFp32, bit(0), kDfOs), tag);
  const CmdSlot b_slot = b.sb.gemm_at(spec(4, 256, 64, kInt8, kOutFp32, bit(1), kDfOs), tag + 1,
                                      b.sb.allocate(0x10000) + layout);
  b.sb.stage(a_slot, false);
  b.sb.stage(b_slot, false);
  const PortFault fault = read_fault(0, 2, decode_gemm(a_slot).x_addr);
  b.hw.faults           = {fault};

  b.sb.doorbell();
  const uint64_t hot = b.hw.cycle() + offset;
  s.reading(1, hot, 600);
  s.reading(1, hot + kHotCycles, 400);
  const uint64_t critical = s.model.first_with(1, kFlagCritical, hot);
  const uint64_t cooled   = hot + kHotCycles + kThermalLatency;
  b.sb.check(critical == hot + kThermalLatency && (s.model.flags_at(1, cooled) & kFlagCritical) == 0,
             at + ": model places the critical window");

  // B's record decides which of the two allowed outcomes the model gives
  if (!b.sb.wait_visible(2, kDrainBudget)) {
    return;
  }
  uint8_t                    resp  = 0;
  const uint32_t             index = (b.sb.cpl_head + 1) % b.sb.cpl_size;
  const std::vector<uint8_t> bytes = b.hw.host_read(b.sb.cpl_base + 32ull * index, 32, &resp);
  const CplRecord            later = CplRecord::unpack(bytes.data());
  b.sb.check(resp == 0 && later.tag == tag + 1, at + ": B's record read ahead, " + later.describe());
  const PortFault& seen = b.hw.faults[0];
  b.sb.check(seen.hit && seen.hit_id != 0, at + ": A's activation read was answered SLVERR");
  b.model.faults.push_back(HbmFault{0, fault.address, kErrRdSlverr, seen.hit_addr});
  if (later.status == kStatusFailed) {
    b.model.early_failures.push_back(tag + 1);
    b.model.critical_pus.push_back(1);
  }
  outcomes += later.status == kStatusFailed ? " F" : later.status == kStatusAborted ? " A" : " ?";
  b.sb.read_records(2);
  b.sb.check(b.model.early_failures.empty() && b.model.critical_pus.empty() && b.model.faults.empty(),
             at + ": the model used every failure it was given");

  // critical window, log and recovery
  const size_t   pair   = b.sb.records.size() - 2;
  const unsigned failed = (b.sb.records[pair].status == kStatusFailed ? 1u : 0u) +
                          (b.sb.records[pair + 1].status == kStatusFailed ? 1u : 0u);
  run_until(b, cooled + 10);
  b.sb.check(ar_count(b, 1, critical + 2, cooled) == 0, at + ": PU 1 issues no AR while critical");
  b.sb.check(b.hw.apb_read(kRegThermStateCrit) == 0, at + ": no PU critical after the reading of 400");
  b.sb.check(b.hw.apb_read(kRegErrCount) == failed,
             at + ": the error log holds one record for each of the " + std::to_string(failed) + " FAILED records");
  recover_pair(b, msi, at);
}

// Pairs for every offset from first to last, each on every layout, and a
// GEMM on PU 1 at the end. Both outcomes of B must be seen, or the sweep
// missed the offsets at which the two failures meet.
void read_error_beside_critical(Bench& b, unsigned first, unsigned last, const std::vector<uint64_t>& layouts) {
  Sensors s(b);
  b.sb.irregular = true;
  b.hw.log_reads = true;
  unsigned msi   = 0;
  uint64_t tag   = 0x6E000;
  for (uint64_t layout : layouts) {
    std::string outcomes;
    for (unsigned offset = first; offset <= last && !b.sb.hung; ++offset) {
      read_error_pair(b, s, offset, layout, tag, ++msi, outcomes);
      tag += 4;
    }
    std::printf("read_error_beside_critical: B at +%llu for d from %u to %u (F FAILED 0x08, A ABORTED):%s\n",
                static_cast<unsigned long long>(layout), first, last, outcomes.c_str());
    b.sb.check(outcomes.find('F') != std::string::npos && outcomes.find('A') != std::string::npos,
               "B at +" + std::to_string(layout) + ": both outcomes seen over the offsets");
  }

  const CounterExpectation expect = expected_counters(b);
  b.sb.check(read_counter(b, kPerfFailed) == expect.failed, "FAILED records counted");
  b.sb.check(read_counter(b, kPerfAborted) == expect.aborted, "ABORTED records counted");
  if (!b.sb.hung) {
    single_counted(b, b.sb.gemm(spec(4, 256, 64, kInt8, kOutFp32, bit(1), kDfOs), tag), "GEMM on PU 1");
  }
}

void test_read_error_beside_critical(Bench& b) {
  read_error_beside_critical(b, 36, 64, {64});
}

void test_read_error_beside_critical_sweep(Bench& b) {
  read_error_beside_critical(b, 20, 90, {0, 64});
}

// ============================================================================
// List
// ============================================================================

const std::vector<TestCase>& cancel_tests() {
  static const std::vector<TestCase> tests = {
      {"eng_reset_withdrawn_offer", test_eng_reset_withdrawn_offer, 30, 60, Group::kDual},
      {"eng_reset_withdrawn_offer_sweep", test_eng_reset_withdrawn_offer_sweep, 30, 60, Group::kDual},
      {"eng_reset_withdrawn_offer_mix", test_eng_reset_withdrawn_offer_mix, 30, 60, Group::kDual},
      {"read_error_beside_critical", test_read_error_beside_critical, 30, 60, Group::kDual},
      {"read_error_beside_critical_sweep", test_read_error_beside_critical_sweep, 30, 60, Group::kDual},
  };
  return tests;
}
