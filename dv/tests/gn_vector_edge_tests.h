// ============================================================================
// gn_vector_edge_tests.h : VECTOR units, edge cases and KV entries
// ============================================================================

// Included by gn_top_tests.cpp after gn_vector_tests.h, whose helpers it
// uses, so it includes nothing itself. Where the specification states a
// result outright, the model's result is checked against that value as well,
// so a model that drifts from the definitions fails here and not only in the
// comparison with the design.

// ============================================================================
// Helpers
// ============================================================================

// A check of the model's result, skipped once the bench has given up on a
// hung command, because the model then never ran the later commands.
void model_check(Bench& b, bool ok, const std::string& text) {
  if (!b.sb.hung) {
    b.sb.check(ok, text);
  }
}

// Runs one command on PU 0 alone, timed against its bound, and returns the
// body as placed. Nothing runs after a hang.
VectorBody run_one(Bench& b, const VectorBody& body, const VecData& data, uint64_t tag) {
  const CmdSlot slot = vector_command(b, body, 1, tag, data);
  if (b.sb.hung) {
    return vector_decode(slot.words.data());
  }
  b.sb.check(vector_legal(vector_decode(slot.words.data()), slot.words.data(), 1, 0, 0, b.model.config().num_pu),
             "command " + hex_text(tag) + " is legal");
  b.single(slot);
  return vector_decode(slot.words.data());
}

uint32_t model_word(Bench& b, const VectorBody& body, uint32_t row, uint32_t index) {
  return b.model.hbm[0].read_u32(body.y_addr + uint64_t{row} * body.y_stride + 4ull * index);
}

float model_value(Bench& b, const VectorBody& body, uint32_t row, uint32_t index) {
  return bits_float(model_word(b, body, row, index));
}

uint8_t model_byte(Bench& b, const VectorBody& body, uint32_t row, uint32_t index) {
  return b.model.hbm[0].read(body.y_addr + uint64_t{row} * body.y_stride + index);
}

uint16_t model_half(Bench& b, const VectorBody& body, uint32_t row, uint32_t index) {
  return static_cast<uint16_t>(b.model.hbm[0].read(body.y_addr + uint64_t{row} * body.y_stride + 2ull * index) |
                               b.model.hbm[0].read(body.y_addr + uint64_t{row} * body.y_stride + 2ull * index + 1)
                                   << 8);
}

std::array<uint32_t, 4> model_state(Bench& b, const VectorBody& body, uint32_t row) {
  std::array<uint32_t, 4> words;
  for (unsigned k = 0; k < 4; ++k) {
    words[k] = b.model.hbm[0].read_u32(body.aux_addr + 16ull * row + 4 * k);
  }
  return words;
}

// The specification's stated value against the model's word, bit for bit
void expect_word(Bench& b, uint32_t got, uint32_t want, const std::string& what) {
  model_check(b, got == want, "specification: " + what + " is " + hex_text(got) + ", expected " + hex_text(want));
}

void expect_zero_row(Bench& b, const VectorBody& body, uint32_t row, const std::string& what) {
  const uint64_t bytes = uint64_t{body.cols} * vec_out_size(body.out_fmt);
  unsigned       wrong = 0;
  for (uint64_t k = 0; k < bytes; ++k) {
    wrong += b.model.hbm[0].read(body.y_addr + uint64_t{row} * body.y_stride + k) != 0 ? 1 : 0;
  }
  model_check(b, wrong == 0, "specification: " + what + " has " + std::to_string(wrong) + " nonzero Y bytes");
}

void expect_empty_ranks(Bench& b, const VectorBody& body, uint32_t row, uint32_t from, const std::string& what) {
  for (uint32_t rank = from; rank < body.topk_k; ++rank) {
    expect_word(b, model_word(b, body, row, 2 * rank), 0xFFFFFFFFu, what + " rank " + std::to_string(rank) + " index");
    expect_word(b, model_word(b, body, row, 2 * rank + 1), 0, what + " rank " + std::to_string(rank) + " weight");
  }
}

bool is_canonical_nan(uint32_t word) {
  return word == kFp32CanonicalNan;
}

std::vector<uint32_t> repeat_row(float value, uint32_t count) {
  return std::vector<uint32_t>(count, float_bits(value));
}

// ============================================================================
// Units of R rows and the last partial unit
// ============================================================================

// Row widths that give R = 16, 8, 4, 2 and 1 and their neighbours across
// each limit, mostly with a partial last unit, and the output formats in
// turn. Every command runs alone and is timed against its own bound.
struct UnitShape {
  uint32_t cols;
  VecFmt   in;
  uint32_t rows;
};

void unit_rows(Bench& b, VecOp op, const std::vector<UnitShape>& shapes, uint64_t tag) {
  b.model.vector_built = true;
  std::mt19937_64 random(tag);
  unsigned index = 0;
  for (const UnitShape& shape : shapes) {
    const VecFmt out  = kEveryFormat[(index++ + 1) % 4];
    VectorBody   body = random_body(random, op, shape.in, out, VecFmt::kFp32, VecAct::kNone);
    body.rows       = shape.rows;
    body.cols       = shape.cols;
    body.len_en     = true;
    body.topk_k     = op == VecOp::kTopk ? std::min<uint32_t>(8, shape.cols) : 0;
    body.out_fmt    = op == VecOp::kTopk ? VecFmt::kFp32 : body.out_fmt;
    VecData data;
    data.stride_gap = 0;
    run_one(b, body, data, tag++);
    if (b.sb.hung) {
      return;
    }
  }
}

void test_vector_units_softmax(Bench& b) {
  unit_rows(b, VecOp::kSoftmax,
            {{512, VecFmt::kFp32, 25}, {513, VecFmt::kFp32, 13}, {1025, VecFmt::kFp32, 7}, {2100, VecFmt::kFp32, 3},
             {4096, VecFmt::kFp32, 4}, {4097, VecFmt::kFp32, 3}, {8192, VecFmt::kFp32, 2}, {300, VecFmt::kInt8, 18}},
            0x6100);
}

void test_vector_units_rmsnorm(Bench& b) {
  unit_rows(b, VecOp::kRmsNorm,
            {{500, VecFmt::kFp32, 25}, {1000, VecFmt::kFp32, 13}, {2048, VecFmt::kFp32, 7}, {8192, VecFmt::kFp8, 6},
             {4000, VecFmt::kFp32, 3}, {16000, VecFmt::kBf16, 2}, {17, VecFmt::kBf16, 33}},
            0x6200);
}

void test_vector_units_layernorm(Bench& b) {
  unit_rows(b, VecOp::kLayerNorm,
            {{512, VecFmt::kFp32, 25}, {1000, VecFmt::kFp32, 13}, {2000, VecFmt::kFp32, 7}, {4000, VecFmt::kFp32, 3},
             {5120, VecFmt::kFp32, 2}},
            0x6300);
}

// States of units of one or two rows share beats with the next unit, which
// the specification leaves open, so R stops at 4 here.
void test_vector_units_softmax_block(Bench& b) {
  unit_rows(b, VecOp::kSoftmaxBlock,
            {{496, VecFmt::kFp32, 25}, {497, VecFmt::kFp32, 13}, {1008, VecFmt::kFp32, 13}, {1024, VecFmt::kFp32, 7},
             {2032, VecFmt::kFp32, 9}, {1000, VecFmt::kBf16, 20}},
            0x6400);
}

void test_vector_units_topk(Bench& b) {
  unit_rows(b, VecOp::kTopk, {{64, VecFmt::kFp32, 40}, {64, VecFmt::kInt8, 17}, {9, VecFmt::kBf16, 33}}, 0x6500);
}

// Element-wise units of 2,048 elements with a partial last unit, and ROTARY
// units of whole heads.
void test_vector_units_elementwise(Bench& b) {
  b.model.vector_built = true;
  uint64_t tag         = 0x6600;
  for (VecOp op : {VecOp::kSilu, VecOp::kAdd, VecOp::kRequant, VecOp::kMul}) {
    VectorBody body = edge_body(op, 2, 2048 * 2 + 33, op == VecOp::kRequant ? VecFmt::kInt8 : VecFmt::kBf16);
    body.in_fmt     = op == VecOp::kAdd ? VecFmt::kBf16 : VecFmt::kFp32;
    body.in2_fmt    = op == VecOp::kAdd ? VecFmt::kFp8 : VecFmt::kFp32;
    body.act        = op == VecOp::kMul ? VecAct::kSilu : VecAct::kNone;
    body.len_en     = op != VecOp::kMul;
    VecData data;
    data.lengths = {2048 * 2 + 1, 2048};
    run_one(b, body, data, tag++);
  }
}

void test_vector_units_rotary(Bench& b) {
  b.model.vector_built = true;
  uint64_t tag         = 0x6680;
  for (const auto& shape : {std::pair<uint32_t, uint32_t>{24, 2400}, {250, 2250}, {6, 4098}, {512, 2560}}) {
    VectorBody body = edge_body(VecOp::kRotary, 2, shape.second, VecFmt::kBf16);
    body.head_dim   = shape.first;
    VecData data;
    data.table_rows = 5;
    run_one(b, body, data, tag++);
  }
}

// ============================================================================
// SOFTMAX_BLOCK chain over one row
// ============================================================================

// Eight rows of 256 scores, the GQA block of section 12.2, run as five steps
// of one online softmax. Every step reads the state the step before wrote,
// all five under one doorbell. The maximum grows on most steps so that
// alpha rescales, and row 5 gets a fully masked block in the middle. The
// model's chain is then checked against float64: the reader's result
// (each block's y rescaled by the later alphas and divided by the final l)
// must be the softmax of the whole row.
void test_vector_softmax_block_chain(Bench& b) {
  b.model.vector_built = true;
  constexpr uint32_t kRows   = 8;
  constexpr uint32_t kCols   = 256;
  constexpr unsigned kBlocks = 5;
  std::mt19937_64                  random(0x6700);
  std::normal_distribution<float>  spread(0.0f, 1.5f);
  const float                      scale = 0.0883883f;

  std::vector<float> start;
  for (uint32_t r = 0; r < kRows; ++r) {
    start.insert(start.end(), {-kInfinity, 0.0f, 0.0f, 0.0f});
  }
  const uint64_t state_addr = b.sb.allocate(16ull * kRows + 64);
  preload(b, 0, state_addr, float_bytes(start));

  std::vector<std::vector<std::vector<float>>> blocks(kBlocks);
  std::vector<VectorBody>                      bodies;
  for (unsigned k = 0; k < kBlocks; ++k) {
    VecData data;
    data.stride_gap = 0;
    for (uint32_t r = 0; r < kRows; ++r) {
      std::vector<float> row(kCols);
      const float        lift = (k == 3 ? 0.0f : 6.0f * static_cast<float>(k)) + static_cast<float>(r);
      for (float& value : row) {
        value = (spread(random) + lift) / scale;
      }
      blocks[k].push_back(row);
      data.x.push_back(fp32_row(row));
    }
    data.lengths.assign(kRows, kCols);
    if (k == 2) {
      data.lengths[5] = 0;
    }
    data.lengths[6] = kCols - 3 * k;
    VectorBody body = edge_body(VecOp::kSoftmaxBlock, kRows, kCols);
    body.scale      = scale;
    body.len_en     = true;
    const CmdSlot slot  = vector_command(b, body, 1, 0x6700 + k, data);
    VectorBody    placed = vector_decode(slot.words.data());
    placed.aux_addr      = state_addr;
    CmdSlot chained      = encode_vector(decode_header(slot), placed);
    bodies.push_back(placed);
    b.sb.stage(chained);
  }
  b.sb.doorbell();
  b.sb.drain(kBlocks, 4 * kDrainBudget);

  // the model's chain, step by step on a copy of PU 0's memory
  SparseMemory scratch(7);
  scratch.write_block(state_addr, float_bytes(start));
  for (unsigned k = 0; k < kBlocks; ++k) {
    for (uint32_t r = 0; r < kRows; ++r) {
      scratch.write_block(bodies[k].x_addr + uint64_t{r} * bodies[k].x_stride, float_bytes(blocks[k][r]));
    }
    scratch.write_block(bodies[k].len_addr, b.model.hbm[0].read_block(bodies[k].len_addr, 4 * kRows));
  }
  std::vector<std::vector<float>> alphas(kRows);
  std::vector<std::vector<float>> outputs(kRows);
  unsigned rescaled = 0;
  for (unsigned k = 0; k < kBlocks; ++k) {
    vector_execute(bodies[k], scratch);
    for (uint32_t r = 0; r < kRows; ++r) {
      const float alpha = bits_float(scratch.read_u32(state_addr + 16ull * r + 8));
      alphas[r].push_back(alpha);
      rescaled += (k > 0 && alpha > 0.0f && alpha < 1.0f) ? 1 : 0;
      for (uint32_t i = 0; i < kCols; ++i) {
        outputs[r].push_back(bits_float(scratch.read_u32(bodies[k].y_addr + uint64_t{r} * bodies[k].y_stride + 4ull * i)));
      }
    }
  }
  model_check(b, rescaled >= 20, "alpha rescaled the running sum on " + std::to_string(rescaled) + " row steps");
  for (uint32_t r = 0; r < kRows; ++r) {
    const auto state = model_state(b, bodies.back(), r);
    model_check(b, std::equal(state.begin(), state.end(),
                          std::array<uint32_t, 4>{scratch.read_u32(state_addr + 16ull * r),
                                                  scratch.read_u32(state_addr + 16ull * r + 4),
                                                  scratch.read_u32(state_addr + 16ull * r + 8),
                                                  scratch.read_u32(state_addr + 16ull * r + 12)}
                              .begin()),
               "row " + std::to_string(r) + " final state of the model chain");
  }
  model_check(b, alphas[5][2] == 1.0f, "the fully masked step writes alpha 1");

  // float64 softmax of the whole row against the reader's result
  unsigned worse = 0;
  double   worst = 0.0;
  for (uint32_t r = 0; r < kRows; ++r) {
    std::vector<double> exact;
    std::vector<float>  got;
    double              top = -std::numeric_limits<double>::infinity();
    for (unsigned k = 0; k < kBlocks; ++k) {
      const uint32_t n = k == 2 && r == 5 ? 0 : (r == 6 ? kCols - 3 * k : kCols);
      double         later = 1.0;
      for (unsigned j = k + 1; j < kBlocks; ++j) {
        later *= alphas[r][j];
      }
      for (uint32_t i = 0; i < n; ++i) {
        exact.push_back(static_cast<double>(blocks[k][r][i]) * static_cast<double>(scale));
        got.push_back(static_cast<float>(outputs[r][k * kCols + i] * later));
        top = std::max(top, exact.back());
      }
    }
    const double l_final = bits_float(model_state(b, bodies.back(), r)[1]);
    double       total   = 0.0;
    for (double value : exact) {
      total += std::exp(value - top);
    }
    for (size_t i = 0; i < exact.size(); ++i) {
      const double want  = std::exp(exact[i] - top) / total;
      const double error = std::fabs(got[i] / l_final - want) / std::max(want, 1e-30);
      if (want > 1e-30) {
        worst = std::max(worst, error);
        worse += error > std::ldexp(1.0, -12) ? 1 : 0;
      }
    }
  }
  model_check(b, worse == 0, "model chain against float64 softmax: " + std::to_string(worse) +
                             " probabilities off by more than 2^-12 relative, worst " + std::to_string(worst));
}

