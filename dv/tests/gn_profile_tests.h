// ============================================================================
// gn_profile_tests.h : second HBM timing profile and host port stalls
// ============================================================================

// Included by gn_top_tests.cpp after the gather tests, inside the same
// anonymous namespace.

// ============================================================================
// Second HBM timing profile
// ============================================================================

// The cycle bounds of the specification assume a fixed read latency of 150,
// full rate and no refresh, so they are reported under the profile and not
// checked. The first refresh gap is placed 250 cycles into the test body,
// where the reads of its first command run, so that a short test meets one.
void use_profile2(Bench& b) {
  b.hw.profile.enabled       = true;
  b.hw.profile.refresh_start = b.hw.cycle() + 250;
  b.sb.full_rate             = false;
}

void check_profile2(Bench& b, const char* name) {
  const ProfileCounts& seen    = b.hw.profile_counts;
  const HbmProfile&    profile = b.hw.profile;
  b.sb.check(seen.latency_low >= profile.latency_min && seen.latency_high <= profile.latency_max &&
                 seen.latency_low <= seen.latency_high,
             "read latencies drawn from " + std::to_string(profile.latency_min) + " to " +
                 std::to_string(profile.latency_max) + ", saw " + std::to_string(seen.latency_low) + " to " +
                 std::to_string(seen.latency_high));
  b.sb.check(seen.out_of_order > 0 || seen.overtakable < 16,
             "a burst returned ahead of an older one of another ID, " + std::to_string(seen.overtakable) +
                 " could have");
  b.sb.check(seen.r_refresh_gaps + seen.ar_refresh_held > 0, "a refresh gap held back an R beat or an AR");

  uint64_t cycles = 0;
  uint64_t bounds = 0;
  for (std::size_t i = 0; i < b.sb.measured.size() && i < b.sb.outcomes.size(); ++i) {
    cycles += b.sb.measured[i];
    bounds += b.sb.outcomes[i].bound;
  }
  std::printf("profile2: %s: %zu commands, %llu cycles doorbell to record in total, cycle-model bound %llu "
              "(not checked)\n",
              name, b.sb.measured.size(), static_cast<unsigned long long>(cycles),
              static_cast<unsigned long long>(bounds));
  std::printf("profile2: %s: latency %u to %u, %llu bursts out of order, %llu issued behind an unstarted burst of "
              "another ID, refresh held %llu R, %llu AR, %llu AW, %llu B cycles\n",
              name, seen.latency_low, seen.latency_high, static_cast<unsigned long long>(seen.out_of_order),
              static_cast<unsigned long long>(seen.overtakable),
              static_cast<unsigned long long>(seen.r_refresh_gaps),
              static_cast<unsigned long long>(seen.ar_refresh_held),
              static_cast<unsigned long long>(seen.aw_refresh_held),
              static_cast<unsigned long long>(seen.b_refresh_held));
}

TestCase profile2(const char* name, void (*body)(Bench&)) {
  return {name,
          [name, body](Bench& b) {
            use_profile2(b);
            body(b);
            check_profile2(b, name);
          },
          150, 60, Group::kDual};
}

// ============================================================================
// Measured commands
// ============================================================================

