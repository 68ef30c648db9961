// ============================================================================
// vec_head_cases.h : KV cache entry cases of the PU testbench
// ============================================================================

// Included by tb_pu.cpp after the VECTOR helpers, so it uses them as they are.

// A ROTARY item of rows x heads heads of head_dim elements
static Item rotary_item(Allocator& alloc, Hbm& hbm, int cmd_id, uint32_t rows, uint32_t head_dim, uint32_t heads,
                        int in_fmt, int out_fmt) {
  VecShape shape;
  shape.rows = (int)rows;
  shape.cols = (int)(head_dim * heads);
  shape.in_fmt = in_fmt;
  shape.out_fmt = out_fmt;
  Item it = vector_item(alloc, hbm, gn::VecOp::kRotary, cmd_id, shape);
  gn::VectorBody& b = it.vb;
  b.head_dim = head_dim;
  b.cols = head_dim * heads;
  const uint32_t x_row = b.cols * gn::vec_in_size(b.in_fmt);
  const uint32_t y_row = b.cols * gn::vec_out_size(b.out_fmt);
  b.x_stride = round_up(x_row, 64) + 64 * (g_rng() % 2);
  b.y_stride = round_up(y_row, 64);
  b.x_addr = alloc.take(b.x_stride * b.rows, 64);
  b.y_addr = alloc.take(b.y_stride * b.rows, 64);
  for (uint32_t r = 0; r < b.rows; r++) fill_vector_row(hbm, b.x_addr + (uint64_t)r * b.x_stride, b.cols, b.in_fmt);
  fill_rotary(alloc, hbm, b, 5);
  return it;
}

// A REQUANT entry of one K or V token. K entries are column entries in a 4,096-byte
// panel, V entries pieces of 32 bytes in four panels of panel_bytes.
static Item entry_item(Allocator& alloc, Hbm& hbm, uint32_t layout, uint64_t cache, uint32_t token,
                       uint32_t panel_bytes, int cmd_id) {
  VecShape shape;
  shape.rows = 1;
  shape.cols = 128;
  shape.out_fmt = 2;
  Item it = vector_item(alloc, hbm, gn::VecOp::kRequant, cmd_id, shape);
  gn::VectorBody& b = it.vb;
  b.y_layout = layout;
  if (layout == gn::kVecLayoutColumn) {
    b.y_addr = cache + 4096ull * (token / 32) + token % 32;
    b.y_stride = 0;
  } else {
    b.y_addr = cache + 32ull * token;
    b.y_stride = panel_bytes;
  }
  b.x_stride = 0;
  return it;
}

// Every byte of the cache region against the model image, so a write to a
// neighbouring token shows up even where the write check allowed it.
static void check_cache(Checker& c, const Hbm& hbm, const std::vector<uint8_t>& image, uint64_t base,
                        uint64_t bytes) {
  int shown = 0;
  for (uint64_t a = base; a < base + bytes; a++) {
    if (hbm.mem[a] == image[a]) continue;
    if (shown++ < 6) c.fail("cache byte %08" PRIx64 " got %02x want %02x", a, hbm.mem[a], image[a]);
    else c.failures++;
  }
}