// ============================================================================
// TOPK ranking
// ============================================================================

// Ranking by the exact products, larger first, +0 above -0, ties to the lower
// index, NaN last, -inf masked. Infinite products compare as their FP32 word.
std::vector<uint32_t> exact_ranking(const std::vector<float>& x, uint32_t n, float scale) {
  struct Entry {
    double   key;
    bool     nan;
    bool     positive_zero;
    uint32_t index;
  };
  std::vector<Entry> entries;
  for (uint32_t i = 0; i < n; ++i) {
    const float s = x[i] * scale;
    if (s == -kInfinity) {
      continue;
    }
    const double exact = std::isinf(s) ? static_cast<double>(s) : static_cast<double>(x[i]) * scale;
    entries.push_back({exact, std::isnan(s), exact == 0.0 && !std::signbit(s), i});
  }
  std::stable_sort(entries.begin(), entries.end(), [](const Entry& a, const Entry& c) {
    if (a.nan != c.nan) {
      return c.nan;
    }
    if (a.nan) {
      return false;
    }
    if (a.key != c.key) {
      return a.key > c.key;
    }
    return a.positive_zero && !c.positive_zero;
  });
  std::vector<uint32_t> order;
  for (const Entry& entry : entries) {
    order.push_back(entry.index);
  }
  return order;
}

// Two values whose products with the scale round to one FP32 word but differ
// in their rounding error, the larger exact product first. Two neighbours
// share a product word only when the product's significand is smaller than
// theirs, so they are taken just below 2.
std::vector<float> same_word_products(float scale) {
  for (uint32_t k = 1; k < 4096; ++k) {
    const float high = 2.0f - std::ldexp(static_cast<float>(k), -23);
    const float low  = std::nextafter(high, 0.0f);
    if (float_bits(high * scale) == float_bits(low * scale)) {
      return {high, low};
    }
  }
  return {};
}

void test_vector_topk_ranks(Bench& b) {
  b.model.vector_built = true;
  std::mt19937_64                       random(0x6800);
  std::uniform_real_distribution<float> value(-3.0f, 3.0f);
  const float                           scale = 0.3f;
  const std::vector<float>              close = same_word_products(scale);
  b.sb.check(close.size() == 2, "two values with one product word found");

  std::vector<std::vector<float>> rows;
  std::vector<uint32_t>           lengths;
  auto add = [&](std::vector<float> row, uint32_t length = 64) {
    row.resize(64, -kInfinity);
    rows.push_back(row);
    lengths.push_back(length);
  };
  std::vector<float> row(64);

  // random, 64 experts
  for (float& entry : row) {
    entry = value(random);
  }
  add(row);
  // ties between equal words go to the lower index
  row.assign(64, 0.5f);
  row[7] = row[3] = row[40] = row[63] = 2.0f;
  add(row);
  // +0 above -0, and -0 above every negative
  row.assign(64, -1.0f);
  row[10] = -0.0f;
  row[20] = 0.0f;
  row[30] = -0.0f;
  add(row);
  // equal words ranked by their residual, placed against index order
  row.assign(64, -2.0f);
  if (close.size() == 2) {
    row[50] = close[0];
    row[2]  = close[1];
  }
  add(row);
  // masked experts, fewer ranked than K
  row.assign(64, -kInfinity);
  row[9]  = 1.0f;
  row[33] = 1.5f;
  add(row);
  // every expert masked
  row.assign(64, -kInfinity);
  add(row);
  // LEN below the ranked count, and above COLS
  for (float& entry : row) {
    entry = value(random);
  }
  add(row, 3);
  add(row, 1000);
  // +inf experts tie at weight 1 / count
  row.assign(64, 1.0f);
  row[5] = row[6] = kInfinity;
  add(row);
  // a NaN below every number, weights NaN
  for (float& entry : row) {
    entry = value(random);
  }
  row[17] = kNotANumber;
  row[18] = -kInfinity;
  add(row);

  uint64_t tag = 0x6800;
  for (bool all : {false, true}) {
    for (uint32_t k : {8u, 3u, 1u}) {
      VecData data;
      for (const auto& entries : rows) {
        data.x.push_back(fp32_row(entries));
      }
      data.lengths    = lengths;
      VectorBody body = edge_body(VecOp::kTopk, static_cast<uint32_t>(rows.size()), 64);
      body.scale      = scale;
      body.topk_k     = k;
      body.topk_all   = all;
      body.len_en     = true;
      const VectorBody placed = run_one(b, body, data, tag++);

      for (uint32_t r = 0; r < rows.size(); ++r) {
        const uint32_t              n     = std::min<uint32_t>(lengths[r], 64);
        const std::vector<uint32_t> order = exact_ranking(rows[r], n, scale);
        const uint32_t              kept  = std::min<uint32_t>(k, static_cast<uint32_t>(order.size()));
        const std::string           where = "TOPK_K " + std::to_string(k) + (all ? " all" : "") + " row " +
                                  std::to_string(r);
        for (uint32_t rank = 0; rank < kept; ++rank) {
          expect_word(b, model_word(b, placed, r, 2 * rank), order[rank], where + " rank " + std::to_string(rank));
        }
        expect_empty_ranks(b, placed, r, kept, where);
        if (kept == 0 || r == 9) {
          continue;
        }
        // weights against float64, renormalized or over all experts
        double top = -std::numeric_limits<double>::infinity();
        for (uint32_t i : order) {
          top = std::max(top, static_cast<double>(rows[r][i]) * scale);
        }
        double total = 0.0;
        for (uint32_t j = 0; j < (all ? n : kept); ++j) {
          const uint32_t i = all ? j : order[j];
          const double   p = static_cast<double>(rows[r][i]) * scale;
          total += std::isinf(top) ? (p == top ? 1.0 : 0.0) : std::exp(p - top);
        }
        for (uint32_t rank = 0; rank < kept; ++rank) {
          const double p    = static_cast<double>(rows[r][order[rank]]) * scale;
          const double want = (std::isinf(top) ? (p == top ? 1.0 : 0.0) : std::exp(p - top)) / total;
          const double got  = model_value(b, placed, r, 2 * rank + 1);
          model_check(b, std::fabs(got - want) <= std::ldexp(want, -14) + 1e-30,
                     "model weight " + where + " rank " + std::to_string(rank) + " " + std::to_string(got) +
                         " against float64 " + std::to_string(want));
        }
      }
      for (uint32_t rank = 0; rank < k; ++rank) {
        model_check(b, std::isnan(model_value(b, placed, 9, 2 * rank + 1)), "a NaN logit makes every weight NaN");
      }
    }
  }
}

// ============================================================================
// LAYERNORM mean and ROTARY cancellation
// ============================================================================

// The row of section 9.2.5, with the ones' outputs held to 1 BF16 ulp of
// float64. A plain FP32 mean is first shown to miss that, so the case can
// tell the two apart.
void test_vector_layernorm_mean(Bench& b) {
  b.model.vector_built = true;
  std::vector<float> row(5120, 1.0f);
  row[1000] = 1.0f + std::ldexp(1.0f, -7);
  row[4000] = 1.0f - std::ldexp(1.0f, -8);
  double sum = 0.0;
  for (float entry : row) {
    sum += entry;
  }
  const double mean  = sum / 5120.0;
  double       power = 0.0;
  for (float entry : row) {
    power += (entry - mean) * (entry - mean);
  }
  const float  eps   = std::ldexp(1.0f, -60);
  const double gain  = 1.0 / std::sqrt(power / 5120.0 + eps);
  const double want  = (1.0 - mean) * gain;
  const float  plain = static_cast<float>(static_cast<float>(sum) / 5120.0f);
  const double naive = (1.0 - static_cast<double>(plain)) * gain;
  b.sb.check(std::fabs(naive - want) > 8 * std::ldexp(std::fabs(want), -8),
             "a plain FP32 mean is more than 8 BF16 ulp off for the ones");

  VecData data;
  data.x = {fp32_row(row)};
  data.gain.assign(5120, 1.0f);
  data.bias.assign(5120, 0.0f);
  for (VecFmt out : {VecFmt::kFp32, VecFmt::kBf16}) {
    VectorBody body = edge_body(VecOp::kLayerNorm, 1, 5120, out);
    body.eps        = eps;
    const VectorBody placed = run_one(b, body, data, out == VecFmt::kFp32 ? 0x6900 : 0x6901);
    unsigned         wrong  = 0;
    for (uint32_t i = 0; i < 5120; ++i) {
      if (i == 1000 || i == 4000) {
        continue;
      }
      const float got = out == VecFmt::kFp32 ? model_value(b, placed, 0, i)
                                             : bits_float(static_cast<uint32_t>(model_half(b, placed, 0, i)) << 16);
      wrong += std::fabs(got - want) > std::ldexp(std::fabs(want), -8) ? 1 : 0;
    }
    model_check(b, wrong == 0, "model LAYERNORM: " + std::to_string(wrong) + " outputs of the ones beyond 1 BF16 ulp of " +
                               std::to_string(want));
  }
}

double fp32_ulp(double value) {
  const float magnitude = static_cast<float>(std::fabs(value));
  if (magnitude == 0.0f) {
    return std::ldexp(1.0, -149);
  }
  return std::nextafter(magnitude, kInfinity) - magnitude;
}

// Products that cancel exactly or nearly, against float64 to two FP32 ulp,
// with head dimensions that are not multiples of 32.
void test_vector_rotary_cancel(Bench& b) {
  b.model.vector_built = true;
  std::mt19937_64                       random(0x6A00);
  std::uniform_real_distribution<float> angle(0.0f, 6.28f);
  std::uniform_real_distribution<float> value(-2.0f, 2.0f);
  uint64_t                              tag = 0x6A00;
  for (uint32_t head_dim : {6u, 24u, 40u, 250u}) {
    const uint32_t half  = head_dim / 2;
    const uint32_t heads = std::max<uint32_t>(3, 600 / head_dim);
    const uint32_t cols  = head_dim * heads;
    std::vector<float> table;
    for (uint32_t p = 0; p < 3; ++p) {
      std::vector<float> cosines(half);
      std::vector<float> sines(half);
      for (uint32_t j = 0; j < half; ++j) {
        const float turn = angle(random);
        cosines[j]       = std::cos(turn);
        sines[j]         = std::sin(turn);
      }
      table.insert(table.end(), cosines.begin(), cosines.end());
      table.insert(table.end(), sines.begin(), sines.end());
    }
    VecData data;
    data.table      = table;
    data.table_rows = 3;
    data.positions  = {0, 2, 1};
    for (uint32_t r = 0; r < 3; ++r) {
      const float*       cosine = &table[data.positions[r] * head_dim];
      std::vector<float> x(cols);
      for (uint32_t h = 0; h < heads; ++h) {
        for (uint32_t j = 0; j < half; ++j) {
          float a = value(random);
          float c = value(random);
          // a c_j = b s_j exactly with a = s_j and b = c_j, nearly with a
          // nudged b = a c_j / s_j
          if (h % 3 == 0) {
            a = cosine[half + j];
            c = cosine[j];
          } else if (h % 3 == 1 && cosine[half + j] != 0.0f) {
            c = std::nextafter(a * cosine[j] / cosine[half + j], kInfinity);
          }
          x[h * head_dim + j]        = a;
          x[h * head_dim + j + half] = c;
        }
      }
      data.x.push_back(fp32_row(x));
    }
    VectorBody body = edge_body(VecOp::kRotary, 3, cols);
    body.head_dim   = head_dim;
    const VectorBody placed = run_one(b, body, data, tag++);

    unsigned wrong = 0;
    for (uint32_t r = 0; r < 3; ++r) {
      const float* cosine = &table[data.positions[r] * head_dim];
      for (uint32_t h = 0; h < heads; ++h) {
        for (uint32_t j = 0; j < half; ++j) {
          const double a     = bits_float(data.x[r][h * head_dim + j]);
          const double c     = bits_float(data.x[r][h * head_dim + j + half]);
          const double first = std::fma(a, cosine[j], -(c * cosine[half + j]));
          const double other = std::fma(c, cosine[j], a * cosine[half + j]);
          const double got0  = model_value(b, placed, r, h * head_dim + j);
          const double got1  = model_value(b, placed, r, h * head_dim + j + half);
          wrong += std::fabs(got0 - first) > 2 * fp32_ulp(first) ? 1 : 0;
          wrong += std::fabs(got1 - other) > 2 * fp32_ulp(other) ? 1 : 0;
        }
      }
    }
    model_check(b, wrong == 0, "model ROTARY, HEAD_DIM " + std::to_string(head_dim) + ": " + std::to_string(wrong) +
                               " outputs beyond two FP32 ulp of float64");
  }
}

