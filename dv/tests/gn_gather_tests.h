// ============================================================================
// gn_gather_tests.h : top-level GEMM activation all-gather tests
// ============================================================================

// Included by gn_top_tests.cpp after the collective tests, inside the same
// anonymous namespace.

// ============================================================================
// Stimulus
// ============================================================================

GemmSpec gather_spec(const Config& cfg, uint32_t m, uint32_t k, uint32_t n_per_pu, uint16_t mask = 0) {
  const uint16_t members = mask != 0 ? mask : all_pus(cfg);
  const unsigned count   = static_cast<unsigned>(std::bitset<16>(members).count());
  GemmSpec       s       = spec(m, k, n_per_pu * count, kInt8, kOutBf16, members, kDfOs);
  s.policy               = kPolOsS;
  s.x_gather             = true;
  return s;
}

// the own slice of every member, row m
uint64_t slice_address(const CmdSlot& slot, uint32_t m) {
  const GemmArgs args = decode_gemm(slot);
  return args.x_addr + uint64_t{m} * args.x_stride;
}

// every member read its own slice rows and no other beat between them
void check_slice_reads(Bench& b, const CmdSlot& slot) {
  const GemmPlan plan = plan_gemm(b.model.config(), slot);
  const GemmArgs args = decode_gemm(slot);
  for (const WorkItem& item : plan.items) {
    unsigned foreign = 0;
    for (const auto& entry : b.hw.beat_reads[item.pu]) {
      const bool in_x = entry.first >= args.x_addr && entry.first < args.x_addr + uint64_t{args.m} * args.x_stride;
      const bool own  = (entry.first - args.x_addr) % args.x_stride < plan.k_slice;
      foreign += in_x && !own ? 1 : 0;
    }
    b.sb.check(foreign == 0, "PU " + std::to_string(item.pu) + " read " + std::to_string(foreign) +
                                 " beats of X outside its own slice");
  }
}

// ============================================================================
// Tests
// ============================================================================

// The per-PU share of the projection on two PUs (K = 4096, Ns = 256), each PU
// reading half of X. The 9,000-cycle target applies to GnCfgFull and is
// printed only.
void test_gather_perf_dual(Bench& b) {
  const GemmSpec s    = gather_spec(b.model.config(), 8, 4096, 256);
  const CmdSlot  slot = b.sb.gemm(s, 0x4000);
  b.single(slot);
  const uint64_t cycles = b.sb.measured.empty() ? 0 : b.sb.measured.back();
  const uint64_t bound  = b.sb.outcomes.empty() ? 0 : b.sb.outcomes.back().bound;
  b.sb.check(cycles != 0 && bound != 0, "the gathered projection retired and was timed");
  std::printf("gather-perf-dual: M=8 K=4096 N=512 INT8 to BF16, OS-S with X_GATHER over 2 PUs, Lr=150, Lb=60\n");
  std::printf("gather-perf-dual: measured %llu cycles, cycle-model bound %llu (checked)\n",
              static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(bound));
  check_slice_reads(b, slot);
}