static void add_vector_head_tests(std::vector<Test>& list) {
  // HEAD_DIM 128, multiples of 32 and others, every input and output format, one unit and several,
  // each item against its own bound
  struct RotaryShape {
    uint32_t rows, head_dim, heads;
    int in_fmt, out_fmt;
    const char* known;
  };
  static const char* kShortItem =
      "bound: the first unit waits for its position and then for its table row, two read latencies";
  static const char* kSmallHeads = "bound: heads below 32 elements take more than four cycles per 16 elements";
  static const RotaryShape shapes[] = {
      {2, 128, 4, 0, 0, ""},        {1, 128, 32, 1, 2, ""},         {3, 64, 3, 2, 1, ""},
      {2, 96, 5, 3, 3, ""},         {1, 48, 50, 0, 1, ""},          {2, 512, 5, 1, 0, ""},
      {1, 24, 3, 2, 2, kShortItem}, {2, 6, 400, 0, 3, kSmallHeads}, {1, 16, 8, 3, 0, kShortItem},
      {1, 2, 40, 0, 0, kSmallHeads}, {4, 128, 2, 2, 2, ""},         {1, 510, 6, 0, 1, ""},
  };
  for (size_t index = 0; index < sizeof(shapes) / sizeof(shapes[0]); index++) {
    const RotaryShape shape = shapes[index];
    const std::string name = "vector_rotary_d" + std::to_string(shape.head_dim) + "_" + std::to_string(index);
    list.push_back({name, [name, shape](Harness& h) {
      Allocator alloc;
      std::vector<Item> items{
          rotary_item(alloc, h.hbm, 960, shape.rows, shape.head_dim, shape.heads, shape.in_fmt, shape.out_fmt)};
      return run_items(h, name, items);
    }, shape.known});
  }

  // rotary items among GEMMs and element-wise items under backpressure
  list.push_back({"vector_rotary_backpressure", [](Harness& h) {
    Allocator alloc;
    std::vector<Item> items;
    static const uint32_t dims[] = {128, 64, 96, 40, 2};
    for (int i = 0; i < 10; i++) {
      const int id = 970 + i;
      if (i % 4 == 3) {
        items.push_back(make_item(place(alloc, h.hbm, 1 + g_rng() % kDim, 64, 48, kFp8, (int)(g_rng() % 4),
                                        g_rng() % 2, false, 1), id));
        continue;
      }
      if (i % 4 == 2) {
        items.push_back(vector_item(alloc, h.hbm, gn::VecOp::kAdd, id));
        continue;
      }
      const uint32_t dim = dims[g_rng() % 5];
      items.push_back(rotary_item(alloc, h.hbm, id, 1 + g_rng() % 3, dim, 1 + g_rng() % (4096 / dim),
                                  (int)(g_rng() % 4), (int)(g_rng() % 4)));
    }
    h.backpressure = true;
    bool ok = run_items(h, "vector_rotary_backpressure", items, false);
    h.backpressure = false;
    return ok;
  }});

  // SLVERR on the X burst of a later unit, then on a table row, each followed by a clean item
  list.push_back({"vector_rotary_read_error", [](Harness& h) {
    bool ok = true;
    for (int variant = 0; variant < 2; variant++) {
      Allocator alloc;
      Item bad = rotary_item(alloc, h.hbm, 980 + 2 * variant, 3, 128, 24, 0, 0);
      uint64_t burst = bad.vb.x_addr + bad.vb.x_stride + 8192;
      if (variant == 1) burst = rotary_table(bad.vb, h.hbm.mem, 1) & ~63ull;
      h.hbm.error_bursts = {burst};
      bad.expect_done = false;
      bad.expect_error = 0x01;
      bad.expect_err_addr = burst;
      allow_vector_y(h.hbm, bad.vb);
      std::vector<Item> items{bad};
      h.backpressure = variant == 1;
      const std::string name = "vector_rotary_read_error/" + std::to_string(variant);
      ok = run_items(h, name, items, false, false) && ok;
      h.backpressure = false;
      h.hbm.error_bursts.clear();
      std::vector<Item> next{rotary_item(alloc, h.hbm, 981 + 2 * variant, 2, 64, 3, 1, 2)};
      ok = run_items(h, name + "/after", next) && ok;
    }
    return ok;
  }});

  // cancel and block reset in the middle of a long rotary item, then clean items
  for (int variant = 0; variant < 2; variant++) {
    const std::string name = variant == 0 ? "vector_rotary_cancel" : "vector_rotary_reset";
    list.push_back({name, [name, variant](Harness& h) {
      bool ok = true;
      for (int point = 0; point < 3; point++) {
        Allocator alloc;
        Checker c{name};
        Item big = rotary_item(alloc, h.hbm, 990 + 4 * point + variant, 6, 128, 32, point % 4, 0);
        allow_vector_y(h.hbm, big.vb);
        h.events.clear();
        h.hbm.violations.clear();
        h.backpressure = point == 2;
        h.to_send.push_back(big);
        cut_vector_item(h, c, big, 300 + 500 * point, variant == 0);
        std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
        std::vector<Item> next{rotary_item(alloc, h.hbm, 1000 + point, 1, 96, 4, 0, 1),
                               make_item(place(alloc, h.hbm, 4, 64, 64, kInt8, kOutFp32, false, false, 1),
                                         1003 + point)};
        ok = run_items(h, name + "/after" + std::to_string(point), next) && c.failures == 0 && ok;
      }
      return ok;
    }});
  }

  // ROTARY writing K entries as columns and pieces, neighbours checked
  list.push_back({"vector_rotary_entries", [](Harness& h) {
    Allocator alloc;
    Checker c{"vector_rotary_entries"};
    const uint64_t k_cache = round_up(alloc.take(3 * 4096 + 4096, 4096), 4096);
    const uint64_t v_cache = alloc.take(4 * 1024, 256);
    std::vector<Item> items;
    int id = 1010;
    for (uint32_t token : {2u, 33u, 70u}) {
      for (uint32_t layout : {gn::kVecLayoutColumn, gn::kVecLayoutPieces}) {
        Item it = rotary_item(alloc, h.hbm, id++, 1, token % 2 ? 64 : 128, token % 2 ? 2 : 1, (int)(token % 4), 2);
        gn::VectorBody& b = it.vb;
        b.y_layout = layout;
        b.x_stride = 0;
        if (layout == gn::kVecLayoutColumn) {
          b.y_addr = k_cache + 4096ull * (token / 32) + token % 32;
          b.y_stride = 0;
        } else {
          b.y_addr = v_cache + 32ull * token;
          b.y_stride = 1024;
        }
        items.push_back(it);
      }
    }
    std::vector<uint8_t> image = h.hbm.mem;
    for (const Item& it : items) vector_reference(it.vb, image);
    bool ok = run_items(h, "vector_rotary_entries", items);
    check_cache(c, h.hbm, image, k_cache, 3 * 4096);
    check_cache(c, h.hbm, image, v_cache, 4 * 1024);
    return ok && c.failures == 0;
  }, "bound: two read latencies before the first unit and 128 one-byte pieces for a column entry"});

  // tokens of one K cache written as column entries, then V pieces, at full rate and under
  // backpressure, each against the bound with its 80-cycle column term
  for (int variant = 0; variant < 2; variant++) {
    const std::string name = variant == 0 ? "vector_entry_writes" : "vector_entry_writes/backpressure";
    list.push_back({name, [name, variant](Harness& h) {
      Allocator alloc;
      Checker c{name};
      const uint32_t panel_bytes = 4096;
      const uint64_t k_cache = round_up(alloc.take(3 * 4096 + 4096, 4096), 4096);
      const uint64_t v_cache = alloc.take(4 * panel_bytes, 256);
      std::vector<uint8_t> image = h.hbm.mem;
      std::vector<Item> items;
      static const uint32_t tokens[] = {0, 1, 31, 32, 45, 63, 64, 90};
      int id = 900;
      for (uint32_t token : tokens) {
        items.push_back(entry_item(alloc, h.hbm, gn::kVecLayoutColumn, k_cache, token, 0, id++));
        items.push_back(entry_item(alloc, h.hbm, gn::kVecLayoutPieces, v_cache, token, panel_bytes, id++));
      }
      // the image follows the model item by item, neighbours untouched
      image = h.hbm.mem;
      for (const Item& it : items) vector_reference(it.vb, image);
      h.backpressure = variant == 1;
      bool ok = run_items(h, name, items, variant == 0);
      h.backpressure = false;
      check_cache(c, h.hbm, image, k_cache, 3 * 4096);
      check_cache(c, h.hbm, image, v_cache, 4 * panel_bytes);
      return ok && c.failures == 0;
    }});
  }

  // one entry of each layout alone, against its own bound
  for (uint32_t layout : {gn::kVecLayoutColumn, gn::kVecLayoutPieces}) {
    const std::string name = layout == gn::kVecLayoutColumn ? "vector_column_entry" : "vector_pieces_entry";
    list.push_back({name, [name, layout](Harness& h) {
      Allocator alloc;
      Checker c{name};
      const uint64_t cache = round_up(alloc.take(2 * 4096 + 4096, 4096), 4096);
      std::vector<Item> items{entry_item(alloc, h.hbm, layout, cache, 17, 1024, 940)};
      std::vector<uint8_t> image = h.hbm.mem;
      vector_reference(items[0].vb, image);
      bool ok = run_items(h, name, items);
      check_cache(c, h.hbm, image, cache, 2 * 4096);
      return ok && c.failures == 0;
    }});
  }

  // an entry cancelled while its pieces leave, then a clean entry of the other layout
  list.push_back({"vector_entry_cancel", [](Harness& h) {
    Allocator alloc;
    Checker c{"vector_entry_cancel"};
    bool ok = true;
    for (int point = 0; point < 3; point++) {
      const uint64_t cache = round_up(alloc.take(2 * 4096 + 4096, 4096), 4096);
      Item big = entry_item(alloc, h.hbm, gn::kVecLayoutColumn, cache, 3 + point, 0, 950 + 2 * point);
      allow_vector_y(h.hbm, big.vb);
      h.events.clear();
      h.hbm.violations.clear();
      h.to_send.push_back(big);
      cut_vector_item(h, c, big, 150 + 40 * point, true);
      std::fill(h.hbm.writable.begin(), h.hbm.writable.end(), 0);
      std::vector<Item> next{entry_item(alloc, h.hbm, gn::kVecLayoutPieces, cache, 9, 1024, 951 + 2 * point)};
      ok = run_items(h, "vector_entry_cancel/after" + std::to_string(point), next) && ok;
    }
    return ok && c.failures == 0;
  }});
}

