// ============================================================================
// gn_collective_tests.h : top-level REDUCE, BROADCAST and SHIFT tests
// ============================================================================

// Included by gn_top_tests.cpp inside its anonymous namespace, after the
// bench, the helpers and the GEMM test list, so it includes nothing itself.

// ============================================================================
// Stimulus
// ============================================================================

constexpr uint64_t kReduceLimit = 1200;

enum class Partials { kRandom, kExtremes };

struct ReduceSpec {
  uint16_t mask       = 0;
  unsigned root       = 0;
  uint32_t rows       = 8;
  uint32_t cols       = 1024;
  uint8_t  dtype      = kInt8;
  uint8_t  out_fmt    = kOutFp32;
  uint32_t src_stride = 0;
  uint32_t dst_stride = 0;
  unsigned src_offset = 0;
  float    scale      = 0.0f;
  Partials partials   = Partials::kRandom;
};

struct MoveSpec {
  uint16_t mask       = 0;
  unsigned src_pu     = 0;
  uint32_t rows       = 4;
  uint32_t row_bytes  = 512;
  uint32_t src_stride = 0;
  uint32_t dst_stride = 0;
  unsigned steps      = 1;
  uint8_t  topo       = kTopoChain;
  bool     reverse    = false;
  bool     in_place   = false;
};

uint16_t bit(unsigned pu) {
  return static_cast<uint16_t>(1u << pu);
}

bool is_member(uint16_t mask, unsigned pu) {
  return ((mask >> pu) & 1u) != 0;
}

// PU at chain position p
unsigned chain_pu(const Config& cfg, unsigned position) {
  return chain_order(cfg).at(position);
}

void preload(Bench& b, unsigned pu, uint64_t address, const std::vector<uint8_t>& bytes) {
  b.hw.memory[pu].write_block(address, bytes);
  b.model.hbm[pu].write_block(address, bytes);
}

// Partial magnitudes spread over every power of two up to 2^51.
uint64_t random_partial(std::mt19937_64& random) {
  std::uniform_int_distribution<int>      exponent(0, 51);
  std::uniform_int_distribution<uint64_t> bits;
  const int      width     = exponent(random);
  const uint64_t magnitude = width == 0 ? 0 : (bits(random) >> (64 - width));
  return (bits(random) & 1u) != 0 ? static_cast<uint64_t>(-static_cast<int64_t>(magnitude)) : magnitude;
}

// Column c of member index i, for the sums of the reduce that checks extremes.
uint64_t extreme_partial(unsigned column, unsigned index) {
  const uint64_t top51 = (1ull << 51) - 1;
  const uint64_t low51 = static_cast<uint64_t>(-(1ll << 51));
  switch (column % 8) {
    case 0: return top51;
    case 1: return low51;
    case 2: return index % 2 == 0 ? top51 : low51;
    case 3: return (1ull << 59) - 1;
    case 4: return static_cast<uint64_t>(-(1ll << 59));
    case 5: return 1ull << 59;
    case 6: return index == 0 ? 0x7FFFFFFFFFFFFFFFull : 1;
    default: return index == 0 ? 0x8000000000000000ull : static_cast<uint64_t>(-1ll);
  }
}

// Fills the partial rows of every PU, members or not, so that a read or an
// add on the wrong PU changes a sum.
CmdSlot reduce_command(Bench& b, const ReduceSpec& spec, uint64_t tag, uint64_t shared_src = 0) {
  const Config&  cfg   = b.model.config();
  const unsigned osize = reduce_out_size(spec.out_fmt);
  ReduceArgs     args;
  args.rows       = spec.rows;
  args.cols       = spec.cols;
  args.root       = spec.root;
  args.dtype      = spec.dtype;
  args.out_fmt    = spec.out_fmt;
  args.src_stride = spec.src_stride != 0 ? spec.src_stride : static_cast<uint32_t>(round_up(8ull * spec.cols, 256));
  args.dst_stride = spec.dst_stride != 0 ? spec.dst_stride
                                         : static_cast<uint32_t>(round_up(uint64_t{spec.cols} * osize, 64) + 64);
  const uint64_t src_bytes = uint64_t{spec.rows} * args.src_stride + spec.src_offset;
  args.src_addr            = shared_src != 0 ? shared_src : b.sb.allocate(src_bytes) + spec.src_offset;
  args.dst_addr            = b.sb.allocate(uint64_t{spec.rows} * args.dst_stride);

  if (shared_src == 0) {
    for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
      unsigned index = 0;
      for (unsigned other = 0; other < pu; ++other) {
        index += is_member(spec.mask, other) ? 1 : 0;
      }
      for (uint32_t r = 0; r < spec.rows; ++r) {
        std::vector<uint8_t> row(8ull * spec.cols);
        for (uint32_t c = 0; c < spec.cols; ++c) {
          const uint64_t value =
              spec.partials == Partials::kExtremes ? extreme_partial(c, index) : random_partial(b.sb.random);
          for (unsigned i = 0; i < 8; ++i) {
            row[8ull * c + i] = static_cast<uint8_t>(value >> (8 * i));
          }
        }
        preload(b, pu, args.src_addr + uint64_t{r} * args.src_stride, row);
      }
    }
  }

  // SCALE near the inverse of a typical sum, and OUT_SCALE that spreads the
  // results over the INT8 or FP8 range with some saturation
  args.scale = float_bits(spec.scale != 0.0f ? spec.scale
                                             : spec.dtype == kInt8 ? std::ldexp(1.37f, -44) : std::ldexp(1.37f, -26));
  if (spec.out_fmt == kOutInt8 || spec.out_fmt == kOutFp8) {
    std::vector<float> magnitudes;
    const float        lsb = spec.dtype == kInt8 ? 1.0f : std::ldexp(1.0f, -18);
    for (uint32_t c = 0; c < spec.cols; ++c) {
      uint64_t sum = 0;
      for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
        if (is_member(spec.mask, pu)) {
          const std::vector<uint8_t> lane = b.model.hbm[pu].read_block(args.src_addr + 8ull * c, 8);
          uint64_t                   value = 0;
          for (unsigned i = 0; i < 8; ++i) {
            value |= uint64_t{lane[i]} << (8 * i);
          }
          sum += value;
        }
      }
      const float f1 = static_cast<float>(static_cast<int64_t>(sum)) * lsb * bits_float(args.scale);
      if (std::isfinite(f1) && f1 != 0.0f) {
        magnitudes.push_back(std::fabs(f1));
      }
    }
    float middle = 1.0f;
    if (!magnitudes.empty()) {
      std::nth_element(magnitudes.begin(), magnitudes.begin() + magnitudes.size() / 2, magnitudes.end());
      middle = magnitudes[magnitudes.size() / 2];
    }
    args.out_scale = float_bits((spec.out_fmt == kOutInt8 ? 60.0f : 150.0f) / middle);
  }

  Header header;
  header.opcode  = kOpReduce;
  header.pu_mask = spec.mask;
  header.tag     = tag;
  return encode_reduce(header, args);
}

