// ============================================================================
// ctl_coll_tests.h : REDUCE, BROADCAST and SHIFT control test cases
// ============================================================================

#pragma once

// ============================================================================
// Helpers
// ============================================================================

const Commit* commit_of(uint32_t seq) {
  for (auto commit = tb->commits.rbegin(); commit != tb->commits.rend(); ++commit)
    if (commit->seq == seq) return &*commit;
  return nullptr;
}

unsigned link_op_of(uint8_t opcode) {
  return opcode == kReduce ? 1 : opcode == kBroadcast ? 2 : 3;
}

std::string stream_text(const StreamCfg& cfg) {
  return "role " + std::to_string(cfg.role) + " in " + std::to_string(cfg.in) + " out " +
         std::to_string(cfg.out) + " blocks " + std::to_string(cfg.blocks);
}

// Streams, member, root and shared fields of every PU against the model
void check_commit(const Slot& slot, uint32_t seq, const std::string& what) {
  const Commit* commit = commit_of(seq);
  if (!check.expect(commit != nullptr, what + " committed")) return;
  const std::vector<PuCfg> expected = expect_streams(slot, Mesh(kPus));
  const CollFields fields = coll_fields(slot);
  for (unsigned p = 0; p < kPus; ++p) {
    const std::string at = what + " PU " + std::to_string(p);
    check.equal(commit->link[p].op, link_op_of(slot.opcode()), at + " operation");
    for (unsigned s = 0; s < 3; ++s) {
      check.expect(commit->link[p].stream[s] == expected[p].stream[s],
                   at + " stream " + std::to_string(s) + ": got " +
                       stream_text(commit->link[p].stream[s]) + ", expected " +
                       stream_text(expected[p].stream[s]));
    }
    check.equal(commit->work[p].member, expected[p].member, at + " member");
    check.equal(commit->work[p].root, expected[p].root, at + " root");
    check.expect(commit->work[p].fields == fields, at + " shared fields");
  }
}

void expect_ok(const Slot& slot, const std::string& what) {
  const uint32_t seq = tb->cpl_index;
  tb->submit({slot});
  std::vector<Record> records = tb->collect(1);
  if (!records.empty()) expect_record(records[0], slot.tag(), seq, slot.opcode(), Outcome{}, what);
}

Reduce block_8x1024(unsigned root) {
  Reduce body;
  body.rows = 8;
  body.cols = 1024;
  body.root = root;
  body.src_stride = 8192;
  body.dst_stride = 4096;
  return body;
}

// ============================================================================
// Router streams of chosen collectives
// ============================================================================

struct CollCase {
  std::string name;
  Slot slot;
};

std::vector<CollCase> config_cases() {
  std::vector<CollCase> cases;
  uint64_t tag = 0xC000;
  auto add = [&](const std::string& name, const Slot& slot) { cases.push_back({name, slot}); };
  for (unsigned root = 0; root < kPus; ++root)
    add("REDUCE all to ROOT " + std::to_string(root), make_reduce(tag++, kAllPus, block_8x1024(root)));

  // one direction only, with its stream Idle on every router
  Reduce narrow;
  narrow.cols = 8;
  narrow.root = kPus - 1;
  add("REDUCE upstream half empty", make_reduce(tag++, kAllPus, narrow));
  narrow.src = 0x10100;
  add("REDUCE downstream half empty", make_reduce(tag++, kAllPus, narrow));
  narrow.rows = 8;
  narrow.cols = 32;
  narrow.src_stride = 512;
  add("REDUCE rows in one pseudo-channel", make_reduce(tag++, kAllPus, narrow));
  Reduce alternate = narrow;
  alternate.src_stride = 768;
  add("REDUCE rows on alternate pseudo-channels", make_reduce(tag++, kAllPus, alternate));

  Reduce single = block_8x1024(kPus - 1);
  add("REDUCE one member", make_reduce(tag++, 1u << (kPus - 1), single));
  single.rows = 1;
  single.cols = 4;
  add("REDUCE one member, one half", make_reduce(tag++, 1u << (kPus - 1), single));

  Broadcast bcast;
  bcast.rows = 4;
  bcast.row_bytes = 200;
  for (unsigned source = 0; source < kPus; ++source) {
    bcast.src_pu = source;
    add("BROADCAST all from " + std::to_string(source), make_broadcast(tag++, kAllPus, bcast));
  }

  Shift shift;
  shift.rows = 2;
  shift.row_bytes = 128;
  shift.dst_step = 0x800;
  shift.steps = kPus - 1;
  add("SHIFT ring all-gather", make_shift(tag++, kAllPus, shift));
  shift.dir = 1;
  add("SHIFT ring all-gather reverse", make_shift(tag++, kAllPus, shift));
  shift.steps = 1;
  for (unsigned topo = 1; topo <= 2; ++topo) {
    const unsigned group = topo == 1 ? Mesh(kPus).width : Mesh(kPus).rows();
    if (group < 2) continue;
    for (unsigned dir = 0; dir < 2; ++dir) {
      shift.topo = topo;
      shift.dir = dir;
      shift.steps = group - 1;
      add("SHIFT TOPO " + std::to_string(topo) + " DIR " + std::to_string(dir),
          make_shift(tag++, kAllPus, shift));
    }
  }

  if (kPus == 16) {
    add("REDUCE 0-3 to ROOT 0", make_reduce(tag++, 0x000F, block_8x1024(0)));
    add("REDUCE 0-1 to ROOT 1", make_reduce(tag++, 0x0003, block_8x1024(1)));
    add("REDUCE 0,5,10,15 to ROOT 10", make_reduce(tag++, 0x8421, block_8x1024(10)));
    add("REDUCE 0,10 to ROOT 0", make_reduce(tag++, 0x0401, block_8x1024(0)));
    add("REDUCE without the neighbours of 6", make_reduce(tag++, 0xFFFF & ~0x00A0, block_8x1024(6)));
    add("REDUCE 4,8,12 to ROOT 4", make_reduce(tag++, 0x1110, block_8x1024(4)));
    bcast.src_pu = 9;
    add("BROADCAST 5,9,12 from 9", make_broadcast(tag++, 0x1220, bcast));
    bcast.src_pu = 3;
    add("BROADCAST to itself", make_broadcast(tag++, 0x0008, bcast));
    bcast.src_pu = 12;
    add("BROADCAST 12 to the upper end", make_broadcast(tag++, 0x1010, bcast));
    shift = Shift{};
    shift.steps = 3;
    shift.dir = 1;
    add("SHIFT 1,6,11,12 reverse", make_shift(tag++, 0x1842, shift));
    shift.dir = 0;
    add("SHIFT 1,6,11,12", make_shift(tag++, 0x1842, shift));
  } else if (kPus == 4) {
    add("REDUCE 0,3 to ROOT 3", make_reduce(tag++, 0x9, block_8x1024(3)));
    add("REDUCE 1,2 to ROOT 1", make_reduce(tag++, 0x6, block_8x1024(1)));
    bcast.src_pu = 1;
    add("BROADCAST 1,2 from 1", make_broadcast(tag++, 0x6, bcast));
    shift = Shift{};
    add("SHIFT 0,2", make_shift(tag++, 0x5, shift));
    shift.dir = 1;
    add("SHIFT 0,2 reverse", make_shift(tag++, 0x5, shift));
  }
  return cases;
}

