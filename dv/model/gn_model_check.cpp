// ============================================================================
// gn_model_check.cpp : hand-worked cases for the reference model
// ============================================================================

#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "gn_fp.h"
#include "gn_gemm.h"
#include "gn_model.h"

using namespace gn;

namespace {

unsigned passed = 0;
unsigned failed = 0;

void check(bool condition, const std::string& name) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", name.c_str());
  }
}

// ============================================================================
// Number formats
// ============================================================================

void check_fp8() {
  check(fp8_decode(0x00) == 0.0f, "fp8 decode 0x00");
  check(std::signbit(fp8_decode(0x80)), "fp8 decode 0x80 is -0");
  check(fp8_decode(0x01) == std::ldexp(1.0f, -9), "fp8 decode smallest subnormal");
  check(fp8_decode(0x07) == 7 * std::ldexp(1.0f, -9), "fp8 decode largest subnormal");
  check(fp8_decode(0x08) == std::ldexp(1.0f, -6), "fp8 decode smallest normal");
  check(fp8_decode(0x38) == 1.0f, "fp8 decode 1.0");
  check(fp8_decode(0x7E) == 448.0f, "fp8 decode max");
  check(fp8_decode(0xFE) == -448.0f, "fp8 decode -max");
  check(std::isnan(fp8_decode(0x7F)) && std::isnan(fp8_decode(0xFF)), "fp8 decode NaN");

  check(fp8_encode(1.0f) == 0x38, "fp8 encode 1.0");
  check(fp8_encode(448.0f) == 0x7E, "fp8 encode 448");
  check(fp8_encode(463.0f) == 0x7E, "fp8 encode 463 rounds to 448");
  check(fp8_encode(500.0f) == 0x7E, "fp8 encode saturates");
  check(fp8_encode(-1000.0f) == 0xFE, "fp8 encode negative saturates");
  check(fp8_encode(INFINITY) == 0x7E, "fp8 encode inf saturates");
  check(fp8_encode(-INFINITY) == 0xFE, "fp8 encode -inf saturates");
  check(fp8_encode(NAN) == 0x7F, "fp8 encode NaN");
  check(fp8_encode(-0.0f) == 0x80, "fp8 encode -0");
  check(fp8_encode(-1e-10f) == 0x80, "fp8 encode tiny negative keeps sign");
  check(fp8_encode(std::ldexp(1.0f, -10)) == 0x00, "fp8 encode half subnormal step ties to even");
  check(fp8_encode(3 * std::ldexp(1.0f, -10)) == 0x02, "fp8 encode 1.5 steps ties to even");
  check(fp8_encode(1.0625f) == 0x38, "fp8 encode tie to even down");
  check(fp8_encode(1.1875f) == 0x3A, "fp8 encode tie to even up");
  check(fp8_encode(15.5f * std::ldexp(1.0f, -10)) == 0x08, "fp8 encode rounds up into normal");

  bool round_trip = true;
  for (unsigned code = 0; code < 256; ++code) {
    if (!fp8_is_nan(static_cast<uint8_t>(code)) &&
        fp8_encode(fp8_decode(static_cast<uint8_t>(code))) != code) {
      round_trip = false;
    }
  }
  check(round_trip, "fp8 round trip of every code");

  check(fp8_operand_units(0x38) == 512, "fp8 units of 1.0");
  check(fp8_operand_units(0x01) == 1, "fp8 units of smallest subnormal");
  check(fp8_operand_units(0x7F) == 0 && fp8_operand_units(0xFF) == 0, "fp8 NaN operand is zero");
  check(fp8_operand_units(0x80) == 0, "fp8 -0 operand is zero");
  check(fp8_operand_units(0xFE) == -448 * 512, "fp8 units of -448");
}

