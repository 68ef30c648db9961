// ============================================================================
// gn_collective_check.cpp : hand-worked collective cases for the model
// ============================================================================

#include <cstdio>
#include <string>
#include <vector>

#include "gn_collective.h"
#include "gn_fp.h"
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

Header header_of(uint8_t opcode, uint16_t mask) {
  Header header;
  header.opcode  = opcode;
  header.pu_mask = mask;
  return header;
}

ReduceArgs target_reduce(unsigned root) {
  ReduceArgs args;
  args.rows       = 8;
  args.cols       = 1024;
  args.root       = root;
  args.src_addr   = 0x100000;
  args.dst_addr   = 0x200000;
  args.src_stride = 8192;
  args.dst_stride = 4096;
  return args;
}

void write_u64(SparseMemory& memory, uint64_t address, uint64_t value) {
  std::vector<uint8_t> bytes(8);
  for (unsigned i = 0; i < 8; ++i) {
    bytes[i] = static_cast<uint8_t>(value >> (8 * i));
  }
  memory.write_block(address, bytes);
}

uint64_t read_u64(const SparseMemory& memory, uint64_t address) {
  uint64_t value = 0;
  for (unsigned i = 0; i < 8; ++i) {
    value |= uint64_t{memory.read(address + i)} << (8 * i);
  }
  return value;
}

// ============================================================================
// Bounds of section 12.1
// ============================================================================

void check_bounds() {
  const Latency target{150, 60};
  for (unsigned root : {0u, 7u, 12u}) {
    const CollectivePlan plan =
        plan_collective(config_full(), encode_reduce(header_of(kOpReduce, 0xFFFF), target_reduce(root)), target);
    check(!plan.illegal, "reduce target is legal, root " + std::to_string(root));
    check(plan.terms.f0 == 512 && plan.terms.f1 == 512 && plan.terms.wb == 512, "reduce target F0, F1, Wb");
    check(plan.terms.bursts == 128 && plan.terms.tr == 302, "reduce target Bp 128, Tr 302");
    check(plan.terms.bound == 958, "reduce target bound 958, got " + std::to_string(plan.terms.bound));
  }
  const CollectivePlan subset =
      plan_collective(config_full(), encode_reduce(header_of(kOpReduce, 0x0003), target_reduce(1)), target);
  check(subset.terms.bound == 958, "reduce target bound over two members is 958");
  const CollectivePlan dual =
      plan_collective(config_dual(), encode_reduce(header_of(kOpReduce, 0x3), target_reduce(1)), target);
  check(dual.terms.fd == 1024 && dual.terms.bound == 1414, "two-PU reduce bound 1414, got " +
                                                               std::to_string(dual.terms.bound));

  // ROWS 2048 of one-flit chunks: Tr dominates
  ReduceArgs rows  = target_reduce(0);
  rows.rows        = 2048;
  rows.cols        = 8;
  rows.src_stride  = 256;
  rows.dst_stride  = 64;
  const CollectivePlan short_rows =
      plan_collective(config_full(), encode_reduce(header_of(kOpReduce, 0xFFFF), rows), target);
  check(short_rows.terms.bursts == 1024 && short_rows.terms.tr == 16 * 151 && short_rows.terms.stream == 2416,
        "short-row reduce is bound by Tr");

  // COLS 33 over two rows on alternate pseudo-channels, INT8 output
  ReduceArgs ragged = target_reduce(0);
  ragged.rows       = 2;
  ragged.cols       = 33;
  ragged.src_stride = 256 * 3;
  ragged.dst_stride = 64;
  ragged.out_fmt    = kOutInt8;
  const CollectivePlan odd =
      plan_collective(config_full(), encode_reduce(header_of(kOpReduce, 0xFFFF), ragged), target);
  check(odd.terms.f0 == 4 + 1 && odd.terms.f1 == 1 + 4 && odd.terms.wb == 4, "ragged reduce F0, F1 and Wb");

  // all-gather of 8x512 blocks, one hop per step
  ShiftArgs gather;
  gather.rows       = 8;
  gather.row_bytes  = 512;
  gather.steps      = 15;
  gather.src_addr   = 0x10000;
  gather.dst_addr   = 0x20000;
  gather.src_stride = 512;
  gather.dst_stride = 512;
  gather.dst_step   = 4096;
  const CollectivePlan all =
      plan_collective(config_full(), encode_shift(header_of(kOpShift, 0xFFFF), gather), target);
  check(!all.illegal && all.terms.hs == 1 && all.terms.flits == 64 && all.terms.tr == 151,
        "all-gather terms Hs 1, F 64, Tr 151");
  check(all.terms.bound == 64 + 150 + 4 + 151 + 14 * 64 + 48 + 60 + 64, "all-gather bound");

  // chain subset {0, 5, 10, 15}: positions 0, 6, 8, 10, longest gap 6 forward
  ShiftArgs subset_gather = gather;
  subset_gather.steps     = 3;
  const CollectivePlan sparse =
      plan_collective(config_full(), encode_shift(header_of(kOpShift, 0x8421), subset_gather), target);
  check(sparse.terms.hs == 6, "chain SHIFT Hs over {0, 5, 10, 15} is 6, got " + std::to_string(sparse.terms.hs));

  // mesh rows, Hs is the wrap hop of 3
  ShiftArgs rows_gather = gather;
  rows_gather.topo      = kTopoRows;
  rows_gather.steps     = 3;
  const CollectivePlan mesh =
      plan_collective(config_full(), encode_shift(header_of(kOpShift, 0xFFFF), rows_gather), target);
  check(!mesh.illegal && mesh.terms.hs == 3, "mesh row SHIFT Hs 3");

  // broadcast of 4096 one-beat rows at stride 256, all on one port
  BroadcastArgs cast;
  cast.rows       = 4096;
  cast.row_bytes  = 64;
  cast.src_addr   = 0x100000;
  cast.dst_addr   = 0x400000;
  cast.src_stride = 256;
  cast.dst_stride = 64;
  const CollectivePlan wide =
      plan_collective(config_full(), encode_broadcast(header_of(kOpBroadcast, 0xFFFF), cast), target);
  check(wide.terms.bursts == 2048 && wide.terms.flits == 4096 && wide.terms.stream == 32 * 151,
        "short-row broadcast bound by Tr");
}

