// ============================================================================
// gn_vector_tests.h : top-level VECTOR and decoder-layer tests
// ============================================================================

// Included by gn_top_tests.cpp inside its anonymous namespace, after the
// collective tests, whose helpers it uses, so it includes nothing itself.

// ============================================================================
// Command encoding and operands
// ============================================================================

constexpr uint32_t kNoLength = 0xFFFFFFFFu;

bool row_operator(VecOp op) {
  return op == VecOp::kSoftmax || op == VecOp::kSoftmaxBlock || op == VecOp::kRmsNorm || op == VecOp::kLayerNorm ||
         op == VecOp::kTopk;
}

bool two_sources(VecOp op) {
  return op == VecOp::kAdd || op == VecOp::kMul;
}

// Operands given by a test. Empty members are drawn at random, separately
// for every PU of the mask, so a PU that reads another PU's data is caught.
struct VecData {
  std::vector<std::vector<uint32_t>> x;
  std::vector<std::vector<uint32_t>> x2;
  std::vector<uint32_t>              lengths;
  std::vector<float>                 gain;
  std::vector<float>                 bias;
  std::vector<float>                 state;
  std::vector<float>                 table;
  std::vector<uint32_t>              positions;
  uint32_t                           table_rows  = 8;
  unsigned                           stride_gap  = 1;
  int                                low_exp     = -4;
  int                                high_exp    = 4;
  bool                               keep_scale  = false;
  uint64_t                           x_addr      = 0;
  uint32_t                           x_stride    = 0;
  uint64_t                           y_addr      = 0;
  uint32_t                           y_stride    = 0;
};

uint32_t random_code(std::mt19937_64& random, VecFmt fmt, int low_exp, int high_exp) {
  std::uniform_int_distribution<int>      exponent(low_exp, high_exp);
  std::uniform_int_distribution<uint32_t> bits;
  if (fmt == VecFmt::kFp8) {
    uint32_t code;
    do {
      code = bits(random) & 0xFFu;
    } while ((code & 0x7Fu) == 0x7Fu);
    return code;
  }
  if (fmt == VecFmt::kInt8) {
    return bits(random) & 0xFFu;
  }
  const uint32_t value = (bits(random) & 0x807FFFFFu) | static_cast<uint32_t>(127 + exponent(random)) << 23;
  return fmt == VecFmt::kBf16 ? value >> 16 : value;
}

uint32_t length_for(std::mt19937_64& random, uint32_t cols) {
  std::uniform_int_distribution<unsigned> pick(0, 6);
  std::uniform_int_distribution<uint32_t> any(0, cols);
  switch (pick(random)) {
    case 0: return 0;
    case 1: return 1;
    case 2: return cols;
    case 3: return cols + 1 + any(random);
    case 4: return kNoLength;
    default: return any(random);
  }
}

struct Placed {
  std::vector<std::pair<uint64_t, std::vector<uint8_t>>> blocks;
};

void place(Bench& b, uint16_t mask, unsigned pu, uint64_t address, const std::vector<uint8_t>& bytes,
           Placed& first) {
  preload(b, pu, address, bytes);
  const unsigned lowest = static_cast<unsigned>(__builtin_ctz(mask));
  if (pu == lowest) {
    first.blocks.emplace_back(address, bytes);
  }
}

std::vector<uint8_t> float_bytes(const std::vector<float>& values) {
  std::vector<uint8_t> bytes(4 * values.size());
  for (size_t i = 0; i < values.size(); ++i) {
    const uint32_t bits = float_bits(values[i]);
    for (unsigned k = 0; k < 4; ++k) {
      bytes[4 * i + k] = static_cast<uint8_t>(bits >> (8 * k));
    }
  }
  return bytes;
}

std::vector<uint8_t> word_bytes(const std::vector<uint32_t>& values) {
  std::vector<uint8_t> bytes(4 * values.size());
  for (size_t i = 0; i < values.size(); ++i) {
    for (unsigned k = 0; k < 4; ++k) {
      bytes[4 * i + k] = static_cast<uint8_t>(values[i] >> (8 * k));
    }
  }
  return bytes;
}

std::vector<uint8_t> code_bytes(const std::vector<uint32_t>& codes, VecFmt fmt) {
  const uint32_t       size = vec_in_size(fmt);
  std::vector<uint8_t> bytes(size * codes.size());
  for (size_t i = 0; i < codes.size(); ++i) {
    for (uint32_t k = 0; k < size; ++k) {
      bytes[size * i + k] = static_cast<uint8_t>(codes[i] >> (8 * k));
    }
  }
  return bytes;
}

// Writes a tensor of rows at a fresh or given address on every PU of the
// mask, and returns its address.
uint64_t place_rows(Bench& b, uint16_t mask, VecFmt fmt, uint32_t rows, uint32_t cols, uint32_t stride,
                    const std::vector<std::vector<uint32_t>>& given, const VecData& data, Placed& first) {
  const uint64_t address = b.sb.allocate(uint64_t{rows} * stride);
  for (unsigned pu = 0; pu < b.model.config().num_pu; ++pu) {
    if (!is_member(mask, pu)) {
      continue;
    }
    for (uint32_t r = 0; r < rows; ++r) {
      std::vector<uint32_t> codes(cols);
      for (uint32_t i = 0; i < cols; ++i) {
        codes[i] = r < given.size() && i < given[r].size()
                       ? given[r][i]
                       : random_code(b.sb.random, fmt, data.low_exp, data.high_exp);
      }
      place(b, mask, pu, address + uint64_t{r} * stride, code_bytes(codes, fmt), first);
    }
  }
  return address;
}

uint64_t place_floats(Bench& b, uint16_t mask, const std::vector<float>& given, size_t count, float low, float high,
                      Placed& first) {
  const uint64_t                        address = b.sb.allocate(4 * count + 64);
  std::uniform_real_distribution<float> value(low, high);
  for (unsigned pu = 0; pu < b.model.config().num_pu; ++pu) {
    if (!is_member(mask, pu)) {
      continue;
    }
    std::vector<float> values(count);
    for (size_t i = 0; i < count; ++i) {
      values[i] = i < given.size() ? given[i] : value(b.sb.random);
    }
    place(b, mask, pu, address, float_bytes(values), first);
  }
  return address;
}

// FP8 and INT8 outputs get an OUT_SCALE that spreads the FP32 results of the
// first PU over the range of the format, with some saturation.
float spread_scale(const VectorBody& body, const Placed& first) {
  SparseMemory scratch(99);
  for (const auto& block : first.blocks) {
    scratch.write_block(block.first, block.second);
  }
  VectorBody plain   = body;
  plain.out_fmt      = VecFmt::kFp32;
  plain.out_scale    = 0.0f;
  plain.y_layout     = kVecLayoutRows;
  plain.y_stride     = static_cast<uint32_t>(round_up(4ull * body.cols, 64));
  plain.y_addr       = 0x7F000000ull;
  vector_execute(plain, scratch);
  std::vector<float> magnitudes;
  for (uint32_t r = 0; r < body.rows; ++r) {
    for (uint32_t i = 0; i < body.cols; ++i) {
      const float y = bits_float(scratch.read_u32(plain.y_addr + uint64_t{r} * plain.y_stride + 4ull * i));
      if (std::isfinite(y) && y != 0.0f) {
        magnitudes.push_back(std::fabs(y));
      }
    }
  }
  if (magnitudes.empty()) {
    return 1.0f;
  }
  std::nth_element(magnitudes.begin(), magnitudes.begin() + magnitudes.size() / 2, magnitudes.end());
  const float middle = magnitudes[magnitudes.size() / 2];
  const float scale  = (body.out_fmt == VecFmt::kInt8 ? 60.0f : 150.0f) / middle;
  return std::isfinite(scale) && scale != 0.0f ? scale : 1.0f;
}