// The worked examples of the stream table, typed in role by role
void check_worked_examples() {
  if (kPus == 16) {
    const Slot slot = make_reduce(0xC800, 0x000F, block_8x1024(0));
    const uint32_t seq = tb->cpl_index;
    expect_ok(slot, "worked example");
    const Commit* commit = commit_of(seq);
    if (!check.expect(commit != nullptr, "worked example committed")) return;
    std::vector<uint8_t> down(16, kForward), up(16, kIdle);
    down[1] = kSource;
    down[2] = down[3] = kAdd;
    down[0] = kAddSink;
    up[3] = kSource;
    up[2] = up[1] = kAdd;
    up[0] = kAddSink;
    for (unsigned p = 0; p < 16; ++p) {
      check.equal(commit->link[p].stream[0].role, down[p], name_of("worked example stream 0 PU", p));
      check.equal(commit->link[p].stream[1].role, up[p], name_of("worked example stream 1 PU", p));
      check.equal(commit->link[p].stream[2].role, kIdle, name_of("worked example stream 2 PU", p));
    }
    check.equal(commit->link[1].stream[0].out, kEast, "PU 1 sends east");
    check.equal(commit->link[4].stream[0].out, kNorth, "PU 4 sends north to PU 0");
    check.equal(commit->link[0].stream[0].in, kSouth, "ROOT 0 takes stream 0 from the south");
    check.equal(commit->link[0].stream[1].in, kEast, "ROOT 0 takes stream 1 from the east");
  } else if (kPus == 2) {
    const Slot slot = make_reduce(0xC801, 0x3, block_8x1024(1));
    const uint32_t seq = tb->cpl_index;
    expect_ok(slot, "two-PU example");
    const Commit* commit = commit_of(seq);
    if (!check.expect(commit != nullptr, "two-PU example committed")) return;
    for (unsigned s = 0; s < 2; ++s) {
      check.expect(commit->link[0].stream[s] == StreamCfg{kSource, kNone, kEast, 1},
                   name_of("two-PU source stream", s));
      check.expect(commit->link[1].stream[s] == StreamCfg{kAddSink, kWest, kNone, 1},
                   name_of("two-PU ROOT stream", s));
    }
  }
}

void test_coll_config() {
  tb->setup();
  for (auto& model : tb->pu) model.latency_min = 5, model.latency_max = 40;
  for (const CollCase& item : config_cases()) {
    const uint32_t seq = tb->cpl_index;
    if (!check.expect(!decode(item.slot, kPus).illegal, item.name + " is legal in the model"))
      continue;
    expect_ok(item.slot, item.name);
    check_commit(item.slot, seq, item.name);
  }
  check.equal(tb->events.size(), tb->pushed.size(), "one event per work item");
  check_worked_examples();
}

// ============================================================================
// Legality
// ============================================================================

struct RuleCase {
  std::string name;
  Slot slot;
  bool illegal;
};