// Source rows of random bytes on every PU, with a spare beat after each row.
uint64_t move_source(Bench& b, const MoveSpec& spec, uint32_t src_stride) {
  const uint64_t address = b.sb.allocate(uint64_t{spec.rows} * src_stride);
  std::uniform_int_distribution<int> byte(0, 255);
  for (unsigned pu = 0; pu < b.model.config().num_pu; ++pu) {
    for (uint32_t r = 0; r < spec.rows; ++r) {
      std::vector<uint8_t> row(spec.row_bytes);
      for (auto& value : row) {
        value = static_cast<uint8_t>(byte(b.sb.random));
      }
      preload(b, pu, address + uint64_t{r} * src_stride, row);
    }
  }
  return address;
}

uint32_t row_pitch(const MoveSpec& spec, uint32_t given) {
  return given != 0 ? given : static_cast<uint32_t>(round_up(spec.row_bytes, 64) + 64);
}

CmdSlot broadcast_command(Bench& b, const MoveSpec& spec, uint64_t tag) {
  BroadcastArgs args;
  args.rows       = spec.rows;
  args.row_bytes  = spec.row_bytes;
  args.src_pu     = spec.src_pu;
  args.src_stride = row_pitch(spec, spec.src_stride);
  args.dst_stride = spec.in_place ? args.src_stride : row_pitch(spec, spec.dst_stride);
  args.src_addr   = move_source(b, spec, args.src_stride);
  args.dst_addr   = spec.in_place ? args.src_addr : b.sb.allocate(uint64_t{spec.rows} * args.dst_stride);
  Header header;
  header.opcode  = kOpBroadcast;
  header.pu_mask = spec.mask;
  header.tag     = tag;
  return encode_broadcast(header, args);
}

CmdSlot shift_command(Bench& b, const MoveSpec& spec, uint64_t tag) {
  ShiftArgs args;
  args.rows       = spec.rows;
  args.row_bytes  = spec.row_bytes;
  args.steps      = spec.steps;
  args.topo       = spec.topo;
  args.reverse    = spec.reverse;
  args.src_stride = row_pitch(spec, spec.src_stride);
  args.dst_stride = row_pitch(spec, spec.dst_stride);
  args.dst_step   = static_cast<uint32_t>(round_up(uint64_t{spec.rows} * args.dst_stride, 64) + 64);
  args.src_addr   = move_source(b, spec, args.src_stride);
  args.dst_addr   = b.sb.allocate(uint64_t{spec.steps} * args.dst_step);
  Header header;
  header.opcode  = kOpShift;
  header.pu_mask = spec.mask;
  header.tag     = tag;
  return encode_shift(header, args);
}

ReduceSpec target_block(uint16_t mask, unsigned root) {
  ReduceSpec spec;
  spec.mask       = mask;
  spec.root       = root;
  spec.src_stride = 8192;
  return spec;
}

// A REDUCE whose only member is ROOT keeps every PU in the collective.
void clean_reduce(Bench& b, uint64_t tag) {
  const Config& cfg  = b.model.config();
  ReduceSpec    spec = target_block(all_pus(cfg), cfg.num_pu - 1);
  spec.rows          = 2;
  spec.cols          = 300;
  b.single(reduce_command(b, spec, tag));
}

void print_terms(const char* name, const Bench& b, const CmdSlot& slot) {
  const CollectivePlan plan = plan_collective(b.model.config(), slot, b.model.latency);
  std::printf("%s: F0 %llu, F1 %llu, Fd %llu, Wb %llu, F %llu, Hs %llu, Bp %llu, Tr %llu, bound %llu\n", name,
              static_cast<unsigned long long>(plan.terms.f0), static_cast<unsigned long long>(plan.terms.f1),
              static_cast<unsigned long long>(plan.terms.fd), static_cast<unsigned long long>(plan.terms.wb),
              static_cast<unsigned long long>(plan.terms.flits), static_cast<unsigned long long>(plan.terms.hs),
              static_cast<unsigned long long>(plan.terms.bursts), static_cast<unsigned long long>(plan.terms.tr),
              static_cast<unsigned long long>(plan.terms.bound));
}

// ============================================================================
// Reduce target and REDUCE forms
// ============================================================================

// The requirement applies to GnCfgFull. On GnCfgDual the same block is held
// to its own bound of 1,414 cycles and the figure is printed.
void test_perf_reduce(Bench& b) {
  const Config&  cfg   = b.model.config();
  const bool     full  = cfg.num_pu == 16;
  const CmdSlot  slot  = reduce_command(b, target_block(all_pus(cfg), full ? 5 : 1), 0x2000);
  b.single(slot);
  const uint64_t cycles = b.sb.measured.empty() ? 0 : b.sb.measured.back();
  const uint64_t bound  = b.sb.outcomes.empty() ? 0 : b.sb.outcomes.back().bound;
  print_terms("perf-reduce", b, slot);
  std::printf("perf-reduce: 16 x 8x1024 partials to ROOT %u, FP32, %u PUs, Lr=%u: %llu cycles, limit %s, "
              "cycle-model bound %llu\n",
              full ? 5u : 1u, cfg.num_pu, b.hw.read_latency, static_cast<unsigned long long>(cycles),
              full ? "1200" : "none on two PUs", static_cast<unsigned long long>(bound));
  std::printf("perf-reduce: ROOT took %u write bursts\n", b.hw.write_bursts(full ? 5 : 1));
  b.sb.check(bound == (full ? 958u : 1414u), "bound of section 12.1: " + std::to_string(bound));
  b.sb.check(cycles != 0, "the reduce retired and was timed");
  if (full) {
    b.sb.check(cycles <= kReduceLimit, "reduce target within 1200 cycles");
  }
}

void test_reduce_every_root(Bench& b) {
  const Config& cfg = b.model.config();
  for (unsigned root = 0; root < cfg.num_pu; ++root) {
    b.single(reduce_command(b, target_block(all_pus(cfg), root), 0x2100 + root));
  }
}

void test_reduce_subsets(Bench& b) {
  const Config& cfg = b.model.config();
  struct Subset {
    uint16_t mask;
    unsigned root;
  };
  std::vector<Subset> subsets;
  if (cfg.num_pu == 16) {
    uint16_t but_neighbours = static_cast<uint16_t>(0xFFFF & ~bit(5) & ~bit(7));
    subsets = {{0x000F, 0},       {0x0003, 1},  {0x8421, 10},
               {bit(3), 3},       {but_neighbours, 6},
               {0x0111, 4},       {0x0401, 10}};
  } else {
    subsets = {{bit(0), 0}, {bit(1), 1}, {0x3, 0}};
  }
  unsigned index = 0;
  for (const Subset& subset : subsets) {
    ReduceSpec spec = target_block(subset.mask, subset.root);
    spec.rows       = 2;
    spec.cols       = 520;
    b.single(reduce_command(b, spec, 0x2200 + index++));
  }
}