// ============================================================================
// Reduction order
// ============================================================================

// The fixed order of section 9.2.3, written here from its text: element i to
// partial i mod 128 in increasing i, then seven levels that combine partial
// p with partial p + w.
float spec_tree(const std::vector<float>& values, bool squares) {
  std::vector<float> part(128, 0.0f);
  for (size_t i = 0; i < values.size(); ++i) {
    part[i % 128] = squares ? std::fmaf(values[i], values[i], part[i % 128]) : part[i % 128] + values[i];
  }
  for (unsigned width = 64; width >= 1; width /= 2) {
    for (unsigned p = 0; p < width; ++p) {
      part[p] = part[p] + part[p + width];
    }
  }
  return part[0];
}

// Rows whose sums depend on the order: one large element among many small
// ones, so that a sum in any other order rounds differently. RMSNORM and
// SOFTMAX results of the model against the order above, with EXP, EXPW,
// RECIP, RSQRT and the wide product of the model, which are checked bit for
// bit on their own.
void test_vector_reduction_order(Bench& b) {
  b.model.vector_built = true;
  std::mt19937_64                       random(0x6A80);
  std::uniform_real_distribution<float> small(0.75f, 1.25f);
  constexpr uint32_t                    kCols = 1000;
  std::vector<std::vector<float>>       rows(3, std::vector<float>(kCols));
  for (uint32_t r = 0; r < 3; ++r) {
    for (float& value : rows[r]) {
      value = small(random);
    }
    rows[r][r * 37]      = 4096.0f + static_cast<float>(r);
    rows[r][kCols - 1 - r] = 3000.0f;
  }
  float sequential = 0.0f;
  for (float value : rows[0]) {
    sequential = std::fmaf(value, value, sequential);
  }
  b.sb.check(sequential != spec_tree(rows[0], true), "the RMSNORM rows are sensitive to the order");

  VecData data;
  for (const auto& row : rows) {
    data.x.push_back(fp32_row(row));
  }
  data.gain.assign(kCols, 1.0f);
  VectorBody norm = edge_body(VecOp::kRmsNorm, 3, kCols);
  norm.eps        = 1e-6f;
  const VectorBody normed = run_one(b, norm, data, 0x6A80);
  unsigned         wrong  = 0;
  for (uint32_t r = 0; r < 3; ++r) {
    const float v = std::fmaf(spec_tree(rows[r], true), vec_recip(static_cast<float>(kCols)), 1e-6f);
    const float g = vec_rsqrt(v);
    for (uint32_t i = 0; i < kCols; ++i) {
      const double wide = vec_mul_wide(vec_mul_wide(rows[r][i], g), 1.0f);
      wrong += model_word(b, normed, r, i) != float_bits(static_cast<float>(wide)) ? 1 : 0;
    }
  }
  model_check(b, wrong == 0, "model RMSNORM: " + std::to_string(wrong) + " outputs differ from the specified order");

  // SOFTMAX at SCALE 1, where d_i = x_i - m exactly, with e_i near 1 and
  // near 2^-24
  VecData soft;
  std::vector<std::vector<float>> logits(2, std::vector<float>(kCols));
  for (uint32_t r = 0; r < 2; ++r) {
    for (uint32_t i = 0; i < kCols; ++i) {
      logits[r][i] = (i % 7 == 0) ? -small(random) * 0.01f : -16.0f - small(random);
    }
    soft.x.push_back(fp32_row(logits[r]));
  }
  VectorBody body = edge_body(VecOp::kSoftmax, 2, kCols);
  const VectorBody placed = run_one(b, body, soft, 0x6A81);
  wrong = 0;
  for (uint32_t r = 0; r < 2; ++r) {
    const float        top = *std::max_element(logits[r].begin(), logits[r].end());
    std::vector<float> e(kCols);
    for (uint32_t i = 0; i < kCols; ++i) {
      e[i] = vec_exp(logits[r][i] - top);
    }
    const float inverse = vec_recip(spec_tree(e, false));
    for (uint32_t i = 0; i < kCols; ++i) {
      const double wide = vec_mul_wide(vec_exp_wide(logits[r][i] - top), inverse);
      wrong += model_word(b, placed, r, i) != float_bits(static_cast<float>(wide)) ? 1 : 0;
    }
  }
  model_check(b, wrong == 0, "model SOFTMAX: " + std::to_string(wrong) + " outputs differ from the specified order");
}

// ============================================================================
// KV cache entries
// ============================================================================

// ROTARY on PU 0, or REQUANT on every PU with a valid length of 90 on odd
// tokens, of one K or V row into an MQA panel whose every byte holds a random
// value first. Only the entry's bytes may change, which the byte comparison
// and the stray-write check see, and the entry must hold what the same
// command writes as a plain row. The column entry adds 64 cycles to the
// bound.
void kv_entry(Bench& b, uint32_t layout, uint64_t tag) {
  b.model.vector_built = true;
  constexpr uint32_t kPanel = 2048;
  std::mt19937_64    random(tag);
  const uint64_t     cache = b.sb.allocate(3 * 4096 + kPanel * 4);
  std::vector<uint8_t> noise(3 * 4096 + kPanel * 4);
  for (uint8_t& byte : noise) {
    byte = static_cast<uint8_t>(random());
  }
  const uint16_t every = all_pus(b.model.config());
  for (unsigned pu = 0; pu < b.model.config().num_pu; ++pu) {
    preload(b, pu, cache, noise);
  }

  const uint32_t tokens[] = {0, 5, 31, 33, 63};
  for (VecOp op : {VecOp::kRotary, VecOp::kRequant}) {
    for (uint32_t t : tokens) {
      VectorBody body = edge_body(op, 1, 128, VecFmt::kFp8);
      body.y_layout   = layout;
      if (op == VecOp::kRotary) {
        body.head_dim  = t % 2 == 0 ? 128 : 64;
        body.out_scale = 16.0f;
      } else {
        body.scale  = 24.0f;
        body.len_en = t % 2 == 1;
      }
      VecData data;
      data.lengths    = {90};
      data.keep_scale = true;
      data.table_rows = 4;
      data.positions  = {t % 4};
      if (layout == kVecLayoutColumn) {
        data.y_addr = cache + 4096 * (t / 32) + t % 32;
      } else {
        data.y_addr   = cache + 32ull * t;
        data.y_stride = kPanel;
      }
      if (b.sb.hung) {
        return;
      }
      const uint64_t before = b.hw.strobed_bytes[0];
      const uint16_t mask   = op == VecOp::kRequant ? every : 1;
      const CmdSlot  slot   = vector_command(b, body, mask, tag++, data);
      const VectorBody placed = vector_decode(slot.words.data());
      b.sb.check(placed.y_layout == layout, "Y_LAYOUT encoded in the slot");
      b.single(slot);

      // the same command as a plain row, on a copy of the model's memory
      SparseMemory scratch(5);
      for (uint64_t address : {placed.x_addr, placed.p_addr, placed.aux_addr, placed.len_addr}) {
        if (address != 0) {
          scratch.write_block(address, b.model.hbm[0].read_block(address, 4 * 4 * 128));
        }
      }
      VectorBody rows = placed;
      rows.y_layout   = kVecLayoutRows;
      rows.y_addr     = 0x7E000000ull;
      rows.y_stride   = 128;
      vector_execute(rows, scratch);
      unsigned wrong = 0;
      for (uint32_t i = 0; i < 128; ++i) {
        const uint64_t spec_address = layout == kVecLayoutColumn
                                          ? placed.y_addr + 32ull * i
                                          : placed.y_addr + uint64_t{kPanel} * (i / 32) + i % 32;
        wrong += b.model.hbm[0].read(spec_address) != scratch.read(rows.y_addr + i) ? 1 : 0;
      }
      model_check(b, wrong == 0, "model entry of token " + std::to_string(t) + ": " + std::to_string(wrong) +
                                 " bytes differ from the row layout");
      b.sb.check(b.hw.strobed_bytes[0] - before <= 128,
                 "the entry of token " + std::to_string(t) + " strobed " +
                     std::to_string(b.hw.strobed_bytes[0] - before) + " bytes");
      if (layout == kVecLayoutColumn) {
        b.sb.check(vector_bound(placed, 150, 60) == vector_bound(rows, 150, 60) + 64, "column entry bound term");
      }
    }
  }
}

void test_vector_kv_entry_column(Bench& b) {
  kv_entry(b, kVecLayoutColumn, 0x6B00);
}

void test_vector_kv_entry_pieces(Bench& b) {
  kv_entry(b, kVecLayoutPieces, 0x6B80);
}

// ============================================================================
// Edge cases of section 9.2.6, one test per row of its table
// ============================================================================

// Fully masked rows (n = 0), row operators. SOFTMAX_BLOCK states with a
// finite, a NaN and a -inf running maximum.
void test_vector_edge_masked_row(Bench& b) {
  b.model.vector_built = true;
  VecData data;
  data.x       = {fp32_row({1.0f, 2.0f, 3.0f, 4.0f, 5.0f}), fp32_row({-1.0f, 0.5f, 3.0f, 4.0f, 5.0f}),
                  fp32_row({2.0f, 2.0f, 3.0f, 4.0f, kNotANumber})};
  data.lengths = {0, 0, 0};
  data.state   = {2.0f, 3.0f, 0.25f, std::ldexp(1.0f, -30), kNotANumber, 1.0f, 0.5f, 0.0f, -kInfinity, 7.0f, 0.0f, 0.0f};
  uint64_t tag = 0x6C00;
  for (VecOp op : {VecOp::kSoftmax, VecOp::kSoftmaxBlock, VecOp::kRmsNorm, VecOp::kLayerNorm, VecOp::kTopk}) {
    VectorBody body = edge_body(op, 3, 5, op == VecOp::kTopk ? VecFmt::kFp32 : VecFmt::kBf16);
    body.len_en     = true;
    body.topk_k     = op == VecOp::kTopk ? 4 : 0;
    const VectorBody placed = run_one(b, body, data, tag++);
    for (uint32_t r = 0; r < 3; ++r) {
      if (op == VecOp::kTopk) {
        expect_empty_ranks(b, placed, r, 0, "masked TOPK row " + std::to_string(r));
      } else {
        expect_zero_row(b, placed, r, "masked row " + std::to_string(r));
      }
    }
    if (op == VecOp::kSoftmaxBlock) {
      const auto finite = model_state(b, placed, 0);
      const auto nan    = model_state(b, placed, 1);
      const auto empty  = model_state(b, placed, 2);
      expect_word(b, finite[0], float_bits(2.0f), "masked state m");
      expect_word(b, finite[1], float_bits(3.0f), "masked state l");
      expect_word(b, finite[2], float_bits(1.0f), "masked state alpha");
      expect_word(b, finite[3], float_bits(std::ldexp(1.0f, -30)), "masked state r");
      for (unsigned k = 0; k < 4; ++k) {
        expect_word(b, nan[k], kFp32CanonicalNan, "masked state after NaN, word " + std::to_string(k));
      }
      expect_word(b, empty[0], float_bits(-kInfinity), "masked state after -inf, m");
      expect_word(b, empty[1], float_bits(7.0f), "masked state after -inf, l");
      expect_word(b, empty[2], float_bits(1.0f), "masked state after -inf, alpha");
      expect_word(b, empty[3], 0, "masked state after -inf, r");
    }
  }
}

// Fully masked rows of the element-wise operators: every element +0.
void test_vector_edge_masked_elementwise(Bench& b) {
  b.model.vector_built = true;
  VecData data;
  data.lengths = {0, 0};
  uint64_t tag = 0x6C40;
  for (VecOp op : {VecOp::kSilu, VecOp::kGelu, VecOp::kDequant, VecOp::kRequant, VecOp::kAdd, VecOp::kMul}) {
    for (VecFmt out : {VecFmt::kFp32, VecFmt::kInt8}) {
      VectorBody body = edge_body(op, 2, 70, op == VecOp::kRequant ? VecFmt::kFp8 : out);
      body.len_en     = true;
      body.act        = op == VecOp::kMul ? VecAct::kGelu : VecAct::kNone;
      const VectorBody placed = run_one(b, body, data, tag++);
      expect_zero_row(b, placed, 0, "masked element-wise row 0");
      expect_zero_row(b, placed, 1, "masked element-wise row 1");
    }
  }
}