std::vector<RuleCase> rule_cases() {
  std::vector<RuleCase> cases;
  const Mesh mesh(kPus);
  uint64_t tag = 0xD000;
  auto add = [&](const std::string& name, const Slot& slot, bool illegal) {
    cases.push_back({name, slot, illegal});
  };
  const Reduce reduce = block_8x1024(0);
  Broadcast bcast;
  bcast.rows = 2;
  bcast.row_bytes = 72;
  Shift shift;
  shift.rows = 2;
  shift.row_bytes = 72;
  shift.dst_step = 0x800;

  add("legal REDUCE", make_reduce(tag++, kAllPus, reduce), false);
  add("legal BROADCAST", make_broadcast(tag++, kAllPus, bcast), false);
  add("legal SHIFT", make_shift(tag++, kAllPus, shift), false);

  // header
  add("REDUCE mask zero", make_reduce(tag++, 0, reduce), true);
  if (kPus < 16) add("SHIFT mask beyond num_pu", make_shift(tag++, kAllPus | (1u << kPus), shift), true);
  Slot slot = make_broadcast(tag++, kAllPus, bcast);
  slot.word[0] |= 1ull << 48;
  add("BROADCAST DATAFLOW", slot, true);
  slot = make_reduce(tag++, kAllPus, reduce);
  slot.word[0] |= 2ull << 50;
  add("REDUCE POLICY", slot, true);

  // rows and address bits
  Reduce body = reduce;
  body.rows = 0;
  add("REDUCE ROWS 0", make_reduce(tag++, kAllPus, body), true);
  Broadcast bbody = bcast;
  bbody.rows = 0;
  add("BROADCAST ROWS 0", make_broadcast(tag++, kAllPus, bbody), true);
  body = reduce;
  body.src = 1ull << 32;
  add("REDUCE SRC_ADDR bit 32", make_reduce(tag++, kAllPus, body), true);
  Shift sbody = shift;
  sbody.dst = 1ull << 40;
  add("SHIFT DST_ADDR bit 40", make_shift(tag++, kAllPus, sbody), true);

  // last byte against 2^32
  body = reduce;
  body.rows = 1;
  body.cols = 32;
  body.src = 0xFFFFFF00;
  add("REDUCE source ends at 2^32 - 1", make_reduce(tag++, kAllPus, body), false);
  body.cols = 33;
  add("REDUCE source crosses 2^32", make_reduce(tag++, kAllPus, body), true);
  body = reduce;
  body.rows = 3;
  body.src = 0x100000000ull - 3 * 8192ull;
  add("REDUCE three rows end at 2^32 - 1", make_reduce(tag++, kAllPus, body), false);
  body.src += 256;
  add("REDUCE three rows cross 2^32", make_reduce(tag++, kAllPus, body), true);
  body = reduce;
  body.rows = 2;
  body.cols = 16;
  body.out_fmt = 4;
  body.dst_stride = 128;
  body.dst = 0x100000000ull - 256;
  add("REDUCE INT64 output ends at 2^32 - 1", make_reduce(tag++, kAllPus, body), false);
  body.out_fmt = 0;
  body.dst += 64;
  add("REDUCE FP32 output ends at 2^32 - 1", make_reduce(tag++, kAllPus, body), false);
  body.out_fmt = 4;
  add("REDUCE INT64 output crosses 2^32", make_reduce(tag++, kAllPus, body), true);
  bbody = bcast;
  bbody.rows = 1;
  bbody.row_bytes = 64;
  bbody.dst = 0xFFFFFFC0;
  add("BROADCAST destination ends at 2^32 - 1", make_broadcast(tag++, kAllPus, bbody), false);
  bbody.row_bytes = 72;
  add("BROADCAST destination crosses 2^32", make_broadcast(tag++, kAllPus, bbody), true);
  bbody = bcast;
  bbody.src = 0xFFFFFF00;
  bbody.src_stride = 128;
  add("BROADCAST source below 2^32", make_broadcast(tag++, kAllPus, bbody), false);
  bbody.src_stride = 192;
  add("BROADCAST source crosses 2^32", make_broadcast(tag++, kAllPus, bbody), true);
  if (kPus >= 4) {
    sbody = shift;
    sbody.rows = 1;
    sbody.steps = 3;
    sbody.dst_step = 0x40000000;
    sbody.dst = 0x7FFFFF80;
    add("SHIFT blocks end at 2^32 - 56", make_shift(tag++, kAllPus, sbody), false);
    sbody.dst += 64;
    add("SHIFT blocks cross 2^32", make_shift(tag++, kAllPus, sbody), true);
  }

  // alignment
  bbody = bcast;
  bbody.dst = 0x40020;
  add("BROADCAST DST_ADDR alignment", make_broadcast(tag++, kAllPus, bbody), true);
  body = reduce;
  body.dst_stride = 4096 + 32;
  add("REDUCE DST_STRIDE alignment", make_reduce(tag++, kAllPus, body), true);
  sbody = shift;
  sbody.dst_step = 0x420;
  sbody.steps = kPus > 2 ? 2 : 1;
  add("SHIFT DST_STEP alignment", make_shift(tag++, kAllPus, sbody), true);

  // REDUCE fields
  body = reduce;
  body.cols = 0;
  add("REDUCE COLS 0", make_reduce(tag++, kAllPus, body), true);
  body = reduce;
  body.root = kPus - 1;
  add("REDUCE ROOT outside the mask", make_reduce(tag++, kAllPus >> 1, body), true);
  body.root = 200;
  add("REDUCE ROOT 200", make_reduce(tag++, kAllPus, body), true);
  body = reduce;
  body.dtype = 2;
  add("REDUCE DTYPE 2", make_reduce(tag++, kAllPus, body), true);
  body = reduce;
  body.out_fmt = 5;
  add("REDUCE OUT_FMT 5", make_reduce(tag++, kAllPus, body), true);
  body.out_fmt = 4;
  body.dst_stride = 8192;
  add("REDUCE OUT_FMT 4", make_reduce(tag++, kAllPus, body), false);
  body = reduce;
  body.src = 0x10040;
  add("REDUCE SRC_ADDR alignment", make_reduce(tag++, kAllPus, body), true);
  body = reduce;
  body.src_stride = 8192 + 64;
  add("REDUCE SRC_STRIDE alignment", make_reduce(tag++, kAllPus, body), true);
  body = reduce;
  body.cols = 64;
  body.src_stride = 256;
  add("REDUCE SRC_STRIDE below the row", make_reduce(tag++, kAllPus, body), true);
  body.rows = 1;
  add("REDUCE one row ignores SRC_STRIDE", make_reduce(tag++, kAllPus, body), false);
  body = reduce;
  body.cols = 32;
  body.dst_stride = 64;
  add("REDUCE DST_STRIDE below the row", make_reduce(tag++, kAllPus, body), true);
  body.out_fmt = 1;
  add("REDUCE BF16 row fits DST_STRIDE", make_reduce(tag++, kAllPus, body), false);

  // BROADCAST and SHIFT fields
  bbody = bcast;
  bbody.src = 0x10008;
  add("BROADCAST SRC_ADDR alignment", make_broadcast(tag++, kAllPus, bbody), true);
  sbody = shift;
  sbody.src_stride = 0x420;
  add("SHIFT SRC_STRIDE alignment", make_shift(tag++, kAllPus, sbody), true);
  bbody = bcast;
  bbody.row_bytes = 0;
  add("BROADCAST ROW_BYTES 0", make_broadcast(tag++, kAllPus, bbody), true);
  sbody = shift;
  sbody.row_bytes = 12;
  add("SHIFT ROW_BYTES 12", make_shift(tag++, kAllPus, sbody), true);
  bbody = bcast;
  bbody.src_stride = 64;
  add("BROADCAST SRC_STRIDE below ROW_BYTES", make_broadcast(tag++, kAllPus, bbody), true);
  sbody = shift;
  sbody.dst_stride = 64;
  add("SHIFT DST_STRIDE below ROW_BYTES", make_shift(tag++, kAllPus, sbody), true);
  bbody = bcast;
  bbody.src_pu = kPus - 1;
  add("BROADCAST SRC_PU outside the mask", make_broadcast(tag++, kAllPus >> 1, bbody), true);
  bbody.src_pu = 16;
  add("BROADCAST SRC_PU 16", make_broadcast(tag++, kAllPus, bbody), true);

  // SHIFT groups
  sbody = shift;
  sbody.topo = 3;
  add("SHIFT TOPO 3", make_shift(tag++, kAllPus, sbody), true);
  sbody.topo = 1;
  add("SHIFT TOPO 1 with a partial mask", make_shift(tag++, kAllPus >> 1, sbody), true);
  sbody = shift;
  sbody.steps = 0;
  add("SHIFT STEPS 0", make_shift(tag++, kAllPus, sbody), true);
  sbody.steps = kPus;
  add("SHIFT STEPS of the group size", make_shift(tag++, kAllPus, sbody), true);
  sbody.steps = kPus - 1;
  add("SHIFT STEPS one below the group size", make_shift(tag++, kAllPus, sbody), false);
  sbody.steps = 1;
  add("SHIFT one member", make_shift(tag++, 1, sbody), true);
  sbody.topo = 1;
  sbody.steps = mesh.width;
  add("SHIFT TOPO 1 STEPS of the row", make_shift(tag++, kAllPus, sbody), true);
  sbody.steps = mesh.width - 1;
  add("SHIFT TOPO 1 STEPS below the row", make_shift(tag++, kAllPus, sbody), false);
  sbody.topo = 2;
  sbody.steps = mesh.rows();
  add("SHIFT TOPO 2 STEPS of the column", make_shift(tag++, kAllPus, sbody), true);
  if (kPus >= 4) {
    sbody = shift;
    sbody.steps = 2;
    sbody.dst_step = 0x440;
    add("SHIFT DST_STEP below the block span", make_shift(tag++, kAllPus, sbody), true);
    sbody.dst_step = 0x480;
    add("SHIFT DST_STEP at the block span", make_shift(tag++, kAllPus, sbody), false);
    sbody = Shift{};
    sbody.rows = 256;
    sbody.row_bytes = 256;
    sbody.src_stride = sbody.dst_stride = 256;
    sbody.dst_step = 0x10000;
    sbody.steps = 2;
    add("SHIFT passes on 64 KB", make_shift(tag++, kAllPus, sbody), false);
    sbody.rows = 257;
    sbody.dst_step = 0x10100;
    add("SHIFT passes on more than 64 KB", make_shift(tag++, kAllPus, sbody), true);
  }

  // reserved fields
  slot = make_reduce(tag++, kAllPus, reduce);
  slot.word[3] |= 1ull << 42;
  add("REDUCE reserved bit 42", slot, true);
  slot = make_reduce(tag++, kAllPus, reduce);
  slot.word[3] |= 1ull << 47;
  add("REDUCE reserved bit 47", slot, true);
  slot = make_reduce(tag++, kAllPus, reduce);
  slot.word[8] = 1;
  add("REDUCE reserved word 8", slot, true);
  slot = make_broadcast(tag++, kAllPus, bcast);
  slot.word[3] |= 1ull << 40;
  add("BROADCAST reserved bit 40", slot, true);
  slot = make_broadcast(tag++, kAllPus, bcast);
  slot.word[7] = 1ull << 63;
  add("BROADCAST reserved word 7", slot, true);
  slot = make_shift(tag++, kAllPus, shift);
  slot.word[3] |= 1ull << 39;
  add("SHIFT reserved bit 39", slot, true);
  slot = make_shift(tag++, kAllPus, shift);
  slot.word[7] |= 1ull << 32;
  add("SHIFT reserved DST_STEP high word", slot, true);
  slot = make_shift(tag++, kAllPus, shift);
  slot.word[15] = 4;
  add("SHIFT reserved word 15", slot, true);
  return cases;
}

