// ============================================================================
// gn_collective_order_tests.h : collectives behind collectives and stopped items
// ============================================================================

// Included by gn_top_tests.cpp inside its anonymous namespace, after the
// collective, fault and gather tests, so it includes nothing itself.

// ============================================================================
// Helpers
// ============================================================================

std::string ring_state(Bench& b) {
  return "STATUS " + hex_text(b.hw.apb_read(kRegStatus)) + ", CMD_HEAD " +
         std::to_string(b.hw.apb_read(kRegCmdHead)) + ", CPL_TAIL " + std::to_string(b.sb.cpl_tail_now());
}

// Drains the commands staged under one doorbell and names the ring state
// when a record is missing. A record later than the sum of the bounds fails
// anyway, so a hang is called 1,000 cycles after that sum to keep a failing
// run short.
void drain_together(Bench& b, unsigned count) {
  if (!b.sb.drain(count, b.sb.pending_bounds(count) + 1000)) {
    b.sb.check(false, "ring state at the hang: " + ring_state(b));
  }
}

// One row of 96 partials over every PU, FP32 at SCALE 1, from a 4 KB aligned
// SRC_ADDR, so chunks 0 and 2 travel downstream and chunk 1 upstream
CmdSlot short_reduce(Bench& b, unsigned root, uint64_t tag) {
  ReduceSpec sums = target_block(all_pus(b.model.config()), root);
  sums.rows       = 1;
  sums.cols       = 96;
  sums.src_stride = 768;
  sums.dst_stride = 448;
  sums.scale      = 1.0f;
  return reduce_command(b, sums, tag);
}

MoveSpec short_broadcast(const Config& cfg) {
  MoveSpec cast;
  cast.mask       = all_pus(cfg);
  cast.src_pu     = 0;
  cast.rows       = 2;
  cast.row_bytes  = 1008;
  cast.src_stride = 1088;
  cast.dst_stride = 1088;
  return cast;
}

// Polls STATUS until ENG_RESET clears or the limit passes.
bool engine_reset_within(Bench& b, uint64_t limit) {
  const uint64_t end = b.hw.cycle() + limit;
  while (b.hw.cycle() < end) {
    if ((b.hw.apb_read(kRegStatus) & kStatusEngRst) == 0) {
      return true;
    }
  }
  b.sb.check(false, "engine reset not complete " + std::to_string(limit) + " cycles after the write, " +
                        ring_state(b));
  b.sb.hung = true;
  return false;
}

// ============================================================================
// A collective behind a REDUCE whose ROOT is still writing
// ============================================================================

// One tail write makes both commands visible, so the second is committed as
// soon as the REDUCE has ended on every router, while ROOT still converts
// and writes its sums.
void test_reduce_then_broadcast_at_root(Bench& b) {
  const Config& cfg = b.model.config();
  b.sb.stage(short_reduce(b, cfg.num_pu - 1, 0x5000));
  b.sb.stage(broadcast_command(b, short_broadcast(cfg), 0x5001));
  b.sb.doorbell();
  drain_together(b, 2);
}

void test_reduce_then_allgather_at_root(Bench& b) {
  const Config& cfg = b.model.config();
  MoveSpec      gather = short_broadcast(cfg);
  gather.steps         = cfg.num_pu - 1;
  b.sb.stage(short_reduce(b, cfg.num_pu - 1, 0x5010));
  b.sb.stage(shift_command(b, gather, 0x5011));
  b.sb.doorbell();
  drain_together(b, 2);
}

// The gathered GEMM is a collective too (section 8.14 of the interface
// specification), and every member takes its slices from the links.
void test_reduce_then_gathered_gemm(Bench& b) {
  const Config& cfg = b.model.config();
  const CmdSlot gemm = b.sb.gemm(gather_spec(cfg, 8, 128 * cfg.num_pu, 64), 0x5021);
  b.sb.stage(short_reduce(b, cfg.num_pu - 1, 0x5020));
  b.sb.stage(gemm);
  b.sb.doorbell();
  drain_together(b, 2);
  check_slice_reads(b, gemm);
}

