// ============================================================================
// gn_thermal_check.cpp : hand-worked thermal and counter cases for the model
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "gn_counters.h"
#include "gn_fp.h"
#include "gn_gemm.h"
#include "gn_model.h"
#include "gn_thermal.h"

using namespace gn;

namespace {

unsigned passed = 0;
unsigned failed = 0;

void check(bool condition, const std::string& name) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", name.c_str());
  }
}

CmdSlot gemm_slot(const GemmArgs& args, uint16_t mask, uint8_t policy = kPolAuto) {
  Header header;
  header.opcode  = kOpGemm;
  header.pu_mask = mask;
  header.policy  = policy;
  header.tag     = 0x77;
  return encode_gemm(header, args);
}

// the per-PU workload of the projection target: M=8, K=4096, Ns=256, BF16 out
GemmArgs projection_shard(uint32_t n) {
  GemmArgs args;
  args.m        = 8;
  args.k        = 4096;
  args.n        = n;
  args.out_fmt  = kOutBf16;
  args.x_addr   = 0x100000;
  args.w_addr   = 0x200000;
  args.ws_addr  = 0x400000;
  args.r_addr   = 0x500000;
  args.y_addr   = 0x600000;
  args.x_stride = 4096;
  args.y_stride = 512;
  args.r_stride = 1024;
  return args;
}

// ============================================================================
// Levels and gate
// ============================================================================

void check_rules() {
  const ThermalRegs regs;
  check(code_of_celsius(85) == 500 && code_of_celsius(-40) == 0, "code scale");
  check(regs.warn.word() == 0x01E001F4u && regs.throttle.word() == 0x0208021Cu &&
            regs.critical.word() == 0x02300244u,
        "threshold reset values");
  check(ThermalLevel::from_word(0xFFFFFFFFu).set == 0x7FF && ThermalLevel::from_word(0xFFFFFFFFu).release == 0x3FF,
        "threshold field widths");

  // entering and leaving through the release thresholds
  uint8_t flags = 0;
  flags         = next_flags(flags, 499, regs);
  check(flags == 0, "499 is below every SET");
  flags = next_flags(flags, 500, regs);
  check(flags == kFlagWarn, "500 enters warn");
  flags = next_flags(flags, 540, regs);
  check(flags == (kFlagWarn | kFlagThrottle), "540 enters throttle");
  flags = next_flags(flags, 520, regs);
  check(flags == (kFlagWarn | kFlagThrottle), "520 holds throttle");
  flags = next_flags(flags, 519, regs);
  check(flags == kFlagWarn, "519 leaves throttle, holds warn");
  flags = next_flags(flags, 530, regs);
  check(flags == kFlagWarn, "530 does not re-enter throttle");
  flags = next_flags(flags, 580, regs);
  check(flags == (kFlagWarn | kFlagThrottle | kFlagCritical), "580 sets every level");
  flags = next_flags(flags, 560, regs);
  check(flags == (kFlagWarn | kFlagThrottle | kFlagCritical), "560 holds critical");
  flags = next_flags(flags, 559, regs);
  check(flags == (kFlagWarn | kFlagThrottle), "559 leaves critical only");
  flags = next_flags(flags, 479, regs);
  check(flags == 0, "479 leaves every level");

  // unusual combinations
  ThermalRegs odd;
  odd.warn = {100, 200};
  check(next_flags(0, 150, odd) == kFlagWarn && next_flags(kFlagWarn, 99, odd) == 0,
        "RELEASE above SET is a plain comparison");
  check(next_flags(kFlagWarn, 199, odd) == kFlagWarn, "RELEASE above SET keeps the flag at or above SET");
  odd.throttle = {1024, 0};
  check((next_flags(0, 1023, odd) & kFlagThrottle) == 0, "SET of 1024 disables the level");
  odd.critical = {0, 0};
  check((next_flags(0, 0, odd) & kFlagCritical) != 0, "SET of 0 sets on any reading");

  // duty field
  check(duty_after_write(0) == 1 && duty_after_write(1) == 1 && duty_after_write(16) == 16, "duty 0, 1, 16");
  check(duty_after_write(17) == 16 && duty_after_write(31) == 16, "duty above 16 stores 16");
  check(duty_after_write(0x28) == 8, "duty bits above the field are dropped");

  // gate
  unsigned open = 0;
  for (unsigned phase = 0; phase < 16; ++phase) {
    open += open_cycle(kFlagThrottle, phase, 4) ? 1 : 0;
  }
  check(open == 4 && open_cycle(kFlagThrottle, 3, 4) && !open_cycle(kFlagThrottle, 4, 4), "duty 4 opens phases 0-3");
  check(open_cycle(kFlagWarn, 9, 1), "warn alone does not gate");
  check(!open_cycle(kFlagCritical | kFlagThrottle, 0, 16), "critical closes every cycle");
  check(open_cycle(kFlagThrottle, 15, 16), "duty 16 opens every cycle");
  check(read_beat_limit(160, 4) == 44 && read_beat_limit(161, 4) == 48, "read allowance over an interval");
}