// Logits all -inf in SOFTMAX and TOPK give a masked row.
void test_vector_edge_all_minus_inf(Bench& b) {
  b.model.vector_built = true;
  VecData data;
  data.x = {repeat_row(-kInfinity, 24), repeat_row(-3.4e38f, 24)};
  uint64_t tag = 0x6C80;
  VectorBody soft = edge_body(VecOp::kSoftmax, 2, 24);
  soft.scale      = 4.0f;
  const VectorBody placed = run_one(b, soft, data, tag++);
  expect_zero_row(b, placed, 0, "SOFTMAX of -inf logits");
  expect_zero_row(b, placed, 1, "SOFTMAX of logits that scale to -inf");
  VectorBody top = edge_body(VecOp::kTopk, 2, 24);
  top.scale      = 4.0f;
  top.topk_k     = 8;
  const VectorBody ranked = run_one(b, top, data, tag++);
  expect_empty_ranks(b, ranked, 0, 0, "TOPK of -inf logits");
  expect_empty_ranks(b, ranked, 1, 0, "TOPK of logits that scale to -inf");
}

// Masked experts take no rank, and the ranks past the last ranked expert hold
// 0xFFFFFFFF.
void test_vector_edge_masked_expert(Bench& b) {
  b.model.vector_built = true;
  VecData data;
  std::vector<float> row(40, -kInfinity);
  row[3]  = 0.5f;
  row[39] = 0.25f;
  row[20] = -1.0f;
  data.x  = {fp32_row(row)};
  for (bool all : {false, true}) {
    VectorBody top = edge_body(VecOp::kTopk, 1, 40);
    top.topk_k     = 6;
    top.topk_all   = all;
    const VectorBody placed = run_one(b, top, data, 0x6CC0 + all);
    expect_word(b, model_word(b, placed, 0, 0), 3, "rank 0 index");
    expect_word(b, model_word(b, placed, 0, 2), 39, "rank 1 index");
    expect_word(b, model_word(b, placed, 0, 4), 20, "rank 2 index");
    expect_empty_ranks(b, placed, 0, 3, "masked experts");
  }
}

// One valid element: SOFTMAX 1.0, TOPK weight 1.0, LAYERNORM B[0] and RMSNORM
// (x (x) RSQRT((x (x) x) (+) EPS)) (x) P[0].
void test_vector_edge_one_valid(Bench& b) {
  b.model.vector_built = true;
  const float x0 = -37.5f;
  VecData     data;
  data.x       = {fp32_row({x0, 9.0f, 1e30f, -2.0f}), fp32_row({3e-20f, kNotANumber, 1.0f, 1.0f})};
  data.lengths = {1, 1};
  data.gain    = {0.75f, 2.0f, 2.0f, 2.0f};
  data.bias    = {-0.125f, 1.0f, 1.0f, 1.0f};
  uint64_t tag = 0x6D00;
  for (VecOp op : {VecOp::kSoftmax, VecOp::kTopk, VecOp::kLayerNorm, VecOp::kRmsNorm}) {
    VectorBody body = edge_body(op, 2, 4);
    body.len_en     = true;
    body.topk_k     = op == VecOp::kTopk ? 2 : 0;
    body.eps        = op == VecOp::kRmsNorm || op == VecOp::kLayerNorm ? 1e-3f : 0.0f;
    body.scale      = op == VecOp::kSoftmax || op == VecOp::kTopk ? 1.0f : 0.0f;
    const VectorBody placed = run_one(b, body, data, tag++);
    for (uint32_t r = 0; r < 2; ++r) {
      const float x = bits_float(data.x[r][0]);
      uint32_t    want;
      switch (op) {
        case VecOp::kSoftmax: want = float_bits(1.0f); break;
        case VecOp::kTopk: want = 0; break;
        case VecOp::kLayerNorm: want = float_bits(-0.125f); break;
        default: {
          const float square = x * x;
          const float sum    = square + 1e-3f;
          want               = float_bits(static_cast<float>(vec_mul_wide(vec_mul_wide(x, vec_rsqrt(sum)), 0.75f)));
        }
      }
      expect_word(b, model_word(b, placed, r, 0), want, "one valid element, row " + std::to_string(r));
      if (op == VecOp::kTopk) {
        expect_word(b, model_word(b, placed, r, 1), float_bits(1.0f), "TOPK weight of one valid element");
        expect_empty_ranks(b, placed, r, 1, "one valid element");
      } else {
        for (uint32_t i = 1; i < 4; ++i) {
          expect_word(b, model_word(b, placed, r, i), 0, "element past the valid length");
        }
      }
    }
  }
}

// Large logits: the largest element gets d = 0, and a difference that
// overflows gives e = 0.
void test_vector_edge_large_logits(Bench& b) {
  b.model.vector_built = true;
  VecData data;
  data.x = {fp32_row({std::ldexp(1.0f, 32), std::ldexp(1.0f, 32) + 512.0f, -std::ldexp(1.0f, 40)}),
            fp32_row({3.4e38f, -3.4e38f, 3.4e38f}),
            fp32_row({1e38f, std::nextafter(1e38f, 0.0f), -1e38f}),
            fp32_row({-3e38f, -3.3e38f, -3.4e38f})};
  data.state = {3e38f, 1.0f, 0.0f, 0.0f, -kInfinity, 0.0f, 0.0f, 0.0f,
                1e38f, 2.0f, 0.0f, 1e30f, 3.4e38f, 1.0f, 0.0f, 0.0f};
  uint64_t tag = 0x6D40;
  VectorBody soft = edge_body(VecOp::kSoftmax, 4, 3);
  soft.scale      = 1.0f + std::ldexp(1.0f, -20);
  const VectorBody placed = run_one(b, soft, data, tag++);
  for (uint32_t r = 0; r < 4; ++r) {
    const std::vector<uint32_t> order = exact_ranking({bits_float(data.x[r][0]), bits_float(data.x[r][1]),
                                                       bits_float(data.x[r][2])},
                                                      3, soft.scale);
    const bool tie = r == 1;
    expect_word(b, model_word(b, placed, r, order[0]), float_bits(tie ? 0.5f : 1.0f),
                "largest logit of row " + std::to_string(r));
  }
  VectorBody top = edge_body(VecOp::kTopk, 4, 3);
  top.topk_k     = 3;
  top.scale      = soft.scale;
  run_one(b, top, data, tag++);
  VectorBody block = edge_body(VecOp::kSoftmaxBlock, 4, 3);
  block.scale      = soft.scale;
  run_one(b, block, data, tag++);
}

// A scaled logit beyond the FP32 range is infinite: (3e38, 2e38, 0) at SCALE
// 2 gives (0.5, 0.5, 0).
void test_vector_edge_scaled_overflow(Bench& b) {
  b.model.vector_built = true;
  VecData data;
  data.x = {fp32_row({3e38f, 2e38f, 0.0f}), fp32_row({-3e38f, 1.0f, -2e38f})};
  uint64_t   tag  = 0x6D80;
  VectorBody soft = edge_body(VecOp::kSoftmax, 2, 3);
  soft.scale      = 2.0f;
  const VectorBody placed = run_one(b, soft, data, tag++);
  expect_word(b, model_word(b, placed, 0, 0), float_bits(0.5f), "(3e38, 2e38, 0) at SCALE 2, element 0");
  expect_word(b, model_word(b, placed, 0, 1), float_bits(0.5f), "(3e38, 2e38, 0) at SCALE 2, element 1");
  expect_word(b, model_word(b, placed, 0, 2), 0, "(3e38, 2e38, 0) at SCALE 2, element 2");
  expect_word(b, model_word(b, placed, 1, 1), float_bits(1.0f), "the one finite logit among -inf products");
  VectorBody top = edge_body(VecOp::kTopk, 2, 3);
  top.scale      = 2.0f;
  top.topk_k     = 2;
  const VectorBody ranked = run_one(b, top, data, tag++);
  expect_word(b, model_word(b, ranked, 0, 0), 0, "TOPK rank 0 of the infinite pair");
  expect_word(b, model_word(b, ranked, 0, 1), float_bits(0.5f), "TOPK weight 0 of the infinite pair");
  expect_word(b, model_word(b, ranked, 0, 2), 1, "TOPK rank 1 of the infinite pair");
  expect_word(b, model_word(b, ranked, 0, 3), float_bits(0.5f), "TOPK weight 1 of the infinite pair");
  VectorBody block = edge_body(VecOp::kSoftmaxBlock, 2, 3);
  block.scale      = 2.0f;
  const VectorBody state = run_one(b, block, data, tag++);
  expect_word(b, model_state(b, state, 0)[0], float_bits(kInfinity), "SOFTMAX_BLOCK m of an infinite product");
}

// Every +inf logit gets d = 0 and every other element e = 0.
void test_vector_edge_logit_inf(Bench& b) {
  b.model.vector_built = true;
  VecData data;
  data.x = {fp32_row({kInfinity, 1.0f, kInfinity, -kInfinity, 3e38f}), fp32_row({5.0f, kInfinity, 1.0f, 2.0f, 3.0f})};
  uint64_t   tag  = 0x6DC0;
  VectorBody soft = edge_body(VecOp::kSoftmax, 2, 5);
  const VectorBody placed = run_one(b, soft, data, tag++);
  const float want[2][5] = {{0.5f, 0.0f, 0.5f, 0.0f, 0.0f}, {0.0f, 1.0f, 0.0f, 0.0f, 0.0f}};
  for (uint32_t r = 0; r < 2; ++r) {
    for (uint32_t i = 0; i < 5; ++i) {
      expect_word(b, model_word(b, placed, r, i), float_bits(want[r][i]),
                  "SOFTMAX with +inf, row " + std::to_string(r) + " element " + std::to_string(i));
    }
  }
  VectorBody block = edge_body(VecOp::kSoftmaxBlock, 2, 5);
  data.state       = {1.0f, 1.0f, 0.0f, 0.0f, kInfinity, 2.0f, 0.0f, 0.0f};
  const VectorBody stepped = run_one(b, block, data, tag++);
  expect_word(b, model_word(b, stepped, 0, 0), float_bits(1.0f), "SOFTMAX_BLOCK e of a +inf logit");
  expect_word(b, model_state(b, stepped, 0)[2], 0, "alpha when the maximum becomes +inf");
  expect_word(b, model_state(b, stepped, 1)[2], float_bits(1.0f), "alpha when the maximum stays +inf");
  expect_word(b, model_state(b, stepped, 1)[1], float_bits(3.0f), "l when the maximum stays +inf");
  VectorBody top = edge_body(VecOp::kTopk, 2, 5);
  top.topk_k     = 3;
  top.topk_all   = true;
  run_one(b, top, data, tag++);
}

// A NaN in a valid element: NaN in the whole row for the row operators, and
// none when the NaN lies past the valid length.
void test_vector_edge_nan_rows(Bench& b) {
  b.model.vector_built = true;
  VecData data;
  data.x       = {fp32_row({1.0f, kNotANumber, 2.0f, 3.0f}), fp32_row({1.0f, 2.0f, 3.0f, kNotANumber}),
                  fp32_row({kNotANumber, -kInfinity, -kInfinity, -kInfinity})};
  data.lengths = {4, 3, 4};
  data.state   = {1.0f, 1.0f, 0.0f, 0.0f, 1.0f, 1.0f, 0.0f, 0.0f, -kInfinity, 0.0f, 0.0f, 0.0f};
  uint64_t tag = 0x6E00;
  for (VecOp op : {VecOp::kSoftmax, VecOp::kSoftmaxBlock, VecOp::kRmsNorm, VecOp::kLayerNorm, VecOp::kTopk}) {
    VectorBody body = edge_body(op, 3, 4);
    body.len_en     = true;
    body.topk_k     = op == VecOp::kTopk ? 4 : 0;
    const VectorBody placed = run_one(b, body, data, tag++);
    for (uint32_t i = 0; i < 4; ++i) {
      const uint32_t word = model_word(b, placed, 0, op == VecOp::kTopk ? 2 * i + 1 : i);
      model_check(b, is_canonical_nan(word), "specification: NaN row element " + std::to_string(i) + " is " +
                                             hex_text(word));
      if (op != VecOp::kTopk && i < 3) {
        model_check(b, !std::isnan(model_value(b, placed, 1, i)), "a NaN past the valid length stays out of the row");
      }
    }
    if (op == VecOp::kTopk) {
      expect_word(b, model_word(b, placed, 0, 6), 1, "the NaN expert ranks last");
      expect_word(b, model_word(b, placed, 2, 0), 0, "a NaN expert still takes a rank");
      expect_empty_ranks(b, placed, 2, 1, "the other experts of the NaN row are masked");
    }
    if (op == VecOp::kSoftmaxBlock) {
      for (unsigned k = 0; k < 4; ++k) {
        expect_word(b, model_state(b, placed, 0)[k], kFp32CanonicalNan, "NaN state word " + std::to_string(k));
      }
    }
  }
}

