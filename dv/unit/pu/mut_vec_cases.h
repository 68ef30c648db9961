// ============================================================================
// mut_vec_cases.h : VECTOR row unit and engine clear cases
// ============================================================================

// Included by tb_pu.cpp after vec_row_cases.h, so it uses the VECTOR helpers as they are.

static void add_vector_unit_tests(std::vector<Test>& list) {
  // Rows of 2,049 to 4,096 bytes make units of eight rows, and more than 16 rows need a
  // third unit, so a unit sized for the wrong row count spills into the other slot.
  list.push_back({"vector_rmsnorm_units_of_eight", [](Harness& h) {
    struct Shape {
      int rows, cols, in_fmt, out_fmt, len_en;
    };
    static const Shape shapes[] = {{24, 1024, 0, 0, 0}, {20, 600, 0, 1, 1}, {17, 2000, 1, 2, 0}, {18, 2049, 3, 3, 1}};
    Allocator alloc;
    std::vector<Item> items;
    int id = 1000;
    for (const Shape& s : shapes) {
      VecShape shape;
      shape.rows = s.rows;
      shape.cols = s.cols;
      shape.in_fmt = s.in_fmt;
      shape.out_fmt = s.out_fmt;
      shape.len_en = s.len_en;
      items.push_back(norm_item(alloc, h.hbm, gn::VecOp::kRmsNorm, id++, shape, false));
    }
    return run_items(h, "vector_rmsnorm_units_of_eight", items);
  }});

  // An engine clear when idle, then RMSNORM rows of one group at the shortest read latency,
  // so that the first row's scale comes back soon after the clear
  list.push_back({"vector_rmsnorm_after_clear", [](Harness& h) {
    Checker c{"vector_rmsnorm_after_clear"};
    const int saved = h.hbm.latency;
    bool ok = true;
    for (int latency : {1, 8, 20}) {
      for (int cols : {1, 16}) {
        Allocator alloc;
        VecShape warm;
        warm.rows = 2;
        warm.cols = 40;
        std::vector<Item> first{norm_item(alloc, h.hbm, gn::VecOp::kRmsNorm, 1010, warm, false)};
        const std::string label = "vector_rmsnorm_after_clear/" + std::to_string(latency) + "_" + std::to_string(cols);
        ok = run_items(h, label + "/first", first) && ok;
        for (int i = 0; i < 10 && !h.top->idle_o; i++) h.tick();
        if (!h.top->idle_o) c.fail("PU not idle before the clear");
        h.top->clear_i = 1;
        h.tick();
        h.hbm.latency = latency;
        VecShape shape;
        shape.rows = 1;
        shape.cols = cols;
        shape.in_fmt = 0;
        shape.out_fmt = 0;
        shape.len_en = 0;
        VecShape many = shape;
        many.rows = 16;
        std::vector<Item> next{norm_item(alloc, h.hbm, gn::VecOp::kRmsNorm, 1011, shape, false),
                               norm_item(alloc, h.hbm, gn::VecOp::kRmsNorm, 1012, many, false)};
        ok = run_items(h, label + "/after", next) && ok;
        h.hbm.latency = saved;
      }
    }
    return ok && c.failures == 0;
  }});

  // Logits that scale to 890 to 900, where the residual of the row maximum is up to half
  // an ulp of 900 and moves EXP's argument by hundreds of its units. Each row's maximum is
  // nudged until its residual is nonzero.
  list.push_back({"vector_softmax_large_residuals", [](Harness& h) {
    static const float scales[] = {0.3f, 0.7f, 1.1f, 3.3f};
    Allocator alloc;
    std::vector<Item> items;
    for (int k = 0; k < 4; k++) {
      VecShape shape;
      shape.in_fmt = 0;
      shape.out_fmt = k == 3 ? 1 : 0;
      shape.rows = 4;
      shape.cols = 40;
      shape.len_en = 0;
      Item it = softmax_item(alloc, h.hbm, 1100 + k, shape, false);
      const float scale = scales[k];
      it.vb.scale = scale;
      for (uint32_t r = 0; r < 4; r++) {
        const uint64_t row = it.vb.x_addr + (uint64_t)r * it.vb.x_stride;
        const uint32_t top = (7 * r + 3 * k) % 40;
        for (uint32_t i = 0; i < 40; i++) {
          float x = (890.0f + 0.37f * (float)((i * 13 + r) % 23)) / scale;
          if (i == top) {
            x = 900.0f / scale;
            while (std::fmaf(x, scale, -(x * scale)) == 0.0f) x = std::nextafter(x, 0.0f);
          }
          std::memcpy(&h.hbm.mem[row + 4 * i], &x, 4);
        }
      }
      items.push_back(it);
    }
    return run_items(h, "vector_softmax_large_residuals", items);
  }});

  // Rows of three and four groups come faster than the sum tree takes them, so the next row
  // waits in the staging file while the tree reads the held one.
  list.push_back({"vector_rows_behind_the_tree", [](Harness& h) {
    Allocator alloc;
    std::vector<Item> items;
    int id = 1110;
    for (int cols : {33, 48, 64}) {
      for (gn::VecOp op : {gn::VecOp::kRmsNorm, gn::VecOp::kSoftmax}) {
        VecShape shape;
        shape.in_fmt = 0;
        shape.out_fmt = 0;
        shape.rows = 16;
        shape.cols = cols;
        shape.len_en = 0;
        items.push_back(vector_item(alloc, h.hbm, op, id++, shape));
      }
    }
    return run_items(h, "vector_rows_behind_the_tree", items);
  }});

  // SOFTMAX units of 8, 8 and 4 rows of several groups, then one row, so a later unit has
  // fewer rows than the one before it
  list.push_back({"vector_softmax_shrinking_units", [](Harness& h) {
    Allocator alloc;
    std::vector<Item> items;
    VecShape shape;
    shape.in_fmt = 0;
    shape.out_fmt = 0;
    shape.rows = 20;
    shape.cols = 1000;
    shape.len_en = 0;
    items.push_back(softmax_item(alloc, h.hbm, 1120, shape, false));
    shape.rows = 1;
    shape.cols = 300;
    items.push_back(softmax_item(alloc, h.hbm, 1121, shape, false));
    return run_items(h, "vector_softmax_shrinking_units", items);
  }});

  // SOFTMAX units of one short row, whose sum pass comes right behind its maximum pass
  list.push_back({"vector_softmax_one_row_units", [](Harness& h) {
    Allocator alloc;
    std::vector<Item> items;
    int id = 1125;
    for (const auto& [rows, cols] : std::vector<std::pair<int, int>>{{1, 1}, {1, 16}, {1, 17}, {17, 16}, {1, 40}}) {
      VecShape shape;
      shape.in_fmt = 0;
      shape.out_fmt = 0;
      shape.rows = rows;
      shape.cols = cols;
      shape.len_en = 0;
      items.push_back(softmax_item(alloc, h.hbm, id++, shape, false));
    }
    return run_items(h, "vector_softmax_one_row_units", items);
  }});

  // SOFTMAX output groups under backpressure with write responses 84 to 107 cycles late, so
  // the lanes stall and the result FIFO of the softmax unit fills
  list.push_back({"vector_softmax_write_stall", [](Harness& h) {
    Allocator alloc;
    std::vector<Item> items;
    int id = 1130;
    for (int cols : {2048, 300, 4096}) {
      VecShape shape;
      shape.in_fmt = 0;
      shape.out_fmt = 0;
      shape.rows = 8;
      shape.cols = cols;
      shape.len_en = 0;
      items.push_back(softmax_item(alloc, h.hbm, id++, shape, false));
    }
    const int saved = h.hbm.b_latency;
    h.hbm.b_latency = kWriteLatency + kWriteJitter;
    h.backpressure = true;
    bool ok = run_items(h, "vector_softmax_write_stall", items, false);
    h.backpressure = false;
    h.hbm.b_latency = saved;
    return ok;
  }});

  // An engine clear when idle, then SOFTMAX units at the shortest read latency, so that the
  // first row maximum comes back soon after the clear
  list.push_back({"vector_softmax_after_clear", [](Harness& h) {
    Checker c{"vector_softmax_after_clear"};
    const int saved = h.hbm.latency;
    bool ok = true;
    for (int latency : {1, 4, 12}) {
      for (int cols : {1, 16, 40}) {
        Allocator alloc;
        VecShape warm;
        warm.rows = 2;
        warm.cols = 40;
        std::vector<Item> first{softmax_item(alloc, h.hbm, 1140, warm, false)};
        const std::string label = "vector_softmax_after_clear/" + std::to_string(latency) + "_" + std::to_string(cols);
        ok = run_items(h, label + "/first", first) && ok;
        for (int i = 0; i < 10 && !h.top->idle_o; i++) h.tick();
        if (!h.top->idle_o) c.fail("PU not idle before the clear");
        h.top->clear_i = 1;
        h.tick();
        h.hbm.latency = latency;
        VecShape shape;
        shape.rows = 1;
        shape.cols = cols;
        shape.in_fmt = 0;
        shape.out_fmt = 0;
        shape.len_en = 0;
        VecShape many = shape;
        many.rows = 16;
        std::vector<Item> next{softmax_item(alloc, h.hbm, 1141, shape, false),
                               softmax_item(alloc, h.hbm, 1142, many, false)};
        ok = run_items(h, label + "/after", next) && ok;
        h.hbm.latency = saved;
      }
    }
    return ok && c.failures == 0;
  }});
}