void check_bf16_int8() {
  check(bf16_encode(1.0f) == 0x3F80, "bf16 1.0");
  check(bf16_encode(bits_float(0x3F808000u)) == 0x3F80, "bf16 tie to even down");
  check(bf16_encode(bits_float(0x3F818000u)) == 0x3F82, "bf16 tie to even up");
  check(bf16_encode(bits_float(0x3F808001u)) == 0x3F81, "bf16 above tie");
  check(bf16_encode(bits_float(0x7F7FFFFFu)) == 0x7F80, "bf16 overflow to infinity");
  check(bf16_encode(NAN) == 0x7FC0, "bf16 NaN");
  check(bf16_encode(-0.0f) == 0x8000, "bf16 -0");

  check(int8_encode(2.5f) == 2, "int8 2.5 ties to even");
  check(int8_encode(3.5f) == 4, "int8 3.5 ties to even");
  check(int8_encode(-2.5f) == -2, "int8 -2.5 ties to even");
  check(int8_encode(127.4f) == 127, "int8 127.4");
  check(int8_encode(127.5f) == 127, "int8 127.5 saturates");
  check(int8_encode(200.0f) == 127, "int8 saturates high");
  check(int8_encode(-128.5f) == -128, "int8 saturates low");
  check(int8_encode(-INFINITY) == -128, "int8 -inf");
  check(int8_encode(NAN) == 0, "int8 NaN");

  check(float_bits(fp32_mul(INFINITY, 0.0f)) == kFp32CanonicalNan, "fp32 invalid gives canonical NaN");
  check(fp32_mul(std::ldexp(1.0f, -100), std::ldexp(1.0f, -40)) == std::ldexp(1.0f, -140),
        "fp32 subnormal result kept");
  check(fp32_from_fixed((1ll << 40) + 1, 0) == std::ldexp(1.0f, 40), "fixed to fp32 rounds once");
  check(fp32_from_fixed(3, -18) == 3 * std::ldexp(1.0f, -18), "fixed to fp32 with fp8 lsb");
}

// ============================================================================
// GEMM layout, rules and results
// ============================================================================

CmdSlot gemm_slot(const GemmArgs& args, uint16_t mask, uint8_t policy = kPolAuto, uint8_t dataflow = kDfAuto) {
  Header header;
  header.opcode   = kOpGemm;
  header.pu_mask  = mask;
  header.policy   = policy;
  header.dataflow = dataflow;
  header.tag      = 0x1234;
  return encode_gemm(header, args);
}

GemmArgs small_args() {
  GemmArgs args;
  args.m        = 1;
  args.k        = 3;
  args.n        = 2;
  args.x_addr   = 0x1000;
  args.w_addr   = 0x2000;
  args.ws_addr  = 0x3000;
  args.r_addr   = 0x4000;
  args.y_addr   = 0x5000;
  args.x_stride = 64;
  args.y_stride = 64;
  args.r_stride = 64;
  args.x_scale  = float_bits(0.5f);
  return args;
}