// Shapes beyond the projection: M of 1 and 3, whose slices end inside a
// buffer word, M of 32, FP8, FP32 output with a residual, and subsets of the
// PUs with non-members forwarding.
void test_gather_shapes(Bench& b) {
  const Config&  cfg    = b.model.config();
  const unsigned pus    = cfg.num_pu;
  const uint32_t k_unit = 64 * pus;
  GemmSpec       one    = gather_spec(cfg, 1, k_unit, 32);
  b.single(b.sb.gemm(one, 0x4100));
  GemmSpec three = gather_spec(cfg, 3, k_unit, 32);
  three.dtype    = kFp8;
  b.single(b.sb.gemm(three, 0x4104));
  GemmSpec wide = gather_spec(cfg, 32, k_unit, 64);
  wide.dtype    = kFp8;
  wide.out_fmt  = kOutFp32;
  wide.residual = true;
  b.single(b.sb.gemm(wide, 0x4101));
  GemmSpec mid = gather_spec(cfg, 17, 2 * k_unit, 96);
  mid.out_fmt  = kOutInt8;
  const CmdSlot mid_slot = b.sb.gemm(mid, 0x4102);
  b.single(mid_slot);
  check_slice_reads(b, mid_slot);
  if (pus == 16) {
    // members at chain positions 0, 2 and 9, so a step crosses up to 7 hops
    const uint16_t subset = static_cast<uint16_t>(bit(0) | bit(2) | bit(11));
    b.single(b.sb.gemm(gather_spec(cfg, 8, 64 * 3 * 4, 64, subset), 0x4103));
    // chain order 7, 6, 5, 4 against index order 4 to 7
    b.single(b.sb.gemm(gather_spec(cfg, 4, 64 * 4 * 2, 32, 0x00F0), 0x4105));
  }
}

// A read error on one member's own slice while the other members gather. Every
// other member takes that slice poisoned, and a clean gathered GEMM follows.
void test_gather_slverr_slice(Bench& b) {
  b.sb.irregular       = true;
  const Config&  cfg   = b.model.config();
  const unsigned bad   = cfg.num_pu == 16 ? 6 : 1;
  const CmdSlot  slot  = b.sb.gemm(gather_spec(cfg, 8, 128 * cfg.num_pu, 128), 0x4200);
  b.sb.stage(b.sb.gemm(spec(8, 1024, 128, kInt8, kOutFp32, bit(bad)), 0x41FF), false);
  b.sb.stage(slot, false);
  b.sb.stage(b.sb.gemm(gather_spec(cfg, 8, 64 * cfg.num_pu, 64), 0x4201), false);

  // A GEMM queued ahead on the failing PU holds back its slice read, so the
  // other members are already gathering when its error arrives.
  PortFault fault;
  fault.armed   = true;
  fault.pu      = bad;
  fault.resp    = 2;
  fault.address = slice_address(slot, 5);
  b.hw.faults   = {fault};
  b.sb.doorbell();
  if (!await_halt(b)) {
    return;
  }
  b.sb.check(b.hw.faults[0].hit, "the failing slice burst was issued");
  b.model.faults.push_back(HbmFault{bad, fault.address, kErrRdSlverr, b.hw.faults[0].hit_addr});
  check_halt_and_recover(b, 1);
  const CmdSlot clean = b.sb.gemm(gather_spec(cfg, 8, 64 * cfg.num_pu, 64), 0x4202);
  b.single(clean);
  check_slice_reads(b, clean);
}

// An OS-S GEMM writes INT8 Y, and a gathering GEMM reads it as X from the
// same local address on every PU. On GnCfgFull a mask whose chain order
// differs from its index order follows.
void test_gather_chain(Bench& b) {
  const Config& cfg   = b.model.config();
  const bool    full  = cfg.num_pu == 16;
  unsigned      tag   = 0x4800;
  for (const uint16_t mask : {all_pus(cfg), static_cast<uint16_t>(full ? 0x00F0 : 0x0003)}) {
    const unsigned count = static_cast<unsigned>(std::bitset<16>(mask).count());
    GemmSpec       first = spec(8, 512, 64 * count, kInt8, kOutInt8, mask, kDfOs);
    first.policy         = kPolOsS;
    const CmdSlot  g1    = b.sb.gemm(first, tag++);
    const GemmArgs y     = decode_gemm(g1);
    CmdSlot        g2    = b.sb.gemm(gather_spec(cfg, 8, 64 * count, 64, mask), tag++);
    g2.words[5]          = y.y_addr;
    g2.words[10]         = (g2.words[10] & ~0xFFFFFFFFull) | y.y_stride;
    b.sb.stage(g1);
    b.sb.stage(g2);
    b.sb.doorbell();
    b.sb.drain(2, kDrainBudget);
  }
}