// Writes answer after 8 cycles, and the SLVERR of ROOT's first output burst
// a further delay later, so that ROOT's item stops and drains while the
// BROADCAST behind the REDUCE is committed and its flits reach ROOT. The REDUCE fails
// with the write error and the BROADCAST retires ABORTED. A clean BROADCAST
// follows each failure and a clean REDUCE the last.
void test_collective_write_error_then_next(Bench& b) {
  b.sb.irregular      = true;
  const Config&  cfg  = b.model.config();
  const unsigned root = cfg.num_pu - 1;
  unsigned       tag  = 0x5030;
  for (unsigned delay : {4u, 16u, 28u, 40u}) {
    const unsigned   msi     = b.hw.msi_count;
    const CmdSlot    failing = short_reduce(b, root, tag++);
    const ReduceArgs args    = decode_reduce(failing);
    b.sb.stage(failing, false);
    b.sb.stage(broadcast_command(b, short_broadcast(cfg), tag++), false);
    PortFault fault = read_fault(root, 2, args.dst_addr);
    fault.write     = true;
    fault.delay     = delay;
    b.hw.faults     = {fault};
    b.sb.doorbell();
    std::printf("collective_write_error_then_next: doorbell at cycle %llu, B of ROOT's first burst %u cycles late\n",
                static_cast<unsigned long long>(b.hw.cycle()), delay);
    const uint64_t limit = b.hw.cycle() + b.sb.pending_bounds(2) + 1000;
    if (!settle_halted(b, limit)) {
      b.sb.check(false, "no error halt within the sum of the bounds and 1,000 cycles, " + ring_state(b));
      b.sb.hung = true;
      return;
    }
    b.sb.check(b.hw.faults[0].hit, "ROOT's output burst was issued");
    b.model.faults.push_back(HbmFault{root, fault.address, kErrWrSlverr, b.hw.faults[0].hit_addr});
    check_halt_and_recover(b, msi + 1);
    b.hw.faults.clear();
    if (b.sb.hung) {
      return;
    }
    b.single(broadcast_command(b, short_broadcast(cfg), tag++));
  }
  b.single(short_reduce(b, root, tag++));
}

// Engine reset at points around the end of the REDUCE, with the BROADCAST
// queued behind it, each followed by a clean command of each kind.
void test_collective_reset_then_next(Bench& b) {
  b.sb.irregular      = true;
  const Config&  cfg  = b.model.config();
  const unsigned root = cfg.num_pu - 1;
  unsigned       tag  = 0x5040;
  for (unsigned offset : {60u, 75u, 90u, 120u}) {
    b.sb.stage(short_reduce(b, root, tag++), false);
    b.sb.stage(broadcast_command(b, short_broadcast(cfg), tag++), false);
    b.sb.doorbell();
    const uint64_t bell = b.sb.queue.back().doorbell;
    run_until(b, bell + offset);
    b.hw.apb_write(kRegCtrl, kCtrlEnable | kCtrlEngReset);
    std::printf("collective_reset_then_next: doorbell at cycle %llu, CTRL.ENG_RESET written %u cycles later\n",
                static_cast<unsigned long long>(bell), offset);
    if (!engine_reset_within(b, 2000) || !finish_engine_reset(b)) {
      return;
    }
    b.single(broadcast_command(b, short_broadcast(cfg), tag++));
    b.single(short_reduce(b, root, tag++));
  }
}

// ============================================================================
// A stopped REDUCE ROOT, then GEMM items on the same PU
// ============================================================================

// PU 0 alone, SRC_ADDR at 256 modulo 512, so row chunks 0 and 2 sit on read
// port 1 and chunk 1 on port 0. Port 0 answers at the given latency and port
// 1 at 20 cycles.
CmdSlot root_alone_reduce(Bench& b, uint16_t mask, uint32_t rows, uint32_t cols, uint64_t tag) {
  ReduceSpec sums = target_block(mask, 0);
  sums.rows       = rows;
  sums.cols       = cols;
  sums.src_stride = 1024;
  sums.src_offset = 256;
  sums.scale      = 1.0f;
  return reduce_command(b, sums, tag);
}

void set_port_latency(Bench& b, unsigned port0) {
  b.hw.port_latency.assign(2 * b.model.config().num_pu, 0);
  b.hw.port_latency[0] = port0;
  b.hw.port_latency[1] = 20;
}