void check_layout_and_rules() {
  check(weight_offset(32, kDfOs, 10, 40, 3, 33) == 609, "OS layout offset");
  check(weight_offset(32, kDfIs, 40, 10, 33, 3) == 609, "IS layout offset");
  check(weight_bytes(32, kDfOs, 10, 40) == 2 * 16 * 32, "OS layout size");
  check(weight_bytes(32, kDfIs, 40, 10) == 2 * 16 * 32, "IS layout size");

  check(shape_rows(32, 1) == 8 && shape_rows(32, 8) == 8, "shape 8x128");
  check(shape_rows(32, 9) == 16 && shape_rows(32, 16) == 16, "shape 16x64");
  check(shape_rows(32, 17) == 32 && shape_rows(32, 32) == 32, "shape 32x32");

  check(resolve_dataflow(32, kDfAuto, 4096, 256) == kDfOs, "rule picks OS for tall K");
  check(resolve_dataflow(32, kDfAuto, 32, 128) == kDfIs, "rule picks IS for wide N");
  check(resolve_dataflow(32, kDfAuto, 64, 64) == kDfOs, "rule tie picks OS");
  check(resolve_dataflow(32, kDfAuto, 100, 80) == kDfIs, "rule cost compare picks IS");
  check(resolve_dataflow(32, kDfIs, 4096, 8) == kDfIs, "override IS");

  const Config cfg  = config_dual();
  GemmArgs     args = small_args();
  check(!plan_gemm(cfg, gemm_slot(args, 1)).illegal, "legal GEMM");
  args.m = 0;
  check(plan_gemm(cfg, gemm_slot(args, 1)).illegal, "M of zero is illegal");
  args   = small_args();
  args.m = 33;
  check(plan_gemm(cfg, gemm_slot(args, 1)).illegal, "M above D is illegal");
  args        = small_args();
  args.w_addr = 0x2040;
  check(plan_gemm(cfg, gemm_slot(args, 1)).illegal, "weight alignment");
  args        = small_args();
  args.y_addr = 0x5020;
  check(plan_gemm(cfg, gemm_slot(args, 1)).illegal, "output alignment");
  args        = small_args();
  args.x_addr = 0x100000000ull;
  check(plan_gemm(cfg, gemm_slot(args, 1)).illegal, "address above bit 31");
  args   = small_args();
  args.n = 3;
  check(plan_gemm(cfg, gemm_slot(args, 3)).illegal, "OS-S N not a multiple");
  check(plan_gemm(cfg, gemm_slot(small_args(), 4)).illegal, "PU beyond num_pu");
  check(plan_gemm(cfg, gemm_slot(small_args(), 0)).illegal, "empty PU mask");
  check(plan_gemm(cfg, gemm_slot(small_args(), 3, kPolSingle)).illegal, "single policy on two PUs");
  check(plan_gemm(cfg, gemm_slot(small_args(), 1, kPolIsS)).unsupported, "IS-S unsupported");
  CmdSlot reserved = gemm_slot(small_args(), 1);
  reserved.words[13] = 1;
  check(plan_gemm(cfg, reserved).illegal, "reserved word 13");
  args   = small_args();
  args.m = 8;
  args.k = 200;
  args.n = 64;
  check(plan_gemm(cfg, gemm_slot(args, 1, kPolAuto, kDfIs)).unsupported, "IS with K above C");
  args.k = 128;
  check(!plan_gemm(cfg, gemm_slot(args, 1, kPolAuto, kDfIs)).unsupported, "IS with K equal to C");
  args   = small_args();
  args.m = 32;
  args.k = 4096;
  args.x_stride = 4096;
  check(plan_gemm(cfg, gemm_slot(args, 1)).unsupported, "activations beyond the buffer");

  // the projection target at M = 8, Ns = 256, K = 4096, FP32 output
  GemmArgs projection = small_args();
  projection.m        = 8;
  projection.k        = 4096;
  projection.n        = 4096;
  projection.x_stride = 4096;
  projection.y_stride = 1024;
  const Config   full = config_full();
  const GemmPlan plan = plan_gemm(full, gemm_slot(projection, 0xFFFF));
  check(!plan.illegal && !plan.unsupported && plan.items.size() == 16, "projection plan");
  check(plan.items.front().n_shard == 256 && plan.items.front().dataflow == kDfOs, "projection shard");
  // 64 + 264 + 300 + 8192 + 96 + (64 + 64) + 60 + 64
  check(gemm_cycle_bound(projection, 32, plan, Latency{}) == 9168, "projection bound");
}