// A NaN in an element-wise operator stays in its element.
void test_vector_edge_nan_elementwise(Bench& b) {
  b.model.vector_built = true;
  VecData data;
  data.x  = {fp32_row({1.0f, kNotANumber, -2.0f, bits_float(0xFF800001u)})};
  data.x2 = {fp32_row({kNotANumber, 1.0f, 0.5f, 2.0f})};
  uint64_t tag = 0x6E40;
  for (VecOp op : {VecOp::kSilu, VecOp::kGelu, VecOp::kDequant, VecOp::kAdd, VecOp::kMul}) {
    for (VecFmt out : {VecFmt::kFp32, VecFmt::kBf16}) {
      VectorBody body = edge_body(op, 1, 4, out);
      body.act        = op == VecOp::kMul ? VecAct::kGelu : VecAct::kNone;
      const VectorBody placed = run_one(b, body, data, tag++);
      for (uint32_t i = 0; i < 4; ++i) {
        const bool nan = i == 1 || i == 3 || (i == 0 && (op == VecOp::kAdd || op == VecOp::kMul));
        if (out == VecFmt::kFp32) {
          const uint32_t word = model_word(b, placed, 0, i);
          model_check(b, nan ? word == kFp32CanonicalNan : !std::isnan(bits_float(word)),
                     "specification: element " + std::to_string(i) + " is " + hex_text(word));
        } else {
          const uint16_t half = model_half(b, placed, 0, i);
          model_check(b, nan ? half == 0x7FC0 : (half & 0x7FFF) <= 0x7F80,
                     "specification: BF16 element " + std::to_string(i) + " is " + hex_text(half));
        }
      }
    }
  }
}

// An infinite element: LAYERNORM NaN in the whole row, RMSNORM NaN at the
// infinite element and P-signed zeros at the finite ones.
void test_vector_edge_norm_inf(Bench& b) {
  b.model.vector_built = true;
  VecData data;
  data.x    = {fp32_row({1.0f, kInfinity, -2.0f, 0.0f}), fp32_row({-kInfinity, 3.0f, -0.0f, 5.0f})};
  data.gain = {1.0f, 1.0f, 1.0f, -1.0f};
  data.bias = {0.5f, 0.5f, 0.5f, 0.5f};
  uint64_t   tag  = 0x6E80;
  VectorBody norm = edge_body(VecOp::kRmsNorm, 2, 4);
  const VectorBody placed = run_one(b, norm, data, tag++);
  const uint32_t rms_want[2][4] = {{0x00000000u, kFp32CanonicalNan, 0x80000000u, 0x80000000u},
                                   {kFp32CanonicalNan, 0x00000000u, 0x80000000u, 0x80000000u}};
  for (uint32_t r = 0; r < 2; ++r) {
    for (uint32_t i = 0; i < 4; ++i) {
      expect_word(b, model_word(b, placed, r, i), rms_want[r][i],
                  "RMSNORM with an infinite element, row " + std::to_string(r) + " element " + std::to_string(i));
    }
  }
  VectorBody layer = edge_body(VecOp::kLayerNorm, 2, 4);
  const VectorBody laid = run_one(b, layer, data, tag++);
  for (uint32_t r = 0; r < 2; ++r) {
    for (uint32_t i = 0; i < 4; ++i) {
      expect_word(b, model_word(b, laid, r, i), kFp32CanonicalNan, "LAYERNORM with an infinite element");
    }
  }
}

// A sum of squares above the FP32 range gives g = 0, so RMSNORM writes signed
// zeros and LAYERNORM writes B.
void test_vector_edge_squares_above(Bench& b) {
  b.model.vector_built = true;
  VecData data;
  std::vector<float> big(16);
  for (uint32_t i = 0; i < 16; ++i) {
    big[i] = (i % 2 == 0 ? 1.0f : -1.0f) * std::ldexp(1.0f + static_cast<float>(i) / 16.0f, 70);
  }
  data.x = {fp32_row(big)};
  data.gain.assign(16, 1.5f);
  data.bias.assign(16, 0.0f);
  for (uint32_t i = 0; i < 16; ++i) {
    data.bias[i] = static_cast<float>(i) - 4.0f;
  }
  VectorBody norm = edge_body(VecOp::kRmsNorm, 1, 16);
  const VectorBody placed = run_one(b, norm, data, 0x6EC0);
  for (uint32_t i = 0; i < 16; ++i) {
    expect_word(b, model_word(b, placed, 0, i), i % 2 == 0 ? 0u : 0x80000000u, "RMSNORM with squares above range");
  }
  std::vector<float> wide(16);
  for (uint32_t i = 0; i < 16; ++i) {
    wide[i] = (i % 2 == 0 ? 1.0f : -1.0f) * std::ldexp(1.0f, 100);
  }
  data.x = {fp32_row(wide)};
  VectorBody layer = edge_body(VecOp::kLayerNorm, 1, 16);
  const VectorBody laid = run_one(b, layer, data, 0x6EC1);
  for (uint32_t i = 0; i < 16; ++i) {
    const float bias = static_cast<float>(i) - 4.0f;
    expect_word(b, model_word(b, laid, 0, i), float_bits(bias == 0.0f ? 0.0f : bias),
                "LAYERNORM with squared deviations above range, element " + std::to_string(i));
  }
}

// Squares below the FP32 range round to +0: sixteen elements of 2^-76 with
// EPS 2^-149 give (x (x)w RSQRT(EPS)) (x)w P.
void test_vector_edge_squares_below(Bench& b) {
  b.model.vector_built = true;
  VecData data;
  data.x = {repeat_row(std::ldexp(1.0f, -76), 16), repeat_row(-std::ldexp(1.0f, -80), 16)};
  data.gain.assign(16, 0.625f);
  VectorBody norm = edge_body(VecOp::kRmsNorm, 2, 16);
  norm.eps        = bits_float(1);
  const VectorBody placed = run_one(b, norm, data, 0x6F00);
  for (uint32_t r = 0; r < 2; ++r) {
    const float x    = bits_float(data.x[r][0]);
    const float want = static_cast<float>(vec_mul_wide(vec_mul_wide(x, vec_rsqrt(bits_float(1))), 0.625f));
    for (uint32_t i = 0; i < 16; ++i) {
      expect_word(b, model_word(b, placed, r, i), float_bits(want), "RMSNORM with squares below range");
    }
  }
}

// Subnormal inputs and results are kept. EXP results below 2^-126 are
// rounded twice, and so is a subnormal SILU result, by the wide product and
// then to FP32.
void test_vector_edge_subnormal(Bench& b) {
  b.model.vector_built = true;
  VecData data;
  data.x  = {fp32_row({bits_float(1), bits_float(0x007FFFFFu), bits_float(0x80000001u), bits_float(0xC2CA469Bu), -100.0f,
                       -std::ldexp(1.0f, -120), 3.0f, -0.0f})};
  data.x2 = {fp32_row({bits_float(1), bits_float(0x00000003u), std::ldexp(1.0f, -20), 0.5f, -std::ldexp(1.0f, -126),
                       std::ldexp(1.0f, -10), std::ldexp(1.0f, -140), 1.0f})};
  uint64_t tag = 0x6F40;
  for (VecOp op : {VecOp::kSilu, VecOp::kGelu, VecOp::kAdd, VecOp::kMul, VecOp::kDequant}) {
    VectorBody body = edge_body(op, 1, 8);
    body.scale      = op == VecOp::kDequant ? std::ldexp(1.0f, -10) : 0.0f;
    const VectorBody placed = run_one(b, body, data, tag++);
    if (op == VecOp::kAdd) {
      expect_word(b, model_word(b, placed, 0, 0), 2, "sum of two smallest subnormals");
      expect_word(b, model_word(b, placed, 0, 1), 0x00800002u, "subnormal sum into the normal range");
    }
    if (op == VecOp::kSilu) {
      const float e = vec_exp(bits_float(0xC2CA469Bu));
      b.sb.check(e != 0.0f && e < std::ldexp(1.0f, -126), "EXP of 0xC2CA469B is subnormal");
      expect_word(b, model_word(b, placed, 0, 3), 0x8000035Du, "SILU of 0xC2CA469B");
    }
  }
}

// FP8 input codes 0x7E and 0xFE are +-448, 0x7F and 0xFF NaN and 0x80 -0.
void test_vector_edge_fp8_input(Bench& b) {
  b.model.vector_built = true;
  VecData data;
  data.x = {{0x7E, 0xFE, 0x7F, 0xFF, 0x80, 0x00, 0x01, 0x81}};
  VectorBody body = edge_body(VecOp::kDequant, 1, 8);
  body.in_fmt     = VecFmt::kFp8;
  const VectorBody placed = run_one(b, body, data, 0x6F80);
  const uint32_t want[] = {float_bits(448.0f), float_bits(-448.0f), kFp32CanonicalNan, kFp32CanonicalNan,
                           0x80000000u, 0, float_bits(std::ldexp(1.0f, -9)), float_bits(-std::ldexp(1.0f, -9))};
  for (uint32_t i = 0; i < 8; ++i) {
    expect_word(b, model_word(b, placed, 0, i), want[i], "FP8 input code " + hex_text(data.x[0][i]));
  }
  VectorBody added = edge_body(VecOp::kAdd, 1, 8);
  added.in_fmt     = VecFmt::kFp8;
  added.in2_fmt    = VecFmt::kFp8;
  data.x2          = data.x;
  run_one(b, added, data, 0x6F81);
}

// FP8 output at 448, past it and infinite gives 0x7E or 0xFE, in REQUANT and
// through OUT_SCALE.
void test_vector_edge_fp8_output(Bench& b) {
  b.model.vector_built = true;
  VecData data;
  data.x          = {fp32_row({448.0f, 449.0f, 464.0f, 464.5f, 480.0f, 1e30f, kInfinity, -kInfinity, kNotANumber,
                               -448.0f, -460.0f, -1e9f, 447.9f, 0.001f, -0.0f, 416.0f})};
  data.keep_scale = true;
  const uint8_t want[] = {0x7E, 0x7E, 0x7E, 0x7E, 0x7E, 0x7E, 0x7E, 0xFE, 0x7F, 0xFE, 0xFE, 0xFE};
  VectorBody quant = edge_body(VecOp::kRequant, 1, 16, VecFmt::kFp8);
  const VectorBody placed = run_one(b, quant, data, 0x6FC0);
  for (uint32_t i = 0; i < 12; ++i) {
    expect_word(b, model_byte(b, placed, 0, i), want[i], "REQUANT FP8 of element " + std::to_string(i));
  }
  VectorBody scaled = edge_body(VecOp::kDequant, 1, 16, VecFmt::kFp8);
  scaled.out_scale  = 1.0f;
  const VectorBody through = run_one(b, scaled, data, 0x6FC1);
  for (uint32_t i = 0; i < 12; ++i) {
    expect_word(b, model_byte(b, through, 0, i), want[i], "scaled FP8 of element " + std::to_string(i));
  }
  VectorBody act = edge_body(VecOp::kSilu, 1, 16, VecFmt::kFp8);
  act.out_scale  = 3.5f;
  run_one(b, act, data, 0x6FC2);
}

// INT8 output beyond -128 or 127 and infinities saturate, NaN gives 0.
void test_vector_edge_int8_output(Bench& b) {
  b.model.vector_built = true;
  VecData data;
  data.x          = {fp32_row({127.0f, 127.5f, 128.0f, 1e30f, kInfinity, -128.0f, -128.5f, -129.0f, -kInfinity,
                               kNotANumber, 126.5f, -0.5f, 0.5f, 1.5f, -2.5f, 3e38f})};
  data.keep_scale = true;
  const uint8_t want[] = {127, 127, 127, 127, 127, 0x80, 0x80, 0x80, 0x80, 0, 126, 0, 0, 2, 0xFE, 127};
  VectorBody quant = edge_body(VecOp::kRequant, 1, 16, VecFmt::kInt8);
  const VectorBody placed = run_one(b, quant, data, 0x7000);
  for (uint32_t i = 0; i < 16; ++i) {
    expect_word(b, model_byte(b, placed, 0, i), want[i], "REQUANT INT8 of element " + std::to_string(i));
  }
  VectorBody scaled = edge_body(VecOp::kAdd, 1, 16, VecFmt::kInt8);
  scaled.out_scale  = 1.0f;
  data.x2           = {repeat_row(0.0f, 16)};
  const VectorBody through = run_one(b, scaled, data, 0x7001);
  for (uint32_t i = 0; i < 16; ++i) {
    expect_word(b, model_byte(b, through, 0, i), want[i], "scaled INT8 of element " + std::to_string(i));
  }
}

// BF16 output of a finite wide result beyond the BF16 range saturates at 0x7F7F.
void test_vector_edge_bf16_overflow(Bench& b) {
  b.model.vector_built = true;
  VecData data;
  const float bf16_max = bits_float(0x7F7F0000u);
  const float halfway  = bits_float(0x7F7F8000u);
  data.x  = {fp32_row({3e38f, bf16_max, halfway, std::nextafter(halfway, 0.0f), -3e38f, 1e38f})};
  data.x2 = {fp32_row({3e38f, 0.0f, 0.0f, 0.0f, -3e38f, 1e38f})};
  VectorBody add = edge_body(VecOp::kAdd, 1, 6, VecFmt::kBf16);
  const VectorBody placed = run_one(b, add, data, 0x7040);
  const uint16_t want[] = {0x7F7F, 0x7F7F, 0x7F7F, 0x7F7F, 0xFF7F, 0x7F16};
  for (uint32_t i = 0; i < 5; ++i) {
    expect_word(b, model_half(b, placed, 0, i), want[i], "BF16 output of element " + std::to_string(i));
  }
  VectorBody gated = edge_body(VecOp::kMul, 1, 6, VecFmt::kBf16);
  gated.act        = VecAct::kSilu;
  run_one(b, gated, data, 0x7041);
}

// ============================================================================
// Activations below the FP32 range
// ============================================================================

