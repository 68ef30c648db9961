// ============================================================================
// vec_row_cases.h : VECTOR row operator cases of the PU testbench
// ============================================================================

// Included by tb_pu.cpp after vec_cases.h, so it uses the VECTOR helpers as they are.

#include <cmath>

// RMSNORM rows that reach the edge rules of the norms
static void fill_norm_edges(Hbm& hbm, const gn::VectorBody& b) {
  if (b.in_fmt != gn::VecFmt::kFp32) return;
  static const uint32_t infinite[] = {0x3F800000u, 0x7F800000u, 0xC0000000u, 0x00000001u};
  static const uint32_t nan[] = {0x3F800000u, 0x7FC00000u, 0x40400000u};
  static const uint32_t huge[] = {0x7F000000u, 0xFF000000u, 0x7F7FFFFFu, 0x3F800000u};
  static const uint32_t signed_zeros[] = {0x80000000u, 0x00000000u, 0x80000000u};
  for (uint32_t r = 0; r < b.rows; r++) {
    const uint64_t row = b.x_addr + (uint64_t)r * b.x_stride;
    switch (r % 6) {
      case 0: std::memcpy(&hbm.mem[row], infinite, 4 * std::min<uint32_t>(b.cols, 4)); break;
      case 1: std::memcpy(&hbm.mem[row], nan, 4 * std::min<uint32_t>(b.cols, 3)); break;
      case 2: std::memcpy(&hbm.mem[row], huge, 4 * std::min<uint32_t>(b.cols, 4)); break;
      case 3:
        // sixteen squares below the FP32 range
        for (uint32_t i = 0; i < std::min<uint32_t>(b.cols, 16); i++) {
          const uint32_t tiny = 0x19800000u;
          std::memcpy(&hbm.mem[row + 4 * i], &tiny, 4);
        }
        break;
      case 4: std::memcpy(&hbm.mem[row], signed_zeros, 4 * std::min<uint32_t>(b.cols, 3)); break;
      default: break;
    }
  }
}

static Item norm_item(Allocator& alloc, Hbm& hbm, gn::VecOp op, int cmd_id, VecShape shape, bool edges) {
  Item it = vector_item(alloc, hbm, op, cmd_id, shape);
  if (edges) fill_norm_edges(hbm, it.vb);
  return it;
}