void test_reduce_formats(Bench& b) {
  const Config& cfg = b.model.config();
  unsigned      tag = 0x2300;
  for (uint8_t dtype : {kInt8, kFp8}) {
    for (uint8_t out_fmt = kOutFp32; out_fmt <= kOutInt64; ++out_fmt) {
      ReduceSpec spec = target_block(all_pus(cfg), (tag * 7) % cfg.num_pu);
      spec.rows       = 3;
      spec.cols       = 100;
      spec.src_stride = 1024;
      spec.dtype      = dtype;
      spec.out_fmt    = out_fmt;
      b.single(reduce_command(b, spec, tag++));
    }
  }
}

void test_collective_ragged(Bench& b) {
  const Config& cfg    = b.model.config();
  const uint16_t every = all_pus(cfg);
  unsigned      tag    = 0x2400;
  uint8_t       format = kOutFp32;
  for (uint32_t cols : {1u, 7u, 33u, 1000u}) {
    for (uint32_t rows : {1u, 3u}) {
      ReduceSpec spec = target_block(every, (cols + rows) % cfg.num_pu);
      spec.rows       = rows;
      spec.cols       = cols;
      spec.src_stride = static_cast<uint32_t>(round_up(8ull * cols, 256) | 256);
      spec.out_fmt    = format;
      format          = static_cast<uint8_t>((format + 1) % 5);
      b.single(reduce_command(b, spec, tag++));
    }
  }
  for (uint32_t row_bytes : {8u, 72u, 200u}) {
    MoveSpec cast;
    cast.mask      = every;
    cast.src_pu    = chain_pu(cfg, cfg.num_pu / 2);
    cast.rows      = 3;
    cast.row_bytes = row_bytes;
    b.single(broadcast_command(b, cast, tag++));
    MoveSpec shift  = cast;
    shift.steps     = cfg.num_pu - 1;
    b.single(shift_command(b, shift, tag++));
  }
}

void test_reduce_exact_extremes(Bench& b) {
  const Config& cfg  = b.model.config();
  ReduceSpec    spec = target_block(all_pus(cfg), 0);
  spec.rows          = 1;
  spec.cols          = 64;
  spec.partials      = Partials::kExtremes;
  spec.scale         = 1.0f;
  const CmdSlot first = reduce_command(b, spec, 0x2500);
  b.single(first);
  const uint64_t src = decode_reduce(first).src_addr;
  spec.scale         = 0.0f;
  for (uint8_t dtype : {kInt8, kFp8}) {
    for (uint8_t out_fmt = kOutFp32; out_fmt <= kOutInt64; ++out_fmt) {
      spec.dtype   = dtype;
      spec.out_fmt = out_fmt;
      spec.root    = (out_fmt + dtype) % cfg.num_pu;
      b.single(reduce_command(b, spec, 0x2510 + 8u * dtype + out_fmt, src));
    }
  }

  // INT64 sums of the first command, independent of the model
  if (cfg.num_pu == 16) {
    const ReduceArgs args = decode_reduce(first);
    auto sum_at = [&](unsigned column) {
      uint64_t value = 0;
      for (unsigned i = 0; i < 4; ++i) {
        value |= uint64_t{b.hw.memory[0].read(args.dst_addr + 4ull * column + i)} << (8 * i);
      }
      return value;
    };
    b.sb.check(sum_at(3) == 0x5F000000u, "sixteen of 2^59 - 1 give FP32 0x5F000000");
    b.sb.check(sum_at(4) == 0xDF000000u, "sixteen of -2^59 give FP32 0xDF000000");
    b.sb.check(sum_at(5) == 0xDF000000u, "sixteen of 2^59 wrap to -2^63");
  }
}

void test_reduce_one_direction(Bench& b) {
  const Config& cfg = b.model.config();
  unsigned      tag = 0x2600;
  for (unsigned offset : {0u, 256u}) {
    for (uint32_t cols : {1u, 8u, 32u}) {
      ReduceSpec spec = target_block(all_pus(cfg), cfg.num_pu - 1);
      spec.rows       = 1;
      spec.cols       = cols;
      spec.src_offset = offset;
      const CmdSlot slot = reduce_command(b, spec, tag++);
      const CollectivePlan plan = plan_collective(cfg, slot, b.model.latency);
      b.sb.check((offset == 0 ? plan.terms.f1 : plan.terms.f0) == 0, "one direction holds no chunk");
      b.single(slot);
      clean_reduce(b, tag++);
    }
  }
  ReduceSpec spec = target_block(all_pus(cfg), 0);
  spec.cols       = 32;
  spec.src_stride = 512;
  b.single(reduce_command(b, spec, tag++));
  clean_reduce(b, tag++);
}

// The subset REDUCE leaves flits on the ring that the 16-PU GEMM must not
// meet, and the GEMM's items queue behind the forward-only items.
void test_subset_reduce_then_gemm(Bench& b) {
  const Config&  cfg   = b.model.config();
  const uint16_t every = all_pus(cfg);
  const uint16_t few   = cfg.num_pu == 16 ? 0x000F : bit(1);
  b.sb.stage(reduce_command(b, target_block(few, cfg.num_pu == 16 ? 0 : 1), 0x2700));
  GemmSpec os = spec(8, 512, 64 * cfg.num_pu, kInt8, kOutBf16, every, kDfOs);
  os.policy   = kPolOsS;
  b.sb.stage(b.sb.gemm(os, 0x2701));
  b.sb.doorbell();
  b.sb.drain(2, kDrainBudget);

  // the same subset followed by an all-gather on every channel of the ring
  b.sb.stage(reduce_command(b, target_block(few, cfg.num_pu == 16 ? 3 : 1), 0x2702));
  MoveSpec gather;
  gather.mask  = every;
  gather.steps = cfg.num_pu - 1;
  b.sb.stage(shift_command(b, gather, 0x2703));
  b.sb.stage(b.sb.gemm(os, 0x2704));
  b.sb.doorbell();
  b.sb.drain(3, kDrainBudget);
}

// Rows of one or two flits, where the limit of 64 reads per port sets the
// bound through Tr.
void test_collective_short_rows(Bench& b) {
  const Config&  cfg   = b.model.config();
  const uint16_t every = all_pus(cfg);
  for (uint32_t cols : {8u, 16u}) {
    ReduceSpec spec = target_block(every, cols == 8 ? 0 : cfg.num_pu - 1);
    spec.rows       = 2048;
    spec.cols       = cols;
    spec.src_stride = 256;
    spec.dst_stride = 64;
    const CmdSlot slot = reduce_command(b, spec, 0x2680 + cols);
    print_terms("short-rows", b, slot);
    b.single(slot);
  }
  MoveSpec cast;
  cast.mask       = every;
  cast.src_pu     = chain_pu(cfg, cfg.num_pu / 2);
  cast.rows       = 4096;
  cast.row_bytes  = 64;
  cast.src_stride = 256;
  cast.dst_stride = 64;
  const CmdSlot slot = broadcast_command(b, cast, 0x2690);
  print_terms("short-rows", b, slot);
  b.single(slot);
}

