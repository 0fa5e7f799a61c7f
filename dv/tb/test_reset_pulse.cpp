#include <algorithm>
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
const uint64_t kCutFirst = 2000;    // cut of the short window, cycles into TONE
const uint64_t kCutSpread = 8000;
const double kPulseShortNs = 1.0;
const double kPulseLongNs = 6.0;
const double kToneGapNs = 11.7;     // fall of rst_n to the next rising tone edge
const double kMarginNs = 0.05;      // kept from the edges around the fall
const uint64_t kPlaceLimit = 64;    // clk periods searched for a fitting phase
const uint64_t kFirstEdge = 4;      // first access cycle after a release
const uint64_t kLateFirst = 11;
const uint64_t kLateSpread = 4;
const unsigned kQmaxShortLong = 511;
const double kCountSlack = 1.0;
// Bound of the wait after a reset when no check of the cut window runs:
// three toggles of 8 tone cycles, two synchronizers and the 31-cycle guard
// of the request. The figure is our own.
const int64_t kResetWait = 64;
// A check of QMAX_SHORT orders is taken to end within this many cycles
// more, which covers the crossings of request and verdict and the STATUS
// poll. The figure is our own.
const int64_t kToneOverhead = 64;

// A pulse of rst_n that no rising clk edge sees
struct Pulse {
  double fall_ps = 0.0;
  double width_ns = 0.0;
  double gap_ns = 0.0;      // fall to the first rising tone edge after it
  double after_clk_ns = 0.0;  // rising clk edge before the fall to the fall
  uint64_t periods = 0;     // clk periods passed before one fitted
  uint64_t released = 0;    // clk_cycles at the rise
};

// Sets up a pulse of 1 to 6 ns between two rising clk edges whose fall lies
// 11.7 ns or more ahead of the next rising tone edge, and steps to the fall.
// The tone period is longer than the clk period, so a clk period may hold
// no fitting fall. The search then goes on in the next one. Returns false
// when none fits within kPlaceLimit periods.
bool start_pulse(Bench &b, std::mt19937_64 &rng, Pulse &pulse) {
  std::uniform_real_distribution<double> widths(kPulseShortNs, kPulseLongNs);
  pulse.width_ns = widths(rng);
  double width = pulse.width_ns * 1000.0;
  double margin = kMarginNs * 1000.0;
  double tone_period = 1.0e6 / b.cfg.tone_mhz;
  double reach = tone_period - kToneGapNs * 1000.0;

  for (pulse.periods = 0; pulse.periods < kPlaceLimit; pulse.periods++) {
    b.run_clk(1);
    double edge = b.now_ps;
    double latest = b.next_clk_rise() - margin - width;

    // falls just after one of the two rising tone edges around this period
    double rises[2] = {b.next_tone_rise() - tone_period, b.next_tone_rise()};
    double low[2], high[2], room = 0.0;
    for (int i = 0; i < 2; i++) {
      low[i] = std::max(rises[i], edge) + margin;
      high[i] = std::min(rises[i] + reach, latest);
      room += std::max(0.0, high[i] - low[i]);
    }
    if (room <= 0.0) continue;

    double pick = std::uniform_real_distribution<double>(0.0, room)(rng);
    int i = 0;
    double span0 = std::max(0.0, high[0] - low[0]);
    if (pick >= span0) {
      i = 1;
      pick -= span0;
    }
    pulse.fall_ps = low[i] + pick;
    pulse.gap_ns = (rises[i] + tone_period - pulse.fall_ps) / 1000.0;
    pulse.after_clk_ns = (pulse.fall_ps - edge) / 1000.0;
    b.at_time(pulse.fall_ps, [&b]() { b.set_rst_n(false); });
    b.at_time(pulse.fall_ps + width, [&b, &pulse]() {
      b.set_rst_n(true);
      pulse.released = b.clk_cycles;
    });
    while (b.top->rst_n) b.step();
    return true;
  }
  b.error("no fall of rst_n %.2f ns or more ahead of a rising tone edge in "
          "%llu clk periods",
          kToneGapNs, (unsigned long long)kPlaceLimit);
  return false;
}

// The first short window after the reset is requested once the tone has
// toggled its activity three times and a check of the cut window has
// ended, and TONE then lasts the boot's own window and its check.
void check_tone_time(CalEnv &env, const char *when, const FirstBoot &times,
                     unsigned qmax_short) {
  Bench &b = env.bench;
  if (!times.left) return;
  double ideal = short_ideal(b);
  int64_t check = int64_t(qmax_short) + kToneOverhead;
  double low = ideal + double(qmax_short) - kCountSlack;
  double high = double(std::max(kResetWait, check) + check) + ideal +
                kCountSlack;
  if (double(times.left) < low || double(times.left) > high)
    b.error("%s: TONE left at edge %llu after the release, expected %.0f to "
            "%.0f for the wait after the reset and a window of %.2f cycles",
            when, (unsigned long long)times.left, low, high, ideal);
}