static void add_vector_norm_tests(std::vector<Test>& list) {
  // every input and output format, rows that end inside a group, at 16 and 128
  // elements and at a 32 KB slot, and units of 16, 8, 4, 2 and 1 rows
  list.push_back({"vector_rmsnorm_formats", [](Harness& h) {
    static const int widths[] = {1, 15, 8192, 17, 127, 128, 16000, 300, 513, 1000, 2049, 5000, 12000, 200, 64, 33};
    Allocator alloc;
    std::vector<Item> items;
    int id = 900;
    for (int in = 0; in < 4; in++) {
      for (int out = 0; out < 4; out++) {
        VecShape shape;
        shape.in_fmt = in;
        shape.out_fmt = out;
        shape.cols = widths[4 * in + out];
        shape.rows = 1 + (int)(g_rng() % (shape.cols > 2048 ? 3 : 20));
        items.push_back(norm_item(alloc, h.hbm, gn::VecOp::kRmsNorm, id++, shape, false));
      }
    }
    return run_items(h, "vector_rmsnorm_formats", items);
  }});

  // infinite, NaN, huge and tiny elements, signed zeros and valid lengths of 0 and past COLS
  list.push_back({"vector_rmsnorm_edges", [](Harness& h) {
    Allocator alloc;
    std::vector<Item> items;
    for (int i = 0; i < 4; i++) {
      VecShape shape;
      shape.in_fmt = 0;
      shape.out_fmt = i;
      shape.rows = 12;
      shape.cols = i == 0 ? 16 : 40 + 37 * i;
      items.push_back(norm_item(alloc, h.hbm, gn::VecOp::kRmsNorm, 920 + i, shape, true));
    }
    // Sixteen elements of 2^-76 with EPS 2^-149 give x (x) RSQRT(EPS) (x) P[i]
    VecShape tiny;
    tiny.in_fmt = 0;
    tiny.out_fmt = 0;
    tiny.rows = 1;
    tiny.cols = 16;
    tiny.len_en = 0;
    Item it = norm_item(alloc, h.hbm, gn::VecOp::kRmsNorm, 925, tiny, false);
    it.vb.eps = std::ldexp(1.0f, -149);
    for (uint32_t i = 0; i < 16; i++) {
      const uint32_t value = 0x19800000u;
      std::memcpy(&h.hbm.mem[it.vb.x_addr + 4 * i], &value, 4);
    }
    items.push_back(it);
    return run_items(h, "vector_rmsnorm_edges", items);
  }});

  // shapes that set the bound: many short rows, one attention-sized unit, long rows
  static const int kBoundShapes[][3] = {{16, 16, 0}, {16, 1, 0}, {8, 256, 0}, {32, 128, 1}, {8, 4096, 0},
                                        {3, 8192, 0}, {4, 2048, 3}, {17, 100, 2}};
  for (const auto& shape_row : kBoundShapes) {
    const int rows = shape_row[0], cols = shape_row[1], in_fmt = shape_row[2];
    const std::string name = "vector_rmsnorm_bound_" + std::to_string(rows) + "x" + std::to_string(cols) +
                             "_in" + std::to_string(in_fmt);
    list.push_back({name, [name, rows, cols, in_fmt](Harness& h) {
      Allocator alloc;
      VecShape shape;
      shape.rows = rows;
      shape.cols = cols;
      shape.in_fmt = in_fmt;
      shape.out_fmt = 0;
      shape.len_en = 0;
      std::vector<Item> items{norm_item(alloc, h.hbm, gn::VecOp::kRmsNorm, 940, shape, false)};
      return run_items(h, name, items);
    }});
  }

  // RMSNORM mixed with GEMMs, element-wise items and activations under backpressure
  list.push_back({"vector_rmsnorm_backpressure", [](Harness& h) {
    Allocator alloc;
    std::vector<Item> items;
    for (int i = 0; i < 12; i++) {
      const int id = 950 + i;
      if (i % 4 == 3) {
        items.push_back(make_item(place(alloc, h.hbm, 1 + g_rng() % kDim, 64, 48, kFp8, (int)(g_rng() % 4),
                                        g_rng() % 2, false, 1), id));
        continue;
      }
      VecShape shape;
      shape.cols = 1 + (int)(g_rng() % 3000);
      shape.rows = 1 + (int)(g_rng() % 18);
      if (i % 4 == 2) {
        shape.act = 1;
        items.push_back(vector_item(alloc, h.hbm, gn::VecOp::kMul, id, shape));
        continue;
      }
      items.push_back(norm_item(alloc, h.hbm, gn::VecOp::kRmsNorm, id, shape, i % 3 == 0));
    }
    h.backpressure = true;
    bool ok = run_items(h, "vector_rmsnorm_backpressure", items, false);
    h.backpressure = false;
    return ok;
  }});

  // SLVERR on the first X burst of the second unit of four rows, then a clean RMSNORM
  list.push_back({"vector_rmsnorm_read_error", [](Harness& h) {
    Allocator alloc;
    VecShape shape;
    shape.rows = 12;
    shape.cols = 1500;
    shape.in_fmt = 0;
    Item bad = vector_item(alloc, h.hbm, gn::VecOp::kRmsNorm, 970, shape);
    const uint64_t burst = bad.vb.x_addr + 4ull * bad.vb.x_stride;
    h.hbm.error_bursts = {burst};
    bad.expect_done = false;
    bad.expect_error = 0x01;
    bad.expect_err_addr = burst;
    allow_vector_y(h.hbm, bad.vb);
    std::vector<Item> items{bad};
    h.backpressure = true;
    bool ok = run_items(h, "vector_rmsnorm_read_error", items, false, false);
    h.backpressure = false;
    h.hbm.error_bursts.clear();
    VecShape small;
    small.rows = 5;
    std::vector<Item> next{vector_item(alloc, h.hbm, gn::VecOp::kRmsNorm, 971, small)};
    return run_items(h, "vector_rmsnorm_read_error/after", next) && ok;
  }});

  // cancel and block reset while RMSNORM rows are in the accumulators, the tree and the scalar step
  for (int variant = 0; variant < 2; variant++) {
    const std::string name = variant == 0 ? "vector_rmsnorm_cancel" : "vector_rmsnorm_reset";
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
        Item big = vector_item(alloc, h.hbm, gn::VecOp::kRmsNorm, 980 + 4 * point + variant, shape);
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
        std::vector<Item> next{vector_item(alloc, h.hbm, gn::VecOp::kRmsNorm, 990 + point, small),
                               vector_item(alloc, h.hbm, gn::VecOp::kSilu, 995 + point, small)};
        ok = run_items(h, name + "/after" + std::to_string(point), next) && c.failures == 0 && ok;
      }
      return ok;
    }});
  }
}