// The two streams share the one channel of the two-PU ring. The source PU's
// ports return at different latencies, so the flits of the two halves reach
// ROOT interleaved. The bound assumes one latency, so it is not checked.
void test_reduce_two_pu_interleave(Bench& b) {
  unsigned tag = 0x26A0;
  for (unsigned root : {0u, 1u}) {
    const unsigned source = 1 - root;
    b.hw.port_latency.assign(4, 0);
    b.hw.port_latency[2 * source]     = 100;
    b.hw.port_latency[2 * source + 1] = 200;
    for (uint32_t cols : {40u, 33u, 1000u}) {
      ReduceSpec spec = target_block(0x3, root);
      spec.rows       = 3;
      spec.cols       = cols;
      spec.src_stride = cols > 96 ? 8448 : 768;
      b.sb.stage(reduce_command(b, spec, tag++), false);
      b.sb.doorbell();
      b.sb.drain(1, kDrainBudget);
    }
  }
  b.hw.port_latency.clear();
}

// One member starts late behind a long GEMM and another reads slowly, so one
// direction's flits wait at a member while the other direction runs.
void test_reduce_skewed_start(Bench& b) {
  const Config&  cfg  = b.model.config();
  const bool     full = cfg.num_pu == 16;
  const unsigned busy = full ? 5 : 1;
  const unsigned slow = full ? 9 : 0;
  b.hw.port_latency.assign(2 * cfg.num_pu, 0);
  b.hw.port_latency[2 * slow]     = 200;
  b.hw.port_latency[2 * slow + 1] = 200;
  b.sb.stage(b.sb.gemm(spec(8, 1024, 256, kInt8, kOutBf16, bit(busy)), 0x26B0), false);
  b.sb.stage(reduce_command(b, target_block(all_pus(cfg), full ? 2 : 0), 0x26B1), false);
  b.sb.doorbell();
  b.sb.drain(2, kDrainBudget);
  b.hw.port_latency.clear();
  clean_reduce(b, 0x26B2);
}

// A long GEMM on one PU, a subset REDUCE that leaves that PU out, and a REDUCE
// on every PU. The second REDUCE commits while the GEMM still runs, and the
// busy PU later finishes its forward-only item of the first one at once.
void test_collective_behind_forward_item(Bench& b) {
  const Config&  cfg    = b.model.config();
  const bool     full   = cfg.num_pu == 16;
  const unsigned busy   = full ? 5 : 1;
  const uint16_t subset = full ? 0x000F : bit(0);
  for (bool reset : {false, true}) {
    b.sb.stage(b.sb.gemm(spec(8, 2048, 256, kInt8, kOutBf16, bit(busy)), 0x26C0 + reset), !reset);
    ReduceSpec first = target_block(subset, 0);
    first.rows       = 2;
    b.sb.stage(reduce_command(b, first, 0x26C2 + reset), !reset);
    ReduceSpec second = target_block(all_pus(cfg), full ? 12 : 1);
    second.rows       = 2;
    b.sb.stage(reduce_command(b, second, 0x26C4 + reset), !reset);
    b.sb.doorbell();
    if (!reset) {
      b.sb.drain(3, kDrainBudget);
      continue;
    }

    // engine reset with both collectives committed and the GEMM running
    b.sb.irregular = true;
    b.hw.run(2000);
    b.hw.apb_write(kRegCtrl, kCtrlEnable | kCtrlEngReset);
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
    b.sb.check(b.hw.quiet_ports(), "every PU drained its AXI transactions");
    clean_reduce(b, 0x26C6);
  }
}

// ============================================================================
// BROADCAST and SHIFT
// ============================================================================

void test_broadcast_placement(Bench& b) {
  const Config&  cfg   = b.model.config();
  const unsigned last  = cfg.num_pu - 1;
  const uint16_t every = all_pus(cfg);
  unsigned       tag   = 0x2800;

  // chain ends and middle, a partial last flit
  for (unsigned position : {0u, last, cfg.num_pu / 2}) {
    MoveSpec cast;
    cast.mask      = every;
    cast.src_pu    = chain_pu(cfg, position);
    cast.rows      = 5;
    cast.row_bytes = 200;
    b.single(broadcast_command(b, cast, tag++));
  }

  // own copy skipped for an identical range, kept for a different one
  MoveSpec same;
  same.mask      = every;
  same.src_pu    = chain_pu(cfg, cfg.num_pu / 2);
  same.rows      = 3;
  same.row_bytes = 136;
  same.in_place  = true;
  b.single(broadcast_command(b, same, tag++));

  // subsets, with forwarding non-members between members
  if (cfg.num_pu == 16) {
    MoveSpec sparse;
    sparse.mask      = bit(0) | bit(9) | bit(4);
    sparse.src_pu    = 9;
    sparse.rows      = 2;
    sparse.row_bytes = 1000;
    b.single(broadcast_command(b, sparse, tag++));
    sparse.mask   = bit(12) | bit(3);
    sparse.src_pu = 12;
    b.single(broadcast_command(b, sparse, tag++));
  }
  MoveSpec alone;
  alone.mask      = bit(last);
  alone.src_pu    = last;
  alone.rows      = 2;
  alone.row_bytes = 64;
  b.single(broadcast_command(b, alone, tag++));
}

void test_allgather_cut_through(Bench& b) {
  const Config& cfg = b.model.config();
  MoveSpec      gather;
  gather.mask       = all_pus(cfg);
  gather.rows       = 8;
  gather.row_bytes  = 512;
  gather.src_stride = 512;
  gather.dst_stride = 512;
  gather.steps      = cfg.num_pu - 1;
  const CmdSlot slot = shift_command(b, gather, 0x2900);
  print_terms("allgather", b, slot);
  b.single(slot);
  if (cfg.num_pu == 16) {
    for (uint8_t topo : {kTopoRows, kTopoColumns}) {
      MoveSpec mesh = gather;
      mesh.topo     = topo;
      mesh.steps    = cfg.mesh_width - 1;
      b.single(shift_command(b, mesh, 0x2901 + topo));
    }
  } else {
    MoveSpec mesh = gather;
    mesh.topo     = kTopoRows;
    mesh.steps    = 1;
    b.single(shift_command(b, mesh, 0x2901));
  }
}

void test_shift_forms(Bench& b) {
  const Config& cfg = b.model.config();
  unsigned      tag = 0x2A00;
  MoveSpec      shift;
  shift.mask      = all_pus(cfg);
  shift.rows      = 2;
  shift.row_bytes = 136;
  for (unsigned steps = 1; steps < cfg.num_pu; steps += cfg.num_pu > 2 ? 4 : 1) {
    for (bool reverse : {false, true}) {
      shift.steps   = steps;
      shift.reverse = reverse;
      b.single(shift_command(b, shift, tag++));
    }
  }
  if (cfg.num_pu == 16) {
    MoveSpec sparse  = shift;
    sparse.mask      = bit(0) | bit(5) | bit(10) | bit(15);
    sparse.steps     = 3;
    sparse.reverse   = true;
    b.single(shift_command(b, sparse, tag++));
    sparse.mask    = bit(2) | bit(13);
    sparse.steps   = 1;
    sparse.reverse = false;
    b.single(shift_command(b, sparse, tag++));
    MoveSpec rows = shift;
    rows.topo     = kTopoRows;
    rows.steps    = 2;
    rows.reverse  = true;
    b.single(shift_command(b, rows, tag++));
    MoveSpec columns = shift;
    columns.topo     = kTopoColumns;
    columns.steps    = 1;
    b.single(shift_command(b, columns, tag++));
  }
}

