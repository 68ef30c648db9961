// ============================================================================
// ctl_tests.h : directed and random control test cases
// ============================================================================

#pragma once

// ============================================================================
// Registers and host port
// ============================================================================

void test_registers() {
  check.equal(tb->read_reg(kRegId), 0x474E4D50, "ID");
  check.equal(tb->read_reg(kRegVersion), 0x00010200, "VERSION");
  check.equal(tb->read_reg(kRegConfig), (Mesh(kPus).width << 24) | 0x102000 | kPus, "CONFIG");
  check.equal(tb->read_reg(kRegStatus), 0x8, "STATUS after reset");
  check.equal(tb->read_reg(kRegCoalCount), 1, "IRQ_COAL_COUNT after reset");
  check.equal(tb->read_reg(kRegCmdHead), 0, "CMD_HEAD after reset");

  uint32_t value = 0xdead;
  const uint16_t past_perf = uint16_t(kRegPerf + 8 * (2 + 4 * kPus));
  for (uint16_t addr : std::vector<uint16_t>{0x00C, 0x018, 0x098, 0x180, 0x300, past_perf, 0x402}) {
    check.expect(tb->apb(false, addr, 0, &value), name_of("PSLVERR on unmapped read", addr));
    check.equal(value, 0, "unmapped read data");
    check.expect(tb->apb(true, addr, 1, nullptr), name_of("PSLVERR on unmapped write", addr));
  }

  tb->write_reg(kRegId, 0x12345678);
  check.equal(tb->read_reg(kRegId), 0x474E4D50, "ID ignores writes");

  tb->write_reg(kRegSem + 4 * 7, 0x11223344);
  tb->apb(true, kRegSem + 4 * 7, 0xAABBCCDD, nullptr, 0x4);
  check.equal(tb->read_reg(kRegSem + 4 * 7), 0x11BB3344, "SEM[7] byte strobe");
  tb->write_reg(kRegSem + 4 * 31, 5);
  check.equal(tb->read_reg(kRegSem + 4 * 31), 5, "SEM[31]");
  tb->write_reg(kRegErrPop, 1);
  check.equal(tb->read_reg(kRegErrCount), 0, "ERR_POP on an empty log");
}

void test_host_port() {
  // full beats and a four-beat burst
  std::vector<std::vector<uint8_t>> beats(4, std::vector<uint8_t>(64));
  for (unsigned beat = 0; beat < 4; ++beat)
    for (unsigned i = 0; i < 64; ++i) beats[beat][i] = uint8_t(beat * 64 + i + 1);
  check.equal(tb->host_write(0x1000, 3, 6, 1, beats, {~0ull, ~0ull, ~0ull, ~0ull}), 0,
              "INCR write OKAY");
  std::vector<std::vector<uint8_t>> back;
  check.equal(tb->host_read(0x1000, 3, 6, 1, &back), 0, "INCR read OKAY");
  for (unsigned beat = 0; beat < 4 && beat < back.size(); ++beat)
    check.expect(back[beat] == beats[beat], name_of("burst beat", beat));

  // narrow writes with strobes: four-byte transfers walking across a row
  std::vector<std::vector<uint8_t>> narrow(4, std::vector<uint8_t>(64, 0xEE));
  std::vector<uint64_t> strb;
  for (unsigned beat = 0; beat < 4; ++beat) {
    for (unsigned i = 0; i < 4; ++i) narrow[beat][8 + 4 * beat + i] = uint8_t(0xA0 + 4 * beat + i);
    strb.push_back(0xfull << (8 + 4 * beat));
  }
  check.equal(tb->host_write(0x1008, 3, 2, 1, narrow, strb), 0, "narrow write OKAY");
  std::vector<uint8_t> row = tb->read_bytes(0x1000, 64);
  for (unsigned i = 0; i < 64; ++i) {
    const uint8_t expected = (i >= 8 && i < 24) ? uint8_t(0xA0 + i - 8) : uint8_t(i + 1);
    if (!check.equal(row[i], expected, name_of("narrow merge byte", i))) break;
  }

  // unaligned start
  std::vector<uint8_t> pattern(128);
  for (unsigned i = 0; i < 128; ++i) pattern[i] = uint8_t(0x40 + i);
  tb->write_bytes(0x1100, pattern.data(), 128);
  std::vector<std::vector<uint8_t>> odd(2, std::vector<uint8_t>(64, 0x5C));
  check.equal(tb->host_write(0x1105, 1, 6, 1, odd, {~0ull, ~0ull}), 0, "unaligned write");
  row = tb->read_bytes(0x1100, 128);
  check.equal(row[4], 0x44, "byte below an unaligned start");
  check.equal(row[5], 0x5C, "first byte of an unaligned start");
  check.equal(row[127], 0x5C, "last byte of the second beat");

  // DECERR across the window end, data discarded
  tb->write_bytes(0x3FC0, std::vector<uint8_t>(64, 0x77).data(), 64);
  std::vector<std::vector<uint8_t>> junk(2, std::vector<uint8_t>(64, 0x99));
  check.equal(tb->host_write(0x3FC0, 1, 6, 1, junk, {~0ull, ~0ull}), 3, "DECERR write");
  check.equal(tb->read_bytes(0x3FC0, 1)[0], 0x77, "DECERR write discarded");
  back.clear();
  check.equal(tb->host_read(0x3FC0, 1, 6, 1, &back), 3, "DECERR read");
  check.expect(!back.empty() && back[0] == std::vector<uint8_t>(64, 0), "DECERR read returns zero");
  check.equal(tb->host_write(0x10000, 0, 6, 1, {junk[0]}, {~0ull}), 3, "DECERR high address");

  // FIXED and WRAP
  check.equal(tb->host_write(0x3FC0, 0, 6, 0, {junk[0]}, {~0ull}), 2, "FIXED write SLVERR");
  check.equal(tb->read_bytes(0x3FC0, 1)[0], 0x77, "SLVERR write discarded");
  check.equal(tb->host_read(0x1000, 1, 6, 2, nullptr), 2, "WRAP read SLVERR");
}

// Stored bit errors: a single error is corrected and counted, a double error
// in one 64-bit lane answers SLVERR, and a slot with a double error fails as
// uncorrectable ECC.
void test_ring_ecc() {
  std::vector<uint8_t> row(64);
  for (unsigned i = 0; i < 64; ++i) row[i] = uint8_t(0x11 * i + 3);
  tb->write_bytes(0x1800, row.data(), 64);
  const uint32_t before = tb->read_reg(0x090);
  check.expect(flip_ring_bit("gen_bank[0].u_data", 0x1800 / 64, 77), "bit flip reached the macro");
  check.expect(tb->read_bytes(0x1800, 64) == row, "single error corrected");
  check.equal(tb->read_reg(0x090), before + 1, "ECC_CORRECTED counts the ring");

  flip_ring_bit("gen_bank[1].u_data", 0x1800 / 64, 3);
  flip_ring_bit("gen_bank[1].u_data", 0x1800 / 64, 9);
  check.equal(tb->host_read(0x1800, 0, 6, 1, nullptr), 2, "double error answers SLVERR");

  tb->setup();
  tb->put_slot(make_header(kNop, 0xEC));
  flip_ring_bit("gen_bank[0].u_data", kCmdBase / 64, 70);
  flip_ring_bit("gen_bank[0].u_data", kCmdBase / 64, 71);
  tb->write_reg(kRegCmdTail, tb->tail);
  std::vector<Record> records = tb->collect(1);
  if (!records.empty()) {
    check.equal(records[0].status, kFailed, "slot with a double error fails");
    check.equal(records[0].err_code, 0x05, "uncorrectable ECC code");
  }
  check.equal(tb->read_reg(kRegErrRec0), 0xFF0005, "ECC error record");
}

// ============================================================================
// Ordering
// ============================================================================

void test_nop_order() {
  tb->setup();
  std::vector<Slot> slots;
  for (unsigned i = 0; i < 10; ++i) slots.push_back(make_header(kNop, 0x100 + i));
  tb->submit(slots);
  std::vector<Record> records = tb->collect(10);
  for (unsigned i = 0; i < records.size(); ++i)
    expect_record(records[i], 0x100 + i, i, kNop, Outcome{}, name_of("NOP", i));
  check.equal(tb->read_reg(kRegCmdHead), 10, "CMD_HEAD");
  check.equal(tb->read_reg(kRegIrqStatus) & 1, 1, "COMPLETION raised");
  tb->wait_status(0x9, 0x8);
}

// Random GEMMs on random PU sets complete out of order on the PUs and must
// retire in ring order with the shard width of their placement.
void test_gemm_random() {
  tb->setup();
  for (auto& model : tb->pu) {
    model.latency_min = 1;
    model.latency_max = 60;
    model.ready_percent = 70;
  }
  std::vector<Slot> all;
  uint32_t seq = 0;
  for (unsigned batch = 0; batch < 4; ++batch) {
    std::vector<Slot> slots;
    for (unsigned i = 0; i < 12; ++i) {
      const unsigned mask = 1 + tb->rng() % kAllPus;
      const unsigned parts = popcount(mask);
      const uint32_t n = parts * (1 + tb->rng() % 200);
      // X of one PU, so POLICY 0 takes OS-S by row 3 of the selection table
      const unsigned m = 1 + tb->rng() % 32;
      const unsigned k = 1 + tb->rng() % std::min(4096u, 65536 / m / 64 * 64);
      slots.push_back(make_gemm(0x1000 + all.size(), mask, m, k, n));
      all.push_back(slots.back());
    }
    tb->submit(slots);
    std::vector<Record> records = tb->collect(slots.size());
    for (unsigned i = 0; i < records.size(); ++i, ++seq)
      expect_record(records[i], slots[i].tag(), seq, kGemm, Outcome{}, name_of("GEMM", seq));
  }

  // placement seen at the PU ports
  std::map<uint32_t, unsigned> set_of;
  std::map<uint32_t, uint32_t> n_of;
  uint32_t last_seq[kPus] = {};
  bool first[kPus];
  std::fill(first, first + kPus, true);
  for (const Pushed& push : tb->pushed) {
    set_of[push.seq] |= 1u << push.pu;
    n_of[push.seq] = push.n;
    check.equal(push.id, push.seq % 16, "work item in-flight id");
    check.expect(first[push.pu] || push.seq > last_seq[push.pu], "per-PU dispatch order");
    first[push.pu] = false;
    last_seq[push.pu] = push.seq;
  }
  for (uint32_t s = 0; s < all.size(); ++s) {
    const Decoded decoded = decode(all[s], kPus);
    check.equal(set_of[s], decoded.pu_set, name_of("PU set of", s));
    check.equal(n_of[s], decoded.shard_n, name_of("shard N of", s));
  }
  check.equal(tb->events.size(), tb->pushed.size(), "one event per work item");
}

void test_tail_race() {
  tb->setup();
  tb->put_slot(make_header(kNop, 1));
  tb->write_reg(kRegCmdTail, tb->tail);
  tb->put_slot(make_header(kNop, 2));
  tb->put_slot(make_header(kNop, 3));
  tb->write_reg(kRegCmdTail, tb->tail);
  tb->put_slot(make_gemm(4, 1, 8, 64, 32));
  tb->write_reg(kRegCmdTail, tb->tail);
  std::vector<Record> records = tb->collect(4);
  for (unsigned i = 0; i < records.size(); ++i)
    check.equal(records[i].tag, i + 1, name_of("tag after tail writes", i));
}

// ============================================================================
// Legality and errors
// ============================================================================

void run_illegal(const Slot& bad, const char* what) {
  tb->reset();
  tb->setup();
  tb->submit({make_header(kNop, 1), bad});
  std::vector<Record> records = tb->collect(2);
  const Outcome outcome = expect_outcome(bad, kPus, false, nullptr);
  if (records.size() == 2) expect_record(records[1], bad.tag(), 1, bad.opcode(), outcome, what);
}

