// ============================================================================
// gn_top_tests.cpp : top-level tests of gn_top against the model
// ============================================================================

#include <algorithm>
#include <array>
#include <bitset>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <functional>
#include <limits>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "gn_collective.h"
#include "gn_counters.h"
#include "gn_fp.h"
#include "gn_harness.h"
#include "gn_layer.h"
#include "gn_model.h"
#include "gn_moe.h"
#include "gn_partition.h"
#include "gn_scoreboard.h"
#include "gn_thermal.h"
#include "gn_wide_cases.h"
#include "verilated.h"

using namespace gn;

namespace {

constexpr uint64_t kTestWatchdog = 150000;
constexpr uint64_t kDrainBudget  = 40000;

// model features turned on for every test by --features
Config feature_flags;

#ifdef GN_TB_FULL
Config bench_base() { return config_full(); }
#else
Config bench_base() { return config_dual(); }
#endif

Config bench_config() {
  Config cfg = bench_base();
  cfg.k_tiles       = feature_flags.k_tiles;
  cfg.chunked_loads = feature_flags.chunked_loads;
  cfg.policy_table  = feature_flags.policy_table;
  cfg.moe_legality  = feature_flags.moe_legality;
  return cfg;
}

// ============================================================================
// Bench
// ============================================================================

struct Bench {
  Harness    hw;
  Model      model;
  Scoreboard sb;

  Bench(uint64_t seed, unsigned read_latency = 150, unsigned write_latency = 60, bool backpressure = false,
        uint32_t irq_mask = kIrqErrorBit)
      : hw(bench_config(), seed), model(bench_config()), sb(hw, model, seed * 7919 + 1) {
    hw.read_latency         = read_latency;
    hw.write_latency        = write_latency;
    hw.backpressure.enabled = backpressure;
    sb.full_rate            = !backpressure;
    model.latency           = Latency{read_latency, write_latency};
    hw.set_watchdog(kTestWatchdog);
    hw.power_on_reset();
    sb.setup(irq_mask);
  }