// ============================================================================
// Ordering and mixed traffic
// ============================================================================

void test_back_to_back_collectives(Bench& b) {
  const Config&  cfg   = b.model.config();
  const bool     full  = cfg.num_pu == 16;
  const uint16_t every = all_pus(cfg);
  ReduceSpec     first = target_block(every, full ? 3 : 1);
  first.rows           = 2;
  b.sb.stage(reduce_command(b, first, 0x2B00));
  MoveSpec cast;
  cast.mask      = every;
  cast.src_pu    = full ? 9 : 0;
  cast.row_bytes = 264;
  b.sb.stage(broadcast_command(b, cast, 0x2B01));
  MoveSpec rows = cast;
  rows.topo     = kTopoRows;
  rows.steps    = cfg.mesh_width - 1;
  b.sb.stage(shift_command(b, rows, 0x2B02));
  ReduceSpec second = target_block(full ? bit(12) | bit(13) : bit(0), full ? 12 : 0);
  second.rows       = 2;
  second.cols       = 200;
  b.sb.stage(reduce_command(b, second, 0x2B03));
  MoveSpec gather = cast;
  gather.steps    = cfg.num_pu - 1;
  gather.reverse  = true;
  b.sb.stage(shift_command(b, gather, 0x2B04));
  b.sb.doorbell();
  b.sb.drain(5, kDrainBudget);
}

// X of the GEMM is broadcast from PU 0 in place, so every other PU computes
// its shard only from the broadcast copy.
void test_collectives_with_gemms(Bench& b) {
  const Config&  cfg   = b.model.config();
  const uint16_t every = all_pus(cfg);
  GemmSpec       os    = spec(8, 200, 32 * cfg.num_pu, kInt8, kOutFp32, every, kDfOs);
  os.policy            = kPolOsS;
  const CmdSlot  gemm  = b.sb.gemm(os, 0x2C02);
  const GemmArgs args  = decode_gemm(gemm);
  std::uniform_int_distribution<int> byte(0, 255);
  for (unsigned pu = 1; pu < cfg.num_pu; ++pu) {
    for (uint32_t m = 0; m < os.m; ++m) {
      std::vector<uint8_t> row(os.k);
      for (auto& value : row) {
        value = static_cast<uint8_t>(byte(b.sb.random));
      }
      preload(b, pu, args.x_addr + uint64_t{m} * args.x_stride, row);
    }
  }
  BroadcastArgs cast;
  cast.rows       = os.m;
  cast.row_bytes  = static_cast<uint32_t>(round_up(os.k, 8));
  cast.src_pu     = 0;
  cast.src_addr   = args.x_addr;
  cast.dst_addr   = args.x_addr;
  cast.src_stride = args.x_stride;
  cast.dst_stride = args.x_stride;
  Header header;
  header.opcode  = kOpBroadcast;
  header.pu_mask = every;
  header.tag     = 0x2C01;

  b.sb.stage(b.sb.gemm(spec(8, 256, 64, kFp8, kOutBf16, bit(cfg.num_pu - 1)), 0x2C00));
  b.sb.stage(encode_broadcast(header, cast));
  b.sb.stage(gemm);
  ReduceSpec sums = target_block(every, 0);
  sums.rows       = 2;
  sums.cols       = 128;
  b.sb.stage(reduce_command(b, sums, 0x2C03));
  b.sb.stage(b.sb.gemm(spec(16, 96, 48, kInt8, kOutInt8, bit(0)), 0x2C04));
  b.sb.doorbell();
  b.sb.drain(5, kDrainBudget);
}

void test_collective_backpressure(Bench& b) {
  const Config&  cfg   = b.model.config();
  const uint16_t every = all_pus(cfg);
  b.single(b.sb.gemm(spec(8, 256, 64, kFp8, kOutBf16, bit(0)), 0x2CFF));
  ReduceSpec sums = target_block(every, cfg.num_pu - 1);
  sums.rows            = 3;
  sums.cols            = 333;
  b.single(reduce_command(b, sums, 0x2D00));
  MoveSpec cast;
  cast.mask      = every;
  cast.src_pu    = 0;
  cast.row_bytes = 456;
  b.single(broadcast_command(b, cast, 0x2D01));
  MoveSpec gather = cast;
  gather.steps    = cfg.num_pu - 1;
  b.single(shift_command(b, gather, 0x2D02));
  check_stalls(b);
}

// ============================================================================
// Errors, abort and engine reset
// ============================================================================

// Runs until every armed fault has been hit, the block has settled in the
// error halt, or every staged command has retired without one. Returns true
// in the halt, and otherwise fails the test and reads the records, so that a
// collective that never fails does not hold the test for the drain budget.
bool await_halt(Bench& b) {
  const uint64_t end    = b.hw.cycle() + kDrainBudget;
  const unsigned staged = static_cast<unsigned>(b.sb.queue.size());
  while (b.hw.cycle() < end) {
    b.hw.run(100);
    const uint32_t status = b.hw.apb_read(kRegStatus);
    if ((status & kStatusErrHalt) != 0) {
      if ((status & kStatusBusy) == 0 ||
          std::all_of(b.hw.faults.begin(), b.hw.faults.end(), [](const PortFault& fault) { return fault.hit; })) {
        return true;
      }
      continue;
    }
    const unsigned retired = (b.sb.cpl_tail_now() + b.sb.cpl_size - b.sb.cpl_head) % b.sb.cpl_size;
    if (retired >= staged) {
      break;
    }
  }
  b.sb.check(false, "the block did not halt on the injected error");
  b.sb.drain(staged, kDrainBudget);
  return false;
}

// A read error on one member's partials halfway through the block.
void test_reduce_slverr_mid(Bench& b) {
  b.sb.irregular       = true;
  const Config&  cfg   = b.model.config();
  const bool     full  = cfg.num_pu == 16;
  const unsigned root  = full ? 3 : 0;
  const unsigned bad   = full ? 9 : 1;
  const CmdSlot  slot  = reduce_command(b, target_block(all_pus(cfg), root), 0x2E00);
  const ReduceArgs args = decode_reduce(slot);
  b.sb.stage(slot, false);
  b.sb.stage(plain(kOpNop, 0x2E01), false);
  b.sb.stage(b.sb.gemm(spec(8, 64, 32, kInt8, kOutFp32, bit(root)), 0x2E02), false);

  PortFault fault;
  fault.armed   = true;
  fault.pu      = bad;
  fault.resp    = 2;
  fault.address = args.src_addr + 4ull * args.src_stride + 512;
  b.hw.faults   = {fault};
  b.sb.doorbell();
  if (!await_halt(b)) {
    return;
  }
  b.sb.check(b.hw.faults[0].hit && b.hw.faults[0].hit_id == 0, "the failing partial burst was a weight-class read");
  b.model.faults.push_back(HbmFault{bad, fault.address, kErrRdSlverr, b.hw.faults[0].hit_addr});
  check_halt_and_recover(b, 1);
  clean_reduce(b, 0x2E03);
}