// One command on an idle block, with its cycles and the read rate of every
// member PU from its first AR to its last R beat.
void measure(Bench& b, const char* name, const CmdSlot& slot, const char* target) {
  const Config&         cfg = b.model.config();
  std::vector<uint64_t> beats_before(b.hw.r_beats);
  b.hw.mark_first_reads();
  b.single(slot);
  const uint64_t cycles = b.sb.measured.empty() ? 0 : b.sb.measured.back();
  const uint64_t bound  = b.sb.outcomes.empty() ? 0 : b.sb.outcomes.back().bound;
  b.sb.check(cycles != 0 && !b.sb.outcomes.empty() && b.sb.outcomes.back().record.status == kStatusOk,
             "the command retired OK and was timed");
  std::printf("profile2: %s: %llu cycles doorbell to record, cycle-model bound %llu at Lr = 150 (not checked), "
              "%s\n",
              name, static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(bound), target);
  for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
    const uint64_t beats = b.hw.r_beats[pu] - beats_before[pu];
    if (beats == 0 || b.hw.last_r_cycle[pu] < b.hw.first_ar_cycle[pu]) {
      continue;
    }
    const uint64_t window = b.hw.last_r_cycle[pu] - b.hw.first_ar_cycle[pu] + 1;
    std::printf("profile2: %s: PU %u read %llu beats in %llu cycles, %.1f B per cycle over both ports\n", name,
                pu, static_cast<unsigned long long>(beats), static_cast<unsigned long long>(window),
                64.0 * static_cast<double>(beats) / static_cast<double>(window));
  }
}

void test_perf_dual_profile2(Bench& b) {
  GemmSpec s = spec(8, 4096, 512, kInt8, kOutBf16, 0x3);
  s.policy   = kPolOsS;
  measure(b, "perf_dual_profile2", b.sb.gemm(s, 0x1001), "9,000-cycle target at Lr = 150 not applied");
}

void test_gather_perf_dual_profile2(Bench& b) {
  const CmdSlot slot = b.sb.gemm(gather_spec(b.model.config(), 8, 4096, 256), 0x4000);
  measure(b, "gather_perf_dual_profile2", slot, "no target");
  check_slice_reads(b, slot);
}

void test_perf_reduce_profile2(Bench& b) {
  const Config& cfg  = b.model.config();
  const bool    full = cfg.num_pu == 16;
  measure(b, "perf_reduce_profile2", reduce_command(b, target_block(all_pus(cfg), full ? 5 : 1), 0x2000),
          "1,200-cycle target at Lr = 150 applies to GnCfgFull and is not applied");
}

void test_vector_add_profile2(Bench& b) {
  b.model.vector_built = true;
  VectorBody body;
  body.op      = VecOp::kAdd;
  body.in_fmt  = VecFmt::kFp32;
  body.in2_fmt = VecFmt::kFp32;
  body.out_fmt = VecFmt::kFp32;
  body.rows    = 8;
  body.cols    = 4096;
  measure(b, "vector_add_8x4096_profile2", vector_command(b, body, 1, 0x5200), "no target");
  test_vector_add(b);
}

void test_random_profile2(Bench& b) {
  random_gemms(b, 0xF66, 24, ShortK::kAllow, true);
}

// ============================================================================
// Host and MSI stalls
// ============================================================================

// The stall mode starts after the ring setup of the bench, so every command
// slot, completion record and MSI of the test body meets it. Cycle bounds
// stay checked, because the cycle model does not depend on the host port.
void use_host_stall(Bench& b) {
  b.hw.host_stall.enabled = true;
}