void test_illegal_forms() {
  struct Case {
    const char* name;
    Slot slot;
  };
  std::vector<Case> cases;
  Slot slot = make_gemm(7, 1, 8, 64, 32);
  cases.push_back({"legal GEMM", slot});
  slot.word[0] |= 1ull << 12;
  cases.push_back({"reserved header bit", slot});
  cases.push_back({"unknown opcode", make_header(0x0A, 7)});
  cases.push_back({"M = 0", make_gemm(7, 1, 0, 64, 32)});
  cases.push_back({"M above D", make_gemm(7, 1, 33, 64, 32)});
  cases.push_back({"K = 0", make_gemm(7, 1, 8, 0, 32)});
  cases.push_back({"N = 0", make_gemm(7, 1, 8, 64, 0)});
  cases.push_back({"PU beyond num_pu", make_gemm(7, 0x10, 8, 64, 32)});
  cases.push_back({"PU mask zero", make_gemm(7, 0, 8, 64, 32)});
  slot = make_gemm(7, 1, 8, 64, 32);
  slot.word[6] = 0x10040;
  cases.push_back({"W_ADDR alignment", slot});
  slot = make_gemm(7, 1, 8, 64, 32);
  slot.word[9] |= 1ull << 40;
  cases.push_back({"Y_ADDR above bit 31", slot});
  slot = make_gemm(7, 1, 8, 64, 32);
  slot.word[10] = 65 | (uint64_t(4096) << 32);
  cases.push_back({"X_STRIDE alignment", slot});
  slot = make_gemm(7, 1, 8, 64, 32);
  slot.word[4] |= 2;
  cases.push_back({"DTYPE 2", slot});
  slot = make_gemm(7, 1, 8, 64, 32);
  slot.word[0] |= 3ull << 48;
  cases.push_back({"DATAFLOW 3", slot});
  cases.push_back({"POLICY 6", make_gemm(7, 1, 8, 64, 32, 6)});
  cases.push_back({"single with two PUs", make_gemm(7, 3, 8, 64, 32, 1)});
  cases.push_back({"OS-S N not a multiple", make_gemm(7, 7, 8, 64, 100, 2)});
  cases.push_back({"POLICY 0 N not a multiple", make_gemm(7, 7, 8, 64, 100)});
  cases.push_back({"OS-S N multiple of 3", make_gemm(7, 7, 8, 64, 99)});
  cases.push_back({"IS-S unsupported", make_gemm(7, 3, 8, 64, 32, 3)});
  cases.push_back({"ATTENTION unsupported", make_header(kAttention, 7)});
  slot = make_gemm(7, 1, 8, 64, 32);
  slot.word[13] = 1;
  cases.push_back({"GEMM reserved word", slot});
  slot = make_header(kNop, 7);
  slot.word[5] = 1;
  cases.push_back({"NOP with a body", slot});
  cases.push_back({"SEMAPHORE op 2", make_semaphore(7, 2, 1, 1)});
  for (const Case& item : cases) run_illegal(item.slot, item.name);

  // reserved GEMM words, one bit and all bits
  for (int word = 12; word < 16; ++word) {
    for (uint64_t value : {uint64_t(1) << (word * 4 - 3), ~uint64_t(0)}) {
      slot = make_gemm(7, 1, 8, 64, 32);
      slot.word[word] = value;
      const std::string what = name_of("GEMM reserved word", word) +
                               (value == ~uint64_t(0) ? " all bits" : " one bit");
      const Outcome outcome = expect_outcome(slot, kPus, false, nullptr);
      check.equal(outcome.status, kFailed, what + " model status");
      check.equal(outcome.err_code, kErrIllegal, what + " model error code");
      run_illegal(slot, what.c_str());
    }
  }
}

// An illegal command halts fetch. Commands fetched behind it are aborted, the
// rest run after CLEAR_ERROR with the next sequence numbers.
void test_illegal_halt() {
  tb->setup();
  std::vector<Slot> slots = {make_header(kNop, 10), make_gemm(11, 1, 0, 64, 32)};
  for (unsigned i = 0; i < 6; ++i) slots.push_back(make_header(kNop, 12 + i));
  tb->submit(slots);
  tb->wait_status(0x3, 0x2);
  const uint32_t halt_head = tb->read_reg(kRegCmdHead);
  check.expect(halt_head >= 2 && halt_head <= slots.size(), "head stops behind the failure");
  std::vector<Record> records = tb->collect(halt_head);
  for (unsigned i = 0; i < records.size(); ++i) {
    const Outcome outcome = expect_outcome(slots[i], kPus, i >= 2, nullptr);
    expect_record(records[i], slots[i].tag(), i, slots[i].opcode(), outcome, name_of("halt", i));
  }
  check.equal(tb->read_reg(kRegIrqStatus) & 2, 2, "ERROR raised");
  check.equal(tb->read_reg(kRegErrCount), 1, "one error record");
  check.equal(tb->read_reg(kRegErrRec0), 0xFF0106, "error record code, opcode, PU");
  check.equal(tb->read_reg(kRegErrRec1), 1, "error record sequence number");
  check.equal(tb->read_reg(kRegErrRec2), 0, "error record address");
  tb->ticks(50);
  check.equal(tb->read_reg(kRegCmdHead), halt_head, "no fetch while halted");

  tb->write_reg(kRegCtrl, kCtrlEnable | kCtrlClearError);
  check.equal(tb->read_reg(kRegCtrl) & 0xC, 0, "CLEAR_ERROR reads 0");
  records = tb->collect(slots.size() - halt_head);
  for (unsigned i = 0; i < records.size(); ++i) {
    const unsigned slot = halt_head + i;
    expect_record(records[i], slots[slot].tag(), slot, kNop, Outcome{}, name_of("resume", slot));
  }
}

// A GEMM fails on its PU while later commands are queued and running.
void test_abort_inflight() {
  tb->setup();
  for (auto& model : tb->pu) {
    model.latency_min = 150;
    model.latency_max = 250;
  }
  tb->pu[0].latency_min = tb->pu[0].latency_max = 120;
  tb->pu[0].faults[1] = Fault{0, kErrWrDecerr, 0x4440};
  // PU 2 gets more items than its queue holds, so one waits in the
  // distributor when the cancel arrives
  std::vector<Slot> slots = {make_gemm(20, 2, 8, 64, 32), make_gemm(21, 1, 8, 64, 32),
                             make_gemm(22, 2, 8, 64, 32), make_gemm(23, 3, 8, 64, 64)};
  for (unsigned i = 0; i < 5; ++i) slots.push_back(make_gemm(24 + i, 4, 8, 64, 32));
  slots.push_back(make_gemm(29, 1, 8, 64, 32));
  tb->pu[2].latency_min = tb->pu[2].latency_max = 400;
  tb->submit(slots);
  tb->wait_status(0x3, 0x2, 40000);
  const uint32_t halt_head = tb->read_reg(kRegCmdHead);
  std::vector<Record> records = tb->collect(halt_head);
  std::map<unsigned, Fault> fault = {{1, tb->pu[0].faults[1]}};
  for (unsigned i = 0; i < records.size(); ++i) {
    const Outcome outcome =
        expect_outcome(slots[i], kPus, i > 1, i == 1 ? &fault : nullptr);
    expect_record(records[i], slots[i].tag(), i, kGemm, outcome, name_of("abort", i));
  }
  check.expect(!tb->cancels.empty() && tb->cancels[0] == 2,
               "cancel covers the commands after the failure only");
  bool late_push = false;
  for (const Pushed& push : tb->pushed)
    late_push |= !tb->cancel_cycles.empty() && push.cycle >= tb->cancel_cycles[0] && push.seq >= 1;
  check.expect(!late_push, "no push of a cancelled command after the cancel");
  unsigned on_pu2 = 0;
  for (const Pushed& push : tb->pushed) on_pu2 += push.pu == 2;
  check.expect(on_pu2 == 4, "fifth PU 2 item dropped in the distributor");
  check.equal(tb->read_reg(kRegErrRec0), 0x000104, "error record code, opcode, PU");
  check.equal(tb->read_reg(kRegErrRec1), 1, "error record sequence number");
  check.equal(tb->read_reg(kRegErrRec2), 0x4440, "error record address");
  unsigned cancelled = 0;
  for (const EventSeen& event : tb->events) cancelled += event.cancelled;
  check.expect(cancelled > 0, "later work items were cancelled at the PUs");
  check.equal(tb->events.size(), tb->pushed.size(), "one event per work item");
  check.equal(tb->read_reg(kRegStatus) & 0xff01, 0, "nothing left in flight");
}

// The failing command still has an item waiting in the distributor for a
// full PU queue when its other item fails. That item is still pushed, because
// the cancel covers only the later commands.
void test_abort_held_in_dist() {
  tb->setup();
  tb->pu[0].latency_min = tb->pu[0].latency_max = 60;
  tb->pu[2].latency_min = tb->pu[2].latency_max = 500;
  std::vector<Slot> slots;
  for (unsigned i = 0; i < 4; ++i) slots.push_back(make_gemm(140 + i, 4, 8, 64, 32));
  slots.push_back(make_gemm(144, 5, 8, 64, 64));
  slots.push_back(make_gemm(145, 2, 8, 64, 32));
  tb->pu[0].faults[4] = Fault{0, kErrRdSlverr, 0x40};
  tb->submit(slots);
  tb->wait_status(0x3, 0x2, 40000);
  const uint32_t halt_head = tb->read_reg(kRegCmdHead);
  std::vector<Record> records = tb->collect(halt_head);
  std::map<unsigned, Fault> fault = {{4, tb->pu[0].faults[4]}};
  for (unsigned i = 0; i < records.size(); ++i)
    expect_record(records[i], slots[i].tag(), i, kGemm,
                  expect_outcome(slots[i], kPus, i > 4, i == 4 ? &fault : nullptr),
                  name_of("held in distributor", i));
  check.expect(!tb->cancels.empty() && tb->cancels[0] == 5, "cancel starts after the failed command");
  bool late_push = false;
  bool held_push = false;
  for (const Pushed& push : tb->pushed) {
    const bool after = !tb->cancel_cycles.empty() && push.cycle >= tb->cancel_cycles[0];
    late_push |= after && push.seq >= 5;
    held_push |= after && push.seq == 4 && push.pu == 2;
  }
  check.expect(!late_push, "later command not pushed after the cancel");
  check.expect(held_push, "held item of the failed command pushed after the cancel");
  bool held_done = false;
  for (const EventSeen& event : tb->events)
    held_done |= event.pu == 2 && event.seq == 4 && !event.cancelled && !event.error;
  check.expect(held_done, "held item of the failed command ran to the end");
  check.equal(tb->events.size(), tb->pushed.size(), "one event per work item");
}

// Both items of one command fail with one code at one address, the higher PU
// two cycles first, so both errors arrive before the cancel. The completion
// record names both PUs and the error record the lower.
void test_error_two_pus() {
  tb->setup();
  tb->pu[0].latency_min = tb->pu[0].latency_max = 42;
  tb->pu[1].latency_min = tb->pu[1].latency_max = 40;
  tb->pu[0].faults[1] = Fault{0, kErrRdSlverr, 0x9c0};
  tb->pu[1].faults[1] = Fault{1, kErrRdSlverr, 0x9c0};
  std::vector<Slot> slots = {make_header(kNop, 180), make_gemm(181, 3, 8, 64, 64),
                             make_gemm(182, 4, 8, 64, 32)};
  tb->submit(slots);
  std::vector<Record> records = tb->collect(3);
  Outcome failed;
  failed.status = kFailed;
  failed.err_code = kErrRdSlverr;
  failed.err_pu_mask = 0x3;
  failed.err_addr = 0x9c0;
  Outcome aborted;
  aborted.status = kAborted;
  if (records.size() == 3) {
    expect_record(records[0], 180, 0, kNop, Outcome{}, "before the failure");
    expect_record(records[1], 181, 1, kGemm, failed, "failed on two PUs");
    expect_record(records[2], 182, 2, kGemm, aborted, "after the failure");
  }
  uint64_t first_error = 0;
  for (const EventSeen& event : tb->events)
    if (event.seq == 1 && event.error && event.pu == 1) first_error = event.cycle;
  bool lower_later = false;
  for (const EventSeen& event : tb->events)
    lower_later |= event.seq == 1 && event.error && event.pu == 0 && event.cycle > first_error;
  check.expect(first_error != 0 && lower_later, "PU 1 reported before PU 0");
  check.expect(!tb->cancels.empty() && tb->cancels[0] == 2, "cancel starts after the failed command");
  check.equal(tb->read_reg(kRegErrCount), 1, "one error record");
  check.equal(tb->read_reg(kRegErrRec0), 0x000101, "error record code, opcode and lowest PU");
  check.equal(tb->read_reg(kRegErrRec1), 1, "error record sequence number");
  check.equal(tb->read_reg(kRegErrRec2), 0x9c0, "error record address");
}

