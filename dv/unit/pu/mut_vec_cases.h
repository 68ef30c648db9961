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
}
