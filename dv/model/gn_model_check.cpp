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
#include "gn_vector.h"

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
// VECTOR commands
// ============================================================================

// A residual ADD of two FP32 rows on both PUs, each on its own memory
CmdSlot vector_add_slot(uint16_t mask) {
  Header header;
  header.opcode  = kOpVector;
  header.tag     = 0x33;
  header.pu_mask = mask;
  CmdSlot slot   = encode_header(header);
  slot.words[3]  = 0x0A | (2ull << 32);
  slot.words[4]  = 4;
  slot.words[6]  = 0x1000;
  slot.words[7]  = 0x2000;
  slot.words[8]  = 0x3000;
  slot.words[13] = 64 | (64ull << 32);
  slot.words[14] = 64;
  return slot;
}

void check_vector() {
  Model model(config_dual());
  model.cmd_size = 8;
  model.cpl_size = 8;
  for (unsigned pu = 0; pu < 2; ++pu) {
    for (unsigned row = 0; row < 2; ++row) {
      for (unsigned i = 0; i < 4; ++i) {
        model.hbm[pu].write_u32(0x1000 + 64 * row + 4 * i, float_bits(1.5f * (i + 1) + 10.0f * row + pu));
        model.hbm[pu].write_u32(0x2000 + 64 * row + 4 * i, float_bits(0.25f));
      }
    }
  }
  const Outcome done = model.execute(vector_add_slot(3));
  check(done.record.status == kStatusOk && done.record.err_code == 0, "VECTOR ADD retires OK");
  check(done.bound == vector_bound(vector_decode(vector_add_slot(3).words.data()), 150, 60),
        "VECTOR bound of section 12.2");
  check(model.hbm[0].read_u32(0x3000) == float_bits(1.75f), "VECTOR ADD PU 0 row 0");
  check(model.hbm[1].read_u32(0x3000 + 64 + 12) == float_bits(17.25f), "VECTOR ADD PU 1 row 1");
  check(model.hbm[0].read(0x3000 + 16) == model.hbm[0].background(0x3000 + 16), "VECTOR writes only Y rows");

  // an ACT on ADD is an unused nonzero field
  CmdSlot bad = vector_add_slot(1);
  bad.words[3] |= 1ull << 14;
  const Outcome failure = model.execute(bad);
  check(failure.record.status == kStatusFailed && failure.record.err_code == kErrIllegalCmd, "illegal VECTOR body");
  check(model.err_log.size() == 1 && model.err_log.front().opcode == kOpVector, "illegal VECTOR error record");
  model.clear_error();

  // a read fault on PU 1's X2 fails the command there
  model.faults.push_back(HbmFault{1, 0x2000 + 64, kErrRdDecerr, 0x2000 + 64});
  const Outcome faulted = model.execute(vector_add_slot(3));
  check(faulted.record.status == kStatusFailed && faulted.record.err_code == kErrRdDecerr &&
            faulted.record.err_pu_mask == 2 && faulted.record.err_addr == 0x2040,
        "VECTOR read fault on PU 1");
  check(model.faults.empty(), "the fault belongs to the VECTOR");
}

}  // namespace

int main() {
  check_fp8();
  check_bf16_int8();
  check_layout_and_rules();
  check_gemm_results();
  check_engine();
  check_faults_on_two_pus();
  check_vector();
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
