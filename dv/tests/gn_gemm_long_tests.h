// ============================================================================
// gn_gemm_long_tests.h : K tiles, chunked loads and POLICY 0 table
// ============================================================================

// Included by gn_top_tests.cpp after the gather tests, inside the same
// anonymous namespace. Every test turns on the model features it exercises,
// so it fails on a build without them.

// ============================================================================
// Helpers
// ============================================================================

void use_features(Bench& b, const char* list) {
  Config      flags = b.model.config();
  std::string unknown;
  if (!set_features(flags, list, &unknown)) {
    throw std::invalid_argument("unknown model feature " + unknown);
  }
  b.model.set_features(flags);
}

// One command on an idle block. The test watchdog and the drain budget are
// moved past its bound, because a long GEMM outlasts both defaults.
void run_long(Bench& b, const CmdSlot& slot, const char* label) {
  const uint64_t bound = b.model.cycle_bound(slot);
  b.hw.set_watchdog(4 * bound + kTestWatchdog);
  b.sb.stage(slot);
  b.sb.doorbell();
  b.sb.drain(1, 3 * bound + kDrainBudget);
  const uint64_t taken = b.sb.measured.empty() ? 0 : b.sb.measured.back();
  std::printf("%s: %llu cycles, bound %llu\n", label, static_cast<unsigned long long>(taken),
              static_cast<unsigned long long>(bound));
  std::fflush(stdout);
}

void expect_status(Bench& b, uint8_t status, const std::string& label) {
  const bool seen = !b.sb.outcomes.empty() && b.sb.outcomes.back().record.status == status;
  b.sb.check(seen, label + ": the model gives status " + std::to_string(status));
}

// Steps of the PU in the MAC counter against the count of the shape.
void check_macs(Bench& b, unsigned pu, uint64_t steps, const std::string& label) {
  const unsigned dim = b.model.config().array_dim;
  const uint64_t got = read_counter(b, perf_macs(pu));
  b.sb.check(got == steps * dim * dim,
             label + ": MAC counter " + std::to_string(got) + ", expected " + std::to_string(steps * dim * dim));
}

// ============================================================================
// IS across K tiles
// ============================================================================

// DATAFLOW 2 at M = 8 (8x128): K of C + 1, whose last K tile holds one column
// in one panel, and K of 2C with the bound of the test plan.
void test_is_k_tiles_m8(Bench& b) {
  use_features(b, "k_tiles");
  run_long(b, b.sb.gemm(spec(8, 129, 100, kInt8, kOutFp32, 1, kDfIs), 0x5000), "is_k_tiles_m8 K=129 N=100");
  run_long(b, b.sb.gemm(spec(8, 256, 512, kInt8, kOutFp32, 1, kDfIs), 0x5001), "is_k_tiles_m8 K=256 N=512");
  const uint64_t bound = b.sb.outcomes.empty() ? 0 : b.sb.outcomes.back().bound;
  b.sb.check(bound == 1768, "bound of IS M = 8, K = 256, Ns = 512 is 1,768, got " + std::to_string(bound));
  check_macs(b, 0, 2 * 100 + 2 * 512, "two K tiles of Ns steps each");
}

// The 16x64 and 32x32 shapes with ragged K and N: a last K tile of one panel
// and a narrow last output tile (16x64), C + 1 in 32x32, and the automatic
// rule picking IS with K > C at M = 32. One command per PU.
void test_is_k_tiles_shapes(Bench& b) {
  use_features(b, "k_tiles");
  GemmSpec s      = spec(16, 80, 203, kFp8, kOutBf16, 1, kDfIs);
  s.residual      = true;
  s.residual_bf16 = true;
  run_long(b, b.sb.gemm(s, 0x5010), "is_k_tiles_shapes M=16 K=80 N=203");
  run_long(b, b.sb.gemm(spec(32, 33, 64, kInt8, kOutInt8, 2, kDfIs), 0x5011), "is_k_tiles_shapes M=32 K=33 N=64");
  const CmdSlot  rule = b.sb.gemm(spec(32, 100, 203, kFp8, kOutFp32, 1), 0x5012);
  const GemmPlan plan = plan_gemm(b.model.config(), rule);
  b.sb.check(!plan.items.empty() && plan.items[0].dataflow == kDfIs, "the rule gives IS for M = 32, K = 100, N = 203");
  run_long(b, rule, "is_k_tiles_shapes M=32 K=100 N=203 automatic");
  s          = spec(32, 200, 200, kInt8, kOutFp32, 2, kDfIs);
  s.residual = true;
  run_long(b, b.sb.gemm(s, 0x5013), "is_k_tiles_shapes M=32 K=200 N=200");
  check_macs(b, 0, 2 * 203 + 4 * 203, "PU 0 steps");
  check_macs(b, 1, 2 * 64 + 7 * 200, "PU 1 steps");
}

