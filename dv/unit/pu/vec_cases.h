// ============================================================================
// vec_cases.h : VECTOR activation cases of the PU testbench
// ============================================================================

// Included by tb_pu.cpp after the VECTOR helpers, so it uses them as they are.

static const std::pair<gn::VecOp, int> kActivations[] = {
    {gn::VecOp::kSilu, 0}, {gn::VecOp::kGelu, 0}, {gn::VecOp::kMul, 1}, {gn::VecOp::kMul, 2}};

static std::string activation_label(gn::VecOp op, int act) {
  if (op == gn::VecOp::kSilu) return "silu";
  if (op == gn::VecOp::kGelu) return "gelu";
  return act == 1 ? "mul_silu" : "mul_gelu";
}

// x values that reach every branch of SIGMOID and the -inf rule
static void fill_activation_edges(Hbm& hbm, const gn::VectorBody& b) {
  if (b.in_fmt != gn::VecFmt::kFp32) return;
  static const uint32_t edges[] = {0xFF800000u, 0x7F800000u, 0x7FC00000u, 0x80000000u, 0x00000000u,
                                   0xC2FE0000u, 0x42FE0000u, 0xC3000001u, 0x43000001u, 0x00000001u,
                                   0x80000001u, 0x7F7FFFFFu, 0xFF7FFFFFu, 0xC1200000u, 0x41200000u,
                                   0xBF800000u, 0x3F800000u, 0xC0A00000u, 0x40A00000u, 0xFFC00001u};
  const uint32_t count = std::min<uint32_t>(b.cols, sizeof(edges) / 4);
  for (uint32_t r = 0; r < b.rows; r++)
    std::memcpy(&hbm.mem[b.x_addr + (uint64_t)r * b.x_stride], edges, 4 * count);
}

static Item activation_item(Allocator& alloc, Hbm& hbm, gn::VecOp op, int act, int cmd_id, VecShape shape) {
  shape.act = act;
  Item it = vector_item(alloc, hbm, op, cmd_id, shape);
  fill_activation_edges(hbm, it.vb);
  return it;
}