// Each rule alone makes a command illegal, and the legal forms next to the
// limits are taken. The model's verdict is checked against the case too.
void test_coll_rules() {
  tb->setup();
  for (auto& model : tb->pu) model.latency_min = 2, model.latency_max = 10;
  for (const RuleCase& item : rule_cases()) {
    check.equal(decode(item.slot, kPus).illegal, item.illegal, item.name + " model verdict");
    const uint32_t seq = tb->cpl_index;
    const size_t commits_before = tb->commits.size();
    tb->submit({item.slot});
    std::vector<Record> records = tb->collect(1);
    const Outcome outcome = expect_outcome(item.slot, kPus, false, nullptr);
    if (!records.empty()) expect_record(records[0], item.slot.tag(), seq, item.slot.opcode(), outcome, item.name);
    check.equal(tb->commits.size() - commits_before, item.illegal ? 0 : 1, item.name + " commits");
    if (item.illegal) {
      check.equal(tb->read_reg(kRegErrRec0), 0xFF0006 | (item.slot.opcode() << 8),
                  item.name + " error record");
      tb->write_reg(kRegErrPop, 0);
      tb->write_reg(kRegCtrl, kCtrlEnable | kCtrlClearError);
    } else {
      check_commit(item.slot, seq, item.name);
    }
  }
}

// ============================================================================
// Commit
// ============================================================================

// A collective waits for every router to end the previous one and for room
// in every queue, and then goes to every PU in one cycle. On an idle block
// the commit falls within the 64 cycles the bound gives to fetch, decode and
// commit.
void test_coll_commit() {
  tb->setup();
  for (auto& model : tb->pu) model.latency_min = 5, model.latency_max = 20;

  uint64_t written = 0;
  tb->put_slot(make_reduce(0xE0, kAllPus, block_8x1024(0)));
  tb->write_reg(kRegCmdTail, tb->tail);
  written = tb->cycle;
  tb->collect(1);
  if (check.equal(tb->commits.size(), 1, "first commit")) {
    const uint64_t latency = tb->commits[0].cycle - written;
    std::printf("coll_commit: commit %llu cycles after the CMD_TAIL write\n",
                (unsigned long long)latency);
    check.expect(latency <= 64, "commit " + std::to_string(latency) + " cycles after CMD_TAIL");
  }

  // a router that has not ended holds the next commit
  tb->router[kPus - 1].hold = true;
  tb->submit({make_broadcast(0xE1, kAllPus, Broadcast{})});
  tb->ticks(40);
  tb->submit({make_shift(0xE2, kAllPus, Shift{})});
  tb->ticks(300);
  check.equal(tb->commits.size(), 2, "second commit waits for the held router");
  const uint64_t released = tb->cycle;
  tb->router[kPus - 1].hold = false;
  std::vector<Record> records = tb->collect(2);
  for (const Record& record : records) check.equal(record.status, kOk, "held collectives complete");
  if (check.equal(tb->commits.size(), 3, "third commit after the release")) {
    check.expect(tb->commits[2].cycle > released, "commit after the router ended");
    check.expect(tb->commits[2].cycle >= tb->commits[1].cycle + 2, "no commit on a stale ended");
  }

  // a full queue holds the commit for every PU
  tb->pu[0].latency_min = tb->pu[0].latency_max = 400;
  std::vector<Slot> slots;
  for (unsigned i = 0; i < 4; ++i) slots.push_back(make_gemm(0xE3 + i, 1, 8, 64, 32));
  slots.push_back(make_reduce(0xE7, kAllPus, block_8x1024(kPus - 1)));
  const uint32_t reduce_seq = tb->cpl_index + 4;
  tb->submit(slots);
  records = tb->collect(slots.size());
  uint64_t first_done = 0;
  for (const EventSeen& event : tb->events)
    if (event.pu == 0 && event.seq == reduce_seq - 4) first_done = event.cycle;
  const Commit* commit = commit_of(reduce_seq);
  if (check.expect(commit != nullptr, "REDUCE behind a full queue committed"))
    check.expect(commit->cycle > first_done, "commit only once PU 0 has room");
  for (unsigned i = 0; i < records.size(); ++i) check.equal(records[i].status, kOk, "full queue run");

  // commit numbers wrap modulo 8, the bench checks each one
  tb->pu[0].latency_min = tb->pu[0].latency_max = 10;
  slots.clear();
  for (unsigned i = 0; i < 10; ++i)
    slots.push_back(make_reduce(0xE8 + i, kAllPus, block_8x1024(i % kPus)));
  tb->submit(slots);
  records = tb->collect(slots.size());
  for (const Record& record : records) check.equal(record.status, kOk, "back-to-back collectives");
  check.equal(tb->commits.size(), 14, "every collective committed once");
  for (size_t i = 1; i < tb->commits.size(); ++i)
    check.expect(tb->commits[i].cycle >= tb->commits[i - 1].cycle + 2, "commits two cycles apart");
  check.equal(tb->events.size(), tb->pushed.size(), "one event per work item");
}

