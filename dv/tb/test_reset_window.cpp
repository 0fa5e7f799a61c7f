#include <cmath>
#include <cstdio>
#include <random>

#include "../../sw/pmr_regs.h"
#include "Vpmr_top.h"
#include "cal_env.h"
#include "reset_boot.h"
#include "train_env.h"

namespace {

const int kShortCalLog2 = 7;
const uint64_t kShortCalBoot = 400000;
const uint64_t kRecheckFirst = 2000;   // cut of RECHECK, cycles after the write
const uint64_t kRecheckSpread = 8000;
const uint64_t kBootEdge = 4;          // first access cycle after a release
const uint64_t kLateEdge = 11;         // a later BOOT write, edges 11 to 14
const int kStartPolls = 8;
const double kCountSlack = 1.0;
const double kEdgeMarginPs = 500.0;

// the pulse of rst_n that cuts a window
struct Pulse {
  double width_ns = 0.0;
  double tone_gap_ns = 0.0;  // fall to the next rising tone edge
  unsigned cycles = 0;       // rising clk edges inside the pulse
};

// Drops rst_n on a rising tone edge in the first half of a clk cycle and
// raises it at the next edge of either clock, which is the falling clk edge
// or the falling tone edge. The pulse then holds no rising clk edge, and the
// first rising tone edge after the fall is a whole tone period away.
Pulse pulse_within_cycle(CalEnv &env) {
  Bench &b = env.bench;
  double clk_ps = 1.0e6 / b.cfg.clk_mhz;
  Pulse pulse;
  b.run_clk(1);
  double last_rise = b.now_ps;
  for (;;) {
    uint64_t clk = b.clk_cycles, tone = b.tone_cycles;
    b.step();
    if (b.clk_cycles != clk)
      last_rise = b.now_ps;
    else if (b.tone_cycles != tone &&
             b.now_ps - last_rise < clk_ps / 2.0 - kEdgeMarginPs)
      break;
  }
  double fall_ps = b.now_ps;
  uint64_t clk = b.clk_cycles;
  b.set_rst_n(false);
  b.step();
  b.set_rst_n(true);
  // The port model samples rst_n at rising clk edges only, so it is told of
  // this reset here. Both modes then count as open for FINISH.
  env.port.mpr_owed = env.port.wl_owed = true;
  env.port.current.mpr_owed = env.port.current.wl_owed = true;
  pulse.width_ns = (b.now_ps - fall_ps) / 1000.0;
  pulse.tone_gap_ns = 1.0e3 / b.cfg.tone_mhz;
  pulse.cycles = unsigned(b.clk_cycles - clk);
  return pulse;
}

// Drops rst_n just after a rising clk edge and raises it just after the
// edge that ends the given number of cycles.
Pulse pulse_of_cycles(Bench &b, unsigned cycles) {
  Pulse pulse;
  b.run_clk(1);
  double fall_ps = b.now_ps;
  b.set_rst_n(false);
  b.run_clk(cycles);
  b.set_rst_n(true);
  pulse.width_ns = (b.now_ps - fall_ps) / 1000.0;
  pulse.cycles = cycles;
  return pulse;
}

// STATUS, and STICKY when asked, in IDLE after a reset
void check_idle(Bench &b, const char *when, bool read_sticky) {
  uint32_t status = b.apb_read(PMR_STATUS);
  if (PMR_STATUS_STATE(status) != PMR_BOOT_IDLE ||
      (status & (PMR_STATUS_BUSY | PMR_STATUS_INIT_DONE)) || b.top->init_done)
    b.error("%s: STATUS 0x%08x init_done %d after the reset, expected IDLE",
            when, status, b.top->init_done);
  if (!read_sticky) return;
  uint32_t sticky = b.apb_read(PMR_STICKY);
  if (sticky) b.error("%s: STICKY 0x%04x after the reset", when, sticky);
}

// Polls STATUS back to back from the BOOT write until the boot has left
// TONE. init_done must stay low, TONE must last at least one short window
// and TONE_SHORT must lie within one of the ideal as TONE ends.
void follow_tone(CalEnv &env, const char *when) {
  Bench &b = env.bench;
  uint64_t written = b.clk_cycles;
  uint64_t left = 0;   // first poll past TONE
  uint32_t count = 0;  // TONE_SHORT read right after it
  bool tone_seen = false, init_seen = false;
  while (b.clk_cycles < written + kToneCheckCycles) {
    uint32_t status = b.apb_read(PMR_STATUS);
    if (((status & PMR_STATUS_INIT_DONE) || b.top->init_done) && !init_seen) {
      b.error("%s: init_done high %llu cycles after the BOOT write", when,
              (unsigned long long)(b.clk_cycles - written));
      init_seen = true;
    }
    uint32_t state = PMR_STATUS_STATE(status);
    if (state == PMR_BOOT_TONE) {
      tone_seen = true;
    } else if (state != PMR_BOOT_IDLE) {
      left = b.clk_cycles - written;
      count = b.apb_read(PMR_TONE_SHORT);
      break;
    } else if (tone_seen) {
      b.error("%s: STATUS back in IDLE after TONE", when);
      return;
    }
  }
  double ideal = short_ideal(b);
  b.info("%s: TONE left %llu cycles after the BOOT write, TONE_SHORT %u "
         "then, ideal %.2f",
         when, (unsigned long long)left, count, ideal);
  if (!tone_seen) b.error("%s: no STATUS poll in TONE", when);
  if (!left) {
    b.error("%s: still in TONE %llu cycles after the BOOT write", when,
            (unsigned long long)kToneCheckCycles);
    return;
  }
  if (double(left) < ideal - kCountSlack)
    b.error("%s: TONE left %llu cycles after the BOOT write, a short window "
            "takes %.2f",
            when, (unsigned long long)left, ideal);
  if (std::fabs(double(count) - ideal) > kCountSlack)
    b.error("%s: TONE_SHORT %u as TONE ended, ideal %.2f", when, count,
            ideal);
}

// The boot after the reset at DONE, against the calibration reference. Its
// short count must lie within one of the ideal, and so must its long count
// when it calibrated. STICKY must hold BOOT_DONE, and TONE_RATIO only when
// the reference rejects the ideal long count. Every table is valid unless
// the reference rejects that count.
void check_new_boot(CalEnv &env, const char *when, uint64_t bound) {
  Bench &b = env.bench;
  if (!env.wait_done(bound)) return;
  BootExpect expect;
  BootOutcome out;
  env.check_boot(expect, out);

  double ratio = b.cfg.clk_mhz / b.cfg.tone_mhz;
  double short_ideal_count = short_ideal(b);
  int log2n = calref::effective_log2(env.ref.sample_log2);
  double long_ideal =
      std::ldexp(ratio, log2n + calref::kLongExtraLog2);
  bool long_ok = calref::long_ratio_ok(uint32_t(std::lround(long_ideal)),
                                       env.ref);
  uint32_t want = PMR_STK_BOOT_DONE | (long_ok ? 0 : PMR_STK_TONE_RATIO);
  uint32_t want_valid = long_ok ? PMR_PI_MASK : 0;

  if (std::fabs(double(out.short_count) - short_ideal_count) > kCountSlack)
    b.error("%s: TONE_SHORT %u in DONE, ideal %.2f", when, out.short_count,
            short_ideal_count);
  if (std::fabs(double(out.long_count) - long_ideal) > kCountSlack)
    b.error("%s: TONE_LONG %u in DONE, ideal %.2f for %d samples", when,
            out.long_count, long_ideal, 1 << log2n);
  uint32_t sticky = b.apb_read(PMR_STICKY);
  if (sticky != want)
    b.error("%s: STICKY 0x%04x, expected 0x%04x", when, sticky, want);
  if (out.valid != want_valid)
    b.error("%s: TABLE_VALID 0x%04x, expected 0x%04x", when, out.valid,
            want_valid);
  uint32_t wdog = b.apb_read(PMR_WDOG_STATUS);
  if (wdog) b.error("%s: WDOG_STATUS 0x%02x", when, wdog);
  b.info("%s: DONE, STICKY 0x%04x, TONE_SHORT %u, TONE_LONG %u (ideal "
         "%.2f), TABLE_VALID 0x%04x",
         when, sticky, out.short_count, out.long_count, long_ideal,
         out.valid);
}

// clk cycles of a boot of 2^log2n samples, with room to spare
uint64_t boot_bound(int log2n) {
  return kToneCheckCycles + 2 * 128 * ((uint64_t(1) << log2n) + 256);
}

}  // namespace