  // one command on an idle block, checked against its own bound
  void single(const CmdSlot& slot) {
    sb.stage(slot);
    sb.doorbell();
    sb.drain(1, kDrainBudget);
  }
};

CmdSlot plain(uint8_t opcode, uint64_t tag, uint16_t mask = 0) {
  Header header;
  header.opcode  = opcode;
  header.tag     = tag;
  header.pu_mask = mask;
  return encode_header(header);
}

CmdSlot semaphore(uint8_t op, unsigned idx, uint32_t value, uint64_t tag, uint16_t mask = 0) {
  Header header;
  header.opcode  = kOpSemaphore;
  header.tag     = tag;
  header.pu_mask = mask;
  return encode_semaphore(header, SemArgs{value, op, idx});
}

GemmSpec spec(uint32_t m, uint32_t k, uint32_t n, uint8_t dtype, uint8_t out_fmt, uint16_t mask = 1,
              uint8_t dataflow = kDfAuto) {
  GemmSpec s;
  s.dataflow = dataflow;
  s.m       = m;
  s.k       = k;
  s.n       = n;
  s.dtype   = dtype;
  s.out_fmt = out_fmt;
  s.pu_mask = mask;
  return s;
}

// ============================================================================
// Registers
// ============================================================================

void test_registers(Bench& b) {
  bool slverr = false;
  b.sb.check(b.hw.apb_read(0x00C, &slverr) == 0 && slverr, "unmapped read gives zero and PSLVERR");
  b.hw.apb_write(0x200, 0x1234, &slverr);
  b.sb.check(slverr, "unmapped write gives PSLVERR");
  b.hw.apb_write(kRegId, 0, &slverr);
  b.sb.check(!slverr && b.hw.apb_read(kRegId) == 0x474E4D50u, "write to a read-only register is ignored");
  b.sb.check(b.hw.apb_read(kRegCtrl) == kCtrlEnable, "CTRL reads back ENABLE");
  b.sb.check(b.hw.apb_read(kRegIrqCoalCount) == 1 && b.hw.apb_read(kRegIrqCoalTimer) == 0,
             "coalescing registers at reset");
  b.sb.check(b.hw.apb_read(kRegWatchdog) == 0 && b.hw.apb_read(kRegErrOverflow) == 0, "watchdog and overflow at reset");
  b.hw.apb_write(kRegWatchdog, 0xABCDE);
  b.sb.check(b.hw.apb_read(kRegWatchdog) == 0xABCDE, "WATCHDOG read back");
  b.hw.apb_write(kRegWatchdog, 0);
  b.hw.apb_write(static_cast<uint16_t>(kRegSemBase + 4 * 5), 0xDEADBEEF);
  b.model.write_sem(5, 0xDEADBEEF);
  b.sb.check(b.hw.apb_read(static_cast<uint16_t>(kRegSemBase + 4 * 5)) == 0xDEADBEEF, "SEM[5] read back");
  b.sb.check(b.hw.apb_read(kRegMsiData) == b.sb.msi_data, "MSI_DATA read back");

  // one command moves the commands-completed counter
  b.single(plain(kOpNop, 0x050));
  b.sb.check(b.hw.apb_read(0x400) == 1 && b.hw.apb_read(0x404) == 0, "PERF[0] counts one completed command");
}

// ============================================================================
// GEMM datapath
// ============================================================================

void test_gemv_int8_os(Bench& b) {
  // Cool readings below every warn level, changing and pausing, leave the
  // result and the unthrottled bound alone.
  const uint64_t now = b.hw.cycle();
  b.hw.temp_script[0] = {{now + 100, true, 420}, {now + 400, true, 470}, {now + 700, false, 0}, {now + 900, true, 350}};
  b.hw.temp_script[1] = {{now + 50, true, 479}};
  b.single(b.sb.gemm(spec(1, 300, 72, kInt8, kOutFp32), 0x100));
}

void test_gemv_int8_small(Bench& b) {
  b.single(b.sb.gemm(spec(1, 64, 32, kInt8, kOutInt8, 2), 0x101));
}

void test_gemv_int8_is(Bench& b) {
  b.single(b.sb.gemm(spec(1, 100, 72, kInt8, kOutBf16), 0x102));
}

void test_gemv_fp8(Bench& b) {
  b.single(b.sb.gemm(spec(1, 200, 20, kFp8, kOutFp32, 2), 0x301));
}

void test_gemm_int8_formats(Bench& b) {
  GemmSpec s = spec(8, 96, 40, kInt8, kOutBf16);
  s.residual = true;
  b.single(b.sb.gemm(s, 0x200));
  b.single(b.sb.gemm(spec(32, 64, 33, kInt8, kOutInt8, 2), 0x201));
  s               = spec(16, 70, 50, kInt8, kOutFp8, 1, kDfOs);
  s.residual      = true;
  s.residual_bf16 = true;
  b.single(b.sb.gemm(s, 0x202));
  b.single(b.sb.gemm(spec(1, 33, 65, kInt8, kOutFp32, 2), 0x203));
}

void test_gemm_fp8_formats(Bench& b) {
  GemmSpec s      = spec(16, 70, 50, kFp8, kOutFp8, 1, kDfOs);
  s.residual      = true;
  s.residual_bf16 = true;
  b.single(b.sb.gemm(s, 0x300));
  s          = spec(32, 45, 31, kFp8, kOutInt8, 1, kDfOs);
  s.residual = true;
  b.single(b.sb.gemm(s, 0x302));
  b.single(b.sb.gemm(spec(8, 130, 17, kFp8, kOutBf16, 2), 0x303));
}

void test_dataflow_is_rule(Bench& b) {
  b.single(b.sb.gemm(spec(8, 32, 100, kFp8, kOutBf16), 0x400));
}

void test_dataflow_os_rule(Bench& b) {
  b.single(b.sb.gemm(spec(8, 300, 40, kInt8, kOutFp32, 2), 0x401));
}

void test_dataflow_is_override(Bench& b) {
  b.single(b.sb.gemm(spec(8, 40, 40, kInt8, kOutFp8, 1, kDfIs), 0x402));
  b.single(b.sb.gemm(spec(32, 32, 16, kInt8, kOutInt8, 2, kDfIs), 0x404));
}

void test_dataflow_os_override(Bench& b) {
  b.single(b.sb.gemm(spec(16, 50, 100, kFp8, kOutFp32, 2, kDfOs), 0x403));
}

void test_os_split_two_pus(Bench& b) {
  GemmSpec s = spec(8, 128, 64, kInt8, kOutBf16, 3);
  s.residual = true;
  b.single(b.sb.gemm(s, 0x405));
}

void test_back_to_back_shapes(Bench& b) {
  GemmSpec s = spec(32, 64, 64, kInt8, kOutFp32);
  s.dataflow = kDfOs;
  b.sb.stage(b.sb.gemm(s, 0x500));
  s          = spec(8, 96, 128, kInt8, kOutFp32);
  s.dataflow = kDfOs;
  b.sb.stage(b.sb.gemm(s, 0x501));
  s          = spec(8, 64, 128, kFp8, kOutBf16);
  s.dataflow = kDfIs;
  b.sb.stage(b.sb.gemm(s, 0x502));
  s          = spec(16, 64, 64, kInt8, kOutInt8);
  s.dataflow = kDfOs;
  b.sb.stage(b.sb.gemm(s, 0x503));
  s          = spec(8, 64, 128, kInt8, kOutFp32);
  s.dataflow = kDfOs;
  b.sb.stage(b.sb.gemm(s, 0x504));
  b.sb.doorbell();
  b.sb.drain(5, kDrainBudget);
}

void test_weights_shared_across_batch(Bench& b) {
  // OS tensor on PU 0, used by the three logical shapes (R = 8, 16 and 32)
  const unsigned dim   = b.model.config().array_dim;
  GemmSpec       os    = spec(8, 256, 128, kInt8, kOutBf16, 1);
  const CmdSlot  owner = b.sb.gemm(os, 0x480);
  const GemmArgs first = decode_gemm(owner);
  b.sb.check(resolve_dataflow(dim, kDfAuto, 256, 128) == kDfOs, "K = 256, N = 128 resolves to OS");
  b.single(owner);
  os.m        = 9;
  os.out_fmt  = kOutFp32;
  os.residual = true;
  b.single(b.sb.gemm_sharing(os, 0x481, owner));
  os.m        = 17;
  os.out_fmt  = kOutInt8;
  os.residual = false;
  b.single(b.sb.gemm_sharing(os, 0x482, owner));

  // IS tensor on PU 1, forced IS, used by R = 8 and R = 16
  GemmSpec       is       = spec(8, 32, 256, kInt8, kOutBf16, 2, kDfIs);
  const CmdSlot  is_owner = b.sb.gemm(is, 0x483);
  const GemmArgs second   = decode_gemm(is_owner);
  b.single(is_owner);
  is.m       = 9;
  is.out_fmt = kOutFp32;
  b.single(b.sb.gemm_sharing(is, 0x484, is_owner));

  // every command named the one stored copy
  unsigned os_users = 0;
  unsigned is_users = 0;
  for (const CmdSlot& slot : b.sb.all_slots) {
    const GemmArgs args = decode_gemm(slot);
    os_users += args.w_addr == first.w_addr && args.ws_addr == first.ws_addr ? 1 : 0;
    is_users += args.w_addr == second.w_addr && args.ws_addr == second.ws_addr ? 1 : 0;
  }
  b.sb.check(os_users == 3 && is_users == 2, "three GEMMs on the OS tensor and two on the IS tensor");
}

// ============================================================================
// Ordering
// ============================================================================

void test_disjoint_out_of_order(Bench& b) {
  b.sb.stage(b.sb.gemm(spec(32, 1024, 64, kInt8, kOutFp32, 1), 0x600));
  b.sb.stage(b.sb.gemm(spec(1, 64, 32, kInt8, kOutFp32, 2), 0x601));
  b.sb.doorbell();
  b.sb.drain(2, kDrainBudget);
  b.sb.check(b.hw.last_b_cycle[1] < b.hw.last_b_cycle[0],
             "the short command on PU 1 finishes before the long one on PU 0");
}

void test_nop_barrier_semaphore(Bench& b) {
  b.single(plain(kOpNop, 0x700));

  // barrier on PU 0 holds the next PU 1 command until PU 0 is done
  b.hw.mark_first_reads();
  b.sb.stage(b.sb.gemm(spec(16, 512, 64, kInt8, kOutFp32, 1), 0x701));
  b.sb.stage(plain(kOpBarrier, 0x702, 1));
  b.sb.stage(b.sb.gemm(spec(1, 64, 32, kInt8, kOutFp32, 2), 0x703));
  b.sb.doorbell();
  b.sb.drain(3, kDrainBudget);
  b.sb.check(b.hw.first_ar_cycle[1] > b.hw.last_b_cycle[0], "PU 1 reads only after the barrier released");

  // semaphore add, a passing wait, and a signal on retire
  b.sb.stage(semaphore(kSemAdd, 2, 5, 0x704, 3));
  b.sb.stage(semaphore(kSemWait, 2, 5, 0x705));
  Header signal;
  signal.opcode            = kOpNop;
  signal.tag               = 0x706;
  signal.sem_signal_en     = true;
  signal.sem_signal_idx    = 7;
  signal.sem_signal_amount = 3;
  b.sb.stage(encode_header(signal));
  b.sb.doorbell();
  b.sb.drain(3, kDrainBudget);

  // a wait that only the host can release
  b.sb.stage(semaphore(kSemWait, 9, 1, 0x707), false);
  b.sb.stage(plain(kOpNop, 0x708), false);
  b.sb.doorbell();
  b.hw.run(600);
  b.sb.check(b.sb.cpl_tail_now() == b.model.cpl_tail, "a blocked semaphore wait retires nothing");
  b.hw.apb_write(static_cast<uint16_t>(kRegSemBase + 4 * 9), 1);
  b.model.write_sem(9, 1);
  b.sb.drain(2, kDrainBudget);

  // a wait on the header field
  Header waiting;
  waiting.opcode         = kOpNop;
  waiting.tag            = 0x709;
  waiting.sem_wait_en    = true;
  waiting.sem_wait_idx   = 7;
  waiting.sem_wait_value = 3;
  b.single(encode_header(waiting));
  b.single(plain(kOpBarrier, 0x70A, 0));
}

// ============================================================================
// Illegal and unsupported commands
// ============================================================================

void test_illegal_command(Bench& b) {
  b.sb.stage(b.sb.gemm(spec(8, 64, 32, kInt8, kOutFp32), 0x800));
  GemmSpec bad = spec(8, 64, 32, kInt8, kOutFp32);
  CmdSlot  slot = b.sb.gemm(bad, 0x801);
  slot.words[3] &= ~0xFFFFull;  // M = 0
  b.sb.stage(slot);
  b.sb.stage(plain(kOpNop, 0x802));
  b.sb.stage(plain(kOpNop, 0x803));
  b.sb.doorbell();
  const unsigned fetched = b.sb.drain_halted(kDrainBudget);
  b.sb.check(fetched >= 2, "the illegal command was fetched");
  b.sb.check((b.hw.apb_read(kRegIrqStatus) & kIrqErrorBit) != 0, "ERROR cause raised");
  b.hw.run(50);
  b.sb.check(b.hw.msi_count == 1, "one MSI for the error, got " + std::to_string(b.hw.msi_count));
  b.sb.check_error_log();
  b.sb.clear_error();
  b.sb.drain(static_cast<unsigned>(b.sb.queue.size()), kDrainBudget);
  b.hw.apb_write(kRegIrqStatus, kIrqErrorBit);
  b.model.write_irq_status(kIrqErrorBit);
  b.single(b.sb.gemm(spec(8, 64, 32, kInt8, kOutFp32, 2), 0x804));

  // an unknown opcode and a reserved header bit
  b.sb.stage(plain(0x0A, 0x805));
  b.sb.doorbell();
  b.sb.drain_halted(kDrainBudget);
  b.sb.check_error_log();
  b.sb.clear_error();
  CmdSlot reserved = plain(kOpNop, 0x806);
  reserved.words[0] |= 1ull << 12;
  b.sb.stage(reserved);
  b.sb.doorbell();
  b.sb.drain_halted(kDrainBudget);
  b.sb.check_error_log();
  b.sb.clear_error();
  b.single(plain(kOpNop, 0x807));
}

void test_unsupported(Bench& b) {
  // an unsupported GEMM may read its operands before it gives up
  b.sb.irregular = true;
  b.sb.stage(plain(kOpAttention, 0x900 + kOpAttention, 1));

  // a legal MOE body of one token and one expert, scales of 1.0
  CmdSlot moe  = plain(kOpMoe, 0x900 + kOpMoe, 1);
  moe.words[3] = 1 | (1ull << 16) | (1ull << 24);
  moe.words[4] = 1 | (1ull << 16) | (uint64_t{0x3F800000} << 32);
  moe.words[5] = 0x3F800000 | (uint64_t{0x3F800000} << 32);
  moe.words[6] = 0x3F800000;
  b.sb.stage(moe);

  // a legal VECTOR whose operator is not built
  VectorBody topk;
  topk.op       = VecOp::kTopk;
  topk.rows     = 1;
  topk.cols     = 16;
  topk.topk_k   = 2;
  topk.scale    = 1.0f;
  topk.x_addr   = 0x100000;
  topk.y_addr   = 0x200000;
  topk.x_stride = 64;
  topk.y_stride = 64;
  Header header;
  header.opcode  = kOpVector;
  header.pu_mask = 1;
  header.tag     = 0x900 + kOpVector;
  b.sb.stage(encode_vector(header, topk));
  GemmSpec s = spec(8, 64, 32, kInt8, kOutFp32, 0x3);
  s.policy   = kPolIsS;
  b.sb.stage(b.sb.gemm(s, 0x910));
  s          = spec(8, 200, 64, kInt8, kOutFp32);
  s.dataflow = kDfIs;
  b.sb.stage(b.sb.gemm(s, 0x911));
  b.sb.stage(plain(kOpNop, 0x912));
  b.sb.doorbell();
  b.sb.drain(6, kDrainBudget);
}

// ============================================================================
// HBM errors and abort
// ============================================================================

void error_flow(Bench& b, unsigned pu, uint8_t resp, bool weight_burst) {
  b.sb.irregular = true;
  const uint16_t mask = static_cast<uint16_t>(1u << pu);
  const uint16_t other = static_cast<uint16_t>(1u << (1 - pu));

  // Records are not polled while the fault is awaited, so no bound is checked here.
  b.sb.stage(b.sb.gemm(spec(8, 64, 32, kInt8, kOutFp32, other), 0xA00), false);
  CmdSlot target = weight_burst ? b.sb.gemm(spec(32, 1024, 128, kInt8, kOutFp32, mask), 0xA01)
                                : b.sb.gemm(spec(8, 256, 64, kFp8, kOutBf16, mask), 0xA01);
  const GemmArgs args = decode_gemm(target);
  b.sb.stage(target, false);
  b.sb.stage(plain(kOpNop, 0xA02), false);
  b.sb.stage(b.sb.gemm(spec(8, 64, 32, kInt8, kOutFp32, other), 0xA03), false);

  PortFault fault;
  fault.armed        = true;
  fault.pu           = pu;
  fault.resp         = resp;
  fault.address      = weight_burst ? args.w_addr + 96 * 1024 : args.x_addr + 3 * args.x_stride;
  b.hw.faults        = {fault};
  const uint8_t code = resp == 2 ? kErrRdSlverr : kErrRdDecerr;

  b.sb.doorbell();
  uint64_t waited = 0;
  while (!b.hw.faults[0].hit && waited++ < kDrainBudget) {
    b.hw.tick();
  }
  const PortFault& seen = b.hw.faults[0];
  b.sb.check(seen.hit, "the faulty burst was issued");
  if (weight_burst) {
    b.sb.check(seen.hit_id == 0, "the fault hit a weight-class burst");
    b.sb.check(b.hw.weight_stalls(pu) > 0, "the weight FIFO was full before the fault");
  } else {
    b.sb.check(seen.hit_id != 0, "the fault hit a reserved burst");
  }
  b.model.faults.push_back(HbmFault{pu, seen.address, code, seen.hit_addr});

  b.sb.drain_halted(kDrainBudget);
  b.hw.run(50);
  b.sb.check(b.hw.msi_count == 1, "one MSI for the error, got " + std::to_string(b.hw.msi_count));
  b.sb.check_error_log();
  b.sb.check(b.hw.quiet_ports(), "the stopped work item drained its AXI transactions");
  b.sb.clear_error();
  b.sb.drain(static_cast<unsigned>(b.sb.queue.size()), kDrainBudget);
  b.single(b.sb.gemm(spec(8, 96, 48, kInt8, kOutInt8, mask), 0xA04));
}

void test_slverr_weight_fifo_full(Bench& b) {
  error_flow(b, 0, 2, true);
}

void test_decerr_reserved(Bench& b) {
  error_flow(b, 1, 3, false);
}

// ============================================================================
// Memory ordering and rings
// ============================================================================

void test_read_after_write(Bench& b) {
  // the second command reads the first one's INT8 output as its activations
  GemmSpec first       = spec(8, 64, 96, kInt8, kOutInt8, 1, kDfOs);
  CmdSlot  producer    = b.sb.gemm(first, 0xB00);
  GemmArgs produced    = decode_gemm(producer);
  CmdSlot  consumer    = b.sb.gemm(spec(8, 96, 40, kInt8, kOutFp32), 0xB01);
  GemmArgs args        = decode_gemm(consumer);
  args.x_addr          = produced.y_addr;
  args.x_stride        = produced.y_stride;
  consumer             = encode_gemm(decode_header(consumer), args);
  b.sb.stage(producer);
  b.sb.stage(consumer);
  b.sb.doorbell();
  b.sb.drain(2, kDrainBudget);
}

void test_cpl_ring_full(Bench& b) {
  b.hw.apb_write(kRegCtrl, 0);
  b.sb.cpl_size    = 4;
  b.model.cpl_size = 4;
  b.hw.apb_write(kRegCplSize, 4);
  b.hw.apb_write(kRegCtrl, kCtrlEnable);
  for (unsigned i = 0; i < 6; ++i) {
    b.sb.stage(plain(kOpNop, 0xC00 + i), false);
  }
  b.sb.doorbell();
  b.hw.run(1500);
  b.sb.check(b.sb.cpl_tail_now() == 3, "a ring of four records holds three");
  const uint32_t irq = b.hw.apb_read(kRegIrqStatus);
  b.sb.check((irq & kIrqCplFullBit) != 0, "CPL_FULL raised while retirement waits");
  b.sb.check((b.hw.apb_read(kRegStatus) & kStatusBusy) != 0, "commands still in flight while the ring is full");
  b.sb.wait_visible(3, kDrainBudget);
  b.sb.read_records(3);
  b.sb.drain(3, kDrainBudget);
  b.hw.apb_write(kRegIrqStatus, kIrqCplFullBit);
}

// ============================================================================
// Resets
// ============================================================================

void test_rst_in_traffic(Bench& b) {
  b.sb.irregular = true;
  const CmdSlot first  = b.sb.gemm(spec(32, 1024, 64, kInt8, kOutFp32, 1), 0xD00);
  const CmdSlot second = b.sb.gemm(spec(8, 512, 64, kFp8, kOutBf16, 2), 0xD01);
  b.sb.stage(first);
  b.sb.stage(second);
  b.sb.doorbell();
  b.hw.run(400);
  b.hw.set_reset(true);
  b.hw.run(5);
  b.hw.set_reset(false);
  b.hw.run(2);

  // first cycle after the synchronizer: a host write and then APB
  const std::vector<uint8_t> probe = {1, 2, 3, 4, 5, 6, 7, 8};
  b.sb.check(b.hw.host_write(0x3F00, probe) == 0, "host write right after reset");
  b.sb.check(b.hw.first_cycle_checked, "first cycle after reset was sampled");
  for (const std::string& text : b.hw.reset_errors) {
    b.sb.check(false, text);
  }
  for (const std::string& name : b.hw.first_cycle_low) {
    b.sb.check(false, name + " low in the first cycle after reset");
  }
  b.sb.check(b.hw.host_read(0x3F00, 8) == probe, "host read back after reset");
  b.sb.check(b.hw.host_read(b.sb.cmd_base, 128) == first.bytes(), "ring memory kept through reset");

  // a second reset, this time with an APB access in the first cycle
  b.hw.set_reset(true);
  b.hw.run(5);
  b.hw.set_reset(false);
  b.hw.run(2);
  b.sb.check(b.hw.apb_read(kRegId) == 0x474E4D50u, "APB read right after reset");

  for (const Submitted& entry : b.sb.queue) {
    b.model.cancel(entry.slot);
  }
  b.sb.queue.clear();
  b.model.power_on_reset();
  b.sb.cmd_tail = 0;
  b.sb.cpl_head = 0;
  b.sb.setup();
  b.single(b.sb.gemm(spec(8, 64, 48, kInt8, kOutFp32, 1, kDfOs), 0xD02));
}

void test_engine_reset_in_traffic(Bench& b) {
  b.sb.irregular = true;
  b.sb.stage(b.sb.gemm(spec(32, 1024, 128, kInt8, kOutFp32, 1), 0xE00));
  b.sb.stage(b.sb.gemm(spec(8, 512, 64, kFp8, kOutBf16, 2), 0xE01));
  b.sb.doorbell();
  b.hw.run(600);
  b.hw.apb_write(kRegCtrl, kCtrlEnable | kCtrlEngReset);
  b.sb.check((b.hw.apb_read(kRegStatus) & kStatusEngRst) != 0, "STATUS.ENG_RESET while the reset runs");

  // a tail write during the reset is kept, and nothing behind it is fetched
  const CmdSlot late = plain(kOpNop, 0xE02);
  b.sb.check(b.hw.host_write(b.sb.cmd_base + 128ull * b.sb.cmd_tail, late.bytes()) == 0,
             "host port available during engine reset");
  const uint32_t kept_tail = (b.sb.cmd_tail + 1) % b.sb.cmd_size;
  b.hw.apb_write(kRegCmdTail, kept_tail);

  uint64_t waited = 0;
  while ((b.hw.apb_read(kRegCtrl) & kCtrlEngReset) != 0) {
    if (++waited > kDrainBudget) {
      b.sb.check(false, "engine reset never completed");
      return;
    }
  }

  // first cycle after it ends: the next command goes in at once
  b.sb.cmd_tail = kept_tail;
  for (const Submitted& entry : b.sb.queue) {
    b.model.cancel(entry.slot);
  }
  b.sb.queue.clear();
  b.model.engine_reset(kept_tail);
  b.sb.check(b.hw.apb_read(kRegCmdHead) == kept_tail, "CMD_HEAD set to the tail seen at the end of the reset");
  b.sb.check(b.sb.cpl_tail_now() == b.model.cpl_tail, "no completion records for cancelled commands");
  b.sb.check(b.hw.quiet_ports(), "PUs drained their AXI transactions");
  b.single(b.sb.gemm(spec(8, 64, 48, kInt8, kOutFp32, 1, kDfOs), 0xE03));
  b.single(b.sb.gemm(spec(1, 64, 32, kFp8, kOutFp8, 2), 0xE04));
}

void test_latency_200_reorder(Bench& b) {
  b.sb.stage(b.sb.gemm(spec(32, 512, 96, kInt8, kOutFp32, 1), 0xF00));
  b.sb.stage(b.sb.gemm(spec(8, 300, 64, kFp8, kOutBf16, 2), 0xF01));
  b.sb.doorbell();
  b.sb.drain(2, kDrainBudget);
  b.sb.check(b.hw.weight_stalls(0) > 0, "RREADY backpressure seen on PU 0");
}

// ============================================================================
// Constrained-random GEMMs
// ============================================================================

constexpr uint32_t kRandomKMax    = 640;
constexpr uint32_t kRandomNsMax   = 144;
constexpr uint32_t kRandomShortK  = 96;
constexpr unsigned kOff32Percent  = 85;
constexpr unsigned kStatusPolls   = 40;

enum class ShortK { kAvoid, kAllow, kOnly };

unsigned popcount(uint16_t mask) {
  return static_cast<unsigned>(std::bitset<16>(mask).count());
}

// OS tiles per work item, from the cycle model of the specification
uint64_t os_tiles(unsigned dim, uint32_t m, uint32_t n_shard) {
  const uint64_t cols = dim * dim / shape_rows(dim, m);
  return ceil_div(ceil_div(n_shard, dim), cols / dim);
}

// An OS work item of several tiles with fewer steps per tile than the 16-lane
// epilogue takes (R x C / 16 cycles) is set by the result writes and the
// epilogue reads of the accumulator buffer. Such shapes run bit-exact in every
// random test, and random_short_k checks their bound. The full-rate tests
// still leave them out, so that their draws stay as they were.
bool short_k_tiles(unsigned dim, const GemmSpec& s) {
  const uint32_t ns = s.n / popcount(s.pu_mask);
  const uint8_t  df = resolve_dataflow(dim, s.dataflow, s.k, ns);
  return df == kDfOs && os_tiles(dim, s.m, ns) > 1 && round_up(s.k, 8) < uint64_t{dim} * dim / 16;
}

// categories that every random run must hit
struct Mix {
  std::vector<std::string> seen;