// The commands of the top-level tests vector_rotary_beyond_fp32 and
// vector_rotary_subnormal_products, whose results lie beyond and below the
// FP32 range, at read latency 40. Added last, so the stimulus of every
// other case keeps its position.
static void add_vector_rotary_wide_tests(std::vector<Test>& list) {
  list.push_back({"vector_rotary_wide", [](Harness& h) {
    std::vector<gn::RotaryCase> cases = gn::rotary_beyond_cases();
    for (const gn::RotaryCase& rotary : gn::rotary_subnormal_cases()) cases.push_back(rotary);
    Allocator alloc;
    std::vector<Item> items;
    int id = 1000;
    for (const gn::RotaryCase& rotary : cases) {
      const uint32_t rows = (uint32_t)rotary.x.size();
      const uint32_t heads = (uint32_t)rotary.x[0].size() / rotary.head_dim;
      Item it = rotary_item(alloc, h.hbm, id++, rows, rotary.head_dim, heads, 0, (int)rotary.out_fmt);
      gn::VectorBody& b = it.vb;
      b.out_scale = rotary.out_scale;
      for (uint32_t r = 0; r < rows; r++)
        std::memcpy(&h.hbm.mem[b.x_addr + (uint64_t)r * b.x_stride], rotary.x[r].data(), 4 * b.cols);
      std::memcpy(&h.hbm.mem[b.p_addr], rotary.table.data(), 4 * rotary.table.size());
      std::memcpy(&h.hbm.mem[b.aux_addr], rotary.positions.data(), 4 * rows);
      items.push_back(it);
    }
    const int saved = h.hbm.latency;
    h.hbm.latency = 40;
    const bool ok = run_items(h, "vector_rotary_wide", items);
    h.hbm.latency = saved;
    return ok;
  }});
}