static void add_vector_row_tests(std::vector<Test>& list) {
  // every input and output format, rows ending inside a group, at a unit and past it
  for (const auto& [op, act] : kActivations) {
    const std::string name = "vector_" + activation_label(op, act) + "_formats";
    const gn::VecOp chosen = op;
    const int chosen_act = act;
    list.push_back({name, [name, chosen, chosen_act](Harness& h) {
      static const int widths[] = {1, 15, 16, 17, 33, 100, 255, 2047, 2048, 2049, 4100, 300};
      Allocator alloc;
      std::vector<Item> items;
      int id = 800;
      for (int in = 0; in < 4; in++) {
        for (int out = 0; out < 4; out++) {
          VecShape shape;
          shape.in_fmt = in;
          shape.out_fmt = out;
          shape.cols = widths[(4 * in + out + 5) % 12];
          shape.rows = 1 + (int)(g_rng() % 3);
          items.push_back(activation_item(alloc, h.hbm, chosen, chosen_act, id++, shape));
        }
      }
      return run_items(h, name, items);
    }});
  }

  // 8 rows of 4,096 FP32 values at full rate, each against its own bound
  for (const auto& [op, act] : kActivations) {
    const std::string name = "vector_" + activation_label(op, act) + "_8x4096_fp32";
    const gn::VecOp chosen = op;
    const int chosen_act = act;
    list.push_back({name, [name, chosen, chosen_act](Harness& h) {
      Allocator alloc;
      VecShape shape;
      shape.rows = 8;
      shape.cols = 4096;
      shape.in_fmt = shape.in2_fmt = shape.out_fmt = 0;
      shape.len_en = 0;
      std::vector<Item> items{activation_item(alloc, h.hbm, chosen, chosen_act, 820, shape)};
      return run_items(h, name, items);
    }});
  }

  // one group alone, where the latency of the chain is not hidden behind the issue cycles
  for (const auto& [op, act] : kActivations) {
    const std::string name = "vector_" + activation_label(op, act) + "_one_group";
    const gn::VecOp chosen = op;
    const int chosen_act = act;
    list.push_back({name, [name, chosen, chosen_act](Harness& h) {
      bool ok = true;
      for (int cols : {1, 16}) {
        Allocator alloc;
        VecShape shape;
        shape.rows = 1;
        shape.cols = cols;
        shape.in_fmt = shape.in2_fmt = shape.out_fmt = 0;
        shape.len_en = 0;
        std::vector<Item> items{activation_item(alloc, h.hbm, chosen, chosen_act, 830 + cols, shape)};
        ok = run_items(h, name + "/" + std::to_string(cols), items) && ok;
      }
      return ok;
    }});
  }

  // activations mixed with GEMMs and element-wise items under backpressure
  list.push_back({"vector_activation_backpressure", [](Harness& h) {
    Allocator alloc;
    std::vector<Item> items;
    for (int i = 0; i < 12; i++) {
      const int id = 840 + i;
      if (i % 5 == 4) {
        items.push_back(make_item(place(alloc, h.hbm, 1 + g_rng() % kDim, 64, 48, kFp8, (int)(g_rng() % 4),
                                        g_rng() % 2, false, 1), id));
        continue;
      }
      VecShape shape;
      shape.cols = 1 + (int)(g_rng() % 5000);
      if (i % 5 == 3) {
        shape.act = 0;
        items.push_back(vector_item(alloc, h.hbm, kElementwise[g_rng() % 4].first, id, shape));
        continue;
      }
      const auto& pick = kActivations[g_rng() % 4];
      items.push_back(activation_item(alloc, h.hbm, pick.first, pick.second, id, shape));
    }
    h.backpressure = true;
    bool ok = run_items(h, "vector_activation_backpressure", items, false);
    h.backpressure = false;
    return ok;
  }});

  // SLVERR on an X2 burst of a later unit of a gated product, then a clean activation
  list.push_back({"vector_activation_read_error", [](Harness& h) {
    Allocator alloc;
    VecShape shape;
    shape.rows = 4;
    shape.cols = 3000;
    shape.in_fmt = shape.in2_fmt = 0;
    Item bad = activation_item(alloc, h.hbm, gn::VecOp::kMul, 2, 860, shape);
    const uint64_t burst = bad.vb.x2_addr + 2ull * bad.vb.x2_stride + 8192;
    h.hbm.error_bursts = {burst};
    bad.expect_done = false;
    bad.expect_error = 0x01;
    bad.expect_err_addr = burst;
    allow_vector_y(h.hbm, bad.vb);
    std::vector<Item> items{bad};
    h.backpressure = true;
    bool ok = run_items(h, "vector_activation_read_error", items, false, false);
    h.backpressure = false;
    h.hbm.error_bursts.clear();
    std::vector<Item> next{activation_item(alloc, h.hbm, gn::VecOp::kSilu, 0, 861, VecShape{})};
    return run_items(h, "vector_activation_read_error/after", next) && ok;
  }});

  // cancel and block reset while an activation item has groups in its chain
  for (int variant = 0; variant < 2; variant++) {
    const std::string name = variant == 0 ? "vector_activation_cancel" : "vector_activation_reset";
    list.push_back({name, [name, variant](Harness& h) {
      bool ok = true;
      for (int point = 0; point < 3; point++) {
        Allocator alloc;
        Checker c{name};
        VecShape shape;
        shape.rows = 6;
        shape.cols = 4096;
        Item big = activation_item(alloc, h.hbm, point == 1 ? gn::VecOp::kGelu : gn::VecOp::kMul, 1 + point % 2,
                                   870 + 4 * point + variant, shape);
        allow_vector_y(h.hbm, big.vb);
        h.events.clear();
        h.hbm.violations.clear();
        h.backpressure = point == 2;
        h.to_send.push_back(big);
        cut_vector_item(h, c, big, 400 + 700 * point, variant == 0);
        std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
        VecShape small;
        small.cols = 700;
        std::vector<Item> next{activation_item(alloc, h.hbm, gn::VecOp::kSilu, 0, 882 + point, small),
                               activation_item(alloc, h.hbm, gn::VecOp::kMul, 1, 885 + point, small)};
        ok = run_items(h, name + "/after" + std::to_string(point), next) && c.failures == 0 && ok;
      }
      return ok;
    }});
  }
}