// A weight read error of one member, early in the gather and three quarters
// into its first panel. Only that member reports, and its slices still pass on
// clean. The stream takes one burst of every panel of a tile in turn, and both
// bursts lie beyond its first 64 bursts (16 KB), which are issued with the
// slice read and could fail before the slice lands.
void test_gather_weight_err(Bench& b) {
  b.sb.irregular       = true;
  const Config&  cfg   = b.model.config();
  const unsigned bad   = cfg.num_pu == 16 ? 5 : 1;
  unsigned       tag   = 0x4900;
  const uint64_t k = 256 * cfg.num_pu;
  // burst 80 of the stream, and the burst at row 3K/4, both in panel 0
  for (const uint64_t offset : {uint64_t{80 / 4 * 256}, k * 3 / 4 * 32}) {
    const CmdSlot slot = b.sb.gemm(gather_spec(cfg, 8, 256 * cfg.num_pu, 128), tag++);
    b.sb.stage(slot, false);
    PortFault fault;
    fault.armed   = true;
    fault.pu      = bad;
    fault.resp    = 2;
    fault.address = decode_gemm(slot).w_addr + offset;
    b.hw.faults   = {fault};
    b.sb.doorbell();
    if (!await_halt(b)) {
      return;
    }
    b.sb.check(b.hw.faults[0].hit, "the failing weight burst was issued");
    std::printf("gather_weight_err: burst at weight offset %llu answered SLVERR at cycle %llu\n",
                static_cast<unsigned long long>(offset), static_cast<unsigned long long>(b.hw.faults[0].hit_cycle));
    b.model.faults.push_back(HbmFault{bad, fault.address, kErrRdSlverr, b.hw.faults[0].hit_addr});
    check_halt_and_recover(b, tag - 0x4900);
  }
  b.single(b.sb.gemm(gather_spec(cfg, 8, 64 * cfg.num_pu, 64), tag));
}

// A long GEMM on the last PU fails late while the gathered GEMM behind it is
// committed and the other members are already sending their slices.
void test_gather_abort_in_flight(Bench& b) {
  b.sb.irregular      = true;
  const Config&  cfg  = b.model.config();
  const unsigned last = cfg.num_pu - 1;
  const CmdSlot  gemm = b.sb.gemm(spec(32, 1024, 128, kInt8, kOutFp32, bit(last)), 0x4300);
  b.sb.stage(gemm, false);
  b.sb.stage(b.sb.gemm(gather_spec(cfg, 8, 128 * cfg.num_pu, 64), 0x4301), false);
  b.sb.stage(plain(kOpNop, 0x4302), false);

  PortFault fault;
  fault.armed   = true;
  fault.pu      = last;
  fault.resp    = 2;
  fault.address = decode_gemm(gemm).w_addr + 96 * 1024;
  b.hw.faults   = {fault};
  b.sb.doorbell();
  await_faults(b);
  b.sb.check(b.hw.faults[0].hit, "the failing weight burst was issued");
  b.model.faults.push_back(HbmFault{last, fault.address, kErrRdSlverr, b.hw.faults[0].hit_addr});
  check_halt_and_recover(b, 1);
  b.single(b.sb.gemm(gather_spec(cfg, 8, 64 * cfg.num_pu, 64), 0x4303));
}