// ============================================================================
// Wide row results
// ============================================================================

static void put_fp32(Hbm& hbm, uint64_t addr, float value) {
  const uint32_t bits = gemm_ref::float_bits(value);
  std::memcpy(&hbm.mem[addr], &bits, 4);
}

// Called last, so that the seeds of the cases ahead of these stay as they were.
static void add_vector_wide_norm_tests(std::vector<Test>& list) {
  // Row 0 is x_0 = 1.5 and x_i = i x 2^-149 with P[i] = 2^127, whose products keep
  // 24 bits below the FP32 range. Row 1 overflows from normal inputs, and row 2 has
  // only subnormal inputs. A second item has subnormal P[i] of several leading-zero
  // counts and FP8 or INT8 outputs scaled up by OUT_SCALE.
  list.push_back({"vector_rmsnorm_wide", [](Harness& h) {
    Allocator alloc;
    std::vector<Item> items;
    static const float out_scales[] = {0.0f, 0.0f, 0x1p16f, 0x1p22f};
    for (int out = 0; out < 4; out++) {
      VecShape shape;
      shape.in_fmt = 0;
      shape.out_fmt = out;
      shape.rows = 3;
      shape.cols = 16;
      shape.len_en = 0;
      Item it = norm_item(alloc, h.hbm, gn::VecOp::kRmsNorm, 1300 + out, shape, false);
      gn::VectorBody& b = it.vb;
      b.eps = 0x1p-20f;
      b.out_scale = out_scales[out];
      for (uint32_t i = 0; i < 16; i++) {
        put_fp32(h.hbm, b.p_addr + 4 * i, i == 0 ? 1.0f : 0x1p127f);
        put_fp32(h.hbm, b.x_addr + 4 * i, i == 0 ? 1.5f : std::ldexp((float)i, -149));
        put_fp32(h.hbm, b.x_addr + b.x_stride + 4 * i, 1.0f + (float)i / 8);
        put_fp32(h.hbm, b.x_addr + 2 * b.x_stride + 4 * i, std::ldexp((float)(i + 1), -149));
      }
      items.push_back(it);
    }
    static const float small_scales[] = {0.0f, 0.0f, 0x1p127f, 0x1p127f};
    for (int out = 0; out < 4; out++) {
      VecShape shape;
      shape.in_fmt = 0;
      shape.out_fmt = out;
      shape.rows = 2;
      shape.cols = 20;
      shape.len_en = 0;
      Item it = norm_item(alloc, h.hbm, gn::VecOp::kRmsNorm, 1304 + out, shape, false);
      gn::VectorBody& b = it.vb;
      b.out_scale = small_scales[out];
      for (uint32_t i = 0; i < 20; i++) {
        const uint32_t subnormal = (0x007FFFFFu >> (i % 12)) - i;
        std::memcpy(&h.hbm.mem[b.p_addr + 4 * i], &subnormal, 4);
        put_fp32(h.hbm, b.x_addr + 4 * i, std::ldexp(1.0f + (float)i / 32, 60));
        put_fp32(h.hbm, b.x_addr + b.x_stride + 4 * i, -std::ldexp(1.0f + (float)i / 16, -20));
      }
      items.push_back(it);
    }
    return run_items(h, "vector_rmsnorm_wide", items);
  }});
}