// A GEMM on PU 0 whose first weight burst answers SLVERR must fail within
// the bound of the same GEMM run clean, and a clean GEMM must follow. The
// specification gives no bound of its own for a failed command, and the
// error only shortens the work, so the clean bound is the limit.
void gemm_stop_then_clean(Bench& b, uint64_t tag) {
  const GemmSpec shape   = spec(4, 256, 64, kInt8, kOutFp32, bit(0), kDfOs);
  const CmdSlot  failing = b.sb.gemm(shape, tag);
  const unsigned msi     = b.hw.msi_count;
  b.sb.stage(failing, false);
  b.hw.faults = {read_fault(0, 2, decode_gemm(failing).w_addr)};
  b.sb.doorbell();
  const uint64_t bell  = b.hw.cycle();
  const uint64_t limit = b.sb.bound_of(failing) + kRecordPollSlack;
  std::printf("gemm_stop: doorbell at cycle %llu, limit %llu cycles\n", static_cast<unsigned long long>(bell),
              static_cast<unsigned long long>(limit));
  const bool     halted = settle_halted(b, bell + limit);
  b.sb.check(halted, "GEMM with SLVERR on its first weight burst retired within " + std::to_string(limit) +
                         " cycles, " + ring_state(b));
  if (!halted) {
    b.sb.hung = true;
    return;
  }
  b.sb.check(b.hw.faults[0].hit && b.hw.faults[0].hit_id == 0, "the first weight burst was issued");
  b.sb.check(b.sb.cpl_tail_now() == (b.sb.cpl_head + 1) % b.sb.cpl_size, "one record at the halt");
  b.model.faults.push_back(HbmFault{0, b.hw.faults[0].address, kErrRdSlverr, b.hw.faults[0].hit_addr});
  check_halt_and_recover(b, msi + 1);
  const size_t index = b.sb.outcomes.size() >= 2 ? b.sb.outcomes.size() - 2 : 0;
  b.sb.check(b.sb.outcomes.size() >= 2 && b.sb.outcomes[index].record.status == kStatusFailed &&
                 b.sb.outcomes[index].record.err_code == kErrRdSlverr,
             "model fails the GEMM with code 0x01");
  b.hw.faults.clear();
  b.single(b.sb.gemm(shape, tag + 1));
}

// REDUCE stopped at ROOT by SLVERR on the port-0 burst of row 0
void root_stop_case(Bench& b, uint32_t rows, unsigned port0, uint64_t tag) {
  set_port_latency(b, port0);
  const CmdSlot    slot = root_alone_reduce(b, bit(0), rows, 93, tag);
  const ReduceArgs args = decode_reduce(slot);
  const unsigned   msi  = b.hw.msi_count;
  b.sb.stage(slot, false);
  b.hw.faults = {read_fault(0, 2, args.src_addr + 256)};
  b.sb.doorbell();
  std::printf("reduce_root_stop: %u rows, port 0 at %u cycles, doorbell at cycle %llu\n", rows, port0,
              static_cast<unsigned long long>(b.hw.cycle()));
  if (!await_halt(b)) {
    return;
  }
  b.sb.check(b.hw.faults[0].hit && b.hw.faults[0].hit_id == 0, "the port-0 partial burst was a weight-class read");
  b.model.faults.push_back(HbmFault{0, b.hw.faults[0].address, kErrRdSlverr, b.hw.faults[0].hit_addr});
  check_halt_and_recover(b, msi + 1);
  b.hw.faults.clear();
  gemm_stop_then_clean(b, tag + 1);
  b.hw.port_latency.clear();
}

void test_reduce_root_stop_then_gemm(Bench& b) {
  b.sb.irregular = true;
  root_stop_case(b, 1, 31, 0x5100);
}

void test_reduce_root_stop_three_rows(Bench& b) {
  b.sb.irregular = true;
  root_stop_case(b, 3, 35, 0x5110);
  if (!b.sb.hung) {
    root_stop_case(b, 3, 47, 0x5120);
  }
}

