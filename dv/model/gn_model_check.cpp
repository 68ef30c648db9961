// ============================================================================
// gn_model_check.cpp : hand-worked cases for the reference model
// ============================================================================

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <limits>
#include <random>
#include <string>
#include <vector>

#include "gn_fp.h"
#include "gn_gemm.h"
#include "gn_model.h"
#include "gn_moe.h"
#include "gn_partition.h"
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
// K tiles, activation chunks and the exactness limit
// ============================================================================

Config long_config() {
  Config cfg        = config_dual();
  cfg.k_tiles       = true;
  cfg.chunked_loads = true;
  return cfg;
}

Config config_full_long() {
  Config cfg        = config_full();
  cfg.k_tiles       = true;
  cfg.chunked_loads = true;
  return cfg;
}

GemmArgs long_args(uint32_t m, uint32_t k, uint32_t n) {
  GemmArgs args = small_args();
  args.m        = m;
  args.k        = k;
  args.n        = n;
  args.x_addr   = 0x100000;
  args.w_addr   = 0x1000000;
  args.ws_addr  = 0x3000000;
  args.y_addr   = 0x4000000;
  args.x_stride = static_cast<uint32_t>(round_up(k, 64));
  args.y_stride = static_cast<uint32_t>(round_up(4ull * n, 64));
  args.x_scale  = float_bits(1.0f);
  return args;
}

// reserved reads of the first work item of a GEMM
ReadRegions first_item_reads(const Config& cfg, const GemmArgs& args) {
  const GemmPlan plan = plan_gemm(cfg, gemm_slot(args, 1));
  return gemm_reads(args, 32, plan, plan.items[0]);
}

void check_long_rules() {
  check(chunk_columns(5) == 6528 && chunk_columns(8) == 4096 && chunk_columns(16) == 2048 &&
            chunk_columns(32) == 1024,
        "chunk widths");
  check(chunk_count(5, 16384) == 3 && chunk_count(8, 16384) == 4 && chunk_count(16, 16384) == 8 &&
            chunk_count(32, 16384) == 16,
        "chunk counts at K = 16384");
  check(!chunked(4, 16384) && !chunked(8, 8192) && !chunked(32, 2048), "whole loads up to 64 KB");
  check(chunked(8, 8193) && chunk_count(8, 8193) == 3, "one column past the buffer takes a third chunk");
  check(is_step_spacing(8) == 1 && is_step_spacing(16) == 2 && is_step_spacing(32) == 4, "IS step spacing");

  const Config built = long_config();
  GemmArgs     args  = long_args(8, 200, 64);
  check(!plan_gemm(built, gemm_slot(args, 1, kPolAuto, kDfIs)).unsupported, "IS with K above C runs");
  check(plan_gemm(config_dual(), gemm_slot(args, 1, kPolAuto, kDfIs)).unsupported,
        "IS with K above C unsupported in this release");

  args = long_args(8, 16384, 512);
  check(!plan_gemm(built, gemm_slot(args, 1)).unsupported, "chunked M = 8, Ns = 512 runs");
  check(plan_gemm(config_dual(), gemm_slot(args, 1)).unsupported, "chunked GEMM unsupported in this release");
  check(first_item_reads(built, args).x_reads == 1,
        "four tiles read X once");
  args = long_args(8, 16384, 520);
  check(!plan_gemm(built, gemm_slot(args, 1)).unsupported, "chunked M = 8, Ns = 520 runs in two groups");
  check(tile_groups(128, 8, 16384, 520) == 2 && tile_groups(128, 8, 16384, 512) == 1, "tile groups at M = 8");
  check(first_item_reads(built, args).x_reads == 2,
        "two groups read X twice");
  args = long_args(32, 4096, 128);
  check(!plan_gemm(built, gemm_slot(args, 1)).unsupported, "chunked M = 32, Ns = 128 runs");
  args = long_args(32, 4096, 4096);
  check(!plan_gemm(config_full_long(), gemm_slot(args, 0xFFFF, kPolOsS)).unsupported,
        "chunked M = 32, K = 4096, N = 4096 over 16 PUs runs");
  check(tile_groups(32, 32, 4096, 256) == 2 && tile_groups(32, 32, 2048, 256) == 1, "tile groups at M = 32");

  // first row of the rule, applied only when built
  check(resolve_dataflow(32, kDfAuto, 256, 4096, true) == kDfOs, "K above 4D picks OS");
  check(resolve_dataflow(32, kDfAuto, 256, 4096, false) == kDfIs, "release rule picks IS for K = 256");
  check(resolve_dataflow(32, kDfAuto, 128, 4096, true) == kDfIs, "K of 4D keeps IS");
  check(resolve_dataflow(32, kDfAuto, 136, 4096, true) == kDfOs, "K = 136 picks OS");
  args = long_args(16, 16384, 256);
  check(!plan_gemm(built, gemm_slot(args, 1, kPolAuto, kDfIs)).unsupported, "chunked IS M = 16, Ns = 256 runs");
  args             = long_args(8, 256, 4096);
  args.residual_en = true;
  args.r_stride    = 16384;
  check(plan_gemm(built, gemm_slot(args, 1)).unsupported, "scale and residual limit still applies");

  // steps: one per column in every K tile
  args                = long_args(8, 256, 512);
  const GemmPlan plan = plan_gemm(built, gemm_slot(args, 1, kPolAuto, kDfIs));
  check(gemm_item_steps(args, 32, plan, plan.items[0]) == 2 * 512, "IS steps are Kt x Ns");
  args                    = long_args(32, 100, 203);
  const GemmPlan odd_plan = plan_gemm(built, gemm_slot(args, 1));
  check(odd_plan.items[0].dataflow == kDfIs && gemm_item_steps(args, 32, odd_plan, odd_plan.items[0]) == 4 * 203,
        "automatic IS at M = 32 steps the unpadded columns of four K tiles");
}

uint64_t long_bound(const GemmArgs& args, uint8_t dataflow) {
  const GemmPlan plan = plan_gemm(long_config(), gemm_slot(args, 1, kPolAuto, dataflow));
  if (plan.unsupported || plan.illegal) {
    return 0;
  }
  return gemm_cycle_bound(args, 32, plan, Latency{});
}