// K = 4,096 at M = 8 is the longest K that needs no chunks at that M.
void test_is_k_tiles_k4096(Bench& b) {
  use_features(b, "k_tiles");
  run_long(b, b.sb.gemm(spec(8, 4096, 128, kInt8, kOutBf16, 1, kDfIs), 0x5020), "is_k_tiles_k4096 M=8 N=128");
  run_long(b, b.sb.gemm(spec(5, 4000, 150, kFp8, kOutFp32, 2, kDfIs), 0x5021), "is_k_tiles_k4096 M=5 K=4000 N=150");
  check_macs(b, 0, 32 * 128, "PU 0 steps");
  check_macs(b, 1, 32 * 150, "PU 1 steps");
}

// DATAFLOW 0 with K above 4D gives OS (first row of the rule), at K = 4D + 8
// and M = 8, where the other rows would give IS, and at M = 32.
void test_dataflow_rule_k_over_4d(Bench& b) {
  use_features(b, "k_tiles");
  const CmdSlot  narrow = b.sb.gemm(spec(8, 136, 4096, kFp8, kOutFp32, 1), 0x5031);
  const GemmPlan plan   = plan_gemm(b.model.config(), narrow);
  b.sb.check(!plan.items.empty() && plan.items[0].dataflow == kDfOs, "K = 136, N = 4096 resolves to OS");
  run_long(b, narrow, "dataflow_rule_k_over_4d M=8 K=136 N=4096");
  const CmdSlot  square = b.sb.gemm(spec(32, 160, 256, kInt8, kOutBf16, 2), 0x5032);
  const GemmPlan second = plan_gemm(b.model.config(), square);
  b.sb.check(!second.items.empty() && second.items[0].dataflow == kDfOs, "K = 160, N = 256 resolves to OS");
  run_long(b, square, "dataflow_rule_k_over_4d M=32 K=160 N=256");
}

// The example of the specification, M = 32, K = 256, N = 4096, which the rule
// gives OS with a bound of 33,672 cycles.
void test_dataflow_rule_example(Bench& b) {
  use_features(b, "k_tiles");
  const CmdSlot  wide = b.sb.gemm(spec(32, 256, 4096, kInt8, kOutFp32, 1), 0x5030);
  const GemmPlan plan = plan_gemm(b.model.config(), wide);
  b.sb.check(!plan.items.empty() && plan.items[0].dataflow == kDfOs, "K = 256 at M = 32 resolves to OS");
  run_long(b, wide, "dataflow_rule_example M=32 K=256 N=4096");
  const uint64_t bound = b.sb.outcomes.empty() ? 0 : b.sb.outcomes.back().bound;
  b.sb.check(bound == 33672, "bound 33,672, got " + std::to_string(bound));
}

// ============================================================================
// Chunked activation loads
// ============================================================================

// A last chunk of one column at M = 8 (8x128) and M = 32 (32x32).
void test_chunked_os_short(Bench& b) {
  use_features(b, "chunked_loads");
  run_long(b, b.sb.gemm(spec(8, 8193, 128, kInt8, kOutBf16, 1, kDfOs), 0x5100), "chunked_os_short M=8 K=8193 N=128");
  GemmSpec s = spec(32, 2049, 64, kFp8, kOutFp32, 2, kDfOs);
  s.residual = true;
  run_long(b, b.sb.gemm(s, 0x5101), "chunked_os_short M=32 K=2049 N=64");
}

// A chunked OS-S command over both PUs.
void test_chunked_os_s_dual(Bench& b) {
  use_features(b, "chunked_loads");
  GemmSpec s = spec(8, 8256, 256, kInt8, kOutInt8, 3, kDfOs);
  s.policy   = kPolOsS;
  run_long(b, b.sb.gemm(s, 0x5102), "chunked_os_s_dual M=8 K=8256 N=256");
}

// Five output tiles at M = 32 (32x32) make two groups, each reading X once.
void test_chunked_groups_short(Bench& b) {
  use_features(b, "chunked_loads");
  const CmdSlot     slot  = b.sb.gemm(spec(32, 2112, 160, kInt8, kOutBf16, 1, kDfOs), 0x5110);
  const GemmPlan    plan  = plan_gemm(b.model.config(), slot);
  const ReadRegions reads = gemm_reads(decode_gemm(slot), b.model.config().array_dim, plan, plan.items.at(0));
  b.sb.check(reads.x_reads == 2, "two tile groups");
  run_long(b, slot, "chunked_groups_short M=32 K=2112 N=160");
}

// Chunked IS in 16x64: three chunks of 2,048, 2,048 and 1 columns, 65 K tiles.
void test_chunked_is_short(Bench& b) {
  use_features(b, "k_tiles,chunked_loads");
  run_long(b, b.sb.gemm(spec(16, 4097, 64, kFp8, kOutBf16, 1, kDfIs), 0x5120), "chunked_is_short M=16 K=4097 N=64");
  check_macs(b, 0, 65 * 64, "65 K tiles of 64 steps");
}