// The failed command's item on PU 1 is queued behind an earlier command when
// its item on PU 0 fails. The queued item still runs and fails on its own.
void test_error_two_pus_staggered() {
  tb->setup();
  tb->pu[0].latency_min = tb->pu[0].latency_max = 50;
  tb->pu[1].latency_min = tb->pu[1].latency_max = 400;
  tb->pu[0].faults[1] = Fault{0, kErrRdSlverr, 0x5c0};
  tb->pu[1].faults[1] = Fault{1, kErrRdSlverr, 0x5c0};
  std::vector<Slot> slots = {make_gemm(190, 2, 16, 64, 32), make_gemm(191, 3, 8, 64, 64),
                             make_gemm(192, 1, 8, 64, 32)};
  tb->submit(slots);
  std::vector<Record> records = tb->collect(3);
  Outcome failed;
  failed.status = kFailed;
  failed.err_code = kErrRdSlverr;
  failed.err_pu_mask = 0x3;
  failed.err_addr = 0x5c0;
  Outcome aborted;
  aborted.status = kAborted;
  if (records.size() == 3) {
    expect_record(records[0], 190, 0, kGemm, Outcome{}, "earlier command on PU 1");
    expect_record(records[1], 191, 1, kGemm, failed, "failed command");
    expect_record(records[2], 192, 2, kGemm, aborted, "later command on PU 0");
  }
  uint64_t halted = tb->cancel_cycles.empty() ? 0 : tb->cancel_cycles[0];
  bool queued_ran = false;
  for (const EventSeen& event : tb->events)
    queued_ran |= event.pu == 1 && event.seq == 1 && event.error && !event.cancelled &&
                  halted != 0 && event.cycle > halted;
  check.expect(queued_ran, "queued item of the failed command ran after the cancel and failed");
  check.expect(!tb->cancels.empty() && tb->cancels[0] == 2, "cancel starts after the failed command");
  check.equal(tb->read_reg(kRegErrCount), 1, "one error record");
  check.equal(tb->read_reg(kRegErrRec0), 0x000101, "error record code, opcode and lowest PU");
  check.equal(tb->read_reg(kRegErrRec1), 1, "error record sequence number");
}

void test_watchdog() {
  tb->setup();
  tb->write_reg(kRegWatchdog, 300);
  tb->pu[1].hangs[0] = true;
  tb->pu[1].latency_min = tb->pu[1].latency_max = 20;
  std::vector<Slot> slots = {make_gemm(30, 2, 8, 64, 32), make_gemm(31, 1, 8, 64, 32)};
  tb->submit(slots);
  std::vector<Record> records = tb->collect(2);
  if (records.size() == 2) {
    check.equal(records[0].status, kFailed, "hung command fails");
    check.equal(records[0].err_code, kErrWatchdog, "watchdog error code");
    check.equal(records[1].status, kAborted, "later command aborted");
  }
  check.equal(tb->read_reg(kRegErrRec0), 0xFF0107, "watchdog record code, opcode, PU");
}

void test_errlog_overflow() {
  tb->setup();
  for (unsigned i = 0; i < 18; ++i) {
    tb->submit({make_header(0x0B, 40 + i)});
    tb->collect(1);
    tb->write_reg(kRegCtrl, kCtrlEnable | kCtrlClearError);
  }
  check.equal(tb->read_reg(kRegErrCount), 16, "ERR_COUNT saturates at 16");
  check.equal(tb->read_reg(kRegErrOverflow), 2, "ERR_OVERFLOW");
  check.equal(tb->read_reg(kRegErrRec1), 0, "oldest record kept");
  check.equal(tb->read_reg(kRegErrRec0), 0xFF0B06, "opcode of an unknown command");
  tb->write_reg(kRegErrPop, 0);
  check.equal(tb->read_reg(kRegErrCount), 15, "ERR_POP removes one");
  check.equal(tb->read_reg(kRegErrRec1), 1, "next oldest record");
  tb->submit({make_header(0x0B, 99)});
  tb->collect(1);
  check.equal(tb->read_reg(kRegErrCount), 16, "log refills after a pop");
  check.equal(tb->read_reg(kRegErrOverflow), 2, "no overflow while room");
}

// ============================================================================
// Barrier and semaphores
// ============================================================================

void test_barrier() {
  tb->setup();
  tb->pu[0].latency_min = tb->pu[0].latency_max = 300;
  tb->pu[1].latency_min = tb->pu[1].latency_max = 5;
  tb->pu[2].latency_min = tb->pu[2].latency_max = 600;
  std::vector<Slot> slots = {make_gemm(50, 1, 8, 64, 32), make_gemm(51, 4, 8, 64, 32),
                             make_header(kBarrier, 52, 0x3), make_gemm(53, 2, 8, 64, 32),
                             make_header(kBarrier, 54, 0), make_gemm(55, 2, 8, 64, 32)};
  tb->submit(slots);
  std::vector<Record> records = tb->collect(slots.size());
  for (unsigned i = 0; i < records.size(); ++i)
    expect_record(records[i], slots[i].tag(), i, slots[i].opcode(), Outcome{},
                  name_of("barrier", i));
  uint64_t done[8] = {}, pushed_at[8] = {};
  for (const EventSeen& event : tb->events) done[event.seq] = event.cycle;
  for (const Pushed& push : tb->pushed) pushed_at[push.seq] = push.cycle;
  check.expect(pushed_at[3] > done[0], "barrier on PU 0-1 waits for the PU 0 command");
  check.expect(pushed_at[3] < done[1], "barrier on PU 0-1 does not wait for PU 2");
  check.expect(pushed_at[5] > done[1], "barrier with mask 0 waits for every PU");
}

void test_semaphores() {
  tb->setup();
  tb->pu[0].latency_min = tb->pu[0].latency_max = 200;

  // wait held until a host write
  tb->submit({make_semaphore(60, 1, 3, 2), make_gemm(61, 2, 8, 64, 32)});
  tb->ticks(300);
  check.expect(tb->pushed.empty(), "SEM WAIT holds later dispatch");
  check.equal(tb->read_reg(kRegCplTail), 0, "SEM WAIT not retired");
  tb->write_reg(kRegSem + 4 * 3, 1);
  tb->ticks(100);
  check.expect(tb->pushed.empty(), "SEM WAIT still held below its value");
  tb->write_reg(kRegSem + 4 * 3, 2);
  std::vector<Record> records = tb->collect(2);
  check.expect(records.size() == 2 && records[0].status == kOk && records[1].status == kOk,
               "SEM WAIT passes at its value");

  // add after earlier work on the mask, signal after retire
  Slot work = make_gemm(62, 1, 8, 64, 32);
  set_signal(work, 5, 3);
  Slot failing = make_gemm(63, 2, 8, 64, 32);
  set_signal(failing, 6, 1);
  tb->submit({work, make_semaphore(64, 0, 4, 5, 0x1)});
  tb->ticks(50);
  check.equal(tb->read_reg(kRegSem + 4 * 4), 0, "SEM ADD waits for PU 0");
  tb->collect(2);
  check.equal(tb->read_reg(kRegSem + 4 * 4), 5, "SEM ADD applied");
  check.equal(tb->read_reg(kRegSem + 4 * 5), 3, "signal after OK retire");

  tb->pu[1].faults[4] = Fault{1, kErrRdSlverr, 0x80};
  tb->submit({failing});
  tb->collect(1);
  check.equal(tb->read_reg(kRegSem + 4 * 6), 0, "no signal from a failed command");
  tb->write_reg(kRegCtrl, kCtrlEnable | kCtrlClearError);

  // signal of one command feeds the wait of the next
  Slot first = make_header(kNop, 65);
  set_signal(first, 8, 1);
  Slot second = make_header(kNop, 66);
  set_wait(second, 8, 1);
  Slot third = make_semaphore(67, 1, 8, 1);
  tb->submit({first, second, third});
  records = tb->collect(3);
  for (unsigned i = 0; i < records.size(); ++i)
    check.equal(records[i].status, kOk, name_of("signal then wait", i));

  // host write racing a hardware add: the add lands on the old or the
  // written value, never lost or doubled
  for (unsigned delay = 0; delay < 12; ++delay) {
    tb->write_reg(kRegSem + 4 * 10, 100);
    tb->submit({make_semaphore(68, 0, 10, 7, 0x1)});
    tb->ticks(delay);
    tb->write_reg(kRegSem + 4 * 10, 1000);
    tb->collect(1);
    const uint32_t value = tb->read_reg(kRegSem + 4 * 10);
    check.expect(value == 1000 || value == 1007, name_of("host write racing an add", delay));
  }
}

// ============================================================================
// Interrupts and completion ring
// ============================================================================

void test_irq() {
  tb->setup(kCplSize, 4);
  tb->write_reg(kRegMsiLo, 0xFEE00000);
  tb->write_reg(kRegMsiHi, 0x1);
  tb->write_reg(kRegMsiData, 0xABCD);
  tb->write_reg(kRegIrqMask, 0x1F);

  tb->submit({make_header(kNop, 1), make_header(kNop, 2), make_header(kNop, 3)});
  tb->collect(3);
  check.equal(tb->read_reg(kRegIrqStatus) & 1, 0, "three of four coalesced");
  tb->submit({make_header(kNop, 4)});
  tb->collect(1);
  check.equal(tb->read_reg(kRegIrqStatus) & 1, 1, "fourth raises COMPLETION");
  tb->ticks(20);
  check.equal(tb->msi_count, 1, "one MSI");
  check.equal(tb->msi_addr, 0x1FEE00000ull, "MSI address");
  check.equal(tb->msi_data, 0xABCD, "MSI data");
  tb->write_reg(kRegIrqStatus, 1);
  check.equal(tb->read_reg(kRegIrqStatus), 0, "W1C");

  // timer
  tb->write_reg(kRegCoalCount, 100);
  tb->write_reg(kRegCoalTimer, 200);
  tb->submit({make_header(kNop, 5)});
  tb->collect(1);
  check.equal(tb->read_reg(kRegIrqStatus) & 1, 0, "timer not yet expired");
  tb->ticks(220);
  check.equal(tb->read_reg(kRegIrqStatus) & 1, 1, "timer raises COMPLETION");
  tb->ticks(20);
  check.equal(tb->msi_count, 2, "MSI for the timer");
  tb->write_reg(kRegIrqStatus, 1);

  // IRQ bit
  tb->write_reg(kRegCoalTimer, 0);
  Slot flagged = make_header(kNop, 6);
  flagged.word[0] |= 1 << 8;
  tb->submit({flagged});
  tb->collect(1);
  check.equal(tb->read_reg(kRegIrqStatus) & 1, 1, "IRQ bit raises COMPLETION");
  tb->ticks(20);
  check.equal(tb->msi_count, 3, "MSI for the IRQ bit");

  // B error
  tb->msi_resp = 2;
  tb->write_reg(kRegIrqStatus, 1);
  tb->submit({flagged});
  tb->collect(1);
  tb->ticks(40);
  check.equal(tb->read_reg(kRegIrqStatus) & 0x8, 0x8, "MSI_ERROR after a B error");
  tb->msi_resp = 0;
  tb->ticks(40);
  check.equal(tb->msi_count, 5, "MSI_ERROR sends one more MSI");
}

