// ============================================================================
// gn_collective_fault_tests.h : collective watchdog, poison, end and thermal tests
// ============================================================================

// Included by gn_top_tests.cpp inside its anonymous namespace, after the
// collective tests and the thermal tests, so it includes nothing itself.

// ============================================================================
// Helpers
// ============================================================================

// The records are polled every 20 cycles or so, plus the APB and host reads.
constexpr uint64_t kRecordPollSlack = 40;

MoveSpec gather_spec(uint16_t mask, unsigned steps, uint8_t topo = kTopoChain) {
  MoveSpec gather;
  gather.mask       = mask;
  gather.rows       = 4;
  gather.row_bytes  = 512;
  gather.src_stride = 512;
  gather.dst_stride = 512;
  gather.steps      = steps;
  gather.topo       = topo;
  return gather;
}

// Polls until the block sits in the error halt with nothing in flight, or
// the cycle limit passes. Returns true in the halt.
bool settle_halted(Bench& b, uint64_t limit) {
  while (b.hw.cycle() < limit) {
    const uint32_t status = b.hw.apb_read(kRegStatus);
    if ((status & kStatusErrHalt) != 0 && (status & kStatusBusy) == 0) {
      return true;
    }
    b.hw.run(20);
  }
  return false;
}

// Waits for an engine reset to end, then settles the scoreboard: a staged
// command whose record was written before the reset is read and checked,
// every other one is cancelled.
bool finish_engine_reset(Bench& b) {
  uint64_t waited = 0;
  while ((b.hw.apb_read(kRegStatus) & kStatusEngRst) != 0) {
    if (++waited > kDrainBudget) {
      b.sb.check(false, "engine reset never completed");
      return false;
    }
  }
  const unsigned written = (b.sb.cpl_tail_now() + b.sb.cpl_size - b.sb.cpl_head) % b.sb.cpl_size;
  b.sb.check(written <= b.sb.queue.size(), "no record beyond the commands staged");
  if (written > 0) {
    b.sb.wait_visible(written, 10);
    b.sb.read_records(written);
  }
  for (const Submitted& entry : b.sb.queue) {
    b.model.cancel(entry.slot);
  }
  b.sb.queue.clear();
  b.model.engine_reset(b.sb.cmd_tail);
  b.sb.check(b.hw.apb_read(kRegCmdHead) == b.sb.cmd_tail, "CMD_HEAD at the tail after the engine reset");
  b.sb.check(b.sb.cpl_tail_now() == b.model.cpl_tail, "no completion records for cancelled commands");
  b.sb.check(b.hw.quiet_ports(), "every PU drained its AXI transactions");
  return true;
}

// ============================================================================
// Watchdog
// ============================================================================