void test_chunked_os_m8_k16384(Bench& b) {
  use_features(b, "chunked_loads");
  run_long(b, b.sb.gemm(spec(8, 16384, 256, kInt8, kOutFp32, 1, kDfOs), 0x5130), "chunked_os_m8_k16384 INT8");
  const uint64_t bound = b.sb.outcomes.empty() ? 0 : b.sb.outcomes.back().bound;
  b.sb.check(bound == 35090, "bound 35,090, got " + std::to_string(bound));
  run_long(b, b.sb.gemm(spec(8, 16384, 256, kFp8, kOutBf16, 2, kDfOs), 0x5131), "chunked_os_m8_k16384 FP8");
}

void test_chunked_os_m32_k4096(Bench& b) {
  use_features(b, "chunked_loads");
  run_long(b, b.sb.gemm(spec(32, 4096, 128, kInt8, kOutFp32, 1, kDfOs), 0x5140), "chunked_os_m32_k4096");
  const uint64_t bound = b.sb.outcomes.empty() ? 0 : b.sb.outcomes.back().bound;
  b.sb.check(bound == 18702, "bound 18,702, got " + std::to_string(bound));
}

// M = 5 takes chunks of 6,528 columns, so K = 13,057 ends in a chunk of one
// column.
void test_chunked_os_m5(Bench& b) {
  use_features(b, "chunked_loads");
  GemmSpec s = spec(5, 13057, 96, kFp8, kOutFp8, 1, kDfOs);
  s.residual = true;
  run_long(b, b.sb.gemm(s, 0x5145), "chunked_os_m5 K=13057 N=96");
}

void test_chunked_groups(Bench& b) {
  use_features(b, "chunked_loads");
  run_long(b, b.sb.gemm(spec(8, 16384, 520, kInt8, kOutFp32, 1, kDfOs), 0x5150), "chunked_groups M=8 K=16384 N=520");
  const uint64_t bound = b.sb.outcomes.empty() ? 0 : b.sb.outcomes.back().bound;
  b.sb.check(bound == 86003, "bound 86,003, got " + std::to_string(bound));
}

// DATAFLOW 2 at the longest K, M = 8 and 32, chunked and across K tiles.
void test_is_long_k(Bench& b) {
  use_features(b, "k_tiles,chunked_loads");
  run_long(b, b.sb.gemm(spec(8, 16384, 128, kInt8, kOutBf16, 1, kDfIs), 0x5160), "is_long_k M=8 K=16384 N=128");
  run_long(b, b.sb.gemm(spec(32, 4096, 64, kInt8, kOutFp32, 2, kDfIs), 0x5161), "is_long_k M=32 K=4096 N=64");
  run_long(b, b.sb.gemm(spec(32, 16384, 128, kFp8, kOutFp32, 1, kDfIs), 0x5162), "is_long_k M=32 K=16384 N=128");
  const uint64_t bound = b.sb.outcomes.empty() ? 0 : b.sb.outcomes.back().bound;
  b.sb.check(bound == 269686, "bound 269,686, got " + std::to_string(bound));
}

// ============================================================================
// Exactness limit
// ============================================================================

// Every X byte is x_code and every weight of an even column w_even, of an odd
// column w_odd, with scales of 1.0, so each sum is K times one product.
CmdSlot uniform_operands(Bench& b, const GemmSpec& s, uint64_t tag, uint8_t x_code, uint8_t w_even,
                         uint8_t w_odd) {
  const unsigned dim  = b.model.config().array_dim;
  CmdSlot        slot = b.sb.gemm(s, tag);
  GemmArgs       args = decode_gemm(slot);
  args.x_scale        = float_bits(1.0f);
  slot                = encode_gemm(decode_header(slot), args);
  const uint8_t dataflow = resolve_dataflow(dim, s.dataflow, s.k, s.n, b.model.config().k_tiles);
  std::vector<uint8_t> w(uint64_t{s.k} * s.n);
  for (uint32_t k = 0; k < s.k; ++k) {
    for (uint32_t n = 0; n < s.n; ++n) {
      w[uint64_t{k} * s.n + n] = n % 2 == 0 ? w_even : w_odd;
    }
  }
  for (unsigned pu = 0; pu < b.model.config().num_pu; ++pu) {
    if (((s.pu_mask >> pu) & 1u) == 0) {
      continue;
    }
    for (SparseMemory* memory : {&b.hw.memory[pu], &b.model.hbm[pu]}) {
      for (uint32_t m = 0; m < s.m; ++m) {
        memory->write_block(args.x_addr + uint64_t{m} * args.x_stride, std::vector<uint8_t>(s.k, x_code));
      }
      store_weights(*memory, args.w_addr, dim, dataflow, s.k, s.n, w);
      for (uint32_t n = 0; n < s.n; ++n) {
        memory->write_u32(args.ws_addr + 4ull * n, float_bits(1.0f));
      }
    }
  }
  return slot;
}