// Engine reset in mid-REDUCE at ROOT 0, on PU 0 alone and on PUs 0 and 1,
// each followed by a clean GEMM on PU 0 and a clean REDUCE of the same shape.
void test_reduce_root_reset_then_clean(Bench& b) {
  b.sb.irregular = true;
  struct Point {
    uint16_t mask;
    unsigned offset;
  };
  unsigned tag = 0x5130;
  for (const Point point : {Point{0x1, 71}, Point{0x3, 74}}) {
    set_port_latency(b, 31);
    b.sb.stage(root_alone_reduce(b, point.mask, 2, 57, tag++), false);
    b.sb.doorbell();
    run_until(b, b.sb.queue.back().doorbell + point.offset);
    b.hw.apb_write(kRegCtrl, kCtrlEnable | kCtrlEngReset);
    std::printf("reduce_root_reset_then_clean: PU_MASK 0x%x, doorbell at cycle %llu, reset %u cycles later\n",
                point.mask, static_cast<unsigned long long>(b.sb.queue.back().doorbell), point.offset);
    if (!engine_reset_within(b, 2000) || !finish_engine_reset(b)) {
      return;
    }
    b.single(b.sb.gemm(spec(4, 256, 64, kInt8, kOutFp32, bit(0), kDfOs), tag++));
    b.single(root_alone_reduce(b, point.mask, 2, 57, tag++));
  }
  b.hw.port_latency.clear();
}

// ============================================================================
// A second collective after a REDUCE that leaves PU 0 out
// ============================================================================

void sparse_reduce_then(Bench& b, const CmdSlot& second) {
  ReduceSpec first = target_block(0xFFFE, 15);
  first.rows       = 1;
  first.cols       = 63;
  b.single(reduce_command(b, first, decode_header(second).tag - 1));
  b.sb.stage(second);
  b.sb.doorbell();
  std::printf("reduce_sparse: doorbell of the second command at cycle %llu\n",
              static_cast<unsigned long long>(b.hw.cycle()));
  b.sb.drain(1, kDrainBudget);
}

// The second command reads one row of 256 bytes from a 4 KB aligned source,
// so no source reads pseudo-channel 1 and every second source walk holds no
// block.
void test_reduce_sparse_then_reduce(Bench& b) {
  ReduceSpec every = target_block(0xFFFF, 0);
  every.rows       = 1;
  every.cols       = 32;
  sparse_reduce_then(b, reduce_command(b, every, 0x5201));
}

MoveSpec one_channel_row() {
  MoveSpec row;
  row.mask      = 0xFFFF;
  row.src_pu    = 0;
  row.rows      = 1;
  row.row_bytes = 256;
  return row;
}

void test_reduce_sparse_then_broadcast(Bench& b) {
  sparse_reduce_then(b, broadcast_command(b, one_channel_row(), 0x5211));
}

void test_reduce_sparse_then_allgather(Bench& b) {
  MoveSpec gather = one_channel_row();
  gather.steps    = 15;
  sparse_reduce_then(b, shift_command(b, gather, 0x5221));
}

// ============================================================================
// List
// ============================================================================

const std::vector<TestCase>& collective_order_tests() {
  static const std::vector<TestCase> tests = {
      {"reduce_then_broadcast_at_root", test_reduce_then_broadcast_at_root, 24, 60, Group::kBoth},
      {"reduce_then_allgather_at_root", test_reduce_then_allgather_at_root, 24, 60, Group::kBoth},
      {"reduce_then_gathered_gemm", test_reduce_then_gathered_gemm, 24, 60, Group::kBoth},
      {"collective_write_error_then_next", test_collective_write_error_then_next, 24, 8, Group::kBoth},
      {"collective_reset_then_next", test_collective_reset_then_next, 24, 60, Group::kBoth},
      {"reduce_root_stop_then_gemm", test_reduce_root_stop_then_gemm, 150, 60, Group::kDual},
      {"reduce_root_stop_three_rows", test_reduce_root_stop_three_rows, 150, 60, Group::kDual},
      {"reduce_root_reset_then_clean", test_reduce_root_reset_then_clean, 150, 60, Group::kDual},
      {"reduce_sparse_then_reduce", test_reduce_sparse_then_reduce, 20, 60, Group::kFull},
      {"reduce_sparse_then_broadcast", test_reduce_sparse_then_broadcast, 20, 60, Group::kFull},
      {"reduce_sparse_then_allgather", test_reduce_sparse_then_allgather, 20, 60, Group::kFull},
  };
  return tests;
}