// Both read ports of one member hold ARREADY low, so its partials never
// arrive and the REDUCE stops. The watchdog fails it with code 0x07 as an
// error of PU 0xFF. The held AR must still be accepted before the member
// can drain, so no record may appear before the hold ends.
void test_collective_watchdog(Bench& b) {
  b.sb.irregular         = true;
  b.hw.log_reads         = true;
  const Config&  cfg     = b.model.config();
  const bool     full    = cfg.num_pu == 16;
  const unsigned held    = full ? 6 : 1;
  const unsigned root    = full ? 2 : 0;
  const uint32_t limit   = 1500;
  const uint64_t release = 2600;
  b.hw.apb_write(kRegWatchdog, limit);

  ReduceSpec stuck = target_block(all_pus(cfg), root);
  stuck.rows       = 2;
  stuck.cols       = 300;
  const CmdSlot slot = reduce_command(b, stuck, 0x3400);
  b.sb.stage(slot, false);
  b.sb.stage(plain(kOpNop, 0x3401), false);
  b.sb.stage(reduce_command(b, stuck, 0x3402), false);
  b.model.watchdog_tags.push_back(0x3400);

  b.hw.ar_hold_until[2 * held]     = b.hw.cycle() + release;
  b.hw.ar_hold_until[2 * held + 1] = b.hw.cycle() + release;
  b.sb.doorbell();
  const uint64_t start = b.hw.cycle();

  // the expiry halts the ring, and the collective cannot retire yet
  run_until(b, start + limit - 100);
  b.sb.check((b.hw.apb_read(kRegStatus) & kStatusErrHalt) == 0, "no halt before the watchdog can expire");
  run_until(b, start + release - 200);
  b.sb.check((b.hw.apb_read(kRegStatus) & kStatusErrHalt) != 0, "STATUS.ERR_HALT set at the watchdog expiry");
  b.sb.check(b.sb.cpl_tail_now() == b.model.cpl_tail, "no record while the held member cannot drain");
  b.sb.check(b.hw.ar_held_cycles[2 * held] + b.hw.ar_held_cycles[2 * held + 1] > 0,
             "the held member waited on its AR");

  run_until(b, start + release);
  const uint64_t released = b.hw.cycle();
  check_halt_and_recover(b, 1);
  if (!b.sb.records.empty()) {
    const CplRecord& record = b.sb.records.front();
    std::printf("collective_watchdog: record after %llu cycles (WATCHDOG %u, hold lifted at %llu), "
                "ERR_PU_MASK 0x%04x\n",
                static_cast<unsigned long long>(b.sb.measured.front()), limit,
                static_cast<unsigned long long>(release), record.err_pu_mask);
    b.sb.check(b.sb.measured.front() >= limit, "the record follows the expiry");
    b.sb.check(record.err_pu_mask == 0, "a watchdog expiry alone names no PU in ERR_PU_MASK");
  }
  b.sb.check(ar_count(b, held, released + 1, b.hw.cycle()) == 0, "the cancelled member issues no new AR after the hold");

  // the watchdog stays armed for the clean collective
  clean_reduce(b, 0x3403);
  b.hw.apb_write(kRegWatchdog, 0);
}

// ============================================================================
// All-gather with a member failing in mid-block
// ============================================================================

// A read SLVERR in the middle of one member's block, returned late so that
// the member has already taken received flits. Every member that receives
// the failing block reports link poison, the others report nothing.
void poison_case(Bench& b, const MoveSpec& gather, unsigned bad, uint64_t tag, unsigned msi_writes) {
  const CmdSlot   slot = shift_command(b, gather, tag);
  const ShiftArgs args = decode_shift(slot);
  b.sb.stage(slot, false);
  b.sb.stage(shift_command(b, gather, tag + 1), false);

  PortFault fault;
  fault.armed   = true;
  fault.pu      = bad;
  fault.resp    = 2;
  fault.delay   = 200;
  fault.address = args.src_addr + 2ull * args.src_stride + 256;
  b.hw.faults   = {fault};
  b.sb.doorbell();
  if (!await_halt(b)) {
    return;
  }
  b.sb.check(b.hw.faults[0].hit && b.hw.faults[0].hit_id == 0, "the failing block burst was a weight-class read");
  b.model.faults.push_back(HbmFault{bad, fault.address, kErrRdSlverr, b.hw.faults[0].hit_addr});
  check_halt_and_recover(b, msi_writes);
  b.single(shift_command(b, gather, tag + 2));
}

void test_allgather_poison_mid_block(Bench& b) {
  b.sb.irregular = true;
  const Config& cfg = b.model.config();
  if (cfg.num_pu == 16) {
    // members with forwarding non-members between them, and one mesh row
    const uint16_t sparse = bit(1) | bit(4) | bit(6) | bit(11) | bit(14);
    poison_case(b, gather_spec(sparse, 4), 6, 0x3500, 1);
    poison_case(b, gather_spec(all_pus(cfg), cfg.mesh_width - 1, kTopoRows), 9, 0x3510, 2);
  } else {
    poison_case(b, gather_spec(all_pus(cfg), 1), 0, 0x3500, 1);
    poison_case(b, gather_spec(all_pus(cfg), 1, kTopoRows), 1, 0x3510, 2);
  }
}

// ============================================================================
// Collectives committed as the previous one ends
// ============================================================================

