// ============================================================================
// gn_scoreboard.cpp : ring driver and checks against the reference model
// ============================================================================

#include "gn_scoreboard.h"

#include <algorithm>
#include <bitset>
#include <cmath>
#include <cstdio>
#include <map>
#include <stdexcept>

#include "gn_collective.h"
#include "gn_fp.h"

namespace gn {

namespace {

constexpr unsigned kSlotBytes      = 128;
constexpr unsigned kRecordBytes    = 32;
constexpr unsigned kBeatBytes      = 64;
constexpr uint64_t kPollSlack      = 2;
constexpr unsigned kReportLimit    = 5;

}  // namespace

std::string hex_text(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

Scoreboard::Scoreboard(Harness& harness, Model& reference, uint64_t seed)
    : hw(harness), model(reference), random(seed) {}

void Scoreboard::check(bool condition, const std::string& text) {
  ++checks;
  if (!condition && verbose) {
    std::printf("  cycle %llu: %s\n", static_cast<unsigned long long>(hw.cycle()), text.c_str());
    std::fflush(stdout);
  }
  if (!condition && errors.size() < 40) {
    errors.push_back("cycle " + std::to_string(hw.cycle()) + ": " + text);
  }
}

// ============================================================================
// Ring setup and traffic
// ============================================================================

void Scoreboard::setup(uint32_t irq_mask) {
  const Config&  cfg    = model.config();
  const uint32_t config = cfg.num_pu | (cfg.array_dim << 8) | (cfg.vec_lanes << 16) | (cfg.mesh_width << 24);
  check(hw.apb_read(kRegId) == 0x474E4D50u, "ID register");
  check(hw.apb_read(kRegVersion) == 0x00010200u, "VERSION register");
  check(hw.apb_read(kRegConfig) == config, "CONFIG register");
  check(hw.apb_read(kRegStatus) == kStatusIdle, "STATUS after reset");

  hw.apb_write(kRegCmdBase, cmd_base);
  hw.apb_write(kRegCmdSize, cmd_size);
  hw.apb_write(kRegCplBase, cpl_base);
  hw.apb_write(kRegCplSize, cpl_size);

  // Ring memory is not initialized, so the completion ring is written once
  // before use, as the specification asks of software
  for (uint32_t i = 0; i < cpl_size; i += 2) {
    hw.host_write(cpl_base + 32ull * i, std::vector<uint8_t>(64, 0));
  }
  hw.apb_write(kRegMsiAddrLo, static_cast<uint32_t>(msi_addr));
  hw.apb_write(kRegMsiAddrHi, static_cast<uint32_t>(msi_addr >> 32));
  hw.apb_write(kRegMsiData, msi_data);
  hw.apb_write(kRegIrqMask, irq_mask);
  hw.apb_write(kRegCtrl, kCtrlEnable);
  hw.msi_address = msi_addr;
  hw.msi_data    = msi_data;

  model.cmd_size = cmd_size;
  model.cpl_size = cpl_size;
  model.write_irq_mask(irq_mask);
  cmd_tail = hw.apb_read(kRegCmdTail);
  cpl_head = hw.apb_read(kRegCplHead);
  check(cmd_tail == 0 && cpl_head == 0, "ring pointers after reset");
}

void Scoreboard::stage(const CmdSlot& slot, bool bounded) {
  unsigned staged = 0;
  for (const Submitted& entry : queue) {
    if (entry.doorbell == 0) {
      ++staged;
    }
  }
  const uint32_t index = (cmd_tail + staged) % cmd_size;
  const uint8_t  resp  = hw.host_write(cmd_base + uint64_t{index} * kSlotBytes, slot.bytes());
  check(resp == 0, "host write of slot " + std::to_string(index) + " answered " + std::to_string(resp));
  // The cycle model assumes full rate, so nothing is timed under backpressure.
  Submitted entry;
  entry.slot    = slot;
  entry.bounded = bounded && full_rate;
  queue.push_back(entry);
  all_slots.push_back(slot);
}

void Scoreboard::doorbell() {
  unsigned staged = 0;
  for (const Submitted& entry : queue) {
    if (entry.doorbell == 0) {
      ++staged;
    }
  }
  cmd_tail = (cmd_tail + staged) % cmd_size;
  hw.apb_write(kRegCmdTail, cmd_tail);
  const uint64_t now = hw.cycle();
  for (Submitted& entry : queue) {
    if (entry.doorbell == 0) {
      entry.doorbell = now;
    }
  }
}

uint32_t Scoreboard::cpl_tail_now() {
  return hw.apb_read(kRegCplTail);
}

bool Scoreboard::wait_visible(unsigned count, uint64_t budget) {
  if (hung) {
    check(false, "wait for " + std::to_string(count) + " records skipped after an earlier hang");
    return false;
  }

  // A hung command fails after a few times its bound instead of the full budget.
  uint64_t bounds    = 0;
  bool     unbounded = false;
  for (unsigned i = 0; i < count && i < queue.size(); ++i) {
    unbounded = unbounded || !queue[i].bounded;
    bounds += bound_of(queue[i].slot);
  }
  if (!unbounded) {
    budget = std::min<uint64_t>(budget, 3 * bounds + 3000);
  }
  const uint64_t end     = hw.cycle() + budget;
  unsigned       visible = 0;
  while (visible < count) {
    const uint32_t tail  = cpl_tail_now();
    const unsigned ready = (tail + cpl_size - cpl_head) % cpl_size;
    for (unsigned i = visible; i < ready && i < queue.size(); ++i) {
      queue[i].visible = hw.cycle();
    }
    visible = std::max(visible, ready);
    if (hw.cycle() > end) {
      check(false, "only " + std::to_string(visible) + " of " + std::to_string(count) +
                       " completion records within " + std::to_string(budget) + " cycles");
      hung = true;
      return false;
    }
  }
  return true;
}

void Scoreboard::read_records(unsigned count) {
  uint64_t reference = 0;
  bool     have_ref  = false;
  for (unsigned i = 0; i < count && !queue.empty(); ++i) {
    Submitted entry = queue.front();
    queue.pop_front();

    uint8_t                    resp  = 0;
    const std::vector<uint8_t> bytes = hw.host_read(cpl_base + uint64_t{cpl_head} * kRecordBytes, kRecordBytes, &resp);
    check(resp == 0, "host read of completion record answered " + std::to_string(resp));
    CplRecord observed = CplRecord::unpack(bytes.data());

    check(!model.blocked(entry.slot), "record for a command the model still holds back: " + observed.describe());
    const Outcome outcome = run_model(entry.slot);
    records.push_back(observed);
    // The comparison runs first, because the order in which call arguments
    // are evaluated is unspecified and the text needs its result.
    std::string   why;
    const bool    same = same_record(outcome.record, observed, &why);
    check(same, "record " + std::to_string(outcome.record.seq) + " mismatch:" + why + " observed " + observed.describe());
    outcomes.push_back(outcome);
    if (verbose) {
      std::printf("  record %s\n", observed.describe().c_str());
      std::fflush(stdout);
    }

    // cycle bound, chained over commands submitted together
    const uint64_t start = have_ref ? std::max(reference, entry.doorbell) : entry.doorbell;
    const uint64_t taken = entry.visible - entry.doorbell;
    measured.push_back(taken);
    const bool timed = entry.bounded && outcome.record.status != kStatusAborted &&
                       !(outcome.record.status == kStatusFailed && outcome.record.err_code != kErrIllegalCmd);
    if (timed) {
      const uint64_t deadline = start + outcome.bound + kPollSlack;
      check(entry.visible <= deadline,
            "record " + std::to_string(outcome.record.seq) + " visible after " + std::to_string(taken) +
                " cycles, bound " + std::to_string(deadline - kPollSlack - entry.doorbell));
      reference = start + outcome.bound;
    } else {
      reference = entry.visible;
    }
    have_ref = true;
    check(observed.cycles <= taken + 1,
          "CYCLES " + std::to_string(observed.cycles) + " exceeds tail-to-visible " + std::to_string(taken));
    cpl_head = (cpl_head + 1) % cpl_size;
  }
  hw.apb_write(kRegCplHead, cpl_head);
}

bool Scoreboard::drain(unsigned count, uint64_t budget) {
  if (!wait_visible(count, budget)) {
    return false;
  }
  read_records(count);
  return true;
}

unsigned Scoreboard::drain_halted(uint64_t budget) {
  if (hung) {
    check(false, "error drain skipped after an earlier hang");
    return 0;
  }
  uint64_t bounds = 0;
  for (const Submitted& entry : queue) {
    bounds += bound_of(entry.slot);
  }
  const uint64_t end = hw.cycle() + std::min<uint64_t>(budget, 3 * bounds + 5000);
  uint32_t       status;
  do {
    status = hw.apb_read(kRegStatus);
    if (hw.cycle() > end) {
      check(false, "ring did not settle in error halt, STATUS " + hex_text(status));
      hung = true;
      return 0;
    }
  } while ((status & kStatusErrHalt) == 0 || (status & kStatusBusy) != 0);
  const uint32_t head    = hw.apb_read(kRegCmdHead);
  const unsigned fetched = (head + cmd_size - model.cmd_head) % cmd_size;
  check(fetched <= queue.size(), "CMD_HEAD moved past the commands written");
  drain(fetched, budget);
  return fetched;
}

void Scoreboard::clear_error() {
  hw.apb_write(kRegCtrl, kCtrlEnable | kCtrlClearError);
  model.clear_error();
  for (Submitted& entry : queue) {
    entry.bounded  = false;
    entry.doorbell = entry.doorbell == 0 ? 0 : hw.cycle();
  }
}

uint64_t Scoreboard::pending_bounds(unsigned count) const {
  uint64_t total = 0;
  for (unsigned i = 0; i < count && i < queue.size(); ++i) {
    total += bound_of(queue[i].slot);
  }
  return total;
}

void Scoreboard::check_error_log() {
  const uint32_t count = hw.apb_read(kRegErrCount);
  check(count == model.err_log.size(),
        "ERR_COUNT " + std::to_string(count) + " expected " + std::to_string(model.err_log.size()));
  while (!model.err_log.empty()) {
    const ErrRecord& expected = model.err_log.front();
    const uint32_t   word0    = hw.apb_read(kRegErrRec0);
    const uint32_t   word1    = hw.apb_read(kRegErrRec1);
    const uint32_t   word2    = hw.apb_read(kRegErrRec2);
    const uint32_t   word3    = hw.apb_read(kRegErrRec3);
    ErrRecord        observed;
    observed.code   = static_cast<uint8_t>(word0);
    observed.opcode = static_cast<uint8_t>(word0 >> 8);
    observed.pu     = static_cast<uint8_t>(word0 >> 16);
    observed.seq    = word1;
    observed.addr   = word2 | (uint64_t{word3} << 32);
    check(observed.code == expected.code && observed.opcode == expected.opcode && observed.pu == expected.pu &&
              observed.seq == expected.seq && observed.addr == expected.addr && (word0 >> 24) == 0,
          "error record " + observed.describe() + " expected " + expected.describe());
    hw.apb_write(kRegErrPop, 1);
    model.pop_error();
  }
  check(hw.apb_read(kRegErrCount) == 0, "ERR_COUNT after popping every record");
}

// ============================================================================
// ATTENTION reference
// ============================================================================

AttentionRegions attention_regions(const AttentionBody& body) {
  AttentionRegions regions;
  const uint64_t   osize = vec_out_size(body.out_fmt);
  for (uint64_t h = 0; h < body.heads; ++h) {
    const uint64_t row = body.q_addr + h * body.q_stride;
    regions.reserved.push_back(Range{row, row + 128});
    const uint64_t out = body.y_addr + h * body.y_stride;
    regions.writes.push_back(Range{out, out + 128 * osize});
  }
  if (body.len_en) {
    regions.reserved.push_back(Range{body.len_addr, body.len_addr + round_up(4ull * body.heads, 64)});
  }

  // K and V in whole bursts, tokens from CTX to the end of the last one included
  if (attention_is_mqa(body)) {
    regions.stream.push_back(Range{body.k_addr, body.k_addr + 4096 * ((body.ctx + 31) / 32)});
    for (uint64_t panel = 0; panel < 4; ++panel) {
      const uint64_t first = body.v_addr + panel * body.v_panel;
      regions.stream.push_back(Range{first, first + 32 * round_up(body.ctx, 8)});
    }
  } else {
    regions.stream.push_back(Range{body.k_addr, body.k_addr + 128 * round_up(body.ctx, 2)});
    regions.stream.push_back(Range{body.v_addr, body.v_addr + 128 * round_up(body.ctx, 2)});
  }
  return regions;
}

uint64_t attention_cycle_bound(const AttentionBody& body, unsigned dim, const Latency& latency, uint32_t duty) {
  const AttentionBound bound = attention_bound(body, dim, latency.read, latency.response);
  if (duty == 0) {
    return bound.total;
  }
  auto           thr   = [duty](uint64_t cycles) { return (16 * cycles + duty - 1) / duty + 16; };
  const uint64_t steps = std::max(bound.array, bound.stream);
  return bound.total - bound.load - steps + thr(bound.load) + thr(steps);
}

bool Scoreboard::attention_runs(const CmdSlot& slot) const {
  const Header header = decode_header(slot);
  if (!attention_built || header.opcode != kOpAttention) {
    return false;
  }
  const AttentionBody body = attention_decode(slot.words.data());
  return attention_legal(body, slot.words.data(), header.pu_mask, header.dataflow, header.policy,
                         model.config().num_pu);
}

uint64_t Scoreboard::bound_of(const CmdSlot& slot) const {
  if (!attention_runs(slot)) {
    return model.cycle_bound(slot);
  }
  return attention_cycle_bound(attention_decode(slot.words.data()), model.config().array_dim, model.latency,
                               model.throttle_duty);
}

void Scoreboard::mark_attention(const CmdSlot& slot, bool unspecified_data) {
  if (!attention_runs(slot)) {
    return;
  }
  const Header           header  = decode_header(slot);
  const AttentionRegions regions = attention_regions(attention_decode(slot.words.data()));
  for (unsigned pu = 0; pu < model.config().num_pu; ++pu) {
    if (((header.pu_mask >> pu) & 1u) == 0) {
      continue;
    }
    for (const Range& range : regions.writes) {
      model.writable[pu].push_back(range);
      if (unspecified_data) {
        model.unspecified[pu].push_back(range);
      }
    }
  }
}

void Scoreboard::cancel(const CmdSlot& slot) {
  model.cancel(slot);
  mark_attention(slot, true);
}

// The engine of the model retires the command as UNSUPPORTED, and the result
// is then replaced by the one of sections 9.1 and 10.
Outcome Scoreboard::run_model(const CmdSlot& slot) {
  const Header header = decode_header(slot);
  if (!attention_built || header.opcode != kOpAttention) {
    return model.execute(slot);
  }
  Outcome    outcome = model.execute(slot);
  CplRecord& record  = outcome.record;
  if (record.status == kStatusAborted) {
    mark_attention(slot, true);
    return outcome;
  }
  if (record.status != kStatusUnsupported) {
    return outcome;
  }

  auto fail = [&](uint8_t code, uint8_t pu, uint16_t pus, uint64_t address) {
    record.status        = kStatusFailed;
    record.err_code      = code;
    record.err_pu_mask   = pus;
    record.err_addr      = address;
    outcome.error        = true;
    outcome.error_record = ErrRecord{code, header.opcode, pu, record.seq, address};
    model.err_halt       = true;
    if (model.err_log.size() < model.config().errlog_depth) {
      model.err_log.push_back(outcome.error_record);
    } else if (model.err_overflow != 0xFFFFFFFFu) {
      ++model.err_overflow;
    }
    model.raise(1);
  };
  if (!attention_runs(slot)) {
    fail(kErrIllegalCmd, 0xFF, 0, 0);
    outcome.bound = kShortCommandBound;
    return outcome;
  }

  const AttentionBody    body    = attention_decode(slot.words.data());
  const AttentionRegions regions = attention_regions(body);
  outcome.bound                  = bound_of(slot);

  // HBM faults and critical PUs, lowest PU first (section 10)
  uint16_t failing = 0;
  HbmFault first;
  bool     faulted = false;
  for (unsigned pu = 0; pu < model.config().num_pu; ++pu) {
    if (((header.pu_mask >> pu) & 1u) == 0) {
      continue;
    }
    outcome.reads_per_pu[pu]        = regions.reserved;
    outcome.weight_reads_per_pu[pu] = regions.stream;
    bool own = false;
    for (auto fault = model.faults.begin(); fault != model.faults.end();) {
      const bool is_read = fault->code == kErrRdSlverr || fault->code == kErrRdDecerr;
      const bool hit =
          fault->pu == pu && (is_read ? in_ranges(regions.reserved, fault->address) ||
                                            in_ranges(regions.stream, fault->address)
                                      : in_ranges(regions.writes, fault->address));
      if (!hit) {
        ++fault;
        continue;
      }
      if (!own && !faulted) {
        first   = *fault;
        faulted = true;
      }
      own = true;
      failing |= static_cast<uint16_t>(1u << pu);
      fault = model.faults.erase(fault);
    }
    const auto hot = std::find(model.critical_pus.begin(), model.critical_pus.end(), pu);
    if (hot != model.critical_pus.end()) {
      if (!own) {
        failing |= static_cast<uint16_t>(1u << pu);
        if (!faulted) {
          first   = HbmFault{pu, 0, kErrThermal, 0};
          faulted = true;
        }
      }
      model.critical_pus.erase(hot);
    }
  }
  if (faulted) {
    fail(first.code, static_cast<uint8_t>(first.pu), failing, first.burst_addr);
    mark_attention(slot, true);
    return outcome;
  }

  mark_attention(slot, false);
  for (unsigned pu = 0; pu < model.config().num_pu; ++pu) {
    if (((header.pu_mask >> pu) & 1u) != 0) {
      attention_execute(body, model.hbm[pu]);
    }
  }
  record.status = kStatusOk;
  if (header.sem_signal_en) {
    model.sem.at(header.sem_signal_idx) += header.sem_signal_amount;
  }
  return outcome;
}

// ============================================================================
// Stimulus
// ============================================================================

uint64_t Scoreboard::allocate(uint64_t bytes) {
  const uint64_t base = next_base;
  next_base           = round_up(next_base + bytes, 4096) + 4096;
  return base;
}

CmdSlot Scoreboard::gemm(const GemmSpec& spec, uint64_t tag) {
  return build_gemm(spec, tag, 0, nullptr);
}

CmdSlot Scoreboard::gemm_at(const GemmSpec& spec, uint64_t tag, uint64_t base) {
  return build_gemm(spec, tag, base, nullptr);
}

CmdSlot Scoreboard::gemm_sharing(const GemmSpec& spec, uint64_t tag, const CmdSlot& owner) {
  const Header   header = decode_header(owner);
  const GemmArgs shared = decode_gemm(owner);
  if (header.opcode != kOpGemm || shared.k != spec.k || shared.n != spec.n || shared.dtype != spec.dtype ||
      header.pu_mask != spec.pu_mask || header.policy != spec.policy || header.dataflow != spec.dataflow) {
    throw std::invalid_argument("shared weights need the same K, N, DTYPE, PU_MASK, POLICY and DATAFLOW");
  }
  return build_gemm(spec, tag, 0, &shared);
}

CmdSlot Scoreboard::build_gemm(const GemmSpec& spec, uint64_t tag, uint64_t fixed_base, const GemmArgs* shared) {
  const Config&  cfg   = model.config();
  const unsigned dim   = cfg.array_dim;
  const unsigned count = std::max<unsigned>(1, static_cast<unsigned>(std::bitset<16>(spec.pu_mask).count()));
  const uint32_t ns    = spec.n / count;
  const uint8_t  df    = resolve_dataflow(dim, spec.dataflow, spec.k, ns, cfg.k_tiles);
  const uint64_t osize = out_size(spec.out_fmt);
  const uint64_t rsize = spec.residual_bf16 ? 2 : 4;

  // addresses, with a spare beat after every row so stray writes land in background bytes
  GemmArgs args;
  args.m             = spec.m;
  args.k             = spec.k;
  args.n             = spec.n;
  args.dtype         = spec.dtype;
  args.out_fmt       = spec.out_fmt;
  args.residual_en   = spec.residual;
  args.residual_bf16 = spec.residual_bf16;
  args.x_gather      = spec.x_gather;
  args.x_stride      = static_cast<uint32_t>(round_up(spec.x_gather ? spec.k / count : spec.k, 64) + 64);
  args.r_stride      = static_cast<uint32_t>(round_up(ns * rsize, 64) + 64);
  args.y_stride      = static_cast<uint32_t>(round_up(ns * osize, 64) + 64);
  uint64_t cursor    = fixed_base != 0 ? fixed_base : next_base;
  args.x_addr        = cursor;
  cursor += uint64_t{spec.m} * args.x_stride;
  if (shared != nullptr) {
    args.w_addr  = shared->w_addr;
    args.ws_addr = shared->ws_addr;
    cursor       = round_up(cursor, 64) + 64;
  } else {
    args.w_addr  = round_up(cursor, 256);
    cursor       = args.w_addr + weight_bytes(dim, df, spec.k, ns);
    args.ws_addr = round_up(cursor, 64);
    cursor       = args.ws_addr + round_up(4ull * ns, 64) + 64;
  }
  args.r_addr = cursor;
  cursor += uint64_t{spec.m} * args.r_stride;
  args.y_addr = cursor;
  cursor += uint64_t{spec.m} * args.y_stride;
  if (fixed_base == 0) {
    next_base = round_up(cursor, 4096) + 4096;
  }

  // scales
  std::uniform_real_distribution<float> unit(0.0f, 1.0f);
  std::uniform_int_distribution<int>    coin(0, 1);
  auto scale = [&](int low, int high) {
    std::uniform_int_distribution<int> exponent(low, high);
    const float magnitude = std::ldexp(1.0f + unit(random), exponent(random));
    return coin(random) ? -magnitude : magnitude;
  };
  args.x_scale = float_bits(std::fabs(spec.dtype == kInt8 ? scale(-9, -7) : scale(-3, -1)));

  // With X_GATHER each member holds only its own slice of X at X_ADDR, and its
  // weight rows in the gathered OS layout.
  Header header;
  header.opcode   = kOpGemm;
  header.pu_mask  = spec.pu_mask;
  header.policy   = spec.policy;
  header.dataflow = spec.dataflow;
  header.irq      = spec.irq;
  header.tag      = tag;
  const GemmPlan gather_plan = plan_gemm(cfg, encode_gemm(header, args));
  const bool     gather      = spec.x_gather && gather_plan.gather && !gather_plan.illegal;
  auto           item_of     = [&](unsigned pu) {
    for (const WorkItem& item : gather_plan.items) {
      if (item.pu == pu) {
        return item;
      }
    }
    return WorkItem{};
  };

  // operands, X replicated or sliced, the rest per shard
  std::uniform_int_distribution<int> byte(0, 255);
  std::vector<uint8_t>               x(uint64_t{spec.m} * spec.k);
  for (auto& value : x) {
    value = static_cast<uint8_t>(byte(random));
  }
  for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
    if (((spec.pu_mask >> pu) & 1u) == 0) {
      continue;
    }
    std::vector<SparseMemory*> targets = {&hw.memory[pu], &model.hbm[pu]};
    std::vector<uint8_t>       w;
    std::vector<uint32_t>      scales;
    if (shared == nullptr) {
      w.resize(uint64_t{spec.k} * ns);
      for (auto& value : w) {
        value = static_cast<uint8_t>(byte(random));
      }
      scales.resize(ns);
      for (auto& value : scales) {
        value = float_bits(scale(-6, -3));
      }
    }
    std::vector<uint32_t> residual(uint64_t{spec.m} * ns);
    for (auto& value : residual) {
      value = float_bits(scale(-3, 5));
    }
    const WorkItem member      = item_of(pu);
    const uint64_t slice_first = gather ? uint64_t{member.shard} * gather_plan.k_slice : 0;
    const uint64_t slice_bytes = gather ? gather_plan.k_slice : spec.k;
    for (SparseMemory* memory : targets) {
      for (uint32_t m = 0; m < spec.m; ++m) {
        const auto row = x.begin() + uint64_t{m} * spec.k + slice_first;
        memory->write_block(args.x_addr + uint64_t{m} * args.x_stride, std::vector<uint8_t>(row, row + slice_bytes));
      }
      if (shared == nullptr) {
        store_weights(*memory, args.w_addr, dim, df, spec.k, ns, w, gather ? member.slots : std::vector<unsigned>{},
                      gather_plan.k_slice);
        for (uint32_t n = 0; n < ns; ++n) {
          memory->write_u32(args.ws_addr + 4ull * n, scales[n]);
        }
      }
      if (spec.residual) {
        for (uint32_t m = 0; m < spec.m; ++m) {
          const uint64_t row = args.r_addr + uint64_t{m} * args.r_stride;
          for (uint32_t n = 0; n < ns; ++n) {
            const uint32_t bits = residual[uint64_t{m} * ns + n];
            if (spec.residual_bf16) {
              memory->write(row + 2ull * n, static_cast<uint8_t>(bits >> 16));
              memory->write(row + 2ull * n + 1, static_cast<uint8_t>(bits >> 24));
            } else {
              memory->write_u32(row + 4ull * n, bits);
            }
          }
        }
      }
    }
  }

  // output scale that spreads results over the INT8 or FP8 range, with some saturation
  if (spec.out_fmt == kOutInt8 || spec.out_fmt == kOutFp8) {
    unsigned first = 0;
    while (((spec.pu_mask >> first) & 1u) == 0 && first < 15) {
      ++first;
    }
    WorkItem           item{first, 0, ns, df};
    std::vector<float> magnitudes;
    for (uint32_t m = 0; m < spec.m; ++m) {
      for (uint32_t n = 0; n < ns; ++n) {
        const int64_t acc = gemm_accumulate(args, dim, item, model.hbm[first], m, n);
        const float   y   = gemm_epilogue(args, model.hbm[first], m, n, acc);
        if (std::isfinite(y) && y != 0.0f) {
          magnitudes.push_back(std::fabs(y));
        }
      }
    }
    float target = 1.0f;
    if (!magnitudes.empty()) {
      std::nth_element(magnitudes.begin(), magnitudes.begin() + magnitudes.size() / 2, magnitudes.end());
      target = magnitudes[magnitudes.size() / 2];
    }
    const float range = spec.out_fmt == kOutInt8 ? 60.0f : 150.0f;
    args.out_scale    = float_bits(range / target);
  }

  return encode_gemm(header, args);
}

// ============================================================================
// End of test
// ============================================================================

void Scoreboard::check_registers() {
  check(hw.apb_read(kRegCmdHead) == model.cmd_head, "CMD_HEAD " + std::to_string(model.cmd_head));
  check(hw.apb_read(kRegCplTail) == model.cpl_tail, "CPL_TAIL " + std::to_string(model.cpl_tail));
  const uint32_t status   = hw.apb_read(kRegStatus);
  const uint32_t expected = kStatusIdle | (model.err_halt ? kStatusErrHalt : 0);
  check(status == expected, "STATUS " + hex_text(status) + " expected " + hex_text(expected));
  for (unsigned i = 0; i < model.config().num_sem; ++i) {
    const uint32_t value = hw.apb_read(static_cast<uint16_t>(kRegSemBase + 4 * i));
    check(value == model.sem[i], "SEM[" + std::to_string(i) + "] " + std::to_string(value) + " expected " +
                                     std::to_string(model.sem[i]));
  }
  const uint32_t irq = hw.apb_read(kRegIrqStatus);
  check((irq & 0x3u) == (model.irq_status & 0x3u),
        "IRQ_STATUS " + hex_text(irq) + " expected low bits " + hex_text(model.irq_status & 0x3u));
  if (model.msi_events == 0) {
    check(hw.msi_count == 0, "MSI writes " + std::to_string(hw.msi_count) + " with no masked cause");
  } else {
    check(hw.msi_count >= 1 && hw.msi_count <= model.msi_events,
          "MSI writes " + std::to_string(hw.msi_count) + " for " + std::to_string(model.msi_events) +
              " masked causes");
  }
}

void Scoreboard::check_memory() {
  for (unsigned pu = 0; pu < model.config().num_pu; ++pu) {
    std::vector<uint64_t> pages = hw.memory[pu].pages();
    for (uint64_t page : model.hbm[pu].pages()) {
      pages.push_back(page);
    }
    std::sort(pages.begin(), pages.end());
    pages.erase(std::unique(pages.begin(), pages.end()), pages.end());
    unsigned mismatches = 0;
    for (uint64_t page : pages) {
      for (uint64_t offset = 0; offset < SparseMemory::kPageBytes; ++offset) {
        const uint64_t address = page * SparseMemory::kPageBytes + offset;
        const uint8_t  got     = hw.memory[pu].read(address);
        const uint8_t  want    = model.hbm[pu].read(address);
        if (got != want && !in_ranges(model.unspecified[pu], address)) {
          if (++mismatches <= kReportLimit) {
            check(false, "PU " + std::to_string(pu) + " HBM byte " + hex_text(address) + " is " + hex_text(got) +
                             " expected " + hex_text(want));
          }
        }
      }
    }
    check(mismatches == 0, "PU " + std::to_string(pu) + " HBM mismatches: " + std::to_string(mismatches));

    unsigned stray = 0;
    for (uint64_t address : hw.written_bytes[pu]) {
      if (!in_ranges(model.writable[pu], address) && ++stray <= kReportLimit) {
        check(false, "PU " + std::to_string(pu) + " wrote outside every Y block at " + hex_text(address));
      }
    }
    check(stray == 0, "PU " + std::to_string(pu) + " stray written bytes: " + std::to_string(stray));
  }
}

void Scoreboard::check_reads() {
  const Config& cfg = model.config();
  for (unsigned pu = 0; pu < cfg.num_pu; ++pu) {
    std::map<uint64_t, unsigned> expected;
    for (const Outcome& outcome : outcomes) {
      const bool reads = outcome.record.opcode == kOpGemm || outcome.record.opcode == kOpVector ||
                         outcome.record.opcode == kOpAttention || is_collective(outcome.record.opcode);
      if (!reads || outcome.record.status != kStatusOk) {
        continue;
      }
      for (const auto* list : {&outcome.reads_per_pu[pu], &outcome.weight_reads_per_pu[pu]}) {
        for (const Range& range : *list) {
          for (uint64_t beat = range.begin; beat < range.end; beat += kBeatBytes) {
            ++expected[beat];
          }
        }
      }
    }

    // with errors or resets, reads must still fall inside some command's operands
    std::vector<Range> allowed;
    for (const CmdSlot& slot : all_slots) {
      if (is_collective(decode_header(slot).opcode)) {
        const CollectivePlan plan = plan_collective(cfg, slot, model.latency);
        if (!plan.illegal) {
          allowed.insert(allowed.end(), plan.reads[pu].begin(), plan.reads[pu].end());
        }
        continue;
      }
      if (decode_header(slot).opcode == kOpVector) {
        const Header     header = decode_header(slot);
        const VectorBody body   = vector_decode(slot.words.data());
        if (model.vector_runs(slot) && ((header.pu_mask >> pu) & 1u) != 0 &&
            vector_legal(body, slot.words.data(), header.pu_mask, header.dataflow, header.policy, cfg.num_pu)) {
          const VectorRegions regions = vector_regions(body, model.hbm[pu]);
          allowed.insert(allowed.end(), regions.reads.begin(), regions.reads.end());
        }
        continue;
      }
      if (attention_runs(slot)) {
        if (((decode_header(slot).pu_mask >> pu) & 1u) != 0) {
          const AttentionRegions regions = attention_regions(attention_decode(slot.words.data()));
          allowed.insert(allowed.end(), regions.reserved.begin(), regions.reserved.end());
          allowed.insert(allowed.end(), regions.stream.begin(), regions.stream.end());
        }
        continue;
      }
      if (decode_header(slot).opcode != kOpGemm) {
        continue;
      }
      const GemmPlan plan = plan_gemm(cfg, slot);
      if (plan.illegal) {
        continue;
      }
      for (const WorkItem& item : plan.items) {
        if (item.pu == pu) {
          const ReadRegions regions = gemm_reads(decode_gemm(slot), cfg.array_dim, plan, item);
          allowed.insert(allowed.end(), regions.reserved.begin(), regions.reserved.end());
          allowed.insert(allowed.end(), regions.weight.begin(), regions.weight.end());
        }
      }
    }

    unsigned wrong = 0;
    for (const auto& entry : hw.beat_reads[pu]) {
      const auto     found = expected.find(entry.first);
      const unsigned want  = found == expected.end() ? 0 : found->second;
      const bool     bad   = irregular ? !in_ranges(allowed, entry.first) : entry.second != want;
      if (bad && ++wrong <= kReportLimit) {
        check(false, "PU " + std::to_string(pu) + " beat " + hex_text(entry.first) + " read " +
                         std::to_string(entry.second) + " times, expected " + std::to_string(want));
      }
    }
    if (!irregular) {
      for (const auto& entry : expected) {
        if (hw.beat_reads[pu].count(entry.first) == 0 && ++wrong <= kReportLimit) {
          check(false, "PU " + std::to_string(pu) + " beat " + hex_text(entry.first) + " never read");
        }
      }
    }
    check(wrong == 0, "PU " + std::to_string(pu) + " fetch-once violations: " + std::to_string(wrong));
  }
}

void Scoreboard::finish() {
  check(queue.empty(), std::to_string(queue.size()) + " submitted commands never retired");
  for (const Submitted& entry : queue) {
    model.leave_pending(entry.slot);
    mark_attention(entry.slot, true);
    irregular = true;
  }
  check_registers();
  check_memory();
  check_reads();
  check(hw.quiet_ports(), "HBM transactions still outstanding at the end");
  for (const std::string& text : hw.errors) {
    check(false, "harness: " + text);
  }
}

}  // namespace gn