void check_long_bounds() {
  // IS 8x128, K = 256, Ns = 512: Kt = 2, four tiles of 128 steps
  // 64 + 32 + 300 + 2 x 4 x 128 + 96 + (64 + 64) + 60 + 64
  check(long_bound(long_args(8, 256, 512), kDfIs) == 1768, "IS 8x128 over two K tiles");

  // IS 32x32, K = 256, N = 4096: Kt = 8, 128 tiles of 32 steps spaced by 4
  // 64 + 192 + 300 + 8 x 128 x 128 + 96 + (64 + 64) + 60 + 64
  check(long_bound(long_args(32, 256, 4096), kDfIs) == 131976, "IS 32x32 over eight K tiles");
  // the rule gives OS: 128 tiles of 256 steps
  check(long_bound(long_args(32, 256, 4096), kDfAuto) == 33672, "automatic OS for the same shard");

  // OS 8x128 chunked, K = 16384, Ns = 256: 4 chunks of 4096, 2 tiles, weight bound 32768
  // 64 + 1032 + 300 + (32768 + 3 x 182) + 128 + (64 + 64) + 60 + 64
  check(long_bound(long_args(8, 16384, 256), kDfAuto) == 35090, "OS M = 8, K = 16384 in four chunks");

  // OS 32x32 chunked, K = 4096, Ns = 128: 4 chunks of 1024, 4 tiles
  // 64 + 1028 + 300 + (4 x 4096 + 3 x 182) + 128 + (64 + 64) + 60 + 64
  check(long_bound(long_args(32, 4096, 128), kDfAuto) == 18702, "OS M = 32, K = 4096 in four chunks");

  // IS 32x32 chunked, K = 16384, Ns = 128: 16 chunks, Kt = 512, 4 tiles of 128 cycles per pass
  // 64 + 4100 + 300 + (512 x 512 + 15 x 182) + 96 + (64 + 64) + 60 + 64
  check(long_bound(long_args(32, 16384, 128), kDfIs) == 269686, "IS M = 32, K = 16384 in sixteen chunks");

  // OS chunked with a last chunk of one column: M = 8, K = 8193, Ns = 128, one tile
  // Kp = 8200, Tlast = max(8, 105, 64, 98, 64 + 68) = 132, weight bound ceil(4 x 8200 x 32 / 128) = 8200
  // Tsteps = max(2 x 4096 + 132, 8200) + 2 x 182 = 8688
  // Tres = ceil((8 x 8256 + 512) / 128) = 520, Ttail = 64 + 64
  check(long_bound(long_args(8, 8193, 128), kDfAuto) == 64 + 520 + 300 + 8688 + 128 + 128 + 60 + 64,
        "OS chunked with a one-column last chunk");

  // OS chunked in two groups: M = 8, K = 16384, Ns = 520, 17 panels in 5 tiles
  // Tres = ceil((2 x 8 x 16384 + 2112) / 128) = 2065
  // Tsteps = max(5 x 16384, ceil(17 x 16384 x 32 / 128)) + 7 x 182 = 83194
  // 64 + 2065 + 300 + 83194 + 128 + (64 + 64) + 60 + 64
  check(long_bound(long_args(8, 16384, 520), kDfAuto) == 86003, "OS M = 8, Ns = 520 in two groups");

  // OS-S over 16 PUs, M = 32, K = 4096, N = 4096: Ns = 256, 8 tiles in two groups of four chunks
  // Tres = ceil((2 x 32 x 4096 + 1024) / 128) = 2056
  // Tsteps = max(8 x 4096, 8192) + 7 x 182 = 34042
  // 64 + 2056 + 300 + 34042 + 128 + (64 + 64) + 60 + 64
  const GemmArgs wide      = long_args(32, 4096, 4096);
  const GemmPlan wide_plan = plan_gemm(config_full_long(), gemm_slot(wide, 0xFFFF, kPolOsS));
  check(!wide_plan.unsupported && gemm_cycle_bound(wide, 32, wide_plan, Latency{}) == 36842,
        "OS-S M = 32, K = 4096, N = 4096 over 16 PUs");
}

// Sums of one (m, n) taken in the order of the schedule: chunks, then K tiles
// (IS) or the chunk's steps (OS). Each PE partial must fit 52 bits.
struct ScheduledSum {
  int64_t  lane    = 0;
  bool     pe_fits = true;
  __int128 direct  = 0;
};

ScheduledSum scheduled_sum(const std::vector<int32_t>& x_row, const std::vector<int32_t>& w_col, uint32_t m,
                           uint8_t dataflow, unsigned cols) {
  ScheduledSum   sum;
  const uint32_t k_total = static_cast<uint32_t>(x_row.size());
  const uint32_t width   = chunked(m, k_total) ? chunk_columns(m) : k_total;
  const uint32_t span    = dataflow == kDfIs ? cols : width;
  const int64_t  limit   = int64_t{1} << 51;
  for (uint32_t chunk = 0; chunk < k_total; chunk += width) {
    const uint32_t chunk_end = std::min(k_total, chunk + width);
    for (uint32_t begin = chunk; begin < chunk_end; begin += span) {
      int64_t partial = 0;
      for (uint32_t k = begin; k < std::min(chunk_end, begin + span); ++k) {
        partial += int64_t{x_row[k]} * w_col[k];
        sum.direct += static_cast<__int128>(x_row[k]) * w_col[k];
      }
      if (partial >= limit || partial < -limit) {
        sum.pe_fits = false;
      }
      sum.lane += partial;
    }
  }
  return sum;
}

// Runs a GEMM through the model and checks every Y element against the
// scheduled sum, converted to FP32 from the exact value in double.
void check_long_result(const std::string& name, uint32_t m, uint32_t k, uint32_t n, uint8_t dtype, uint8_t dataflow,
                       uint32_t seed) {
  Model model(long_config());
  model.cmd_size = 8;
  model.cpl_size = 4;
  SparseMemory& memory = model.hbm[0];
  GemmArgs      args   = long_args(m, k, n);
  args.dtype           = dtype;

  uint32_t state = seed;
  auto     next  = [&]() {
    state = state * 1664525u + 1013904223u;
    return static_cast<uint8_t>(state >> 24);
  };
  auto units = [&](uint8_t code) {
    return dtype == kInt8 ? int32_t{static_cast<int8_t>(code)} : fp8_operand_units(code);
  };

  std::vector<std::vector<int32_t>> x(m, std::vector<int32_t>(k));
  std::vector<std::vector<int32_t>> w(n, std::vector<int32_t>(k));
  std::vector<uint8_t>              w_bytes(uint64_t{k} * n);
  for (uint32_t row = 0; row < m; ++row) {
    std::vector<uint8_t> bytes(k);
    for (uint32_t col = 0; col < k; ++col) {
      bytes[col]  = next();
      x[row][col] = units(bytes[col]);
    }
    memory.write_block(args.x_addr + uint64_t{row} * args.x_stride, bytes);
  }
  for (uint32_t kk = 0; kk < k; ++kk) {
    for (uint32_t col = 0; col < n; ++col) {
      const uint8_t code              = next();
      w_bytes[uint64_t{kk} * n + col] = code;
      w[col][kk]                      = units(code);
    }
  }
  const GemmPlan plan = plan_gemm(long_config(), gemm_slot(args, 1, kPolAuto, dataflow));
  check(!plan.unsupported && !plan.illegal && plan.items.size() == 1, name + " plan");
  if (plan.unsupported || plan.illegal || plan.items.empty()) {
    return;
  }
  store_weights(memory, args.w_addr, 32, plan.items[0].dataflow, k, n, w_bytes);
  for (uint32_t col = 0; col < n; ++col) {
    memory.write_u32(args.ws_addr + 4ull * col, float_bits(1.0f));
  }
  const Outcome outcome = model.execute(gemm_slot(args, 1, kPolAuto, dataflow));
  check(outcome.record.status == kStatusOk, name + " status");

  const double lsb       = dtype == kInt8 ? 1.0 : std::ldexp(1.0, -18);
  bool         exact     = true;
  bool         fits      = true;
  bool         y_matches = true;
  for (uint32_t row = 0; row < m; ++row) {
    for (uint32_t col = 0; col < n; ++col) {
      const ScheduledSum sum      = scheduled_sum(x[row], w[col], m, plan.items[0].dataflow, plan.cols);
      const float        expected = static_cast<float>(static_cast<double>(sum.lane) * lsb);
      const uint32_t     got      = memory.read_u32(args.y_addr + uint64_t{row} * args.y_stride + 4ull * col);
      exact                       = exact && static_cast<__int128>(sum.lane) == sum.direct;
      fits                        = fits && sum.pe_fits;
      y_matches                   = y_matches && got == float_bits(expected);
    }
  }
  check(exact, name + " lane sum is exact");
  check(fits, name + " every PE partial fits 52 bits");
  check(y_matches, name + " Y matches the scheduled sum");
}