// Nine collectives submitted together, so that each one is committed as the
// one before it ends on every router and the commit number and the ended
// counts wrap past 8. Non-members of the subsets run forward-only items. The
// BROADCAST's copy is the next REDUCE's partials on every PU, so the REDUCE
// must read only after the copy is written.
void test_collective_ended_timing(Bench& b) {
  const Config&  cfg   = b.model.config();
  const bool     full  = cfg.num_pu == 16;
  const uint16_t every = all_pus(cfg);
  const unsigned last  = cfg.num_pu - 1;
  unsigned       tag   = 0x3600;
  auto reduce = [&](uint16_t mask, unsigned root, uint32_t cols) {
    ReduceSpec spec = target_block(mask, root);
    spec.rows       = 1;
    spec.cols       = cols;
    return reduce_command(b, spec, tag++);
  };

  b.sb.stage(reduce(every, 0, 128));
  b.sb.stage(reduce(full ? 0xF000 : bit(1), full ? 12 : 1, 64));
  b.sb.stage(reduce(full ? 0x000F : bit(0), full ? 3 : 0, 96));

  MoveSpec cast;
  cast.mask       = every;
  cast.src_pu     = full ? 9 : 1;
  cast.rows       = 1;
  cast.row_bytes  = 1024;
  cast.src_stride = 1024;
  cast.dst_stride = 1024;
  const CmdSlot       copy = broadcast_command(b, cast, tag++);
  const BroadcastArgs made = decode_broadcast(copy);
  b.sb.stage(copy);
  ReduceArgs sums;
  sums.rows       = 1;
  sums.cols       = 128;
  sums.root       = full ? 7 : 0;
  sums.out_fmt    = kOutInt64;
  sums.scale      = float_bits(1.0f);
  sums.src_addr   = made.dst_addr;
  sums.src_stride = 1024;
  sums.dst_addr   = b.sb.allocate(1024);
  sums.dst_stride = 1024;
  Header header;
  header.opcode  = kOpReduce;
  header.pu_mask = every;
  header.tag     = tag++;
  b.sb.stage(encode_reduce(header, sums));

  b.sb.stage(shift_command(b, gather_spec(full ? bit(2) | bit(13) : every, 1), tag++));
  b.sb.stage(reduce(every, last, 64));
  b.sb.stage(reduce(bit(last), last, 32));
  b.sb.stage(reduce(every, full ? 10 : 1, 128));
  b.sb.doorbell();
  b.sb.drain(9, kDrainBudget);
  for (size_t i = 1; i < b.sb.records.size(); ++i) {
    b.sb.check(b.sb.records[i].seq == b.sb.records[i - 1].seq + 1, "records in ring order");
  }
}

// ============================================================================
// Engine reset at the end of a collective
// ============================================================================

// The time from the doorbell to ROOT's last write response is measured on a
// clean REDUCE. The same REDUCE is then run again with CTRL.ENG_RESET written
// at offsets around the point at which ROOT took its last flit, which lies
// somewhat before its last W beat. The harness answers in issue order, so
// the runs repeat the measured timing.
void test_engine_reset_at_collective_end(Bench& b) {
  b.sb.irregular      = true;
  b.hw.reorder        = false;
  const Config&  cfg  = b.model.config();
  const unsigned root = cfg.num_pu / 2;
  ReduceSpec     spec = target_block(all_pus(cfg), root);
  spec.rows           = 2;
  spec.cols           = 300;

  b.sb.stage(reduce_command(b, spec, 0x3700));
  b.sb.doorbell();
  const uint64_t bell = b.hw.cycle();
  b.sb.drain(1, kDrainBudget);
  const uint64_t last_w = b.hw.last_b_cycle[root] - b.hw.write_latency;
  const uint64_t end    = last_w > bell ? last_w - bell : 0;
  b.sb.check(end > 0, "ROOT wrote the sums");
  std::printf("engine_reset_at_collective_end: record after %llu cycles, ROOT's last W about %llu cycles "
              "after the doorbell\n",
              static_cast<unsigned long long>(b.sb.measured.empty() ? 0 : b.sb.measured.back()),
              static_cast<unsigned long long>(end));

  unsigned tag     = 0x3710;
  unsigned retired = 0;
  for (int offset : {-24, -8, 0, 8, 40, 80}) {
    b.sb.stage(reduce_command(b, spec, tag++), false);
    b.sb.doorbell();
    run_until(b, b.sb.queue.back().doorbell + end + offset);
    b.hw.apb_write(kRegCtrl, kCtrlEnable | kCtrlEngReset);
    const size_t before = b.sb.records.size();
    if (!finish_engine_reset(b)) {
      return;
    }
    retired += b.sb.records.size() > before ? 1 : 0;
    b.sb.check((b.hw.apb_read(kRegStatus) & ~0xFF00u) == kStatusIdle, "block idle after the engine reset");
    b.single(reduce_command(b, spec, tag++));
  }
  std::printf("engine_reset_at_collective_end: %u of 6 reset REDUCEs retired before the reset\n", retired);
  b.sb.check(retired > 0 && retired < 6, "the offsets fall on both sides of the retire");
}