// The FP32 outputs of PU pu against the exact sums, independent of the model.
void check_uniform_result(Bench& b, const CmdSlot& slot, unsigned pu, double even, double odd,
                          const std::string& label) {
  const GemmArgs args   = decode_gemm(slot);
  unsigned       misses = 0;
  for (uint32_t m = 0; m < args.m; ++m) {
    for (uint32_t n = 0; n < args.n; ++n) {
      const float got = bits_float(b.hw.memory[pu].read_u32(args.y_addr + uint64_t{m} * args.y_stride + 4ull * n));
      misses += static_cast<double>(got) == (n % 2 == 0 ? even : odd) ? 0 : 1;
    }
  }
  b.sb.check(misses == 0, label + ": " + std::to_string(misses) + " outputs differ from the exact sum");
}

// Every FP8 product at 448 x 448 of one sign, and the INT8 extremes, at
// K = 16,384, M = 8 and 32, OS and IS.
void test_exactness_limit(Bench& b) {
  use_features(b, "k_tiles,chunked_loads");
  constexpr double kFp8Sum  = 3288334336.0;
  constexpr double kInt8Max = 268435456.0;
  constexpr double kInt8Min = -266338304.0;

  CmdSlot slot = uniform_operands(b, spec(8, 16384, 64, kFp8, kOutFp32, 1, kDfOs), 0x5200, 0x7E, 0x7E, 0xFE);
  run_long(b, slot, "exactness_limit FP8 OS M=8");
  check_uniform_result(b, slot, 0, kFp8Sum, -kFp8Sum, "FP8 OS M = 8");

  slot = uniform_operands(b, spec(8, 16384, 64, kInt8, kOutFp32, 2, kDfIs), 0x5201, 0x80, 0x80, 0x7F);
  run_long(b, slot, "exactness_limit INT8 IS M=8");
  check_uniform_result(b, slot, 1, kInt8Max, kInt8Min, "INT8 IS M = 8");

  slot = uniform_operands(b, spec(32, 16384, 32, kInt8, kOutFp32, 1, kDfOs), 0x5202, 0x80, 0x80, 0x7F);
  run_long(b, slot, "exactness_limit INT8 OS M=32");
  check_uniform_result(b, slot, 0, kInt8Max, kInt8Min, "INT8 OS M = 32");

  slot = uniform_operands(b, spec(32, 16384, 32, kFp8, kOutFp32, 2, kDfIs), 0x5203, 0xFE, 0x7E, 0xFE);
  run_long(b, slot, "exactness_limit FP8 IS M=32");
  check_uniform_result(b, slot, 1, -kFp8Sum, kFp8Sum, "FP8 IS M = 32");
}

// ============================================================================
// Errors, engine reset and backpressure
// ============================================================================

// One command that gets an error response on the burst holding address.
// The halt is drained, the error log checked and cleared, and a clean GEMM
// follows on the same PU.
void long_error(Bench& b, const CmdSlot& target, unsigned pu, uint64_t address, uint8_t resp, bool weight,
                const GemmSpec& clean, uint64_t clean_tag, const std::string& label) {
  const uint64_t bound = b.model.cycle_bound(target);
  b.hw.set_watchdog(4 * bound + kTestWatchdog);
  b.sb.stage(target, false);
  b.sb.stage(plain(kOpNop, clean_tag + 1), false);
  PortFault fault;
  fault.armed   = true;
  fault.pu      = pu;
  fault.resp    = resp;
  fault.address = address;
  b.hw.faults   = {fault};
  b.sb.doorbell();

  // A target that retires before its burst is issued ends the wait.
  const uint64_t end = b.hw.cycle() + 2 * bound + kDrainBudget;
  while (!b.hw.faults[0].hit && b.hw.cycle() < end && b.sb.cpl_tail_now() == b.model.cpl_tail) {
    b.hw.run(100);
  }
  const PortFault& seen = b.hw.faults[0];
  b.sb.check(seen.hit, label + ": the failing burst was issued");
  if (!seen.hit) {
    b.sb.drain(static_cast<unsigned>(b.sb.queue.size()), kDrainBudget);
    b.hw.faults.clear();
    return;
  }
  b.sb.check(weight == (seen.hit_id == 0), label + ": the failing burst is of the expected class");
  b.model.faults.push_back(HbmFault{pu, seen.address, resp == 2 ? kErrRdSlverr : kErrRdDecerr, seen.hit_addr});
  b.sb.drain_halted(2 * bound + kDrainBudget);
  b.sb.check_error_log();
  b.sb.check(b.hw.quiet_ports(), label + ": the stopped item drained its AXI transactions");
  b.sb.clear_error();
  b.sb.drain(static_cast<unsigned>(b.sb.queue.size()), kDrainBudget);
  b.hw.apb_write(kRegIrqStatus, kIrqErrorBit);
  b.model.write_irq_status(kIrqErrorBit);
  b.hw.faults.clear();
  run_long(b, b.sb.gemm(clean, clean_tag), (label + ", clean GEMM after it").c_str());
}