// Places every operand the body's operator uses and returns the command.
// Fields of the body that name operands are filled in here.
CmdSlot vector_command(Bench& b, VectorBody body, uint16_t mask, uint64_t tag, const VecData& data = VecData(),
                       const Header* given_header = nullptr) {
  const unsigned gap   = data.stride_gap;
  const uint32_t isize = vec_in_size(body.in_fmt);
  Placed         first;

  body.x_stride = data.x_stride != 0 ? data.x_stride
                                     : static_cast<uint32_t>(round_up(uint64_t{body.cols} * isize, 64) + 64 * gap);
  body.x_addr   = data.x_addr != 0 ? data.x_addr
                                   : place_rows(b, mask, body.in_fmt, body.rows, body.cols, body.x_stride, data.x,
                                                data, first);
  if (data.x_addr != 0) {
    for (unsigned pu = 0; pu < b.model.config().num_pu; ++pu) {
      if (is_member(mask, pu) && pu == static_cast<unsigned>(__builtin_ctz(mask))) {
        for (uint32_t r = 0; r < body.rows; ++r) {
          const uint64_t row = body.x_addr + uint64_t{r} * body.x_stride;
          first.blocks.emplace_back(row, b.model.hbm[pu].read_block(row, uint64_t{body.cols} * isize));
        }
      }
    }
  }
  if (two_sources(body.op)) {
    const uint32_t size = vec_in_size(body.in2_fmt);
    body.x2_stride      = static_cast<uint32_t>(round_up(uint64_t{body.cols} * size, 64) + 64 * gap);
    body.x2_addr = place_rows(b, mask, body.in2_fmt, body.rows, body.cols, body.x2_stride, data.x2, data, first);
  }
  if (body.len_en) {
    std::vector<uint32_t> lengths = data.lengths;
    while (lengths.size() < body.rows) {
      lengths.push_back(length_for(b.sb.random, body.cols));
    }
    body.len_addr = b.sb.allocate(4ull * body.rows + 64);
    for (unsigned pu = 0; pu < b.model.config().num_pu; ++pu) {
      if (is_member(mask, pu)) {
        place(b, mask, pu, body.len_addr, word_bytes(lengths), first);
      }
    }
  }
  const bool chan = (body.op == VecOp::kDequant || body.op == VecOp::kRequant) && body.chan_en;
  if (body.op == VecOp::kRmsNorm || body.op == VecOp::kLayerNorm || chan) {
    body.p_addr = place_floats(b, mask, data.gain, body.cols, chan ? 0.01f : 0.5f, chan ? 4.0f : 1.5f, first);
  }
  if (body.op == VecOp::kLayerNorm) {
    body.b_addr = place_floats(b, mask, data.bias, body.cols, -0.5f, 0.5f, first);
  }
  if (body.op == VecOp::kSoftmaxBlock) {
    std::vector<float> state = data.state;
    std::uniform_real_distribution<float> value(-4.0f, 4.0f);
    std::uniform_int_distribution<int>    coin(0, 1);
    for (uint32_t r = static_cast<uint32_t>(state.size() / 4); r < body.rows; ++r) {
      if (coin(b.sb.random) != 0) {
        state.insert(state.end(), {-std::numeric_limits<float>::infinity(), 0.0f, 0.0f, 0.0f});
      } else {
        state.insert(state.end(), {value(b.sb.random), std::fabs(value(b.sb.random)) + 1.0f, 0.0f, 0.0f});
      }
    }
    body.aux_addr = place_floats(b, mask, state, 4ull * body.rows, 0.0f, 1.0f, first);
  }
  if (body.op == VecOp::kRotary) {
    const uint32_t     half = body.head_dim / 2;
    std::vector<float> table = data.table;
    if (table.empty()) {
      for (uint32_t p = 0; p < data.table_rows; ++p) {
        for (uint32_t j = 0; j < body.head_dim; ++j) {
          const double angle = p * std::pow(10000.0, -2.0 * (j % half) / body.head_dim);
          table.push_back(static_cast<float>(j < half ? std::cos(angle) : std::sin(angle)));
        }
      }
    }
    body.p_addr = place_floats(b, mask, table, table.size(), 0.0f, 1.0f, first);
    std::vector<uint32_t>                   positions = data.positions;
    std::uniform_int_distribution<uint32_t> any(0, data.table_rows - 1);
    while (positions.size() < body.rows) {
      positions.push_back(any(b.sb.random));
    }
    body.aux_addr = b.sb.allocate(4ull * body.rows + 64);
    for (unsigned pu = 0; pu < b.model.config().num_pu; ++pu) {
      if (is_member(mask, pu)) {
        place(b, mask, pu, body.aux_addr, word_bytes(positions), first);
      }
    }
  }

  // output
  const uint64_t y_row = body.op == VecOp::kTopk ? 8ull * body.topk_k
                                                 : uint64_t{body.cols} * vec_out_size(body.out_fmt);
  if (body.y_layout != kVecLayoutRows) {
    // a KV cache entry goes where the test placed it, Y_STRIDE zero included
    body.y_stride = data.y_stride;
    body.y_addr   = data.y_addr;
  } else {
    body.y_stride = data.y_stride != 0 ? data.y_stride : static_cast<uint32_t>(round_up(y_row, 64) + 64 * gap);
    body.y_addr   = data.y_addr != 0 ? data.y_addr : b.sb.allocate(uint64_t{body.rows} * body.y_stride);
  }
  const bool scaled    = body.op != VecOp::kRequant && body.op != VecOp::kTopk &&
                      (body.out_fmt == VecFmt::kFp8 || body.out_fmt == VecFmt::kInt8);
  if (scaled && !data.keep_scale) {
    body.out_scale = spread_scale(body, first);
  }

  Header header;
  if (given_header != nullptr) {
    header = *given_header;
  }
  header.opcode  = kOpVector;
  header.pu_mask = mask;
  header.tag     = tag;
  return encode_vector(header, body);
}

// A body with the operator's own fields set for a random draw
VectorBody random_body(std::mt19937_64& random, VecOp op, VecFmt in, VecFmt out, VecFmt in2, VecAct act) {
  std::uniform_int_distribution<unsigned> percent(0, 99);
  std::uniform_real_distribution<float>   unit(0.0f, 1.0f);
  VectorBody                              body;
  body.op      = op;
  body.in_fmt  = in;
  body.out_fmt = out;
  body.rows    = 1 + static_cast<uint32_t>(percent(random) % 4);

  // shapes, with some spanning several units
  if (row_operator(op)) {
    body.cols = 1 + percent(random) * 3;
    if (percent(random) < 20) {
      body.rows = 17 + percent(random) % 4;
      body.cols = 1 + percent(random) % 48;
    }
  } else if (op == VecOp::kRotary) {
    const uint32_t dims[] = {2, 6, 8, 16, 32, 64, 128, 24};
    body.head_dim         = dims[percent(random) % 8];
    body.cols             = body.head_dim * (1 + percent(random) % 5);
    if (percent(random) < 20) {
      body.head_dim = 96;
      body.cols     = 96 * 22;
    }
  } else {
    body.cols = 1 + percent(random) * 4;
    if (percent(random) < 20) {
      body.rows = 1 + percent(random) % 2;
      body.cols = 2048 + 1 + percent(random) * 5;
    }
  }
  if (op == VecOp::kTopk) {
    body.cols     = 1 + percent(random) % 64;
    body.topk_k   = 1 + percent(random) % std::min<uint32_t>(8, body.cols);
    body.topk_all = percent(random) < 50;
  }

  body.len_en = op != VecOp::kRotary && percent(random) < 50;
  if (op == VecOp::kSoftmax || op == VecOp::kSoftmaxBlock || op == VecOp::kTopk) {
    body.scale = std::ldexp(0.5f + unit(random), -2 + static_cast<int>(percent(random) % 4));
  }
  if (op == VecOp::kRmsNorm || op == VecOp::kLayerNorm) {
    body.eps = 1e-5f;
  }
  if (op == VecOp::kDequant || op == VecOp::kRequant) {
    body.chan_en = percent(random) < 50;
    if (!body.chan_en) {
      body.scale = std::ldexp(0.5f + unit(random), -3 + static_cast<int>(percent(random) % 6));
    }
  }
  if (two_sources(op)) {
    body.in2_fmt = in2;
  }
  if (op == VecOp::kMul) {
    body.act = act;
  }
  return body;
}

std::vector<VecFmt> out_formats(VecOp op) {
  if (op == VecOp::kRequant) {
    return {VecFmt::kFp8, VecFmt::kInt8};
  }
  if (op == VecOp::kTopk) {
    return {VecFmt::kFp32};
  }
  return {VecFmt::kFp32, VecFmt::kBf16, VecFmt::kFp8, VecFmt::kInt8};
}

const VecFmt kEveryFormat[] = {VecFmt::kFp32, VecFmt::kBf16, VecFmt::kFp8, VecFmt::kInt8};

// Every IN_FMT with every OUT_FMT the operator allows, and every IN2_FMT for
// ADD and MUL, in batches of up to three commands per doorbell, with rows
// packed or spaced by one or two spare beats. Every command is timed against
// its bound.
void random_vectors(Bench& b, VecOp op, VecAct act, uint64_t seed, uint16_t mask = 1) {
  b.model.vector_built = true;
  std::mt19937_64                         random(seed);
  std::uniform_int_distribution<unsigned> batch_size(1, 3);
  std::vector<VectorBody>                 bodies;
  unsigned                                index = 0;
  for (VecFmt in : kEveryFormat) {
    for (VecFmt out : out_formats(op)) {
      const VecFmt in2 = kEveryFormat[(index++) % 4];
      bodies.push_back(random_body(random, op, in, out, in2, act));
    }
  }
  if (two_sources(op)) {
    for (VecFmt in2 : kEveryFormat) {
      bodies.push_back(random_body(random, op, VecFmt::kBf16, VecFmt::kFp32, in2, act));
    }
  }

  uint64_t tag = seed << 12;
  for (size_t next = 0; next < bodies.size() && !b.sb.hung;) {
    const size_t batch = std::min<size_t>(batch_size(random), bodies.size() - next);
    for (size_t i = 0; i < batch; ++i) {
      VecData data;
      data.stride_gap    = static_cast<unsigned>(random() % 3);
      const CmdSlot slot = vector_command(b, bodies[next + i], mask, ++tag, data);
      b.sb.check(vector_legal(vector_decode(slot.words.data()), slot.words.data(), mask, 0, 0,
                              b.model.config().num_pu),
                 "drawn command " + hex_text(tag) + " is legal");
      b.sb.stage(slot);
    }
    b.sb.doorbell();
    b.sb.drain(static_cast<unsigned>(batch), std::max<uint64_t>(kDrainBudget, 3 * b.sb.pending_bounds(batch)));
    next += batch;
  }
}

