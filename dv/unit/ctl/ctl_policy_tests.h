// ============================================================================
// ctl_policy_tests.h : POLICY 0 table, ROOT and MOE legality tests
// ============================================================================

// ============================================================================
// GEMM cases
// ============================================================================

// Outcome of a case by hand from the selection table and the legality rules,
// a policy number or one of the two values below
constexpr int kExpectIllegal = -1;
constexpr int kExpectUnsupported = -2;

struct PolicyCase {
  std::string name;
  Slot slot;
  int expect;
};

Slot policy_gemm(uint64_t tag, unsigned mask, unsigned m, unsigned k, uint32_t n,
                 unsigned policy = 0, unsigned root = 0) {
  Slot slot = make_gemm(tag, mask, m, k, n, policy);
  const uint64_t x_stride = (uint64_t(k) + 63) / 64 * 64;
  slot.word[10] = x_stride | (uint64_t(4096) << 32);
  slot.word[12] = root;
  return slot;
}

Slot with_x_stride(Slot slot, uint32_t stride) {
  slot.word[10] = (slot.word[10] & ~0xffffffffull) | stride;
  return slot;
}

Slot with_gather(Slot slot) {
  slot.word[4] |= 1ull << 10;
  return slot;
}

std::vector<PolicyCase> policy_cases() {
  std::vector<PolicyCase> cases;
  uint64_t tag = 0x9000;
  auto add = [&](const std::string& name, const Slot& slot, int expect) {
    Slot tagged = slot;
    tagged.word[1] = tag++;
    cases.push_back({name, tagged, expect});
  };
  const int single = kSingle, os_s = kOsS, is_s = kIsS, os_st = kOsSt, is_st = kIsSt;

  // row 1 and ROOT on one PU
  add("row 1 one PU", policy_gemm(0, 0x1, 8, 64, 33), single);
  add("row 1 ROOT outside the mask", policy_gemm(0, 0x1, 8, 64, 33, 0, 1), single);
  add("single with ROOT", policy_gemm(0, 0x1, 8, 64, 33, 1, 1), kExpectIllegal);
  add("ROOT at num_pu", policy_gemm(0, 0x1, 8, 64, 33, 0, kPus), kExpectIllegal);
  add("ROOT 255", policy_gemm(0, 0x3, 8, 64, 64, 3, 255), kExpectIllegal);
  Slot slot = policy_gemm(0, 0x1, 8, 64, 33);
  slot.word[12] |= 1ull << 8;
  add("word 12 bit 8", slot, kExpectIllegal);
  add("IS-S on one PU", policy_gemm(0, 0x1, 8, 64, 32, 3), kExpectIllegal);
  add("OS-ST on one PU", policy_gemm(0, 0x1, 8, 64, 32, 4), kExpectIllegal);
  add("IS-ST on one PU", policy_gemm(0, 0x1, 8, 64, 32, 5), kExpectIllegal);

  // two PUs of one mesh row, a 1x2 grid on every build
  add("row 3", policy_gemm(0, 0x3, 8, 64, 64), os_s);
  add("row 3 X at 64 KB", policy_gemm(0, 0x3, 32, 2048, 64), os_s);
  add("row 3 X above 64 KB, row 4", policy_gemm(0, 0x3, 32, 2049, 64), is_s);
  add("row 3 N odd, row 5", policy_gemm(0, 0x3, 8, 64, 65), os_st);
  add("row 5 K above N, row 6", policy_gemm(0, 0x3, 8, 66, 65), is_st);
  add("row 4 at P x 8M", policy_gemm(0, 0x3, 8, 128, 33), is_s);
  add("row 4 below P x 8M, row 6", policy_gemm(0, 0x3, 8, 127, 33), is_st);
  add("row 4 at P x D", policy_gemm(0, 0x3, 2, 64, 33), is_s);
  add("row 4 below P x D, row 6", policy_gemm(0, 0x3, 2, 63, 33), is_st);
  add("row 4 ROOT 1", policy_gemm(0, 0x3, 8, 128, 33, 0, 1), is_s);
  add("row 5 K of one", policy_gemm(0, 0x3, 8, 1, 33), os_st);
  add("no row, N and K of one", policy_gemm(0, 0x3, 1, 1, 1), kExpectIllegal);
  add("OS-S N odd", policy_gemm(0, 0x3, 8, 64, 65, 2), kExpectIllegal);
  add("OS-S with ROOT", policy_gemm(0, 0x3, 8, 64, 64, 2, 1), kExpectIllegal);
  add("IS-S given", policy_gemm(0, 0x3, 8, 64, 64, 3, 1), is_s);
  add("IS-S K below P", policy_gemm(0, 0x3, 8, 1, 64, 3), kExpectIllegal);
  add("IS-S K at P", policy_gemm(0, 0x3, 8, 2, 64, 3), is_s);
  add("OS-ST given", policy_gemm(0, 0x3, 8, 64, 64, 4), os_st);
  add("OS-ST N below nc", policy_gemm(0, 0x3, 8, 64, 1, 4), kExpectIllegal);
  add("OS-ST with ROOT", policy_gemm(0, 0x3, 8, 64, 64, 4, 1), kExpectIllegal);
  add("IS-ST given", policy_gemm(0, 0x3, 8, 64, 64, 5), is_st);
  add("IS-ST K below nc", policy_gemm(0, 0x3, 8, 1, 64, 5), kExpectIllegal);
  add("IS-ST with ROOT", policy_gemm(0, 0x3, 8, 64, 64, 5, 1), kExpectIllegal);

  // X_STRIDE against the longest K part, here 500 of 1000 over two PUs
  add("IS-S X_STRIDE short", with_x_stride(policy_gemm(0, 0x3, 2, 1000, 64, 3), 448),
      kExpectIllegal);
  add("IS-S X_STRIDE long enough", with_x_stride(policy_gemm(0, 0x3, 2, 1000, 64, 3), 512), is_s);
  add("IS-S X_STRIDE at the longest part",
      with_x_stride(policy_gemm(0, 0x3, 2, 1024, 64, 3), 512), is_s);
  add("IS-S X_STRIDE short at M = 1", with_x_stride(policy_gemm(0, 0x3, 1, 1000, 64, 3), 64),
      is_s);
  add("row 4 X_STRIDE short", with_x_stride(policy_gemm(0, 0x3, 2, 1000, 33), 448),
      kExpectIllegal);
  add("IS-ST X_STRIDE short", with_x_stride(policy_gemm(0, 0x3, 2, 1000, 64, 5), 448),
      kExpectIllegal);
  add("OS-ST X_STRIDE of K", with_x_stride(policy_gemm(0, 0x3, 2, 1000, 64, 4), 1024), os_st);
  add("OS-ST X_STRIDE short", with_x_stride(policy_gemm(0, 0x3, 2, 1000, 64, 4), 960),
      kExpectIllegal);

  // The partitioned policies all complete UNSUPPORTED, so the X_STRIDE rule is
  // what tells them apart at the ports. Here row 6 splits K in two and row 5
  // would not.
  add("row 6 X_STRIDE of half of K", with_x_stride(policy_gemm(0, 0x3, 32, 500, 499), 256), is_st);
  add("row 5 X_STRIDE of half of K", with_x_stride(policy_gemm(0, 0x3, 32, 500, 501), 256),
      kExpectIllegal);
  add("row 5 X_STRIDE of K", with_x_stride(policy_gemm(0, 0x3, 32, 500, 501), 512), os_st);

  // X_GATHER takes row 2, and its shapes are checked as before
  add("X_GATHER one PU", with_gather(policy_gemm(0, 0x1, 8, 128, 64)), kExpectIllegal);
  add("X_GATHER with IS-S", with_gather(policy_gemm(0, 0x3, 8, 128, 64, 3)), kExpectIllegal);
  add("X_GATHER N odd", with_gather(policy_gemm(0, 0x3, 8, 128, 65)), kExpectIllegal);
  add("X_GATHER K not 64 P", with_gather(policy_gemm(0, 0x3, 8, 100, 64)), kExpectUnsupported);
  add("X_GATHER K not 64 P, ROOT 1", with_gather(policy_gemm(0, 0x3, 8, 100, 64, 0, 1)),
      kExpectUnsupported);
  add("X_GATHER OS-S with ROOT", with_gather(policy_gemm(0, 0x3, 8, 128, 64, 2, 1)),
      kExpectIllegal);

  if (kPus == 2) {
    add("ROOT 2 on two PUs", policy_gemm(0, 0x3, 8, 128, 33, 0, 2), kExpectIllegal);
    add("row 1 second PU", policy_gemm(0, 0x2, 8, 64, 33), single);
  }

  if (kPus == 4) {
    // 2x2 mesh: 0x5 is a column, 0x9 and 0x7 are not grids
    add("2x1 row 5", policy_gemm(0, 0x5, 8, 100, 33), os_st);
    add("2x1 row 6", policy_gemm(0, 0x5, 8, 10, 33), is_st);
    add("2x1 row 6 ROOT outside", policy_gemm(0, 0x5, 8, 10, 33, 0, 1), is_st);

    // N above K on a grid taller than wide takes IS-ST, which keeps K whole
    // in every member, although OS-ST fits as well
    add("2x1 row 6 X_STRIDE of half of K",
        with_x_stride(policy_gemm(0, 0x5, 2, 100, 101, 0, 1), 64), kExpectIllegal);
    add("2x1 row 6 X_STRIDE of K", with_x_stride(policy_gemm(0, 0x5, 2, 100, 101, 0, 1), 128),
        is_st);
    add("not grid row 7", policy_gemm(0, 0x9, 8, 100, 33), is_s);
    add("not grid row 7 ROOT 3", policy_gemm(0, 0x9, 8, 100, 33, 0, 3), is_s);
    add("not grid ROOT outside", policy_gemm(0, 0x9, 8, 100, 33, 0, 1), kExpectIllegal);
    add("not grid K below P", policy_gemm(0, 0x9, 8, 1, 33), kExpectIllegal);
    add("three PUs row 3", policy_gemm(0, 0x7, 8, 64, 99), os_s);
    add("three PUs row 4", policy_gemm(0, 0x7, 8, 192, 100), is_s);
    add("three PUs row 7", policy_gemm(0, 0x7, 8, 191, 100), is_s);
    add("three PUs OS-ST", policy_gemm(0, 0x7, 8, 64, 99, 4), kExpectIllegal);
    add("three PUs IS-ST", policy_gemm(0, 0x7, 8, 64, 99, 5), kExpectIllegal);
    add("2x2 row 3", policy_gemm(0, 0xF, 8, 64, 4096), os_s);
    add("2x2 row 5", policy_gemm(0, 0xF, 8, 64, 66), os_st);
    add("2x2 row 6", policy_gemm(0, 0xF, 8, 100, 66), is_st);
    add("2x2 row 4", policy_gemm(0, 0xF, 8, 256, 66, 0, 2), is_s);
  }

  if (kPus == 16) {
    // 1x3 grid
    add("1x3 row 3", policy_gemm(0, 0x0007, 8, 64, 96), os_s);
    add("1x3 row 5", policy_gemm(0, 0x0007, 8, 64, 100), os_st);
    add("1x3 row 4", policy_gemm(0, 0x0007, 8, 192, 100), is_s);
    add("1x3 row 6", policy_gemm(0, 0x0007, 8, 200, 100, 0, 5), is_st);
    add("1x3 OS-ST N below nc", policy_gemm(0, 0x0007, 8, 64, 2, 4), kExpectIllegal);
    add("1x3 OS-ST N at nc", policy_gemm(0, 0x0007, 8, 1, 3, 4), os_st);
    add("1x3 IS-ST K below nc", policy_gemm(0, 0x0007, 8, 2, 64, 5), kExpectIllegal);
    add("1x3 IS-ST K at nc", policy_gemm(0, 0x0007, 8, 3, 1, 5), is_st);
    add("1x3 row 5 X_STRIDE short of K", with_x_stride(policy_gemm(0, 0x0007, 8, 190, 200), 128),
        kExpectIllegal);
    add("1x3 row 5 X_STRIDE of K", with_x_stride(policy_gemm(0, 0x0007, 8, 190, 200), 192), os_st);
    add("1x3 IS-ST X_STRIDE short", with_x_stride(policy_gemm(0, 0x0007, 2, 1000, 64, 5), 320),
        kExpectIllegal);
    add("1x3 IS-ST X_STRIDE long enough",
        with_x_stride(policy_gemm(0, 0x0007, 2, 1000, 64, 5), 384), is_st);

    // PUs 0, 5 and 10, not a grid
    add("0x0421 row 3", policy_gemm(0, 0x0421, 8, 100, 99), os_s);
    add("0x0421 row 7", policy_gemm(0, 0x0421, 8, 100, 100), is_s);
    add("0x0421 row 7 ROOT 5", policy_gemm(0, 0x0421, 8, 100, 100, 0, 5), is_s);
    add("0x0421 ROOT outside", policy_gemm(0, 0x0421, 8, 100, 100, 0, 1), kExpectIllegal);
    add("0x0421 K below P", policy_gemm(0, 0x0421, 8, 2, 100), kExpectIllegal);
    add("0x0421 IS-S K at P", policy_gemm(0, 0x0421, 8, 3, 100, 3, 10), is_s);
    add("0x0421 IS-S ROOT outside", policy_gemm(0, 0x0421, 8, 100, 100, 3, 1), kExpectIllegal);
    add("0x0421 OS-ST", policy_gemm(0, 0x0421, 8, 64, 99, 4), kExpectIllegal);
    add("0x0421 IS-ST", policy_gemm(0, 0x0421, 8, 64, 99, 5), kExpectIllegal);
    add("0x0421 X_STRIDE short", with_x_stride(policy_gemm(0, 0x0421, 2, 1000, 100), 320),
        kExpectIllegal);
    add("0x0421 X_STRIDE long enough", with_x_stride(policy_gemm(0, 0x0421, 2, 1000, 100), 384),
        is_s);

    // five, seven and thirteen PUs, none a grid
    add("5 PUs row 3", policy_gemm(0, 0x001F, 8, 64, 4100), os_s);
    add("5 PUs row 4", policy_gemm(0, 0x001F, 8, 4096, 4096), is_s);
    add("5 PUs row 7", policy_gemm(0, 0x001F, 8, 319, 4096), is_s);
    add("7 PUs row 3", policy_gemm(0, 0x007F, 1, 4096, 4095), os_s);
    add("7 PUs row 4", policy_gemm(0, 0x007F, 1, 4096, 4096), is_s);
    add("7 PUs no row", policy_gemm(0, 0x007F, 1, 4096, 4096, 0, 7), kExpectIllegal);
    add("13 PUs row 4", policy_gemm(0, 0x1FFF, 8, 4096, 4096), is_s);
    add("13 PUs row 7", policy_gemm(0, 0x1FFF, 8, 831, 4096), is_s);
    add("13 PUs ROOT outside", policy_gemm(0, 0x1FFF, 8, 4096, 4096, 0, 13), kExpectIllegal);

    // 2x2, 4x1 and 4x4 grids
    add("2x2 row 5", policy_gemm(0, 0x0033, 8, 64, 66), os_st);
    add("2x2 row 6", policy_gemm(0, 0x0033, 8, 100, 66), is_st);
    add("4x1 row 6", policy_gemm(0, 0x1111, 8, 64, 66), is_st);
    add("4x1 row 5", policy_gemm(0, 0x1111, 8, 100, 66), os_st);
    add("4x1 row 6 X_STRIDE of a quarter of K",
        with_x_stride(policy_gemm(0, 0x1111, 2, 100, 101, 0, 1), 64), kExpectIllegal);
    add("4x1 row 6 X_STRIDE of K", with_x_stride(policy_gemm(0, 0x1111, 2, 100, 101, 0, 1), 128),
        is_st);
    add("4x1 row 5 X_STRIDE of a quarter of K",
        with_x_stride(policy_gemm(0, 0x1111, 2, 100, 66, 0, 1), 64), os_st);
    add("4x1 IS-ST N below nr", policy_gemm(0, 0x1111, 8, 64, 3, 5), kExpectIllegal);
    add("4x1 OS-ST K below nr", policy_gemm(0, 0x1111, 8, 3, 64, 4), kExpectIllegal);
    add("4x4 N 4096", policy_gemm(0, 0xFFFF, 8, 4096, 4096), os_s);
    add("4x4 N 4100", policy_gemm(0, 0xFFFF, 8, 4096, 4100), is_s);
    add("4x4 row 5", policy_gemm(0, 0xFFFF, 8, 512, 4100), os_st);
    add("4x4 row 4 at P x 8M", policy_gemm(0, 0xFFFF, 32, 4096, 4100), is_s);
    add("4x4 row 6", policy_gemm(0, 0xFFFF, 32, 3000, 2050), is_st);
    add("4x4 row 5 at N = K", policy_gemm(0, 0xFFFF, 32, 3000, 3000), os_st);
    add("4x4 X at 64 KB", policy_gemm(0, 0xFFFF, 16, 4095, 16), os_s);
    add("4x4 X above 64 KB", policy_gemm(0, 0xFFFF, 32, 4095, 16), is_st);
  }
  return cases;
}

