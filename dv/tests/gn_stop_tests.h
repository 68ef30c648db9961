// ============================================================================
// gn_stop_tests.h : early stops, throttled K tiles, short-head KV entries
// ============================================================================

// Included by gn_top_tests.cpp inside its anonymous namespace, after the
// K-tile and VECTOR tests, whose helpers it uses.

// ============================================================================
// Watchdog expiry as an item starts
// ============================================================================

struct StartShape {
  uint32_t m;
  uint32_t k;
};

// One OS GEMM with a residual on one PU under WATCHDOG 4, so the expiry
// falls while the item loads its operands. Each expiry fails the GEMM with
// code 0x07 of PU 0xFF and aborts the NOP behind it, and the same shape then
// runs clean with the watchdog off.
void watchdog_at_start(Bench& b, const std::vector<StartShape>& shapes) {
  b.sb.irregular  = true;
  unsigned errors = 0;
  uint64_t tag    = 0x7800;
  for (const StartShape& shape : shapes) {
    if (b.sb.hung) {
      return;
    }
    b.hw.set_watchdog(kTestWatchdog);
    const unsigned pu = errors % 2;
    GemmSpec       g  = spec(shape.m, shape.k, 32, errors % 3 == 1 ? kFp8 : kInt8, kOutFp32, bit(pu), kDfOs);
    g.residual        = true;
    g.residual_bf16   = errors % 2 == 1;

    b.hw.apb_write(kRegWatchdog, 4);
    b.sb.stage(b.sb.gemm(g, tag), false);
    b.sb.stage(plain(kOpNop, tag + 1), false);
    b.model.watchdog_tags.push_back(tag);
    b.sb.doorbell();
    check_halt_and_recover(b, ++errors);
    b.sb.check(b.model.watchdog_tags.empty(), "M " + std::to_string(shape.m) + ", K " + std::to_string(shape.k) +
                                                   ": the GEMM retired with its watchdog record");

    b.hw.apb_write(kRegWatchdog, 0);
    b.single(b.sb.gemm(g, tag + 2));
    tag += 4;
  }
}

void test_watchdog_item_start(Bench& b) {
  watchdog_at_start(b, {{1, 32}, {8, 128}});
}

void test_watchdog_item_start_sweep(Bench& b) {
  std::vector<StartShape> shapes;
  for (uint32_t m = 1; m <= 8; ++m) {
    for (uint32_t k = 32; k <= 128; k += 32) {
      shapes.push_back({m, k});
    }
  }
  watchdog_at_start(b, shapes);
}

// ============================================================================
// Stops inside an IS item across K tiles
// ============================================================================

// M 2 (8x128, C = 128), K 152 over two K tiles, N 64, FP8
GemmSpec k_tiled_spec(uint64_t tag) {
  return spec(2, 152, 64, kFp8, (tag % 2) != 0 ? kOutBf16 : kOutFp32, 1, kDfIs);
}

// Cancels the IS item by the watchdog (WATCHDOG = point) and by CTRL.ENG_RESET
// written point cycles after the doorbell, each followed by the same GEMM
// run clean.
void cancel_k_tiles(Bench& b, unsigned first, unsigned last, unsigned step) {
  use_features(b, "k_tiles");
  b.sb.irregular  = true;
  unsigned errors = 0;
  uint64_t tag    = 0x7900;

  // clean run, whose time shows where the points fall
  b.single(b.sb.gemm(k_tiled_spec(tag), tag));
  ++tag;
  const uint64_t clean = b.sb.measured.empty() ? 0 : b.sb.measured.back();
  std::printf("clean IS GEMM M 2, K 152, N 64: %llu cycles from doorbell to record\n",
              static_cast<unsigned long long>(clean));
  b.sb.check(clean > last + 100, "the clean run outlasts the last cancel point by 100 cycles");

  for (unsigned point = first; point <= last && !b.sb.hung; point += step) {
    const std::string at = "point " + std::to_string(point);
    b.hw.set_watchdog(kTestWatchdog);
    std::printf("%s: watchdog run from cycle %llu\n", at.c_str(), static_cast<unsigned long long>(b.hw.cycle()));

    // watchdog
    b.hw.apb_write(kRegWatchdog, point);
    b.sb.stage(b.sb.gemm(k_tiled_spec(tag), tag), false);
    b.sb.stage(plain(kOpNop, tag + 1), false);
    b.model.watchdog_tags.push_back(tag);
    b.sb.doorbell();
    check_halt_and_recover(b, ++errors);
    b.sb.check(b.model.watchdog_tags.empty(), at + ": the GEMM retired with its watchdog record");
    b.hw.apb_write(kRegWatchdog, 0);
    b.single(b.sb.gemm(k_tiled_spec(tag + 2), tag + 2));

    // engine reset
    std::printf("%s: engine reset run from cycle %llu\n", at.c_str(), static_cast<unsigned long long>(b.hw.cycle()));
    b.sb.stage(b.sb.gemm(k_tiled_spec(tag + 3), tag + 3), false);
    b.sb.doorbell();
    b.hw.run(point);
    b.hw.apb_write(kRegCtrl, kCtrlEnable | kCtrlEngReset);
    uint64_t waited = 0;
    while ((b.hw.apb_read(kRegCtrl) & kCtrlEngReset) != 0) {
      if (++waited > kDrainBudget) {
        b.sb.check(false, at + ": engine reset never completed");
        return;
      }
    }
    b.sb.check(b.sb.cpl_tail_now() == b.model.cpl_tail, at + ": no record for the cancelled GEMM");
    b.sb.check(b.hw.quiet_ports(), at + ": the cancelled item drained its AXI transactions");
    for (const Submitted& entry : b.sb.queue) {
      b.model.cancel(entry.slot);
    }
    b.sb.queue.clear();
    b.model.engine_reset(b.sb.cmd_tail);
    b.sb.check(b.hw.apb_read(kRegCmdHead) == b.sb.cmd_tail, at + ": CMD_HEAD at the tail after the engine reset");
    b.single(b.sb.gemm(k_tiled_spec(tag + 4), tag + 4));
    tag += 8;
  }
}