// Activations below the FP32 range, at the EXPW clamp and beside it, each
// times large, tiny, zero, infinite and NaN X2, and plain SILU and GELU of the
// same x. Added last, so the stimulus of every other case keeps its position.
static void add_vector_act_edge_tests(std::vector<Test>& list) {
  list.push_back({"vector_activation_x2_edges", [](Harness& h) {
    static const uint32_t xs[] = {0xC303C000u, 0xC1500000u, 0xC2CA469Bu, 0xC3960000u, 0xC37FFFFFu,
                                  0xC3800000u, 0xC33A0000u, 0xC2B40000u, 0xC2FE0000u, 0xC1A00000u,
                                  0xC1B00000u, 0x80000001u, 0x00000001u, 0xFF800000u, 0x7F800000u,
                                  0x80000000u, 0x3F800000u, 0xFF7FFFFFu, 0x7FC00000u};
    static const uint32_t x2s[] = {0x7F7FFFFFu, 0xFF7FFFFFu, 0x7F800000u, 0xFF800000u,
                                   0x00000001u, 0x80800000u, 0x3F800000u, 0x7E000000u,
                                   0x00000000u, 0x7FC00000u, 0x5F000000u, 0x0A000000u};
    constexpr uint32_t kXs = sizeof(xs) / 4;
    constexpr uint32_t kX2s = sizeof(x2s) / 4;
    Allocator alloc;
    std::vector<Item> items;
    int id = 880;
    for (const auto& [op, act] : kActivations) {
      VecShape shape;
      shape.rows = 1;
      shape.cols = kXs * kX2s;
      shape.in_fmt = shape.in2_fmt = shape.out_fmt = 0;
      shape.len_en = 0;
      Item it = activation_item(alloc, h.hbm, op, act, id++, shape);
      for (uint32_t i = 0; i < kXs; i++) {
        for (uint32_t j = 0; j < kX2s; j++) {
          const uint64_t offset = 4ull * (i * kX2s + j);
          std::memcpy(&h.hbm.mem[it.vb.x_addr + offset], &xs[i], 4);
          if (op == gn::VecOp::kMul) std::memcpy(&h.hbm.mem[it.vb.x2_addr + offset], &x2s[j], 4);
        }
      }
      items.push_back(it);
    }
    return run_items(h, "vector_activation_x2_edges", items);
  }});

  // The commands of the top-level tests vector_rmsnorm_subnormal_products and
  // vector_wide_fp8_scale, whose products lie below the FP32 range
  list.push_back({"vector_wide_results", [](Harness& h) {
    std::vector<gn::WideCase> cases = gn::wide_rmsnorm_cases();
    for (const gn::WideCase& wide : gn::wide_scale_cases()) cases.push_back(wide);
    Allocator alloc;
    std::vector<Item> items;
    int id = 900;
    for (const gn::WideCase& wide : cases) {
      VecShape shape;
      shape.rows = (int)wide.x.size();
      shape.cols = (int)wide.x[0].size();
      shape.in_fmt = shape.in2_fmt = 0;
      shape.out_fmt = (int)wide.out_fmt;
      shape.len_en = 0;
      shape.chan_en = wide.chan_en ? 1 : 0;
      shape.act = (int)wide.act;
      Item it = vector_item(alloc, h.hbm, wide.op, id++, shape);
      gn::VectorBody& b = it.vb;
      b.eps = wide.eps;
      b.scale = wide.scale;
      b.out_scale = wide.out_scale;
      for (uint32_t r = 0; r < b.rows; r++) {
        std::memcpy(&h.hbm.mem[b.x_addr + (uint64_t)r * b.x_stride], wide.x[r].data(), 4 * b.cols);
        if (!wide.x2.empty()) std::memcpy(&h.hbm.mem[b.x2_addr + (uint64_t)r * b.x2_stride], wide.x2[r].data(), 4 * b.cols);
      }
      if (!wide.gain.empty()) std::memcpy(&h.hbm.mem[b.p_addr], wide.gain.data(), 4 * b.cols);
      items.push_back(it);
    }
    return run_items(h, "vector_wide_results", items);
  }});
}

// Element-wise wide results: products and sums below and above the FP32
// range, subnormal operands, a product whose 24-bit rounding makes a tie on
// the subnormal grid, and one whose FP8 code depends on OUT_SCALE entering
// the only rounding. Added last, so the stimulus of every other case keeps
// its position.
struct WidePair {
  uint32_t x;
  uint32_t second;
};