// The timer is measured from the edge that takes the retire strobe of a lone
// uncounted record to the edge that sets COMPLETION, which must be exactly
// IRQ_COAL_TIMER cycles. Two timer values also check the count per cycle.
void test_irq_timer() {
  tb->setup();
  tb->write_reg(kRegCoalCount, 100);
  vpiHandle retire, status;
  if (!signal_handle("retire", &retire) || !signal_handle("irq_status", &status)) return;
  auto value_of = [](vpiHandle handle) {
    s_vpi_value value;
    value.format = vpiIntVal;
    vpi_get_value(handle, &value);
    return uint32_t(value.value.integer);
  };

  unsigned retires = 0;
  uint64_t retire_cycle = 0, raise_cycle = 0;
  tb->on_cycle = [&] {
    if (value_of(retire) && retires++ == 0) retire_cycle = tb->cycle + 1;
    if ((value_of(status) & 1) && raise_cycle == 0) raise_cycle = tb->cycle;
  };

  const uint32_t timers[2] = {20, 37};
  uint64_t latency[2] = {};
  for (unsigned run = 0; run < 2; ++run) {
    const std::string what = name_of("IRQ_COAL_TIMER", timers[run]);
    tb->write_reg(kRegCoalTimer, timers[run]);
    check.equal(tb->read_reg(kRegIrqStatus) & 1, 0, what + " COMPLETION clear before");
    retires = 0;
    raise_cycle = 0;
    tb->submit({make_header(kNop, 90 + run)});
    tb->collect(1);
    for (unsigned i = 0; i < 4 * timers[run] && raise_cycle == 0; ++i) tb->tick();
    check.equal(retires, 1, what + " one retire strobe");
    check.expect(raise_cycle != 0, what + " COMPLETION raised");
    latency[run] = raise_cycle - retire_cycle;
    check.equal(latency[run], timers[run], what + " cycles from retire to COMPLETION");
    tb->write_reg(kRegIrqStatus, 1);
  }
  check.equal(latency[1] - latency[0], timers[1] - timers[0], "latency difference");
  tb->on_cycle = nullptr;
}

void test_cpl_full() {
  tb->setup(4);
  tb->write_reg(kRegWatchdog, 100);
  tb->pu[0].latency_min = tb->pu[0].latency_max = 10;
  std::vector<Slot> slots;
  for (unsigned i = 0; i < 6; ++i) slots.push_back(make_gemm(70 + i, 1, 8, 64, 32));
  tb->submit(slots);
  tb->ticks(600);
  check.equal(tb->read_reg(kRegCplTail), 3, "ring holds CPL_SIZE - 1 records");
  check.equal(tb->read_reg(kRegIrqStatus) & 0x10, 0x10, "CPL_FULL raised");
  check.equal(tb->read_reg(kRegStatus) & 0x2, 0, "full ring is no error");
  std::vector<Record> records = tb->collect(6, 4);
  for (unsigned i = 0; i < records.size(); ++i)
    expect_record(records[i], slots[i].tag(), i, kGemm, Outcome{}, name_of("full ring", i));
}

// ============================================================================
// Resets
// ============================================================================

void test_engine_reset() {
  tb->setup();
  for (auto& model : tb->pu) model.latency_min = 100, model.latency_max = 300;
  tb->write_reg(kRegSem, 9);
  tb->submit({make_header(kNop, 80), make_gemm(81, 3, 8, 64, 64), make_gemm(82, 4, 8, 64, 32),
              make_gemm(83, 1, 8, 64, 32), make_semaphore(84, 1, 2, 1)});
  tb->collect(1);
  tb->ticks(60);
  for (auto& model : tb->pu) model.cancel_drain = 400;
  tb->write_reg(kRegCtrl, kCtrlEnable | kCtrlEngReset);
  check.equal(tb->read_reg(kRegCtrl) & 4, 4, "ENG_RESET reads 1");
  check.equal(tb->read_reg(kRegStatus) & 4, 4, "STATUS.ENG_RESET");
  tb->put_slot(make_header(kNop, 85));
  tb->write_reg(kRegCmdTail, tb->tail);

  // access in the first cycle after the reset completes
  while (!tb->timed_out && (tb->read_reg(kRegStatus) & 4)) {
  }
  check.equal(tb->read_reg(kRegCmdHead), tb->tail, "CMD_HEAD set to the tail");
  check.equal(tb->read_reg(kRegSem), 0, "semaphores cleared");
  check.equal(tb->read_reg(kRegCplTail), 1, "no records for cancelled commands");
  check.equal(tb->read_reg(kRegStatus), 0x8, "idle after engine reset");
  check.equal(tb->clears, 1, "one PU clear pulse");
  check.equal(tb->events.size(), tb->pushed.size(), "every pushed item reported");

  tb->submit({make_header(kNop, 86)});
  std::vector<Record> records = tb->collect(1);
  if (!records.empty()) expect_record(records[0], 86, 0, kNop, Outcome{}, "sequence restarts");
}

void test_reset_midtraffic() {
  tb->setup();
  for (auto& model : tb->pu) model.latency_min = 50, model.latency_max = 100;
  tb->submit({make_gemm(90, 15, 8, 64, 64), make_gemm(91, 1, 8, 64, 32)});
  tb->ticks(80);

  // a host burst is cut by the reset after its first beat
  tb->top->aw_valid_i = 1;
  tb->top->aw_addr_i = 0x800;
  tb->top->aw_len_i = 3;
  tb->top->aw_size_i = 6;
  tb->top->aw_burst_i = 1;
  do tb->tick(); while (!tb->seen_aw_ready && !tb->timed_out);
  tb->top->aw_valid_i = 0;
  tb->top->w_valid_i = 1;
  tb->top->w_strb_i = ~0ull;
  tb->top->w_last_i = 0;
  do tb->tick(); while (!tb->seen_w_ready && !tb->timed_out);
  tb->reset(3);
  check.expect(!tb->top->b_valid_o && !tb->top->r_valid_o, "no response left after reset");
  // first cycle after the reset release: APB and host accesses
  check.equal(tb->read_reg(kRegCmdTail), 0, "CMD_TAIL reset");
  check.equal(tb->read_reg(kRegStatus), 0x8, "STATUS reset");
  std::vector<uint8_t> fresh(64, 0x3C);
  tb->write_bytes(0x800, fresh.data(), 64);
  check.expect(tb->read_bytes(0x800, 64) == fresh, "host port works after reset");
  tb->setup();
  tb->submit({make_header(kNop, 92)});
  std::vector<Record> records = tb->collect(1);
  if (!records.empty()) expect_record(records[0], 92, 0, kNop, Outcome{}, "after reset");
}

// ============================================================================
// Random mix
// ============================================================================

// GEMMs, barriers, semaphore adds, satisfiable waits and signals in random
// order. Every command retires OK in ring order, every barrier and add is
// dispatched only after the earlier work on its PUs, and the counters end at
// the sum of their adds and signals.
void test_random_mix() {
  tb->setup();
  for (auto& model : tb->pu) {
    model.latency_min = 1;
    model.latency_max = 120;
    model.ready_percent = 60;
  }
  const unsigned kSems = 4, base = 16;
  uint32_t expected_sem[kSems] = {};
  std::vector<Slot> all;
  std::vector<Decoded> decoded;
  for (unsigned batch = 0; batch < 6 && !tb->timed_out; ++batch) {
    std::vector<Slot> slots;
    for (unsigned i = 0; i < 10; ++i) {
      const uint64_t tag = 0x5000 + all.size();
      const unsigned kind = tb->rng() % 10;
      const unsigned mask = 1 + tb->rng() % 15;
      const unsigned sem = tb->rng() % kSems;
      Slot slot;
      if (kind < 5) {
        slot = make_gemm(tag, mask, 8, 64, popcount(mask) * 32);
      } else if (kind < 7) {
        slot = make_header(kBarrier, tag, tb->rng() % 2 ? mask : 0);
      } else if (kind < 8) {
        const uint32_t amount = 1 + tb->rng() % 5;
        slot = make_semaphore(tag, 0, base + sem, amount, mask);
        expected_sem[sem] += amount;
      } else if (kind < 9) {
        slot = make_semaphore(tag, 1, base + sem, expected_sem[sem]);
      } else {
        slot = make_header(kNop, tag);
        set_wait(slot, base + sem, expected_sem[sem]);
      }
      if (kind < 5 && tb->rng() % 3 == 0) {
        const uint32_t amount = 1 + tb->rng() % 3;
        set_signal(slot, base + (tb->rng() % kSems), amount);
        expected_sem[(slot.word[0] >> 24) & 0x1f & (kSems - 1)] += amount;
      }
      slots.push_back(slot);
      all.push_back(slot);
      decoded.push_back(decode(slot, kPus));
    }
    tb->submit(slots);
    std::vector<Record> records = tb->collect(slots.size());
    for (unsigned i = 0; i < records.size(); ++i) {
      const unsigned seq = all.size() - slots.size() + i;
      expect_record(records[i], slots[i].tag(), seq, slots[i].opcode(), Outcome{},
                    name_of("mix", seq));
    }
  }
  for (unsigned sem = 0; sem < kSems; ++sem)
    check.equal(tb->read_reg(kRegSem + 4 * (base + sem)), expected_sem[sem],
                name_of("semaphore total", sem));

  // a barrier or add orders every later push after the earlier work on its PUs
  std::map<uint32_t, uint64_t> finished, first_push;
  for (const EventSeen& event : tb->events)
    finished[event.seq] = std::max(finished[event.seq], event.cycle);
  for (const Pushed& push : tb->pushed)
    if (!first_push.count(push.seq)) first_push[push.seq] = push.cycle;
  for (uint32_t b = 0; b < all.size(); ++b) {
    const bool orders = all[b].opcode() == kBarrier ||
                        (all[b].opcode() == kSemaphore && ((all[b].word[3] >> 32) & 3) == 0);
    if (!orders) continue;
    for (uint32_t j = 0; j < b; ++j) {
      if (!decoded[j].work || !(decoded[j].pu_set & decoded[b].pu_set)) continue;
      for (uint32_t c = b + 1; c < all.size(); ++c) {
        if (!first_push.count(c)) continue;
        if (!check.expect(first_push[c] > finished[j],
                          "command " + std::to_string(c) + " pushed at " +
                              std::to_string(first_push[c]) + " before command " +
                              std::to_string(j) + " finished at " +
                              std::to_string(finished[j]) + " across " + std::to_string(b) +
                              " (opcode " + std::to_string(all[b].opcode()) + ", set " +
                              std::to_string(decoded[b].pu_set) + " and " +
                              std::to_string(decoded[j].pu_set) + ")"))
          return;
      }
    }
  }
}

// ============================================================================
// Model decisions
// ============================================================================

// A second fault in a command that is already aborted is no new error.
void test_fault_in_aborted() {
  tb->setup();
  tb->pu[0].latency_min = tb->pu[0].latency_max = 40;
  tb->pu[1].latency_min = tb->pu[1].latency_max = 200;
  tb->pu[0].faults[0] = Fault{0, kErrRdSlverr, 0x100};
  tb->pu[1].faults[1] = Fault{1, kErrWrDecerr, 0x200, true};
  std::vector<Slot> slots = {make_gemm(100, 1, 8, 64, 32), make_gemm(101, 2, 8, 64, 32),
                             make_gemm(102, 3, 8, 64, 64)};
  tb->submit(slots);
  std::vector<Record> records = tb->collect(3);
  std::map<unsigned, Fault> fault = {{0, tb->pu[0].faults[0]}};
  for (unsigned i = 0; i < records.size(); ++i)
    expect_record(records[i], slots[i].tag(), i, kGemm,
                  expect_outcome(slots[i], kPus, i > 0, i == 0 ? &fault : nullptr),
                  name_of("fault in aborted", i));
  check.equal(tb->read_reg(kRegErrCount), 1, "one error record");
}