// ============================================================================
// All-gather against a held destination write port
// ============================================================================

// One member's write port takes nothing for 800 cycles and then only on half
// of the cycles, and then every write port is stalled on 60 % of the cycles.
// The sinks stop, the link buffers fill back through the credits, and the
// results must still be exact. Section 12.1 assumes full-rate HBM ports and
// gives no allowance for write backpressure, so no bound is checked, only
// that the hold took effect and that the command could not end before it.
void test_allgather_full_buffers(Bench& b) {
  const Config&  cfg   = b.model.config();
  const unsigned slow  = cfg.num_pu == 16 ? 5 : 1;
  const MoveSpec whole = gather_spec(all_pus(cfg), cfg.num_pu - 1);

  b.hw.write_hold_until[slow]    = b.hw.cycle() + 800;
  b.hw.write_stall_percent[slow] = 50;
  b.sb.stage(shift_command(b, whole, 0x3800), false);
  b.sb.doorbell();
  b.sb.drain(1, kDrainBudget);
  b.sb.check(b.hw.write_held_cycles[slow] > 0, "the held write port had a valid waiting");
  b.sb.check(!b.sb.measured.empty() && b.sb.measured.back() >= 800, "the all-gather ended after the hold");
  std::printf("allgather_full_buffers: one held member %llu cycles, %llu held write cycles\n",
              static_cast<unsigned long long>(b.sb.measured.empty() ? 0 : b.sb.measured.back()),
              static_cast<unsigned long long>(b.hw.write_held_cycles[slow]));

  b.hw.write_stall_percent.assign(cfg.num_pu, 60);
  b.sb.stage(shift_command(b, whole, 0x3801), false);
  b.sb.doorbell();
  b.sb.drain(1, kDrainBudget);
  uint64_t held = 0;
  for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
    held += b.hw.write_held_cycles[pu];
  }
  std::printf("allgather_full_buffers: every port stalled %llu cycles, %llu held write cycles\n",
              static_cast<unsigned long long>(b.sb.measured.empty() ? 0 : b.sb.measured.back()),
              static_cast<unsigned long long>(held));
  b.hw.write_stall_percent.assign(cfg.num_pu, 0);

  // full rate again, within the bound
  b.single(shift_command(b, whole, 0x3802));
}

// ============================================================================
// Critical temperature on a REDUCE member
// ============================================================================