void test_vector_softmax(Bench& b) {
  random_vectors(b, VecOp::kSoftmax, VecAct::kNone, 0x5101);
}

void test_vector_softmax_block(Bench& b) {
  random_vectors(b, VecOp::kSoftmaxBlock, VecAct::kNone, 0x5102);
}

void test_vector_rmsnorm(Bench& b) {
  random_vectors(b, VecOp::kRmsNorm, VecAct::kNone, 0x5103);
}

void test_vector_layernorm(Bench& b) {
  random_vectors(b, VecOp::kLayerNorm, VecAct::kNone, 0x5104);
}

void test_vector_silu(Bench& b) {
  random_vectors(b, VecOp::kSilu, VecAct::kNone, 0x5105);
}

void test_vector_gelu(Bench& b) {
  random_vectors(b, VecOp::kGelu, VecAct::kNone, 0x5106);
}

void test_vector_rotary(Bench& b) {
  random_vectors(b, VecOp::kRotary, VecAct::kNone, 0x5107);
}

void test_vector_dequant(Bench& b) {
  random_vectors(b, VecOp::kDequant, VecAct::kNone, 0x5108);
}

void test_vector_requant(Bench& b) {
  random_vectors(b, VecOp::kRequant, VecAct::kNone, 0x5109);
}

void test_vector_add(Bench& b) {
  random_vectors(b, VecOp::kAdd, VecAct::kNone, 0x510A);
}

void test_vector_mul(Bench& b) {
  random_vectors(b, VecOp::kMul, VecAct::kNone, 0x510B);
}

void test_vector_mul_silu(Bench& b) {
  random_vectors(b, VecOp::kMul, VecAct::kSilu, 0x510C);
}

void test_vector_mul_gelu(Bench& b) {
  random_vectors(b, VecOp::kMul, VecAct::kGelu, 0x510D);
}

void test_vector_topk(Bench& b) {
  random_vectors(b, VecOp::kTopk, VecAct::kNone, 0x510E);
}

// ============================================================================
// Edge inputs of the accuracy target
// ============================================================================

const float kInfinity = std::numeric_limits<float>::infinity();
const float kNotANumber = std::numeric_limits<float>::quiet_NaN();

std::vector<uint32_t> fp32_row(const std::vector<float>& values) {
  std::vector<uint32_t> codes;
  for (float value : values) {
    codes.push_back(float_bits(value));
  }
  return codes;
}

VectorBody edge_body(VecOp op, uint32_t rows, uint32_t cols, VecFmt out = VecFmt::kFp32) {
  VectorBody body;
  body.op      = op;
  body.rows    = rows;
  body.cols    = cols;
  body.out_fmt = out;
  if (op == VecOp::kSoftmax || op == VecOp::kSoftmaxBlock || op == VecOp::kTopk) {
    body.scale = 1.0f;
  }
  if (op == VecOp::kRmsNorm || op == VecOp::kLayerNorm) {
    body.eps = 1e-6f;
  }
  if (op == VecOp::kDequant || op == VecOp::kRequant) {
    body.scale = 1.0f;
  }
  return body;
}

void edge_case(Bench& b, const VectorBody& body, const VecData& data, uint64_t tag) {
  b.single(vector_command(b, body, 1, tag, data));
}

void test_vector_edge_inputs(Bench& b) {
  b.model.vector_built = true;
  uint64_t tag         = 0x5200;

  // LayerNorm row whose mean a plain FP32 sum rounds by 0.4 ulp
  {
    VecData data;
    std::vector<float> row(5120, 1.0f);
    row[1000] = 1.0f + std::ldexp(1.0f, -7);
    row[4000] = 1.0f - std::ldexp(1.0f, -8);
    data.x    = {fp32_row(row)};
    data.gain.assign(5120, 1.0f);
    data.bias.assign(5120, 0.0f);
    VectorBody body = edge_body(VecOp::kLayerNorm, 1, 5120);
    body.eps        = std::ldexp(1.0f, -60);
    edge_case(b, body, data, tag++);
    body.out_fmt = VecFmt::kBf16;
    edge_case(b, body, data, tag++);
  }

  // rotary products that nearly cancel, one head exactly
  {
    const float near = 1.0f + std::ldexp(1.0f, -12);
    VecData     data;
    data.table      = {near, 0.75f, near + std::ldexp(1.0f, -23), 0.75f};
    data.table_rows = 1;
    data.positions  = {0, 0};
    data.x          = {fp32_row({near, 0.75f, near, 0.75f, near, 3.0f, near + std::ldexp(1.0f, -22), 4.0f}),
                       fp32_row({-near, 0.75f, near, -0.75f, 1e-20f, 1e20f, 1e20f, -1e-20f})};
    VectorBody body = edge_body(VecOp::kRotary, 2, 8);
    body.head_dim   = 4;
    edge_case(b, body, data, tag++);
  }

  // logits near the FP32 limit
  {
    VecData data;
    data.x = {fp32_row({3e38f, 2e38f, 0.0f}), fp32_row({3.4e38f, -3.4e38f, 3.4e38f}),
              fp32_row({1e38f, std::nextafter(1e38f, 0.0f), -1e38f}), fp32_row({-3.4e38f, -3.3e38f, -3.4e38f})};
    VectorBody body = edge_body(VecOp::kSoftmax, 4, 3);
    body.scale      = 2.0f;
    edge_case(b, body, data, tag++);
    body.scale = 1.0f;
    edge_case(b, body, data, tag++);
    VectorBody top = edge_body(VecOp::kTopk, 4, 3);
    top.topk_k     = 2;
    top.scale      = 2.0f;
    edge_case(b, top, data, tag++);
    top.topk_all = true;
    edge_case(b, top, data, tag++);
    VectorBody block = edge_body(VecOp::kSoftmaxBlock, 4, 3);
    data.state       = {3e38f, 1.0f, 0.0f, 0.0f, -kInfinity, 0.0f, 0.0f, 0.0f,
                        1e38f, 2.0f, 0.0f, 1e30f, 3.4e38f, 1.0f, 0.0f, 0.0f};
    edge_case(b, block, data, tag++);
  }

  // every element masked, and all but one
  {
    VecData data;
    data.x = {fp32_row({-kInfinity, -kInfinity, -kInfinity, -kInfinity, -kInfinity}),
              fp32_row({-kInfinity, -kInfinity, 2.5f, -kInfinity, -kInfinity}),
              fp32_row({1.0f, 2.0f, 3.0f, 4.0f, 5.0f}), fp32_row({1.0f, 2.0f, 3.0f, 4.0f, 5.0f})};
    data.lengths = {5, 5, 0, 1};
    data.state   = {2.0f, 3.0f, 0.0f, 0.0f, -kInfinity, 0.0f, 0.0f, 0.0f,
                    -kInfinity, 7.0f, 0.0f, 0.0f, kNotANumber, 1.0f, 0.0f, 0.0f};
    for (VecOp op : {VecOp::kSoftmax, VecOp::kSoftmaxBlock, VecOp::kTopk, VecOp::kRmsNorm, VecOp::kLayerNorm,
                     VecOp::kSilu, VecOp::kAdd}) {
      VectorBody body = edge_body(op, 4, 5);
      body.len_en     = true;
      if (op == VecOp::kTopk) {
        body.topk_k = 3;
      }
      edge_case(b, body, data, tag++);
    }
  }

  // subnormal inputs and results
  {
    VecData data;
    data.x  = {fp32_row({bits_float(1), bits_float(0x007FFFFFu), bits_float(0x80000001u), bits_float(0x00400000u),
                         std::ldexp(1.0f, -126), -std::ldexp(1.0f, -120), 3.0f, -0.0f})};
    data.x2 = {fp32_row({bits_float(1), bits_float(0x00000003u), std::ldexp(1.0f, -20), 0.5f, -std::ldexp(1.0f, -126),
                         std::ldexp(1.0f, -10), std::ldexp(1.0f, -140), 1.0f})};
    for (VecOp op : {VecOp::kSilu, VecOp::kGelu, VecOp::kAdd, VecOp::kMul, VecOp::kDequant}) {
      VectorBody body = edge_body(op, 1, 8);
      if (op == VecOp::kDequant) {
        body.scale = std::ldexp(1.0f, -10);
      }
      edge_case(b, body, data, tag++);
      body.out_fmt = VecFmt::kBf16;
      edge_case(b, body, data, tag++);
    }
    VecData tiny;
    tiny.x.assign(1, std::vector<uint32_t>(16, float_bits(std::ldexp(1.0f, -76))));
    tiny.gain.assign(16, 1.0f);
    VectorBody norm = edge_body(VecOp::kRmsNorm, 1, 16);
    norm.eps        = bits_float(1);
    edge_case(b, norm, tiny, tag++);
  }

  // FP8 and INT8 at and past their limits
  {
    VecData data;
    data.x = {fp32_row({448.0f, 449.0f, 464.0f, 464.5f, 480.0f, 1e30f, kInfinity, -kInfinity, kNotANumber, -448.0f,
                        -460.0f, std::ldexp(1.0f, -10), -0.0f, 127.5f, 126.5f, -128.5f})};
    VectorBody body = edge_body(VecOp::kRequant, 1, 16, VecFmt::kFp8);
    edge_case(b, body, data, tag++);
    body.out_fmt = VecFmt::kInt8;
    edge_case(b, body, data, tag++);

    VecData codes;
    codes.x         = {{0x7E, 0xFE, 0x7F, 0xFF, 0x80, 0x00, 0x01, 0x81, 0x08, 0x77}};
    VectorBody wide = edge_body(VecOp::kDequant, 1, 10);
    wide.in_fmt     = VecFmt::kFp8;
    edge_case(b, wide, codes, tag++);
    wide.out_fmt = VecFmt::kFp8;
    wide.out_scale = 1.0f;
    codes.keep_scale = true;
    edge_case(b, wide, codes, tag++);

    VecData big;
    big.x          = {fp32_row({500.0f, 1000.0f, kInfinity, -kInfinity, kNotANumber, 447.9f, -1e9f, 0.001f})};
    big.keep_scale = true;
    VectorBody act = edge_body(VecOp::kSilu, 1, 8, VecFmt::kFp8);
    act.out_scale  = 1.0f;
    edge_case(b, act, big, tag++);
    act.out_fmt = VecFmt::kInt8;
    edge_case(b, act, big, tag++);
  }

  // NaN and infinity
  {
    VecData data;
    data.x  = {fp32_row({1.0f, kNotANumber, 2.0f, 3.0f}), fp32_row({1.0f, kInfinity, 2.0f, -3.0f}),
               fp32_row({kInfinity, -kInfinity, 0.0f, 1e30f}), fp32_row({1e30f, 2e30f, -3e30f, 1.0f})};
    data.x2 = {fp32_row({1.0f, 1.0f, kInfinity, 0.0f}), fp32_row({-kInfinity, 0.0f, 1.0f, 3e38f}),
               fp32_row({kInfinity, kInfinity, kInfinity, 0.0f}), fp32_row({3e38f, 3e38f, -3e38f, 0.0f})};
    for (VecOp op : {VecOp::kSoftmax, VecOp::kSoftmaxBlock, VecOp::kRmsNorm, VecOp::kLayerNorm, VecOp::kTopk,
                     VecOp::kSilu, VecOp::kGelu, VecOp::kAdd, VecOp::kMul}) {
      VectorBody body = edge_body(op, 4, 4);
      if (op == VecOp::kTopk) {
        body.topk_k = 4;
      }
      edge_case(b, body, data, tag++);
    }
    VectorBody sum = edge_body(VecOp::kAdd, 4, 4, VecFmt::kBf16);
    edge_case(b, sum, data, tag++);
    VectorBody gated = edge_body(VecOp::kMul, 4, 4);
    for (VecAct act : {VecAct::kSilu, VecAct::kGelu}) {
      gated.act = act;
      edge_case(b, gated, data, tag++);
    }
  }
}