void check_gemm_results() {
  Model    model(config_dual());
  GemmArgs args = small_args();
  model.cmd_size = 8;
  model.cpl_size = 4;
  SparseMemory& memory = model.hbm[0];
  memory.write_block(args.x_addr, {1, 2, 3});
  store_weights(memory, args.w_addr, 32, kDfOs, 3, 2, {1, 0xFF, 2, 0xFE, 3, 127});
  memory.write_u32(args.ws_addr, float_bits(2.0f));
  memory.write_u32(args.ws_addr + 4, float_bits(0.25f));
  Outcome outcome = model.execute(gemm_slot(args, 1));
  check(outcome.record.status == kStatusOk, "INT8 GEMM status");
  check(memory.read_u32(args.y_addr) == float_bits(14.0f), "INT8 GEMM y0");
  check(memory.read_u32(args.y_addr + 4) == float_bits(47.0f), "INT8 GEMM y1");
  check(memory.read(args.y_addr + 8) == memory.background(args.y_addr + 8), "INT8 GEMM writes only Y");

  // residual in BF16 and BF16 output
  args.residual_en   = true;
  args.residual_bf16 = true;
  args.out_fmt       = kOutBf16;
  memory.write_block(args.r_addr, {0x80, 0x3F, 0x00, 0xC0});
  model.execute(gemm_slot(args, 1));
  check(memory.read(args.y_addr) == 0x70 && memory.read(args.y_addr + 1) == 0x41, "BF16 residual y0 is 15");
  check(memory.read(args.y_addr + 2) == 0x34 && memory.read(args.y_addr + 3) == 0x42, "BF16 residual y1 is 45");

  // FP8 operands with NaN and subnormal, INT8 output with saturation
  GemmArgs fp8 = small_args();
  fp8.dtype     = kFp8;
  fp8.k         = 2;
  fp8.n         = 1;
  fp8.x_scale   = float_bits(1.0f);
  fp8.out_fmt   = kOutInt8;
  fp8.out_scale = float_bits(std::ldexp(1.0f, 20));
  memory.write_block(fp8.x_addr, {0x01, 0x38});
  store_weights(memory, fp8.w_addr, 32, kDfOs, 2, 1, {0x01, 0x7F});
  memory.write_u32(fp8.ws_addr, float_bits(1.0f));
  model.execute(gemm_slot(fp8, 1));
  // acc = 2^-18, times 2^20 is 4
  check(memory.read(fp8.y_addr) == 4, "FP8 subnormal product and NaN operand");
  fp8.out_scale = float_bits(1e30f);
  model.execute(gemm_slot(fp8, 1));
  check(memory.read(fp8.y_addr) == 127, "INT8 output saturates");
}

// ============================================================================
// Command engine
// ============================================================================

void check_engine() {
  Model model(config_dual());
  model.cmd_size = 4;
  model.cpl_size = 2;
  Header nop;
  nop.opcode = kOpNop;
  nop.tag    = 7;
  Outcome first = model.execute(encode_header(nop));
  check(first.record.status == kStatusOk && first.record.phase && first.record.seq == 0, "NOP record");
  Outcome second = model.execute(encode_header(nop));
  check(second.record.phase && model.cpl_tail == 0 && !model.phase, "phase flips on wrap");
  Outcome third = model.execute(encode_header(nop));
  check(!third.record.phase && third.record.seq == 2, "second pass phase");

  Header sem_add;
  sem_add.opcode = kOpSemaphore;
  SemArgs body{5, kSemAdd, 3};
  model.execute(encode_semaphore(sem_add, body));
  check(model.sem[3] == 5, "semaphore add");
  SemArgs wait{6, kSemWait, 3};
  check(model.blocked(encode_semaphore(sem_add, wait)), "semaphore wait blocks");
  wait.value = 5;
  check(!model.blocked(encode_semaphore(sem_add, wait)), "semaphore wait passes");

  Header unsupported;
  unsupported.opcode = kOpAttention;
  check(model.execute(encode_header(unsupported)).record.status == kStatusUnsupported, "ATTENTION unsupported");

  Header signal = nop;
  signal.sem_signal_en     = true;
  signal.sem_signal_idx    = 4;
  signal.sem_signal_amount = 9;
  model.execute(encode_header(signal));
  check(model.sem[4] == 9, "signal after OK");

  Header bad;
  bad.opcode = 0x0A;
  Outcome failure = model.execute(encode_header(bad));
  check(failure.record.status == kStatusFailed && failure.record.err_code == kErrIllegalCmd, "illegal opcode");
  check(model.err_halt && model.err_log.size() == 1 && model.err_log.front().pu == 0xFF, "error record");
  check((model.irq_status & 2u) != 0, "error cause");
  Outcome after = model.execute(encode_header(nop));
  check(after.record.status == kStatusAborted && after.record.err_code == 0, "aborted behind failure");
  model.clear_error();
  check(model.execute(encode_header(nop)).record.status == kStatusOk, "clean after clear");
}