// An engine reset once PU 0 has taken the given number of R beats of the
// item, then the reset checks. Returns false when the item was not running.
bool engine_reset_mid_item(Bench& b, const CmdSlot& slot, uint64_t beats, const std::string& label) {
  b.hw.set_watchdog(kTestWatchdog);
  b.sb.stage(slot, false);
  b.sb.doorbell();
  const uint64_t beats_before = b.hw.r_beats[0];
  const uint64_t end          = b.hw.cycle() + kDrainBudget;
  while (b.hw.r_beats[0] < beats_before + beats && b.hw.cycle() < end && b.sb.cpl_tail_now() == b.model.cpl_tail) {
    b.hw.run(50);
  }
  const bool running = b.hw.r_beats[0] >= beats_before + beats && b.sb.cpl_tail_now() == b.model.cpl_tail;
  b.sb.check(running, label + ": the item was running, without a record, before the engine reset");
  if (!running) {
    b.sb.drain(static_cast<unsigned>(b.sb.queue.size()), kDrainBudget);
    return false;
  }
  b.hw.apb_write(kRegCtrl, kCtrlEnable | kCtrlEngReset);
  uint64_t waited = 0;
  while ((b.hw.apb_read(kRegCtrl) & kCtrlEngReset) != 0) {
    if (++waited > kDrainBudget) {
      b.sb.check(false, label + ": engine reset never completed");
      return false;
    }
  }
  for (const Submitted& entry : b.sb.queue) {
    b.model.cancel(entry.slot);
  }
  b.sb.queue.clear();
  b.model.engine_reset(b.sb.cmd_tail);
  b.sb.check(b.hw.apb_read(kRegCmdHead) == b.sb.cmd_tail, label + ": CMD_HEAD at the tail after the engine reset");
  b.sb.check(b.hw.quiet_ports(), label + ": the cancelled item drained its AXI transactions");
  return true;
}

// A read error in the second pass of an IS item and an engine reset in a
// K-tiled item, each followed by GEMMs that must pass.
void test_is_k_tiles_errors(Bench& b) {
  use_features(b, "k_tiles");
  b.sb.irregular     = true;
  const unsigned dim = b.model.config().array_dim;

  // K tile 1 of output tile 0: panel 5 of 8, column 64
  const CmdSlot  slot = b.sb.gemm(spec(8, 256, 512, kInt8, kOutFp32, 1, kDfIs), 0x5300);
  const GemmArgs args = decode_gemm(slot);
  long_error(b, slot, 0, args.w_addr + 5ull * 512 * dim + 64ull * dim, 2, true,
             spec(8, 129, 100, kInt8, kOutBf16, 1, kDfIs), 0x5302, "SLVERR in the second K tile");

  if (engine_reset_mid_item(b, b.sb.gemm(spec(8, 4096, 128, kInt8, kOutFp32, 1, kDfIs), 0x5304), 2000,
                            "K-tiled item")) {
    run_long(b, b.sb.gemm(spec(16, 80, 203, kInt8, kOutFp32, 1, kDfIs), 0x5306), "K-tiled GEMM after the engine reset");
    run_long(b, b.sb.gemm(spec(8, 96, 48, kInt8, kOutInt8, 1), 0x5307), "GEMM after the engine reset");
  }
}

// A read error on the chunk 2 read of X and on a weight burst of the segment
// of chunk 1, and an engine reset in a chunked item, each followed by GEMMs
// that must pass. The shapes are short, because the test runs in CI.
void test_chunked_errors(Bench& b) {
  use_features(b, "k_tiles,chunked_loads");
  b.sb.irregular     = true;
  const unsigned dim = b.model.config().array_dim;

  // OS, M = 32, K = 2049: chunk 2 holds column 2048 of every row
  CmdSlot  slot = b.sb.gemm(spec(32, 2049, 64, kInt8, kOutFp32, 2, kDfOs), 0x5310);
  GemmArgs args = decode_gemm(slot);
  long_error(b, slot, 1, args.x_addr + 3ull * args.x_stride + 2048, 3, false,
             spec(8, 96, 48, kFp8, kOutBf16, 2), 0x5312, "DECERR on chunk 2 of X");

  // the same shape, weight row 1500 of panel 1, in the segment of chunk 1
  slot = b.sb.gemm(spec(32, 2049, 64, kInt8, kOutFp32, 1, kDfOs), 0x5320);
  args = decode_gemm(slot);
  long_error(b, slot, 0, args.w_addr + 1ull * round_up(2049, 8) * dim + 1500ull * dim, 2, true,
             spec(8, 96, 48, kInt8, kOutInt8, 1), 0x5322, "SLVERR on a weight burst of chunk 1");

  if (engine_reset_mid_item(b, b.sb.gemm(spec(32, 2049, 64, kFp8, kOutFp32, 1, kDfOs), 0x5330), 1000,
                            "chunked item")) {
    run_long(b, b.sb.gemm(spec(32, 2049, 64, kInt8, kOutBf16, 1, kDfOs), 0x5333), "chunked GEMM after the engine reset");
    run_long(b, b.sb.gemm(spec(8, 96, 48, kInt8, kOutInt8, 1), 0x5334), "GEMM after the engine reset");
  }
}