// ============================================================================
// PU masks and ordering
// ============================================================================

// Each PU of the mask runs the whole command on its own data, and no other
// PU reads or writes.
void test_vector_pu_masks(Bench& b) {
  b.model.vector_built = true;
  const Config&  cfg   = b.model.config();
  const unsigned count = cfg.num_pu;
  std::vector<uint16_t> masks = {bit(0), bit(count - 1), all_pus(cfg)};
  if (count > 2) {
    masks.push_back(0x0F0Fu);
  }
  std::mt19937_64 random(0x5300);
  uint64_t        tag = 0x5300;
  for (uint16_t mask : masks) {
    b.hw.mark_first_reads();
    for (unsigned pu = 0; pu < count; ++pu) {
      b.hw.written_bytes[pu].clear();
    }
    const VecOp op = (tag % 2 == 0) ? VecOp::kRmsNorm : VecOp::kMul;
    VectorBody  body = random_body(random, op, VecFmt::kBf16, VecFmt::kFp32, VecFmt::kFp32, VecAct::kSilu);
    body.rows        = 2;
    body.cols        = 40;
    b.single(vector_command(b, body, mask, tag++));
    for (unsigned pu = 0; pu < count; ++pu) {
      const bool used = b.hw.first_ar_cycle[pu] != std::numeric_limits<uint64_t>::max();
      b.sb.check(used == is_member(mask, pu), "PU " + std::to_string(pu) + (used ? " read" : " did not read") +
                                                  " for a VECTOR on mask " + hex_text(mask));
      const bool wrote = !b.hw.written_bytes[pu].empty();
      b.sb.check(wrote == is_member(mask, pu), "PU " + std::to_string(pu) + (wrote ? " wrote" : " did not write") +
                                                   " for a VECTOR on mask " + hex_text(mask));
    }
  }
}

CmdSlot with_x(const CmdSlot& slot, uint64_t address, uint32_t stride) {
  GemmArgs args = decode_gemm(slot);
  args.x_addr   = address;
  args.x_stride = stride;
  return encode_gemm(decode_header(slot), args);
}

// Section 7.3 with reads faster than write responses: GEMM into VECTOR into
// GEMM on one PU, an in-place VECTOR, two VECTORs on one Y, and VECTOR
// results that a BROADCAST and a REDUCE carry to the other PU.
void test_vector_ordering(Bench& b) {
  b.model.vector_built = true;
  const Config& cfg    = b.model.config();
  const unsigned last  = cfg.num_pu - 1;

  // GEMM Y (FP32) is RMSNORM's X, whose FP8 Y is the next GEMM's X
  const CmdSlot  producer = b.sb.gemm(spec(8, 64, 96, kInt8, kOutFp32, 1, kDfOs), 0x5400);
  const GemmArgs made     = decode_gemm(producer);
  VecData        chained;
  chained.x_addr     = made.y_addr;
  chained.x_stride   = made.y_stride;
  chained.keep_scale = true;
  VectorBody norm    = edge_body(VecOp::kRmsNorm, 8, 96, VecFmt::kFp8);
  norm.out_scale     = 64.0f;
  const CmdSlot normed = vector_command(b, norm, 1, 0x5401, chained);
  const VectorBody normed_body = vector_decode(normed.words.data());
  const CmdSlot consumer = with_x(b.sb.gemm(spec(8, 96, 40, kFp8, kOutBf16, 1), 0x5402), normed_body.y_addr,
                                  normed_body.y_stride);
  b.sb.stage(producer);
  b.sb.stage(normed);
  b.sb.stage(consumer);

  // in place, then a second VECTOR that reads the result
  VecData    place_data;
  VectorBody silu      = edge_body(VecOp::kSilu, 3, 200);
  const CmdSlot first  = vector_command(b, silu, 1, 0x5403, place_data);
  VectorBody    first_body = vector_decode(first.words.data());
  VecData       again;
  again.x_addr   = first_body.x_addr;
  again.x_stride = first_body.x_stride;
  again.y_addr   = first_body.x_addr;
  again.y_stride = first_body.x_stride;
  const CmdSlot in_place = vector_command(b, edge_body(VecOp::kGelu, 3, 200), 1, 0x5404, again);
  VecData reader;
  reader.x_addr   = first_body.x_addr;
  reader.x_stride = first_body.x_stride;
  VectorBody quant = edge_body(VecOp::kDequant, 3, 200, VecFmt::kBf16);
  quant.scale      = 0.5f;
  const CmdSlot read_back = vector_command(b, quant, 1, 0x5405, reader);

  // two commands writing one Y, the later one must remain
  VecData same_y;
  same_y.y_addr   = vector_decode(read_back.words.data()).y_addr;
  same_y.y_stride = vector_decode(read_back.words.data()).y_stride;
  const CmdSlot overwrite = vector_command(b, edge_body(VecOp::kSilu, 3, 200, VecFmt::kBf16), 1, 0x5406, same_y);
  b.sb.stage(first);
  b.sb.stage(in_place);
  b.sb.stage(read_back);
  b.sb.stage(overwrite);
  b.sb.doorbell();
  b.sb.drain(7, kDrainBudget);

  // VECTOR on PU 0, BROADCAST of its Y to every PU, VECTOR on the last PU
  VectorBody add = edge_body(VecOp::kAdd, 4, 64);
  add.in2_fmt    = VecFmt::kBf16;
  const CmdSlot sum       = vector_command(b, add, bit(0), 0x5407);
  const VectorBody summed = vector_decode(sum.words.data());
  BroadcastArgs copy;
  copy.rows       = summed.rows;
  copy.row_bytes  = 4 * summed.cols;
  copy.src_pu     = 0;
  copy.src_addr   = summed.y_addr;
  copy.src_stride = summed.y_stride;
  copy.dst_stride = summed.y_stride;
  copy.dst_addr   = b.sb.allocate(uint64_t{copy.rows} * copy.dst_stride);
  Header header;
  header.opcode  = kOpBroadcast;
  header.pu_mask = all_pus(cfg);
  header.tag     = 0x5408;
  const CmdSlot spread = encode_broadcast(header, copy);
  VecData       copied;
  copied.x_addr   = copy.dst_addr;
  copied.x_stride = copy.dst_stride;
  const CmdSlot after = vector_command(b, edge_body(VecOp::kSoftmax, 4, 64), bit(last), 0x5409, copied);
  b.sb.stage(sum);
  b.sb.stage(spread);
  b.sb.stage(after);
  b.sb.doorbell();
  b.sb.drain(3, kDrainBudget);

  // REDUCE to the last PU, SiLU of the sums there, then a GEMM on PU 0
  ReduceSpec rspec = target_block(all_pus(cfg), last);
  rspec.rows       = 2;
  rspec.cols       = 64;
  rspec.scale      = std::ldexp(1.0f, -40);
  const CmdSlot reduced = reduce_command(b, rspec, 0x540A);
  const ReduceArgs rargs = decode_reduce(reduced);
  VecData    sums;
  sums.x_addr   = rargs.dst_addr;
  sums.x_stride = rargs.dst_stride;
  const CmdSlot activated = vector_command(b, edge_body(VecOp::kSilu, 2, 64), bit(last), 0x540B, sums);
  b.sb.stage(reduced);
  b.sb.stage(activated);
  b.sb.stage(b.sb.gemm(spec(4, 64, 32, kInt8, kOutFp32, bit(0)), 0x540C));
  b.sb.doorbell();
  b.sb.drain(3, kDrainBudget);

  // semaphores between PUs, as software orders a producer and a consumer
  Header signal;
  signal.sem_signal_en     = true;
  signal.sem_signal_idx    = 4;
  signal.sem_signal_amount = 1;
  VecData    shared;
  VectorBody scaled = edge_body(VecOp::kDequant, 2, 128);
  scaled.scale      = 3.0f;
  const CmdSlot made_sum = vector_command(b, scaled, bit(0), 0x540D, shared, &signal);
  Header wait;
  wait.sem_wait_en    = true;
  wait.sem_wait_idx   = 4;
  wait.sem_wait_value = 1;
  const CmdSlot waiter = vector_command(b, edge_body(VecOp::kGelu, 2, 128), bit(last), 0x540E, VecData(), &wait);
  b.sb.stage(made_sum);
  b.sb.stage(waiter);
  b.sb.stage(plain(kOpBarrier, 0x540F, 0));
  b.sb.doorbell();
  b.sb.drain(3, kDrainBudget);
}