// x sigma(t) in float64, the logistic form of the accuracy reference
double activation_reference(double x, VecAct act) {
  if (x == -std::numeric_limits<double>::infinity()) {
    return -0.0;
  }
  const double t     = act == VecAct::kGelu ? 2.0 * std::sqrt(2.0 / 3.14159265358979323846) * (x + 0.044715 * x * x * x)
                                            : x;
  const double sigma = t >= 0.0 ? 1.0 / (1.0 + std::exp(-t)) : std::exp(t) / (1.0 + std::exp(t));
  return x * sigma;
}

// A finite result at or past the overflow threshold of the output gives the
// largest finite value of the output, BF16 for BF16 and FP32 otherwise.
double saturated_reference(double value, VecFmt out) {
  const bool   bf16      = out == VecFmt::kBf16;
  const double threshold = std::ldexp(1.0, 128) - std::ldexp(1.0, bf16 ? 119 : 103);
  if (!std::isfinite(value) || std::fabs(value) < threshold) {
    return value;
  }
  return std::copysign(static_cast<double>(bits_float(bf16 ? 0x7F7F0000u : 0x7F7FFFFFu)), value);
}

// An infinite X2 with a finite nonzero x gives the infinity of the real
// product.
double product_reference(double x, double x2, double activation, VecFmt out) {
  const double inf = std::numeric_limits<double>::infinity();
  if (std::isinf(x2) && std::isfinite(x) && x != 0.0) {
    return std::signbit(x) != std::signbit(x2) ? -inf : inf;
  }
  return saturated_reference(activation * x2, out);
}

// 1 BF16 ulp at the float64 result, 2^-133 below the smallest normal value
double bf16_ulp_at(double value) {
  const double magnitude = std::fabs(value);
  if (magnitude < std::ldexp(1.0, -126)) {
    return std::ldexp(1.0, -133);
  }
  return std::ldexp(1.0, std::ilogb(magnitude) - 7);
}

bool within_two_ulp(double got, double want) {
  if (std::isnan(want)) {
    return std::isnan(got);
  }
  if (std::isinf(want)) {
    return got == want;
  }
  return std::isfinite(got) && std::fabs(got - want) <= 2.0 * bf16_ulp_at(want);
}

// MUL with ACT 1 and 2 and plain SILU and GELU on activations that are
// subnormal or below the FP32 range, at the clamps of EXP and EXPW, times
// large, tiny and infinite X2. The model's result must lie within 2 BF16 ulp
// of the float64 reference and the design must match the model byte for byte.
void test_vector_mul_act_underflow(Bench& b) {
  b.model.vector_built = true;
  const float top  = bits_float(0x7F7FFFFFu);
  const float huge = kInfinity;
  struct Pair {
    float x;
    float x2;
  };
  const Pair pairs[] = {
      // pairs of the edge-case table
      {-131.75f, top},
      {-13.0f, top},
      // a subnormal SILU rounded twice, -860 x 2^-149
      {bits_float(0xC2CA469Bu), std::ldexp(1.0f, 100)},

      // SiLU activations subnormal or below the FP32 range, the old clamp at -128, EXPW near -256
      {-90.0f, std::ldexp(1.0f, 90)},
      {-95.5f, 3e30f},
      {-100.0f, std::ldexp(1.0f, 120)},
      {-110.0f, 1e38f},
      {-127.5f, top},
      {-128.25f, top},
      {-150.0f, top},
      {-187.0f, top},
      {-200.0f, 3e38f},
      {-255.5f, top},
      {-256.0f, top},

      // GELU arguments z from about -84 to below -256
      {-9.0f, 1e30f},
      {-10.5f, std::ldexp(1.0f, 80)},
      {-11.5f, std::ldexp(1.0f, 110)},
      {-12.25f, top},
      {-14.8f, top},

      // products in the FP32 subnormal range
      {-2.0f, std::ldexp(1.0f, -140)},
      {0.75f, std::ldexp(1.0f, -147)},
      {-30.0f, std::ldexp(1.0f, -100)},

      // infinite X2, overflow and a result near the FP32 maximum
      {-1000.0f, huge},
      {-300.0f, -huge},
      {-131.75f, huge},
      {bits_float(1), huge},
      {0.0f, huge},
      {-kInfinity, huge},
      {kInfinity, -huge},
      {50.0f, top},
      {std::ldexp(1.0f, 64), std::ldexp(1.5f, 63)},
      {kNotANumber, 1.0f},
  };
  const uint32_t     cols = sizeof(pairs) / sizeof(pairs[0]);
  std::vector<float> x;
  std::vector<float> x2;
  for (const Pair& pair : pairs) {
    x.push_back(pair.x);
    x2.push_back(pair.x2);
  }
  VecData data;
  data.x  = {fp32_row(x)};
  data.x2 = {fp32_row(x2)};

  struct Run {
    VecOp  op;
    VecAct act;
  };
  const Run runs[] = {{VecOp::kMul, VecAct::kSilu}, {VecOp::kMul, VecAct::kGelu}, {VecOp::kSilu, VecAct::kNone},
                      {VecOp::kGelu, VecAct::kNone}};
  uint64_t tag = 0x7080;
  for (const Run& run : runs) {
    for (VecFmt out : {VecFmt::kFp32, VecFmt::kBf16}) {
      VectorBody body = edge_body(run.op, 1, cols, out);
      body.act        = run.act;
      const VectorBody placed = run_one(b, body, data, tag++);
      if (b.sb.hung) {
        return;
      }

      const bool   mul  = run.op == VecOp::kMul;
      const VecAct kind = mul ? run.act : (run.op == VecOp::kSilu ? VecAct::kSilu : VecAct::kGelu);
      const std::string name = std::string(mul ? "MUL ACT " : "") +
                               (kind == VecAct::kSilu ? (mul ? "1" : "SILU") : (mul ? "2" : "GELU")) +
                               (out == VecFmt::kFp32 ? " FP32" : " BF16");
      for (uint32_t i = 0; i < cols; ++i) {
        const double activation = activation_reference(x[i], kind);
        const double want = mul ? product_reference(x[i], x2[i], activation, out) : saturated_reference(activation, out);
        const uint32_t code = out == VecFmt::kFp32 ? model_word(b, placed, 0, i) : model_half(b, placed, 0, i);
        const double   got  = out == VecFmt::kFp32 ? bits_float(code) : bf16_decode(static_cast<uint16_t>(code));
        const bool     nan  = std::isnan(want);
        const bool     ok   = within_two_ulp(got, want) &&
                        (!nan || code == (out == VecFmt::kFp32 ? kFp32CanonicalNan : 0x7FC0u));
        char text[160];
        std::snprintf(text, sizeof(text), "%s of x = %a, x2 = %a is %a (%s), float64 gives %a", name.c_str(), x[i],
                      x2[i], got, hex_text(code).c_str(), want);
        model_check(b, ok, "accuracy: " + std::string(text));
      }
      if (run.op == VecOp::kSilu && out == VecFmt::kFp32) {
        expect_word(b, model_word(b, placed, 0, 2), 0x8000035Du, "SILU of 0xC2CA469B");
      }
    }
  }
}

// ============================================================================
// Wide results below the FP32 range
// ============================================================================

// One command of a case of gn_wide_cases.h on PU 0, against its bound
VectorBody run_wide(Bench& b, const WideCase& wide, uint64_t tag) {
  VectorBody body = edge_body(wide.op, static_cast<uint32_t>(wide.x.size()),
                              static_cast<uint32_t>(wide.x[0].size()), wide.out_fmt);
  body.act        = wide.act;
  body.chan_en    = wide.chan_en;
  body.eps        = wide.eps;
  body.scale      = wide.scale;
  body.out_scale  = wide.out_scale;
  VecData data;
  data.stride_gap = 0;
  data.keep_scale = true;
  data.gain       = wide.gain;
  for (const auto& row : wide.x) {
    data.x.push_back(fp32_row(row));
  }
  for (const auto& row : wide.x2) {
    data.x2.push_back(fp32_row(row));
  }
  return run_one(b, body, data, tag);
}

// RMSNORM of the row of the edge-case table and of rows whose products
// x_i (x)w g lie in the subnormal range with few significant bits, times
// P[i] of 2^100 to 2^127, to FP32 and BF16. Every model result within 2 BF16
// ulp of float64, and the table row exactly as its two wide products give
// it, with the model's RECIP and RSQRT.
void test_vector_rmsnorm_subnormal_products(Bench& b) {
  b.model.vector_built = true;
  uint64_t tag         = 0x7500;
  for (const WideCase& wide : wide_rmsnorm_cases()) {
    const VectorBody placed = run_wide(b, wide, tag++);
    if (b.sb.hung) {
      return;
    }

    // float64 accuracy
    const bool fp32 = wide.out_fmt == VecFmt::kFp32;
    for (uint32_t r = 0; r < placed.rows; ++r) {
      const std::vector<float>& x = wide.x[r];
      double squares = 0.0;
      for (float value : x) {
        squares += static_cast<double>(value) * value;
      }
      const double gain = 1.0 / std::sqrt(squares / x.size() + wide.eps);
      for (uint32_t i = 0; i < placed.cols; ++i) {
        const double   want = x[i] * gain * wide.gain[i];
        const uint32_t code = fp32 ? model_word(b, placed, r, i) : model_half(b, placed, r, i);
        const double   got  = fp32 ? bits_float(code) : bf16_decode(static_cast<uint16_t>(code));
        char text[160];
        std::snprintf(text, sizeof(text), "%s row %u element %u is %a (%s), float64 gives %a", wide.name.c_str(), r,
                      i, got, hex_text(code).c_str(), want);
        model_check(b, within_two_ulp(got, want), "accuracy: " + std::string(text));
      }
    }

    // x_i (x)w g = (i g rounded to 24 bits) x 2^-149, exact in FP32 after P[i] = 2^127
    if (fp32 && wide.name.rfind("table row", 0) == 0) {
      const float g = vec_rsqrt(std::fmaf(2.25f, vec_recip(16.0f), wide.eps));
      expect_word(b, model_word(b, placed, 0, 0), float_bits(static_cast<float>(1.5 * g)), "RMSNORM table row element 0");
      for (uint32_t i = 1; i < 16; ++i) {
        const float product = static_cast<float>(i * static_cast<double>(g));
        expect_word(b, model_word(b, placed, 0, i), float_bits(std::ldexp(product, -22)),
                    "RMSNORM table row element " + std::to_string(i));
      }
    }
  }
}

// FP8 and INT8 outputs of results in the FP32 subnormal range for RMSNORM,
// MUL with ACT 0 and 1, DEQUANT, SILU and SOFTMAX, at an OUT_SCALE of 2^100
// or more at which a rounding of y_w to FP32 before the scale would change
// at least one code.
void test_vector_wide_fp8_scale(Bench& b) {
  b.model.vector_built = true;
  uint64_t tag         = 0x7540;
  for (const WideCase& wide : wide_scale_cases()) {
    b.sb.check(wide.moved >= 0, wide.name + ": an OUT_SCALE of 2^100 or more moves a code");
    run_wide(b, wide, tag++);
    if (b.sb.hung) {
      return;
    }
  }
}

// ADD of terms near the FP32 maximum whose sum overflows FP32, to FP8 and
// INT8 at an OUT_SCALE that brings the sum back into range. Each model code is
// the encoding of the float64 sum times OUT_SCALE, and most are not the
// saturated code that an FP32 sum would give.
void test_vector_add_beyond_fp32(Bench& b) {
  b.model.vector_built = true;
  std::mt19937_64 random(0x7580);
  constexpr uint32_t kCols = 32;
  const float        largest = std::numeric_limits<float>::max();
  uint64_t           tag     = 0x7580;
  const struct {
    VecFmt fmt;
    float  out_scale;
  } outputs[] = {{VecFmt::kFp8, std::ldexp(1.0f, -121)}, {VecFmt::kInt8, std::ldexp(1.0f, -122)},
                 {VecFmt::kFp8, 0.5f}, {VecFmt::kInt8, -std::ldexp(1.0f, -123)}};
  for (const auto& output : outputs) {
    WideCase wide;
    wide.name      = "ADD beyond FP32";
    wide.op        = VecOp::kAdd;
    wide.out_fmt   = output.fmt;
    wide.out_scale = output.out_scale;
    wide.x.assign(1, std::vector<float>(kCols));
    wide.x2.assign(1, std::vector<float>(kCols));
    for (uint32_t i = 0; i < kCols; ++i) {
      const float sign = i % 8 == 7 ? -1.0f : 1.0f;
      wide.x[0][i]     = sign * std::ldexp(static_cast<float>(wide_uniform(random, 1.0, 1.99)), 127);
      wide.x2[0][i]    = sign * std::ldexp(static_cast<float>(wide_uniform(random, 1.0, 1.99)), 126 + (i % 2));
    }
    wide.x[0][0]  = largest;
    wide.x2[0][0] = largest;
    wide.x2[0][5] = -wide.x[0][5];
    const VectorBody placed = run_wide(b, wide, tag++);
    if (b.sb.hung) {
      return;
    }
    uint32_t unsaturated = 0;
    for (uint32_t i = 0; i < kCols; ++i) {
      const double   scaled = (static_cast<double>(wide.x[0][i]) + wide.x2[0][i]) * output.out_scale;
      const uint32_t want   = vec_encode_direct(static_cast<float>(scaled), output.fmt);
      const uint32_t code   = model_byte(b, placed, 0, i);
      const uint32_t top    = output.fmt == VecFmt::kFp8 ? 0x7Eu : 0x7Fu;
      unsaturated += (code & 0x7Fu) != top ? 1 : 0;
      model_check(b, code == want,
                  "ADD beyond FP32 element " + std::to_string(i) + " code " + hex_text(code) +
                      ", float64 sum times OUT_SCALE gives " + hex_text(want));
    }
    if (std::fabs(output.out_scale) < std::ldexp(1.0f, -100)) {
      b.sb.check(unsaturated > kCols / 2, "ADD beyond FP32: most codes are not saturated");
    }
  }
}