// A later command fails first, then an earlier one. Each keeps its own error
// and the earlier failure aborts what lies between.
void test_earlier_fault_second() {
  tb->setup();
  tb->pu[0].latency_min = tb->pu[0].latency_max = 300;
  tb->pu[1].latency_min = tb->pu[1].latency_max = 300;
  tb->pu[2].latency_min = tb->pu[2].latency_max = 30;
  tb->pu[0].faults[0] = Fault{0, kErrRdSlverr, 0x1c0};
  tb->pu[2].faults[2] = Fault{2, kErrWrDecerr, 0x2c0};
  std::vector<Slot> slots = {make_gemm(110, 1, 8, 64, 32), make_gemm(111, 2, 8, 64, 32),
                             make_gemm(112, 4, 8, 64, 32), make_gemm(113, 8, 8, 64, 32)};
  tb->submit(slots);
  std::vector<Record> records = tb->collect(4);
  if (records.size() == 4) {
    check.equal(records[0].status, kFailed, "earlier command failed");
    check.equal(records[0].err_code, kErrRdSlverr, "earlier command keeps its code");
    check.equal(records[1].status, kAborted, "command between the two aborted");
    check.equal(records[2].status, kFailed, "later command keeps its own failure");
    check.equal(records[2].err_code, kErrWrDecerr, "later command code");
    check.equal(records[3].status, kAborted, "last command aborted");
  }
  check.equal(tb->read_reg(kRegErrCount), 2, "two error records");
  check.equal(tb->read_reg(kRegErrRec1), 2, "first record is the first failure in time");
}

// A PU that cannot run its shard reports it, which is no error.
void test_pu_unsupported() {
  tb->setup();
  tb->pu[1].unsupported[0] = true;
  std::vector<Slot> slots = {make_gemm(130, 3, 8, 64, 64), make_gemm(131, 2, 8, 64, 32)};
  tb->submit(slots);
  std::vector<Record> records = tb->collect(2);
  Outcome unsupported;
  unsupported.status = kUnsupported;
  if (records.size() == 2) {
    expect_record(records[0], 130, 0, kGemm, unsupported, "PU unsupported");
    expect_record(records[1], 131, 1, kGemm, Outcome{}, "after PU unsupported");
  }
  check.equal(tb->read_reg(kRegErrCount), 0, "no error record");
}

// ============================================================================
// Counters
// ============================================================================

void test_perf() {
  tb->setup();
  tb->perf_random = true;
  for (auto& model : tb->pu) model.latency_min = 20, model.latency_max = 80;
  std::vector<Slot> slots;
  for (unsigned i = 0; i < 8; ++i) slots.push_back(make_gemm(120 + i, 1 + i % 15, 8, 64, 96));
  tb->submit(slots);
  tb->collect(8);
  tb->wait_status(0x1, 0x0);
  tb->perf_random = false;
  tb->ticks(4);
  auto counter = [](unsigned index) {
    const uint32_t low = tb->read_reg(kRegPerf + 8 * index);
    const uint32_t high = tb->read_reg(kRegPerf + 8 * index + 4);
    return (uint64_t(high) << 32) | low;
  };
  check.equal(counter(0), 8, "commands completed");
  check.expect(counter(1) > 0, "busy cycles counted");
  for (unsigned p = 0; p < kPus; ++p) {
    check.equal(counter(2 + 4 * p), tb->perf_busy[p], name_of("PU busy cycles", p));
    check.equal(counter(3 + 4 * p), tb->perf_read[p], name_of("PU bytes read", p));
    check.equal(counter(4 + 4 * p), tb->perf_written[p], name_of("PU bytes written", p));
    check.equal(counter(5 + 4 * p), tb->perf_macs[p], name_of("PU MAC operations", p));
  }
  check.equal(tb->read_reg(0x090), tb->perf_ecc, "ECC_CORRECTED");
}

// ============================================================================
// Placement over many PUs
// ============================================================================

// OS-S shard width and legality on 16, 8, 3 and 1 PUs, as far as the build
// has them, for automatic and explicit OS-S placement.
void test_os_split() {
  tb->setup();
  std::vector<unsigned> masks;
  if (kPus >= 16) masks = {0xFFFF, 0xAAAA, 0x8201, 0x0400};
  else if (kPus >= 3) masks = {0xD, 0x4};
  else masks = {0x1};

  uint32_t seq = 0;
  uint64_t tag = 0x7000;
  for (unsigned mask : masks) {
    const uint32_t parts = popcount(mask);
    std::vector<uint32_t> widths = {parts, 256 * parts, 4096, 4097, 1000 * parts + 1,
                                    1000 * parts + parts - 1, (0xFFFFFFFFu / parts) * parts,
                                    0xFFFFFFFFu};
    for (unsigned policy : {0u, 2u}) {
      for (uint32_t n : widths) {
        const Slot slot = make_gemm(tag++, mask, 8, 64, n, policy);
        const Decoded decoded = decode(slot, kPus);
        const size_t pushed_before = tb->pushed.size();
        tb->submit({slot});
        std::vector<Record> records = tb->collect(1);
        const std::string what = "mask " + std::to_string(mask) + " N " + std::to_string(n) +
                                 " policy " + std::to_string(policy);
        if (!records.empty())
          expect_record(records[0], slot.tag(), seq, kGemm,
                        expect_outcome(slot, kPus, false, nullptr), what);
        unsigned pus = 0;
        for (size_t i = pushed_before; i < tb->pushed.size(); ++i) {
          pus |= 1u << tb->pushed[i].pu;
          check.equal(tb->pushed[i].n, decoded.shard_n, what + " shard N");
        }
        check.equal(pus, decoded.work ? mask : 0, what + " PUs pushed");
        if (decoded.illegal) tb->write_reg(kRegCtrl, kCtrlEnable | kCtrlClearError);
        seq++;
      }
    }
  }
}

// ============================================================================
// Error log and interrupt corner cases
// ============================================================================

// With the log full, ERR_POP and a new record in the same cycle keep the new
// record and leave ERR_OVERFLOW alone. The pop is timed from the decode of the
// illegal command, whose record is pushed one cycle after it is taken.
void test_errlog_pop_full() {
  tb->setup();
  for (unsigned i = 0; i < 16; ++i) {
    tb->submit({make_header(0x0B, 40 + i)});
    tb->collect(1);
    tb->write_reg(kRegCtrl, kCtrlEnable | kCtrlClearError);
  }
  check.equal(tb->read_reg(kRegErrCount), 16, "log full");
  check.equal(tb->read_reg(kRegErrOverflow), 0, "no overflow yet");

  tb->put_slot(make_header(0x0B, 56));
  tb->write_reg(kRegCmdTail, tb->tail);
  while (!tb->timed_out && !peek("u_cmd.log_push")) tb->tick();
  tb->top->psel_i = 1;
  tb->top->penable_i = 0;
  tb->top->pwrite_i = 1;
  tb->top->paddr_i = kRegErrPop;
  tb->top->pwdata_i = 0;
  tb->top->pstrb_i = 0xf;
  tb->tick();
  tb->top->penable_i = 1;
  tb->top->eval();
  check.expect(peek("error") && peek("err_pop"), "pop and new record in one cycle");
  tb->tick();
  tb->top->psel_i = 0;
  tb->top->penable_i = 0;
  tb->collect(1);

  check.equal(tb->read_reg(kRegErrCount), 16, "pop first, new record kept");
  check.equal(tb->read_reg(kRegErrOverflow), 0, "ERR_OVERFLOW unchanged");
  check.equal(tb->read_reg(kRegErrRec1), 1, "oldest record after the pop");
  for (unsigned i = 0; i < 15; ++i) tb->write_reg(kRegErrPop, 0);
  check.equal(tb->read_reg(kRegErrCount), 1, "one record left");
  check.equal(tb->read_reg(kRegErrRec1), 16, "new record at the end of the log");
  check.equal(tb->read_reg(kRegErrRec0), 0xFF0B06, "new record code and opcode");
}

// The engine reset clears the completion count and timer of the coalescing
// and keeps IRQ_STATUS and IRQ_MASK.
void test_eng_reset_coalescing() {
  tb->setup(kCplSize, 4);
  tb->write_reg(kRegIrqMask, 0x18);
  auto engine_reset = [] {
    tb->write_reg(kRegCtrl, kCtrlEnable | kCtrlEngReset);
    while (!tb->timed_out && (tb->read_reg(kRegStatus) & 4)) {
    }
  };

  tb->submit({make_header(0x0B, 1)});
  tb->collect(1);
  tb->write_reg(kRegCtrl, kCtrlEnable | kCtrlClearError);
  tb->submit({make_header(kNop, 2), make_header(kNop, 3)});
  tb->collect(2);
  check.equal(tb->read_reg(kRegIrqStatus), 0x2, "three of four counted, ERROR raised");
  engine_reset();
  check.equal(tb->read_reg(kRegIrqStatus), 0x2, "IRQ_STATUS kept");
  check.equal(tb->read_reg(kRegIrqMask), 0x18, "IRQ_MASK kept");
  tb->submit({make_header(kNop, 4), make_header(kNop, 5)});
  tb->collect(2);
  tb->ticks(10);
  check.equal(tb->read_reg(kRegIrqStatus) & 1, 0, "count restarts after the engine reset");
  tb->submit({make_header(kNop, 6), make_header(kNop, 7)});
  tb->collect(2);
  check.equal(tb->read_reg(kRegIrqStatus) & 1, 1, "fourth completion after the reset");

  tb->write_reg(kRegIrqStatus, 0x3);
  tb->write_reg(kRegCoalCount, 100);
  tb->write_reg(kRegCoalTimer, 300);
  tb->submit({make_header(kNop, 8)});
  tb->collect(1);
  tb->ticks(50);
  engine_reset();
  tb->ticks(400);
  check.equal(tb->read_reg(kRegIrqStatus) & 1, 0, "timer cleared by the engine reset");
  tb->submit({make_header(kNop, 9)});
  tb->collect(1);
  tb->ticks(400);
  check.equal(tb->read_reg(kRegIrqStatus) & 1, 1, "timer runs again after the reset");
}

// ============================================================================
// Sequence numbers across the 32-bit wrap
// ============================================================================

// The sequence counter is preset just below the wrap. A command that fails
// with sequence number 0xFFFFFFFF cancels and aborts the five after it
// (sequence numbers 0 to 4), one of them still held in the distributor, and
// leaves the two before it alone.
void test_seq_wrap() {
  tb->setup();
  poke("u_cmd.seq_q", 0xFFFFFFFD);
  tb->pu[0].latency_min = tb->pu[0].latency_max = 40;
  tb->pu[1].latency_min = tb->pu[1].latency_max = 600;
  tb->pu[2].latency_min = tb->pu[2].latency_max = 150;
  tb->pu[3].latency_min = tb->pu[3].latency_max = 500;
  tb->pu[2].faults[0xFFFFFFFF] = Fault{2, kErrRdSlverr, 0x9c0};
  std::vector<Slot> slots = {make_gemm(150, 1, 8, 64, 32), make_gemm(151, 2, 8, 64, 32),
                             make_gemm(152, 4, 8, 64, 32)};
  for (unsigned i = 0; i < 5; ++i) slots.push_back(make_gemm(153 + i, 8, 8, 64, 32));
  tb->submit(slots);
  tb->wait_status(0x3, 0x2, 40000);
  check.equal(tb->read_reg(kRegCmdHead), slots.size(), "all eight fetched before the failure");
  std::vector<Record> records = tb->collect(slots.size());
  std::map<unsigned, Fault> fault = {{2, tb->pu[2].faults[0xFFFFFFFF]}};
  for (unsigned i = 0; i < records.size(); ++i)
    expect_record(records[i], slots[i].tag(), 0xFFFFFFFD + i, kGemm,
                  expect_outcome(slots[i], kPus, i > 2, i == 2 ? &fault : nullptr),
                  name_of("wrap", i));
  check.expect(!tb->cancels.empty() && tb->cancels[0] == 0,
               "cancel from the next sequence number, across the wrap");
  unsigned on_pu3 = 0;
  bool late_push = false;
  for (const Pushed& push : tb->pushed) {
    on_pu3 += push.pu == 3;
    late_push |= !tb->cancel_cycles.empty() && push.cycle >= tb->cancel_cycles[0];
  }
  check.equal(on_pu3, 4, "fifth PU 3 item dropped across the wrap");
  check.expect(!late_push, "no push after the cancel");
  check.equal(tb->events.size(), tb->pushed.size(), "one event per work item");
  check.equal(tb->read_reg(kRegErrRec1), 0xFFFFFFFF, "error record sequence number");
}