void test_allgather_slverr_mid(Bench& b) {
  b.sb.irregular       = true;
  const Config&  cfg   = b.model.config();
  const unsigned bad   = cfg.num_pu == 16 ? 6 : 1;
  MoveSpec       gather;
  gather.mask       = all_pus(cfg);
  gather.rows       = 8;
  gather.row_bytes  = 512;
  gather.src_stride = 512;
  gather.dst_stride = 512;
  gather.steps      = cfg.num_pu - 1;
  const CmdSlot   slot = shift_command(b, gather, 0x2F00);
  const ShiftArgs args = decode_shift(slot);
  b.sb.stage(slot, false);
  b.sb.stage(reduce_command(b, target_block(all_pus(cfg), 0), 0x2F01), false);

  PortFault fault;
  fault.armed   = true;
  fault.pu      = bad;
  fault.resp    = 2;
  fault.address = args.src_addr + 4ull * args.src_stride;
  b.hw.faults   = {fault};
  b.sb.doorbell();
  if (!await_halt(b)) {
    return;
  }
  b.sb.check(b.hw.faults[0].hit, "the failing block burst was issued");
  b.model.faults.push_back(HbmFault{bad, fault.address, kErrRdSlverr, b.hw.faults[0].hit_addr});
  check_halt_and_recover(b, 1);
  clean_reduce(b, 0x2F02);
}

// A long GEMM on the last PU fails late, while the REDUCE behind it is
// committed and running on every other PU.
void test_abort_after_commit(Bench& b) {
  b.sb.irregular      = true;
  const Config&  cfg  = b.model.config();
  const unsigned last = cfg.num_pu - 1;
  const CmdSlot  gemm = b.sb.gemm(spec(32, 1024, 128, kInt8, kOutFp32, bit(last)), 0x3000);
  b.sb.stage(gemm, false);
  b.sb.stage(reduce_command(b, target_block(all_pus(cfg), 0), 0x3001), false);
  b.sb.stage(plain(kOpNop, 0x3002), false);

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
  clean_reduce(b, 0x3003);
}

// Six GEMMs fill the work queue of PU 0, so the REDUCE behind them cannot be
// committed when the first GEMM fails. It is dropped whole and reads nothing.
void test_abort_before_commit(Bench& b) {
  b.sb.irregular     = true;
  const Config& cfg  = b.model.config();
  CmdSlot       first;
  for (unsigned i = 0; i < 6; ++i) {
    const CmdSlot slot = b.sb.gemm(spec(16, 512, 64, kInt8, kOutFp32, bit(0)), 0x3100 + i);
    if (i == 0) {
      first = slot;
    }
    b.sb.stage(slot, false);
  }
  const CmdSlot    reduce = reduce_command(b, target_block(all_pus(cfg), 0), 0x3106);
  const ReduceArgs args   = decode_reduce(reduce);
  b.sb.stage(reduce, false);

  PortFault fault;
  fault.armed   = true;
  fault.pu      = 0;
  fault.resp    = 3;
  fault.address = decode_gemm(first).x_addr;
  b.hw.faults   = {fault};
  b.sb.doorbell();
  await_faults(b);
  b.sb.check(b.hw.faults[0].hit, "the failing read was issued");
  b.model.faults.push_back(HbmFault{0, fault.address, kErrRdDecerr, b.hw.faults[0].hit_addr});
  check_halt_and_recover(b, 1);
  for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
    unsigned reads = 0;
    for (const auto& entry : b.hw.beat_reads[pu]) {
      reads += entry.first >= args.src_addr && entry.first < args.src_addr + 8ull * args.src_stride ? 1 : 0;
    }
    b.sb.check(reads == 0, "PU " + std::to_string(pu) + " read " + std::to_string(reads) +
                               " partial beats of a REDUCE dropped before its commit");
  }
  clean_reduce(b, 0x3107);
}

// Read errors on two members of one REDUCE. The code, the record's PU and
// ERR_ADDR come from the lower PU, and the ABORTED collective behind it
// carries no error fields.
void test_collective_two_errors(Bench& b) {
  b.sb.irregular        = true;
  const Config&  cfg    = b.model.config();
  const bool     full   = cfg.num_pu == 16;
  const unsigned high   = full ? 9 : 1;
  const unsigned low    = full ? 3 : 0;
  const CmdSlot  slot   = reduce_command(b, target_block(all_pus(cfg), full ? 0 : 1), 0x3180);
  const ReduceArgs args = decode_reduce(slot);
  b.sb.stage(slot, false);
  MoveSpec cast;
  cast.mask   = all_pus(cfg);
  cast.src_pu = high;
  b.sb.stage(broadcast_command(b, cast, 0x3181), false);

  PortFault first;
  first.armed    = true;
  first.pu       = high;
  first.resp     = 2;
  first.address  = args.src_addr + 1ull * args.src_stride + 256;
  PortFault second = first;
  second.pu        = low;
  second.resp      = 3;
  second.address   = args.src_addr + 3ull * args.src_stride + 512;
  b.hw.faults      = {first, second};
  b.sb.doorbell();
  if (!await_halt(b)) {
    return;
  }
  b.sb.check(b.hw.faults[0].hit && b.hw.faults[1].hit, "both failing partial bursts were issued");
  b.model.faults.push_back(HbmFault{high, first.address, kErrRdSlverr, b.hw.faults[0].hit_addr});
  b.model.faults.push_back(HbmFault{low, second.address, kErrRdDecerr, b.hw.faults[1].hit_addr});
  check_halt_and_recover(b, 1);
  clean_reduce(b, 0x3182);
}

void test_engine_reset_mid_collective(Bench& b) {
  b.sb.irregular     = true;
  const Config& cfg  = b.model.config();
  b.sb.stage(reduce_command(b, target_block(all_pus(cfg), cfg.num_pu / 2), 0x3200));
  b.sb.stage(b.sb.gemm(spec(32, 1024, 128, kInt8, kOutFp32, bit(0)), 0x3201));
  MoveSpec gather;
  gather.mask  = all_pus(cfg);
  gather.steps = cfg.num_pu - 1;
  b.sb.stage(shift_command(b, gather, 0x3202));
  b.sb.doorbell();
  b.hw.run(500);
  b.hw.apb_write(kRegCtrl, kCtrlEnable | kCtrlEngReset);
  b.sb.check((b.hw.apb_read(kRegStatus) & kStatusEngRst) != 0, "STATUS.ENG_RESET while the reset runs");

  uint64_t waited = 0;
  while ((b.hw.apb_read(kRegStatus) & kStatusEngRst) != 0) {
    if (++waited > kDrainBudget) {
      b.sb.check(false, "engine reset never completed");
      return;
    }
  }

  // first cycle after the reset ends: a command goes in at once
  for (const Submitted& entry : b.sb.queue) {
    b.model.cancel(entry.slot);
  }
  b.sb.queue.clear();
  b.model.engine_reset(b.sb.cmd_tail);
  b.sb.check(b.sb.cpl_tail_now() == b.model.cpl_tail, "no completion records for cancelled commands");
  b.single(plain(kOpNop, 0x3203));
  b.sb.check(b.hw.quiet_ports(), "every PU drained its AXI transactions");
  b.single(reduce_command(b, target_block(all_pus(cfg), 0), 0x3204));
}