// One member other than ROOT reads 590 (above CRIT.SET) 400 cycles into the
// reduce target's block. It must fail with code 0x08 and send poisoned
// flits, ROOT reports link poison, and the command fails within the retire
// bound of section 12.3. The member is throttled as well, so its bound is
// the throttled one.
void test_thermal_critical_reduce_member(Bench& b) {
  Sensors s(b);
  b.sb.irregular      = true;
  b.hw.log_reads      = true;
  const Config&  cfg  = b.model.config();
  const bool     full = cfg.num_pu == 16;
  const unsigned root = full ? 3 : 0;
  const unsigned hot  = full ? 9 : 1;
  const CmdSlot  slot = reduce_command(b, target_block(all_pus(cfg), root), 0x3900);
  b.sb.stage(slot, false);
  b.sb.stage(plain(kOpNop, 0x3901), false);
  b.sb.stage(b.sb.gemm(spec(8, 64, 32, kInt8, kOutFp32, bit(root)), 0x3902), false);
  b.sb.doorbell();
  const uint64_t start = b.hw.cycle();
  s.reading(hot, start + 400, 590);
  b.model.critical_pus.push_back(hot);

  const CollectivePlan plan     = plan_collective(cfg, slot, b.model.latency);
  const uint32_t       duty     = s.model.regs_at(start).duty;
  const uint64_t       bound    = collective_bound(static_cast<unsigned>(plan.terms.hops), plan.terms.stream,
                                                   b.model.latency, duty);
  const uint64_t       critical = s.model.first_with(hot, kFlagCritical, start);
  const uint64_t       limit    = std::max(bound, critical - start + b.model.latency.read +
                                                       b.model.latency.response + 400);
  b.sb.check(critical == start + 403, "model places the critical reading");

  const bool halted = settle_halted(b, start + limit + kRecordPollSlack);
  b.sb.check(halted, "REDUCE with a critical member failed and the block halted within " + std::to_string(limit) +
                         " cycles, STATUS " + hex_text(b.hw.apb_read(kRegStatus)) + ", CPL_TAIL " +
                         std::to_string(b.sb.cpl_tail_now()));
  const uint64_t stopped = b.hw.cycle();
  s.reading_in(hot, 10, Harness::kIdleTempCode);
  if (halted) {
    b.sb.drain_halted(kDrainBudget);
  } else {
    // A design that fails the member late halts, and one that never fails it
    // runs on once the PU cools. Whatever retires is compared with the model.
    const unsigned staged = static_cast<unsigned>(b.sb.queue.size());
    const uint64_t end    = b.hw.cycle() + kDrainBudget / 4;
    bool           late   = false;
    while (b.hw.cycle() < end) {
      const uint32_t status  = b.hw.apb_read(kRegStatus);
      const unsigned retired = (b.sb.cpl_tail_now() + b.sb.cpl_size - b.sb.cpl_head) % b.sb.cpl_size;
      late = (status & kStatusErrHalt) != 0 && (status & kStatusBusy) == 0;
      if (late || retired >= staged) {
        break;
      }
      b.hw.run(20);
    }
    if (late) {
      b.sb.drain_halted(kDrainBudget);
    } else {
      b.sb.drain(staged, kDrainBudget / 4);
    }
  }
  b.sb.check(!b.sb.outcomes.empty() && b.sb.outcomes.front().record.err_code == kErrThermal,
             "model fails the REDUCE with code 0x08");
  if (!b.sb.measured.empty() && halted) {
    b.sb.check(b.sb.measured.front() <= limit + kRecordPollSlack,
               "failed record after " + std::to_string(b.sb.measured.front()) + " cycles, limit " +
                   std::to_string(limit));
  }
  if (!b.sb.records.empty()) {
    std::printf("thermal_critical_reduce_member: record status %u code 0x%02x ERR_PU_MASK 0x%04x after %llu "
                "cycles, limit %llu\n",
                b.sb.records.front().status, b.sb.records.front().err_code, b.sb.records.front().err_pu_mask,
                static_cast<unsigned long long>(b.sb.measured.front()), static_cast<unsigned long long>(limit));
  }
  b.sb.check(ar_count(b, hot, critical + 2, stopped) == 0, "the critical member issues no AR once critical");
  const uint32_t irq = b.hw.apb_read(kRegIrqStatus);
  b.sb.check((irq & kIrqThermalBit) != 0, "THERMAL raised");

  // recovery by cooling, popping the log and CLEAR_ERROR
  b.hw.run(40);
  b.sb.check(b.hw.apb_read(kRegThermStateCrit) == 0, "no PU critical after cooling");
  s.check_state("cooled");
  b.hw.apb_write(kRegIrqStatus, kIrqThermalBit);
  if ((b.hw.apb_read(kRegStatus) & kStatusErrHalt) != 0) {
    check_halt_and_recover(b, 1);
  } else {
    // only to run the clean REDUCE after a design that did not halt
    b.sb.check(false, "the block is not in the error halt after the failure");
    b.sb.clear_error();
  }
  b.single(reduce_command(b, target_block(all_pus(cfg), root), 0x3903));
}

// ============================================================================
// Counters of a collective
// ============================================================================