// SHORT RST_N PULSE IN RECHECK
// A boot of 128 samples on ideal interpolators at 77.3 MHz reaches DONE
// with all 13 tables valid. CTRL.BOOT is then written again, and STATUS
// must read RECHECK with init_done high. The short window of RECHECK is cut
// 2,000 to 10,000 cycles after that write by a pulse of rst_n. Odd seeds
// drop rst_n on a rising tone edge early in a clk cycle and raise it before
// the next rising clk edge, so the first rising tone edge after the fall
// comes a whole tone period (12.9 ns) later. They write CTRL.BOOT to
// complete at edge 4 after the rise, so the new boot runs at the reset
// settings. Even seeds hold rst_n low for 1 to 3 whole cycles, write the
// 128-sample settings, read IDLE, and write CTRL.BOOT to complete at edge
// 11 to 14. The reset leaves the block in IDLE, so the
// new boot is a full boot that must judge its own short window: init_done
// low, TONE at least one short window long from the write, TONE_SHORT
// within one of the ideal as TONE ends and in DONE, BOOT_DONE alone in
// STICKY, TONE_LONG within one of the ideal, and all 13 tables valid
// against the calibration reference. With --quick odd seeds take the
// later write and the 128-sample settings too.
PMR_TEST(recheck_reset_pulse) {
  std::mt19937_64 rng(args.seed);
  BenchConfig config;
  config.seed = args.seed;
  config.tone_mhz = kToneMhz;
  CalEnv env(config, rng());
  Bench &b = env.bench;
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    env.bank.make_ideal(pi);
    env.start_index[pi] = int(rng() % 128);
  }
  bool within = args.seed % 2;
  bool reset_settings = within && !args.quick;
  uint64_t new_bound = reset_settings ? kResetCalBoot : kShortCalBoot;
  pmr_set_watchdog(kShortCalBoot + kRecheckFirst + kRecheckSpread +
                   kToneCheckCycles + new_bound + 10000);

  // first boot
  b.power_on();
  env.ref.sample_log2 = kShortCalLog2;
  env.ref.qmax = kQmaxLong;
  env.configure();
  env.start_boot(0);
  if (!env.wait_done(kShortCalBoot)) return int(b.errors());
  BootExpect expect;
  BootOutcome out;
  env.check_boot(expect, out);
  if (out.valid != PMR_PI_MASK) {
    b.error("first boot: TABLE_VALID 0x%04x", out.valid);
    return int(b.errors());
  }

  // recalibration into RECHECK
  b.apb_write(PMR_CTRL, PMR_CTRL_BOOT);
  uint64_t write = b.clk_cycles;
  uint32_t status = b.apb_read(PMR_STATUS);
  for (int poll = 0; poll < kStartPolls &&
                     PMR_STATUS_STATE(status) == PMR_BOOT_DONE; poll++)
    status = b.apb_read(PMR_STATUS);
  if (PMR_STATUS_STATE(status) != PMR_BOOT_RECHECK ||
      !(status & PMR_STATUS_INIT_DONE) || !b.top->init_done) {
    b.error("STATUS 0x%08x init_done %d in %d polls after the BOOT write "
            "in DONE, expected RECHECK with init_done high",
            status, b.top->init_done);
    return int(b.errors());
  }
  b.run_clk(write + kRecheckFirst + rng() % (kRecheckSpread + 1) -
            b.clk_cycles);
  status = b.apb_read(PMR_STATUS);
  if (PMR_STATUS_STATE(status) != PMR_BOOT_RECHECK || !b.top->init_done) {
    b.error("STATUS 0x%08x init_done %d before the cut, expected RECHECK "
            "with init_done high",
            status, b.top->init_done);
    return int(b.errors());
  }

  // cut
  uint64_t into = b.clk_cycles - write;
  Pulse pulse = within ? pulse_within_cycle(env)
                       : pulse_of_cycles(b, 1 + unsigned(rng() % 3));
  uint64_t released = b.clk_cycles;
  char when[96];
  if (within)
    std::snprintf(when, sizeof when, "pulse within a clk cycle");
  else
    std::snprintf(when, sizeof when, "pulse of %u clk cycles", pulse.cycles);
  b.info("%s: rst_n low for %.2f ns over %u rising clk edges, %llu cycles "
         "into RECHECK",
         when, pulse.width_ns, pulse.cycles, (unsigned long long)into);
  if (within)
    b.info("%s: first rising tone edge %.2f ns after the fall", when,
           pulse.tone_gap_ns);

  // new boot from IDLE
  for (int pi = 0; pi < PiBank::kPiNum; pi++) env.start_index[pi] = 0;
  uint64_t edge = kBootEdge;
  if (reset_settings) {
    env.ref = calref::Config();
  } else {
    b.apb_write(PMR_CAL_CFG, PMR_CAL_SAMPLE_LOG2(env.ref.sample_log2) |
                                 PMR_CAL_MONO_TOL(env.ref.mono_tol));
    b.apb_write(PMR_RATIO_QMAX, PMR_RATIO_QMAX_F(env.ref.qmax) |
                                    PMR_RATIO_QMAX_SHORT_F(env.ref.qmax_short));
    check_idle(b, when, false);
    edge = kLateEdge + rng() % 4;
  }
  write_boot_at(env, when, released, edge);
  b.info("%s: BOOT written at edge %llu after the rise, %s", when,
         (unsigned long long)edge,
         reset_settings ? "reset settings" : "128 samples, QMAX 16");
  follow_tone(env, when);
  check_new_boot(env, when, new_bound);
  return int(b.errors());
}