// rst_ni in mid-REDUCE empties the links. Ports stay quiet in reset, and the
// first access after it and a clean REDUCE work.
void test_rst_in_collective(Bench& b) {
  b.sb.irregular    = true;
  const Config& cfg = b.model.config();
  b.sb.stage(reduce_command(b, target_block(all_pus(cfg), 0), 0x3280));
  MoveSpec gather;
  gather.mask  = all_pus(cfg);
  gather.steps = cfg.num_pu - 1;
  b.sb.stage(shift_command(b, gather, 0x3281));
  b.sb.doorbell();
  b.hw.run(450);
  b.hw.set_reset(true);
  b.hw.run(5);
  b.hw.set_reset(false);
  b.hw.run(2);
  b.sb.check(b.hw.apb_read(kRegId) == 0x474E4D50u, "APB read right after reset");
  b.sb.check(b.hw.first_cycle_checked, "first cycle after reset was sampled");
  for (const std::string& text : b.hw.reset_errors) {
    b.sb.check(false, text);
  }
  for (const std::string& name : b.hw.first_cycle_low) {
    b.sb.check(false, name + " low in the first cycle after reset");
  }

  for (const Submitted& entry : b.sb.queue) {
    b.model.cancel(entry.slot);
  }
  b.sb.queue.clear();
  b.model.power_on_reset();
  b.sb.cmd_tail = 0;
  b.sb.cpl_head = 0;
  b.sb.setup();
  b.single(reduce_command(b, target_block(all_pus(cfg), cfg.num_pu - 1), 0x3282));
  b.single(shift_command(b, gather, 0x3283));
}

// Each rule of the Legality section, one command at a time.
void test_collective_illegal(Bench& b) {
  const Config&  cfg   = b.model.config();
  const uint16_t every = all_pus(cfg);
  ReduceSpec     small = target_block(every, 0);
  small.rows           = 2;
  small.cols           = 40;
  const CmdSlot  good_reduce = reduce_command(b, small, 0x3300);
  MoveSpec       move;
  move.mask                    = every;
  move.rows                    = 2;
  move.row_bytes               = 72;
  move.steps                   = cfg.num_pu - 1;
  const CmdSlot good_broadcast = broadcast_command(b, move, 0x3301);
  const CmdSlot good_shift     = shift_command(b, move, 0x3302);

  std::vector<std::pair<std::string, CmdSlot>> cases;
  auto add = [&](const std::string& name, CmdSlot slot) {
    cases.push_back({name, slot});
  };
  auto with_mask = [](CmdSlot slot, uint16_t mask) {
    slot.words[0] = (slot.words[0] & ~(0xFFFFull << 32)) | (uint64_t{mask} << 32);
    return slot;
  };
  for (const CmdSlot& good : {good_reduce, good_broadcast, good_shift}) {
    const std::string name = std::to_string(decode_header(good).opcode);
    add(name + " zero PU_MASK", with_mask(good, 0));
    if (cfg.num_pu < 16) {
      add(name + " PU_MASK above num_pu", with_mask(good, static_cast<uint16_t>(every | bit(cfg.num_pu))));
    }
    CmdSlot slot = good;
    slot.words[0] |= 1ull << 48;
    add(name + " DATAFLOW", slot);
    slot = good;
    slot.words[0] |= 1ull << 50;
    add(name + " POLICY", slot);
    slot = good;
    slot.words[3] &= ~0xFFFFull;
    add(name + " ROWS 0", slot);
    slot = good;
    slot.words[15] = 1;
    add(name + " reserved word 15", slot);
  }

  // REDUCE
  ReduceArgs base = decode_reduce(good_reduce);
  Header     head = decode_header(good_reduce);
  auto reduce_case = [&](const std::string& name, const std::function<void(ReduceArgs&)>& change) {
    ReduceArgs args = base;
    change(args);
    add("reduce " + name, encode_reduce(head, args));
  };
  reduce_case("COLS 0", [](ReduceArgs& a) { a.cols = 0; });
  reduce_case("ROOT outside", [&](ReduceArgs& a) { a.root = cfg.num_pu; });
  reduce_case("DTYPE 2", [](ReduceArgs& a) { a.dtype = 2; });
  reduce_case("OUT_FMT 5", [](ReduceArgs& a) { a.out_fmt = 5; });
  reduce_case("SRC_ADDR 64", [](ReduceArgs& a) { a.src_addr += 64; });
  reduce_case("SRC_STRIDE 64", [](ReduceArgs& a) { a.src_stride += 64; });
  reduce_case("DST_ADDR 32", [](ReduceArgs& a) { a.dst_addr += 32; });
  reduce_case("DST_STRIDE 32", [](ReduceArgs& a) { a.dst_stride += 32; });
  reduce_case("SRC_STRIDE short", [](ReduceArgs& a) { a.cols = 64; a.src_stride = 256; });
  reduce_case("DST_STRIDE short", [](ReduceArgs& a) { a.dst_stride = 64; });
  reduce_case("address bit 32", [](ReduceArgs& a) { a.dst_addr |= 1ull << 32; });
  reduce_case("source past 2^32", [](ReduceArgs& a) { a.src_addr = (1ull << 32) - 256; });
  reduce_case("destination past 2^32", [](ReduceArgs& a) { a.dst_addr = (1ull << 32) - 64; });
  CmdSlot slot = good_reduce;
  slot.words[3] |= 1ull << 42;
  add("reduce reserved bit 42", slot);
  slot = good_reduce;
  slot.words[8] = 4;
  add("reduce reserved word 8", slot);

  // BROADCAST
  const BroadcastArgs cast = decode_broadcast(good_broadcast);
  const Header        cast_head = decode_header(good_broadcast);
  auto cast_case = [&](const std::string& name, const std::function<void(BroadcastArgs&)>& change) {
    BroadcastArgs args = cast;
    change(args);
    add("broadcast " + name, encode_broadcast(cast_head, args));
  };
  cast_case("SRC_PU outside", [&](BroadcastArgs& a) { a.src_pu = cfg.num_pu; });
  cast_case("ROW_BYTES 0", [](BroadcastArgs& a) { a.row_bytes = 0; });
  cast_case("ROW_BYTES 68", [](BroadcastArgs& a) { a.row_bytes = 68; });
  cast_case("SRC_ADDR 8", [](BroadcastArgs& a) { a.src_addr += 8; });
  cast_case("SRC_STRIDE short", [](BroadcastArgs& a) { a.src_stride = 64; });
  cast_case("DST_STRIDE short", [](BroadcastArgs& a) { a.dst_stride = 64; });
  cast_case("DST_ADDR 8", [](BroadcastArgs& a) { a.dst_addr += 8; });
  slot = good_broadcast;
  slot.words[7] = 1;
  add("broadcast reserved word 7", slot);
  slot = good_broadcast;
  slot.words[3] |= 1ull << 40;
  add("broadcast reserved bit 40", slot);
  add("broadcast SRC_PU not a member", with_mask(good_broadcast, static_cast<uint16_t>(every & ~bit(cast.src_pu))));

  // SHIFT
  const ShiftArgs shift      = decode_shift(good_shift);
  const Header    shift_head = decode_header(good_shift);
  auto shift_case = [&](const std::string& name, const std::function<void(ShiftArgs&)>& change, uint16_t mask) {
    ShiftArgs args = shift;
    change(args);
    Header header  = shift_head;
    header.pu_mask = mask;
    add("shift " + name, encode_shift(header, args));
  };
  shift_case("TOPO 3", [](ShiftArgs& a) { a.topo = 3; }, every);
  shift_case("STEPS 0", [](ShiftArgs& a) { a.steps = 0; }, every);
  shift_case("STEPS n", [&](ShiftArgs& a) { a.steps = cfg.num_pu; }, every);
  shift_case("one member", [](ShiftArgs& a) { a.steps = 1; }, bit(0));
  shift_case("mesh rows without every PU", [](ShiftArgs& a) { a.topo = kTopoRows; a.steps = 1; },
             static_cast<uint16_t>(every & ~bit(0)));
  shift_case("mesh row STEPS", [&](ShiftArgs& a) { a.topo = kTopoRows; a.steps = cfg.mesh_width; }, every);
  if (cfg.num_pu == 2) {
    shift_case("column on two PUs", [](ShiftArgs& a) { a.topo = kTopoColumns; a.steps = 1; }, every);
  }
  if (cfg.num_pu > 2) {
    shift_case("DST_STEP short", [](ShiftArgs& a) { a.dst_step = 128; }, every);
  }
  shift_case("DST_STEP 32", [](ShiftArgs& a) { a.dst_step += 32; }, every);
  shift_case("staging above 64 KB",
             [&](ShiftArgs& a) {
               a.rows       = 600;
               a.src_stride = 128;
               a.dst_stride = 128;
               a.dst_step   = 600 * 128;
               a.steps      = 2;
             },
             every);
  // the last destination byte lands in the first 64 bytes at or above 2^32
  shift_case("destination past 2^32",
             [](ShiftArgs& a) {
               const uint64_t span = uint64_t{a.rows - 1} * a.dst_stride + a.row_bytes +
                                     uint64_t{a.steps - 1} * a.dst_step;
               a.dst_addr          = ((1ull << 32) - span) / 64 * 64 + 64;
             },
             every);
  slot = good_shift;
  slot.words[7] |= 1ull << 40;
  add("shift reserved word 7", slot);

  unsigned tag = 0x3310;
  for (auto& entry : cases) {
    entry.second.words[1] = tag++;
    b.sb.check(plan_collective(cfg, entry.second, b.model.latency).illegal, "model finds " + entry.first + " illegal");
    b.sb.stage(entry.second);
    b.sb.doorbell();
    b.sb.drain(1, kDrainBudget);
    b.sb.check((b.hw.apb_read(kRegStatus) & kStatusErrHalt) != 0, entry.first + " halts the ring");
    b.sb.check_error_log();
    b.sb.clear_error();
    b.hw.apb_write(kRegIrqStatus, kIrqErrorBit);
    b.model.write_irq_status(kIrqErrorBit);
  }
  b.single(good_reduce);
  b.single(good_broadcast);
  b.single(good_shift);
}