// One command failing on two PUs, then a failure in a later command
void check_faults_on_two_pus() {
  Model model(config_full());
  model.cmd_size = 8;
  model.cpl_size = 8;
  GemmArgs args  = small_args();
  args.n         = 32;
  const uint64_t address = args.w_addr + 64;
  model.faults.push_back(HbmFault{12, address, kErrRdSlverr, args.w_addr});
  model.faults.push_back(HbmFault{3, address, kErrRdSlverr, args.w_addr});
  const Outcome failed = model.execute(gemm_slot(args, 0xFFFF, kPolOsS));
  check(failed.record.status == kStatusFailed && failed.record.err_code == kErrRdSlverr, "OS-S fails on SLVERR");
  check(failed.record.err_pu_mask == ((1u << 3) | (1u << 12)), "ERR_PU_MASK names both failing PUs");
  check(failed.record.err_addr == args.w_addr, "ERR_ADDR is the failing burst");
  check(model.err_log.size() == 1 && model.err_log.front().pu == 3, "one error record with the lowest PU");
  check(model.faults.empty(), "both faults belong to the failed command");

  model.faults.push_back(HbmFault{5, args.x_addr, kErrRdDecerr, args.x_addr});
  const Outcome later = model.execute(gemm_slot(args, 1u << 5));
  check(later.record.status == kStatusAborted && later.record.err_code == 0 && later.record.err_pu_mask == 0,
        "a later failing command retires ABORTED");
  check(model.err_log.size() == 1, "a later failure adds no error record");
  check(model.msi_events == 0 && (model.irq_status & 2u) != 0, "ERROR raised once, masked");
}

// ============================================================================
// Activation all-gather
// ============================================================================