  void add(const std::string& name) {
    if (std::find(seen.begin(), seen.end(), name) == seen.end()) {
      seen.push_back(name);
    }
  }
  bool has(const std::string& name) const { return std::find(seen.begin(), seen.end(), name) != seen.end(); }
};

uint32_t draw_dimension(std::mt19937_64& random, uint32_t high) {
  std::uniform_int_distribution<uint32_t> value(1, high);
  std::uniform_int_distribution<unsigned> percent(0, 99);
  uint32_t                                result = value(random);
  while (result % 32 == 0 && percent(random) < kOff32Percent) {
    result = value(random);
  }
  return result;
}

GemmSpec random_spec(std::mt19937_64& random, const Config& cfg, ShortK short_k, Mix& mix) {
  const unsigned                          dim = cfg.array_dim;
  std::uniform_int_distribution<unsigned> percent(0, 99);
  std::uniform_int_distribution<unsigned> any_pu(0, cfg.num_pu - 1);
  std::uniform_int_distribution<uint32_t> any_m(1, dim);
  const uint32_t                          edges[] = {1, dim / 4, dim / 4 + 1, dim / 2, dim / 2 + 1, dim};

  for (;;) {
    GemmSpec s;
    s.m = percent(random) < 40 ? edges[percent(random) % 6] : any_m(random);

    // placement, a single PU or OS-S over a set of two or more
    if (cfg.num_pu == 1 || percent(random) < 40) {
      s.pu_mask = static_cast<uint16_t>(1u << any_pu(random));
      s.policy  = percent(random) < 50 ? kPolAuto : kPolSingle;
    } else {
      do {
        std::uniform_int_distribution<uint32_t> subset(0, (1u << cfg.num_pu) - 1);
        s.pu_mask = static_cast<uint16_t>(subset(random));
      } while (popcount(s.pu_mask) < 2);
      s.policy = percent(random) < 50 ? kPolAuto : kPolOsS;
    }
    const unsigned count = popcount(s.pu_mask);

    // dataflow request, then a shard that the request can run
    const unsigned request = percent(random);
    s.dataflow             = request < 50 ? kDfAuto : (request < 75 ? kDfOs : kDfIs);
    const unsigned rows    = shape_rows(dim, s.m);
    const unsigned cols    = dim * dim / rows;
    uint32_t       ns      = draw_dimension(random, kRandomNsMax);
    uint32_t       k_high  = s.dataflow == kDfIs ? cols : (percent(random) < 35 ? kRandomShortK : kRandomKMax);
    if (s.dataflow == kDfOs && percent(random) < 40) {
      k_high = std::max<uint32_t>(1, 2 * ns / 3);
    }
    s.k = draw_dimension(random, k_high);
    if (s.dataflow == kDfIs && percent(random) < 40) {
      ns = draw_dimension(random, std::max<uint32_t>(1, 2 * s.k / 3));
    }
    if (short_k == ShortK::kOnly) {
      std::uniform_int_distribution<uint32_t> tiles(3, 10);
      s.dataflow = kDfOs;
      s.k        = draw_dimension(random, dim * dim / 16 - 8);
      ns         = cols * tiles(random) - draw_dimension(random, dim - 1);
    }
    const uint8_t rule     = resolve_dataflow(dim, kDfAuto, s.k, ns);
    const uint8_t resolved = resolve_dataflow(dim, s.dataflow, s.k, ns);
    if (resolved == kDfIs && s.k > cols) {
      continue;
    }
    s.n = ns * count;

    s.dtype         = static_cast<uint8_t>(percent(random) % 2);
    s.out_fmt       = static_cast<uint8_t>(percent(random) % 4);
    s.residual      = percent(random) < 50;
    s.residual_bf16 = s.residual && percent(random) < 50;

    // buffer limits of the specification
    const uint64_t rsize = s.residual_bf16 ? 2 : 4;
    if (uint64_t{s.m} * round_up(s.k, 64) > 65536 ||
        4ull * ns + (s.residual ? uint64_t{s.m} * round_up(ns * rsize, 64) : 0) > 32768) {
      continue;
    }
    const bool gap = short_k_tiles(dim, s);
    if ((short_k == ShortK::kAvoid && gap) || (short_k == ShortK::kOnly && !gap)) {
      continue;
    }

    mix.add(s.dtype == kInt8 ? "INT8" : "FP8");
    mix.add("OUT_FMT " + std::to_string(s.out_fmt));
    mix.add(!s.residual ? "no residual" : (s.residual_bf16 ? "BF16 residual" : "FP32 residual"));
    mix.add(resolved == kDfOs ? "OS" : "IS");
    mix.add(s.dataflow == kDfAuto ? "automatic dataflow" : "forced dataflow");
    if (s.dataflow != kDfAuto && s.dataflow != rule) {
      mix.add(s.dataflow == kDfOs ? "OS against the rule" : "IS against the rule");
    }
    mix.add(count == 1 ? "single PU" : "OS-S");
    mix.add("R = " + std::to_string(rows));
    if (s.m == 1) {
      mix.add("M = 1");
    }
    if (s.k % 32 != 0) {
      mix.add("K off 32");
    }
    if (ns % 32 != 0) {
      mix.add("Ns off 32");
    }
    if (resolved == kDfOs && os_tiles(dim, s.m, ns) > 1) {
      mix.add("several OS tiles");
    }
    return s;
  }
}

// Batches of up to five commands share one doorbell, so several are in
// flight on both PUs at once. Cycle bounds are checked only at full rate,
// because the cycle model of the specification assumes full rate.
const char* const kMixNames[] = {
    "INT8",          "FP8",         "OUT_FMT 0",          "OUT_FMT 1",
    "OUT_FMT 2",     "OUT_FMT 3",   "no residual",        "FP32 residual",
    "BF16 residual", "OS",          "IS",                 "automatic dataflow",
    "forced dataflow", "OS against the rule", "IS against the rule", "single PU",
    "OS-S",          "R = 8",       "R = 16",             "R = 32",
    "M = 1",         "K off 32",    "Ns off 32",          "several OS tiles",
};

bool mix_complete(const Mix& mix) {
  return std::all_of(std::begin(kMixNames), std::end(kMixNames), [&](const char* name) { return mix.has(name); });
}

// At least the given number of commands is drawn, and more, up to twice as
// many, until every category of the mix has been drawn.
void random_gemms(Bench& b, uint64_t seed, unsigned commands, ShortK short_k, bool check_mix) {
  const Config&                           cfg = b.model.config();
  std::mt19937_64                         random(seed);
  std::uniform_int_distribution<unsigned> batch_size(1, 5);
  Mix                                     mix;
  unsigned                                issued       = 0;
  unsigned                                max_inflight = 0;
  uint64_t                                tag          = seed << 16;

  const unsigned limit = check_mix ? 2 * commands : commands;
  while ((issued < commands || (check_mix && issued < limit && !mix_complete(mix))) && !b.sb.hung) {
    const unsigned batch = std::min(batch_size(random), limit - issued);
    for (unsigned i = 0; i < batch; ++i) {
      const GemmSpec s = random_spec(random, cfg, short_k, mix);
      if (b.sb.verbose) {
        std::printf("  M=%u K=%u N=%u dtype=%u out=%u res=%d/%d mask=%x policy=%u df=%u\n", s.m, s.k, s.n, s.dtype,
                    s.out_fmt, s.residual ? 1 : 0, s.residual_bf16 ? 1 : 0, s.pu_mask, s.policy, s.dataflow);
      }
      b.sb.stage(b.sb.gemm(s, ++tag));
    }
    b.sb.doorbell();
    for (unsigned poll = 0; poll < kStatusPolls && max_inflight < 2; ++poll) {
      max_inflight = std::max(max_inflight, (b.hw.apb_read(kRegStatus) >> 8) & 0xFFu);
    }
    const uint64_t budget = std::max<uint64_t>(kDrainBudget, 4 * b.sb.pending_bounds(batch) + 20000);
    b.sb.drain(batch, budget);
    issued += batch;
  }

  b.sb.check(max_inflight >= 2, "several commands in flight at once, saw " + std::to_string(max_inflight));
  if (check_mix) {
    for (const char* name : kMixNames) {
      b.sb.check(mix.has(name), std::string("random mix never drew ") + name);
    }
  }
}

// Under backpressure every stall kind must have happened on the ports.
void check_stalls(Bench& b) {
  const StallCounts& seen = b.hw.stalls;
  b.sb.check(seen.ar_stalls > 0 && seen.aw_stalls > 0 && seen.w_stalls > 0,
             "AR, AW and W stalls seen: " + std::to_string(seen.ar_stalls) + ", " +
                 std::to_string(seen.aw_stalls) + ", " + std::to_string(seen.w_stalls));
  b.sb.check(seen.r_gaps > 0 && seen.interleaved > 0 && seen.b_delayed > 0,
             "R gaps, interleaved R bursts and delayed B seen: " + std::to_string(seen.r_gaps) + ", " +
                 std::to_string(seen.interleaved) + ", " + std::to_string(seen.b_delayed));
}

void test_random_full_rate_a(Bench& b) {
  random_gemms(b, 0xA11, 24, ShortK::kAvoid, true);
}

void test_random_full_rate_b(Bench& b) {
  random_gemms(b, 0xB22, 24, ShortK::kAvoid, true);
}

void test_random_backpressure_a(Bench& b) {
  random_gemms(b, 0xC33, 24, ShortK::kAllow, true);
  check_stalls(b);
}

void test_random_backpressure_b(Bench& b) {
  random_gemms(b, 0xD44, 24, ShortK::kAllow, true);
  check_stalls(b);
}

void test_random_short_k(Bench& b) {
  random_gemms(b, 0xE55, 8, ShortK::kOnly, false);
}

// ============================================================================
// Directed tests under backpressure
// ============================================================================

void test_read_after_write_backpressure(Bench& b) {
  test_read_after_write(b);
  test_back_to_back_shapes(b);
  check_stalls(b);
}

void test_slverr_weight_fifo_full_backpressure(Bench& b) {
  test_slverr_weight_fifo_full(b);
  check_stalls(b);
}

void test_decerr_reserved_backpressure(Bench& b) {
  test_decerr_reserved(b);
  check_stalls(b);
}

// The engine reset is written while both PUs have write bursts open, so the
// drain must finish their W beats and collect late B responses under stalls.
void test_engine_reset_mid_write(Bench& b) {
  b.sb.irregular = true;
  b.sb.stage(b.sb.gemm(spec(32, 96, 256, kInt8, kOutFp32, 1, kDfOs), 0x1500));
  b.sb.stage(b.sb.gemm(spec(32, 64, 224, kFp8, kOutFp32, 2, kDfOs), 0x1501));
  b.sb.doorbell();
  uint64_t waited = 0;
  while (!(b.hw.write_bursts(0) >= 4 && b.hw.writes_open(0) && b.hw.writes_open(1)) && waited++ < kDrainBudget) {
    b.hw.tick();
  }
  b.sb.check(b.hw.writes_open(0) && b.hw.writes_open(1), "both PUs have write bursts open at the engine reset");
  b.hw.apb_write(kRegCtrl, kCtrlEnable | kCtrlEngReset);

  waited = 0;
  while ((b.hw.apb_read(kRegCtrl) & kCtrlEngReset) != 0) {
    if (++waited > kDrainBudget) {
      b.sb.check(false, "engine reset never completed");
      return;
    }
  }
  b.sb.check(b.hw.quiet_ports(), "every open burst got its W beats and its B before the reset ended");
  const uint32_t tail = b.sb.cmd_tail;
  for (const Submitted& entry : b.sb.queue) {
    b.model.cancel(entry.slot);
  }
  b.sb.queue.clear();
  b.model.engine_reset(tail);
  b.sb.check(b.hw.apb_read(kRegCmdHead) == tail, "CMD_HEAD at the tail after the reset");
  b.sb.check(b.sb.cpl_tail_now() == b.model.cpl_tail, "no records for the cancelled commands");
  b.single(b.sb.gemm(spec(8, 64, 48, kInt8, kOutBf16, 3), 0x1502));
  b.single(b.sb.gemm(spec(17, 80, 40, kFp8, kOutInt8, 1), 0x1503));
}

void test_engine_reset_mid_write_backpressure(Bench& b) {
  test_engine_reset_mid_write(b);
  check_stalls(b);
}

// ============================================================================
// Every PU
// ============================================================================

uint16_t all_pus(const Config& cfg) {
  return static_cast<uint16_t>((1u << cfg.num_pu) - 1u);
}

void test_os_s_all_pus(Bench& b) {
  const unsigned count = b.model.config().num_pu;
  GemmSpec       gemv  = spec(1, 300, 40 * count, kInt8, kOutBf16, all_pus(b.model.config()));
  gemv.policy          = kPolOsS;
  b.single(b.sb.gemm(gemv, 0x1100));

  GemmSpec fp8      = spec(1, 200, 24 * count, kFp8, kOutFp32, all_pus(b.model.config()));
  fp8.residual      = true;
  fp8.residual_bf16 = true;
  b.single(b.sb.gemm(fp8, 0x1101));

  GemmSpec gemm = spec(9, 96, 36 * count, kInt8, kOutInt8, all_pus(b.model.config()), kDfIs);
  b.single(b.sb.gemm(gemm, 0x1102));

  for (unsigned pu = 0; pu < count; ++pu) {
    b.sb.check(!b.hw.written_bytes[pu].empty(), "PU " + std::to_string(pu) + " wrote its shard");
  }
}

// A one-PU mask leaves every other PU's ports idle.
void test_single_pu_mask(Bench& b) {
  const unsigned count = b.model.config().num_pu;
  for (unsigned target : {count - 1, 0u}) {
    b.hw.mark_first_reads();
    for (unsigned pu = 0; pu < count; ++pu) {
      b.hw.written_bytes[pu].clear();
    }
    GemmSpec s = spec(5, 130, 70, kFp8, kOutFp8, static_cast<uint16_t>(1u << target));
    s.policy   = kPolSingle;
    b.single(b.sb.gemm(s, 0x1200 + target));
    for (unsigned pu = 0; pu < count; ++pu) {
      const bool used = b.hw.first_ar_cycle[pu] != std::numeric_limits<uint64_t>::max();
      b.sb.check(used == (pu == target), "PU " + std::to_string(pu) + (used ? " read" : " did not read") +
                                             " for a command on PU " + std::to_string(target));
      b.sb.check(b.hw.written_bytes[pu].empty() == (pu != target),
                 "PU " + std::to_string(pu) + " writes for a command on PU " + std::to_string(target));
    }
  }
}

// Runs until every armed fault has been hit, or the block has settled in the
// error halt and can issue nothing more.
void await_faults(Bench& b) {
  const uint64_t end = b.hw.cycle() + kDrainBudget;
  while (b.hw.cycle() < end) {
    b.hw.run(200);
    if (std::all_of(b.hw.faults.begin(), b.hw.faults.end(), [](const PortFault& fault) { return fault.hit; })) {
      return;
    }
    const uint32_t status = b.hw.apb_read(kRegStatus);
    if ((status & kStatusErrHalt) != 0 && (status & kStatusBusy) == 0) {
      return;
    }
  }
}

// Records of an error drain, the halt that follows and the recovery. Commands
// staged while the ring is halted must not be fetched until CLEAR_ERROR.
void check_halt_and_recover(Bench& b, unsigned expected_msi) {
  b.sb.drain_halted(kDrainBudget);
  b.hw.run(50);
  b.sb.check(b.hw.msi_count == expected_msi,
             "MSI writes " + std::to_string(b.hw.msi_count) + " expected " + std::to_string(expected_msi));
  b.sb.check((b.hw.apb_read(kRegIrqStatus) & kIrqErrorBit) != 0, "ERROR cause raised");
  b.sb.check_error_log();
  b.sb.check(b.hw.quiet_ports(), "stopped work items drained their AXI transactions");

  const uint32_t head = b.hw.apb_read(kRegCmdHead);
  b.sb.stage(plain(kOpNop, 0x13F0), false);
  b.sb.doorbell();
  b.hw.run(400);
  const uint32_t status = b.hw.apb_read(kRegStatus);
  b.sb.check((status & kStatusErrHalt) != 0, "STATUS.ERR_HALT holds while the error is not cleared");
  b.sb.check(b.hw.apb_read(kRegCmdHead) == head, "no fetch while halted");
  b.sb.check(b.sb.cpl_tail_now() == b.model.cpl_tail, "no record while halted");

  b.sb.clear_error();
  b.sb.drain(static_cast<unsigned>(b.sb.queue.size()), kDrainBudget);
  b.hw.apb_write(kRegIrqStatus, kIrqErrorBit);
  b.model.write_irq_status(kIrqErrorBit);
  b.model.faults.clear();
}

// One OS-S command over every PU gets SLVERR on a weight burst of two of its
// PUs. Each shard sits at the same local address, so the two failing bursts
// have one address and the record does not depend on which came first. With
// a stagger, the later PU starts its work item only after the first PU has
// failed, and that item must still run, because an error cancels only later
// commands.
void slverr_two_pus(Bench& b, bool stagger) {
  b.sb.irregular       = true;
  const Config&  cfg   = b.model.config();
  const unsigned count = cfg.num_pu;
  const unsigned low   = count > 4 ? 3 : 0;
  const unsigned high  = count > 4 ? 12 : count - 1;
  const uint16_t every = all_pus(cfg);

  if (stagger) {
    b.sb.stage(b.sb.gemm(spec(16, 1024, 64, kInt8, kOutFp32, 1u << high), 0x1300), false);
  } else {
    b.sb.stage(plain(kOpNop, 0x1300), false);
  }
  GemmSpec os   = spec(8, 1024, 64 * count, kInt8, kOutBf16, every, kDfOs);
  os.policy     = kPolOsS;
  CmdSlot  slot = b.sb.gemm(os, 0x1301);
  const GemmArgs args = decode_gemm(slot);
  b.sb.stage(slot, false);
  b.sb.stage(plain(kOpNop, 0x1302), false);
  b.sb.stage(b.sb.gemm(spec(8, 64, 32, kInt8, kOutFp32, 1u << low), 0x1303), false);

  b.hw.faults.clear();
  for (unsigned pu : {low, high}) {
    PortFault fault;
    fault.armed   = true;
    fault.pu      = pu;
    fault.resp    = 2;
    fault.address = args.w_addr + (stagger ? 8 : 40) * 1024;
    b.hw.faults.push_back(fault);
  }
  b.sb.doorbell();
  await_faults(b);
  for (const PortFault& fault : b.hw.faults) {
    b.sb.check(fault.hit && fault.hit_id == 0,
               "the failing weight burst of PU " + std::to_string(fault.pu) + " was issued");
    b.model.faults.push_back(HbmFault{fault.pu, fault.address, kErrRdSlverr, fault.hit_addr});
  }
  if (stagger) {
    b.sb.check(b.hw.faults[1].hit_cycle > b.hw.faults[0].hit_cycle + b.hw.read_latency,
               "PU " + std::to_string(high) + " issued its failing burst after PU " + std::to_string(low) +
                   " had failed");
  }
  check_halt_and_recover(b, 1);

  // every PU again, and the two that failed alone
  GemmSpec clean = spec(4, 160, 48 * count, kFp8, kOutFp32, every);
  b.single(b.sb.gemm(clean, 0x1304));
  b.single(b.sb.gemm(spec(8, 96, 48, kInt8, kOutInt8, 1u << low), 0x1305));
  b.single(b.sb.gemm(spec(8, 96, 48, kInt8, kOutInt8, 1u << high), 0x1306));
}

void test_slverr_two_pus_one_command(Bench& b) {
  slverr_two_pus(b, false);
}

void test_slverr_two_pus_staggered(Bench& b) {
  slverr_two_pus(b, true);
}

// Two commands on disjoint PUs both get an error response. The later command's
// response is delayed, so the earlier command fails first and the later one
// is cancelled with its failing read still outstanding. The later command
// retires ABORTED and only the first error is logged.
void test_errors_two_commands(Bench& b) {
  b.sb.irregular       = true;
  const Config&  cfg   = b.model.config();
  const unsigned count = cfg.num_pu;
  const unsigned first = count > 4 ? 10 : 1;
  const unsigned later = count > 4 ? 5 : 0;
  const unsigned third = count > 4 ? 14 : 1;

  b.sb.stage(plain(kOpNop, 0x1400), false);
  CmdSlot failing = b.sb.gemm(spec(16, 512, 96, kInt8, kOutFp32, 1u << first), 0x1401);
  CmdSlot delayed = b.sb.gemm(spec(8, 256, 64, kFp8, kOutBf16, 1u << later), 0x1402);
  b.sb.stage(failing, false);
  b.sb.stage(delayed, false);
  b.sb.stage(plain(kOpNop, 0x1403), false);
  b.sb.stage(b.sb.gemm(spec(8, 64, 32, kInt8, kOutFp32, 1u << third), 0x1404), false);

  PortFault early;
  early.armed    = true;
  early.pu       = first;
  early.resp     = 3;
  early.address  = decode_gemm(failing).x_addr;
  PortFault late = early;
  late.pu        = later;
  late.resp      = 2;
  late.address   = decode_gemm(delayed).x_addr;
  late.delay     = 400;
  b.hw.faults    = {early, late};

  b.sb.doorbell();
  await_faults(b);
  b.sb.check(b.hw.faults[0].hit && b.hw.faults[1].hit, "both failing reads were issued");
  b.model.faults.push_back(HbmFault{first, early.address, kErrRdDecerr, b.hw.faults[0].hit_addr});
  check_halt_and_recover(b, 1);

  GemmSpec clean = spec(3, 100, 20 * count, kInt8, kOutBf16, all_pus(cfg));
  b.single(b.sb.gemm(clean, 0x1405));
}

// The failing commands stop on their X reads, so on two PUs the base test
// writes only six one-beat bursts. A GEMM with longer Y rows follows, so that
// the backpressure mode meets enough AW and W traffic to stall both.
void test_errors_two_commands_backpressure(Bench& b) {
  test_errors_two_commands(b);
  const Config& cfg = b.model.config();
  b.single(b.sb.gemm(spec(8, 128, 256 * cfg.num_pu, kInt8, kOutFp32, all_pus(cfg)), 0x1406));
  check_stalls(b);
}

// ============================================================================
// Performance target
// ============================================================================

// The projection with its activations gathered over the ring (X_GATHER).
void test_perf(Bench& b) {
  GemmSpec s = spec(8, 4096, 4096, kInt8, kOutBf16, 0xFFFF, kDfOs);
  s.policy   = kPolOsS;
  s.x_gather = true;
  b.single(b.sb.gemm(s, 0x1000));
  const uint64_t cycles = b.sb.measured.empty() ? 0 : b.sb.measured.back();
  std::printf("perf: 4096x4096 INT8 M=8 OS-S with X_GATHER 16 PUs Lr=150: %llu cycles, limit 9000, cycle-model bound %llu\n",
              static_cast<unsigned long long>(cycles),
              static_cast<unsigned long long>(b.sb.outcomes.empty() ? 0 : b.sb.outcomes.back().bound));
  b.sb.check(cycles != 0 && cycles <= 9000, "projection within 9000 cycles");
}

// The per-PU share of the projection. The 9,000-cycle target is printed but not
// checked, because it applies to GnCfgFull.
void test_perf_dual(Bench& b) {
  GemmSpec s = spec(8, 4096, 512, kInt8, kOutBf16, 0x3);
  s.policy   = kPolOsS;
  const CmdSlot  slot = b.sb.gemm(s, 0x1001);
  const GemmPlan plan = plan_gemm(b.model.config(), slot);
  b.sb.check(plan.items.size() == 2 && plan.items[0].n_shard == 256 && plan.items[1].n_shard == 256 &&
                 plan.items[0].dataflow == kDfOs && plan.items[1].dataflow == kDfOs,
             "two OS work items of Ns = 256");
  b.single(slot);
  const uint64_t cycles = b.sb.measured.empty() ? 0 : b.sb.measured.back();
  const uint64_t bound  = b.sb.outcomes.empty() ? 0 : b.sb.outcomes.back().bound;
  b.sb.check(cycles != 0 && bound != 0, "the projection retired and was timed");
  std::printf("perf-dual: M=8 K=4096 N=512 INT8 to BF16, OS-S over 2 PUs (Ns=256), Lr=150, Lb=60\n");
  std::printf("perf-dual: measured %llu cycles from the CMD_TAIL write to CPL_TAIL moving past the record\n",
              static_cast<unsigned long long>(cycles));
  std::printf("perf-dual: cycle-model bound %llu cycles (checked)\n", static_cast<unsigned long long>(bound));
  std::printf("perf-dual: 16-PU target 9000 cycles, %s by this per-PU proxy (reported, not checked, because the "
              "target applies to GnCfgFull under make perf)\n",
              cycles != 0 && cycles <= 9000 ? "met" : "missed");
}

#include "gn_thermal_tests.cpp"

// ============================================================================
// Error record rules
// ============================================================================

PortFault read_fault(unsigned pu, uint8_t resp, uint64_t address) {
  PortFault fault;
  fault.armed   = true;
  fault.pu      = pu;
  fault.resp    = resp;
  fault.address = address;
  return fault;
}

// an OS-S GEMM over PUs 0 and 1 long enough to outlast a read latency, and a
// NOP behind it
CmdSlot stage_os_pair(Bench& b, uint64_t tag) {
  GemmSpec g = spec(8, 2048, 512, kInt8, kOutFp32, 3, kDfOs);
  g.policy   = kPolOsS;
  const CmdSlot slot = b.sb.gemm(g, tag);
  b.sb.stage(slot, false);
  b.sb.stage(plain(kOpNop, tag + 1), false);
  return slot;
}

// An OS-S GEMM fails on PU 0 with a read SLVERR, while the HBM model holds
// PU 1's read ports past the watchdog. The watchdog still covers the failed
// command and cancels PU 1's item, which raises no AR once its held ARs are
// taken. The record keeps PU 0's error and no second error record follows.
void test_watchdog_after_error(Bench& b) {
  constexpr uint32_t kLimit = 2000;
  constexpr uint64_t kHold  = 5000;
  b.sb.irregular       = true;
  b.hw.log_reads       = true;
  const GemmArgs args  = decode_gemm(stage_os_pair(b, 0x1500));
  const PortFault fault = read_fault(0, 2, args.x_addr + args.x_stride);
  b.hw.faults          = {fault};
  b.hw.apb_write(kRegWatchdog, kLimit);
  const uint64_t start    = b.hw.cycle();
  const uint64_t hold_end = start + kHold;
  b.hw.ar_hold_until[2]   = hold_end;
  b.hw.ar_hold_until[3]   = hold_end;
  b.sb.doorbell();
  uint64_t waited = 0;
  while (!b.hw.faults[0].hit && waited++ < kDrainBudget) {
    b.hw.tick();
  }
  b.sb.check(b.hw.faults[0].hit && b.hw.faults[0].hit_cycle + b.hw.read_latency < start + kLimit,
             "PU 0's failing read was answered before the watchdog expiry");
  b.model.faults.push_back(HbmFault{0, fault.address, kErrRdSlverr, b.hw.faults[0].hit_addr});

  check_halt_and_recover(b, 1);
  b.sb.check(b.hw.ar_held_cycles[2] + b.hw.ar_held_cycles[3] > 0, "PU 1's ARs waited on the held ports");
  b.sb.check(ar_count(b, 1, hold_end, b.hw.cycle()) == 0, "PU 1 raised no AR after the hold");
  const uint64_t taken = b.sb.measured.empty() ? 0 : b.sb.measured.front();
  std::printf("watchdog_after_error: record %llu cycles after the doorbell, hold %llu, WATCHDOG %u\n",
              static_cast<unsigned long long>(taken), static_cast<unsigned long long>(kHold), kLimit);
  b.sb.check(taken > kHold && taken < kHold + 2 * b.hw.read_latency + 600,
             "the failed GEMM retired " + std::to_string(taken) + " cycles after the doorbell, hold " +
                 std::to_string(kHold));
  b.hw.apb_write(kRegWatchdog, 0);
  b.single(b.sb.gemm(spec(8, 96, 96, kInt8, kOutInt8, 3), 0x1502));
}

// One OS-S GEMM fails on both PUs with different codes and addresses: PU 1
// on its first X read with DECERR, PU 0 on a weight burst far into its
// stream with SLVERR. PU 1 reports first, and the lowest failing PU still
// gives the code, the address and the record's PU.
void test_error_codes_two_pus(Bench& b) {
  b.sb.irregular        = true;
  const GemmArgs  args  = decode_gemm(stage_os_pair(b, 0x1510));
  const PortFault low   = read_fault(0, 2, args.w_addr + 160 * 1024);
  const PortFault high  = read_fault(1, 3, args.x_addr);
  b.hw.faults           = {low, high};
  b.sb.doorbell();
  await_faults(b);
  const PortFault& seen_low  = b.hw.faults[0];
  const PortFault& seen_high = b.hw.faults[1];
  b.sb.check(seen_low.hit && seen_high.hit, "both failing reads were issued");
  b.sb.check(seen_high.hit_cycle + 2 * b.hw.read_latency < seen_low.hit_cycle,
             "PU 1 failed well before PU 0's failing burst");
  b.model.faults.push_back(HbmFault{0, low.address, kErrRdSlverr, seen_low.hit_addr});
  b.model.faults.push_back(HbmFault{1, high.address, kErrRdDecerr, seen_high.hit_addr});
  check_halt_and_recover(b, 1);
  b.single(b.sb.gemm(spec(8, 96, 96, kInt8, kOutInt8, 3), 0x1512));
}

// Two GEMMs on disjoint PUs both fail, the later one first: its first X read
// gets DECERR while the earlier GEMM's error lies far into its weight stream.
// The later GEMM keeps FAILED with its own record, the earlier one fails with
// its own, and the error log holds the two in the order of the failures.
void test_errors_later_first(Bench& b) {
  b.sb.irregular        = true;
  const CmdSlot earlier = b.sb.gemm(spec(32, 1024, 128, kInt8, kOutFp32, 1), 0x1520);
  const CmdSlot later   = b.sb.gemm(spec(8, 256, 64, kFp8, kOutBf16, 2), 0x1521);
  b.sb.stage(earlier, false);
  b.sb.stage(later, false);
  b.sb.stage(plain(kOpNop, 0x1522), false);

  const PortFault slow  = read_fault(0, 2, decode_gemm(earlier).w_addr + 96 * 1024);
  const PortFault quick = read_fault(1, 3, decode_gemm(later).x_addr);
  b.hw.faults           = {slow, quick};
  b.sb.doorbell();
  await_faults(b);
  b.sb.check(b.hw.faults[0].hit && b.hw.faults[1].hit, "both failing reads were issued");
  b.sb.check(b.hw.faults[1].hit_cycle + 2 * b.hw.read_latency < b.hw.faults[0].hit_cycle,
             "the later GEMM failed well before the earlier one");
  b.model.faults.push_back(HbmFault{0, slow.address, kErrRdSlverr, b.hw.faults[0].hit_addr});
  b.model.faults.push_back(HbmFault{1, quick.address, kErrRdDecerr, b.hw.faults[1].hit_addr});
  b.model.early_failures.push_back(0x1521);
  check_halt_and_recover(b, 1);
  b.sb.check(b.model.early_failures.empty(), "the later GEMM was retired as failing first");
  b.single(b.sb.gemm(spec(8, 96, 96, kInt8, kOutInt8, 3), 0x1523));
}

// ============================================================================
// Runner
// ============================================================================

// kBoth tests are written for any PU count and run in both builds.
enum class Group { kDual, kFull, kBoth, kDualAlone };

enum class Traffic { kFullRate, kBackpressure };

struct TestCase {
  const char*                 name;
  std::function<void(Bench&)> body;
  unsigned                    read_latency;
  unsigned                    write_latency;
  Group                       group;
  Traffic                     traffic = Traffic::kFullRate;
};

const std::vector<TestCase>& all_tests() {
  static const std::vector<TestCase> tests = {
      {"registers", test_registers, 150, 60, Group::kDual},
      {"thermal_registers", test_thermal_registers, 150, 60, Group::kDual},
      {"thermal_levels", test_thermal_levels, 150, 60, Group::kDual},
      {"thermal_throttle_mid_gemm", test_thermal_throttle_mid_gemm, 150, 60, Group::kDual},
      {"thermal_throttle_duty4", test_thermal_throttle_duty4, 150, 60, Group::kDual},
      {"thermal_throttle_backpressure", test_thermal_throttle_backpressure, 150, 60, Group::kDual,
       Traffic::kBackpressure},
      {"thermal_resets", test_thermal_resets, 150, 60, Group::kDual},
      {"thermal_critical_mid_gemm", test_thermal_critical_mid_gemm, 150, 60, Group::kDual},
      {"thermal_critical_idle", test_thermal_critical_idle, 150, 60, Group::kDual},
      {"thermal_critical_mid_gemm_backpressure", test_thermal_critical_mid_gemm_backpressure, 150, 60, Group::kDual,
       Traffic::kBackpressure},
      {"thermal_critical_during_abort", test_thermal_critical_during_abort, 150, 60, Group::kDual},
      {"thermal_critical_engine_reset", test_thermal_critical_engine_reset, 150, 60, Group::kDual},
      {"thermal_critical_with_slverr", test_thermal_critical_with_slverr, 150, 60, Group::kDual},
      {"thermal_critical_at_finish", test_thermal_critical_at_finish, 150, 60, Group::kDual},
      {"perf_stall_weight", test_perf_stall_weight, 150, 60, Group::kDual},
      {"perf_stall_result", test_perf_stall_result, 150, 60, Group::kDual},
      {"thermal_duty_write_timing", test_thermal_duty_write_timing, 150, 60, Group::kDual},
      {"thermal_reduce_throttled", test_thermal_reduce_throttled, 150, 60, Group::kDual},
      {"thermal_counters", test_thermal_counters, 150, 60, Group::kDual},
      {"thermal_sensor_silent", test_thermal_sensor_silent, 150, 60, Group::kDual},
      {"thermal_disable_while_set", test_thermal_disable_while_set, 150, 60, Group::kDual},
      {"thermal_throttle_m32", test_thermal_throttle_m32, 150, 60, Group::kDual},
      {"gemv_int8_os", test_gemv_int8_os, 150, 60, Group::kDual},
      {"gemv_int8_small", test_gemv_int8_small, 150, 60, Group::kDual},
      {"gemv_int8_is", test_gemv_int8_is, 150, 60, Group::kDual},
      {"gemv_fp8", test_gemv_fp8, 150, 60, Group::kDual},
      {"gemm_int8_formats", test_gemm_int8_formats, 150, 60, Group::kDual},
      {"gemm_fp8_formats", test_gemm_fp8_formats, 150, 60, Group::kDual},
      {"dataflow_is_rule", test_dataflow_is_rule, 150, 60, Group::kDual},
      {"dataflow_os_rule", test_dataflow_os_rule, 150, 60, Group::kDual},
      {"dataflow_is_override", test_dataflow_is_override, 150, 60, Group::kDual},
      {"dataflow_os_override", test_dataflow_os_override, 150, 60, Group::kDual},
      {"os_split_two_pus", test_os_split_two_pus, 150, 60, Group::kDual},
      {"weights_shared_across_batch", test_weights_shared_across_batch, 150, 60, Group::kDual},
      {"back_to_back_shapes", test_back_to_back_shapes, 150, 60, Group::kDual},
      {"disjoint_out_of_order", test_disjoint_out_of_order, 150, 60, Group::kDual},
      {"nop_barrier_semaphore", test_nop_barrier_semaphore, 150, 60, Group::kDual},
      {"illegal_command", test_illegal_command, 150, 60, Group::kDual},
      {"unsupported", test_unsupported, 150, 60, Group::kDual},
      {"slverr_weight_fifo_full", test_slverr_weight_fifo_full, 150, 60, Group::kDual},
      {"decerr_reserved", test_decerr_reserved, 150, 60, Group::kDual},
      {"read_after_write", test_read_after_write, 100, 250, Group::kDual},
      {"cpl_ring_full", test_cpl_ring_full, 150, 60, Group::kDual},
      {"rst_in_traffic", test_rst_in_traffic, 150, 60, Group::kDual},
      {"engine_reset_in_traffic", test_engine_reset_in_traffic, 150, 60, Group::kDual},
      {"latency_200_reorder", test_latency_200_reorder, 200, 60, Group::kDual},
      {"random_full_rate_a", test_random_full_rate_a, 150, 60, Group::kDual},
      {"random_full_rate_b", test_random_full_rate_b, 200, 60, Group::kDual},
      {"random_backpressure_a", test_random_backpressure_a, 150, 60, Group::kDual, Traffic::kBackpressure},
      {"random_backpressure_b", test_random_backpressure_b, 200, 60, Group::kDual, Traffic::kBackpressure},
      {"random_short_k", test_random_short_k, 150, 60, Group::kDual},
      {"read_after_write_backpressure", test_read_after_write_backpressure, 100, 250, Group::kDual,
       Traffic::kBackpressure},
      {"slverr_weight_fifo_full_backpressure", test_slverr_weight_fifo_full_backpressure, 150, 60, Group::kDual,
       Traffic::kBackpressure},
      {"decerr_reserved_backpressure", test_decerr_reserved_backpressure, 150, 60, Group::kDual,
       Traffic::kBackpressure},
      {"engine_reset_mid_write", test_engine_reset_mid_write, 150, 60, Group::kDual},
      {"engine_reset_mid_write_backpressure", test_engine_reset_mid_write_backpressure, 150, 60, Group::kDual,
       Traffic::kBackpressure},
      {"rst_in_traffic_backpressure", test_rst_in_traffic, 150, 60, Group::kDual, Traffic::kBackpressure},
      {"os_s_all_pus", test_os_s_all_pus, 150, 60, Group::kBoth},
      {"single_pu_mask", test_single_pu_mask, 150, 60, Group::kBoth},
      {"slverr_two_pus_one_command", test_slverr_two_pus_one_command, 150, 60, Group::kBoth},
      {"slverr_two_pus_staggered", test_slverr_two_pus_staggered, 150, 60, Group::kBoth},
      {"errors_two_commands", test_errors_two_commands, 150, 60, Group::kBoth},
      {"errors_two_commands_backpressure", test_errors_two_commands_backpressure, 150, 60, Group::kBoth,
       Traffic::kBackpressure},
      {"watchdog_after_error", test_watchdog_after_error, 150, 60, Group::kDual},
      {"error_codes_two_pus", test_error_codes_two_pus, 150, 60, Group::kDual},
      {"errors_later_first", test_errors_later_first, 150, 60, Group::kDual},
      {"perf", test_perf, 150, 60, Group::kFull},
      {"perf_dual", test_perf_dual, 150, 60, Group::kDualAlone},
  };
  return tests;
}

const std::vector<TestCase>& vector_tests();

#include "gn_collective_tests.h"
#include "gn_vector_tests.h"
#include "gn_vector_edge_tests.h"
#include "gn_collective_fault_tests.h"
#include "gn_gather_tests.h"
#include "gn_profile_tests.h"
#include "gn_gemm_long_tests.h"
#include "gn_attention_tests.h"
#include "gn_stop_tests.h"
#include "gn_collective_order_tests.h"

// Weight read errors of PU 1 on the first four bursts of its weight stream
// (offsets 0, 16, 32 and 48 KB, one burst of every panel), which are issued
// with its slice read, so that the error can come before or after the slice
// has landed. ERR_PU_MASK lists only the failing member either way
// (interface specification, section 8.14). The W bursts of PU 0 show how far
// its GEMM part ran.
void test_gather_weight_err_early(Bench& b) {
  b.sb.irregular       = true;
  const Config&  cfg   = b.model.config();
  const unsigned bad   = 1;
  unsigned       tag   = 0x4A00;
  for (const uint64_t offset : {uint64_t{0}, uint64_t{16 * 1024}, uint64_t{32 * 1024}, uint64_t{48 * 1024}}) {
    const CmdSlot slot = b.sb.gemm(gather_spec(cfg, 8, 256 * cfg.num_pu, 128), tag++);
    b.sb.stage(slot, false);
    const PortFault fault = read_fault(bad, 2, decode_gemm(slot).w_addr + offset);
    b.hw.faults           = {fault};
    const unsigned written = b.hw.write_bursts(0);
    b.sb.doorbell();
    if (!await_halt(b)) {
      return;
    }
    b.sb.check(b.hw.faults[0].hit && b.hw.faults[0].hit_id == 0, "the failing weight burst was issued");
    b.model.faults.push_back(HbmFault{bad, fault.address, kErrRdSlverr, b.hw.faults[0].hit_addr});
    check_halt_and_recover(b, tag - 0x4A00);
    std::printf("gather_weight_err_early: weight offset %llu answered SLVERR at cycle %llu, PU 0 wrote %u bursts\n",
                static_cast<unsigned long long>(offset), static_cast<unsigned long long>(b.hw.faults[0].hit_cycle),
                b.hw.write_bursts(0) - written);
  }
  b.single(b.sb.gemm(gather_spec(cfg, 8, 64 * cfg.num_pu, 64), tag));
}

const std::vector<TestCase>& error_rule_tests() {
  static const std::vector<TestCase> tests = {
      {"gather_weight_err_early", test_gather_weight_err_early, 150, 60, Group::kDual},
  };
  return tests;
}

// Every test of the bench, the GEMM list first.
const std::vector<TestCase>& every_test() {
  static const std::vector<TestCase> tests = [] {
    std::vector<TestCase> list = all_tests();
    list.insert(list.end(), collective_tests().begin(), collective_tests().end());
    list.insert(list.end(), collective_fault_tests().begin(), collective_fault_tests().end());
    list.insert(list.end(), vector_tests().begin(), vector_tests().end());
    list.insert(list.end(), vector_edge_tests().begin(), vector_edge_tests().end());
    list.insert(list.end(), gather_tests().begin(), gather_tests().end());
    list.insert(list.end(), profile_tests().begin(), profile_tests().end());
    list.insert(list.end(), error_rule_tests().begin(), error_rule_tests().end());
    list.insert(list.end(), long_gemm_tests().begin(), long_gemm_tests().end());
    list.insert(list.end(), attention_tests().begin(), attention_tests().end());
    list.insert(list.end(), stop_tests().begin(), stop_tests().end());
    list.insert(list.end(), collective_order_tests().begin(), collective_order_tests().end());
    return list;
  }();
  return tests;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::vector<std::string> selected;
  uint64_t                 seed        = 1;
  bool                     verbose     = false;
  bool                     list        = false;
  unsigned                 shard       = 0;
  unsigned                 shard_count = 1;
  for (int i = 1; i < argc; ++i) {
    if (std::strcmp(argv[i], "--test") == 0 && i + 1 < argc) {
      selected.push_back(argv[++i]);
    } else if (std::strcmp(argv[i], "--verbose") == 0) {
      verbose = true;
    } else if (std::strcmp(argv[i], "--list") == 0) {
      list = true;
    } else if (std::strcmp(argv[i], "--features") == 0 && i + 1 < argc) {
      std::string unknown;
      if (!set_features(feature_flags, argv[++i], &unknown)) {
        std::printf("FAIL arguments (unknown feature %s)\n0 passed, 1 failed\n", unknown.c_str());
        return 1;
      }
    } else if (std::strcmp(argv[i], "--seed") == 0 && i + 1 < argc) {
      seed = std::stoull(argv[++i]);
    } else if (std::strcmp(argv[i], "--shard") == 0 && i + 1 < argc) {
      if (std::sscanf(argv[++i], "%u/%u", &shard, &shard_count) != 2 || shard >= shard_count) {
        std::printf("FAIL arguments (bad shard %s)\n0 passed, 1 failed\n", argv[i]);
        return 1;
      }
    } else if (argv[i][0] != '+') {
      std::printf("FAIL arguments (cannot parse %s)\n0 passed, 1 failed\n", argv[i]);
      return 1;
    }
  }
#ifdef GN_TB_FULL
  const Group build = Group::kFull;
#else
  const Group build = Group::kDual;
#endif

  // names of the default list of this build, for the shard runner
  if (list) {
    for (const TestCase& test : every_test()) {
      if (test.group == build || test.group == Group::kBoth) {
        std::printf("%s\n", test.name);
      }
    }
    return 0;
  }

  unsigned passed = 0;
  unsigned failed = 0;
  for (const std::string& name : selected) {
    const auto& tests = every_test();
    if (std::none_of(tests.begin(), tests.end(), [&](const TestCase& test) { return name == test.name; })) {
      std::printf("FAIL %s (no such test)\n", name.c_str());
      ++failed;
    }
  }

  // Tests in the default list are dealt round-robin over the shards.
  unsigned listed = 0;
  for (const TestCase& test : every_test()) {
    bool chosen = false;
    if (selected.empty()) {
      const bool listed_here = test.group == build || test.group == Group::kBoth;
      chosen                 = listed_here && listed++ % shard_count == shard;
    } else {
      chosen = std::find(selected.begin(), selected.end(), test.name) != selected.end();
    }
    if (!chosen) {
      continue;
    }
    const bool full_test = test.group == Group::kFull;
    if (test.group != Group::kBoth && full_test != (build == Group::kFull)) {
      std::printf("FAIL %s (needs the %s build)\n", test.name, full_test ? "GnCfgFull" : "GnCfgDual");
      ++failed;
      continue;
    }
    const auto start = std::chrono::steady_clock::now();
    std::vector<std::string> errors;
    uint64_t                 cycles = 0;
    unsigned                 checks = 0;
    try {
      Bench bench(seed, test.read_latency, test.write_latency, test.traffic == Traffic::kBackpressure);
      bench.sb.verbose = verbose;
      test.body(bench);
      bench.sb.finish();
      errors = bench.sb.errors;
      cycles = bench.hw.cycle();
      checks = bench.sb.checks;
    } catch (const std::exception& error) {
      errors.push_back(error.what());
    }
    const double seconds =
        std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
    if (errors.empty()) {
      ++passed;
      std::printf("PASS %s (%u checks, %llu cycles, %.1f s)\n", test.name, checks,
                  static_cast<unsigned long long>(cycles), seconds);
    } else {
      ++failed;
      std::printf("FAIL %s (%llu cycles, %.1f s)\n", test.name, static_cast<unsigned long long>(cycles), seconds);
      for (const std::string& text : errors) {
        std::printf("  %s\n", text.c_str());
      }
    }
    std::fflush(stdout);
  }
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