// A PU that compares sequence numbers without wrap cancels a live command
// older than the failure. The control block must not retire it OK. It
// retires ABORTED, and the cancelled-event assertion flags the PU.
void test_cancel_live() {
  tb->setup();
  poke("u_cmd.seq_q", 0xFFFFFFFF);
  tb->pu[1].unsigned_cancel = true;
  tb->pu[1].latency_min = tb->pu[1].latency_max = 400;
  tb->pu[0].latency_min = tb->pu[0].latency_max = 60;
  tb->pu[2].latency_min = tb->pu[2].latency_max = 300;
  tb->pu[0].faults[0] = Fault{0, kErrWrDecerr, 0x7c0};
  std::vector<Slot> slots = {make_gemm(160, 2, 8, 64, 32), make_gemm(161, 1, 8, 64, 32),
                             make_gemm(162, 4, 8, 64, 32)};
  std::printf("cancel_live: one failure of a_cancel_only_dead follows and is expected\n");
  const int errors_before = tb->context->errorCount();
  tb->submit(slots);
  std::vector<Record> records = tb->collect(3);
  const int flagged = tb->context->errorCount() - errors_before;
  std::map<unsigned, Fault> fault = {{1, tb->pu[0].faults[0]}};
  if (records.size() == 3) {
    check.equal(records[0].status, kAborted, "live command cut short by a cancel");
    expect_record(records[1], 161, 0, kGemm, expect_outcome(slots[1], kPus, false, &fault),
                  "failing command");
    check.equal(records[2].status, kAborted, "later command aborted");
  }
  check.expect(flagged >= 1, "cancelled event on a live command asserted");
  tb->assertions_expected = flagged;
  check.equal(tb->read_reg(kRegErrCount), 1, "one error record");
}

// ============================================================================
// Watchdog and fault together
// ============================================================================

// A later command fails on its PU while an earlier one hangs. The hang is
// caught by the watchdog between WATCHDOG - 2 and WATCHDOG + 8 cycles after
// its push (dispatch precedes the push by a cycle or two).
void test_watchdog_and_fault() {
  constexpr uint32_t kLimit = 400;
  tb->setup();
  tb->write_reg(kRegWatchdog, kLimit);
  tb->pu[0].hangs[0] = true;
  tb->pu[1].latency_min = tb->pu[1].latency_max = 100;
  tb->pu[1].faults[1] = Fault{1, kErrRdSlverr, 0x5c0};
  tb->pu[2].latency_min = tb->pu[2].latency_max = 50;
  std::vector<Slot> slots = {make_gemm(170, 1, 8, 64, 32), make_gemm(171, 2, 8, 64, 32),
                             make_gemm(172, 4, 8, 64, 32)};
  tb->submit(slots);
  std::vector<Record> records = tb->collect(3);
  std::map<unsigned, Fault> fault = {{1, tb->pu[1].faults[1]}};
  if (records.size() == 3) {
    check.equal(records[0].status, kFailed, "hung command fails");
    check.equal(records[0].err_code, kErrWatchdog, "watchdog code");
    expect_record(records[1], 171, 1, kGemm, expect_outcome(slots[1], kPus, false, &fault),
                  "faulting command");
    check.equal(records[2].status, kAborted, "command after the fault aborted");
  }
  check.equal(tb->read_reg(kRegErrCount), 2, "two error records");
  check.equal(tb->read_reg(kRegErrRec1), 1, "fault recorded first");
  tb->write_reg(kRegErrPop, 0);
  check.equal(tb->read_reg(kRegErrRec0), 0xFF0107, "watchdog record");
  uint64_t pushed_at = 0;
  for (const Pushed& push : tb->pushed)
    if (push.seq == 0) pushed_at = push.cycle;
  if (check.equal(tb->cancels.size(), 2, "two cancels")) {
    const uint64_t late = tb->cancel_cycles[1] - pushed_at;
    check.expect(late + 2 >= kLimit && late <= kLimit + 8,
                 "watchdog cancel " + std::to_string(late) + " cycles after the push");
  }
}

// ============================================================================
// Ring ECC per lane
// ============================================================================

// Single errors in four lanes of one row count four corrections.
void test_ecc_lanes() {
  std::vector<uint8_t> row(64);
  for (unsigned i = 0; i < 64; ++i) row[i] = uint8_t(0x3b * i + 1);
  tb->write_bytes(0x1A00, row.data(), 64);
  const uint32_t before = tb->read_reg(0x090);
  flip_ring_bit("gen_bank[0].u_data", 0x1A00 / 64, 5);
  flip_ring_bit("gen_bank[0].u_data", 0x1A00 / 64, 130);
  flip_ring_bit("gen_bank[1].u_data", 0x1A00 / 64, 40);
  flip_ring_bit("gen_bank[0].u_check", 0x1A00 / 64, 9);
  check.expect(tb->read_bytes(0x1A00, 64) == row, "four lanes corrected");
  check.equal(tb->read_reg(0x090), before + 4, "ECC_CORRECTED counts every lane");
}

// A partial write to a row with a double error rewrites the row. A lane it
// overwrites whole is clean afterwards, and a lane it does not stays
// uncorrectable, so a slot fetched from it still fails.
void test_ecc_rmw() {
  std::vector<uint8_t> row(64, 0x5A);
  tb->write_bytes(0x1C00, row.data(), 64);
  flip_ring_bit("gen_bank[0].u_data", 0x1C00 / 64, 64 * 3 + 2);
  flip_ring_bit("gen_bank[0].u_data", 0x1C00 / 64, 64 * 3 + 7);
  std::vector<uint8_t> lane(8, 0xC3);
  tb->write_bytes(0x1C00 + 24, lane.data(), 8);
  std::copy(lane.begin(), lane.end(), row.begin() + 24);
  std::vector<std::vector<uint8_t>> back;
  check.equal(tb->host_read(0x1C00, 0, 6, 1, &back), 0, "overwritten lane clean");
  check.expect(!back.empty() && back[0] == row, "overwritten lane data");

  tb->setup();
  tb->put_slot(make_header(kNop, 0x5EED));
  flip_ring_bit("gen_bank[0].u_data", kCmdBase / 64, 64 + 3);
  flip_ring_bit("gen_bank[0].u_data", kCmdBase / 64, 64 + 9);
  std::vector<uint8_t> zeros(8, 0);
  tb->write_bytes(kCmdBase + 16, zeros.data(), 8);
  check.equal(tb->host_read(kCmdBase, 0, 6, 1, nullptr), 2, "double error kept by the merge");
  tb->write_reg(kRegCmdTail, tb->tail);
  std::vector<Record> records = tb->collect(1);
  if (!records.empty()) {
    check.equal(records[0].status, kFailed, "slot still fails");
    check.equal(records[0].err_code, 0x05, "uncorrectable ECC code");
  }
}

// ============================================================================
// Registry
// ============================================================================

std::vector<std::pair<const char*, std::function<void()>>> all_four_pu_tests();
std::vector<std::pair<const char*, std::function<void()>>> late_four_pu_tests();

std::vector<std::pair<const char*, std::function<void()>>> all_tests() {
  std::vector<std::pair<const char*, std::function<void()>>> tests;
  if (kPus > 4) {
    tests = {
        {"registers", test_registers},
        {"os_split", test_os_split},
        {"gemm_random", test_gemm_random},
    };
  } else if (kPus < 4) {
    tests = {{"registers", test_registers}};
  } else {
    tests = all_four_pu_tests();
  }
  for (const auto& test : coll_tests()) tests.push_back(test);
  for (const auto& test : vec_tests()) tests.push_back(test);
  for (const auto& test : policy_tests()) tests.push_back(test);
  if (kPus == 4)
    for (const auto& test : late_four_pu_tests()) tests.push_back(test);
  return tests;
}

// ============================================================================
// Error record rules
// ============================================================================

Outcome failure(uint8_t code, uint16_t mask, uint64_t addr) {
  Outcome outcome;
  outcome.status = kFailed;
  outcome.err_code = code;
  outcome.err_pu_mask = mask;
  outcome.err_addr = addr;
  return outcome;
}

// Runs a failing command and the one behind it, which must be aborted.
void expect_failed_then_aborted(const std::vector<Slot>& slots, const Outcome& failed,
                                const std::string& what) {
  tb->submit(slots);
  std::vector<Record> records = tb->collect(2);
  Outcome aborted;
  aborted.status = kAborted;
  if (records.size() == 2) {
    expect_record(records[0], slots[0].tag(), 0, slots[0].opcode(), failed, what);
    expect_record(records[1], slots[1].tag(), 1, slots[1].opcode(), aborted, what + ", later command");
  }
}

bool ended_cancelled(unsigned pu, uint32_t seq) {
  for (const EventSeen& event : tb->events)
    if (event.pu == pu && event.seq == seq && event.cancelled && !event.error) return true;
  return false;
}

// PU 0 fails and PU 1 hangs on the same command. The watchdog still runs for
// the failed command and cancels the hung item, the record keeps PU 0's
// error, and no second error record is pushed.
void test_watchdog_after_error() {
  constexpr uint32_t kLimit = 500;
  tb->setup();
  tb->write_reg(kRegWatchdog, kLimit);
  tb->pu[0].latency_min = tb->pu[0].latency_max = 60;
  tb->pu[0].faults[0] = Fault{0, kErrRdSlverr, 0x3c0};
  tb->pu[1].hangs[0] = true;
  expect_failed_then_aborted({make_gemm(200, 3, 8, 64, 64), make_gemm(201, 4, 8, 64, 32)},
                             failure(kErrRdSlverr, 0x1, 0x3c0), "failed command with a hung item");
  check.equal(tb->read_reg(kRegErrCount), 1, "one error record");
  check.equal(tb->read_reg(kRegErrRec0), 0x000101, "record of PU 0's error");
  check.equal(tb->read_reg(kRegErrRec2), 0x3c0, "record address");
  uint64_t pushed_at = 0;
  for (const Pushed& push : tb->pushed)
    if (push.seq == 0 && push.pu == 1) pushed_at = push.cycle;
  if (check.equal(tb->cancels.size(), 2, "cancel at the error and at the expiry")) {
    check.equal(tb->cancels[0], 1, "error cancels the later commands");
    check.equal(tb->cancels[1], 0, "expiry cancels the failed command's own items");
    const uint64_t late = tb->cancel_cycles[1] - pushed_at;
    check.expect(late + 2 >= kLimit && late <= kLimit + 8,
                 "expiry cancel " + std::to_string(late) + " cycles after the push");
  }
  check.expect(ended_cancelled(1, 0), "hung item ended as a cancelled item");
}

// Two PUs of one command fail with different codes and addresses, the higher
// PU first. The code, the address and the record come from the lowest
// failing PU.
void test_error_codes_two_pus() {
  tb->setup();
  tb->pu[0].latency_min = tb->pu[0].latency_max = 200;
  tb->pu[1].latency_min = tb->pu[1].latency_max = 40;
  tb->pu[0].faults[0] = Fault{0, kErrWrDecerr, 0x7c0};
  tb->pu[1].faults[0] = Fault{1, kErrRdSlverr, 0x1c0};
  expect_failed_then_aborted({make_gemm(210, 3, 8, 64, 64), make_header(kNop, 211)},
                             failure(kErrWrDecerr, 0x3, 0x7c0), "lowest failing PU");
  uint64_t low = 0, high = 0;
  for (const EventSeen& event : tb->events) {
    if (event.seq == 0 && event.error && event.pu == 0) low = event.cycle;
    if (event.seq == 0 && event.error && event.pu == 1) high = event.cycle;
  }
  check.expect(high != 0 && low > high, "PU 1 reported before PU 0");
  check.equal(tb->read_reg(kRegErrCount), 1, "one error record");
  check.equal(tb->read_reg(kRegErrRec0), 0x000104, "record code, opcode and PU 0");
  check.equal(tb->read_reg(kRegErrRec2), 0x7c0, "record address of PU 0");
}