// A subset REDUCE leaves forward-only items on the other PUs. Each such PU
// is busy while it holds the item, counts no step, stall, byte or MAC for
// it, and counts the item as done. Members count their partial beats as
// read bytes, ROOT its strobed output bytes as written bytes.
void test_thermal_counters_collective(Bench& b) {
  const Config&  cfg     = b.model.config();
  const unsigned count   = cfg.num_pu;
  const uint16_t members = count == 16 ? 0x000F : bit(0);
  ReduceSpec     sums    = target_block(members, 0);
  sums.rows              = 2;
  sums.cols              = 300;
  const CmdSlot        slot = reduce_command(b, sums, 0x3A80);
  const CollectivePlan plan = plan_collective(cfg, slot, b.model.latency);

  std::vector<uint64_t> before(132 + 4 * count);
  auto snapshot = [&](std::vector<uint64_t>& values) {
    for (unsigned pu = 0; pu < count; ++pu) {
      for (unsigned index : {perf_busy(pu), perf_read_bytes(pu), perf_write_bytes(pu), perf_macs(pu),
                             perf_weight_stall(pu), perf_result_stall(pu), perf_items_done(pu)}) {
        values[index] = read_counter(b, index);
      }
    }
    values[kPerfCompleted] = read_counter(b, kPerfCompleted);
    values[kPerfInFlight]  = read_counter(b, kPerfInFlight);
  };
  snapshot(before);
  const uint64_t strobed = b.hw.strobed_bytes[0];
  b.single(slot);
  b.hw.run(10);
  std::vector<uint64_t> after(before.size());
  snapshot(after);
  auto delta = [&](unsigned index) { return after[index] - before[index]; };

  b.sb.check(delta(kPerfCompleted) == 1, "one record counted");
  for (unsigned pu = 0; pu < count; ++pu) {
    const std::string name = "PU " + std::to_string(pu);
    uint64_t          beats = 0;
    for (const Range& range : plan.reads[pu]) {
      beats += (range.end - range.begin) / 64;
    }
    const uint64_t written = pu == 0 ? b.hw.strobed_bytes[0] - strobed : 0;
    b.sb.check(delta(perf_items_done(pu)) == 1, name + " counts its collective item as done");
    b.sb.check(delta(perf_macs(pu)) == 0, name + " counts no MAC for a REDUCE");
    b.sb.check(delta(perf_weight_stall(pu)) == 0 && delta(perf_result_stall(pu)) == 0,
               name + " counts no stall for a collective item, " + std::to_string(delta(perf_weight_stall(pu))) +
                   " and " + std::to_string(delta(perf_result_stall(pu))));
    b.sb.check(delta(perf_read_bytes(pu)) == 64 * beats,
               name + " read bytes " + std::to_string(delta(perf_read_bytes(pu))) + " expected " +
                   std::to_string(64 * beats));
    b.sb.check(delta(perf_write_bytes(pu)) == written, name + " written bytes " +
                                                           std::to_string(delta(perf_write_bytes(pu))) +
                                                           " expected " + std::to_string(written));
    b.sb.check(delta(perf_busy(pu)) > 0 && delta(perf_busy(pu)) <= delta(kPerfInFlight),
               name + " busy " + std::to_string(delta(perf_busy(pu))) + " cycles within " +
                   std::to_string(delta(kPerfInFlight)) + " in flight");
  }
}

// ============================================================================
// List
// ============================================================================

const std::vector<TestCase>& collective_fault_tests() {
  static const std::vector<TestCase> tests = {
      {"collective_watchdog", test_collective_watchdog, 150, 60, Group::kBoth},
      {"allgather_poison_mid_block", test_allgather_poison_mid_block, 150, 60, Group::kBoth},
      {"collective_ended_timing", test_collective_ended_timing, 150, 60, Group::kBoth},
      {"engine_reset_at_collective_end", test_engine_reset_at_collective_end, 150, 60, Group::kBoth},
      {"allgather_full_buffers", test_allgather_full_buffers, 150, 60, Group::kBoth},
      {"thermal_critical_reduce_member", test_thermal_critical_reduce_member, 150, 60, Group::kBoth},
      {"thermal_counters_collective", test_thermal_counters_collective, 150, 60, Group::kBoth},
  };
  return tests;
}