// Every product at the largest magnitude, one sign, at the legal K limit.
void check_exactness_limit() {
  const uint32_t k = 16384;
  struct Case {
    const char* name;
    uint8_t     dtype;
    uint8_t     x;
    uint8_t     w;
    int64_t     acc;
    float       y;
  };
  const Case cases[] = {
      {"FP8 +448 x +448", kFp8, 0x7E, 0x7E, 862017116176384ll, 3288334336.0f},
      {"FP8 +448 x -448", kFp8, 0x7E, 0xFE, -862017116176384ll, -3288334336.0f},
      {"INT8 -128 x -128", kInt8, 0x80, 0x80, 268435456ll, 268435456.0f},
      {"INT8 -128 x 127", kInt8, 0x80, 0x7F, -266338304ll, -266338304.0f},
  };
  check(862017116176384ll == 16384ll * 448 * 448 * (1ll << 18) && 862017116176384ll < (1ll << 50),
        "FP8 limit below 2^50");
  check((1ll << 51) / (448ll * 448 * (1ll << 18)) == 42799, "52-bit register first wraps after 42,799 products");

  for (const Case& item : cases) {
    for (uint32_t m : {8u, 32u}) {
      for (uint8_t dataflow : {kDfOs, kDfIs}) {
        Model model(long_config());
        model.cmd_size = 8;
        model.cpl_size = 4;
        SparseMemory& memory = model.hbm[0];
        GemmArgs      args   = long_args(m, k, 8);
        args.dtype           = item.dtype;
        const std::string name = std::string(item.name) + " M = " + std::to_string(m) +
                                 (dataflow == kDfOs ? " OS" : " IS");
        for (uint32_t row = 0; row < m; ++row) {
          memory.write_block(args.x_addr + uint64_t{row} * args.x_stride, std::vector<uint8_t>(k, item.x));
        }
        store_weights(memory, args.w_addr, 32, dataflow, k, 8, std::vector<uint8_t>(uint64_t{k} * 8, item.w));
        for (uint32_t col = 0; col < 8; ++col) {
          memory.write_u32(args.ws_addr + 4ull * col, float_bits(1.0f));
        }
        const GemmPlan plan = plan_gemm(long_config(), gemm_slot(args, 1, kPolAuto, dataflow));
        check(!plan.unsupported && chunk_count(m, k) > 1, name + " runs chunked");
        if (plan.unsupported || plan.items.empty()) {
          continue;
        }
        check(gemm_accumulate(args, 32, plan.items[0], memory, m - 1, 7) == item.acc, name + " accumulator");
        const Outcome outcome = model.execute(gemm_slot(args, 1, kPolAuto, dataflow));
        bool          all     = outcome.record.status == kStatusOk;
        for (uint32_t row = 0; row < m; ++row) {
          for (uint32_t col = 0; col < 8; ++col) {
            all = all && memory.read_u32(args.y_addr + uint64_t{row} * args.y_stride + 4ull * col) ==
                             float_bits(item.y);
          }
        }
        check(all, name + " Y");
      }
    }
  }
}