// The watchdog fails a command whose item on PU 0 hangs and cancels its own
// items. PU 1's item had failed before the cancel reached it and reports
// afterwards, so its error gives the code, the address and the record.
void test_watchdog_own_items() {
  tb->setup();
  tb->write_reg(kRegWatchdog, 300);
  tb->pu[0].hangs[0] = true;
  tb->pu[1].latency_min = tb->pu[1].latency_max = 1000;
  tb->pu[1].faults[0] = Fault{1, kErrRdSlverr, 0x2c0, true};
  expect_failed_then_aborted({make_gemm(220, 3, 8, 64, 64), make_header(kNop, 221)},
                             failure(kErrRdSlverr, 0x2, 0x2c0), "watchdog then a PU error");
  check.expect(!tb->cancels.empty() && tb->cancels[0] == 0, "expiry cancels the command's own items");
  check.expect(ended_cancelled(0, 0), "hung item ended as a cancelled item");
  check.equal(tb->read_reg(kRegErrCount), 1, "one error record");
  check.equal(tb->read_reg(kRegErrRec0), 0x010101, "record of PU 1's error");
  check.equal(tb->read_reg(kRegErrRec2), 0x2c0, "record address");
}

// PU 0 fails and PU 1 hangs on one command, and the host writes CLEAR_ERROR
// before the watchdog expires. The commands fetched after the clear wait for
// the expiry to stop the hung item, then run and complete OK. The expiry
// neither halts the ring again nor aborts them.
void test_watchdog_after_clear() {
  constexpr uint32_t kLimit = 600;
  tb->setup();
  tb->write_reg(kRegWatchdog, kLimit);
  tb->pu[0].latency_min = tb->pu[0].latency_max = 60;
  tb->pu[0].faults[0] = Fault{0, kErrRdSlverr, 0x3c0};
  tb->pu[1].hangs[0] = true;
  const Slot failing = make_gemm(230, 3, 8, 64, 64);
  tb->submit({failing});
  tb->wait_status(0x2, 0x2);
  const uint64_t cleared = tb->cycle;
  tb->write_reg(kRegCtrl, kCtrlEnable | kCtrlClearError);
  check.equal(tb->read_reg(kRegStatus) & 0x2, 0, "halt left before the expiry");

  // one on a free PU, one behind the hung item and a NOP
  const std::vector<Slot> later = {make_gemm(231, 4, 8, 64, 32), make_gemm(232, 2, 8, 64, 32),
                                   make_header(kNop, 233)};
  tb->submit(later);
  std::vector<Record> records = tb->collect(1 + unsigned(later.size()));
  if (records.size() == 1 + later.size()) {
    expect_record(records[0], failing.tag(), 0, kGemm, failure(kErrRdSlverr, 0x1, 0x3c0),
                  "failed command cleared before its expiry");
    for (unsigned i = 0; i < later.size(); ++i)
      expect_record(records[i + 1], later[i].tag(), i + 1, later[i].opcode(), Outcome{},
                    name_of("fetched after the clear", i));
  }
  check.equal(tb->read_reg(kRegStatus) & 0x2, 0, "the expiry does not halt again");
  check.equal(tb->read_reg(kRegErrCount), 1, "one error record");
  check.equal(tb->read_reg(kRegErrRec0), 0x000101, "record of PU 0's error");
  check.expect(ended_cancelled(1, 0), "hung item ended as a cancelled item");
  if (check.equal(tb->cancels.size(), 2, "cancel at the error and at the expiry")) {
    check.equal(tb->cancels[1], 0, "expiry cancels the failed command's own items");
    const uint64_t expiry = tb->cancel_cycles[1];
    check.expect(expiry > cleared + 200, "expiry well after the clear");
    for (const Pushed& push : tb->pushed)
      if (push.seq >= 1)
        check.expect(push.cycle > expiry, "item of seq " + std::to_string(push.seq) +
                                              " dispatched after the expiry");
  }
}

// A GEMM on PU 0 fails with a read error and the GEMM after it on PU 1 with
// the critical flag (code 0x08), over a sweep of PU 1's latency, with
// CLEAR_ERROR after each pair. Where PU 1 reports first, its command keeps
// its failure and the earlier failure cancels again from its own next
// command. Somewhere in the sweep the two failures come one cycle apart, so
// the two cancels come in consecutive cycles.
void test_failures_in_consecutive_cycles() {
  tb->setup();
  tb->pu[0].latency_min = tb->pu[0].latency_max = 60;
  unsigned consecutive = 0;
  uint32_t seq = 0;
  uint64_t tag = 400;
  for (int latency = 30; latency <= 90; ++latency) {
    const std::string round = "PU 1 latency " + std::to_string(latency);
    tb->pu[1].latency_min = tb->pu[1].latency_max = latency;
    tb->pu[0].faults[seq] = Fault{0, kErrRdSlverr, 0x1c0};
    tb->pu[1].faults[seq + 1] = Fault{1, kErrThermal, 0};
    const size_t cancels_before = tb->cancels.size();
    const std::vector<Slot> pair = {make_gemm(tag, 1, 7, 96, 96), make_gemm(tag + 1, 2, 4, 256, 64)};
    tb->submit(pair);
    const std::vector<Record> records = tb->collect(2);

    uint64_t error_a = 0, error_b = 0;
    for (const EventSeen& event : tb->events) {
      if (event.error && event.pu == 0 && event.seq == seq) error_a = event.cycle;
      if (event.error && event.pu == 1 && event.seq == seq + 1) error_b = event.cycle;
    }
    check.expect(error_a != 0, round + ": read error reported");
    const bool b_first = error_b != 0 && error_b < error_a;
    Outcome aborted;
    aborted.status = kAborted;
    if (records.size() == 2) {
      expect_record(records[0], tag, seq, kGemm, failure(kErrRdSlverr, 0x1, 0x1c0), round + ", read error");
      expect_record(records[1], tag + 1, seq + 1, kGemm, b_first ? failure(kErrThermal, 0x2, 0) : aborted,
                    round + ", critical flag");
    }

    const std::vector<uint32_t> want = b_first ? std::vector<uint32_t>{seq + 2, seq + 1}
                                               : std::vector<uint32_t>{seq + 1};
    const std::vector<uint32_t> got(tb->cancels.begin() + cancels_before, tb->cancels.end());
    check.expect(got == want, round + ": one cancel per failure, from the next command");
    if (got.size() == 2 && tb->cancel_cycles[cancels_before + 1] == tb->cancel_cycles[cancels_before] + 1)
      consecutive++;

    // the log holds the failures in the order they came
    const std::vector<uint32_t> logged = b_first ? std::vector<uint32_t>{seq + 1, seq}
                                                 : std::vector<uint32_t>{seq};
    check.equal(tb->read_reg(kRegErrCount), logged.size(), round + ": error records");
    for (uint32_t failed : logged) {
      const bool thermal = failed == seq + 1;
      check.equal(tb->read_reg(kRegErrRec0), thermal ? 0x010108 : 0x000101,
                  round + ": record code, opcode and PU");
      check.equal(tb->read_reg(kRegErrRec1), failed, round + ": record sequence number");
      tb->write_reg(kRegErrPop, 1);
    }
    tb->write_reg(kRegCtrl, kCtrlEnable | kCtrlClearError);
    seq += 2;
    tag += 2;
  }
  check.expect(consecutive > 0, "two cancels in consecutive cycles somewhere in the sweep");

  tb->pu[1].latency_min = 3;
  tb->pu[1].latency_max = 30;
  const std::vector<Slot> after = {make_gemm(tag, 1, 8, 64, 32), make_gemm(tag + 1, 2, 8, 64, 32)};
  tb->submit(after);
  const std::vector<Record> records = tb->collect(2);
  if (records.size() == 2) {
    expect_record(records[0], tag, seq, kGemm, Outcome{}, "PU 0 after the sweep");
    expect_record(records[1], tag + 1, seq + 1, kGemm, Outcome{}, "PU 1 after the sweep");
  }
  check.equal(tb->read_reg(kRegErrCount), 0, "no record after the sweep");
}

std::vector<std::pair<const char*, std::function<void()>>> all_four_pu_tests() {
  return {
      {"registers", test_registers},
      {"host_port", test_host_port},
      {"ring_ecc", test_ring_ecc},
      {"ecc_lanes", test_ecc_lanes},
      {"ecc_rmw", test_ecc_rmw},
      {"nop_order", test_nop_order},
      {"gemm_random", test_gemm_random},
      {"os_split", test_os_split},
      {"tail_race", test_tail_race},
      {"random_mix", test_random_mix},
      {"illegal_forms", test_illegal_forms},
      {"illegal_halt", test_illegal_halt},
      {"abort_inflight", test_abort_inflight},
      {"abort_held_in_dist", test_abort_held_in_dist},
      {"error_two_pus", test_error_two_pus},
      {"error_two_pus_staggered", test_error_two_pus_staggered},
      {"seq_wrap", test_seq_wrap},
      {"cancel_live", test_cancel_live},
      {"watchdog", test_watchdog},
      {"watchdog_and_fault", test_watchdog_and_fault},
      {"errlog_overflow", test_errlog_overflow},
      {"errlog_pop_full", test_errlog_pop_full},
      {"barrier", test_barrier},
      {"semaphores", test_semaphores},
      {"irq", test_irq},
      {"irq_timer", test_irq_timer},
      {"eng_reset_coalescing", test_eng_reset_coalescing},
      {"cpl_full", test_cpl_full},
      {"engine_reset", test_engine_reset},
      {"reset_midtraffic", test_reset_midtraffic},
      {"fault_in_aborted", test_fault_in_aborted},
      {"earlier_fault_second", test_earlier_fault_second},
      {"pu_unsupported", test_pu_unsupported},
      {"watchdog_after_error", test_watchdog_after_error},
      {"error_codes_two_pus", test_error_codes_two_pus},
      {"watchdog_own_items", test_watchdog_own_items},
      {"watchdog_after_clear", test_watchdog_after_clear},
      {"perf", test_perf},
      {"failures_in_consecutive_cycles", test_failures_in_consecutive_cycles},
  };
}

// ============================================================================
// Cancels in consecutive cycles with a held work offer
// ============================================================================

// Checks every cancel presented on port pu from trace index first on while
// an offer waited there in the cycle before. A covering cancel must withdraw
// the offer in its own cycle, and an older one must leave it offered.
// Returns the withdrawals.
unsigned check_withdrawals(unsigned pu, size_t first, const std::string& what) {
  const std::vector<PortSeen>& trace = tb->ports[pu];
  unsigned withdrawn = 0;
  for (size_t i = std::max<size_t>(first, 1); i < trace.size(); ++i) {
    const PortSeen& before = trace[i - 1];
    const PortSeen& now = trace[i];
    if (!now.cancel || !before.offer) continue;
    bool pushed = false;
    for (const Pushed& push : tb->pushed)
      pushed |= push.pu == pu && push.seq == before.offer_seq && push.cycle >= now.cycle;
    const bool offered = now.offer && now.offer_seq == before.offer_seq;
    const std::string item = what + ": offer of seq " + std::to_string(before.offer_seq) +
                             " at the cancel from " + std::to_string(now.cancel_seq);
    if (int32_t(before.offer_seq - now.cancel_seq) >= 0) {
      check.expect(!pushed && !offered, item + " withdrawn in the cancel cycle");
      withdrawn++;
    } else {
      check.expect(offered, item + " still offered");
    }
  }
  return withdrawn;
}