void test_is_k_tiles_cancel(Bench& b) {
  cancel_k_tiles(b, 92, 114, 22);
}

void test_is_k_tiles_cancel_sweep(Bench& b) {
  cancel_k_tiles(b, 70, 114, 2);
}

// ============================================================================
// Throttled IS across K tiles
// ============================================================================

// PU 1 reads 560, above the throttle level, while IS GEMMs with M 2 and K of
// the given multiples of C run on it at THERM_DUTY 8 and 1. Each is exact and
// within its throttled bound, and no faster than the step gate allows.
void throttled_k_tiles(Bench& b, const std::vector<uint32_t>& multiples) {
  use_features(b, "k_tiles");
  Sensors        s(b);
  const unsigned pu      = 1;
  const uint32_t columns = 4 * b.model.config().array_dim;
  b.hw.log_reads         = true;
  s.reading_in(pu, 10, 560);
  b.hw.run(60);
  s.check_state("PU 1 at 560");
  b.sb.check((s.model.flags_at(pu, b.hw.cycle()) & kFlagThrottle) != 0, "the model sets PU 1's throttle flag at 560");

  uint64_t tag = 0x7A00;
  for (uint32_t duty : {8u, 1u}) {
    ThermalRegs regs;
    regs.duty = duty;
    s.write(regs);
    b.hw.run(8);
    for (uint32_t multiple : multiples) {
      if (b.sb.hung) {
        return;
      }
      const std::string label = "duty " + std::to_string(duty) + ", K " + std::to_string(multiple * columns);
      const CmdSlot     slot  = b.sb.gemm(spec(2, multiple * columns, 64, tag % 2 == 0 ? kInt8 : kFp8, kOutFp32,
                                               bit(pu), kDfIs),
                                          tag++);
      const uint64_t    before = expected_counters(b).steps[pu];
      b.model.throttle_duty    = duty;
      b.single(slot);
      b.model.throttle_duty = 0;

      const uint64_t steps = expected_counters(b).steps[pu] - before;
      const uint64_t taken = b.sb.measured.empty() ? 0 : b.sb.measured.back();
      b.sb.check(steps > 0 && taken + kThermalWindow >= steps * kThermalWindow / duty,
                 label + ": " + std::to_string(steps) + " steps in " + std::to_string(taken) +
                     " cycles, above the step gate");
      check_read_allowance(b, pu, duty, b.hw.cycle() - taken, b.hw.cycle(), label);
    }
  }

  s.reading_in(pu, 10, Harness::kIdleTempCode);
  b.hw.run(40);
  s.check_state("released");
  b.hw.apb_write(kRegIrqStatus, kIrqThermalBit);
}

void test_thermal_is_k_tiles(Bench& b) {
  throttled_k_tiles(b, {2});
}

void test_thermal_is_k_tiles_sweep(Bench& b) {
  throttled_k_tiles(b, {2, 3, 4, 5, 6});
}

// ============================================================================
// Column KV entries with short heads
// ============================================================================

