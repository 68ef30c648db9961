// ============================================================================
// vec_norm_cases.h : SOFTMAX cases of the PU testbench
// ============================================================================

// Included by tb_pu.cpp after vec_row_cases.h, so it uses the VECTOR helpers as they are.

// FP32 rows that reach the rules of the row maximum and of EXP
static void fill_softmax_edges(Hbm& hbm, const gn::VectorBody& b) {
  if (b.in_fmt != gn::VecFmt::kFp32) return;
  static const uint32_t two_inf[] = {0x3F800000u, 0x7F800000u, 0xC0000000u, 0x7F800000u, 0x42000000u};
  static const uint32_t nan[] = {0x3F800000u, 0x40000000u, 0x7FC00000u, 0x40400000u};
  static const uint32_t large[] = {0x7F61B1E6u, 0x7F167699u, 0x00000000u, 0xFF000000u, 0x7F000000u};
  static const uint32_t ties[] = {0x3F800001u, 0x3F800000u, 0x3F800001u, 0xBF800000u,
                                  0x00000000u, 0x80000000u, 0x3F800001u, 0x3F7FFFFFu};
  static const uint32_t tiny[] = {0x00000001u, 0x80000001u, 0x80000000u, 0x00000000u, 0x00800000u};
  static const uint32_t minus_inf[] = {0xFF800000u, 0x3F800000u, 0xFF800000u, 0xC2C80000u};
  for (uint32_t r = 0; r < b.rows; r++) {
    const uint64_t row = b.x_addr + (uint64_t)r * b.x_stride;
    auto put = [&](const uint32_t* values, uint32_t count) {
      std::memcpy(&hbm.mem[row], values, 4 * std::min<uint32_t>(b.cols, count));
    };
    switch (r % 8) {
      case 0: put(two_inf, 5); break;
      case 1: put(nan, 4); break;
      case 2:
        // every logit -inf, a fully masked row
        for (uint32_t i = 0; i < b.cols; i++) {
          const uint32_t value = 0xFF800000u;
          std::memcpy(&hbm.mem[row + 4 * i], &value, 4);
        }
        break;
      case 3: put(large, 5); break;
      case 4: put(ties, 8); break;
      case 5: put(tiny, 5); break;
      case 6: put(minus_inf, 4); break;
      default: break;
    }
  }
}

static Item softmax_item(Allocator& alloc, Hbm& hbm, int cmd_id, VecShape shape, bool edges) {
  Item it = vector_item(alloc, hbm, gn::VecOp::kSoftmax, cmd_id, shape);
  if (edges) fill_softmax_edges(hbm, it.vb);
  return it;
}

// infinite, NaN, large, tied and tiny logits, masked rows, and valid lengths of 0 and past COLS
static bool softmax_edges(Harness& h, const std::string& name) {
  Allocator alloc;
  std::vector<Item> items;
  for (int i = 0; i < 4; i++) {
    VecShape shape;
    shape.in_fmt = 0;
    shape.out_fmt = i;
    shape.rows = 16;
    shape.cols = i == 0 ? 5 : 40 + 37 * i;
    items.push_back(softmax_item(alloc, h.hbm, 1020 + i, shape, true));
  }
  // (3e38, 2e38, 0) at SCALE 2 gives (0.5, 0.5, 0)
  VecShape three;
  three.in_fmt = 0;
  three.out_fmt = 0;
  three.rows = 1;
  three.cols = 3;
  three.len_en = 0;
  Item it = softmax_item(alloc, h.hbm, 1025, three, false);
  it.vb.scale = 2.0f;
  static const uint32_t logits[] = {0x7F61B1E6u, 0x7F167699u, 0x00000000u};
  std::memcpy(&h.hbm.mem[it.vb.x_addr], logits, sizeof(logits));
  items.push_back(it);
  // one SCALE that splits equal products by their residuals
  VecShape split;
  split.in_fmt = 0;
  split.out_fmt = 0;
  split.rows = 8;
  split.cols = 40;
  Item residual = softmax_item(alloc, h.hbm, 1026, split, true);
  residual.vb.scale = 0.3f;
  items.push_back(residual);
  return run_items(h, name, items);
}