void check_gather_rules() {
  const Config full = config_full();
  GemmArgs     args = small_args();
  args.m            = 8;
  args.k            = 4096;
  args.n            = 4096;
  args.x_stride     = 320;
  args.y_stride     = 576;
  args.w_addr       = 0x100000;
  args.ws_addr      = 0x300000;
  args.out_fmt      = kOutBf16;
  args.x_gather     = true;
  args.x_addr       = 0x10000;
  const GemmPlan plan = plan_gemm(full, gemm_slot(args, 0xFFFF, kPolOsS, kDfOs));
  check(!plan.illegal && !plan.unsupported && plan.gather && plan.k_slice == 256, "gather projection plan");
  check(plan.gather_hops == 1, "gather over every PU has one hop per step");
  // chain 0 1 2 3 7 6 5 9 10 11 15 14 13 12 8 4
  check(plan.items[4].rank == 15 && plan.items[7].rank == 4 && plan.items[12].rank == 13, "chain ranks");
  check(plan.items[0].slots.size() == 16 && plan.items[0].slots[0] == 0 && plan.items[0].slots[4] == 7 &&
            plan.items[0].slots[15] == 4,
        "PU 0 slots in chain order");
  check(plan.items[4].slots[0] == 4 && plan.items[4].slots[1] == 0, "PU 4 receives slice 0 first");
  // 64 + 24 + 300 + 8192 + 96 + (64 + 32) + 60 + 64 + (4 + 32)
  check(gemm_cycle_bound(args, 32, plan, Latency{}) == 8932, "gather projection bound");
  const ReadRegions reads = gemm_reads(args, 32, plan, plan.items[4]);
  check(reads.reserved.front().begin == args.x_addr && reads.reserved.front().end == args.x_addr + 256,
        "every member reads its slice at X_ADDR");
  GemmArgs one_port = args;
  one_port.x_stride = 4096;
  // all 32 slice beats on port 0, with 8 of the scales: 40
  check(gemm_cycle_bound(one_port, 32, plan_gemm(full, gemm_slot(one_port, 0xFFFF, kPolOsS, kDfOs)), Latency{}) ==
            8932 - 24 + 40,
        "Tres on the busier port");
  GemmArgs residual     = args;
  residual.residual_en  = true;
  residual.r_addr       = 0x400000;
  residual.r_stride     = 1024;
  check(gemm_cycle_bound(residual, 32, plan_gemm(full, gemm_slot(residual, 0xFFFF, kPolOsS, kDfOs)), Latency{}) ==
            8996,
        "gather projection bound with an FP32 residual");

  check(!plan_gemm(full, gemm_slot(args, 0xFFFF, kPolOsS, kDfAuto)).unsupported, "gather with DATAFLOW auto");
  check(plan_gemm(full, gemm_slot(args, 0xFFFF, kPolOsS, kDfIs)).unsupported, "gather with DATAFLOW IS");
  check(plan_gemm(full, gemm_slot(args, 0x0001, kPolAuto, kDfOs)).illegal, "gather needs two PUs");
  check(plan_gemm(full, gemm_slot(args, 0x0003, kPolSingle, kDfOs)).illegal, "gather needs OS-S");
  check(plan_gemm(full, gemm_slot(args, 0x0003, kPolIsS, kDfOs)).illegal, "gather with IS-S");
  check(!plan_gemm(full, gemm_slot(args, 0x0003, kPolAuto, kDfOs)).illegal, "gather with auto policy");
  GemmArgs odd = args;
  odd.k        = 4096 - 64;
  check(plan_gemm(full, gemm_slot(odd, 0xFFFF, kPolOsS, kDfOs)).unsupported, "gather K not a multiple of 64 P");
  GemmArgs three = args;
  three.k        = 4032;
  three.n        = 96;
  check(!plan_gemm(full, gemm_slot(three, 0x0007, kPolOsS, kDfOs)).unsupported, "gather over three PUs");
  GemmArgs big = args;
  big.m        = 32;
  check(plan_gemm(full, gemm_slot(big, 0xFFFF, kPolOsS, kDfOs)).unsupported, "gather slices beyond the buffer");
  big.m = 16;
  check(!plan_gemm(full, gemm_slot(big, 0xFFFF, kPolOsS, kDfOs)).unsupported, "gather slices fill the buffer");
  GemmArgs reserved = args;
  reserved.x_gather = false;
  CmdSlot slot      = gemm_slot(reserved, 0xFFFF, kPolOsS, kDfOs);
  slot.words[4] |= 1ull << 11;
  check(plan_gemm(full, slot).illegal, "mode bit 11 reserved");

  // two members on the ring at positions 0 and 2, two hops one way and 14 back
  const GemmPlan pair = plan_gemm(full, gemm_slot(args, 0x0005, kPolOsS, kDfOs));
  check(pair.gather_hops == 14 && pair.items[0].rank == 0 && pair.items[1].rank == 1, "subset ranks and hops");
}