void check_done_count(CalEnv &env, const char *when) {
  Bench &b = env.bench;
  uint32_t count = b.apb_read(PMR_TONE_SHORT);
  double ideal = short_ideal(b);
  if (std::fabs(double(count) - ideal) > kCountSlack)
    b.error("%s: TONE_SHORT %u in DONE, ideal %.2f", when, count, ideal);
}

void report_pulse(Bench &b, const char *when, const Pulse &pulse,
                  uint64_t cut) {
  b.info("%s: rst_n low for %.2f ns, %.2f ns after a rising clk edge, first "
         "rising tone edge %.2f ns after the fall (%.3f tone periods), %llu "
         "clk periods searched, %llu cycles into TONE",
         when, pulse.width_ns, pulse.after_clk_ns, pulse.gap_ns,
         pulse.gap_ns * b.cfg.tone_mhz / 1000.0,
         (unsigned long long)pulse.periods, (unsigned long long)cut);
}

void check_edge(Bench &b, const char *when, const char *what,
                uint64_t edge, uint64_t want) {
  if (edge != want)
    b.error("%s: %s write completed at edge %llu after the release, expected "
            "%llu",
            when, what, (unsigned long long)edge, (unsigned long long)want);
}

}  // namespace

// SHORT RST_N PULSE AT A LATE TONE PHASE
// A boot at the reset settings on the 77.3 MHz tone is cut 2,000 to 10,000
// cycles into TONE by a pulse of rst_n of 1 to 6 ns that no rising clk edge
// sees. The fall is placed 11.7 ns or more ahead of the next rising tone
// edge. Odd seeds begin the CTRL.BOOT write inside the pulse, so it
// completes at edge 4 after the rise and the boot runs at the reset
// settings. Even seeds begin a write of 128 samples inside the pulse, write
// QMAX 16 next and complete the BOOT write at edge 11 to 14. The new boot
// must judge its own window. TONE ends no sooner than the window and
// QMAX_SHORT cycles after the release, and no later than 64 cycles for the
// wait, the window and QMAX_SHORT + 64 cycles for the check. TONE_SHORT
// lies within one of the ideal as TONE ends and in DONE, and the boot
// matches the calibration reference with BOOT_DONE alone and all 13 tables
// valid. Printed: the pulse width, the time from the fall to the next
// rising tone edge and the edge of the BOOT write. Two pulses, each after a
// power-on, and one with --quick.
PMR_TEST(boot_reset_pulse) {
  std::mt19937_64 rng(args.seed);
  BenchConfig config;
  config.seed = args.seed;
  config.tone_mhz = kToneMhz;
  CalEnv env(config, rng());
  Bench &b = env.bench;
  for (int pi = 0; pi < PiBank::kPiNum; pi++) env.bank.make_ideal(pi);
  bool late = args.seed % 2 == 0;
  if (late) {
    env.ref.sample_log2 = kShortCalLog2;
    env.ref.qmax = kQmaxLong;
  }
  int trials = args.quick ? 1 : 2;
  uint64_t boot = late ? kShortCalBoot : kResetCalBoot;
  pmr_set_watchdog(uint64_t(trials) *
                   (kCutFirst + kCutSpread + 2 * kToneCheckCycles + boot));
  b.info("tone %.1f MHz, ideal short count %.2f", config.tone_mhz,
         short_ideal(b));

  for (int trial = 0; trial < trials; trial++) {
    char when[32];
    std::snprintf(when, sizeof when, "pulse %d", trial + 1);
    uint64_t cut = kCutFirst + rng() % (kCutSpread + 1);
    uint64_t edge = late ? kLateFirst + rng() % kLateSpread : kFirstEdge;
    if (!boot_into_tone(env, when, cut)) break;

    // the probe takes the counts of the new boot only
    Pulse pulse;
    if (!start_pulse(b, rng, pulse)) break;
    env.probe.clear();
    env.cal_end_seen = false;
    report_pulse(b, when, pulse, cut);

    // new boot
    FirstBoot times;
    if (late) {
      b.apb_write(PMR_CAL_CFG, PMR_CAL_SAMPLE_LOG2(env.ref.sample_log2) |
                                   PMR_CAL_MONO_TOL(env.ref.mono_tol));
      check_edge(b, when, "CAL_CFG", b.clk_cycles - pulse.released,
                 kFirstEdge);
      b.apb_write(PMR_RATIO_QMAX, PMR_RATIO_QMAX_F(env.ref.qmax) |
                                      PMR_RATIO_QMAX_SHORT_F(env.ref.qmax_short));
      check_edge(b, when, "RATIO_QMAX", b.clk_cycles - pulse.released,
                 kFirstEdge + 2);
      uint64_t setup = pulse.released + edge - 2;
      if (b.clk_cycles < setup) b.run_clk(setup - b.clk_cycles);
    }
    b.apb_write(PMR_CTRL, PMR_CTRL_BOOT);
    env.boot_tone_start = b.tone_cycles;
    times.write = b.clk_cycles - pulse.released;
    check_edge(b, when, "BOOT", times.write, edge);
    watch_tone(env, when, pulse.released, kCountSlack, times);
    check_tone_time(env, when, times, env.ref.qmax_short);
    if (check_reset_boot(env, when, times)) check_done_count(env, when);
  }
  return int(b.errors());
}