// A port that issues whenever the allowance rule lets it, with random burst
// lengths, never beats 4 + N x w beats in any 16 w cycles, and still reaches
// N beats per window on average, also when N is below one burst.
void check_allowance_rule() {
  std::mt19937 random(0x5EED);
  for (uint32_t duty = 1; duty <= kThermalWindow; ++duty) {
    std::vector<unsigned> issued;
    unsigned              allowance = kReadAllowance;
    unsigned              length    = 1 + random() % 4;
    const unsigned        offset    = random() % kThermalWindow;
    for (unsigned cycle = 0; cycle < 4096; ++cycle) {
      const bool open = open_cycle(kFlagThrottle, cycle + offset, duty);
      unsigned   beats = 0;
      if (open && allowance >= length) {
        beats = length;
        allowance -= length;
        length = 1 + random() % 4;
      }
      if (open) {
        allowance = std::min(allowance + 1, kReadAllowance);
      }
      issued.push_back(beats);
    }
    bool within = true;
    for (unsigned windows : {1u, 2u, 4u, 16u, 64u}) {
      const unsigned span = windows * kThermalWindow;
      for (unsigned first = 0; first + span <= issued.size(); ++first) {
        uint64_t beats = 0;
        for (unsigned cycle = first; cycle < first + span; ++cycle) {
          beats += issued[cycle];
        }
        within = within && beats <= read_beat_limit(span, duty);
      }
    }
    uint64_t total = 0;
    for (unsigned beats : issued) {
      total += beats;
    }
    check(within, "allowance bound at duty " + std::to_string(duty));
    check(total + kReadAllowance >= uint64_t{duty} * (issued.size() / kThermalWindow) - 2 * kReadAllowance,
          "allowance rate at duty " + std::to_string(duty) + ": " + std::to_string(total) + " beats");
  }
}

// ============================================================================
// Timeline
// ============================================================================