void check_host_stall(Bench& b, const char* name) {
  const HostStallCounts& seen = b.hw.host_stalls;
  b.sb.check(seen.writes + seen.reads + b.hw.msi_count > 0, "host or MSI traffic under the stall mode");
  if (seen.writes > 0) {
    b.sb.check(seen.aw_delayed > 0 && seen.w_delayed > 0 && seen.b_ready_low > 0,
               "host AW and W spaced and BREADY held low: " + std::to_string(seen.aw_delayed) + ", " +
                   std::to_string(seen.w_delayed) + ", " + std::to_string(seen.b_ready_low));
  }
  if (seen.reads > 0) {
    b.sb.check(seen.ar_delayed > 0 && seen.r_ready_low > 0, "host AR spaced and RREADY held low: " +
                                                                std::to_string(seen.ar_delayed) + ", " +
                                                                std::to_string(seen.r_ready_low));
  }
  if (b.hw.msi_count > 0) {
    b.sb.check(seen.msi_aw_stalls > 0 && seen.msi_w_stalls > 0 && seen.msi_b_delayed > 0,
               "MSI AWREADY and WREADY held low and B delayed: " + std::to_string(seen.msi_aw_stalls) + ", " +
                   std::to_string(seen.msi_w_stalls) + ", " + std::to_string(seen.msi_b_delayed));
  }
  std::printf("host-stall: %s: %llu writes, %llu reads, AW %llu, W %llu, AR %llu delayed cycles, BREADY %llu, "
              "RREADY %llu low, %u MSI with AWREADY %llu, WREADY %llu low and %llu B delayed\n",
              name, static_cast<unsigned long long>(seen.writes), static_cast<unsigned long long>(seen.reads),
              static_cast<unsigned long long>(seen.aw_delayed), static_cast<unsigned long long>(seen.w_delayed),
              static_cast<unsigned long long>(seen.ar_delayed), static_cast<unsigned long long>(seen.b_ready_low),
              static_cast<unsigned long long>(seen.r_ready_low), b.hw.msi_count,
              static_cast<unsigned long long>(seen.msi_aw_stalls), static_cast<unsigned long long>(seen.msi_w_stalls),
              static_cast<unsigned long long>(seen.msi_b_delayed));
}

TestCase host_stall(const char* name, void (*body)(Bench&)) {
  return {name,
          [name, body](Bench& b) {
            use_host_stall(b);
            body(b);
            check_host_stall(b, name);
          },
          150, 60, Group::kDual};
}

// Waits until the MSI sink has taken the given count, then a while longer,
// so that a late extra MSI is counted too.
void settle_msi(Bench& b, unsigned count) {
  for (unsigned wait = 0; wait < 2000 && b.hw.msi_count < count; ++wait) {
    b.hw.tick();
  }
  b.hw.run(300);
}

// COMPLETION after IRQ_COAL_COUNT records, again after a W1C, and at once for
// a command with the IRQ bit, with one MSI each.
void test_irq_coalescing(Bench& b) {
  const uint32_t mask = kIrqCompletionBit | kIrqErrorBit;
  b.hw.apb_write(kRegIrqMask, mask);
  b.model.write_irq_mask(mask);
  b.hw.apb_write(kRegIrqCoalCount, 3);
  b.model.coal_count = 3;
  b.sb.check(b.hw.apb_read(kRegIrqCoalCount) == 3, "IRQ_COAL_COUNT read back");

  // two records stay below the count
  b.sb.stage(plain(kOpNop, 0x900));
  b.sb.stage(plain(kOpNop, 0x901));
  b.sb.doorbell();
  b.sb.drain(2, kDrainBudget);
  settle_msi(b, 0);
  b.sb.check((b.hw.apb_read(kRegIrqStatus) & kIrqCompletionBit) == 0 && b.hw.msi_count == 0,
             "no COMPLETION below the count, MSI writes " + std::to_string(b.hw.msi_count));

  // the third raises it
  b.single(plain(kOpNop, 0x902));
  settle_msi(b, 1);
  b.sb.check((b.hw.apb_read(kRegIrqStatus) & kIrqCompletionBit) != 0 && b.hw.msi_count == 1,
             "COMPLETION at the third record and one MSI, MSI writes " + std::to_string(b.hw.msi_count));
  b.hw.apb_write(kRegIrqStatus, kIrqCompletionBit);
  b.model.write_irq_status(kIrqCompletionBit);

  // a GEMM and two NOPs under one doorbell count again from zero
  b.sb.stage(b.sb.gemm(spec(8, 64, 32, kInt8, kOutFp32, 2), 0x903));
  b.sb.stage(plain(kOpNop, 0x904));
  b.sb.stage(plain(kOpNop, 0x905));
  b.sb.doorbell();
  b.sb.drain(3, kDrainBudget);
  settle_msi(b, 2);
  b.sb.check(b.hw.msi_count == 2, "a second MSI after the W1C, MSI writes " + std::to_string(b.hw.msi_count));
  b.hw.apb_write(kRegIrqStatus, kIrqCompletionBit);
  b.model.write_irq_status(kIrqCompletionBit);

  // the IRQ bit raises COMPLETION on its own record
  Header urgent;
  urgent.opcode = kOpNop;
  urgent.tag    = 0x906;
  urgent.irq    = true;
  b.single(encode_header(urgent));
  settle_msi(b, 3);
  b.sb.check((b.hw.apb_read(kRegIrqStatus) & kIrqCompletionBit) != 0 && b.hw.msi_count == 3,
             "COMPLETION for the IRQ bit, MSI writes " + std::to_string(b.hw.msi_count));
  b.hw.apb_write(kRegIrqStatus, kIrqCompletionBit);
  b.model.write_irq_status(kIrqCompletionBit);
  b.sb.check(b.model.msi_events == 3, "the model counts three MSI causes");
}