// K tiles under HBM backpressure, with every stall kind applied.
void test_is_k_tiles_backpressure(Bench& b) {
  use_features(b, "k_tiles");
  run_long(b, b.sb.gemm(spec(8, 129, 100, kInt8, kOutBf16, 1, kDfIs), 0x5400), "backpressure IS M=8 K=129");
  run_long(b, b.sb.gemm(spec(16, 80, 203, kFp8, kOutFp32, 2, kDfIs), 0x5401), "backpressure IS M=16 K=80");
  check_stalls(b);
}

// Chunked OS and IS under HBM backpressure, with every stall kind applied.
void test_chunked_backpressure(Bench& b) {
  use_features(b, "k_tiles,chunked_loads");
  run_long(b, b.sb.gemm(spec(32, 2049, 64, kFp8, kOutFp32, 2, kDfOs), 0x5402), "backpressure OS M=32 K=2049");
  run_long(b, b.sb.gemm(spec(32, 2049, 32, kInt8, kOutInt8, 1, kDfIs), 0x5403), "backpressure chunked IS M=32");
  check_stalls(b);
}

// A read latency of 200 with reordering, while a chunk load waits for its
// half behind a full weight FIFO.
void test_chunked_latency_200(Bench& b) {
  use_features(b, "k_tiles,chunked_loads");
  run_long(b, b.sb.gemm(spec(8, 8193, 256, kInt8, kOutBf16, 1, kDfOs), 0x5500), "latency 200 OS M=8 K=8193 N=256");
  b.sb.check(b.hw.weight_stalls(0) > 0, "RREADY held on a weight beat of PU 0");
  run_long(b, b.sb.gemm(spec(16, 4097, 64, kInt8, kOutFp32, 2, kDfIs), 0x5501), "latency 200 IS M=16 K=4097");
}

// ============================================================================
// POLICY 0 table, ROOT and MOE legality
// ============================================================================

CmdSlot rooted(const CmdSlot& slot, unsigned root) {
  CmdSlot copy = slot;
  set_gemm_root(copy, root);
  return copy;
}

// A record of FAILED that the model did not give halts the block alone. The
// halt is cleared and the error record dropped, so that the later cases of a
// failing test still run.
void clear_unexpected_halt(Bench& b) {
  if (b.sb.records.empty() || b.sb.records.back().status != kStatusFailed || b.model.err_halt) {
    return;
  }
  b.hw.apb_write(kRegErrPop, 1);
  b.hw.apb_write(kRegCtrl, kCtrlEnable | kCtrlClearError);
  b.hw.apb_write(kRegIrqStatus, kIrqErrorBit);
}

// An illegal command halts the ring. Its record and error record are
// checked, and the error is cleared.
void expect_illegal(Bench& b, const CmdSlot& slot, const std::string& label) {
  b.single(slot);
  const bool failed = !b.sb.outcomes.empty() && b.sb.outcomes.back().record.status == kStatusFailed &&
                      b.sb.outcomes.back().record.err_code == kErrIllegalCmd;
  b.sb.check(failed, label + ": the model gives FAILED with ILLEGAL_CMD");
  b.sb.check_error_log();
  b.sb.clear_error();
  b.hw.apb_write(kRegIrqStatus, kIrqErrorBit);
  b.model.write_irq_status(kIrqErrorBit);
}

void expect_run(Bench& b, const CmdSlot& slot, uint8_t status, const std::string& label) {
  b.single(slot);
  expect_status(b, status, label);
  clear_unexpected_halt(b);
}

CmdSlot with_x_stride(const CmdSlot& slot, uint32_t stride) {
  CmdSlot copy  = slot;
  copy.words[10] = (copy.words[10] & ~0xFFFFFFFFull) | stride;
  return copy;
}