// ============================================================================
// List
// ============================================================================

const std::vector<TestCase>& collective_tests() {
  static const std::vector<TestCase> tests = {
      {"perf_reduce", test_perf_reduce, 150, 60, Group::kBoth},
      {"reduce_every_root", test_reduce_every_root, 150, 60, Group::kBoth},
      {"reduce_subsets", test_reduce_subsets, 150, 60, Group::kBoth},
      {"reduce_formats", test_reduce_formats, 150, 60, Group::kBoth},
      {"collective_ragged", test_collective_ragged, 150, 60, Group::kBoth},
      {"reduce_exact_extremes", test_reduce_exact_extremes, 150, 60, Group::kBoth},
      {"reduce_one_direction", test_reduce_one_direction, 150, 60, Group::kBoth},
      {"subset_reduce_then_gemm", test_subset_reduce_then_gemm, 150, 60, Group::kBoth},
      {"collective_short_rows", test_collective_short_rows, 150, 60, Group::kBoth},
      {"reduce_two_pu_interleave", test_reduce_two_pu_interleave, 150, 60, Group::kDual},
      {"reduce_skewed_start", test_reduce_skewed_start, 150, 60, Group::kBoth},
      {"collective_behind_forward_item", test_collective_behind_forward_item, 150, 60, Group::kBoth},
      {"broadcast_placement", test_broadcast_placement, 150, 60, Group::kBoth},
      {"allgather_cut_through", test_allgather_cut_through, 150, 60, Group::kBoth},
      {"shift_forms", test_shift_forms, 150, 60, Group::kBoth},
      {"back_to_back_collectives", test_back_to_back_collectives, 150, 60, Group::kBoth},
      {"collectives_with_gemms", test_collectives_with_gemms, 150, 60, Group::kBoth},
      {"collective_backpressure", test_collective_backpressure, 150, 60, Group::kBoth, Traffic::kBackpressure},
      {"reduce_slverr_mid", test_reduce_slverr_mid, 150, 60, Group::kBoth},
      {"allgather_slverr_mid", test_allgather_slverr_mid, 150, 60, Group::kBoth},
      {"abort_after_commit", test_abort_after_commit, 150, 60, Group::kBoth},
      {"abort_before_commit", test_abort_before_commit, 150, 60, Group::kBoth},
      {"collective_two_errors", test_collective_two_errors, 150, 60, Group::kBoth},
      {"engine_reset_mid_collective", test_engine_reset_mid_collective, 150, 60, Group::kBoth},
      {"rst_in_collective", test_rst_in_collective, 150, 60, Group::kBoth},
      {"collective_illegal", test_collective_illegal, 150, 60, Group::kBoth},
  };
  return tests;
}

#include "gn_gather_tests.h"

// Every test of the bench, the GEMM list first.
const std::vector<TestCase>& every_test() {
  static const std::vector<TestCase> tests = [] {
    std::vector<TestCase> list = all_tests();
    list.insert(list.end(), collective_tests().begin(), collective_tests().end());
    list.insert(list.end(), gather_tests().begin(), gather_tests().end());
    return list;
  }();
  return tests;
}