// The gathered result equals the plain OS-S result on X replicated in every
// PU and the same weights in the plain layout.
void check_gather_results() {
  const Config full = config_full();
  GemmArgs     args = small_args();
  args.m            = 3;
  args.k            = 256;
  args.n            = 64;
  args.x_stride     = 256;
  args.out_fmt      = kOutFp32;
  args.y_stride     = 128;
  args.w_addr       = 0x10000;
  args.ws_addr      = 0x20000;
  args.y_addr       = 0x30000;
  const uint16_t mask     = 0x00F0;
  GemmArgs       gathered = args;
  gathered.x_gather       = true;
  gathered.x_stride       = 64;
  const GemmPlan plan     = plan_gemm(full, gemm_slot(gathered, mask, kPolOsS, kDfOs));
  const GemmPlan plain    = plan_gemm(full, gemm_slot(args, mask, kPolOsS, kDfOs));
  check(!plan.illegal && plan.items.size() == 4 && plan.k_slice == 64, "small gather plan");

  std::vector<SparseMemory> ag;
  std::vector<SparseMemory> ref;
  for (unsigned pu = 0; pu < 16; ++pu) {
    ag.emplace_back(pu + 1);
    ref.emplace_back(pu + 1);
  }
  uint32_t lcg = 12345;
  auto next = [&]() {
    lcg = lcg * 1103515245u + 12345u;
    return static_cast<uint8_t>(lcg >> 16);
  };
  std::vector<uint8_t> x(uint64_t{args.m} * args.k);
  for (uint8_t& value : x) {
    value = next();
  }
  for (size_t i = 0; i < plan.items.size(); ++i) {
    const WorkItem&      item = plan.items[i];
    std::vector<uint8_t> w(uint64_t{args.k} * item.n_shard);
    for (uint8_t& value : w) {
      value = next();
    }
    store_weights(ag[item.pu], args.w_addr, 32, kDfOs, args.k, item.n_shard, w, item.slots, plan.k_slice);
    store_weights(ref[item.pu], args.w_addr, 32, kDfOs, args.k, item.n_shard, w);
    for (uint32_t n = 0; n < item.n_shard; ++n) {
      ag[item.pu].write_u32(args.ws_addr + 4ull * n, float_bits(0.25f));
      ref[item.pu].write_u32(args.ws_addr + 4ull * n, float_bits(0.25f));
    }
    for (uint32_t m = 0; m < args.m; ++m) {
      for (uint32_t k = 0; k < args.k; ++k) {
        ref[item.pu].write(args.x_addr + uint64_t{m} * args.x_stride + k, x[uint64_t{m} * args.k + k]);
      }
      for (uint32_t k = 0; k < plan.k_slice; ++k) {
        ag[item.pu].write(args.x_addr + uint64_t{m} * gathered.x_stride + k,
                          x[uint64_t{m} * args.k + item.shard * plan.k_slice + k]);
      }
    }
  }
  execute_gather_gemm(gathered, 32, plan, ag);
  for (const WorkItem& item : plain.items) {
    execute_gemm(args, 32, item, ref[item.pu]);
  }
  bool same = true;
  for (const WorkItem& item : plan.items) {
    for (uint32_t m = 0; m < args.m; ++m) {
      const uint64_t row = args.y_addr + uint64_t{m} * args.y_stride;
      same = same && ag[item.pu].read_block(row, 4ull * item.n_shard) == ref[item.pu].read_block(row, 4ull * item.n_shard);
    }
  }
  check(same, "gathered result equals the replicated result");
  // PU 5 sits at chain position 6, rank 2 of PUs 4 to 7, and its slot 1 holds
  // the slice of PU 4 (rank 3), shard 0
  const std::vector<uint8_t> stored_row = ag[5].read_block(args.w_addr + 64 * 32, 16);
  const std::vector<uint8_t> plain_row  = ref[5].read_block(args.w_addr, 16);
  check(plan.items[1].rank == 2 && plan.items[1].slots[1] == 0 && stored_row == plain_row,
        "slot 1 of PU 5 holds the rows of slice 0");
}

// An own-slice read error poisons every other member, and the record names the
// lowest PU with an error of its own. A weight error stops one member only.
void check_gather_fault() {
  Model model(config_full());
  model.cmd_size = 8;
  model.cpl_size = 8;
  GemmArgs args  = small_args();
  args.m         = 2;
  args.k         = 1024;
  args.n         = 64;
  args.x_stride  = 128;
  args.x_gather  = true;
  const CmdSlot  slot = gemm_slot(args, 0xFFFF, kPolOsS, kDfOs);
  const uint64_t own  = args.x_addr + 128;
  model.faults.push_back(HbmFault{9, own, kErrRdDecerr, own});
  const Outcome outcome = model.execute(slot);
  check(outcome.record.status == kStatusFailed && outcome.record.err_code == kErrRdDecerr, "gather slice error fails");
  check(outcome.record.err_pu_mask == 0xFFFF, "every member reports");
  check(outcome.record.err_addr == own && model.err_log.front().pu == 9, "record from the failing PU");

  model.clear_error();
  model.faults.push_back(HbmFault{11, args.w_addr + 256, kErrRdSlverr, args.w_addr + 256});
  const Outcome weight = model.execute(slot);
  check(weight.record.status == kStatusFailed && weight.record.err_pu_mask == (1u << 11),
        "a weight error fails one member only");
}

}  // namespace

int main() {
  check_fp8();
  check_bf16_int8();
  check_layout_and_rules();
  check_gemm_results();
  check_engine();
  check_faults_on_two_pus();
  check_gather_rules();
  check_gather_results();
  check_gather_fault();
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