// ============================================================================
// List
// ============================================================================

const std::vector<TestCase>& profile_tests() {
  static const std::vector<TestCase> tests = {
      profile2("gemv_int8_os_profile2", test_gemv_int8_os),
      profile2("gemv_fp8_profile2", test_gemv_fp8),
      profile2("gemm_int8_formats_profile2", test_gemm_int8_formats),
      profile2("gemm_fp8_formats_profile2", test_gemm_fp8_formats),
      profile2("dataflow_is_override_profile2", test_dataflow_is_override),
      profile2("dataflow_os_override_profile2", test_dataflow_os_override),
      profile2("os_split_two_pus_profile2", test_os_split_two_pus),
      profile2("random_profile2", test_random_profile2),
      profile2("perf_dual_profile2", test_perf_dual_profile2),
      profile2("perf_reduce_profile2", test_perf_reduce_profile2),
      profile2("reduce_subsets_profile2", test_reduce_subsets),
      profile2("reduce_one_direction_profile2", test_reduce_one_direction),
      profile2("reduce_formats_profile2", test_reduce_formats),
      profile2("allgather_cut_through_profile2", test_allgather_cut_through),
      profile2("gather_perf_dual_profile2", test_gather_perf_dual_profile2),
      profile2("gather_shapes_profile2", test_gather_shapes),
      profile2("vector_add_profile2", test_vector_add_profile2),
      profile2("vector_mul_profile2", test_vector_mul),
      profile2("vector_dequant_profile2", test_vector_dequant),
      profile2("vector_requant_profile2", test_vector_requant),
      profile2("errors_two_commands_profile2", test_errors_two_commands),
      profile2("engine_reset_in_traffic_profile2", test_engine_reset_in_traffic),
      profile2("rst_in_traffic_profile2", test_rst_in_traffic),
      host_stall("registers_host_stall", test_registers),
      host_stall("nop_barrier_semaphore_host_stall", test_nop_barrier_semaphore),
      host_stall("cpl_ring_full_host_stall", test_cpl_ring_full),
      host_stall("illegal_command_host_stall", test_illegal_command),
      host_stall("unsupported_host_stall", test_unsupported),
      host_stall("errors_two_commands_host_stall", test_errors_two_commands),
      host_stall("slverr_weight_fifo_full_host_stall", test_slverr_weight_fifo_full),
      host_stall("decerr_reserved_host_stall", test_decerr_reserved),
      host_stall("engine_reset_in_traffic_host_stall", test_engine_reset_in_traffic),
      host_stall("disjoint_out_of_order_host_stall", test_disjoint_out_of_order),
      host_stall("thermal_levels_host_stall", test_thermal_levels),
      host_stall("collective_illegal_host_stall", test_collective_illegal),
      {"irq_coalescing", test_irq_coalescing, 150, 60, Group::kDual},
      host_stall("irq_coalescing_host_stall", test_irq_coalescing),
  };
  return tests;
}