namespace {

// A boot cut in CAL and the boot after it. The cut falls at a fraction of
// the old long window from `from` to `to`. `running` says whether the old
// long window is planned to outlast the start of the new sweep.
struct CalCut {
  int old_log2;
  double from, to;
  int new_log2;
  bool running;
};

const CalCut kCalCuts[] = {
    {10, 0.05, 0.25, 9, true},
    {8, 0.60, 0.90, 8, false},
    {11, 0.55, 0.70, 10, true},
};

}  // namespace

// SHORT RST_N PULSE IN THE LONG WINDOW OF CAL
// Boots on ideal interpolators at 77.3 MHz with QMAX 16. A first boot of
// 2^L samples is cut in CAL by a pulse of rst_n (within one clk cycle on
// odd seeds, as in recheck_reset_pulse, and of 1 to 3 cycles on even
// seeds) at a random point of its long window of 128 * 2^L tone cycles,
// whose start is taken as the first sweep result less 2^L tone cycles.
// The tone side runs the cut window on to its own end. After the release
// the new sample count, QMAX and no retries are written, IDLE and an empty
// STICKY are read, and CTRL.BOOT completes at edge 14 to 21. By seed:
// 1024 samples cut at 5 to 25 % of the window and 512 after, whose sweep
// starts while the old window still runs; 256 samples cut at 60 to 90 %
// and 256 after, whose old window ends in the new TONE; 2048 samples cut
// at 55 to 70 % and 1024 after, whose sweep starts while the old window
// still runs. The start of the new sweep is taken as for the old one, and
// a seed whose old window does not end on the planned side of it fails.
// The new boot must judge its own windows: TONE at least one short window
// long, TONE_SHORT within one of the ideal, TONE_LONG within one of the
// ideal of its own 128 * 2^L tone cycles, the long verdict in STICKY and
// the valid flags that the calibration reference gives for that count, and
// no TONE_RATIO or TONE_BAND from the cut window.
PMR_TEST(cal_reset_pulse) {
  std::mt19937_64 rng(args.seed);
  const CalCut &plan = kCalCuts[(args.seed + 2) % 3];
  BenchConfig config;
  config.seed = args.seed;
  config.tone_mhz = kToneMhz;
  CalEnv env(config, rng());
  Bench &b = env.bench;
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    env.bank.make_ideal(pi);
    env.start_index[pi] = int(rng() % 128);
  }
  bool within = args.seed % 2;
  pmr_set_watchdog(boot_bound(plan.old_log2) + boot_bound(plan.new_log2) +
                   10000);

  // first boot, up to its first sweep result
  b.power_on();
  env.ref.sample_log2 = plan.old_log2;
  env.ref.qmax = kQmaxLong;
  env.configure();
  env.start_boot(0);
  if (!env.wait_state(PMR_BOOT_CAL, kToneCheckCycles)) {
    b.error("first boot: CAL not reached");
    return int(b.errors());
  }
  uint64_t old_samples = uint64_t(1) << plan.old_log2;
  uint64_t old_length = 128 * old_samples;
  if (!b.run_until([&]() { return env.probe.result_count() > 0; },
                   boot_bound(plan.old_log2))) {
    b.error("first boot: no sweep result");
    return int(b.errors());
  }
  uint64_t old_start = b.tone_cycles - old_samples;
  uint64_t old_end = old_start + old_length;

  // cut
  std::uniform_real_distribution<double> where(plan.from, plan.to);
  double fraction = where(rng);
  uint64_t cut_tone = old_start + uint64_t(fraction * double(old_length));
  b.run_until([&]() { return b.tone_cycles >= cut_tone; },
              boot_bound(plan.old_log2));
  uint32_t status = b.apb_read(PMR_STATUS);
  if (PMR_STATUS_STATE(status) != PMR_BOOT_CAL) {
    b.error("first boot: STATUS 0x%08x at the cut, expected CAL", status);
    return int(b.errors());
  }
  uint64_t cut_at = b.tone_cycles;
  Pulse pulse = within ? pulse_within_cycle(env)
                       : pulse_of_cycles(b, 1 + unsigned(rng() % 3));
  uint64_t released = b.clk_cycles;
  uint64_t released_tone = b.tone_cycles;
  char when[96];
  std::snprintf(when, sizeof when, "%d to %d samples",
                int(old_samples), 1 << plan.new_log2);
  b.info("%s: rst_n low for %.2f ns over %u rising clk edges at tone cycle "
         "%llu of the old long window (%.1f %%), %llu tone cycles before "
         "its end",
         when, pulse.width_ns, pulse.cycles,
         (unsigned long long)(cut_at - old_start),
         100.0 * double(cut_at - old_start) / double(old_length),
         (unsigned long long)(old_end - cut_at));
  if (within)
    b.info("%s: first rising tone edge %.2f ns after the fall", when,
           pulse.tone_gap_ns);

  // new boot
  env.ref.sample_log2 = plan.new_log2;
  for (int pi = 0; pi < PiBank::kPiNum; pi++) env.start_index[pi] = 0;
  b.apb_write(PMR_CAL_CFG, PMR_CAL_SAMPLE_LOG2(env.ref.sample_log2) |
                               PMR_CAL_MONO_TOL(env.ref.mono_tol));
  b.apb_write(PMR_RATIO_QMAX, PMR_RATIO_QMAX_F(env.ref.qmax) |
                                  PMR_RATIO_QMAX_SHORT_F(env.ref.qmax_short));
  b.apb_write(PMR_RETRY_CFG, PMR_RETRY_CFG_RESET & ~PMR_RETRY_MAX_MASK);
  check_idle(b, when, true);
  uint64_t edge = b.clk_cycles - released + 2 + rng() % 8;
  write_boot_at(env, when, released, edge);
  b.info("%s: BOOT written at edge %llu after the rise", when,
         (unsigned long long)edge);
  follow_tone(env, when);

  // which side of the new sweep start the old window ended on
  uint64_t new_samples = uint64_t(1) << plan.new_log2;
  if (!b.run_until([&]() { return env.probe.result_count() > 0; },
                   boot_bound(plan.new_log2))) {
    b.error("%s: no sweep result in the new boot", when);
    return int(b.errors());
  }
  uint64_t new_start = b.tone_cycles - new_samples;
  uint64_t new_end = new_start + 128 * new_samples;
  bool running = old_end > new_start;
  if (running)
    b.info("%s: the old long window was still running when the new sweep "
           "started, %llu tone cycles after the release, and ended about "
           "%llu tone cycles later, %s the new long window",
           when, (unsigned long long)(new_start - released_tone),
           (unsigned long long)(old_end - new_start),
           old_end < new_end ? "inside" : "after");
  else
    b.info("%s: the old long window had ended about %llu tone cycles "
           "before the new sweep started, %llu tone cycles after the "
           "release",
           when, (unsigned long long)(new_start - old_end),
           (unsigned long long)(new_start - released_tone));
  if (running != plan.running)
    b.error("%s: the old long window %s the start of the new sweep, the "
            "seed is meant for one that %s",
            when, running ? "outlasted" : "ended before",
            plan.running ? "outlasts it" : "ends before it");

  check_new_boot(env, when, boot_bound(plan.new_log2));
  return int(b.errors());
}