// ============================================================================
// ROTARY results beyond and below the FP32 range
// ============================================================================

// One command of a case of gn_wide_cases.h on PU 0, against its bound
VectorBody run_rotary(Bench& b, const RotaryCase& rotary, uint64_t tag) {
  VectorBody body = edge_body(VecOp::kRotary, static_cast<uint32_t>(rotary.x.size()),
                              static_cast<uint32_t>(rotary.x[0].size()), rotary.out_fmt);
  body.head_dim   = rotary.head_dim;
  body.out_scale  = rotary.out_scale;
  VecData data;
  data.stride_gap = 0;
  data.keep_scale = true;
  data.table      = rotary.table;
  data.table_rows = static_cast<uint32_t>(rotary.table.size() / rotary.head_dim);
  data.positions  = rotary.positions;
  for (const auto& row : rotary.x) {
    data.x.push_back(fp32_row(row));
  }
  return run_one(b, body, data, tag);
}

// Every element of a placed ROTARY command within 2 BF16 ulp of the float64
// a c_j - b s_j or b c_j + a s_j, times OUT_SCALE for FP8 and INT8, with the
// largest finite value for a result past the overflow threshold of the output. FP8 and
// INT8 are scored on the FP32 value q that the model writes for the same
// command, and each code must be the encoding of its q. Returns the q values
// (or FP32 results) by row.
std::vector<std::vector<double>> check_rotary(Bench& b, const RotaryCase& rotary, const VectorBody& placed) {
  const bool narrow = placed.out_fmt == VecFmt::kFp8 || placed.out_fmt == VecFmt::kInt8;

  // the model's q, four bytes per element away from Y
  SparseMemory scratch   = b.model.hbm[0];
  VectorBody   values    = placed;
  values.y_addr          = 0x7F000000ull;
  values.y_stride        = static_cast<uint32_t>(round_up(4ull * placed.cols, 64));
  if (narrow) {
    vector_execute(values, scratch, true);
  }

  std::vector<std::vector<double>> results(placed.rows, std::vector<double>(placed.cols));
  const uint32_t half  = rotary.head_dim / 2;
  unsigned       wrong = 0;
  std::string    first;
  for (uint32_t r = 0; r < placed.rows; ++r) {
    const float* table = &rotary.table[rotary.positions[r] * rotary.head_dim];
    for (uint32_t i = 0; i < placed.cols; ++i) {
      const uint32_t head  = i / rotary.head_dim * rotary.head_dim;
      const uint32_t j     = (i - head) % half;
      const double   lower = rotary.x[r][head + j];
      const double   upper = rotary.x[r][head + j + half];
      double want = i - head < half ? lower * table[j] - upper * table[half + j]
                                    : upper * table[j] + lower * table[half + j];
      if (narrow) {
        want *= placed.out_scale;
      }
      want = saturated_reference(want, placed.out_fmt);
      double   got  = 0.0;
      uint32_t code = 0;
      bool     ok   = true;
      if (narrow) {
        got  = bits_float(scratch.read_u32(values.y_addr + uint64_t{r} * values.y_stride + 4ull * i));
        code = model_byte(b, placed, r, i);
        ok   = code == vec_encode_direct(static_cast<float>(got), placed.out_fmt);
      } else if (placed.out_fmt == VecFmt::kFp32) {
        code = model_word(b, placed, r, i);
        got  = bits_float(code);
      } else {
        code = model_half(b, placed, r, i);
        got  = bf16_decode(static_cast<uint16_t>(code));
      }
      results[r][i] = got;
      if (!(ok && within_two_ulp(got, want))) {
        if (wrong++ == 0) {
          char text[160];
          std::snprintf(text, sizeof(text), ", first row %u element %u: %a (%s), float64 gives %a", r, i, got,
                        hex_text(code).c_str(), want);
          first = text;
        }
      }
    }
  }
  model_check(b, wrong == 0,
              "accuracy: " + rotary.name + " has " + std::to_string(wrong) + " elements beyond 2 BF16 ulp" + first);
  return results;
}

// The row of the edge-case table on PU 0 at read latency 40: FP8 at
// OUT_SCALE 2^-126, INT8 at 2^-123 and FP32. Element 16 is 0x48, 33 and
// 0x7F7FFFFF, and no upper element of heads 0 and 1 saturates in FP8 or INT8.
void test_vector_rotary_beyond_fp32(Bench& b) {
  b.model.vector_built = true;
  uint64_t tag         = 0x75B0;
  for (const RotaryCase& rotary : rotary_beyond_cases()) {
    const VectorBody placed = run_rotary(b, rotary, tag++);
    if (b.sb.hung) {
      return;
    }
    check_rotary(b, rotary, placed);
    if (rotary.out_fmt == VecFmt::kFp32) {
      expect_word(b, model_word(b, placed, 0, 16), 0x7F7FFFFFu, rotary.name + " element 16");
      continue;
    }
    const uint32_t stated = rotary.out_fmt == VecFmt::kFp8 ? 0x48u : 33u;
    expect_word(b, model_byte(b, placed, 0, 16), stated, rotary.name + " element 16");
    expect_word(b, model_byte(b, placed, 0, 48), stated, rotary.name + " element 48");
    unsigned saturated = 0;
    for (uint32_t head = 0; head < 64; head += 32) {
      for (uint32_t j = 16; j < 32; ++j) {
        saturated += (model_byte(b, placed, 0, head + j) & 0x7Fu) >= 0x7Eu ? 1 : 0;
      }
    }
    model_check(b, saturated == 0, rotary.name + ": " + std::to_string(saturated) + " upper elements saturate");
  }
}

// Rows whose products lie in the FP32 subnormal range, to FP8 and INT8 at
// the FP32 maximum of OUT_SCALE and at OUT_SCALEs of 2^100 or more that move
// a code, and rows beyond the FP32 range and in its subnormal range to
// FP32 and BF16. The worked operands give q = 0x347EFFFF at 0x7F7FFFFF.
// Products of a subnormal factor that nearly cancel against a normal
// product far below it go to FP32, FP8 at 2^50 and INT8 at 2^51.
void test_vector_rotary_subnormal_products(Bench& b) {
  b.model.vector_built = true;
  uint64_t tag         = 0x75C0;
  for (const RotaryCase& rotary : rotary_subnormal_cases()) {
    const bool moving = rotary.name.find("moved by row") != std::string::npos;
    if (moving) {
      b.sb.check(rotary.moved >= 0, rotary.name + ": an OUT_SCALE of 2^100 or more moves a code");
    }
    const VectorBody placed = run_rotary(b, rotary, tag++);
    if (b.sb.hung) {
      return;
    }
    const std::vector<std::vector<double>> results = check_rotary(b, rotary, placed);
    if (rotary.out_scale == bits_float(0x7F7FFFFFu)) {
      expect_word(b, float_bits(static_cast<float>(results[2][0])), 0x347EFFFFu, rotary.name + " q of row 2 element 0");
    }
    if (rotary.name.find("nearly cancel, FP32") != std::string::npos) {
      expect_word(b, model_word(b, placed, 0, 0), 0xA87FFFFEu, rotary.name + " row 0 element 0");
    }
  }
}

// ============================================================================
// Wide results next to an overflow threshold
// ============================================================================

// The inputs of the edge-case table row on one PU, 64 elements each, the odd
// elements of ADD and MUL negated. The model's q of FP8 and INT8 comes from
// its own output rounding, so its value is checked beside the codes.
void test_vector_wide_overflow_ties(Bench& b) {
  b.model.vector_built = true;
  constexpr uint32_t kCols = 64;
  uint64_t           tag   = 0x75E0;
  const float        one   = 1.0f;

  auto element_case = [&](const std::string& name, VecOp op, VecFmt out, float out_scale, uint32_t x, uint32_t x2) {
    WideCase wide;
    wide.name      = name;
    wide.op        = op;
    wide.out_fmt   = out;
    wide.out_scale = out_scale;
    wide.x.assign(1, std::vector<float>(kCols));
    wide.x2.assign(1, std::vector<float>(kCols));
    for (uint32_t i = 0; i < kCols; ++i) {
      const float sign = op == VecOp::kSilu || i % 2 == 0 ? 1.0f : -1.0f;
      wide.x[0][i]     = sign * bits_float(x);
      wide.x2[0][i]    = sign * bits_float(x2);
    }
    if (op == VecOp::kSilu) {
      wide.x2.clear();
    }
    return wide;
  };

  auto rotary_case = [&](const std::string& name, VecFmt out, float out_scale, uint32_t a, uint32_t b_value,
                         float cosine, float sine) {
    RotaryCase rotary;
    rotary.name      = name;
    rotary.out_fmt   = out;
    rotary.out_scale = out_scale;
    rotary.head_dim  = kCols;
    rotary.x.assign(1, std::vector<float>(kCols));
    for (uint32_t j = 0; j < kCols / 2; ++j) {
      rotary.x[0][j]            = bits_float(a);
      rotary.x[0][j + kCols / 2] = bits_float(b_value);
    }
    rotary.table.assign(kCols / 2, cosine);
    rotary.table.insert(rotary.table.end(), kCols / 2, sine);
    rotary.positions = {0};
    return rotary;
  };

  // BF16 ties at the threshold
  {
    const WideCase   add    = element_case("ADD BF16 tie", VecOp::kAdd, VecFmt::kBf16, 0.0f, 0x7F7F8000u, 0xF13CD620u);
    const VectorBody placed = run_wide(b, add, tag++);
    if (b.sb.hung) {
      return;
    }
    for (uint32_t i = 0; i < kCols; ++i) {
      expect_word(b, model_half(b, placed, 0, i), i % 2 == 0 ? 0x7F7Fu : 0xFF7Fu, add.name + " element " + std::to_string(i));
    }
  }
  {
    const RotaryCase rotary = rotary_case("ROTARY BF16 tie", VecFmt::kBf16, 0.0f, 0x7F7F8000u, 0x53800000u, one,
                                          bits_float(0x53800000u));
    const VectorBody placed = run_rotary(b, rotary, tag++);
    if (b.sb.hung) {
      return;
    }
    for (uint32_t i = 0; i < kCols / 2; ++i) {
      expect_word(b, model_half(b, placed, 0, i), 0x7F7Fu, rotary.name + " element " + std::to_string(i));
    }
  }

  // q at the FP32 threshold, FP8 and INT8
  for (VecFmt out : {VecFmt::kFp8, VecFmt::kInt8}) {
    const uint32_t    top    = out == VecFmt::kFp8 ? 0x7Eu : 0x7Fu;
    const std::string suffix = out == VecFmt::kFp8 ? " FP8" : " INT8";

    const float      rotary_scale = bits_float(0x61E12000u);
    const RotaryCase rotary       = rotary_case("ROTARY q threshold" + suffix, out, rotary_scale, 0x5D118E00u,
                                                0x49118E00u, one, one);
    const float      rotary_q     = vec_output_value(
        vec_dot_result(bits_float(0x5D118E00u), one, bits_float(0x49118E00u), one), out, rotary_scale);
    model_check(b, float_bits(rotary_q) == 0x7F7FFFFFu, rotary.name + ": q is " + hex_text(float_bits(rotary_q)));
    const VectorBody rotated = run_rotary(b, rotary, tag++);
    if (b.sb.hung) {
      return;
    }
    for (uint32_t i = 0; i < kCols / 2; ++i) {
      expect_word(b, model_byte(b, rotated, 0, i), top, rotary.name + " element " + std::to_string(i));
    }

    const float    add_scale = bits_float(0x449027C4u);
    const WideCase add       = element_case("ADD q threshold" + suffix, VecOp::kAdd, out, add_scale, 0x7A634F73u,
                                            0xEDA25BEEu);
    const float    add_q     = vec_output_value(vec_add_wide(bits_float(0x7A634F73u), bits_float(0xEDA25BEEu)), out,
                                                add_scale);
    model_check(b, float_bits(add_q) == 0x7F7FFFFFu, add.name + ": q is " + hex_text(float_bits(add_q)));
    const VectorBody added = run_wide(b, add, tag++);
    if (b.sb.hung) {
      return;
    }
    for (uint32_t i = 0; i < kCols; ++i) {
      const uint32_t want = i % 2 == 0 ? top : (out == VecFmt::kFp8 ? 0xFEu : 0x80u);
      expect_word(b, model_byte(b, added, 0, i), want, add.name + " element " + std::to_string(i));
    }
  }

  // v on the FP32 threshold, and the SiLU subnormal tie
  {
    WideCase gated = element_case("MUL ACT 1 FP32 threshold", VecOp::kMul, VecFmt::kFp32, 0.0f, 0x41F80000u,
                                  0x7D042108u);
    gated.act      = VecAct::kSilu;
    for (uint32_t i = 0; i < kCols; ++i) {
      gated.x[0][i] = 31.0f;
    }
    const VectorBody placed = run_wide(b, gated, tag++);
    if (b.sb.hung) {
      return;
    }
    for (uint32_t i = 0; i < kCols; ++i) {
      expect_word(b, model_word(b, placed, 0, i), i % 2 == 0 ? 0x7F7FFFFFu : 0xFF7FFFFFu,
                  gated.name + " element " + std::to_string(i));
    }
  }
  {
    const WideCase   silu   = element_case("SILU subnormal tie", VecOp::kSilu, VecFmt::kFp32, 0.0f, 0xC2CA469Bu, 0);
    const VectorBody placed = run_wide(b, silu, tag++);
    if (b.sb.hung) {
      return;
    }
    for (uint32_t i = 0; i < kCols; ++i) {
      expect_word(b, model_word(b, placed, 0, i), 0x8000035Du, silu.name + " element " + std::to_string(i));
    }
  }
}