static const WidePair kWideProducts[] = {
    {0x21A265B1u, 0x13175527u}, {0xA1A265B1u, 0x13175527u}, {0x1E880008u, 0x1E000000u},
    {0x9E880008u, 0x1E000000u}, {0x00000003u, 0x49800000u}, {0x00000001u, 0x00000001u},
    {0x80000001u, 0x00000001u}, {0x7F7FFFFFu, 0x7F7FFFFFu}, {0x00000001u, 0x7F7FFFFFu},
    {0x807FFFFFu, 0x4B000000u}, {0x1E000000u, 0x1E000000u}, {0x0DA00000u, 0x0DA00000u},
    {0x5F800000u, 0x1F800000u}, {0x7F800000u, 0x00000001u}, {0x7F800000u, 0x00000000u},
    {0x00000000u, 0xFF800000u}, {0x80000000u, 0x3F800000u}, {0x7FC00000u, 0x3F800000u},
    {0x00400000u, 0xC0000000u}, {0x3F800000u, 0x807FFFFFu}, {0x1F800001u, 0x1F800000u}};

static const WidePair kWideSums[] = {
    {0x4E800000u, 0x00000001u}, {0x3F800000u, 0xB3800000u}, {0x3F800000u, 0x33800000u},
    {0x3F800000u, 0x33800001u}, {0x00400000u, 0x00400000u}, {0x00000001u, 0x80000001u},
    {0x00000003u, 0x80000001u}, {0x80000000u, 0x80000000u}, {0x00000000u, 0x80000000u},
    {0x7F7FFFFFu, 0xFF7FFFFFu}, {0x7F800000u, 0xFF800000u}, {0x7F800000u, 0x00000001u},
    {0x807FFFFFu, 0x00000001u}, {0x00800000u, 0x80000001u}, {0x4B800000u, 0x3F800000u},
    {0x4B800000u, 0x3F800001u}, {0x7F7FFFFFu, 0x73000000u}, {0x00000001u, 0x00000000u},
    {0x80000000u, 0x3F800000u}, {0x33800000u, 0xCE800000u}, {0x7FC00000u, 0x00000001u}};

// one FP32 row of the pairs, the second operand in X2, P or SCALE
static Item wide_pair_item(Allocator& alloc, Hbm& hbm, gn::VecOp op, int cmd_id, int out_fmt, uint32_t out_scale,
                           int chan_en, const WidePair* pairs, uint32_t count) {
  VecShape shape;
  shape.rows = 1;
  shape.cols = (int)count;
  shape.in_fmt = shape.in2_fmt = 0;
  shape.out_fmt = out_fmt;
  shape.len_en = 0;
  shape.chan_en = chan_en;
  shape.act = 0;
  Item it = vector_item(alloc, hbm, op, cmd_id, shape);
  for (uint32_t i = 0; i < count; i++) {
    std::memcpy(&hbm.mem[it.vb.x_addr + 4ull * i], &pairs[i].x, 4);
    if (op == gn::VecOp::kAdd || op == gn::VecOp::kMul)
      std::memcpy(&hbm.mem[it.vb.x2_addr + 4ull * i], &pairs[i].second, 4);
    else if (it.vb.chan_en)
      std::memcpy(&hbm.mem[it.vb.p_addr + 4ull * i], &pairs[i].second, 4);
  }
  if (op == gn::VecOp::kDequant && !it.vb.chan_en) it.vb.scale = gemm_ref::bits_float(0x1E000000u);
  it.vb.out_scale = gemm_ref::bits_float(out_scale);
  return it;
}

static void add_vector_wide_edge_tests(std::vector<Test>& list) {
  list.push_back({"vector_elementwise_wide_edges", [](Harness& h) {
    constexpr uint32_t kProducts = sizeof(kWideProducts) / sizeof(kWideProducts[0]);
    constexpr uint32_t kSums = sizeof(kWideSums) / sizeof(kWideSums[0]);
    constexpr uint32_t kFp32 = 0;
    constexpr uint32_t kFp8 = 2;
    constexpr uint32_t kInt8 = 3;
    Allocator alloc;
    std::vector<Item> items;
    int id = 890;
    for (gn::VecOp op : {gn::VecOp::kMul, gn::VecOp::kDequant}) {
      items.push_back(wide_pair_item(alloc, h.hbm, op, id++, kFp32, 0, 1, kWideProducts, kProducts));
      items.push_back(wide_pair_item(alloc, h.hbm, op, id++, kFp8, 0x7F000000u, 1, kWideProducts, kProducts));
      items.push_back(wide_pair_item(alloc, h.hbm, op, id++, kInt8, 0x7F000000u, 1, kWideProducts, kProducts));
    }
    items.push_back(wide_pair_item(alloc, h.hbm, gn::VecOp::kDequant, id++, kFp8, 0x7F000000u, 0, kWideProducts,
                                   kProducts));
    items.push_back(wide_pair_item(alloc, h.hbm, gn::VecOp::kAdd, id++, kFp32, 0, 0, kWideSums, kSums));
    items.push_back(wide_pair_item(alloc, h.hbm, gn::VecOp::kAdd, id++, kFp8, 0x3F000000u, 0, kWideSums, kSums));
    return run_items(h, "vector_elementwise_wide_edges", items);
  }});
}