void check_timeline() {
  ThermalModel model(2, 300);
  model.power_on_reset(100);

  check(model.flags_at(0, 50) == 0 && model.code_register(0, 105) == 0, "nothing before the first reading");
  check(model.code_register(0, 106) == (300u | kThermCodeSeen), "idle reading in effect three cycles in");

  model.drive(0, 1000, true, 545);
  model.drive(0, 1500, true, 530);
  model.drive(0, 2000, true, 500);
  check(model.flags_at(0, 1002) == 0 && model.flags_at(0, 1003) == (kFlagWarn | kFlagThrottle),
        "throttle takes effect three cycles after the reading");
  check(model.flags_at(0, 1999) == (kFlagWarn | kFlagThrottle), "530 holds throttle");
  check(model.flags_at(0, 2003) == kFlagWarn, "500 releases throttle three cycles later");
  check(model.cycles_with(0, kFlagThrottle, 0, 5000) == 1000, "throttled cycles of PU 0");
  check(model.cycles_with(0, kFlagThrottle, 1500, 1600) == 100, "throttled cycles in a window");
  check(model.state_register(kFlagThrottle, 1500) == 1u, "state register of the throttle level");
  check(model.code_register(0, 1600) == (530u | kThermCodeSeen), "THERM_CODE follows the reading");

  // readings stop, flags and code hold
  model.drive(1, 1200, true, 590);
  model.drive(1, 1300, false, 0);
  model.drive(1, 2500, true, 300);
  check(model.flags_at(1, 2000) == (kFlagWarn | kFlagThrottle | kFlagCritical), "flags hold without readings");
  check(model.code_register(1, 2000) == (590u | kThermCodeSeen), "THERM_CODE holds without readings");
  check(model.flags_at(1, 2503) == 0, "a cool reading clears every level");
  check(model.cycles_with_any(kFlagThrottle, 0, 5000) == 2003 - 1003 + (2503 - 2003),
        "cycles with any PU throttled");
  check(model.cycles_with_any(kFlagCritical, 0, 5000) == 1300, "cycles with any PU critical");
  const std::vector<uint64_t> changes = model.changes(0, 5000);
  check(changes.size() == 4 && changes[0] == 1003 && changes[1] == 1203 && changes[3] == 2503,
        "cycles in which a flag changes");
  check(model.throttle_duty(1, 0, 900) == 0 && model.throttle_duty(1, 900, 1100) == 8, "duty seen by a command");

  // a threshold write acts on the held code four cycles after its access phase
  model.drive(0, 3000, true, 525);
  ThermalRegs lower;
  lower.throttle = {520, 510};
  lower.duty     = 3;
  model.write_regs(3100, lower);
  check(model.flags_at(0, 3103) == kFlagWarn && model.flags_at(0, 3104) == (kFlagWarn | kFlagThrottle),
        "a lower SET applies to the held code from the fourth cycle");
  check(model.throttle_duty(1, 3050, 3200) == 3, "the lowest duty in effect");
  check(model.first_with(0, kFlagThrottle, 2100) == 3104, "first throttled cycle");

  // a reading meets the writes of earlier cycles only
  ThermalModel same(1, 300);
  same.power_on_reset(0);
  same.write_regs(199, lower);
  same.drive(0, 200, true, 525);
  check(same.flags_at(0, 203) == (kFlagWarn | kFlagThrottle), "a write one cycle before the reading applies to it");
  ThermalModel late(1, 300);
  late.power_on_reset(0);
  late.drive(0, 200, true, 525);
  late.write_regs(200, lower);
  check(late.flags_at(0, 203) == kFlagWarn && late.flags_at(0, 204) == (kFlagWarn | kFlagThrottle),
        "a write in the reading's cycle applies to the held code a cycle later");

  // a SET of 1024 or more clears a set flag, and a threshold write acts without readings
  ThermalModel stuck(1, 300);
  stuck.power_on_reset(0);
  stuck.drive(0, 100, true, 600);
  stuck.drive(0, 101, false, 0);
  ThermalRegs off;
  off.critical = {2047, 560};
  stuck.write_regs(500, off);
  check(stuck.flags_at(0, 503) & kFlagCritical, "critical held by a silent sensor");
  check((stuck.flags_at(0, 504) & kFlagCritical) == 0 && (stuck.flags_at(0, 504) & kFlagThrottle),
        "a disabled critical level releases the silent sensor's flag");
  ThermalModel disable(1, 300);
  disable.power_on_reset(0);
  disable.drive(0, 100, true, 530);
  ThermalRegs warm;
  warm.throttle = {520, 510};
  disable.write_regs(50, warm);
  ThermalRegs gone;
  gone.throttle = {2047, 520};
  disable.write_regs(400, gone);
  check((disable.flags_at(0, 403) & kFlagThrottle) && (disable.flags_at(0, 404) & kFlagThrottle) == 0,
        "a SET of 1024 or more leaves the level with the code above RELEASE");

  // readings inside the reset are ignored
  ThermalModel early(1, 300);
  early.drive(0, 10, true, 600);
  early.power_on_reset(50);
  check(early.flags_at(0, 55) == 0 && early.flags_at(0, 56) != 0, "readings count from the end of the reset");
  check(early.phase(53) == 0 && early.phase(70) == 1, "window phase from the end of the reset");
}

// ============================================================================
// Bounds, steps and counters
// ============================================================================