// Two PUs form a grid of 1 x 2, so rows 5 and 6 take every shape that rows 3
// and 4 leave, and row 7 cannot be reached. OS-ST and IS-ST both complete
// UNSUPPORTED, so an X_STRIDE of half of K tells them apart: it is too short
// for OS-ST, which keeps K whole on a single mesh row.
void test_policy_table_dual(Bench& b) {
  use_features(b, "policy_table");
  expect_run(b, rooted(b.sb.gemm(spec(8, 64, 40, kInt8, kOutFp32, 2), 0x5600), 1), kStatusOk, "row 1 on PU 1, ROOT 1");
  expect_run(b, rooted(b.sb.gemm(spec(8, 64, 40, kInt8, kOutBf16, 1), 0x5601), 1), kStatusOk,
             "row 1 on PU 0, ROOT 1 outside PU_MASK");
  expect_run(b, b.sb.gemm(spec(8, 256, 64, kInt8, kOutBf16, 3), 0x5602), kStatusOk, "row 3, OS-S");
  expect_run(b, rooted(b.sb.gemm(spec(4, 300, 130, kFp8, kOutFp32, 3), 0x5603), 1), kStatusOk, "row 3 with ROOT 1");
  expect_run(b, b.sb.gemm(spec(8, 512, 65, kInt8, kOutFp32, 3), 0x5604), kStatusUnsupported, "row 4, IS-S");
  expect_run(b, rooted(b.sb.gemm(spec(8, 100, 131, kInt8, kOutFp32, 3), 0x5605), 1), kStatusUnsupported,
             "row 5, OS-ST");
  expect_run(b, b.sb.gemm(spec(8, 100, 65, kInt8, kOutFp32, 3), 0x5606), kStatusUnsupported, "row 6, IS-ST");
  expect_run(b, with_x_stride(b.sb.gemm(spec(8, 100, 65, kInt8, kOutFp32, 3), 0x560E), 64), kStatusUnsupported,
             "row 6 with X_STRIDE of half of K");
  expect_illegal(b, with_x_stride(rooted(b.sb.gemm(spec(8, 100, 131, kInt8, kOutFp32, 3), 0x560F), 1), 64),
                 "row 5 with X_STRIDE of half of K");
  GemmSpec big = spec(32, 4096, 64, kInt8, kOutFp32, 3);
  expect_run(b, b.sb.gemm(big, 0x5607), kStatusUnsupported, "row 4 for X above one PU, N even");
  expect_illegal(b, b.sb.gemm(spec(4, 1, 1, kInt8, kOutFp32, 3), 0x5608), "N = 1 and K = 1 meet no row");
  expect_illegal(b, rooted(b.sb.gemm(spec(8, 64, 40, kInt8, kOutFp32, 1), 0x5609), 2), "ROOT at num_pu");
  GemmSpec os_s = spec(8, 64, 64, kInt8, kOutFp32, 3);
  os_s.policy   = kPolOsS;
  expect_illegal(b, rooted(b.sb.gemm(os_s, 0x560A), 1), "ROOT with POLICY 2");
  GemmSpec is_s = spec(8, 64, 64, kInt8, kOutFp32, 3);
  is_s.policy   = kPolIsS;
  expect_run(b, rooted(b.sb.gemm(is_s, 0x560B), 1), kStatusUnsupported, "POLICY 3 with ROOT 1");
  is_s.pu_mask = 1;
  expect_illegal(b, b.sb.gemm(is_s, 0x560C), "POLICY 3 on one PU");
  expect_run(b, b.sb.gemm(spec(8, 96, 48, kInt8, kOutInt8, 3), 0x560D), kStatusOk, "OS-S after the illegal forms");
}

// Masks of 3, 5, 7, 13 and 16 PUs on the 4x4 mesh, the grids 1x3, 2x2 and
// 4x4 and the mask 0x0421, which is not a grid.
void test_policy_table_full(Bench& b) {
  use_features(b, "policy_table");
  struct Case {
    uint16_t    mask;
    uint32_t    m;
    uint32_t    k;
    uint32_t    n;
    unsigned    root;
    uint8_t     status;
    const char* label;
  };
  const Case cases[] = {
      {0x0007, 8, 256, 96, 0, kStatusOk, "1x3 grid, row 3"},
      {0x0007, 1, 4096, 100, 0, kStatusUnsupported, "1x3 grid, row 4"},
      {0x0007, 1, 64, 100, 5, kStatusUnsupported, "1x3 grid, ROOT outside, row 5"},
      {0x0033, 1, 64, 30, 5, kStatusUnsupported, "2x2 grid, row 6"},
      {0x0033, 4, 128, 64, 0, kStatusOk, "2x2 grid, row 3"},
      {0xFFFF, 1, 100, 4100, 0, kStatusUnsupported, "4x4 grid, row 5"},
      {0xFFFF, 2, 64, 512, 3, kStatusOk, "4x4 grid, row 3"},
      {0x0421, 1, 64, 100, 0, kStatusUnsupported, "0x0421, row 7"},
      {0x0421, 8, 64, 96, 10, kStatusOk, "0x0421, row 3"},
      {0x001F, 1, 100, 101, 4, kStatusUnsupported, "5 PUs, row 7"},
      {0x001F, 3, 100, 160, 0, kStatusOk, "5 PUs, row 3"},
      {0x007F, 1, 7000, 100, 6, kStatusUnsupported, "7 PUs, row 4"},
      {0x1FFF, 1, 208, 104, 0, kStatusOk, "13 PUs, row 3"},
  };
  uint64_t tag = 0x5700;
  for (const Case& entry : cases) {
    expect_run(b, rooted(b.sb.gemm(spec(entry.m, entry.k, entry.n, kInt8, kOutBf16, entry.mask), tag++), entry.root),
               entry.status, entry.label);
  }
  expect_illegal(b, rooted(b.sb.gemm(spec(1, 64, 100, kInt8, kOutFp32, 0x0421), tag++), 1),
                 "0x0421 with ROOT outside meets no row");
  expect_illegal(b, rooted(b.sb.gemm(spec(1, 2, 1, kInt8, kOutFp32, 0x0421), tag++), 0),
                 "0x0421 with K below P meets no row");
  expect_run(b, b.sb.gemm(spec(8, 96, 64, kInt8, kOutInt8, 0x0021), tag++), kStatusOk, "OS-S after them");
}