// ============================================================================
// Abort before and after the commit
// ============================================================================

// The collective waits in the distributor for a full queue when an earlier
// command fails, and is dropped whole.
void test_coll_abort_before_commit() {
  if (kPus < 2) return;
  tb->setup();
  tb->pu[1].latency_min = tb->pu[1].latency_max = 500;
  tb->pu[0].latency_min = tb->pu[0].latency_max = 100;
  std::vector<Slot> slots;
  for (unsigned i = 0; i < 4; ++i) slots.push_back(make_gemm(0xA0 + i, 2, 8, 64, 32));
  slots.push_back(make_gemm(0xA4, 1, 8, 64, 32));
  slots.push_back(make_reduce(0xA5, kAllPus, block_8x1024(0)));
  tb->pu[0].faults[4] = Fault{0, kErrRdSlverr, 0x3c0};
  tb->submit(slots);
  std::vector<Record> records = tb->collect(slots.size());
  std::map<unsigned, Fault> fault = {{0, tb->pu[0].faults[4]}};
  for (unsigned i = 0; i < records.size(); ++i)
    expect_record(records[i], slots[i].tag(), i, slots[i].opcode(),
                  expect_outcome(slots[i], kPus, i > 4, i == 4 ? &fault : nullptr),
                  name_of("abort before commit", i));
  if (records.size() == slots.size()) {
    check.equal(records[5].err_pu_mask, 0, "dropped collective has no error PUs");
    check.equal(records[5].err_addr, 0, "dropped collective has no error address");
  }
  check.expect(tb->commits.empty(), "dropped collective never committed");
  for (const Pushed& push : tb->pushed) check.expect(push.seq != 5, "no item of the dropped collective");
  check.equal(tb->read_reg(kRegErrCount), 1, "one error record");
}

// An earlier GEMM fails after the collective has committed. The collective
// runs as cancelled items, some PUs report link poison, and it retires
// ABORTED with zero error fields and no record of its own.
void test_coll_abort_after_commit() {
  tb->setup();
  tb->pu[0].latency_min = tb->pu[0].latency_max = 300;
  for (unsigned p = 1; p < kPus; ++p) tb->pu[p].latency_min = 150, tb->pu[p].latency_max = 400;
  tb->pu[0].faults[0] = Fault{0, kErrWrDecerr, 0x1c0};
  tb->pu[kPus - 1].latency_min = tb->pu[kPus - 1].latency_max = 600;
  tb->pu[kPus - 1].faults[1] = Fault{kPus - 1, kErrPoison, 0, true};
  std::vector<Slot> slots = {make_gemm(0xB0, 1, 8, 64, 32), make_reduce(0xB1, kAllPus, block_8x1024(0)),
                             make_header(kNop, 0xB2)};
  tb->submit(slots);
  tb->wait_status(0x3, 0x2, 40000);
  std::vector<Record> records = tb->collect(tb->read_reg(kRegCmdHead));
  std::map<unsigned, Fault> fault = {{0, tb->pu[0].faults[0]}};
  if (records.size() >= 2) {
    expect_record(records[0], 0xB0, 0, kGemm, expect_outcome(slots[0], kPus, false, &fault), "failed GEMM");
    check.equal(records[1].status, kAborted, "committed collective aborted");
    check.equal(records[1].err_code, 0, "aborted collective code");
    check.equal(records[1].err_pu_mask, 0, "aborted collective error PUs");
    check.equal(records[1].err_addr, 0, "aborted collective address");
  }
  check.equal(tb->commits.size(), 1, "collective committed before the failure");
  unsigned cancelled = 0;
  for (const EventSeen& event : tb->events) cancelled += event.seq == 1 && event.cancelled;
  check.expect(cancelled > 0, "collective items ran as cancelled items");
  check.equal(tb->events.size(), tb->pushed.size(), "every committed item ran");
  check.equal(tb->read_reg(kRegErrCount), 1, "one error record, for the GEMM");
  check.equal(tb->read_reg(kRegErrRec0), 0x000104, "record of the GEMM");
  for (const Router& link : tb->router) check.expect(!link.active, "every router ended");
}

// ============================================================================
// Error merge
// ============================================================================

struct MergeCase {
  std::string name;
  std::map<unsigned, Fault> faults;  // by PU
  std::map<unsigned, int> latency;
  uint8_t code;
  unsigned pu;
  uint32_t addr;
};