void check_bounds_and_counters() {
  const Config   cfg  = config_dual();
  const GemmArgs args = projection_shard(512);
  const CmdSlot  slot = gemm_slot(args, 0x3, kPolOsS);
  const GemmPlan plan = plan_gemm(cfg, slot);
  const Latency  latency{150, 60};
  check(!plan.illegal && !plan.unsupported && plan.items.size() == 2, "projection shard plan");

  // Tres = (8 x 4096 + 1024) / 128 = 264; Tsteps = 8192; Ttail = 64 + 32
  const GemmBoundTerms terms = gemm_bound_terms(args, cfg.array_dim, plan, latency);
  check(terms.t_res == 264 && terms.t_steps == 8192, "Tres and Tsteps of the shard");
  check(gemm_cycle_bound(args, cfg.array_dim, plan, latency) == 9136, "unthrottled bound 9,136");
  check(gemm_throttled_bound(args, cfg.array_dim, plan, latency, 8) == 17624, "duty 8 bound 17,624");
  check(gemm_throttled_bound(args, cfg.array_dim, plan, latency, 16) == 9136 + 32, "duty 16 adds 32");
  check(gemm_throttled_bound(args, cfg.array_dim, plan, latency, 0) == 9136, "duty 0 means unthrottled");
  check(throttled(100, 8) == 216 && throttled(1, 3) == 22, "thr() rounding");

  Model model(cfg);
  model.cmd_size      = 8;
  model.cpl_size      = 8;
  model.throttle_duty = 8;
  check(model.cycle_bound(slot) == 17624, "model bound under throttle");
  model.throttle_duty = 0;
  check(model.cycle_bound(slot) == 9136, "model bound unthrottled");

  // REDUCE target: 64 + 150 + 60 + 512 + 48 + 60 + 64
  check(collective_bound(15, 512, latency, 0) == 958, "reduce target bound");
  check(collective_bound(15, 512, latency, 8) == 958 - 512 + 1040, "throttled reduce bound");

  // steps: two OS tiles of K, IS one per column
  check(gemm_item_steps(args, cfg.array_dim, plan, plan.items[0]) == 8192, "OS steps of the shard");
  GemmArgs is_args = args;
  is_args.k        = 100;
  is_args.n        = 72;
  is_args.x_stride = 128;
  const CmdSlot  is_slot = gemm_slot(is_args, 1);
  const GemmPlan is_plan = plan_gemm(cfg, is_slot);
  check(is_plan.items.size() == 1 && is_plan.items[0].dataflow == kDfIs &&
            gemm_item_steps(is_args, cfg.array_dim, is_plan, is_plan.items[0]) == 72,
        "IS steps are Ns");

  // bytes of one OK command
  CounterExpectation expect(cfg.num_pu);
  const Outcome      outcome = model.execute(slot);
  check(outcome.record.status == kStatusOk, "projection shard runs");
  expect.add(cfg, slot, outcome);
  check(expect.read_bytes[0] == 32768 + 1024 + 1048576 && expect.read_bytes[1] == expect.read_bytes[0],
        "read bytes: X, scales and 1 MiB of weights");
  check(expect.write_bytes[0] == 8 * 256 * 2, "write bytes: 8 rows of 256 BF16");
  check(expect.steps[0] == 8192 && expect.items_done[1] == 1 && expect.completed == 1, "steps and items");

  // numbering
  check(perf_mapped(9, 2) && !perf_mapped(10, 2) && !perf_mapped(119, 2), "dual per-PU range");
  check(perf_mapped(120, 2) && perf_mapped(123, 2) && !perf_mapped(124, 2) && !perf_mapped(127, 2),
        "block counters 120 to 123");
  check(perf_mapped(135, 2) && !perf_mapped(136, 2) && perf_mapped(191, 16) && !perf_mapped(192, 16),
        "second per-PU range");
  check(perf_mapped(65, 16) && !perf_mapped(66, 16), "full first range");
  check(perf_offset(perf_items_done(15)) == 0x9F8, "last counter offset");
}

// ============================================================================
// Critical temperature in the engine model
// ============================================================================

void check_critical() {
  Model model(config_dual());
  model.cmd_size = 8;
  model.cpl_size = 8;
  GemmArgs args  = projection_shard(64);
  args.k         = 64;
  args.x_stride  = 64;
  model.critical_pus.push_back(1);
  const Outcome hot = model.execute(gemm_slot(args, 0x3, kPolOsS));
  check(hot.record.status == kStatusFailed && hot.record.err_code == kErrThermal, "critical fails the command");
  check(hot.record.err_pu_mask == 0x2 && hot.record.err_addr == 0, "ERR_PU_MASK names PU 1, address 0");
  check(model.err_log.size() == 1 && model.err_log.front().code == kErrThermal && model.err_log.front().pu == 1 &&
            model.err_log.front().addr == 0,
        "error record of the critical PU");
  check(model.err_halt && model.critical_pus.empty(), "error halt, fault consumed");

  Header nop;
  const Outcome later = model.execute(encode_header(nop));
  check(later.record.status == kStatusAborted, "later command aborted");
  model.clear_error();
  const Outcome after = model.execute(gemm_slot(args, 0x3, kPolOsS));
  check(after.record.status == kStatusOk, "clean after the PU cooled and the error was cleared");

  // a critical PU outside the command changes nothing
  model.critical_pus.push_back(1);
  const Outcome other = model.execute(gemm_slot(args, 0x1));
  check(other.record.status == kStatusOk && model.critical_pus.size() == 1, "critical PU 1 does not fail PU 0");
}

}  // namespace

int main() {
  check_rules();
  check_allowance_rule();
  check_timeline();
  check_bounds_and_counters();
  check_critical();
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