// Runs each case alone, so that a failing one only halts itself.
void test_policy_table() {
  tb->setup();
  const gn::Config cfg = model_config(kPus);
  uint32_t seq = 0;
  for (const PolicyCase& item : policy_cases()) {
    const Slot& slot = item.slot;
    const Decoded decoded = decode(slot, kPus);
    const std::string what = item.name;
    const bool gather = (slot.word[4] >> 10) & 1;

    // the control model against the expectation of the case
    check.equal(decoded.illegal, item.expect == kExpectIllegal, what + " model illegal");
    if (item.expect >= 0) check.equal(decoded.policy, item.expect, what + " model policy");
    if (item.expect == kExpectUnsupported) check.expect(decoded.unsupported, what + " model");

    // and against the partition planner of the reference model
    if (!gather) {
      const gn::PartitionPlan plan = gn::plan_partition(cfg, model_slot(slot));
      check.equal(plan.illegal, decoded.illegal, what + " planner illegal");
      if (!plan.illegal) check.equal(plan.policy, decoded.policy, what + " planner policy");
    }

    const size_t pushed_before = tb->pushed.size();
    tb->submit({slot});
    std::vector<Record> records = tb->collect(1);
    if (!records.empty())
      expect_record(records[0], slot.tag(), seq, kGemm, expect_outcome(slot, kPus, false, nullptr),
                    what);
    unsigned pus = 0;
    for (size_t i = pushed_before; i < tb->pushed.size(); ++i) {
      pus |= 1u << tb->pushed[i].pu;
      if (!gather) check.equal(tb->pushed[i].n, decoded.shard_n, what + " shard N");
    }
    check.equal(pus, decoded.work ? decoded.pu_set : 0, what + " PUs pushed");
    if (decoded.illegal) tb->write_reg(kRegCtrl, kCtrlEnable | kCtrlClearError);
    seq++;
  }
}