// ROTARY column entries (Y_LAYOUT 1, FP8, OUT_SCALE 4) with HEAD_DIM 16, 8, 4
// and 2 into MQA panels of random bytes on both PUs. Every entry byte is
// compared with the same command written as a plain row by the model, and
// every other byte of the panels with the fill.
void test_vector_kv_column_short_heads(Bench& b) {
  b.model.vector_built = true;
  constexpr uint64_t kSpan = 2 * 4096;
  std::mt19937_64    random(0x7B00);
  const uint64_t     cache = b.sb.allocate(kSpan);
  std::vector<uint8_t> fill(kSpan);
  for (uint8_t& byte : fill) {
    byte = static_cast<uint8_t>(random());
  }
  const unsigned count = b.model.config().num_pu;
  for (unsigned pu = 0; pu < count; ++pu) {
    preload(b, pu, cache, fill);
  }

  const uint32_t dims[]   = {16, 8, 4, 2};
  const uint32_t tokens[] = {0, 7, 33, 62};
  std::vector<std::set<uint64_t>> entry_bytes(count);
  uint64_t                        tag = 0x7B00;
  for (unsigned i = 0; i < 4 && !b.sb.hung; ++i) {
    const unsigned    pu    = i % count;
    const uint32_t    token = tokens[i];
    const std::string label = "HEAD_DIM " + std::to_string(dims[i]) + ", token " + std::to_string(token);
    VectorBody        body  = edge_body(VecOp::kRotary, 1, 128, VecFmt::kFp8);
    body.y_layout           = kVecLayoutColumn;
    body.head_dim           = dims[i];
    body.out_scale          = 4.0f;
    VecData data;
    data.keep_scale = true;
    data.table_rows = 4;
    data.positions  = {(i + 1) % 4};
    data.y_addr     = cache + 4096ull * (token / 32) + token % 32;

    const uint64_t   strobed = b.hw.strobed_bytes[pu];
    const CmdSlot    slot    = vector_command(b, body, bit(pu), tag++, data);
    const VectorBody placed  = vector_decode(slot.words.data());
    b.sb.check(placed.y_layout == kVecLayoutColumn && placed.y_stride == 0 && placed.out_scale == 4.0f,
               label + ": column entry fields in the slot");
    b.sb.check(vector_legal(placed, slot.words.data(), bit(pu), 0, 0, count), label + ": the model calls it legal");
    b.single(slot);

    // the same command as a plain row, on a copy of the model's operands
    SparseMemory scratch(5);
    for (uint64_t address : {placed.x_addr, placed.p_addr, placed.aux_addr}) {
      scratch.write_block(address, b.model.hbm[pu].read_block(address, 2048));
    }
    VectorBody rows = placed;
    rows.y_layout   = kVecLayoutRows;
    rows.y_addr     = 0x7E000000ull;
    rows.y_stride   = 128;
    vector_execute(rows, scratch);
    unsigned wrong = 0;
    for (uint32_t e = 0; e < 128; ++e) {
      const uint64_t address = placed.y_addr + 32ull * e;
      entry_bytes[pu].insert(address);
      const uint8_t got  = b.hw.memory[pu].read(address);
      const uint8_t want = scratch.read(rows.y_addr + e);
      if (got != want && ++wrong <= 4) {
        b.sb.check(false, label + ": entry element " + std::to_string(e) + " is " + hex_text(got) + ", the row gives " +
                              hex_text(want));
      }
    }
    b.sb.check(wrong == 0, label + ": " + std::to_string(wrong) + " entry bytes differ from the plain row");
    b.sb.check(b.hw.strobed_bytes[pu] - strobed == 128,
               label + ": " + std::to_string(b.hw.strobed_bytes[pu] - strobed) + " bytes strobed, 128 expected");
    b.sb.check(vector_bound(placed, b.hw.read_latency, b.hw.write_latency) ==
                   vector_bound(rows, b.hw.read_latency, b.hw.write_latency) + 64,
               label + ": column entry bound term");
  }

  // neighbours and the rest of the panels keep the fill
  for (unsigned pu = 0; pu < count; ++pu) {
    unsigned changed = 0;
    for (uint64_t offset = 0; offset < kSpan; ++offset) {
      const uint64_t address = cache + offset;
      if (entry_bytes[pu].count(address) == 0 && b.hw.memory[pu].read(address) != fill[offset] && ++changed <= 4) {
        b.sb.check(false, "PU " + std::to_string(pu) + " panel byte " + hex_text(address) + " outside the entries is " +
                              hex_text(b.hw.memory[pu].read(address)) + ", filled with " + hex_text(fill[offset]));
      }
    }
    b.sb.check(changed == 0, "PU " + std::to_string(pu) + ": " + std::to_string(changed) +
                                 " panel bytes outside the entries changed");
  }
}

// ============================================================================
// List
// ============================================================================

const std::vector<TestCase>& stop_tests() {
  static const std::vector<TestCase> tests = {
      {"watchdog_item_start", test_watchdog_item_start, 20, 60, Group::kDual},
      {"watchdog_item_start_sweep", test_watchdog_item_start_sweep, 20, 60, Group::kDual},
      {"is_k_tiles_cancel", test_is_k_tiles_cancel, 20, 60, Group::kDual},
      {"is_k_tiles_cancel_sweep", test_is_k_tiles_cancel_sweep, 20, 60, Group::kDual},
      {"thermal_is_k_tiles", test_thermal_is_k_tiles, 150, 60, Group::kDual},
      {"thermal_is_k_tiles_sweep", test_thermal_is_k_tiles_sweep, 150, 60, Group::kDual},
      {"vector_kv_column_short_heads", test_vector_kv_column_short_heads, 150, 60, Group::kDual},
  };
  return tests;
}