// Engine reset while a gathered GEMM runs, then a clean gathered GEMM in the
// first cycle after the reset.
void test_gather_engine_reset(Bench& b) {
  b.sb.irregular     = true;
  const Config& cfg  = b.model.config();
  b.sb.stage(b.sb.gemm(gather_spec(cfg, 8, 256 * cfg.num_pu, 128), 0x4400));
  b.sb.stage(b.sb.gemm(gather_spec(cfg, 4, 128 * cfg.num_pu, 64), 0x4401));
  b.sb.doorbell();
  b.hw.run(450);
  b.hw.apb_write(kRegCtrl, kCtrlEnable | kCtrlEngReset);
  b.sb.check((b.hw.apb_read(kRegStatus) & kStatusEngRst) != 0, "STATUS.ENG_RESET while the reset runs");

  uint64_t waited = 0;
  while ((b.hw.apb_read(kRegStatus) & kStatusEngRst) != 0) {
    if (++waited > kDrainBudget) {
      b.sb.check(false, "engine reset never completed");
      return;
    }
  }
  for (const Submitted& entry : b.sb.queue) {
    b.model.cancel(entry.slot);
  }
  b.sb.queue.clear();
  b.model.engine_reset(b.sb.cmd_tail);
  b.sb.check(b.sb.cpl_tail_now() == b.model.cpl_tail, "no completion records for cancelled commands");
  const CmdSlot clean = b.sb.gemm(gather_spec(cfg, 8, 64 * cfg.num_pu, 64), 0x4402);
  b.single(clean);
  b.sb.check(b.hw.quiet_ports(), "every PU drained its AXI transactions");
  b.single(reduce_command(b, target_block(all_pus(cfg), 0), 0x4403));
}

// A subset REDUCE leaves its last flits on the ring when the gathered GEMM
// over every PU is dispatched, so the GEMM is committed only after it ends.
void test_gather_after_subset_reduce(Bench& b) {
  const Config&  cfg = b.model.config();
  const uint16_t few = cfg.num_pu == 16 ? 0x000F : bit(1);
  b.sb.stage(reduce_command(b, target_block(few, cfg.num_pu == 16 ? 0 : 1), 0x4500));
  b.sb.stage(b.sb.gemm(gather_spec(cfg, 8, 128 * cfg.num_pu, 64), 0x4501));
  b.sb.stage(b.sb.gemm(spec(8, 512, 64 * cfg.num_pu, kInt8, kOutBf16, all_pus(cfg), kDfOs), 0x4502));
  b.sb.doorbell();
  b.sb.drain(3, kDrainBudget);
}

// Gathered GEMMs mixed with plain GEMMs and a SHIFT under HBM backpressure,
// then the same sequence at full rate against its bounds.
void test_gather_backpressure(Bench& b) {
  const Config& cfg = b.model.config();
  for (unsigned round = 0; round < 2; ++round) {
    b.hw.backpressure.enabled = round == 0;
    b.sb.full_rate            = round != 0;
    const uint64_t tag        = 0x4600 + 8 * round;
    b.sb.stage(b.sb.gemm(gather_spec(cfg, 8, 128 * cfg.num_pu, 64), tag));
    b.sb.stage(b.sb.gemm(spec(16, 256, 32 * cfg.num_pu, kInt8, kOutFp32, all_pus(cfg), kDfOs), tag + 1));
    MoveSpec gather;
    gather.mask  = all_pus(cfg);
    gather.steps = cfg.num_pu - 1;
    b.sb.stage(shift_command(b, gather, tag + 2));
    GemmSpec fp8 = gather_spec(cfg, 3, 64 * cfg.num_pu, 32);
    fp8.dtype    = kFp8;
    b.sb.stage(b.sb.gemm(fp8, tag + 3));
    b.sb.doorbell();
    b.sb.drain(4, kDrainBudget);
  }
}