void check_long_gemm() {
  check_long_rules();
  check_long_bounds();
  check_exactness_limit();
  check_long_result("INT8 OS M = 8, K = 16384", 8, 16384, 64, kInt8, kDfOs, 11);
  check_long_result("FP8 IS M = 8, K = 16384", 8, 16384, 64, kFp8, kDfIs, 12);
  check_long_result("INT8 OS M = 32, K = 16384", 32, 16384, 64, kInt8, kDfOs, 13);
  check_long_result("FP8 IS M = 32, K = 16384", 32, 16384, 64, kFp8, kDfIs, 14);
  check_long_result("FP8 IS M = 8, K = 200, unchunked", 8, 200, 136, kFp8, kDfIs, 15);
  check_long_result("INT8 OS M = 32, K = 4096, two groups", 32, 4096, 160, kInt8, kDfAuto, 16);
  check_long_result("FP8 IS M = 32, K = 100, N = 203", 32, 100, 203, kFp8, kDfAuto, 17);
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

// Different codes on several PUs, a critical PU among them, and a later
// command that failed first
void check_error_rules() {
  Model model(config_full());
  model.cmd_size = 8;
  model.cpl_size = 8;
  GemmArgs args  = small_args();
  args.n         = 32;
  model.faults.push_back(HbmFault{12, args.x_addr, kErrRdDecerr, args.x_addr});
  model.faults.push_back(HbmFault{7, args.w_addr + 64, kErrRdSlverr, args.w_addr});
  model.critical_pus.push_back(9);
  const Outcome failed = model.execute(gemm_slot(args, 0xFFFF, kPolOsS));
  check(failed.record.err_code == kErrRdSlverr && failed.record.err_addr == args.w_addr &&
            failed.record.err_pu_mask == ((1u << 7) | (1u << 9) | (1u << 12)),
        "the lowest failing PU gives the code and the address");
  check(model.err_log.size() == 1 && model.err_log.front().pu == 7, "the record names the lowest failing PU");
  model.critical_pus.push_back(2);
  model.faults.push_back(HbmFault{5, args.x_addr, kErrRdDecerr, args.x_addr});
  model.clear_error();
  const Outcome hot = model.execute(gemm_slot(args, 0xFFFF, kPolOsS));
  check(hot.record.err_code == kErrThermal && hot.record.err_addr == 0 && model.err_log.back().pu == 2,
        "a critical PU below the HBM error gives the code");

  model.clear_error();
  model.err_log.clear();
  model.faults.push_back(HbmFault{0, args.w_addr + 64, kErrRdSlverr, args.w_addr});
  model.faults.push_back(HbmFault{1, args.x_addr, kErrRdDecerr, args.x_addr});
  model.early_failures.push_back(0x77);
  const Outcome earlier = model.execute(gemm_slot(args, 1u << 0));
  CmdSlot       slot    = gemm_slot(args, 1u << 1);
  slot.words[1]         = 0x77;
  const Outcome later   = model.execute(slot);
  Header        nop;
  nop.opcode = kOpNop;
  check(earlier.record.status == kStatusFailed && later.record.status == kStatusFailed &&
            later.record.err_code == kErrRdDecerr,
        "a later command that failed first keeps FAILED");
  check(model.err_log.size() == 2 && model.err_log.front().seq == later.record.seq &&
            model.err_log.back().seq == earlier.record.seq,
        "the log holds the records in the order of the failures");
  check(model.execute(encode_header(nop)).record.status == kStatusAborted, "the next command is aborted");

  // watchdog expiry of a GEMM, alone and behind a PU error
  model.clear_error();
  model.err_log.clear();
  slot.words[1] = 0x78;
  model.watchdog_tags.push_back(0x78);
  const Outcome expired = model.execute(slot);
  check(expired.record.status == kStatusFailed && expired.record.err_code == kErrWatchdog &&
            expired.record.err_pu_mask == 0 && expired.record.err_addr == 0 && model.err_log.size() == 1 &&
            model.err_log.back().pu == 0xFF && model.watchdog_tags.empty(),
        "a GEMM watchdog expiry fails with 0x07 of PU 0xFF and ERR_PU_MASK 0");
  model.clear_error();
  model.watchdog_tags.push_back(0x78);
  model.faults.push_back(HbmFault{1, args.x_addr, kErrRdDecerr, args.x_addr});
  const Outcome reported = model.execute(slot);
  check(reported.record.err_code == kErrRdDecerr && reported.record.err_pu_mask == 2 &&
            model.watchdog_tags.empty(),
        "a PU error before the expiry gives the fields");
}


// ============================================================================
// VECTOR in the engine
// ============================================================================

CmdSlot vector_slot(const VectorBody& body, uint16_t mask) {
  Header header;
  header.opcode  = kOpVector;
  header.pu_mask = mask;
  header.tag     = 0x33;
  return encode_vector(header, body);
}

VectorBody add_body(uint32_t rows, uint32_t cols) {
  VectorBody body;
  body.op        = VecOp::kAdd;
  body.rows      = rows;
  body.cols      = cols;
  body.x_stride  = static_cast<uint32_t>(round_up(4ull * cols, 64));
  body.x2_stride = body.x_stride;
  body.y_stride  = body.x_stride;
  body.x_addr    = 0x100000;
  body.x2_addr   = 0x200000;
  body.y_addr    = 0x300000;
  return body;
}

void check_vector_engine() {
  Model model(config_dual());
  model.cmd_size = 16;
  model.cpl_size = 16;

  // the specification's bound examples (section 12.2)
  const CmdSlot wide = vector_slot(add_body(8, 4096), 1);
  VectorBody    soft = add_body(8, 64);
  soft.op            = VecOp::kSoftmax;
  soft.x2_addr       = 0;
  soft.x2_stride     = 0;
  soft.scale         = 1.0f;
  Model built(config_dual());
  built.cmd_size = 16;
  built.cpl_size = 16;
  VectorBody topk = add_body(8, 64);
  topk.op         = VecOp::kTopk;
  topk.x2_addr    = 0;
  topk.x2_stride  = 0;
  topk.topk_k     = 2;
  topk.scale      = 1.0f;
  topk.y_stride   = 64;
  check(built.execute(vector_slot(soft, 1)).record.status == kStatusOk, "SOFTMAX runs in this release");
  check(built.execute(vector_slot(topk, 1)).record.status == kStatusUnsupported,
        "TOPK is unsupported until the top-k unit is connected");
  check(built.execute(wide).record.status == kStatusOk, "ADD runs in this release");
  model.vector_built = true;
  check(model.cycle_bound(wide) == 4844, "ADD of 8 rows of 4,096 FP32 values is bounded by 4,844 cycles");
  check(model.cycle_bound(vector_slot(topk, 1)) == 1074, "TOPK of 8 rows of 64 experts is bounded by 1,074 cycles");

  // a small ADD on both PUs, its reads and writes
  VectorBody small = add_body(1, 2);
  for (unsigned pu = 0; pu < 2; ++pu) {
    model.hbm[pu].write_u32(small.x_addr, float_bits(1.5f + pu));
    model.hbm[pu].write_u32(small.x_addr + 4, float_bits(2.0f));
    model.hbm[pu].write_u32(small.x2_addr, float_bits(0.25f));
    model.hbm[pu].write_u32(small.x2_addr + 4, float_bits(-3.0f));
  }
  const Outcome added = model.execute(vector_slot(small, 3));
  check(added.record.status == kStatusOk, "ADD retires OK");
  check(model.hbm[0].read_u32(small.y_addr) == float_bits(1.75f) &&
            model.hbm[1].read_u32(small.y_addr) == float_bits(2.75f) &&
            model.hbm[0].read_u32(small.y_addr + 4) == float_bits(-1.0f),
        "ADD results on each PU's own data");
  check(model.hbm[0].read(small.y_addr + 8) == model.hbm[0].background(small.y_addr + 8), "ADD writes only Y");
  check(added.reads_per_pu[1].size() == 2 && added.reads_per_pu[1][0].begin == small.x_addr &&
            added.reads_per_pu[1][0].end == small.x_addr + 64 && added.reads_per_pu[1][1].begin == small.x2_addr,
        "ADD reads one beat of X and of X2 on each PU");

  // state beats per unit and a rotary table row per unit
  VectorBody block = add_body(20, 8);
  block.op         = VecOp::kSoftmaxBlock;
  block.x2_addr    = 0;
  block.x2_stride  = 0;
  block.scale      = 1.0f;
  block.aux_addr   = 0x400000;
  const VectorRegions states = vector_regions(block, model.hbm[0]);
  check(states.reads.size() == 20 + 2 && states.reads[20].begin == 0x400000 && states.reads[20].end == 0x400100 &&
            states.reads[21].begin == 0x400100 && states.reads[21].end == 0x400140,
        "SOFTMAX_BLOCK of 20 rows reads the state beats of units of 16 and 4 rows");
  check(states.writes.back().begin == 0x400000 && states.writes.back().end == 0x400000 + 16 * 20,
        "SOFTMAX_BLOCK writes 16 state bytes per row");
  VectorBody rotary = add_body(1, 2112);
  rotary.op         = VecOp::kRotary;
  rotary.x2_addr    = 0;
  rotary.x2_stride  = 0;
  rotary.head_dim   = 96;
  rotary.p_addr     = 0x500000;
  rotary.aux_addr   = 0x600000;
  model.hbm[0].write_u32(rotary.aux_addr, 3);
  const VectorRegions table = vector_regions(rotary, model.hbm[0]);
  check(table.reads.size() == 5 && table.reads[3].begin == 0x500000 + 3 * 384 &&
            table.reads[4].begin == table.reads[3].begin,
        "ROTARY of two units reads its table row twice");
  check(table.reads[1].end == rotary.x_addr + 4 * 2016 && table.reads[2].begin == table.reads[1].end,
        "FP32 units of 21 heads of 96 meet on a beat boundary");
  rotary.in_fmt              = VecFmt::kFp8;
  const VectorRegions shared = vector_regions(rotary, model.hbm[0]);
  check(shared.reads[1].end == rotary.x_addr + 2048 && shared.reads[2].begin == rotary.x_addr + 1984,
        "FP8 units of 21 heads of 96 both read the beat that holds element 2016");

  // KV cache entries keep Y_LAYOUT in the slot and write only the entry
  VectorBody entry = add_body(1, 128);
  entry.op         = VecOp::kRequant;
  entry.x2_addr    = 0;
  entry.x2_stride  = 0;
  entry.scale      = 1.0f;
  entry.out_fmt    = VecFmt::kFp8;
  entry.y_addr     = 0x700000 + 7;
  entry.y_stride   = 0;
  entry.y_layout   = kVecLayoutColumn;
  const CmdSlot column = vector_slot(entry, 1);
  check(vector_decode(column.words.data()).y_layout == kVecLayoutColumn, "Y_LAYOUT 1 survives encoding");
  const VectorRegions column_writes = vector_regions(entry, model.hbm[0]);
  check(column_writes.writes.size() == 128 && column_writes.writes[1].begin == entry.y_addr + 32 &&
            column_writes.writes[1].end == entry.y_addr + 33,
        "a column entry writes one byte every 32");
  entry.y_layout = kVecLayoutPieces;
  entry.y_addr   = 0x700000 + 96;
  entry.y_stride = 2048;
  check(vector_decode(vector_slot(entry, 1).words.data()).y_layout == kVecLayoutPieces,
        "Y_LAYOUT 2 survives encoding");
  const VectorRegions piece_writes = vector_regions(entry, model.hbm[0]);
  check(piece_writes.writes.size() == 4 && piece_writes.writes[3].begin == entry.y_addr + 3 * 2048 &&
            piece_writes.writes[3].end == entry.y_addr + 3 * 2048 + 32,
        "a pieces entry writes four pieces of 32 bytes");

  // an illegal body and a read error
  VectorBody empty = add_body(0, 2);
  const Outcome illegal = model.execute(vector_slot(empty, 1));
  check(illegal.record.status == kStatusFailed && illegal.record.err_code == kErrIllegalCmd, "ROWS 0 is illegal");
  model.clear_error();
  model.faults.push_back(HbmFault{1, small.x2_addr + 4, kErrRdSlverr, small.x2_addr});
  const Outcome failed_read = model.execute(vector_slot(small, 3));
  check(failed_read.record.status == kStatusFailed && failed_read.record.err_code == kErrRdSlverr &&
            failed_read.record.err_pu_mask == 2 && failed_read.record.err_addr == small.x2_addr,
        "SLVERR on X2 of PU 1 fails the VECTOR");
}

// ============================================================================
// Rotary dot difference
// ============================================================================

// An exact finite term as a magnitude in units of 2^-298, bit by bit, to
// check the windowed sum of vec_dot_difference by a second method
using Fixed = std::array<uint64_t, 10>;

constexpr int kFixedBias = 298;

bool fixed_bit(const Fixed& value, int bit) {
  return ((value[bit / 64] >> (bit % 64)) & 1u) != 0;
}

Fixed fixed_product(float a, float b) {
  Fixed value{};
  if (a == 0.0f || b == 0.0f) {
    return value;
  }
  const uint32_t a_bits = float_bits(a);
  const uint32_t b_bits = float_bits(b);
  const uint32_t a_field = (a_bits >> 23) & 0xFFu;
  const uint32_t b_field = (b_bits >> 23) & 0xFFu;
  const uint64_t a_sig   = (a_bits & 0x7FFFFFu) | (a_field != 0 ? 0x800000u : 0u);
  const uint64_t b_sig   = (b_bits & 0x7FFFFFu) | (b_field != 0 ? 0x800000u : 0u);
  const int      base    = static_cast<int>(std::max(a_field, 1u) + std::max(b_field, 1u)) - 300 + kFixedBias;
  const uint64_t product = a_sig * b_sig;
  for (int bit = 0; bit < 48; bit++) {
    if (((product >> bit) & 1u) != 0) {
      value[(base + bit) / 64] |= uint64_t{1} << ((base + bit) % 64);
    }
  }
  return value;
}

int fixed_compare(const Fixed& a, const Fixed& b) {
  for (int limb = 9; limb >= 0; limb--) {
    if (a[limb] != b[limb]) {
      return a[limb] > b[limb] ? 1 : -1;
    }
  }
  return 0;
}

Fixed fixed_add(const Fixed& a, const Fixed& b) {
  Fixed    sum{};
  uint64_t carry = 0;
  for (int limb = 0; limb < 10; limb++) {
    const uint64_t partial = a[limb] + carry;
    const uint64_t total   = partial + b[limb];
    carry                  = (partial < carry || total < partial) ? 1 : 0;
    sum[limb]              = total;
  }
  return sum;
}

// a - b for a >= b
Fixed fixed_subtract(const Fixed& a, const Fixed& b) {
  Fixed    difference{};
  uint64_t borrow = 0;
  for (int limb = 0; limb < 10; limb++) {
    const uint64_t subtrahend = b[limb] + borrow;
    borrow                    = (subtrahend < borrow || a[limb] < subtrahend) ? 1 : 0;
    difference[limb]          = a[limb] - subtrahend;
  }
  return difference;
}

// a x b - c x d of finite operands, rounded to 24 significant bits, and the
// side of the exact value
double exact_dot_difference(float a, float b, float c, float d, WideSide* side = nullptr) {
  WideSide unused;
  WideSide& taken = side != nullptr ? *side : unused;
  taken           = WideSide::kExact;
  const bool  left_negative  = std::signbit(a) != std::signbit(b);
  const bool  right_negative = std::signbit(c) == std::signbit(d);
  const Fixed left           = fixed_product(a, b);
  const Fixed right          = fixed_product(c, d);
  const Fixed none{};
  if (fixed_compare(left, none) == 0 && fixed_compare(right, none) == 0) {
    return left_negative && right_negative ? -0.0 : 0.0;
  }

  Fixed magnitude;
  bool  negative;
  if (left_negative == right_negative) {
    magnitude = fixed_add(left, right);
    negative  = left_negative;
  } else if (fixed_compare(left, right) >= 0) {
    magnitude = fixed_subtract(left, right);
    negative  = left_negative;
  } else {
    magnitude = fixed_subtract(right, left);
    negative  = right_negative;
  }
  int top = 639;
  while (top >= 0 && !fixed_bit(magnitude, top)) {
    top--;
  }
  if (top < 0) {
    return 0.0;
  }

  // keep 24 bits, round on the next bit and the rest
  const int low  = std::max(top - 23, 0);
  uint64_t  kept = 0;
  for (int bit = top; bit >= low; bit--) {
    kept = 2 * kept + (fixed_bit(magnitude, bit) ? 1 : 0);
  }
  const bool round  = low > 0 && fixed_bit(magnitude, low - 1);
  bool       sticky = false;
  for (int bit = low - 2; bit >= 0 && !sticky; bit--) {
    sticky = fixed_bit(magnitude, bit);
  }
  const bool up = round && (sticky || (kept & 1) != 0);
  if (up) {
    kept++;
  }
  if (round || sticky) {
    taken = up ? WideSide::kBelow : WideSide::kAbove;
  }
  const double value = std::ldexp(static_cast<double>(kept), low - kFixedBias);
  return negative ? -value : value;
}

uint64_t double_bits(double value) {
  uint64_t bits;
  std::memcpy(&bits, &value, sizeof(bits));
  return bits;
}

bool same_wide(double a, double b) {
  return (std::isnan(a) && std::isnan(b)) || double_bits(a) == double_bits(b);
}

float random_finite(std::mt19937& rng, uint32_t low_field, uint32_t high_field) {
  const uint32_t field = low_field + rng() % (high_field - low_field + 1);
  return bits_float((rng() & 0x80000000u) | (field << 23) | (rng() & 0x7FFFFFu));
}

void check_dot_difference_rules() {
  const float  inf     = std::numeric_limits<float>::infinity();
  const float  nan     = std::numeric_limits<float>::quiet_NaN();
  const float  tiny    = bits_float(1);
  const float  big     = bits_float(0x7F7FFFFFu);
  const double ulp_one = std::ldexp(1.0, -23);

  // signed zeros
  auto negative_zero = [](double v) { return v == 0.0 && std::signbit(v); };
  auto positive_zero = [](double v) { return v == 0.0 && !std::signbit(v); };
  check(positive_zero(vec_dot_difference(0.0f, 1.0f, 0.0f, 1.0f)), "dp: +0 and -(+0) give +0");
  check(negative_zero(vec_dot_difference(-0.0f, 1.0f, 0.0f, 1.0f)), "dp: -0 and -(+0) give -0");
  check(negative_zero(vec_dot_difference(0.0f, -3.0f, -0.0f, -2.0f)), "dp: two zero terms of sign - give -0");
  check(positive_zero(vec_dot_difference(-0.0f, 1.0f, -0.0f, 1.0f)), "dp: -0 and -(-0) give +0");
  check(positive_zero(vec_dot_difference(1.5f, 2.0f, 3.0f, 1.0f)), "dp: exact cancellation gives +0");
  check(positive_zero(vec_dot_difference(-1.5f, 2.0f, -3.0f, 1.0f)), "dp: exact cancellation of negatives gives +0");
  check(vec_dot_difference(-0.0f, 1.0f, -2.0f, 1.0f) == 2.0, "dp: a zero term leaves the other");

  // infinities and NaN
  check(vec_dot_difference(inf, 2.0f, 1.0f, 1.0f) == HUGE_VAL, "dp: an infinite left term gives +inf");
  check(vec_dot_difference(1.0f, 1.0f, inf, 2.0f) == -HUGE_VAL, "dp: an infinite right term is subtracted");
  check(vec_dot_difference(inf, 1.0f, -inf, 1.0f) == HUGE_VAL, "dp: products of opposite signs give an infinity");
  check(vec_dot_difference(-inf, 1.0f, 0.0f, 5.0f) == -HUGE_VAL, "dp: an infinity beside a zero term");
  check(vec_dot_difference(inf, 1.0f, big, big) == HUGE_VAL, "dp: an infinity beside a finite term above FP32");
  check(std::isnan(vec_dot_difference(inf, 1.0f, inf, 3.0f)), "dp: infinite products of the same sign give NaN");
  check(std::isnan(vec_dot_difference(-inf, 1.0f, 1.0f, -inf)), "dp: negative infinite products give NaN");
  check(std::isnan(vec_dot_difference(inf, 0.0f, 1.0f, 1.0f)), "dp: infinity times zero on the left gives NaN");
  check(std::isnan(vec_dot_difference(1.0f, 1.0f, -0.0f, inf)), "dp: infinity times zero on the right gives NaN");
  check(std::isnan(vec_dot_difference(inf, 0.0f, -inf, 1.0f)), "dp: an invalid product beside an infinity is NaN");
  check(std::isnan(vec_dot_difference(1.0f, nan, 0.0f, 0.0f)) && std::isnan(vec_dot_difference(inf, 1.0f, 1.0f, nan)),
        "dp: a NaN operand gives NaN");

  // range ends, no overflow and no subnormal grid
  check(vec_dot_difference(big, big, -big, big) == std::ldexp(double((1 << 23) - 1), 234),
        "dp of two largest products is (2^23 - 1) x 2^234");
  check(vec_dot_difference(tiny, tiny, 0.0f, 0.0f) == std::ldexp(1.0, -298), "dp of two smallest subnormals is 2^-298");
  check(vec_dot_difference(tiny, bits_float(0x3EFF0000u), 0.0f, 1.0f) == std::ldexp(255.0, -158),
        "dp: 0x00000001 x 0x3EFF0000 is 0.498046875 x 2^-149");
  check(vec_dot_difference(tiny, 3.0f, tiny, 1.0f) == std::ldexp(1.0, -148), "dp: subnormal products cancel exactly");

  // ties to even, and terms beyond the sum window
  const float odd = 1.0f + static_cast<float>(ulp_one);
  check(vec_dot_difference(1.0f, 1.0f, -std::ldexp(1.0f, -24), 1.0f) == 1.0, "dp: tie below 1 + 2^-23 goes to 1");
  check(vec_dot_difference(odd, 1.0f, -std::ldexp(1.0f, -24), 1.0f) == 1.0 + 2 * ulp_one, "dp: tie above an odd value goes up");
  check(vec_dot_difference(1.0f, 1.0f, std::ldexp(1.0f, -13), std::ldexp(1.0f, -12)) == 1.0,
        "dp: 1 - 2^-25 is a tie that goes to 1");
  check(vec_dot_difference(1.0f, 1.0f, std::ldexp(1.0f, -13), std::ldexp(odd, -12)) == 1.0 - ulp_one / 2,
        "dp: just below the tie under 1 goes down");
  check(vec_dot_difference(odd, 1.5f, 0.0f, 1.0f) == 1.5 + 2 * ulp_one, "dp: a product on a tie rounds to even");
  check(vec_dot_difference(odd, 1.5f, std::ldexp(1.0f, -50), std::ldexp(1.0f, -50)) == 1.5 + ulp_one,
        "dp: a term 2^-100 below a tie rounds it down");
  check(vec_dot_difference(odd, 1.5f, -std::ldexp(1.0f, -50), std::ldexp(1.0f, -50)) == 1.5 + 2 * ulp_one,
        "dp: a term 2^-100 above a tie rounds it up");
  check(vec_dot_difference(1.0f, 1.0f, tiny, tiny) == 1.0, "dp: 1 - 2^-298 rounds to 1");
  check(vec_dot_difference(big, big, -tiny, tiny) == std::ldexp(double((1 << 24) - 2), 232),
        "dp: the largest product and the smallest round as the largest alone");
  check(vec_dot_difference(bits_float(0x7F000000u), tiny, bits_float(0x3A800001u), bits_float(0x397FFFFFu)) ==
            -std::ldexp(1.0 - ulp_one, -46),
        "dp: a product with a subnormal factor cancels against one 24 binades lower");

  // the independent evaluation agrees on the cases above and at random
  std::mt19937 rng(0x2D0A);
  unsigned     mismatches = 0;
  unsigned     trials     = 0;
  auto compare = [&](float a, float b, float c, float d) {
    trials++;
    WideSide        side;
    const double    exact = exact_dot_difference(a, b, c, d, &side);
    const WideValue model = vec_dot_result(a, b, c, d);
    if (!same_wide(model.value, exact) || model.side != side) {
      if (mismatches++ < 4) {
        std::printf("dp(%a, %a, %a, %a): %a side %d, exact %a side %d\n", a, b, c, d, model.value,
                    static_cast<int>(model.side), exact, static_cast<int>(side));
      }
    }
  };
  for (int trial = 0; trial < 100000; trial++) {
    compare(random_finite(rng, 0, 254), random_finite(rng, 0, 254), random_finite(rng, 0, 254),
            random_finite(rng, 0, 254));
  }

  // products that nearly cancel, a few FP32 steps of d apart
  for (int trial = 0; trial < 200000; trial++) {
    const uint32_t low  = trial % 4 == 0 ? 0 : 40;
    const uint32_t high = trial % 4 == 1 ? 254 : 200;
    const float    a    = random_finite(rng, low, high);
    const float    b    = random_finite(rng, low, high);
    const float    c    = random_finite(rng, low, high);
    float          d    = static_cast<float>(static_cast<double>(a) * b / c);
    if (!std::isfinite(d)) {
      continue;
    }
    for (int step = static_cast<int>(rng() % 7) - 3; step != 0; step += step > 0 ? -1 : 1) {
      d = std::nextafter(d, step > 0 ? inf : -inf);
    }
    compare(a, b, c, d);
  }

  // products 40 to 110 binades apart, across the sum window
  for (int trial = 0; trial < 100000; trial++) {
    const float    a     = random_finite(rng, 100, 160);
    const float    b     = random_finite(rng, 100, 160);
    const uint32_t apart = 40 + rng() % 71;
    const float    c     = random_finite(rng, 60, 140);
    const int      field = static_cast<int>((float_bits(a) >> 23) & 0xFF) + static_cast<int>((float_bits(b) >> 23) & 0xFF) -
                      static_cast<int>((float_bits(c) >> 23) & 0xFF) - static_cast<int>(apart);
    if (field < 1 || field > 254) {
      continue;
    }
    compare(a, b, c, random_finite(rng, static_cast<uint32_t>(field), static_cast<uint32_t>(field)));
  }

  // products with a subnormal factor of few bits that nearly cancel
  for (int trial = 0; trial < 100000; trial++) {
    const float a = random_finite(rng, 200, 254);
    const float b = bits_float((rng() & 0x80000000u) | (1 + rng() % 4096));
    const float c = random_finite(rng, 40, 200);
    float       d = static_cast<float>(static_cast<double>(a) * b / c);
    for (int step = static_cast<int>(rng() % 5) - 2; step != 0; step += step > 0 ? -1 : 1) {
      d = std::nextafter(d, step > 0 ? inf : -inf);
    }
    compare(a, b, c, d);
  }

  // subnormal operands and zeros
  for (int trial = 0; trial < 100000; trial++) {
    const float a = random_finite(rng, 0, 3);
    const float b = trial % 8 == 0 ? 0.0f : random_finite(rng, 0, 254);
    const float c = random_finite(rng, 0, 3);
    const float d = trial % 8 == 1 ? -0.0f : random_finite(rng, 0, 254);
    compare(a, b, c, d);
  }
  check(mismatches == 0 && trials > 500000, "dp agrees with a bitwise exact sum on " + std::to_string(trials) +
                                                " operand sets, " + std::to_string(mismatches) + " differ");
}

// Results beyond and below the FP32 range through the whole command
void check_rotary_row() {
  const float cosine = bits_float(0x3F3504F3u);
  std::vector<float> x(128);
  for (uint32_t head = 0; head < 4; head++) {
    for (uint32_t j = 0; j < 16; j++) {
      const float value = head < 2 ? static_cast<float>(2.5e38 + j * 3e36) : 0.37f * (j + 1) - 2.0f * head;
      x[32 * head + j]      = value;
      x[32 * head + j + 16] = head < 2 ? value : -1.25f * value + 0.5f;
    }
  }
  struct Output {
    VecFmt   fmt;
    uint32_t scale;
    uint32_t element16;
  };
  const Output outputs[] = {{VecFmt::kFp8, 0x00800000u, 0x48}, {VecFmt::kInt8, 0x02000000u, 33},
                            {VecFmt::kFp32, 0, 0x7F7FFFFFu}, {VecFmt::kBf16, 0, 0x7F7F}};
  for (const Output& output : outputs) {
    VectorBody body;
    body.op        = VecOp::kRotary;
    body.rows      = 1;
    body.cols      = 128;
    body.head_dim  = 32;
    body.out_fmt   = output.fmt;
    body.out_scale = bits_float(output.scale);
    body.x_addr    = 0x10000;
    body.y_addr    = 0x20000;
    body.p_addr    = 0x30000;
    body.aux_addr  = 0x40000;
    SparseMemory memory;
    for (uint32_t i = 0; i < 128; i++) {
      memory.write_u32(body.x_addr + 4 * i, float_bits(x[i]));
    }
    for (uint32_t i = 0; i < 32; i++) {
      memory.write_u32(body.p_addr + 4 * i, 0x3F3504F3u);
    }
    memory.write_u32(body.aux_addr, 0);
    vector_execute(body, memory);

    const uint32_t size  = vec_out_size(output.fmt);
    auto           code  = [&](uint32_t i) {
      uint32_t value = 0;
      for (uint32_t byte = 0; byte < size; byte++) {
        value |= static_cast<uint32_t>(memory.read(body.y_addr + size * i + byte)) << (8 * byte);
      }
      return value;
    };
    const std::string name = "ROTARY row beyond FP32, OUT_FMT " + std::to_string(static_cast<int>(output.fmt));
    check(code(16) == output.element16 && code(48) == code(16), name + ": element 16 as section 9.2.6 gives");
    check(code(0) == 0 && code(47) == 0, name + ": equal products cancel to +0");
    bool every = true;
    for (uint32_t head = 0; head < 128; head += 32) {
      for (uint32_t j = 0; j < 16; j++) {
        const float a = x[head + j];
        const float b = x[head + j + 16];
        WideValue lower, upper;
        lower.value = exact_dot_difference(a, cosine, b, cosine, &lower.side);
        upper.value = exact_dot_difference(b, cosine, -a, cosine, &upper.side);
        every       = every && code(head + j) == vec_encode_wide(lower, output.fmt, body.out_scale) &&
                code(head + j + 16) == vec_encode_wide(upper, output.fmt, body.out_scale);
      }
    }
    check(every, name + ": every element from the exact dot differences");
  }

  // products on the FP32 subnormal grid, scaled back at the output
  const WideValue wide = vec_dot_result(bits_float(1), bits_float(0x3EFF0000u), 0.0f, 1.0f);
  check(float_bits(vec_output_value(wide, VecFmt::kFp8, bits_float(0x7F7FFFFFu))) == 0x347EFFFFu,
        "q of 0.498046875 x 2^-149 at OUT_SCALE 0x7F7FFFFF is 0xFEFFFF x 2^-46");
  check(vec_encode_wide(wide, VecFmt::kFp32, 0.0f) == 0, "0.498046875 x 2^-149 rounds to +0 in FP32");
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

// An own-slice read error poisons every other member, and ERR_PU_MASK and the
// record name only the PU with an error of its own. A weight error stops one
// member only.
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
  check(outcome.record.err_pu_mask == (1u << 9), "only the failing member is listed");
  check(outcome.record.err_addr == own && model.err_log.front().pu == 9, "record from the failing PU");

  model.clear_error();
  model.faults.push_back(HbmFault{11, args.w_addr + 256, kErrRdSlverr, args.w_addr + 256});
  const Outcome weight = model.execute(slot);
  check(weight.record.status == kStatusFailed && weight.record.err_pu_mask == (1u << 11),
        "a weight error fails one member only");
}

// ============================================================================
// Feature flags
// ============================================================================

CmdSlot rooted_slot(const GemmArgs& args, uint16_t mask, unsigned root, uint8_t policy = kPolAuto) {
  CmdSlot slot = gemm_slot(args, mask, policy);
  set_gemm_root(slot, root);
  return slot;
}

void check_feature_flags() {
  Config tiles_only         = config_dual();
  tiles_only.k_tiles        = true;
  Config chunks_only        = config_dual();
  chunks_only.chunked_loads = true;

  // each long-GEMM feature alone
  GemmArgs args = long_args(8, 200, 64);
  check(!plan_gemm(tiles_only, gemm_slot(args, 1, kPolAuto, kDfIs)).unsupported, "K tiles alone run IS with K > C");
  check(plan_gemm(chunks_only, gemm_slot(args, 1, kPolAuto, kDfIs)).unsupported,
        "chunked loads alone leave IS with K > C unsupported");
  args = long_args(8, 16384, 64);
  check(plan_gemm(tiles_only, gemm_slot(args, 1)).unsupported, "K tiles alone leave chunked GEMMs unsupported");
  check(!plan_gemm(chunks_only, gemm_slot(args, 1, kPolAuto, kDfOs)).unsupported, "chunked loads alone run OS");
  check(plan_gemm(chunks_only, gemm_slot(args, 1, kPolAuto, kDfIs)).unsupported,
        "chunked IS needs K tiles as well");
  args = long_args(32, 256, 4096);
  check(plan_gemm(tiles_only, gemm_slot(args, 1)).items[0].dataflow == kDfOs, "the first rule row follows K tiles");
  check(plan_gemm(chunks_only, gemm_slot(args, 1)).items[0].dataflow == kDfIs,
        "without K tiles the rule keeps IS for K = 256");

  // X read once per tile group in the reads of the model
  Model model(long_config());
  model.cmd_size        = 4;
  model.cpl_size        = 4;
  args                  = long_args(8, 8448, 520);
  const Outcome run     = model.execute(gemm_slot(args, 1, kPolAuto, kDfOs));
  uint64_t      x_beats = 0;
  for (const Range& range : run.reads_per_pu[0]) {
    if (range.begin >= args.x_addr && range.begin < args.x_addr + 8ull * args.x_stride) {
      x_beats += (range.end - range.begin) / 64;
    }
  }
  check(run.record.status == kStatusOk && x_beats == 2 * 8 * (8448 / 64), "two tile groups read X twice");

  // POLICY 0 table on two PUs, where every mask is a grid of 1 x 2
  Config table       = config_dual();
  table.policy_table = true;
  const GemmPlan os_s = plan_gemm(table, gemm_slot(long_args(8, 256, 64), 3));
  check(!os_s.illegal && !os_s.unsupported && os_s.items.size() == 2, "row 3 gives OS-S");
  check(!plan_gemm(table, gemm_slot(long_args(8, 256, 64), 2)).unsupported, "row 1 gives single");
  check(plan_gemm(table, gemm_slot(long_args(8, 512, 65), 3)).unsupported, "row 4 gives IS-S");
  check(select_policy(table, decode_header(gemm_slot(long_args(8, 512, 65), 3)), long_args(8, 512, 65), 0, false) ==
            kPolIsS,
        "row 4 selects IS-S");
  check(select_policy(table, decode_header(gemm_slot(long_args(8, 100, 65), 3)), long_args(8, 100, 65), 0, false) ==
            kPolIsSt,
        "row 6 selects IS-ST");
  check(select_policy(table, decode_header(gemm_slot(long_args(8, 100, 131), 3)), long_args(8, 100, 131), 1,
                      false) == kPolOsSt,
        "row 5 selects OS-ST");
  const GemmPlan no_row = plan_gemm(table, gemm_slot(long_args(4, 1, 1), 3));
  check(no_row.illegal, "N = 1 and K = 1 on two PUs meet no row");
  check(plan_gemm(config_dual(), gemm_slot(long_args(4, 1, 1), 3)).illegal, "the release rejects it as OS-S");
  check(!plan_gemm(table, rooted_slot(long_args(8, 64, 32), 1, 1)).illegal, "ROOT outside a one-PU mask runs single");
  check(plan_gemm(config_dual(), rooted_slot(long_args(8, 64, 32), 1, 1)).illegal, "the release treats ROOT as reserved");
  check(plan_gemm(table, rooted_slot(long_args(8, 64, 32), 1, 2)).illegal, "ROOT at num_pu");
  check(plan_gemm(table, rooted_slot(long_args(8, 64, 32), 1, 1, kPolSingle)).illegal, "ROOT with POLICY 1");
  check(plan_gemm(table, rooted_slot(long_args(8, 64, 32), 3, 1, kPolIsS)).unsupported, "POLICY 3 with ROOT 1");
  check(plan_gemm(table, rooted_slot(long_args(8, 64, 32), 1, 0, kPolIsS)).illegal, "POLICY 3 on one PU");

  // GnCfgFull masks
  Config full_table       = config_full();
  full_table.policy_table = true;
  struct Case {
    uint16_t    mask;
    uint32_t    k;
    uint32_t    n;
    unsigned    root;
    uint8_t     policy;
    const char* name;
  };
  const Case cases[] = {
      {0x0007, 256, 96, 0, kPolOsS, "1x3 grid, row 3"},
      {0x0007, 4096, 100, 0, kPolIsS, "1x3 grid, row 4"},
      {0x0007, 64, 100, 5, kPolOsSt, "1x3 grid, ROOT outside, row 5"},
      {0x0033, 64, 30, 5, kPolIsSt, "2x2 grid, row 6"},
      {0xFFFF, 100, 4100, 0, kPolOsSt, "4x4 grid, row 5"},
      {0x0421, 64, 100, 0, kPolIsS, "not a grid, row 7"},
      {0x0421, 64, 100, 1, kPolAuto, "not a grid, ROOT outside, no row"},
      {0x001F, 100, 101, 4, kPolIsS, "5 PUs, row 7"},
      {0x007F, 7000, 100, 6, kPolIsS, "7 PUs, row 4"},
      {0x1FFF, 208, 13, 0, kPolOsS, "13 PUs, row 3"},
  };
  for (const Case& entry : cases) {
    const GemmArgs sized = long_args(1, entry.k, entry.n);
    const CmdSlot  slot  = rooted_slot(sized, entry.mask, entry.root);
    check(select_policy(full_table, decode_header(slot), sized, entry.root, false) == entry.policy,
          std::string("selection: ") + entry.name);
    const GemmPlan plan = plan_gemm(full_table, slot);
    if (entry.policy == kPolAuto) {
      check(plan.illegal, std::string("illegal: ") + entry.name);
    } else if (entry.policy == kPolOsS) {
      check(!plan.illegal && !plan.unsupported, std::string("runs: ") + entry.name);
    } else {
      check(!plan.illegal && plan.unsupported, std::string("unsupported: ") + entry.name);
    }
  }

  // MOE legality
  Config moe_cfg       = config_dual();
  moe_cfg.moe_legality = true;
  Header header;
  header.opcode  = kOpMoe;
  header.pu_mask = 1;
  MoeArgs body;
  body.hidden = 64;
  body.ffn    = 64;
  Model checked(moe_cfg);
  checked.cmd_size = 8;
  checked.cpl_size = 8;
  check(checked.execute(encode_moe(header, body)).record.status == kStatusUnsupported, "legal MOE is UNSUPPORTED");
  body.tokens           = 0;
  const Outcome refused = checked.execute(encode_moe(header, body));
  check(refused.record.status == kStatusFailed && refused.record.err_code == kErrIllegalCmd,
        "MOE with no tokens is illegal");
  Model release(config_dual());
  release.cmd_size = 8;
  release.cpl_size = 8;
  check(release.execute(encode_moe(header, body)).record.status == kStatusUnsupported,
        "the release leaves the MOE body unchecked");
}

}  // namespace

int main() {
  check_fp8();
  check_bf16_int8();
  check_layout_and_rules();
  check_gemm_results();
  check_long_gemm();
  check_feature_flags();
  check_engine();
  check_faults_on_two_pus();
  check_error_rules();
  check_vector_engine();
  check_dot_difference_rules();
  check_rotary_row();
  check_gather_rules();
  check_gather_results();
  check_gather_fault();
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