// ============================================================================
// Backpressure, errors and resets in row operators
// ============================================================================

// The multi-unit shapes, the chain and TOPK under backpressure, on masks of
// one and both PUs.
void test_vector_rows_backpressure(Bench& b) {
  b.model.vector_built = true;
  std::mt19937_64 random(0x7100);
  const uint16_t  every = all_pus(b.model.config());
  uint64_t        tag   = 0x7100;
  const UnitShape shapes[] = {{496, VecFmt::kFp32, 21}, {1008, VecFmt::kBf16, 11}, {2100, VecFmt::kFp32, 3},
                              {64, VecFmt::kInt8, 20}};
  for (VecOp op : {VecOp::kSoftmax, VecOp::kSoftmaxBlock, VecOp::kRmsNorm, VecOp::kLayerNorm, VecOp::kTopk}) {
    for (const UnitShape& shape : shapes) {
      if ((op == VecOp::kTopk) != (shape.cols == 64)) {
        continue;
      }
      VectorBody body = random_body(random, op, shape.in, VecFmt::kFp32, VecFmt::kFp32, VecAct::kNone);
      body.rows       = shape.rows;
      body.cols       = shape.cols;
      body.topk_k     = op == VecOp::kTopk ? 8 : 0;
      b.sb.stage(vector_command(b, body, tag % 2 == 0 ? every : 1, tag));
      ++tag;
    }
  }
  VectorBody rotary = edge_body(VecOp::kRotary, 2, 96 * 22, VecFmt::kBf16);
  rotary.head_dim   = 96;
  b.sb.stage(vector_command(b, rotary, every, tag++));
  b.sb.doorbell();
  b.sb.drain(static_cast<unsigned>(b.sb.queue.size()), 8 * kDrainBudget);
  check_stalls(b);
}

// An error response in a later unit of a row operator: a read SLVERR on an X
// row of RMSNORM's third unit, or a write SLVERR on a state of
// SOFTMAX_BLOCK's second unit. FAILED with the code and burst address, the
// next VECTOR ABORTED, then a clean command of the same operator on the same
// PU.
void row_error(Bench& b, bool write) {
  b.model.vector_built = true;
  b.sb.irregular       = true;
  const unsigned pu    = b.model.config().num_pu - 1;
  VectorBody     body  = write ? edge_body(VecOp::kSoftmaxBlock, 24, 400) : edge_body(VecOp::kRmsNorm, 6, 4000);
  const CmdSlot  target = vector_command(b, body, bit(pu), write ? 0x7200 : 0x7240);
  const VectorBody placed = vector_decode(target.words.data());
  b.sb.stage(target, false);
  b.sb.stage(vector_command(b, edge_body(VecOp::kLayerNorm, 2, 100), bit(pu), write ? 0x7201 : 0x7241), false);
  b.sb.stage(plain(kOpNop, write ? 0x7202 : 0x7242), false);

  PortFault fault;
  fault.armed   = true;
  fault.pu      = pu;
  fault.write   = write;
  fault.resp    = 2;
  fault.address = write ? placed.aux_addr + 16 * 20 : placed.x_addr + 4 * placed.x_stride + 4 * 1000;
  b.hw.faults   = {fault};
  b.sb.doorbell();
  await_faults_or_idle(b);
  const PortFault& seen = b.hw.faults[0];
  b.sb.check(seen.hit, "the failing burst was issued");
  if (!seen.hit) {
    b.sb.drain(static_cast<unsigned>(b.sb.queue.size()), kDrainBudget);
    return;
  }
  b.model.faults.push_back(HbmFault{pu, fault.address, write ? kErrWrSlverr : kErrRdSlverr, seen.hit_addr});
  check_halt_and_recover(b, 1);
  b.single(vector_command(b, edge_body(write ? VecOp::kSoftmaxBlock : VecOp::kRmsNorm, 5, 300), bit(pu),
                          write ? 0x7203 : 0x7243));
}

void test_vector_row_slverr_read(Bench& b) {
  row_error(b, false);
}

void test_vector_state_slverr_write(Bench& b) {
  row_error(b, true);
}

// Engine reset while both PUs run an RMSNORM of several units with write
// bursts open, then a clean RMSNORM on each PU.
void test_vector_row_engine_reset(Bench& b) {
  b.model.vector_built = true;
  b.sb.irregular       = true;
  const unsigned count = b.model.config().num_pu;
  for (unsigned pu : {0u, count - 1}) {
    b.sb.stage(vector_command(b, edge_body(VecOp::kRmsNorm, 12, 2000), bit(pu), 0x7300 + pu));
  }
  b.sb.doorbell();
  uint64_t waited = 0;
  while (!(b.hw.write_bursts(0) >= 4 && b.hw.writes_open(0) && b.hw.writes_open(count - 1)) &&
         waited++ < kDrainBudget) {
    b.hw.tick();
    if (waited % 512 == 0 && (b.hw.apb_read(kRegStatus) & kStatusBusy) == 0) {
      break;
    }
  }
  const bool open = b.hw.writes_open(0) && b.hw.writes_open(count - 1);
  b.sb.check(open, "both PUs have write bursts open at the reset");
  if (!open) {
    b.sb.drain(static_cast<unsigned>(b.sb.queue.size()), kDrainBudget);
    return;
  }
  b.hw.apb_write(kRegCtrl, kCtrlEnable | kCtrlEngReset);
  waited = 0;
  while ((b.hw.apb_read(kRegCtrl) & kCtrlEngReset) != 0) {
    if (++waited > kDrainBudget) {
      b.sb.check(false, "engine reset never completed");
      return;
    }
  }
  b.sb.check(b.hw.quiet_ports(), "every open burst got its W beats and its B before the reset ended");
  const uint32_t tail = b.sb.cmd_tail;
  for (const Submitted& entry : b.sb.queue) {
    b.model.cancel(entry.slot);
  }
  b.sb.queue.clear();
  b.model.engine_reset(tail);
  b.sb.check(b.hw.apb_read(kRegCmdHead) == tail, "CMD_HEAD at the tail after the reset");
  b.sb.check(b.sb.cpl_tail_now() == b.model.cpl_tail, "no records for the cancelled commands");
  for (unsigned pu : {0u, count - 1}) {
    b.single(vector_command(b, edge_body(VecOp::kRmsNorm, 9, 200), bit(pu), 0x7310 + pu));
  }
}

// Engine reset at every second cycle from 50 to 130 after the doorbell of a
// GELU with LEN_EN on PU 0, which covers its fetch, dispatch, LEN load and
// first unit, each reset followed by a GEMM and a GELU on the same PU. A
// cancel that leaves the DMA or the weight path stuck shows as a hang.
void test_vector_reset_offsets(Bench& b) {
  b.model.vector_built = true;
  b.sb.irregular       = true;
  VectorBody gelu      = edge_body(VecOp::kGelu, 2, 300);
  gelu.len_en          = true;
  uint64_t tag         = 0x7400;
  for (unsigned offset = 50; offset <= 130 && !b.sb.hung; offset += 2) {
    b.sb.stage(vector_command(b, gelu, 1, tag++), false);
    b.sb.doorbell();
    b.hw.run(offset);
    b.hw.apb_write(kRegCtrl, kCtrlEnable | kCtrlEngReset);
    uint64_t waited = 0;
    while ((b.hw.apb_read(kRegCtrl) & kCtrlEngReset) != 0) {
      if (++waited > kDrainBudget) {
        b.sb.check(false, "engine reset at offset " + std::to_string(offset) + " never completed");
        return;
      }
    }
    b.sb.check(b.hw.quiet_ports(), "ports quiet after the reset at offset " + std::to_string(offset));
    const uint32_t tail     = b.sb.cmd_tail;
    const uint32_t retired  = (b.sb.cpl_tail_now() + b.sb.cpl_size - b.sb.cpl_head) % b.sb.cpl_size;
    if (retired > 0) {
      b.sb.drain(retired, kDrainBudget);
    }
    for (const Submitted& entry : b.sb.queue) {
      b.model.cancel(entry.slot);
    }
    b.sb.queue.clear();
    b.model.engine_reset(tail);
    b.single(b.sb.gemm(spec(4, 64, 32, kInt8, kOutFp32, 1), tag++));
    b.single(vector_command(b, gelu, 1, tag++));
  }
}

// ============================================================================
// List
// ============================================================================

const std::vector<TestCase>& vector_edge_tests() {
  static const std::vector<TestCase> tests = {
      {"vector_units_softmax", test_vector_units_softmax, 150, 60, Group::kDual},
      {"vector_units_rmsnorm", test_vector_units_rmsnorm, 150, 60, Group::kDual},
      {"vector_units_layernorm", test_vector_units_layernorm, 150, 60, Group::kDual},
      {"vector_units_softmax_block", test_vector_units_softmax_block, 150, 60, Group::kDual},
      {"vector_units_topk", test_vector_units_topk, 150, 60, Group::kDual},
      {"vector_units_elementwise", test_vector_units_elementwise, 150, 60, Group::kDual},
      {"vector_units_rotary", test_vector_units_rotary, 150, 60, Group::kDual},
      {"vector_softmax_block_chain", test_vector_softmax_block_chain, 150, 60, Group::kDual},
      {"vector_topk_ranks", test_vector_topk_ranks, 150, 60, Group::kDual},
      {"vector_layernorm_mean", test_vector_layernorm_mean, 150, 60, Group::kDual},
      {"vector_rotary_cancel", test_vector_rotary_cancel, 150, 60, Group::kDual},
      {"vector_reduction_order", test_vector_reduction_order, 150, 60, Group::kDual},
      {"vector_kv_entry_column", test_vector_kv_entry_column, 150, 60, Group::kDual},
      {"vector_kv_entry_pieces", test_vector_kv_entry_pieces, 150, 60, Group::kDual},
      {"vector_edge_masked_row", test_vector_edge_masked_row, 150, 60, Group::kDual},
      {"vector_edge_masked_elementwise", test_vector_edge_masked_elementwise, 150, 60, Group::kDual},
      {"vector_edge_all_minus_inf", test_vector_edge_all_minus_inf, 150, 60, Group::kDual},
      {"vector_edge_masked_expert", test_vector_edge_masked_expert, 150, 60, Group::kDual},
      {"vector_edge_one_valid", test_vector_edge_one_valid, 150, 60, Group::kDual},
      {"vector_edge_large_logits", test_vector_edge_large_logits, 150, 60, Group::kDual},
      {"vector_edge_scaled_overflow", test_vector_edge_scaled_overflow, 150, 60, Group::kDual},
      {"vector_edge_logit_inf", test_vector_edge_logit_inf, 150, 60, Group::kDual},
      {"vector_edge_nan_rows", test_vector_edge_nan_rows, 150, 60, Group::kDual},
      {"vector_edge_nan_elementwise", test_vector_edge_nan_elementwise, 150, 60, Group::kDual},
      {"vector_edge_norm_inf", test_vector_edge_norm_inf, 150, 60, Group::kDual},
      {"vector_edge_squares_above", test_vector_edge_squares_above, 150, 60, Group::kDual},
      {"vector_edge_squares_below", test_vector_edge_squares_below, 150, 60, Group::kDual},
      {"vector_edge_subnormal", test_vector_edge_subnormal, 150, 60, Group::kDual},
      {"vector_edge_fp8_input", test_vector_edge_fp8_input, 150, 60, Group::kDual},
      {"vector_edge_fp8_output", test_vector_edge_fp8_output, 150, 60, Group::kDual},
      {"vector_edge_int8_output", test_vector_edge_int8_output, 150, 60, Group::kDual},
      {"vector_edge_bf16_overflow", test_vector_edge_bf16_overflow, 150, 60, Group::kDual},
      {"vector_mul_act_underflow", test_vector_mul_act_underflow, 150, 60, Group::kDual},
      {"vector_rmsnorm_subnormal_products", test_vector_rmsnorm_subnormal_products, 150, 60, Group::kDual},
      {"vector_wide_fp8_scale", test_vector_wide_fp8_scale, 150, 60, Group::kDual},
      {"vector_add_beyond_fp32", test_vector_add_beyond_fp32, 150, 60, Group::kDual},
      {"vector_rotary_beyond_fp32", test_vector_rotary_beyond_fp32, 40, 60, Group::kDual},
      {"vector_rotary_subnormal_products", test_vector_rotary_subnormal_products, 150, 60, Group::kDual},
      {"vector_wide_overflow_ties", test_vector_wide_overflow_ties, 150, 60, Group::kDual},
      {"vector_rows_backpressure", test_vector_rows_backpressure, 150, 60, Group::kDual, Traffic::kBackpressure},
      {"vector_row_slverr_read", test_vector_row_slverr_read, 150, 60, Group::kDual},
      {"vector_state_slverr_write", test_vector_state_slverr_write, 150, 60, Group::kDual},
      {"vector_row_engine_reset", test_vector_row_engine_reset, 150, 60, Group::kDual},
      {"vector_reset_offsets", test_vector_reset_offsets, 150, 60, Group::kDual},
  };
  return tests;
}