// ============================================================================
// Legality of section 6.5
// ============================================================================

void check_legality() {
  const Config   full  = config_full();
  const Config   dual  = config_dual();
  const Latency  latency;
  auto reduce_illegal = [&](const Config& cfg, uint16_t mask, const ReduceArgs& args) {
    return plan_collective(cfg, encode_reduce(header_of(kOpReduce, mask), args), latency).illegal;
  };
  const ReduceArgs good = target_reduce(3);
  check(!reduce_illegal(full, 0xFFFF, good), "legal reduce");
  check(reduce_illegal(full, 0, good), "reduce with zero mask");
  check(reduce_illegal(dual, 0x7, target_reduce(0)), "reduce mask above num_pu");
  check(reduce_illegal(full, 0xFFF0, good), "reduce ROOT outside the mask");
  ReduceArgs bad = good;
  bad.rows       = 0;
  check(reduce_illegal(full, 0xFFFF, bad), "reduce ROWS 0");
  bad      = good;
  bad.cols = 0;
  check(reduce_illegal(full, 0xFFFF, bad), "reduce COLS 0");
  bad       = good;
  bad.dtype = 2;
  check(reduce_illegal(full, 0xFFFF, bad), "reduce DTYPE 2");
  bad         = good;
  bad.out_fmt = 5;
  check(reduce_illegal(full, 0xFFFF, bad), "reduce OUT_FMT 5");
  bad          = good;
  bad.src_addr = 0x100040;
  check(reduce_illegal(full, 0xFFFF, bad), "reduce SRC_ADDR not a multiple of 256");
  bad            = good;
  bad.src_stride = 8192 + 64;
  check(reduce_illegal(full, 0xFFFF, bad), "reduce SRC_STRIDE not a multiple of 256");
  bad          = good;
  bad.dst_addr = 0x200020;
  check(reduce_illegal(full, 0xFFFF, bad), "reduce DST_ADDR not a multiple of 64");
  bad            = good;
  bad.src_stride = 7936;
  check(reduce_illegal(full, 0xFFFF, bad), "reduce SRC_STRIDE below 8 x COLS");
  bad            = good;
  bad.dst_stride = 4032;
  check(reduce_illegal(full, 0xFFFF, bad), "reduce DST_STRIDE below COLS x osize");
  bad      = good;
  bad.rows = 1;
  bad.src_stride = 0;
  bad.dst_stride = 0;
  check(!reduce_illegal(full, 0xFFFF, bad), "reduce ROWS 1 with zero strides is legal");
  bad          = good;
  bad.src_addr = 1ull << 32;
  check(reduce_illegal(full, 0xFFFF, bad), "reduce address above bit 31");
  bad          = good;
  bad.src_addr = (1ull << 32) - 7 * 8192 - 8192;
  check(!reduce_illegal(full, 0xFFFF, bad), "reduce source ending at 2^32 - 1 is legal");
  bad.src_addr += 256;
  check(reduce_illegal(full, 0xFFFF, bad), "reduce source past 2^32");
  bad          = good;
  bad.dst_addr = (1ull << 32) - 7 * 4096 - 4096 + 64;
  check(reduce_illegal(full, 0xFFFF, bad), "reduce destination past 2^32");

  CmdSlot slot = encode_reduce(header_of(kOpReduce, 0xFFFF), good);
  slot.words[3] |= 1ull << 42;
  check(plan_collective(full, slot, latency).illegal, "reduce reserved bit 42");
  slot = encode_reduce(header_of(kOpReduce, 0xFFFF), good);
  slot.words[3] |= 1ull << 47;
  check(plan_collective(full, slot, latency).illegal, "reduce reserved bit 47");
  slot = encode_reduce(header_of(kOpReduce, 0xFFFF), good);
  slot.words[8] = 1;
  check(plan_collective(full, slot, latency).illegal, "reduce reserved word 8");
  Header policy = header_of(kOpReduce, 0xFFFF);
  policy.policy = kPolOsS;
  check(plan_collective(full, encode_reduce(policy, good), latency).illegal, "reduce POLICY nonzero");
  Header dataflow   = header_of(kOpReduce, 0xFFFF);
  dataflow.dataflow = kDfOs;
  check(plan_collective(full, encode_reduce(dataflow, good), latency).illegal, "reduce DATAFLOW nonzero");

  // BROADCAST
  BroadcastArgs cast;
  cast.rows       = 3;
  cast.row_bytes  = 200;
  cast.src_pu     = 9;
  cast.src_addr   = 0x1000;
  cast.dst_addr   = 0x8000;
  cast.src_stride = 256;
  cast.dst_stride = 256;
  auto cast_illegal = [&](uint16_t mask, const BroadcastArgs& args) {
    return plan_collective(full, encode_broadcast(header_of(kOpBroadcast, mask), args), latency).illegal;
  };
  check(!cast_illegal(0xFFFF, cast), "legal broadcast");
  check(cast_illegal(0x00FF, cast), "broadcast SRC_PU outside the mask");
  BroadcastArgs wrong = cast;
  wrong.row_bytes     = 0;
  check(cast_illegal(0xFFFF, wrong), "broadcast ROW_BYTES 0");
  wrong           = cast;
  wrong.row_bytes = 204;
  check(cast_illegal(0xFFFF, wrong), "broadcast ROW_BYTES not a multiple of 8");
  wrong          = cast;
  wrong.src_addr = 0x1020;
  check(cast_illegal(0xFFFF, wrong), "broadcast SRC_ADDR not a multiple of 64");
  wrong            = cast;
  wrong.src_stride = 192;
  check(cast_illegal(0xFFFF, wrong), "broadcast SRC_STRIDE below ROW_BYTES");
  wrong            = cast;
  wrong.dst_stride = 128;
  check(cast_illegal(0xFFFF, wrong), "broadcast DST_STRIDE below ROW_BYTES");
  slot = encode_broadcast(header_of(kOpBroadcast, 0xFFFF), cast);
  slot.words[7] = 1;
  check(plan_collective(full, slot, latency).illegal, "broadcast reserved word 7");
  slot = encode_broadcast(header_of(kOpBroadcast, 0xFFFF), cast);
  slot.words[3] |= 1ull << 40;
  check(plan_collective(full, slot, latency).illegal, "broadcast reserved bit 40");

  // SHIFT
  ShiftArgs shift;
  shift.rows       = 2;
  shift.row_bytes  = 72;
  shift.steps      = 3;
  shift.src_addr   = 0x1000;
  shift.dst_addr   = 0x8000;
  shift.src_stride = 128;
  shift.dst_stride = 128;
  shift.dst_step   = 256;
  auto shift_illegal = [&](const Config& cfg, uint16_t mask, const ShiftArgs& args) {
    return plan_collective(cfg, encode_shift(header_of(kOpShift, mask), args), latency).illegal;
  };
  check(!shift_illegal(full, 0x000F, shift), "legal chain shift over four members");
  check(shift_illegal(full, 0x0007, shift), "shift STEPS equal to the member count");
  ShiftArgs odd = shift;
  odd.steps     = 0;
  check(shift_illegal(full, 0x000F, odd), "shift STEPS 0");
  odd      = shift;
  odd.topo = 3;
  check(shift_illegal(full, 0xFFFF, odd), "shift TOPO 3");
  odd      = shift;
  odd.topo = kTopoRows;
  check(shift_illegal(full, 0x7FFF, odd), "mesh shift without every PU");
  check(!shift_illegal(full, 0xFFFF, odd), "mesh row shift, three steps");
  odd.steps = 4;
  check(shift_illegal(full, 0xFFFF, odd), "mesh row shift, four steps");
  odd          = shift;
  odd.dst_step = 192;
  check(shift_illegal(full, 0x000F, odd), "shift DST_STEP below the block span");
  odd          = shift;
  odd.dst_step = 288;
  check(shift_illegal(full, 0x000F, odd), "shift DST_STEP not a multiple of 64");
  odd            = shift;
  odd.rows       = 64;
  odd.row_bytes  = 512;
  odd.src_stride = 512;
  odd.dst_stride = 512;
  odd.dst_step   = 32768;
  odd.steps      = 2;
  check(!shift_illegal(full, 0x000F, odd), "shift staging of 32 KB in one block");
  odd.steps = 3;
  check(!shift_illegal(full, 0x000F, odd), "shift staging of 64 KB");
  odd.rows       = 65;
  odd.dst_step   = 65 * 512;
  check(shift_illegal(full, 0x000F, odd), "shift staging above 64 KB");
  ShiftArgs single = shift;
  single.steps     = 1;
  check(shift_illegal(full, 0x0004, single), "chain shift with one member");
  single.topo = kTopoColumns;
  check(shift_illegal(dual, 0x3, single), "column shift on two PUs");
  single.topo = kTopoRows;
  check(!shift_illegal(dual, 0x3, single), "row shift on two PUs");
  slot = encode_shift(header_of(kOpShift, 0x000F), shift);
  slot.words[7] |= 1ull << 32;
  check(plan_collective(full, slot, latency).illegal, "shift reserved word 7 high half");
  slot = encode_shift(header_of(kOpShift, 0x000F), shift);
  slot.words[3] |= 1ull << 39;
  check(plan_collective(full, slot, latency).illegal, "shift reserved bit 39");
}