// Four long GEMMs fill PU 1's queue, so the item of the next command (seq 5)
// on PU 1 waits in the distributor while its item on PU 0 fails with a read
// error. CTRL.ENG_RESET is written over a sweep of points around the failure.
// A failure taken before the engine reset aborts from seq 6 and leaves its
// error record in the log, and the engine reset then cancels every unretired
// command and withdraws the held offer. Somewhere in the sweep the two
// cancels must come in consecutive cycles.
void test_abort_then_engine_reset() {
  tb->setup();
  tb->trace_ports = true;
  tb->pu[0].latency_min = tb->pu[0].latency_max = 60;
  tb->pu[1].latency_min = tb->pu[1].latency_max = 600;
  tb->pu[2].latency_min = tb->pu[2].latency_max = 20;
  tb->pu[0].faults[5] = Fault{0, kErrRdSlverr, 0x3c0};
  unsigned consecutive = 0;
  uint64_t tag = 0x600;
  for (unsigned delay = 40; delay <= 80 && !tb->timed_out; ++delay) {
    const std::string round = "engine reset " + std::to_string(delay) + " cycles after the push";
    const size_t pushed_before = tb->pushed.size();
    const size_t events_before = tb->events.size();
    const size_t cancels_before = tb->cancels.size();
    const size_t trace_before = tb->ports[1].size();
    std::vector<Slot> slots = {make_gemm(tag, 4, 8, 64, 32)};
    for (unsigned i = 1; i <= 4; ++i) slots.push_back(make_gemm(tag + i, 2, 8, 64, 32));
    slots.push_back(make_gemm(tag + 5, 3, 8, 64, 64));
    slots.push_back(make_gemm(tag + 6, 8, 8, 64, 32));
    tb->submit(slots);

    // engine reset timed from the push of the failing item
    uint64_t pushed_at = 0;
    while (!tb->timed_out && !pushed_at) {
      for (size_t i = pushed_before; i < tb->pushed.size(); ++i)
        if (tb->pushed[i].pu == 0 && tb->pushed[i].seq == 5) pushed_at = tb->pushed[i].cycle;
      if (!pushed_at) tb->tick();
    }
    while (!tb->timed_out && tb->cycle + 1 < pushed_at + delay) tb->tick();
    const uint64_t written = tb->cycle + 1;
    tb->write_reg(kRegCtrl, kCtrlEnable | kCtrlEngReset);
    while (!tb->timed_out && (tb->read_reg(kRegStatus) & 4)) {
    }

    // The specification gives no latency from a report or a CTRL write to
    // the command processor, so a report within three cycles before the
    // write may land on either side. Outside that window the order is fixed.
    uint64_t reported = 0;
    for (size_t i = events_before; i < tb->events.size(); ++i)
      if (tb->events[i].pu == 0 && tb->events[i].seq == 5 && tb->events[i].error)
        reported = tb->events[i].cycle + 1;
    const std::vector<uint32_t> got(tb->cancels.begin() + cancels_before, tb->cancels.end());
    if (!check.expect(!got.empty() && got.size() <= 2, round + ": one or two cancels")) continue;
    const uint64_t reset_at = tb->cancel_cycles.back();
    const bool taken = got.size() == 2;
    if (reported && reported + 4 <= written)
      check.expect(taken, round + ": failure reported before the write is taken");
    if (!reported || reported >= reset_at)
      check.expect(!taken, round + ": failure reported after the cancel is dropped");
    if (taken) {
      check.equal(got[0], 6, round + ": abort cancels from the next command");
      if (reset_at == tb->cancel_cycles[tb->cancel_cycles.size() - 2] + 1) consecutive++;
    }
    const uint32_t reset_from = got.back();
    check.expect(int32_t(reset_from - 1) <= 0 && int32_t(7 - reset_from) <= 16,
                 round + ": engine reset cancel from " + std::to_string(reset_from) +
                     " covers every unretired command");

    // only the first command retires
    const std::vector<Record> records = tb->collect(1);
    if (records.size() == 1) expect_record(records[0], tag, 0, kGemm, Outcome{}, round + ", first command");
    check.equal(tb->read_reg(kRegCplTail), tb->cpl_head, round + ": no record for a cancelled command");
    check.equal(tb->read_reg(kRegStatus), 0x8, round + ": idle after the engine reset");
    check.equal(tb->read_reg(kRegCmdHead), tb->tail, round + ": CMD_HEAD at the tail");
    check.equal(tb->read_reg(kRegErrCount), taken ? 1 : 0, round + ": error records");
    if (taken) {
      check.equal(tb->read_reg(kRegErrRec0), 0x000101, round + ": record code, opcode and PU");
      check.equal(tb->read_reg(kRegErrRec1), 5, round + ": record sequence number");
      check.equal(tb->read_reg(kRegErrRec2), 0x3c0, round + ": record address");
      tb->write_reg(kRegErrPop, 1);
    }

    // PU 1 queued seq 1 to 4 and never saw seq 5, and seq 6 never left
    unsigned on_pu1 = 0;
    for (size_t i = pushed_before; i < tb->pushed.size(); ++i) {
      const Pushed& push = tb->pushed[i];
      if (push.pu == 1) on_pu1 += push.seq >= 1 && push.seq <= 4;
      check.expect(!(push.pu == 1 && push.seq == 5), round + ": held item of seq 5 never queued");
      check.expect(push.seq != 6, round + ": seq 6 never dispatched");
    }
    check.equal(on_pu1, 4, round + ": PU 1 items");
    for (size_t i = events_before; i < tb->events.size(); ++i) {
      const EventSeen& event = tb->events[i];
      if (event.pu == 1) check.expect(event.cancelled && !event.error, round + ": PU 1 item dropped");
      if (event.pu == 2) check.expect(!event.cancelled && !event.error, round + ": first command ran");
    }
    check.equal(tb->events.size() - events_before, tb->pushed.size() - pushed_before,
                round + ": one event per work item");
    check.equal(check_withdrawals(1, trace_before, round), 1, round + ": held offer withdrawn once");
    tag += 7;
  }
  check.expect(consecutive > 0, "abort and engine reset cancels in consecutive cycles somewhere in the sweep");

  tb->pu[1].latency_min = 3;
  tb->pu[1].latency_max = 30;
  const std::vector<Slot> after = {make_gemm(tag, 1, 8, 64, 32), make_gemm(tag + 1, 2, 8, 64, 32)};
  tb->submit(after);
  const std::vector<Record> records = tb->collect(2);
  if (records.size() == 2) {
    expect_record(records[0], tag, 0, kGemm, Outcome{}, "PU 0 after the sweep");
    expect_record(records[1], tag + 1, 1, kGemm, Outcome{}, "PU 1 after the sweep");
  }
  check.equal(tb->read_reg(kRegErrCount), 0, "no record after the sweep");
}

// Command A fails with a read error on PU 0 while its item on PU 1 hangs and
// its item on PU 2 waits at the port, because PU 2 takes no work. PU 0's
// latency is swept around WATCHDOG, so that somewhere A's abort (from A + 1)
// and the late expiry of the failed A (from A) come in consecutive cycles.
// The expiry withdraws the held offer and neither halts nor logs again. A
// report that the expiry overtakes still gives the fields, and an item the
// expiry stops before it fails leaves the watchdog code.
void test_abort_then_late_expiry() {
  constexpr uint32_t kLimit = 300;
  tb->setup();
  tb->trace_ports = true;
  tb->write_reg(kRegWatchdog, kLimit);
  tb->pu[3].latency_min = tb->pu[3].latency_max = 30;
  tb->pu[2].ready_percent = 0;
  unsigned consecutive = 0;
  uint32_t seq = 0;
  uint64_t tag = 0x700;
  for (int latency = kLimit - 20; latency <= int(kLimit) + 4 && !tb->timed_out; ++latency) {
    const std::string round = "PU 0 latency " + std::to_string(latency);
    const size_t pushed_before = tb->pushed.size();
    const size_t events_before = tb->events.size();
    const size_t cancels_before = tb->cancels.size();
    const size_t trace_before = tb->ports[2].size();
    const Slot failing = make_gemm(tag, 7, 8, 64, 96);
    const Slot later = make_gemm(tag + 1, 8, 8, 64, 32);
    check.expect(decode(failing, kPus).work && !decode(failing, kPus).illegal, round + ": A is legal");
    tb->pu[0].latency_min = tb->pu[0].latency_max = latency;
    tb->pu[0].faults[seq] = Fault{0, kErrRdSlverr, 0x2c0};
    tb->pu[1].hangs[seq] = true;
    tb->submit({failing, later});
    const std::vector<Record> records = tb->collect(2);

    uint64_t pushed_at = 0, reported = 0;
    for (size_t i = pushed_before; i < tb->pushed.size(); ++i)
      if (tb->pushed[i].pu == 0 && tb->pushed[i].seq == seq) pushed_at = tb->pushed[i].cycle;
    for (size_t i = events_before; i < tb->events.size(); ++i)
      if (tb->events[i].pu == 0 && tb->events[i].seq == seq && tb->events[i].error)
        reported = tb->events[i].cycle + 1;

    // the failure first gives two cancels, the expiry first one
    const std::vector<uint32_t> got(tb->cancels.begin() + cancels_before, tb->cancels.end());
    if (!check.expect(!got.empty() && got.size() <= 2, round + ": one or two cancels")) continue;
    const bool failed_first = got.size() == 2;
    const uint64_t expiry = tb->cancel_cycles.back();
    check.equal(got.back(), seq, round + ": expiry cancels from A");
    check.expect(expiry + 2 >= pushed_at + kLimit && expiry <= pushed_at + kLimit + 8,
                 round + ": expiry " + std::to_string(expiry - pushed_at) + " cycles after the push");
    if (reported && reported + 4 <= expiry)
      check.expect(failed_first, round + ": failure reported well before the expiry is taken first");
    if (!reported || reported >= expiry)
      check.expect(!failed_first, round + ": failure reported after the expiry is not an abort");
    if (failed_first) {
      check.equal(got[0], seq + 1, round + ": A's abort cancels from the next command");
      if (expiry == tb->cancel_cycles[tb->cancel_cycles.size() - 2] + 1) consecutive++;
    }

    Outcome aborted;
    aborted.status = kAborted;
    const Outcome outcome = reported ? failure(kErrRdSlverr, 0x1, 0x2c0) : failure(kErrWatchdog, 0, 0);
    if (records.size() == 2) {
      expect_record(records[0], tag, seq, kGemm, outcome, round + ", A");
      expect_record(records[1], tag + 1, seq + 1, kGemm, aborted, round + ", after A");
    }
    check.equal(tb->read_reg(kRegErrCount), 1, round + ": one error record");
    check.equal(tb->read_reg(kRegErrRec0), reported ? 0x000101 : 0xFF0107, round + ": record code, opcode and PU");
    check.equal(tb->read_reg(kRegErrRec1), seq, round + ": record sequence number");
    check.equal(tb->read_reg(kRegErrRec2), reported ? 0x2c0 : 0, round + ": record address");
    tb->write_reg(kRegErrPop, 1);
    check.equal(tb->read_reg(kRegStatus) & 0xff03, 0x2, round + ": halted once, nothing in flight");
    tb->write_reg(kRegCtrl, kCtrlEnable | kCtrlClearError);

    // PU 2 never queued A's item, PU 1's ended at the expiry, the later command never ran
    for (size_t i = pushed_before; i < tb->pushed.size(); ++i) {
      check.expect(tb->pushed[i].pu != 2, round + ": held item of A never queued");
      check.expect(tb->pushed[i].seq == seq, round + ": only A's items dispatched");
    }
    check.expect(ended_cancelled(1, seq), round + ": hung item ended as a cancelled item");
    check.equal(check_withdrawals(2, trace_before, round), 1, round + ": held offer withdrawn once");
    seq += 2;
    tag += 2;
  }
  check.expect(consecutive > 0, "abort and late expiry cancels in consecutive cycles somewhere in the sweep");

  tb->pu[2].ready_percent = 100;
  tb->pu[0].latency_min = 3;
  tb->pu[0].latency_max = 30;
  const std::vector<Slot> after = {make_gemm(tag, 4, 8, 64, 32), make_gemm(tag + 1, 3, 8, 64, 64)};
  tb->submit(after);
  const std::vector<Record> records = tb->collect(2);
  if (records.size() == 2) {
    expect_record(records[0], tag, seq, kGemm, Outcome{}, "PU 2 after the sweep");
    expect_record(records[1], tag + 1, seq + 1, kGemm, Outcome{}, "PU 0 and 1 after the sweep");
  }
  check.equal(tb->read_reg(kRegErrCount), 0, "no record after the sweep");
}

std::vector<std::pair<const char*, std::function<void()>>> late_four_pu_tests() {
  return {
      {"abort_then_engine_reset", test_abort_then_engine_reset},
      {"abort_then_late_expiry", test_abort_then_late_expiry},
  };
}