// Every case that is not illegal, back to back, so that decodes follow each
// other through the pipeline.
void test_policy_batch() {
  tb->setup();
  for (auto& model : tb->pu) {
    model.latency_min = 1;
    model.latency_max = 20;
    model.ready_percent = 60;
  }
  std::vector<Slot> legal;
  for (const PolicyCase& item : policy_cases()) {
    const bool gather = (item.slot.word[4] >> 10) & 1;
    if (item.expect != kExpectIllegal && !gather) legal.push_back(item.slot);
  }
  uint32_t seq = 0;
  for (size_t start = 0; start < legal.size(); start += kCmdSize - 1) {
    const size_t end = std::min(legal.size(), start + kCmdSize - 1);
    const std::vector<Slot> slots(legal.begin() + start, legal.begin() + end);
    tb->submit(slots);
    std::vector<Record> records = tb->collect(slots.size());
    for (size_t i = 0; i < records.size(); ++i, ++seq)
      expect_record(records[i], slots[i].tag(), seq, kGemm,
                    expect_outcome(slots[i], kPus, false, nullptr), name_of("batch", seq));
  }
  std::map<uint32_t, unsigned> set_of;
  for (const Pushed& push : tb->pushed) {
    set_of[push.seq] |= 1u << push.pu;
    if (push.seq < legal.size())
      check.equal(push.n, decode(legal[push.seq], kPus).shard_n, name_of("batch shard N", push.seq));
  }
  for (uint32_t s = 0; s < legal.size(); ++s) {
    const Decoded decoded = decode(legal[s], kPus);
    check.equal(set_of[s], decoded.work ? decoded.pu_set : 0, name_of("batch PU set", s));
  }
}