// ============================================================================
// Results
// ============================================================================

void check_reduce_values() {
  ReduceArgs args;
  args.out_fmt = kOutInt64;
  check(reduce_element(args, -2).size() == 8, "INT64 element is 8 bytes");
  const std::vector<uint8_t> minus_two = reduce_element(args, -2);
  check(minus_two[0] == 0xFE && minus_two[7] == 0xFF, "INT64 -2");

  args.out_fmt = kOutFp32;
  args.scale   = float_bits(0.5f);
  std::vector<uint8_t> bytes = reduce_element(args, -2);
  check(bytes == std::vector<uint8_t>{0x00, 0x00, 0x80, 0xBF}, "FP32 -2 x 0.5 is -1.0");
  args.dtype = kFp8;
  args.scale = float_bits(1.0f);
  bytes      = reduce_element(args, 1ll << 18);
  check(bytes == std::vector<uint8_t>{0x00, 0x00, 0x80, 0x3F}, "FP8 LSB: 2^18 units is 1.0");
  args.dtype = kInt8;
  bytes      = reduce_element(args, static_cast<int64_t>(0x8000000000000000ull));
  check(bytes == std::vector<uint8_t>{0x00, 0x00, 0x00, 0xDF}, "FP32 of -2^63");
  bytes = reduce_element(args, static_cast<int64_t>((1ull << 63) - 16));
  check(bytes == std::vector<uint8_t>{0x00, 0x00, 0x00, 0x5F}, "FP32 of 2^63 - 16 rounds to 2^63");
  bytes = reduce_element(args, (1ll << 24) + 1);
  check(bytes == std::vector<uint8_t>{0x00, 0x00, 0x80, 0x4B}, "FP32 of 2^24 + 1 ties to even");
  args.out_fmt   = kOutInt8;
  args.out_scale = float_bits(0.25f);
  bytes          = reduce_element(args, 10);
  check(bytes == std::vector<uint8_t>{2}, "INT8 of 10 x 0.25 ties to even");
  bytes = reduce_element(args, 1000);
  check(bytes == std::vector<uint8_t>{127}, "INT8 saturates");
  args.out_fmt = kOutBf16;
  bytes        = reduce_element(args, 257);
  check(bytes == std::vector<uint8_t>{0x80, 0x43}, "BF16 of 257 ties to 256");
  args.out_fmt   = kOutFp8;
  args.out_scale = float_bits(1.0f);
  bytes          = reduce_element(args, -1000);
  check(bytes == std::vector<uint8_t>{0xFE}, "FP8 saturates to -448");

  // sixteen members on the engine model, with a wrap
  Model model(config_full());
  model.cmd_size = 8;
  model.cpl_size = 8;
  ReduceArgs wrap;
  wrap.rows       = 1;
  wrap.cols       = 3;
  wrap.root       = 6;
  wrap.out_fmt    = kOutInt64;
  wrap.src_addr   = 0x1000;
  wrap.dst_addr   = 0x4000;
  for (unsigned pu = 0; pu < 16; ++pu) {
    write_u64(model.hbm[pu], 0x1000, 1ull << 59);
    write_u64(model.hbm[pu], 0x1008, (1ull << 51) - 1);
    write_u64(model.hbm[pu], 0x1010, static_cast<uint64_t>(-(1ll << 51)));
  }
  const Outcome done = model.execute(encode_reduce(header_of(kOpReduce, 0xFFFF), wrap));
  check(done.record.status == kStatusOk, "sixteen-member reduce completes OK");
  check(read_u64(model.hbm[6], 0x4000) == 0x8000000000000000ull, "sixteen of 2^59 wrap to -2^63");
  check(read_u64(model.hbm[6], 0x4008) == 16 * ((1ull << 51) - 1), "sixteen of 2^51 - 1");
  check(read_u64(model.hbm[6], 0x4010) == static_cast<uint64_t>(-(1ll << 55)), "sixteen of -2^51");
  check(model.hbm[5].read(0x4000) == SparseMemory(6).read(0x4000), "only ROOT writes");
  check(done.bound == plan_collective(config_full(), encode_reduce(header_of(kOpReduce, 0xFFFF), wrap),
                                      Latency{}).terms.bound,
        "outcome carries the collective bound");

  // a read error on PU 9 poisons ROOT, later commands abort
  ReduceArgs partial = wrap;
  partial.out_fmt    = kOutFp32;
  model.faults.push_back(HbmFault{9, 0x1000, kErrRdSlverr, 0x1000});
  const Outcome broken = model.execute(encode_reduce(header_of(kOpReduce, 0x0FF0), partial));
  check(broken.record.status == kStatusFailed && broken.record.err_code == kErrRdSlverr &&
            broken.record.err_pu_mask == ((1u << 9) | (1u << 6)) && broken.record.err_addr == 0x1000 &&
            broken.error_record.pu == 9,
        "read error on PU 9: FAILED, PUs 9 and ROOT 6 in ERR_PU_MASK");
  check(model.execute(encode_reduce(header_of(kOpReduce, 0xFFFF), wrap)).record.status == kStatusAborted,
        "command after the failed reduce is aborted");

  // a critical member, then a critical non-member, then a watchdog expiry
  model.clear_error();
  model.critical_pus.push_back(11);
  const Outcome hot = model.execute(encode_reduce(header_of(kOpReduce, 0x0FF1), wrap));
  check(hot.record.status == kStatusFailed && hot.record.err_code == kErrThermal &&
            hot.record.err_pu_mask == ((1u << 11) | (1u << 6)) && hot.record.err_addr == 0 &&
            hot.error_record.pu == 11 && model.critical_pus.empty(),
        "critical member 11: FAILED with 0x08, PU 11 and ROOT 6 in ERR_PU_MASK, address 0");
  model.clear_error();
  model.critical_pus.push_back(15);
  const Outcome forwarder = model.execute(encode_reduce(header_of(kOpReduce, 0x00F0), wrap));
  check(forwarder.record.status == kStatusOk && model.critical_pus.size() == 1,
        "a critical non-member fails nothing");
  model.critical_pus.clear();
  model.faults.push_back(HbmFault{12, 0x1000, kErrRdDecerr, 0x1000});
  model.critical_pus.push_back(4);
  const Outcome both = model.execute(encode_reduce(header_of(kOpReduce, 0xFFFF), wrap));
  check(both.record.err_code == kErrThermal && both.error_record.pu == 4 && both.record.err_addr == 0 &&
            both.record.err_pu_mask == ((1u << 4) | (1u << 12) | (1u << 6)),
        "the lowest failing PU sets the code: 0x08 of PU 4 over the DECERR of PU 12");
  model.clear_error();
  model.watchdog_tags.push_back(0x77);
  Header timed   = header_of(kOpReduce, 0xFFFF);
  timed.tag      = 0x77;
  const Outcome late = model.execute(encode_reduce(timed, wrap));
  check(late.record.status == kStatusFailed && late.record.err_code == kErrWatchdog &&
            late.error_record.pu == 0xFF && late.record.err_addr == 0 && late.record.err_pu_mask == 0 &&
            model.watchdog_tags.empty(),
        "watchdog expiry: FAILED with 0x07 of PU 0xFF and ERR_PU_MASK 0");
}