MoeArgs legal_moe(const Config& cfg) {
  MoeArgs args;
  args.tokens   = 2;
  args.experts  = 8;
  args.topk_k   = 2;
  args.gate_pu  = 1;
  args.dst_pu   = 0;
  args.hidden   = 128;
  args.ffn      = 256;
  args.g_addr   = 0x100000;
  args.x_addr   = 0x110000;
  args.w_addr   = 0x200000;
  args.s_addr   = 0x120000;
  args.y_addr   = 0x130000;
  args.t_addr   = 0x140000;
  args.g_stride = 64;
  args.x_stride = 128;
  args.y_stride = 512;
  args.e_stride = static_cast<uint32_t>(round_up(expert_layout(cfg.array_dim, args.hidden, args.ffn).size, 256));
  return args;
}

// A legal MOE body completes UNSUPPORTED, and each illegal form FAILED.
void test_moe_legality(Bench& b) {
  use_features(b, "moe_legality");
  const Config& cfg = b.model.config();
  Header        header;
  header.opcode  = kOpMoe;
  header.pu_mask = 3;
  header.tag     = 0x5800;
  expect_run(b, encode_moe(header, legal_moe(cfg)), kStatusUnsupported, "legal MOE");

  MoeArgs args = legal_moe(cfg);
  args.tokens  = 0;
  header.tag   = 0x5801;
  expect_illegal(b, encode_moe(header, args), "MOE with no tokens");
  args           = legal_moe(cfg);
  args.gate_pu   = 0;
  args.dst_pu    = 1;
  header.pu_mask = 1;
  header.tag     = 0x5802;
  expect_illegal(b, encode_moe(header, args), "MOE with DST_PU outside PU_MASK");
  args           = legal_moe(cfg);
  args.out_scale = float_bits(1.0f);
  header.pu_mask = 3;
  header.tag     = 0x5803;
  expect_illegal(b, encode_moe(header, args), "MOE with OUT_SCALE on FP32 output");
  args          = legal_moe(cfg);
  args.topk_k   = 9;
  header.tag    = 0x5804;
  expect_illegal(b, encode_moe(header, args), "MOE with TOPK_K above 8");
  args          = legal_moe(cfg);
  args.e_stride = 256;
  header.tag    = 0x5805;
  expect_illegal(b, encode_moe(header, args), "MOE with E_STRIDE below an expert block");
  header.policy = kPolOsS;
  header.tag    = 0x5806;
  expect_illegal(b, encode_moe(header, legal_moe(cfg)), "MOE with a nonzero POLICY");
  header.policy  = kPolAuto;
  header.pu_mask = 1;
  args           = legal_moe(cfg);
  args.gate_pu   = 0;
  header.tag     = 0x5807;
  expect_run(b, encode_moe(header, args), kStatusUnsupported, "legal MOE on one PU");
}

// ============================================================================
// Registration
// ============================================================================

const std::vector<TestCase>& long_gemm_tests() {
  static const std::vector<TestCase> tests = {
      {"is_k_tiles_m8", test_is_k_tiles_m8, 150, 60, Group::kDual},
      {"is_k_tiles_shapes", test_is_k_tiles_shapes, 150, 60, Group::kDual},
      {"is_k_tiles_k4096", test_is_k_tiles_k4096, 150, 60, Group::kDual},
      {"dataflow_rule_k_over_4d", test_dataflow_rule_k_over_4d, 150, 60, Group::kDual},
      {"dataflow_rule_example", test_dataflow_rule_example, 150, 60, Group::kDual},
      {"chunked_os_short", test_chunked_os_short, 150, 60, Group::kDual},
      {"chunked_os_s_dual", test_chunked_os_s_dual, 150, 60, Group::kDual},
      {"chunked_groups_short", test_chunked_groups_short, 150, 60, Group::kDual},
      {"chunked_is_short", test_chunked_is_short, 150, 60, Group::kDual},
      {"chunked_os_m8_k16384", test_chunked_os_m8_k16384, 150, 60, Group::kDual},
      {"chunked_os_m32_k4096", test_chunked_os_m32_k4096, 150, 60, Group::kDual},
      {"chunked_os_m5", test_chunked_os_m5, 150, 60, Group::kDual},
      {"chunked_groups", test_chunked_groups, 150, 60, Group::kDual},
      {"is_long_k", test_is_long_k, 150, 60, Group::kDual},
      {"exactness_limit", test_exactness_limit, 150, 60, Group::kDual},
      {"is_k_tiles_errors", test_is_k_tiles_errors, 150, 60, Group::kDual},
      {"is_k_tiles_backpressure", test_is_k_tiles_backpressure, 150, 60, Group::kDual, Traffic::kBackpressure},
      {"chunked_errors", test_chunked_errors, 150, 60, Group::kDual},
      {"chunked_backpressure", test_chunked_backpressure, 150, 60, Group::kDual, Traffic::kBackpressure},
      {"chunked_latency_200", test_chunked_latency_200, 200, 60, Group::kDual},
      {"policy_table_dual", test_policy_table_dual, 150, 60, Group::kDual},
      {"policy_table_full", test_policy_table_full, 150, 60, Group::kFull},
      {"moe_legality", test_moe_legality, 150, 60, Group::kDual},
  };
  return tests;
}