// ============================================================================
// MOE body
// ============================================================================

struct MoeBody {
  unsigned mask = (1u << kPus) - 1;
  unsigned dataflow = 0, policy = 0;
  unsigned tokens = 4, experts = 8, topk = 2, out_fmt = 0, gate_pu = 0, dst_pu = kPus - 1;
  bool topk_all = false, replica = false, dtype = false;
  unsigned hidden = 256, ffn = 512;
  uint32_t gate_scale = 0x3f800000, x_scale = 0x3f800000, h_scale = 0x3f800000;
  uint32_t d_scale = 0x3f800000, out_scale = 0;
  uint64_t g_addr = 0x10000, x_addr = 0x20000, w_addr = 0x100000, s_addr = 0x40000;
  uint64_t y_addr = 0x50000, t_addr = 0x60000;
  uint32_t g_stride = 64, x_stride = 256, y_stride = 1024, e_stride = 0x80000;
  uint64_t reserved3 = 0, word15 = 0;
};

Slot make_moe(uint64_t tag, const MoeBody& body) {
  Slot slot = make_header(kMoe, tag, body.mask);
  slot.word[0] |= (uint64_t(body.dataflow) << 48) | (uint64_t(body.policy) << 50);
  slot.word[3] = body.tokens | (uint64_t(body.experts) << 16) | (uint64_t(body.topk) << 24) |
                 (uint64_t(body.topk_all) << 28) | (uint64_t(body.replica) << 29) |
                 (uint64_t(body.dtype) << 30) | (uint64_t(body.out_fmt) << 32) |
                 (uint64_t(body.gate_pu) << 40) | (uint64_t(body.dst_pu) << 48) | body.reserved3;
  slot.word[4] = body.hidden | (uint64_t(body.ffn) << 16) | (uint64_t(body.gate_scale) << 32);
  slot.word[5] = body.x_scale | (uint64_t(body.h_scale) << 32);
  slot.word[6] = body.d_scale | (uint64_t(body.out_scale) << 32);
  slot.word[7] = body.g_addr;
  slot.word[8] = body.x_addr;
  slot.word[9] = body.w_addr;
  slot.word[10] = body.s_addr;
  slot.word[11] = body.y_addr;
  slot.word[12] = body.t_addr;
  slot.word[13] = body.g_stride | (uint64_t(body.x_stride) << 32);
  slot.word[14] = body.y_stride | (uint64_t(body.e_stride) << 32);
  slot.word[15] = body.word15;
  return slot;
}