static void add_vector_softmax_tests(std::vector<Test>& list) {
  // every input and output format, rows that end inside a group, at 16 and 128
  // elements and at a 32 KB slot, and units of 16, 8, 4, 2 and 1 rows
  list.push_back({"vector_softmax_formats", [](Harness& h) {
    static const int widths[] = {1, 15, 8192, 17, 127, 128, 16000, 300, 513, 1000, 2049, 5000, 12000, 129, 64, 33};
    Allocator alloc;
    std::vector<Item> items;
    int id = 1000;
    for (int in = 0; in < 4; in++) {
      for (int out = 0; out < 4; out++) {
        VecShape shape;
        shape.in_fmt = in;
        shape.out_fmt = out;
        shape.cols = widths[4 * in + out];
        shape.rows = 1 + (int)(g_rng() % (shape.cols > 2048 ? 3 : 20));
        items.push_back(softmax_item(alloc, h.hbm, id++, shape, false));
      }
    }
    return run_items(h, "vector_softmax_formats", items);
  }});

  list.push_back({"vector_softmax_edges", [](Harness& h) { return softmax_edges(h, "vector_softmax_edges"); }});

  // products that round to one s and differ in e, in one group, across groups of a lane and
  // across lanes, each in both orders, so the larger residual must win the maximum
  list.push_back({"vector_softmax_pairs", [](Harness& h) {
    Allocator alloc;
    std::vector<Item> items;
    static const uint32_t kLow = 0x3FA66669u, kHigh = 0x3FA6666Au;
    static const uint32_t places[][2] = {{0, 1}, {1, 0}, {5, 21}, {37, 5}, {3, 200}, {130, 2}, {7, 8}, {9, 6}};
    for (int out = 0; out < 2; out++) {
      VecShape shape;
      shape.in_fmt = 0;
      shape.out_fmt = out;
      shape.rows = 8;
      shape.cols = 256;
      shape.len_en = 0;
      Item it = softmax_item(alloc, h.hbm, 1030 + out, shape, false);
      it.vb.scale = 1.6f;
      for (uint32_t r = 0; r < 8; r++) {
        const uint64_t row = it.vb.x_addr + (uint64_t)r * it.vb.x_stride;
        for (uint32_t i = 0; i < 256; i++) {
          const float small = (float)(i % 7) * 0.125f;
          std::memcpy(&h.hbm.mem[row + 4 * i], &small, 4);
        }
        std::memcpy(&h.hbm.mem[row + 4 * places[r][0]], &kLow, 4);
        std::memcpy(&h.hbm.mem[row + 4 * places[r][1]], &kHigh, 4);
      }
      items.push_back(it);
    }
    return run_items(h, "vector_softmax_pairs", items);
  }});

  // shapes that set the bound: many short rows, one attention-sized unit, long rows
  static const int kBoundShapes[][3] = {{16, 16, 0}, {16, 1, 0}, {8, 256, 0}, {32, 128, 1}, {8, 4096, 0},
                                        {3, 8192, 0}, {4, 2048, 3}, {17, 100, 2}};
  for (const auto& shape_row : kBoundShapes) {
    const int rows = shape_row[0], cols = shape_row[1], in_fmt = shape_row[2];
    const std::string name = "vector_softmax_bound_" + std::to_string(rows) + "x" + std::to_string(cols) +
                             "_in" + std::to_string(in_fmt);
    list.push_back({name, [name, rows, cols, in_fmt](Harness& h) {
      Allocator alloc;
      VecShape shape;
      shape.rows = rows;
      shape.cols = cols;
      shape.in_fmt = in_fmt;
      shape.out_fmt = 0;
      shape.len_en = 0;
      std::vector<Item> items{softmax_item(alloc, h.hbm, 1040, shape, false)};
      return run_items(h, name, items);
    }});
  }

  // SOFTMAX mixed with RMSNORM, GEMMs and activations under backpressure
  list.push_back({"vector_softmax_backpressure", [](Harness& h) {
    Allocator alloc;
    std::vector<Item> items;
    for (int i = 0; i < 12; i++) {
      const int id = 1050 + i;
      if (i % 4 == 3) {
        items.push_back(make_item(place(alloc, h.hbm, 1 + g_rng() % kDim, 64, 48, kFp8, (int)(g_rng() % 4),
                                        g_rng() % 2, false, 1), id));
        continue;
      }
      VecShape shape;
      shape.cols = 1 + (int)(g_rng() % 3000);
      shape.rows = 1 + (int)(g_rng() % 18);
      if (i % 4 == 2) {
        items.push_back(vector_item(alloc, h.hbm, i % 8 == 2 ? gn::VecOp::kRmsNorm : gn::VecOp::kSilu, id, shape));
        continue;
      }
      items.push_back(softmax_item(alloc, h.hbm, id, shape, i % 3 == 0));
    }
    h.backpressure = true;
    bool ok = run_items(h, "vector_softmax_backpressure", items, false);
    h.backpressure = false;
    return ok;
  }});

  // SLVERR on the first X burst of the second unit of four rows, then a clean SOFTMAX
  list.push_back({"vector_softmax_read_error", [](Harness& h) {
    Allocator alloc;
    VecShape shape;
    shape.rows = 12;
    shape.cols = 1500;
    shape.in_fmt = 0;
    Item bad = softmax_item(alloc, h.hbm, 1070, shape, false);
    const uint64_t burst = bad.vb.x_addr + 4ull * bad.vb.x_stride;
    h.hbm.error_bursts = {burst};
    bad.expect_done = false;
    bad.expect_error = 0x01;
    bad.expect_err_addr = burst;
    allow_vector_y(h.hbm, bad.vb);
    std::vector<Item> items{bad};
    h.backpressure = true;
    bool ok = run_items(h, "vector_softmax_read_error", items, false, false);
    h.backpressure = false;
    h.hbm.error_bursts.clear();
    VecShape small;
    small.rows = 5;
    std::vector<Item> next{softmax_item(alloc, h.hbm, 1071, small, false)};
    return run_items(h, "vector_softmax_read_error/after", next) && ok;
  }});

  // cancel and block reset while rows are in the maximum, the sum and the output passes
  for (int variant = 0; variant < 2; variant++) {
    const std::string name = variant == 0 ? "vector_softmax_cancel" : "vector_softmax_reset";
    list.push_back({name, [name, variant](Harness& h) {
      bool ok = true;
      for (int point = 0; point < 4; point++) {
        Allocator alloc;
        Checker c{name};
        VecShape shape;
        shape.rows = point % 2 ? 64 : 40;
        shape.cols = point % 2 ? 300 : 1200;
        shape.in_fmt = 0;
        shape.len_en = 0;
        Item big = softmax_item(alloc, h.hbm, 1080 + 4 * point + variant, shape, false);
        allow_vector_y(h.hbm, big.vb);
        h.events.clear();
        h.hbm.violations.clear();
        h.backpressure = point == 3;
        h.to_send.push_back(big);
        cut_vector_item(h, c, big, 300 + 400 * point, variant == 0);
        std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
        VecShape small;
        small.cols = 700;
        small.rows = 6;
        std::vector<Item> next{softmax_item(alloc, h.hbm, 1090 + point, small, true),
                               vector_item(alloc, h.hbm, gn::VecOp::kSilu, 1095 + point, small)};
        ok = run_items(h, name + "/after" + std::to_string(point), next) && c.failures == 0 && ok;
      }
      return ok;
    }});
  }
}