// ERR_CODE, ERR_ADDR and the record come from the lowest PU with an error
// other than link poison, else from the lowest PU with link poison. The halt
// starts at the first report, and the record is pushed once every item is in.
void test_coll_error_merge() {
  std::vector<MergeCase> cases;
  const unsigned high = kPus - 1;
  if (kPus >= 4) {
    const unsigned hbm_late = kPus == 16 ? 3 : 1;
    const unsigned hbm_early = kPus == 16 ? 9 : 2;
    cases.push_back({"HBM errors and poison",
                     {{0, {0, kErrPoison, 0}}, {hbm_late, {hbm_late, kErrRdDecerr, 0x2100}},
                      {hbm_early, {hbm_early, kErrRdSlverr, 0x1000}}, {high, {high, kErrPoison, 0}}},
                     {{high, 20}, {hbm_early, 40}, {hbm_late, 80}, {0, 120}},
                     kErrRdDecerr, hbm_late, 0x2100});
  }
  cases.push_back({"poison only",
                   {{high, {high, kErrPoison, 0}}, {high - 1, {high - 1, kErrPoison, 0}}},
                   {{high, 30}, {high - 1, 90}},
                   kErrPoison, high - 1, 0});
  cases.push_back({"one HBM error after poison",
                   {{0, {0, kErrPoison, 0}}, {high, {high, kErrWrDecerr, 0x80c0}}},
                   {{0, 10}, {high, 150}},
                   kErrWrDecerr, high, 0x80c0});

  for (const MergeCase& item : cases) {
    tb->reset();
    tb->setup();
    for (auto& model : tb->pu) model.latency_min = model.latency_max = 60;
    for (const auto& [pu, cycles] : item.latency) tb->pu[pu].latency_min = tb->pu[pu].latency_max = cycles;
    for (const auto& [pu, fault] : item.faults) tb->pu[pu].faults[0] = fault;
    unsigned mask = 0;
    for (const auto& [pu, fault] : item.faults) mask |= 1u << pu;

    vpiHandle error_strobe, retire_strobe;
    uint64_t pushed_at = 0, retired_at = 0;
    if (signal_handle("error", &error_strobe) && signal_handle("retire", &retire_strobe)) {
      tb->on_cycle = [&] {
        s_vpi_value value;
        value.format = vpiIntVal;
        vpi_get_value(error_strobe, &value);
        if (value.value.integer && pushed_at == 0) pushed_at = tb->cycle;
        vpi_get_value(retire_strobe, &value);
        if (value.value.integer && retired_at == 0) retired_at = tb->cycle;
      };
    }
    std::vector<Slot> slots = {make_reduce(0x90, kAllPus, block_8x1024(0)), make_header(kNop, 0x91)};
    tb->submit(slots);
    tb->wait_status(0x3, 0x2, 40000);
    std::vector<Record> records = tb->collect(tb->read_reg(kRegCmdHead));
    tb->ticks(20);
    tb->on_cycle = nullptr;
    if (records.size() >= 1) {
      Outcome failed;
      failed.status = kFailed;
      failed.err_code = item.code;
      failed.err_pu_mask = mask;
      failed.err_addr = item.addr;
      expect_record(records[0], 0x90, 0, kReduce, failed, item.name);
    }
    if (records.size() >= 2) check.equal(records[1].status, kAborted, item.name + " later command aborted");
    check.equal(tb->read_reg(kRegErrCount), 1, item.name + " one error record");
    check.equal(tb->read_reg(kRegErrRec0), item.code | (kReduce << 8) | (item.pu << 16),
                item.name + " record code and PU");
    check.equal(tb->read_reg(kRegErrRec1), 0, item.name + " record sequence number");
    check.equal(tb->read_reg(kRegErrRec2), item.addr, item.name + " record address");

    uint64_t first_report = ~0ull, last_event = 0;
    for (const EventSeen& event : tb->events) {
      if (event.seq != 0) continue;
      if (event.error) first_report = std::min(first_report, event.cycle);
      last_event = std::max(last_event, event.cycle);
    }
    if (check.expect(!tb->cancels.empty(), item.name + " cancel sent")) {
      check.equal(tb->cancels[0], 1, item.name + " cancel from the next command");
      check.expect(tb->cancel_cycles[0] <= first_report + 6,
                   item.name + " halt at the first report");
    }
    check.expect(pushed_at > last_event, item.name + " record pushed after the last item");
    check.expect(retired_at != 0 && pushed_at >= retired_at && pushed_at <= retired_at + 2,
                 item.name + " record pushed at the retire, cycle " + std::to_string(pushed_at) +
                     " against " + std::to_string(retired_at));
  }
}

// ============================================================================
// Watchdog
// ============================================================================