// Expert block bytes and slots of section 9.6.3, for the range cases
uint64_t moe_block_bytes(const MoeBody& body) {
  auto up = [](uint64_t value, uint64_t unit) { return (value + unit - 1) / unit * unit; };
  const uint64_t gate = up((body.ffn + kDim - 1) / kDim * up(body.hidden, 8) * kDim, 256);
  const uint64_t down = up((body.hidden + kDim - 1) / kDim * up(body.ffn, 8) * kDim, 256);
  return 2 * gate + down + 2 * up(4ull * body.ffn, 256) + up(4ull * body.hidden, 256);
}

uint64_t moe_slots(const MoeBody& body) {
  const unsigned members = popcount(body.mask);
  const uint64_t home = (body.experts + members - 1) / members;
  return body.replica && members >= 2 ? 2 * home : home;
}

std::vector<PolicyCase> moe_cases() {
  std::vector<PolicyCase> cases;
  uint64_t tag = 0xA000;
  auto add = [&](const std::string& name, const MoeBody& body, bool illegal) {
    cases.push_back({name, make_moe(tag++, body), illegal ? kExpectIllegal : kExpectUnsupported});
  };
  const uint64_t top = 1ull << 32;
  MoeBody body;
  add("legal", body, false);

  // header
  body = MoeBody{};
  body.mask = 0;
  add("PU_MASK zero", body, true);
  if (kPus < 16) {
    body = MoeBody{};
    body.mask = 1u << kPus;
    body.gate_pu = body.dst_pu = kPus;
    add("PU beyond num_pu", body, true);
  }
  body = MoeBody{};
  body.dataflow = 1;
  add("DATAFLOW 1", body, true);
  body = MoeBody{};
  body.policy = 2;
  add("POLICY 2", body, true);

  // shape and format
  for (unsigned tokens : {0u, 33u}) {
    body = MoeBody{};
    body.tokens = tokens;
    add("TOKENS " + std::to_string(tokens), body, true);
  }
  body = MoeBody{};
  body.tokens = 32;
  body.y_stride = 1024;
  add("TOKENS 32", body, false);
  for (unsigned experts : {0u, 65u}) {
    body = MoeBody{};
    body.experts = experts;
    add("EXPERTS " + std::to_string(experts), body, true);
  }
  body = MoeBody{};
  body.experts = 64;
  body.g_stride = 256;
  add("EXPERTS 64", body, false);
  for (unsigned topk : {0u, 9u}) {
    body = MoeBody{};
    body.topk = topk;
    add("TOPK_K " + std::to_string(topk), body, true);
  }
  body = MoeBody{};
  body.experts = 2;
  body.topk = 3;
  add("TOPK_K above EXPERTS", body, true);
  body.topk = 2;
  add("TOPK_K at EXPERTS", body, false);
  for (unsigned width : {0u, 16385u}) {
    body = MoeBody{};
    body.hidden = width;
    body.x_stride = 0x8040;
    body.y_stride = 0x20040;
    add("HIDDEN " + std::to_string(width), body, true);
    body = MoeBody{};
    body.ffn = width;
    add("FFN " + std::to_string(width), body, true);
  }
  body = MoeBody{};
  body.out_fmt = 4;
  add("OUT_FMT 4", body, true);
  body = MoeBody{};
  body.topk_all = body.replica = body.dtype = true;
  add("TOPK_ALL, REPLICA and DTYPE", body, false);

  // GATE_PU and DST_PU
  body = MoeBody{};
  body.mask = 0x1;
  body.gate_pu = body.dst_pu = 0;
  add("one PU", body, false);
  body.gate_pu = 1;
  add("GATE_PU outside the mask", body, true);
  body.gate_pu = 0;
  body.dst_pu = 1;
  add("DST_PU outside the mask", body, true);
  body = MoeBody{};
  body.dst_pu = 16;
  add("DST_PU 16", body, true);

  // addresses and alignment
  body = MoeBody{};
  body.t_addr |= top;
  add("T_ADDR above bit 31", body, true);
  body = MoeBody{};
  body.w_addr |= top << 8;
  add("W_ADDR above bit 31", body, true);
  body = MoeBody{};
  body.g_addr += 32;
  add("G_ADDR alignment", body, true);
  body = MoeBody{};
  body.w_addr += 64;
  add("W_ADDR alignment", body, true);
  body = MoeBody{};
  body.e_stride += 64;
  add("E_STRIDE alignment", body, true);
  body = MoeBody{};
  body.y_stride += 32;
  add("Y_STRIDE alignment", body, true);

  // strides
  body = MoeBody{};
  body.g_stride = 0;
  add("G_STRIDE zero", body, true);
  body.tokens = 1;
  add("G_STRIDE zero, one token", body, false);
  body = MoeBody{};
  body.experts = 20;
  add("G_STRIDE below 4E", body, true);
  body = MoeBody{};
  body.x_stride = 192;
  add("X_STRIDE below HIDDEN", body, true);
  body = MoeBody{};
  body.y_stride = 960;
  add("Y_STRIDE below HIDDEN x 4", body, true);
  body.out_fmt = 1;
  body.y_stride = 512;
  add("Y_STRIDE of BF16", body, false);

  // expert blocks
  body = MoeBody{};
  body.e_stride = uint32_t(moe_block_bytes(body) - 256);
  add("E_STRIDE below the block", body, moe_slots(body) > 1);
  body.mask = 0x1;
  body.gate_pu = body.dst_pu = 0;
  body.experts = 1;
  body.topk = 1;
  add("E_STRIDE below the block, one slot", body, false);
  body.replica = true;
  add("E_STRIDE below the block, one slot and REPLICA", body, false);
  if (kPus >= 2) {
    body = MoeBody{};
    body.experts = kPus;
    body.e_stride = uint32_t(moe_block_bytes(body) - 256);
    add("E_STRIDE below the block, one home slot", body, false);
    body.replica = true;
    add("E_STRIDE below the block, REPLICA", body, true);
  }

  // last byte of each range at 2^32 - 1 and one unit beyond
  body = MoeBody{};
  const uint64_t w_last = (moe_slots(body) - 1) * body.e_stride + moe_block_bytes(body);
  body.w_addr = top - (w_last + 255) / 256 * 256;
  add("W range at the top", body, false);
  body.w_addr += 256;
  add("W range beyond the top", body, true);
  body = MoeBody{};
  body.x_addr = top - 3 * 256 - 256;
  add("X range at the top", body, false);
  body.x_addr += 64;
  add("X range beyond the top", body, true);
  body = MoeBody{};
  body.s_addr = top - 4 * 2 * 1024;
  add("S range at the top", body, false);
  body.s_addr += 64;
  add("S range beyond the top", body, true);
  body = MoeBody{};
  body.g_addr = top - 256;
  add("G range at the top", body, false);
  body.g_addr += 64;
  add("G range beyond the top", body, true);
  body = MoeBody{};
  body.y_addr = top - 4096;
  add("Y range at the top", body, false);
  body.y_addr += 64;
  add("Y range beyond the top", body, true);
  body = MoeBody{};
  body.t_addr = top - 256;
  add("T range at the top", body, false);
  body.t_addr += 64;
  add("T range beyond the top", body, true);

  // scales
  const std::vector<std::pair<const char*, uint32_t>> values = {
      {"zero", 0x00000000}, {"minus zero", 0x80000000}, {"infinity", 0x7f800000},
      {"NaN", 0x7fc00001},  {"subnormal", 0x00000001},  {"negative", 0xbf800000}};
  for (const auto& value : values) {
    const bool bad = value.second == 0 || value.second == 0x80000000 ||
                     (value.second & 0x7f800000) == 0x7f800000;
    body = MoeBody{};
    body.gate_scale = value.second;
    add(std::string("GATE_SCALE ") + value.first, body, bad);
    body = MoeBody{};
    body.x_scale = value.second;
    add(std::string("X_SCALE ") + value.first, body, bad);
    body = MoeBody{};
    body.h_scale = value.second;
    add(std::string("H_SCALE ") + value.first, body, bad);
    body = MoeBody{};
    body.d_scale = value.second;
    add(std::string("D_SCALE ") + value.first, body, bad);
    body = MoeBody{};
    body.out_fmt = 2;
    body.out_scale = value.second;
    add(std::string("FP8 OUT_SCALE ") + value.first, body, bad);
    body.out_fmt = 3;
    add(std::string("INT8 OUT_SCALE ") + value.first, body, bad);
  }
  body = MoeBody{};
  body.out_scale = 0x3f800000;
  add("FP32 OUT_SCALE nonzero", body, true);
  body.out_fmt = 1;
  add("BF16 OUT_SCALE nonzero", body, true);

  // reserved fields
  for (unsigned bit : {23u, 31u, 35u, 39u, 56u, 63u}) {
    body = MoeBody{};
    body.reserved3 = 1ull << bit;
    add("word 3 bit " + std::to_string(bit), body, true);
  }
  body = MoeBody{};
  body.word15 = 1;
  add("word 15", body, true);
  return cases;
}

void test_moe_legality() {
  tb->setup();
  const gn::Config cfg = model_config(kPus);
  uint32_t seq = 0;
  for (const PolicyCase& item : moe_cases()) {
    const Slot& slot = item.slot;
    const std::string what = "MOE " + item.name;
    const bool illegal = item.expect == kExpectIllegal;
    check.equal(gn::moe_check(cfg, model_slot(slot)).illegal, illegal, what + " reference model");
    const size_t pushed_before = tb->pushed.size();
    tb->submit({slot});
    std::vector<Record> records = tb->collect(1);
    Outcome outcome;
    outcome.status = illegal ? kFailed : kUnsupported;
    outcome.err_code = illegal ? kErrIllegal : kErrNone;
    if (!records.empty()) expect_record(records[0], slot.tag(), seq, kMoe, outcome, what);
    check.equal(tb->pushed.size(), pushed_before, what + " no work item");
    if (illegal) tb->write_reg(kRegCtrl, kCtrlEnable | kCtrlClearError);
    seq++;
  }
}

std::vector<std::pair<const char*, std::function<void()>>> policy_tests() {
  return {
      {"policy_table", test_policy_table},
      {"policy_batch", test_policy_batch},
      {"moe_legality", test_moe_legality},
  };
}