// The legality rules of X_GATHER, one command at a time, and the shapes it
// does not take, which complete UNSUPPORTED without a halt.
void test_gather_legality(Bench& b) {
  const Config&                                  cfg = b.model.config();
  std::vector<std::pair<std::string, CmdSlot>> cases;
  const GemmSpec                                 good = gather_spec(cfg, 4, 64 * cfg.num_pu, 32);
  auto with_header = [&](const std::string& name, auto change) {
    CmdSlot slot = b.sb.gemm(good, 0x4700);
    change(slot);
    cases.emplace_back(name, slot);
  };
  with_header("gather with policy single", [](CmdSlot& slot) {
    slot.words[0] = (slot.words[0] & ~(7ull << 50)) | (uint64_t{kPolSingle} << 50);
  });
  with_header("gather with policy IS-S", [](CmdSlot& slot) {
    slot.words[0] = (slot.words[0] & ~(7ull << 50)) | (uint64_t{kPolIsS} << 50);
  });
  with_header("gather on one PU", [](CmdSlot& slot) {
    slot.words[0] = (slot.words[0] & ~(0xFFFFull << 32)) | (1ull << 32);
    slot.words[3] = (slot.words[3] & 0xFFFFFFFFull) | (32ull << 32);
  });
  with_header("mode bit 11", [](CmdSlot& slot) { slot.words[4] |= 1ull << 11; });

  unsigned tag = 0x4710;
  for (auto& entry : cases) {
    entry.second.words[1] = tag++;
    b.sb.check(plan_gemm(cfg, entry.second).illegal, "model finds " + entry.first + " illegal");
    b.sb.stage(entry.second);
    b.sb.doorbell();
    b.sb.drain(1, kDrainBudget);
    b.sb.check((b.hw.apb_read(kRegStatus) & kStatusErrHalt) != 0, entry.first + " halts the ring");
    b.sb.check_error_log();
    b.sb.clear_error();
    b.hw.apb_write(kRegIrqStatus, kIrqErrorBit);
    b.model.write_irq_status(kIrqErrorBit);
  }
  b.single(b.sb.gemm(good, 0x4720));

  // UNSUPPORTED before the commit
  std::vector<std::pair<std::string, CmdSlot>> others;
  auto with_body = [&](const std::string& name, auto change) {
    CmdSlot slot = b.sb.gemm(good, 0x4730);
    change(slot);
    others.emplace_back(name, slot);
  };
  with_body("gather with DATAFLOW IS", [](CmdSlot& slot) {
    slot.words[0] = (slot.words[0] & ~(3ull << 48)) | (uint64_t{kDfIs} << 48);
  });
  with_body("gather with K not a multiple of 64 P", [](CmdSlot& slot) { slot.words[3] -= 64ull << 16; });
  with_body("gather slices beyond the buffer", [&](CmdSlot& slot) {
    slot.words[3] = (slot.words[3] & ~0xFFFFull) | 32;
    slot.words[3] = (slot.words[3] & ~(0xFFFFull << 16)) | (uint64_t{64u * 64u} << 16);
  });
  for (auto& entry : others) {
    entry.second.words[1] = tag++;
    const GemmPlan plan   = plan_gemm(cfg, entry.second);
    b.sb.check(!plan.illegal && plan.unsupported, "model finds " + entry.first + " unsupported");
    b.single(entry.second);
  }
  GemmSpec automatic = good;
  automatic.dataflow = kDfAuto;
  b.single(b.sb.gemm(automatic, 0x4740));
}

// ============================================================================
// List
// ============================================================================

const std::vector<TestCase>& gather_tests() {
  static const std::vector<TestCase> tests = {
      {"gather_perf_dual", test_gather_perf_dual, 150, 60, Group::kDual},
      {"gather_shapes", test_gather_shapes, 150, 60, Group::kBoth},
      {"gather_slverr_slice", test_gather_slverr_slice, 150, 60, Group::kBoth},
      {"gather_abort_in_flight", test_gather_abort_in_flight, 150, 60, Group::kBoth},
      {"gather_engine_reset", test_gather_engine_reset, 150, 60, Group::kBoth},
      {"gather_after_subset_reduce", test_gather_after_subset_reduce, 150, 60, Group::kBoth},
      {"gather_backpressure", test_gather_backpressure, 150, 60, Group::kBoth, Traffic::kBackpressure},
      {"gather_legality", test_gather_legality, 150, 60, Group::kBoth},
      {"gather_chain", test_gather_chain, 150, 60, Group::kBoth},
      {"gather_weight_err", test_gather_weight_err, 150, 60, Group::kBoth},
  };
  return tests;
}