// ============================================================================
// Wide row results
// ============================================================================

// Called last, after the RMSNORM cases of the wide results.
static void add_vector_wide_softmax_tests(std::vector<Test>& list) {
  // Rows 0 and 1 hold three logits near 0, so that RECIP(l) is not a power of
  // two, and 61 logits from -87 to -105, whose exponentials lie below 2^-126.
  // An FP32 output of those is rounded once from the wide product. Row 2
  // reaches down past the EXPW clamp. FP8 and INT8 outputs scale the results
  // up by 2^127.
  list.push_back({"vector_softmax_wide", [](Harness& h) {
    Allocator alloc;
    std::vector<Item> items;
    static const float deep[] = {0.0f,    -87.0f,  -88.5f,  -90.0f,  -92.0f,  -95.0f, -99.0f,
                                 -103.0f, -104.0f, -110.0f, -150.0f, -200.0f, -255.5f, -256.0f,
                                 -287.5f, -288.0f, -288.5f, -300.0f, -1.0f,   -2.0f};
    static const float near[] = {0.0f, -0.5f, -1.3f};
    static const float out_scales[] = {0.0f, 0.0f, 0x1p127f, 0x1p127f};
    for (int out = 0; out < 4; out++) {
      VecShape shape;
      shape.in_fmt = 0;
      shape.out_fmt = out;
      shape.rows = 3;
      shape.cols = 64;
      shape.len_en = 0;
      Item it = softmax_item(alloc, h.hbm, 1310 + out, shape, false);
      gn::VectorBody& b = it.vb;
      b.scale = 1.0f;
      b.out_scale = out_scales[out];
      for (uint32_t i = 0; i < 64; i++) {
        const float tail = i == 0 ? 0.0f : -(86.5f + 0.29f * (float)i);
        put_fp32(h.hbm, b.x_addr + 4 * i, i < 3 ? near[i] : tail);
        put_fp32(h.hbm, b.x_addr + b.x_stride + 4 * i, i < 3 ? 0.7f * near[i] : tail - 0.11f);
        put_fp32(h.hbm, b.x_addr + 2 * b.x_stride + 4 * i, i < 20 ? deep[i] : -(float)(i - 19));
      }
      items.push_back(it);
    }
    return run_items(h, "vector_softmax_wide", items);
  }});
}