// ============================================================================
// Backpressure, errors and resets
// ============================================================================

bool unbuilt_operator(VecOp op) {
  return op == VecOp::kLayerNorm || op == VecOp::kTopk || op == VecOp::kSoftmaxBlock;
}

// Three rounds of eight operators on masks of one and both PUs under one
// doorbell each. Every body is drawn in both cases, so each command keeps its
// shape, formats, mask and tag, and a case stages either the operators that
// the PU runs, with a GEMM behind them, or the others.
void vector_backpressure(Bench& b, bool built) {
  b.model.vector_built = true;
  std::mt19937_64 random(0x5500);
  uint64_t        tag = 0x5500;
  const VecOp     ops[] = {VecOp::kSoftmax, VecOp::kLayerNorm, VecOp::kRotary, VecOp::kAdd, VecOp::kMul,
                           VecOp::kRequant, VecOp::kTopk, VecOp::kSoftmaxBlock};
  for (unsigned round = 0; round < 3 && !b.sb.hung; ++round) {
    unsigned staged = 0;
    for (VecOp op : ops) {
      const VecFmt in  = kEveryFormat[(round + tag) % 4];
      const VecFmt out = out_formats(op)[(round + tag) % out_formats(op).size()];
      VectorBody   body = random_body(random, op, in, out, kEveryFormat[round], VecAct::kGelu);
      if (unbuilt_operator(op) != built) {
        b.sb.stage(vector_command(b, body, static_cast<uint16_t>(1u + tag % all_pus(b.model.config())), tag));
        ++staged;
      }
      ++tag;
    }
    if (built) {
      b.sb.stage(b.sb.gemm(spec(8, 96, 48, kInt8, kOutBf16, 1), tag));
      ++staged;
    }
    ++tag;
    b.sb.doorbell();
    b.sb.drain(staged, 4 * kDrainBudget);
  }
  check_stalls(b);
}

void test_vector_backpressure(Bench& b) {
  vector_backpressure(b, true);
}

void test_vector_backpressure_layernorm_topk_block(Bench& b) {
  vector_backpressure(b, false);
}

// Runs until every armed fault has been hit, or the block has nothing left
// to do, halted or not, so a design that never issues the faulty burst
// ends the wait early.
void await_faults_or_idle(Bench& b) {
  const uint64_t end = b.hw.cycle() + kDrainBudget;
  while (b.hw.cycle() < end) {
    b.hw.run(200);
    if (std::all_of(b.hw.faults.begin(), b.hw.faults.end(), [](const PortFault& fault) { return fault.hit; })) {
      return;
    }
    if ((b.hw.apb_read(kRegStatus) & kStatusBusy) == 0) {
      return;
    }
  }
}

// A long element-wise command on one PU, 16 units of FP32 ADD
CmdSlot long_vector(Bench& b, unsigned pu, uint64_t tag) {
  VectorBody body = edge_body(VecOp::kAdd, 4, 4096);
  return vector_command(b, body, bit(pu), tag);
}

// An error response on a read or on a write in the middle of the operator.
// The command fails with the specified code and address, later commands are
// aborted, and the PU runs a clean GEMM afterwards, after a clean LAYERNORM
// when asked.
void vector_error(Bench& b, bool write, bool layernorm) {
  b.model.vector_built = true;
  b.sb.irregular       = true;
  const unsigned pu    = b.model.config().num_pu - 1;
  const CmdSlot  target = long_vector(b, pu, 0x5600);
  const VectorBody body = vector_decode(target.words.data());
  b.sb.stage(target, false);
  b.sb.stage(vector_command(b, edge_body(VecOp::kSilu, 2, 100), bit(pu), 0x5601), false);
  b.sb.stage(plain(kOpNop, 0x5602), false);

  PortFault fault;
  fault.armed   = true;
  fault.pu      = pu;
  fault.write   = write;
  fault.resp    = 2;
  fault.address = write ? body.y_addr + 2 * body.y_stride + 4 * 2100 : body.x2_addr + 2 * body.x2_stride + 4 * 3000;
  b.hw.faults   = {fault};
  b.sb.doorbell();
  await_faults_or_idle(b);
  const PortFault& seen = b.hw.faults[0];
  b.sb.check(seen.hit, "the failing burst was issued");
  if (!seen.hit) {
    b.sb.drain(static_cast<unsigned>(b.sb.queue.size()), kDrainBudget);
    return;
  }
  b.sb.check(b.hw.write_bursts(pu) > 0, "the PU had written results before the fault");
  b.model.faults.push_back(HbmFault{pu, fault.address, write ? kErrWrSlverr : kErrRdSlverr, seen.hit_addr});
  check_halt_and_recover(b, 1);

  if (layernorm) {
    b.single(vector_command(b, edge_body(VecOp::kLayerNorm, 3, 300), bit(pu), 0x5603));
  }
  b.single(b.sb.gemm(spec(8, 64, 32, kInt8, kOutFp32, bit(pu)), 0x5604));
}

void test_vector_slverr_read(Bench& b) {
  vector_error(b, false, false);
}

void test_vector_slverr_write(Bench& b) {
  vector_error(b, true, false);
}

void test_vector_slverr_read_layernorm(Bench& b) {
  vector_error(b, false, true);
}

void test_vector_slverr_write_layernorm(Bench& b) {
  vector_error(b, true, true);
}