// CHECK OF A CUT WINDOW OUTLASTING THE WAIT AFTER A RESET
// As boot_reset_pulse, but the access begun inside the pulse sets
// QMAX_SHORT to 511, with QMAX at its reset value, and completes at edge 4.
// CTRL.BOOT follows in the next access. The check of the cut window then
// runs far longer than the wait for the tone's activity edges after the
// reset, so the new boot may request its window only once that check has
// ended. TONE ends no sooner than the window and 511 cycles after the
// release, and no later than the window and twice 575 cycles for the check
// of the cut window and its own. At 511 orders the short ratio check rejects every
// count within one of the 77.3 MHz ideal, so the boot must raise
// TONE_RATIO from its own window and nothing else: no TONE_BAND, no sweep,
// no valid table, BOOT_DONE. TONE_SHORT lies within one of the ideal as
// TONE ends and in DONE. Three pulses, and one with --quick.
PMR_TEST(boot_reset_qmax) {
  std::mt19937_64 rng(args.seed);
  BenchConfig config;
  config.seed = args.seed;
  config.tone_mhz = kToneMhz;
  CalEnv env(config, rng());
  Bench &b = env.bench;
  for (int pi = 0; pi < PiBank::kPiNum; pi++) env.bank.make_ideal(pi);
  env.ref.qmax_short = kQmaxShortLong;
  int trials = args.quick ? 1 : 3;
  pmr_set_watchdog(uint64_t(trials) *
                   (kCutFirst + kCutSpread + 2 * kToneCheckCycles +
                    kShortCalBoot));

  // the verdict of the tone must not hang on the last count
  double ideal = short_ideal(b);
  uint32_t lowest = uint32_t(std::ceil(ideal - kCountSlack));
  uint32_t highest = uint32_t(std::floor(ideal + kCountSlack));
  bool pass = calref::band_ok(lowest, env.ref) &&
              calref::short_ratio_ok(lowest, env.ref);
  for (uint32_t count = lowest + 1; count <= highest; count++)
    if ((calref::band_ok(count, env.ref) &&
         calref::short_ratio_ok(count, env.ref)) != pass)
      b.error("tone %.1f MHz: counts %u and %u get different short verdicts "
              "at QMAX_SHORT %u",
              config.tone_mhz, lowest, count, kQmaxShortLong);
  b.info("tone %.1f MHz, ideal short count %.2f, short check %s at "
         "QMAX_SHORT %u (order %d for %u)",
         config.tone_mhz, ideal, pass ? "passes" : "rejects", kQmaxShortLong,
         calref::ratio_reject_order(std::lround(ideal), calref::kShortLog2,
                                    kQmaxShortLong, env.ref.ratio_limit),
         uint32_t(std::lround(ideal)));

  for (int trial = 0; trial < trials; trial++) {
    char when[32];
    std::snprintf(when, sizeof when, "pulse %d", trial + 1);
    uint64_t cut = kCutFirst + rng() % (kCutSpread + 1);
    if (!boot_into_tone(env, when, cut)) break;

    // the probe takes the counts of the new boot only
    Pulse pulse;
    if (!start_pulse(b, rng, pulse)) break;
    env.probe.clear();
    env.cal_end_seen = false;
    report_pulse(b, when, pulse, cut);

    // QMAX_SHORT, then the new boot
    b.apb_write(PMR_RATIO_QMAX, PMR_RATIO_QMAX_F(env.ref.qmax) |
                                    PMR_RATIO_QMAX_SHORT_F(env.ref.qmax_short));
    check_edge(b, when, "RATIO_QMAX", b.clk_cycles - pulse.released,
               kFirstEdge);
    b.apb_write(PMR_CTRL, PMR_CTRL_BOOT);
    env.boot_tone_start = b.tone_cycles;
    FirstBoot times;
    times.write = b.clk_cycles - pulse.released;
    check_edge(b, when, "BOOT", times.write, kFirstEdge + 2);
    watch_tone(env, when, pulse.released, kCountSlack, times);
    check_tone_time(env, when, times, env.ref.qmax_short);
    if (check_reset_boot(env, when, times)) check_done_count(env, when);
  }
  return int(b.errors());
}
