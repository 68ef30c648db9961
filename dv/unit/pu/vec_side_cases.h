// ============================================================================
// vec_side_cases.h : wide results at ties and overflow thresholds
// ============================================================================

// Included by tb_pu.cpp after the VECTOR helpers, so it uses them as they are.

// Each case is a wide result whose 24-bit value lies on a tie or threshold of
// its output, so only the side of its exact value gives the right code. ADD
// also takes an addend that the pass drops below 2^-126 beside a BF16 tie.
static const WidePair kSideSums[] = {
    {0x7F7F8000u, 0xF13CD620u}, {0xFF7F8000u, 0x713CD620u}, {0x3F808000u, 0x00000001u},
    {0x3F808000u, 0x80000001u}, {0xBF808000u, 0x00000001u}, {0x80000001u, 0xBF808000u},
    {0x7A634F73u, 0xEDA25BEEu}, {0xFA634F73u, 0x6DA25BEEu}};

struct SideRotary {
  uint32_t a;
  uint32_t b;
  uint32_t cosine;
  uint32_t sine;
};

// One row of one head of 32, every pair j holding the case, negated at odd j
static Item side_rotary_item(Allocator& alloc, Hbm& hbm, int cmd_id, const SideRotary& rotary, int out_fmt,
                             uint32_t out_scale) {
  constexpr uint32_t kHeadDim = 32;
  constexpr uint32_t kHalf = kHeadDim / 2;
  Item it = rotary_item(alloc, hbm, cmd_id, 1, kHeadDim, 1, 0, out_fmt);
  gn::VectorBody& b = it.vb;
  b.out_scale = gemm_ref::bits_float(out_scale);
  for (uint32_t j = 0; j < kHalf; j++) {
    const uint32_t sign = (j % 2) ? 0x80000000u : 0u;
    const uint32_t a = rotary.a ^ sign;
    const uint32_t x2 = rotary.b ^ sign;
    std::memcpy(&hbm.mem[b.x_addr + 4ull * j], &a, 4);
    std::memcpy(&hbm.mem[b.x_addr + 4ull * (j + kHalf)], &x2, 4);
    std::memcpy(&hbm.mem[b.p_addr + 4ull * j], &rotary.cosine, 4);
    std::memcpy(&hbm.mem[b.p_addr + 4ull * (j + kHalf)], &rotary.sine, 4);
  }
  const uint32_t position = 0;
  std::memcpy(&hbm.mem[b.aux_addr], &position, 4);
  return it;
}

// One FP32 row of x, with x2 for MUL
static Item side_activation_item(Allocator& alloc, Hbm& hbm, gn::VecOp op, int act, int cmd_id,
                                  const std::vector<uint32_t>& x, uint32_t x2) {
  VecShape shape;
  shape.rows = 1;
  shape.cols = (int)x.size();
  shape.in_fmt = shape.in2_fmt = shape.out_fmt = 0;
  shape.len_en = 0;
  shape.chan_en = 0;
  shape.act = act;
  Item it = vector_item(alloc, hbm, op, cmd_id, shape);
  for (uint32_t i = 0; i < x.size(); i++) {
    std::memcpy(&hbm.mem[it.vb.x_addr + 4ull * i], &x[i], 4);
    if (op == gn::VecOp::kMul) std::memcpy(&hbm.mem[it.vb.x2_addr + 4ull * i], &x2, 4);
  }
  return it;
}

static void add_vector_side_tests(std::vector<Test>& list) {
  list.push_back({"vector_add_side_ties", [](Harness& h) {
    constexpr uint32_t kSums = sizeof(kSideSums) / sizeof(kSideSums[0]);
    constexpr int kBf16 = 1;
    constexpr int kFp8 = 2;
    Allocator alloc;
    std::vector<Item> items;
    items.push_back(wide_pair_item(alloc, h.hbm, gn::VecOp::kAdd, 1100, kBf16, 0, 0, kSideSums, kSums));
    items.push_back(wide_pair_item(alloc, h.hbm, gn::VecOp::kAdd, 1101, kFp8, 0x449027C4u, 0, kSideSums, kSums));
    return run_items(h, "vector_add_side_ties", items);
  }});

  list.push_back({"vector_rotary_side_ties", [](Harness& h) {
    constexpr int kBf16 = 1;
    constexpr int kFp8 = 2;
    constexpr int kInt8 = 3;
    const SideRotary tie{0x7F7F8000u, 0x53800000u, 0x3F800000u, 0x53800000u};
    const SideRotary threshold{0x5D118E00u, 0x49118E00u, 0x3F800000u, 0x3F800000u};
    Allocator alloc;
    std::vector<Item> items;
    items.push_back(side_rotary_item(alloc, h.hbm, 1110, tie, kBf16, 0));
    items.push_back(side_rotary_item(alloc, h.hbm, 1111, threshold, kFp8, 0x61E12000u));
    items.push_back(side_rotary_item(alloc, h.hbm, 1112, threshold, kInt8, 0x61E12000u));

    // Short ROTARY items miss their bound at the default read latency, a
    // listed issue of the position preload, so these run at 40 cycles as
    // vector_rotary_wide does.
    const int saved = h.hbm.latency;
    h.hbm.latency = 40;
    const bool ok = run_items(h, "vector_rotary_side_ties", items);
    h.hbm.latency = saved;
    return ok;
  }});

  // SILU at x = 0xC2CA469B is a tie of the subnormal grid whose exact value
  // lies above it in magnitude. MUL rounds f(x) (x)w x2 once more, so its
  // exact value is that product, also for x2 = 1.0.
  list.push_back({"vector_silu_subnormal_tie", [](Harness& h) {
    const std::vector<uint32_t> x{0xC2CA469Bu, 0xC2CA469Bu, 0xC2CA469Au, 0xC2CA469Cu,
                                  0xC2CA4698u, 0xC2CA469Eu, 0xC2CA469Bu, 0xC2CA469Bu};
    Allocator alloc;
    std::vector<Item> items;
    items.push_back(side_activation_item(alloc, h.hbm, gn::VecOp::kSilu, 0, 1120, x, 0));
    items.push_back(side_activation_item(alloc, h.hbm, gn::VecOp::kMul, 1, 1121, x, 0x3F800000u));
    items.push_back(side_activation_item(alloc, h.hbm, gn::VecOp::kMul, 1, 1122, x, 0x3F000000u));
    items.push_back(side_activation_item(alloc, h.hbm, gn::VecOp::kMul, 1, 1123, x, 0x40400000u));
    return run_items(h, "vector_silu_subnormal_tie", items);
  }});
}