// The watchdog of a collective counts from the cycle in which its last
// member reaches its item, so queued time is free. The GEMMs that delay
// members stay below the limit, which counts for them from their dispatch.
void test_coll_watchdog() {
  constexpr uint32_t kLimit = 600;
  const unsigned late_pu = kPus - 1;

  // queued behind a long GEMM: no expiry
  tb->setup();
  tb->write_reg(kRegWatchdog, kLimit);
  for (auto& model : tb->pu) model.latency_min = model.latency_max = 300;
  tb->pu[late_pu].latency_min = tb->pu[late_pu].latency_max = 550;
  std::vector<Slot> slots = {make_gemm(0x70, 1u << late_pu, 8, 64, 32),
                             make_reduce(0x71, kAllPus, block_8x1024(0))};
  tb->submit(slots);
  std::vector<Record> records = tb->collect(2);
  for (unsigned i = 0; i < records.size(); ++i)
    expect_record(records[i], slots[i].tag(), i, slots[i].opcode(), Outcome{}, name_of("queued", i));

  // A member hangs after the last member has reached its item. Two
  // collectives go first, so that the start is found by commit number 3.
  tb->reset();
  tb->setup();
  tb->write_reg(kRegWatchdog, kLimit);
  for (auto& model : tb->pu) model.latency_min = model.latency_max = 40;
  tb->submit({make_reduce(0x7A, kAllPus, block_8x1024(0)), make_broadcast(0x7B, kAllPus, Broadcast{})});
  records = tb->collect(2);
  for (const Record& record : records) check.equal(record.status, kOk, "collectives before the hang");
  tb->pu[late_pu].latency_min = tb->pu[late_pu].latency_max = 500;
  if (kPus > 2) tb->pu[1].latency_min = tb->pu[1].latency_max = 2000;
  tb->pu[0].hangs[3] = true;
  if (kPus > 2) tb->pu[1].faults[3] = Fault{1, kErrPoison, 0, true};
  slots = {make_gemm(0x72, 1u << late_pu, 8, 64, 32), make_reduce(0x73, kAllPus, block_8x1024(0)),
           make_header(kNop, 0x74)};
  tb->submit(slots);
  tb->wait_status(0x3, 0x2, 40000);
  records = tb->collect(tb->read_reg(kRegCmdHead) - 2);
  if (records.size() >= 3) {
    expect_record(records[0], 0x72, 2, kGemm, Outcome{}, "GEMM before the hang");
    check.equal(records[1].status, kFailed, "hung collective fails");
    check.equal(records[1].err_code, kErrWatchdog, "watchdog code wins over link poison");
    check.equal(records[1].err_pu_mask, kPus > 2 ? 0x2 : 0,
                "ERR_PU_MASK names only the PU whose item met link poison before the cancel");
    check.equal(records[1].err_addr, 0, "watchdog address");
    check.equal(records[2].status, kAborted, "later command aborted");
  }
  check.equal(tb->read_reg(kRegErrRec0), 0xFF0407, "watchdog record of PU 0xFF");
  const Commit* commit = commit_of(3);
  if (check.expect(commit != nullptr && !tb->cancels.empty(), "watchdog cancel")) {
    check.equal(commit->number, 3, "third commit since the reset");
    check.equal(tb->cancels[0], 3, "the watchdog cancels the collective's own items");
    const uint64_t after = tb->cancel_cycles[0] - commit->last_start;
    check.expect(after >= kLimit && after <= kLimit + 12,
                 "watchdog " + std::to_string(after) + " cycles after the last member started");
  }

  // a non-member queued behind a long GEMM does not delay the start
  if (kPus > 2) {
    tb->reset();
    tb->setup();
    tb->write_reg(kRegWatchdog, kLimit);
    for (auto& model : tb->pu) model.latency_min = model.latency_max = 40;
    tb->pu[late_pu].latency_min = tb->pu[late_pu].latency_max = 550;
    tb->pu[0].hangs[1] = true;
    slots = {make_gemm(0x75, 1u << late_pu, 8, 64, 32), make_reduce(0x76, 0x3, block_8x1024(0))};
    tb->submit(slots);
    tb->wait_status(0x3, 0x2, 40000);
    commit = commit_of(1);
    if (check.expect(commit != nullptr && !tb->cancels.empty(), "watchdog of a subset")) {
      const uint64_t after = tb->cancel_cycles[0] - commit->cycle;
      check.expect(after >= kLimit && after <= kLimit + 30,
                   "subset watchdog " + std::to_string(after) + " cycles after the commit");
    }
    records = tb->collect(2);
    if (records.size() == 2) check.equal(records[1].err_code, kErrWatchdog, "subset watchdog code");
  }

  // an HBM error first, then the watchdog cancels the hung member and the
  // HBM error keeps its precedence
  tb->reset();
  tb->setup();
  tb->write_reg(kRegWatchdog, kLimit);
  for (auto& model : tb->pu) model.latency_min = model.latency_max = 60;
  tb->pu[0].latency_min = tb->pu[0].latency_max = 20;
  tb->pu[0].faults[0] = Fault{0, kErrRdSlverr, 0x5c0};
  tb->pu[kPus - 1].hangs[0] = true;
  slots = {make_reduce(0x77, kAllPus, block_8x1024(0)), make_header(kNop, 0x78)};
  tb->submit(slots);
  tb->wait_status(0x3, 0x2, 40000);
  records = tb->collect(tb->read_reg(kRegCmdHead));
  if (records.size() >= 1) {
    Outcome failed;
    failed.status = kFailed;
    failed.err_code = kErrRdSlverr;
    failed.err_pu_mask = 1;
    failed.err_addr = 0x5c0;
    expect_record(records[0], 0x77, 0, kReduce, failed, "HBM error then watchdog");
  }
  check.equal(tb->read_reg(kRegErrCount), 1, "one record for the late watchdog");
  check.equal(tb->read_reg(kRegErrRec0), 0x000401, "record of the HBM error");
  if (check.equal(tb->cancels.size(), 2, "cancel at the error and at the watchdog")) {
    check.equal(tb->cancels[0], 1, "first cancel from the next command");
    check.equal(tb->cancels[1], 0, "watchdog cancel from the collective");
  }
  check.equal(tb->events.size(), tb->pushed.size(), "hung member finished after the cancel");
}

// ============================================================================
// Engine reset
// ============================================================================

// The engine reset waits for every router to end, and the commit count
// starts again after it.
void test_coll_eng_reset() {
  tb->setup();
  for (auto& model : tb->pu) model.latency_min = 20, model.latency_max = 60;
  tb->submit({make_reduce(0x60, kAllPus, block_8x1024(0))});
  tb->collect(1);
  tb->submit({make_broadcast(0x61, kAllPus, Broadcast{})});
  while (!tb->timed_out && tb->commits.size() < 2) tb->tick();
  tb->router[0].hold = true;
  tb->ticks(200);
  std::vector<Record> records = tb->collect(1);
  if (!records.empty()) check.equal(records[0].status, kOk, "collective under a held router");
  tb->write_reg(kRegCtrl, kCtrlEnable | kCtrlEngReset);
  tb->ticks(400);
  check.equal(tb->read_reg(kRegStatus) & 4, 4, "engine reset waits for the held router");
  check.equal(tb->clears, 0, "no PU clear before the router ends");
  tb->router[0].hold = false;
  tb->wait_status(0x4, 0x0);
  check.equal(tb->clears, 1, "one clear after the router ended");
  check.equal(tb->read_reg(kRegStatus), 0x8, "idle after engine reset");

  // a collective held before its commit is dropped whole by the reset
  tb->pu[1 % kPus].latency_min = tb->pu[1 % kPus].latency_max = 600;
  std::vector<Slot> slots;
  for (unsigned i = 0; i < 4; ++i) slots.push_back(make_gemm(0x62 + i, 1u << (1 % kPus), 8, 64, 32));
  slots.push_back(make_reduce(0x66, kAllPus, block_8x1024(0)));
  tb->submit(slots);
  tb->ticks(100);
  const size_t commits_before = tb->commits.size();
  tb->write_reg(kRegCtrl, kCtrlEnable | kCtrlEngReset);
  tb->wait_status(0x4, 0x0);
  check.equal(tb->commits.size(), commits_before, "held collective dropped by the engine reset");
  check.equal(tb->read_reg(kRegCplTail), 2, "no records for dropped commands");

  tb->pu[1 % kPus].latency_min = tb->pu[1 % kPus].latency_max = 30;
  const uint32_t seq = tb->cpl_index;
  tb->submit({make_shift(0x67, kAllPus, Shift{})});
  records = tb->collect(1);
  if (!records.empty()) expect_record(records[0], 0x67, 0, kShift, Outcome{}, "after the reset");
  const Commit* commit = commit_of(0);
  check.expect(commit != nullptr && commit->number == 1, "commit number restarts at 1");
  (void)seq;
}