void check_placement() {
  const Config cfg = config_full();

  // SHIFT groups and order
  ShiftArgs args;
  const auto chain = shift_groups(cfg, 0x8421, args);
  check(chain.size() == 1 && chain[0] == std::vector<unsigned>({0, 5, 10, 15}), "chain group in chain order");
  args.reverse        = true;
  const auto reversed = shift_groups(cfg, 0x8421, args);
  check(reversed[0] == std::vector<unsigned>({15, 10, 5, 0}), "reverse chain group");
  args.reverse   = false;
  args.topo      = kTopoColumns;
  const auto col = shift_groups(cfg, 0xFFFF, args);
  check(col.size() == 4 && col[1] == std::vector<unsigned>({1, 5, 9, 13}), "mesh column group");

  // all-gather on the engine model: member i holds B[i - j]
  Model model(cfg);
  model.cmd_size = 8;
  model.cpl_size = 8;
  for (unsigned pu = 0; pu < 16; ++pu) {
    model.hbm[pu].write_block(0x1000, std::vector<uint8_t>(16, static_cast<uint8_t>(0xA0 + pu)));
  }
  ShiftArgs gather;
  gather.rows      = 1;
  gather.row_bytes = 16;
  gather.steps     = 15;
  gather.src_addr  = 0x1000;
  gather.dst_addr  = 0x8000;
  gather.dst_step  = 64;
  check(model.execute(encode_shift(header_of(kOpShift, 0xFFFF), gather)).record.status == kStatusOk,
        "all-gather completes OK");
  check(model.hbm[1].read(0x8000) == 0xA0 && model.hbm[0].read(0x8000) == 0xA4 &&
            model.hbm[0].read(0x8040) == 0xA8 && model.hbm[7].read(0x8000) == 0xA3,
        "all-gather blocks follow the chain");
  check(model.hbm[2].read(0x8000 + 14 * 64) == 0xA3, "last step brings the next member's block");

  // BROADCAST own copy
  BroadcastArgs cast;
  cast.rows      = 1;
  cast.row_bytes = 8;
  cast.src_pu    = 5;
  cast.src_addr  = 0x1000;
  cast.dst_addr  = 0x1000;
  const CollectivePlan same = plan_collective(cfg, encode_broadcast(header_of(kOpBroadcast, 0x0030), cast), {});
  check(same.writes[5].empty() && same.writes[4].size() == 1, "identical range on SRC_PU is not written");
  cast.dst_addr = 0x2000;
  const CollectivePlan copy = plan_collective(cfg, encode_broadcast(header_of(kOpBroadcast, 0x0030), cast), {});
  check(copy.writes[5].size() == 1 && copy.writes[6].empty(), "own copy on SRC_PU, nothing on a non-member");
  check(poison_receivers(cfg, encode_broadcast(header_of(kOpBroadcast, 0x0030), cast), 5) == 0x0010,
        "a failing SRC_PU poisons every other member");
}

}  // namespace

int main() {
  check_bounds();
  check_legality();
  check_reduce_values();
  check_placement();
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