// A cancel while the first groups of the first activation item since reset
// are in the sigmoid chain, before any exponential has entered its queue,
// whose storage then still holds its power-up contents. The probes show that
// the stop found the groups there and that their RECIPs left the SFU after
// it. The items behind it are checked against the model. Added last, so the
// stimulus of every other case keeps its position.
static void add_vector_act_stop_tests(std::vector<Test>& list) {
  for (gn::VecOp op : {gn::VecOp::kGelu, gn::VecOp::kSilu}) {
    const std::string name = "vector_" + activation_label(op, 0) + "_cancel_in_chain";
    list.push_back({name, [name, op](Harness& h) {
      constexpr unsigned kGroupsAtCancel = 4;
      Checker c{name};
      const int saved = h.hbm.latency;
      h.hbm.latency = 70;
      Allocator alloc;
      VecShape shape;
      shape.rows = 5;
      shape.cols = 297;
      shape.in_fmt = shape.in2_fmt = (int)gn::VecFmt::kBf16;
      shape.out_fmt = (int)gn::VecFmt::kFp8;
      shape.len_en = 1;
      Item stopped = activation_item(alloc, h.hbm, op, 0, 40, shape);
      stopped.vb.out_scale = 16.0f;
      allow_vector_y(h.hbm, stopped.vb);
      h.events.clear();
      h.hbm.violations.clear();
      h.to_send.push_back(stopped);

      // cancel once the chain holds a few groups
      bool cancelled = false;
      bool dropping = false;
      bool exp_before_stop = false;
      unsigned groups_at_stop = 0;
      int dropped_recips = 0;
      auto step = [&]() {
        h.tick();
        if (h.top->act_dropping_o && !dropping) {
          dropping = true;
          groups_at_stop = h.top->act_groups_o;
        }
        exp_before_stop = exp_before_stop || (!dropping && h.top->act_exp_held_o);
        if (h.top->act_dropping_o && h.top->act_recip_o) dropped_recips++;
      };
      const uint64_t start = h.cycle;
      while (h.events.empty() && h.cycle - start < kWatchdog) {
        if (!cancelled && h.top->act_groups_o >= kGroupsAtCancel) {
          h.top->cancel_i = 1;
          h.top->cancel_seq_i = stopped.seq;
          cancelled = true;
        }
        step();
      }
      for (int i = 0; i < 100; i++) step();

      if (!cancelled) c.fail("the chain never held %u groups", kGroupsAtCancel);
      if (groups_at_stop == 0) c.fail("no group in the chain at the stop");
      if (exp_before_stop) c.fail("an exponential entered the queue before the stop");
      if (dropped_recips == 0) c.fail("no RECIP left the SFU after the stop");
      stopped.expect_done = false;
      stopped.expect_cancelled = true;
      check_events(c, h, std::vector<Item>{stopped});
      check_violations(c, h);
      std::printf("  [%s] %u groups at the stop, %d RECIPs after it\n", name.c_str(), groups_at_stop,
                  dropped_recips);
      std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);

      VecShape small;
      small.cols = 700;
      std::vector<Item> next{vector_item(alloc, h.hbm, gn::VecOp::kAdd, 41, shape),
                             activation_item(alloc, h.hbm, op, 0, 42, shape),
                             activation_item(alloc, h.hbm, gn::VecOp::kMul, op == gn::VecOp::kGelu ? 2 : 1, 43, small)};
      const bool ok = run_items(h, name + "/after", next);
      h.hbm.latency = saved;
      return ok && c.failures == 0;
    }});
  }
}