// rst_ni with a committed collective and one held behind it, then a clean
// collective whose commit number starts again at 1
void test_coll_rst() {
  tb->setup();
  for (auto& model : tb->pu) model.latency_min = model.latency_max = 300;
  tb->submit({make_reduce(0x50, kAllPus, block_8x1024(0)), make_broadcast(0x51, kAllPus, Broadcast{})});
  while (!tb->timed_out && tb->commits.empty()) tb->tick();
  tb->ticks(30);
  tb->reset(3);
  check.equal(tb->top->link_cfg_valid_o, 0, "no commit after the reset");
  check.equal(tb->top->work_valid_o, 0, "no push after the reset");
  check.equal(tb->read_reg(kRegStatus), 0x8, "idle after the reset");
  tb->setup();
  tb->submit({make_shift(0x52, kAllPus, Shift{})});
  std::vector<Record> records = tb->collect(1);
  if (!records.empty()) expect_record(records[0], 0x52, 0, kShift, Outcome{}, "after rst_ni");
  check.equal(tb->commits.size(), 1, "one commit since the reset");
  if (!tb->commits.empty()) check.equal(tb->commits[0].number, 1, "commit number restarts at 1");
}

// ============================================================================
// Random mix
// ============================================================================

// Random collectives among GEMMs and barriers, with queue backpressure and
// random router delays. Every command retires OK in ring order, every
// collective commits once in ring order with the streams of the model, and
// each PU takes its collective items in commit order.
void test_coll_random() {
  tb->setup();
  tb->router_min = 1;
  tb->router_max = 60;
  for (auto& model : tb->pu) {
    model.latency_min = 1;
    model.latency_max = 90;
    model.ready_percent = 60;
    model.start_delay = 1 + tb->rng() % 4;
  }
  const Mesh mesh(kPus);
  std::vector<Slot> all;
  for (unsigned batch = 0; batch < 5 && !tb->timed_out; ++batch) {
    std::vector<Slot> slots;
    for (unsigned i = 0; i < 12; ++i) {
      const uint64_t tag = 0xF000 + all.size();
      const unsigned kind = tb->rng() % 8;
      unsigned mask = 1 + tb->rng() % kAllPus;
      unsigned member = 0;
      for (unsigned p = 0; p < kPus; ++p)
        if ((mask >> p) & 1) member = p;
      Slot slot;
      if (kind < 2) {
        slot = make_gemm(tag, mask, 8, 64, popcount(mask) * 32);
      } else if (kind < 3) {
        slot = make_header(kBarrier, tag, tb->rng() % 2 ? mask : 0);
      } else if (kind < 5) {
        Reduce body = block_8x1024(member);
        body.rows = 1 + tb->rng() % 8;
        body.cols = 1 + tb->rng() % 100;
        body.src = 0x10000 + 256 * (tb->rng() % 4);
        body.src_stride = 256 * (4 + tb->rng() % 4);
        slot = make_reduce(tag, mask, body);
      } else if (kind < 6) {
        Broadcast body;
        body.src_pu = member;
        body.rows = 1 + tb->rng() % 4;
        slot = make_broadcast(tag, mask, body);
      } else {
        Shift body;
        body.topo = tb->rng() % 3;
        body.dir = tb->rng() % 2;
        if (body.topo != 0) mask = kAllPus;
        const unsigned group = body.topo == 0 ? popcount(mask) : body.topo == 1 ? mesh.width
                                                                                 : mesh.rows();
        if (group < 2) {
          body.topo = 0;
          mask = kAllPus;
        }
        const unsigned size = body.topo == 0 ? popcount(mask) : group;
        body.steps = 1 + tb->rng() % (std::max(size, 2u) - 1);
        slot = make_shift(tag, mask, body);
      }
      check.expect(!decode(slot, kPus).illegal, "random command " + std::to_string(all.size()) +
                                                    " legal in the model");
      slots.push_back(slot);
      all.push_back(slot);
    }
    tb->submit(slots);
    std::vector<Record> records = tb->collect(slots.size());
    for (unsigned i = 0; i < records.size(); ++i) {
      const unsigned seq = all.size() - slots.size() + i;
      expect_record(records[i], slots[i].tag(), seq, slots[i].opcode(), Outcome{},
                    name_of("random", seq));
    }
  }

  unsigned collectives = 0;
  uint32_t last_seq = 0;
  for (size_t i = 0; i < tb->commits.size(); ++i) {
    const Commit& commit = tb->commits[i];
    if (i > 0) check.expect(commit.seq > last_seq, "commits in ring order");
    last_seq = commit.seq;
  }
  for (uint32_t seq = 0; seq < all.size(); ++seq) {
    if (!is_collective(all[seq].opcode())) continue;
    collectives++;
    check_commit(all[seq], seq, name_of("random collective", seq));
  }
  check.equal(tb->commits.size(), collectives, "one commit per collective");
  std::map<unsigned, uint32_t> last_on;
  for (const EventSeen& event : tb->events) {
    if (!is_collective(all[event.seq].opcode())) continue;
    check.expect(!last_on.count(event.pu) || event.seq > last_on[event.pu],
                 "collective items finish in commit order");
    last_on[event.pu] = event.seq;
  }
  check.equal(tb->events.size(), tb->pushed.size(), "one event per work item");
}

std::vector<std::pair<const char*, std::function<void()>>> coll_tests() {
  std::vector<std::pair<const char*, std::function<void()>>> tests = {
      {"coll_config", test_coll_config},
      {"coll_rules", test_coll_rules},
      {"coll_commit", test_coll_commit},
      {"coll_abort_after_commit", test_coll_abort_after_commit},
      {"coll_error_merge", test_coll_error_merge},
      {"coll_watchdog", test_coll_watchdog},
      {"coll_eng_reset", test_coll_eng_reset},
      {"coll_random", test_coll_random},
      {"coll_rst", test_coll_rst},
  };
  if (kPus >= 2) tests.push_back({"coll_abort_before_commit", test_coll_abort_before_commit});
  return tests;
}