// Engine reset while both PUs are in the middle of a VECTOR with write
// bursts open, then a clean VECTOR on each PU.
void test_vector_engine_reset(Bench& b) {
  b.model.vector_built = true;
  b.sb.irregular       = true;
  const unsigned count = b.model.config().num_pu;
  b.sb.stage(long_vector(b, 0, 0x5700));
  b.sb.stage(long_vector(b, count - 1, 0x5701));
  b.sb.doorbell();
  uint64_t waited = 0;
  while (!(b.hw.write_bursts(0) >= 8 && b.hw.writes_open(0) && b.hw.writes_open(count - 1)) &&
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
  b.single(vector_command(b, edge_body(VecOp::kSoftmax, 2, 100), bit(0), 0x5702));
  b.single(vector_command(b, edge_body(VecOp::kRmsNorm, 2, 100), bit(count - 1), 0x5703));
}

// A GEMM on PU 0 fails with a delayed response while a later VECTOR runs on
// the last PU, so the VECTOR is cancelled in the middle and retires ABORTED.
void test_vector_abort(Bench& b) {
  b.model.vector_built = true;
  b.sb.irregular       = true;
  const unsigned last  = b.model.config().num_pu - 1;
  const CmdSlot  failing = b.sb.gemm(spec(16, 512, 96, kInt8, kOutFp32, bit(0)), 0x5800);
  b.sb.stage(failing, false);
  b.sb.stage(long_vector(b, last, 0x5801), false);
  b.sb.stage(plain(kOpNop, 0x5802), false);
  PortFault fault;
  fault.armed   = true;
  fault.pu      = 0;
  fault.resp    = 2;
  fault.address = decode_gemm(failing).x_addr;
  fault.delay   = 900;
  b.hw.faults   = {fault};
  b.sb.doorbell();
  await_faults(b);
  b.sb.check(b.hw.faults[0].hit, "the failing read was issued");
  b.model.faults.push_back(HbmFault{0, fault.address, kErrRdSlverr, b.hw.faults[0].hit_addr});
  uint64_t waited = 0;
  while ((b.hw.apb_read(kRegStatus) & kStatusErrHalt) == 0 && waited++ < kDrainBudget) {
  }
  b.sb.check(b.hw.write_bursts(last) > 0, "the VECTOR had started writing when the GEMM failed");
  check_halt_and_recover(b, 1);
  b.single(vector_command(b, edge_body(VecOp::kGelu, 2, 100), bit(last), 0x5803));
}

// ============================================================================
// Legality
// ============================================================================

uint64_t with_field(uint64_t word, unsigned low, unsigned width, uint64_t value) {
  const uint64_t mask = (width == 64 ? ~0ull : ((1ull << width) - 1)) << low;
  return (word & ~mask) | ((value << low) & mask);
}

struct Illegal {
  const char*                       rule;
  CmdSlot                           base;
  std::function<void(CmdSlot&)>     patch;
};

// Each rule of section 6.5 on a legal command, one at a time. The model must
// call the patched command illegal, and the block must retire it FAILED with
// ILLEGAL_CMD, log it and halt.
void test_vector_illegal(Bench& b) {
  b.model.vector_built = true;
  const Config&  cfg   = b.model.config();
  const unsigned count = cfg.num_pu;
  auto base = [&](VectorBody body, uint64_t tag) { return vector_command(b, body, 1, tag); };

  VectorBody softmax = edge_body(VecOp::kSoftmax, 2, 40);
  VectorBody silu    = edge_body(VecOp::kSilu, 2, 40);
  VectorBody add     = edge_body(VecOp::kAdd, 2, 40);
  VectorBody mul     = edge_body(VecOp::kMul, 2, 40);
  VectorBody norm    = edge_body(VecOp::kRmsNorm, 2, 40);
  VectorBody layer   = edge_body(VecOp::kLayerNorm, 2, 40);
  VectorBody block   = edge_body(VecOp::kSoftmaxBlock, 2, 40);
  VectorBody rotary  = edge_body(VecOp::kRotary, 2, 32);
  rotary.head_dim    = 8;
  VectorBody requant = edge_body(VecOp::kRequant, 2, 40, VecFmt::kFp8);
  VectorBody topk    = edge_body(VecOp::kTopk, 2, 16);
  topk.topk_k        = 2;
  VectorBody fp8_out = edge_body(VecOp::kSilu, 2, 40, VecFmt::kFp8);
  VectorBody lengths = edge_body(VecOp::kSilu, 2, 40);
  lengths.len_en     = true;
  VectorBody entry   = edge_body(VecOp::kRequant, 1, 128, VecFmt::kFp8);
  entry.y_layout     = kVecLayoutColumn;
  VecData column;
  column.y_addr = b.sb.allocate(8192) + 4096 + 7;

  const CmdSlot s_softmax = base(softmax, 0x5900);
  const CmdSlot s_silu    = base(silu, 0x5901);
  const CmdSlot s_add     = base(add, 0x5902);
  const CmdSlot s_mul     = base(mul, 0x5903);
  const CmdSlot s_norm    = base(norm, 0x5904);
  const CmdSlot s_layer   = base(layer, 0x5905);
  const CmdSlot s_block   = base(block, 0x5906);
  const CmdSlot s_rotary  = base(rotary, 0x5907);
  const CmdSlot s_requant = base(requant, 0x5908);
  const CmdSlot s_topk    = base(topk, 0x5909);
  const CmdSlot s_fp8     = base(fp8_out, 0x590A);
  const CmdSlot s_lengths = base(lengths, 0x590B);
  const CmdSlot s_entry   = vector_command(b, entry, 1, 0x590C, column);

  auto w = [](unsigned word, unsigned low, unsigned width, uint64_t value) {
    return [=](CmdSlot& slot) { slot.words[word] = with_field(slot.words[word], low, width, value); };
  };
  auto add_to = [](unsigned word, uint64_t amount) {
    return [=](CmdSlot& slot) { slot.words[word] += amount; };
  };

  const std::vector<Illegal> cases = {
      {"PU_MASK zero", s_silu, w(0, 32, 16, 0)},
      {"PU_MASK past num_pu", s_silu, w(0, 32, 16, count < 16 ? 1u << count : 0)},
      {"DATAFLOW nonzero", s_silu, w(0, 48, 2, 1)},
      {"POLICY nonzero", s_silu, w(0, 50, 3, 1)},
      {"OP 0x00", s_silu, w(3, 0, 8, 0x00)},
      {"OP 0x0D", s_silu, w(3, 0, 8, 0x0D)},
      {"OP 0xFF", s_silu, w(3, 0, 8, 0xFF)},
      {"reserved word 3 bit 19", s_silu, w(3, 19, 1, 1)},
      {"reserved word 3 bits 31:24", s_silu, w(3, 24, 8, 0x80)},
      {"reserved word 3 bits 63:48", s_silu, w(3, 48, 16, 1)},
      {"reserved word 14 bits 63:32", s_silu, w(14, 32, 32, 1)},
      {"reserved word 15", s_silu, w(15, 0, 64, 1)},
      {"IN2_FMT unused", s_silu, w(3, 10, 2, 1)},
      {"X2_ADDR unused", s_silu, w(7, 0, 64, 0x100000)},
      {"X2_STRIDE unused", s_silu, w(13, 32, 32, 256)},
      {"ACT unused", s_add, w(3, 14, 2, 1)},
      {"LEN_EN on ROTARY", s_rotary, w(3, 16, 1, 1)},
      {"LEN_ADDR without LEN_EN", s_silu, w(11, 0, 64, 0x100000)},
      {"CHAN_EN unused", s_add, w(3, 17, 1, 1)},
      {"TOPK_K unused", s_softmax, w(3, 20, 4, 1)},
      {"TOPK_ALL unused", s_softmax, w(3, 18, 1, 1)},
      {"HEAD_DIM unused", s_softmax, w(4, 16, 16, 8)},
      {"SCALE unused", s_add, w(4, 32, 32, 0x3F800000)},
      {"EPS unused", s_silu, w(5, 0, 32, 0x3F800000)},
      {"OUT_SCALE with FP32 output", s_silu, w(5, 32, 32, 0x3F800000)},
      {"OUT_SCALE on REQUANT", s_requant, w(5, 32, 32, 0x3F800000)},
      {"P_ADDR unused", s_silu, w(9, 0, 64, 0x100000)},
      {"B_ADDR unused", s_norm, w(10, 0, 64, 0x100000)},
      {"AUX_ADDR unused", s_add, w(12, 0, 64, 0x100000)},
      {"ROWS zero", s_silu, w(3, 32, 16, 0)},
      {"COLS zero", s_silu, w(4, 0, 16, 0)},
      {"ACT 3", s_mul, w(3, 14, 2, 3)},
      {"X_ADDR bit 32", s_silu, w(6, 32, 1, 1)},
      {"Y_ADDR bit 40", s_silu, w(8, 40, 1, 1)},
      {"X past 2^32", s_silu, w(6, 0, 64, (1ull << 32) - 64)},
      {"Y past 2^32", s_silu, w(8, 0, 64, (1ull << 32) - 128)},
      {"LEN past 2^32", s_lengths, [](CmdSlot& slot) {
         slot.words[11] = (1ull << 32) - 64;
         slot.words[3]  = with_field(slot.words[3], 32, 16, 17);
       }},
      {"state past 2^32", s_block, [](CmdSlot& slot) {
         slot.words[12] = (1ull << 32) - 64;
         slot.words[3]  = with_field(slot.words[3], 32, 16, 5);
       }},
      {"X_ADDR misaligned", s_silu, add_to(6, 32)},
      {"X2_ADDR misaligned", s_add, add_to(7, 8)},
      {"Y_ADDR misaligned", s_silu, add_to(8, 4)},
      {"P_ADDR misaligned", s_norm, add_to(9, 16)},
      {"B_ADDR misaligned", s_layer, add_to(10, 32)},
      {"LEN_ADDR misaligned", s_lengths, add_to(11, 4)},
      {"AUX_ADDR misaligned", s_block, add_to(12, 16)},
      {"X_STRIDE misaligned", s_silu, add_to(13, 32)},
      {"X2_STRIDE misaligned", s_add, add_to(13, 32ull << 32)},
      {"Y_STRIDE misaligned", s_silu, add_to(14, 16)},
      {"X_STRIDE below a row", s_silu, w(13, 0, 32, 64)},
      {"X2_STRIDE below a row", s_add, w(13, 32, 32, 64)},
      {"Y_STRIDE below a row", s_silu, w(14, 0, 32, 128)},
      {"TOPK Y_STRIDE below 8 TOPK_K", s_topk, [](CmdSlot& slot) {
         slot.words[3] = with_field(slot.words[3], 20, 4, 8);
         slot.words[4] = with_field(slot.words[4], 0, 16, 16);
         slot.words[14] = 0;
       }},
      {"SOFTMAX row above a slot", s_softmax, [](CmdSlot& slot) {
         slot.words[4] = with_field(slot.words[4], 0, 16, 8193);
         slot.words[3] = with_field(slot.words[3], 32, 16, 1);
       }},
      {"SOFTMAX_BLOCK row above a slot less a state beat", s_block, [](CmdSlot& slot) {
         slot.words[4] = with_field(slot.words[4], 0, 16, 8177);
         slot.words[3] = with_field(slot.words[3], 32, 16, 1);
       }},
      {"LAYERNORM P, B and LEN above 64 KB", s_layer,
       [](CmdSlot& slot) {
         slot.words[4]  = with_field(slot.words[4], 0, 16, 8192);
         slot.words[3]  = with_field(slot.words[3], 16, 1, 1);
         slot.words[3]  = with_field(slot.words[3], 32, 16, 1);
         slot.words[11] = 0x40000;
       }},
      {"SCALE zero", s_softmax, w(4, 32, 32, 0)},
      {"SCALE infinite", s_softmax, w(4, 32, 32, 0x7F800000)},
      {"SCALE NaN", s_softmax, w(4, 32, 32, 0x7FC00000)},
      {"OUT_SCALE zero", s_fp8, w(5, 32, 32, 0)},
      {"OUT_SCALE NaN", s_fp8, w(5, 32, 32, 0xFFC00000)},
      {"EPS zero", s_norm, w(5, 0, 32, 0)},
      {"EPS negative", s_norm, w(5, 0, 32, 0xBF800000)},
      {"EPS infinite", s_layer, w(5, 0, 32, 0x7F800000)},
      {"REQUANT OUT_FMT FP32", s_requant, w(3, 12, 2, 0)},
      {"REQUANT OUT_FMT BF16", s_requant, w(3, 12, 2, 1)},
      {"TOPK OUT_FMT BF16", s_topk, w(3, 12, 2, 1)},
      {"TOPK COLS 65", s_topk, [](CmdSlot& slot) {
         slot.words[4] = with_field(slot.words[4], 0, 16, 65);
         slot.words[3] = with_field(slot.words[3], 32, 16, 1);
       }},
      {"TOPK_K zero", s_topk, w(3, 20, 4, 0)},
      {"TOPK_K 9", s_topk, w(3, 20, 4, 9)},
      {"TOPK_K above COLS", s_topk, [](CmdSlot& slot) { slot.words[4] = with_field(slot.words[4], 0, 16, 1); }},
      {"HEAD_DIM zero", s_rotary, w(4, 16, 16, 0)},
      {"HEAD_DIM odd", s_rotary, w(4, 16, 16, 7)},
      {"HEAD_DIM 514", s_rotary, [](CmdSlot& slot) {
         slot.words[4] = with_field(slot.words[4], 16, 16, 514);
         slot.words[4] = with_field(slot.words[4], 0, 16, 514);
         slot.words[13] = 4096;
         slot.words[14] = 4096;
       }},
      {"COLS not a multiple of HEAD_DIM", s_rotary, w(4, 0, 16, 36)},
      {"Y_LAYOUT 3", s_entry, w(3, 24, 2, 3)},
      {"Y_LAYOUT on DEQUANT", s_entry, [](CmdSlot& slot) {
         slot.words[3] = with_field(slot.words[3], 0, 8, 0x08);
         slot.words[5] = with_field(slot.words[5], 32, 32, 0x3F800000);
       }},
      {"Y_LAYOUT with BF16 output", s_entry, w(3, 12, 2, 1)},
      {"Y_LAYOUT with COLS 127", s_entry, w(4, 0, 16, 127)},
      {"column entry at Y_ADDR mod 4096 of 32", s_entry, add_to(8, 25)},
      {"column entry with Y_STRIDE", s_entry, w(14, 0, 32, 256)},
      {"pieces entry off a 32-byte boundary", s_entry, [](CmdSlot& slot) {
         slot.words[3]  = with_field(slot.words[3], 24, 2, 2);
         slot.words[14] = 2048;
       }},
      {"pieces entry with Y_STRIDE 128", s_entry, [](CmdSlot& slot) {
         slot.words[3]  = with_field(slot.words[3], 24, 2, 2);
         slot.words[8]  = slot.words[8] - 7;
         slot.words[14] = 128;
       }},
  };

  // the bases are legal and run
  for (const CmdSlot& slot : {s_softmax, s_silu, s_add, s_mul, s_norm, s_layer, s_block, s_rotary, s_requant, s_topk,
                              s_fp8, s_lengths, s_entry}) {
    b.single(slot);
  }

  // every case is illegal to the model before any runs
  for (const Illegal& entry : cases) {
    CmdSlot slot = entry.base;
    entry.patch(slot);
    const Header     header = decode_header(slot);
    const VectorBody body   = vector_decode(slot.words.data());
    const bool       legal =
        vector_legal(body, slot.words.data(), header.pu_mask, header.dataflow, header.policy, count);
    b.sb.check(!legal, std::string("the model calls the case legal: ") + entry.rule);
  }

  uint64_t tag = 0x5980;
  for (const Illegal& entry : cases) {
    CmdSlot slot = entry.base;
    entry.patch(slot);
    slot.words[1] = tag++;
    b.sb.stage(slot);
    b.sb.stage(plain(kOpNop, tag++));
    b.sb.doorbell();
    b.sb.drain_halted(kDrainBudget);
    const auto retired = std::find_if(b.sb.outcomes.begin(), b.sb.outcomes.end(), [&](const Outcome& outcome) {
      return outcome.record.tag == slot.words[1];
    });
    b.sb.check(retired != b.sb.outcomes.end() && retired->record.status == kStatusFailed &&
                   retired->record.err_code == kErrIllegalCmd,
               std::string("the case retires FAILED with ILLEGAL_CMD: ") + entry.rule);
    b.sb.check_error_log();
    b.sb.clear_error();
    b.sb.drain(static_cast<unsigned>(b.sb.queue.size()), kDrainBudget);
    b.hw.apb_write(kRegIrqStatus, kIrqErrorBit);
    b.model.write_irq_status(kIrqErrorBit);
    if (b.sb.hung) {
      return;
    }
  }
  b.single(vector_command(b, edge_body(VecOp::kGelu, 2, 40), 1, tag));
}

// ============================================================================
// Decoder layer
// ============================================================================

// One layer on PU 0 and one on the last PU, their commands interleaved in one
// ring, each step reading what the step before it wrote on the same PU
// (section 7.3). The first layer's last step signals a semaphore when it
// retires, which a SEMAPHORE WAIT after the layers takes before a closing
// BARRIER. The interleaved steps are held only to the sum of their bounds,
// so a third layer then runs one step per doorbell. Attention is not built,
// and the rotated queries requantized to FP8 stand in for its output.
void test_decoder_layer(Bench& b) {
  b.model.vector_built = true;
  const Config&    cfg  = b.model.config();
  const LayerShape shape;
  const Layer      first  = build_layer(cfg.array_dim, 0, 0x1A7E, b.sb.allocate(1 << 21), shape);
  const Layer      second = build_layer(cfg.array_dim, cfg.num_pu - 1, 0x2B8F, b.sb.allocate(1 << 21), shape);
  for (const Layer* layer : {&first, &second}) {
    for (const auto& block : layer->blocks) {
      preload(b, layer->pu, block.first, block.second);
    }
  }

  for (size_t i = 0; i < first.steps.size(); ++i) {
    CmdSlot mine = first.steps[i].slot;
    if (i + 1 == first.steps.size()) {
      Header header            = decode_header(mine);
      header.sem_signal_en     = true;
      header.sem_signal_idx    = 11;
      header.sem_signal_amount = 1;
      const CmdSlot head       = encode_header(header);
      std::copy(head.words.begin(), head.words.begin() + 3, mine.words.begin());
    }
    b.sb.stage(mine);
    b.sb.stage(second.steps[i].slot);
    if (i % 3 == 2) {
      b.sb.doorbell();
    }
  }
  b.sb.doorbell();
  b.sb.drain(static_cast<unsigned>(b.sb.queue.size()), 8 * kDrainBudget);
  b.sb.stage(semaphore(kSemWait, 11, 1, 0x5A00));
  b.sb.stage(plain(kOpBarrier, 0x5A01, 0));
  b.sb.doorbell();
  b.sb.drain(2, kDrainBudget);
  b.sb.check(b.model.sem[11] == 1, "the first layer signalled its semaphore");

  // a third layer one step at a time, each step against its own bound
  const Layer third = build_layer(cfg.array_dim, 0, 0x3C90, b.sb.allocate(1 << 21), shape);
  for (const auto& block : third.blocks) {
    preload(b, third.pu, block.first, block.second);
  }
  for (const LayerStep& step : third.steps) {
    b.single(step.slot);
    if (b.sb.hung) {
      return;
    }
  }
}

// ============================================================================
// Fixed-to-FP32 converter near 2^51 and at the other extremes
// ============================================================================

// FP32 of a 64-bit two's complement value times 2^shift, rounded to nearest
// even, by integer arithmetic alone
uint32_t fp32_of_lane(uint64_t lane, int shift) {
  if (lane == 0) {
    return 0;
  }
  const bool negative  = (lane >> 63) != 0;
  uint64_t   magnitude = negative ? 0 - lane : lane;
  int        top       = 63 - __builtin_clzll(magnitude);
  uint64_t   significand;
  if (top <= 23) {
    significand = magnitude << (23 - top);
  } else {
    const int      cut  = top - 23;
    const uint64_t rest = magnitude & ((1ull << cut) - 1);
    const uint64_t half = 1ull << (cut - 1);
    significand         = magnitude >> cut;
    if (rest > half || (rest == half && (significand & 1u) != 0)) {
      ++significand;
    }
    if (significand == (1ull << 24)) {
      significand >>= 1;
      ++top;
    }
  }
  return (negative ? 0x80000000u : 0u) | static_cast<uint32_t>(top + shift + 127) << 23 |
         static_cast<uint32_t>(significand & 0x7FFFFFu);
}

// Column sums on both sides of each rounding boundary near 2^51 and 2^52,
// ties to even and odd, the INT64 ends and small ties. Each sum is split
// over every PU with random parts, so that only the 64-bit total is exact.
void test_reduce_converter_extremes(Bench& b) {
  const Config&  cfg   = b.model.config();
  const unsigned count = cfg.num_pu;
  const uint64_t p51   = 1ull << 51;
  const uint64_t p52   = 1ull << 52;
  std::vector<uint64_t> sums = {
      p51, p51 - 1, p51 + (1ull << 27), p51 + (1ull << 27) + 1, p51 + 3 * (1ull << 27), p51 - (1ull << 26),
      p51 - (1ull << 26) - 1, p51 + (1ull << 28) - 1, (1ull << 50) + (1ull << 26), (1ull << 50) + 3 * (1ull << 26),
      p52 - 1, p52 + (1ull << 28), p52 + 3 * (1ull << 28), (1ull << 62) + (1ull << 38), (1ull << 62) + (1ull << 38) + 1,
      0x8000000000000000ull, 0x8000000000000001ull, 0x7FFFFFFFFFFFFFFFull, (1ull << 24) + 1, (1ull << 24) + 3, 1, 0};
  const size_t positive = sums.size();
  for (size_t i = 0; i < positive; ++i) {
    if (sums[i] != 0 && sums[i] != 0x8000000000000000ull) {
      sums.push_back(0 - sums[i]);
    }
  }

  const uint32_t cols = static_cast<uint32_t>(sums.size());
  std::uniform_int_distribution<uint64_t> part;
  for (uint8_t dtype : {kInt8, kFp8}) {
    ReduceArgs args;
    args.rows       = 1;
    args.cols       = cols;
    args.root       = count - 1 - dtype;
    args.dtype      = dtype;
    args.out_fmt    = kOutFp32;
    args.scale      = float_bits(1.0f);
    args.src_stride = static_cast<uint32_t>(round_up(8ull * cols, 256));
    args.dst_stride = static_cast<uint32_t>(round_up(4ull * cols, 64));
    args.src_addr   = b.sb.allocate(args.src_stride);
    args.dst_addr   = b.sb.allocate(args.dst_stride);
    std::vector<std::vector<uint8_t>> rows(count, std::vector<uint8_t>(8ull * cols));
    for (uint32_t c = 0; c < cols; ++c) {
      uint64_t rest = sums[c];
      for (unsigned pu = 0; pu < count; ++pu) {
        const uint64_t value = pu + 1 == count ? rest : part(b.sb.random);
        rest -= value;
        for (unsigned k = 0; k < 8; ++k) {
          rows[pu][8ull * c + k] = static_cast<uint8_t>(value >> (8 * k));
        }
      }
    }
    for (unsigned pu = 0; pu < count; ++pu) {
      preload(b, pu, args.src_addr, rows[pu]);
    }
    Header header;
    header.opcode  = kOpReduce;
    header.pu_mask = all_pus(cfg);
    header.tag     = 0x5B00 + dtype;
    b.single(encode_reduce(header, args));

    const int shift = dtype == kInt8 ? 0 : -18;
    unsigned  wrong = 0;
    for (uint32_t c = 0; c < cols; ++c) {
      const uint32_t got  = b.hw.memory[args.root].read_u32(args.dst_addr + 4ull * c);
      const uint32_t want = fp32_of_lane(sums[c], shift);
      if (got != want && ++wrong <= 5) {
        b.sb.check(false, "sum " + hex_text(sums[c]) + " DTYPE " + std::to_string(dtype) + " converted to " +
                              hex_text(got) + ", exact rounding gives " + hex_text(want));
      }
    }
    b.sb.check(wrong == 0, std::to_string(wrong) + " converted sums differ from exact rounding");
  }
  b.sb.check(fp32_of_lane(p51 + (1ull << 27), 0) == 0x59000000u && fp32_of_lane(p51 + 3 * (1ull << 27), 0) == 0x59000002u,
             "the reference rounds ties near 2^51 to even");
}

// ============================================================================
// List
// ============================================================================

const std::vector<TestCase>& vector_tests() {
  static const std::vector<TestCase> tests = {
      {"vector_softmax", test_vector_softmax, 150, 60, Group::kDual},
      {"vector_softmax_block", test_vector_softmax_block, 150, 60, Group::kDual},
      {"vector_rmsnorm", test_vector_rmsnorm, 150, 60, Group::kDual},
      {"vector_layernorm", test_vector_layernorm, 150, 60, Group::kDual},
      {"vector_silu", test_vector_silu, 150, 60, Group::kDual},
      {"vector_gelu", test_vector_gelu, 150, 60, Group::kDual},
      {"vector_rotary", test_vector_rotary, 150, 60, Group::kDual},
      {"vector_dequant", test_vector_dequant, 150, 60, Group::kDual},
      {"vector_requant", test_vector_requant, 150, 60, Group::kDual},
      {"vector_add", test_vector_add, 150, 60, Group::kDual},
      {"vector_mul", test_vector_mul, 150, 60, Group::kDual},
      {"vector_mul_silu", test_vector_mul_silu, 150, 60, Group::kDual},
      {"vector_mul_gelu", test_vector_mul_gelu, 150, 60, Group::kDual},
      {"vector_topk", test_vector_topk, 150, 60, Group::kDual},
      {"vector_edge_inputs", test_vector_edge_inputs, 150, 60, Group::kDual},
      {"vector_pu_masks", test_vector_pu_masks, 150, 60, Group::kBoth},
      {"vector_ordering", test_vector_ordering, 100, 250, Group::kDual},
      {"vector_backpressure", test_vector_backpressure, 150, 60, Group::kDual, Traffic::kBackpressure},
      {"vector_backpressure_layernorm_topk_block", test_vector_backpressure_layernorm_topk_block, 150, 60,
       Group::kDual, Traffic::kBackpressure},
      {"vector_slverr_read", test_vector_slverr_read, 150, 60, Group::kDual},
      {"vector_slverr_write", test_vector_slverr_write, 150, 60, Group::kDual},
      {"vector_slverr_read_layernorm", test_vector_slverr_read_layernorm, 150, 60, Group::kDual},
      {"vector_slverr_write_layernorm", test_vector_slverr_write_layernorm, 150, 60, Group::kDual},
      {"vector_engine_reset", test_vector_engine_reset, 150, 60, Group::kDual},
      {"vector_abort", test_vector_abort, 150, 60, Group::kDual},
      {"vector_illegal", test_vector_illegal, 150, 60, Group::kDual},
      {"decoder_layer", test_decoder_layer, 150, 60, Group::kDual},
      {"reduce_converter_extremes", test_reduce_converter_extremes, 150, 60, Group::kBoth},
  };
  return tests;
}
