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

const int kCalLog2 = 7;
const uint64_t kBootCycles = 400000;     // one boot of 128 samples
const uint64_t kCheckCycles = 300000;    // one tone check with its retries
const uint64_t kPastWait = 2048;         // BOOT write after a release
const uint64_t kStartCycles = 32;        // BOOT write to the check state
const uint64_t kExpirySlack = 12;
const uint32_t kQmaxShortTop = 511;
const int64_t kRetryWait = 512;
const int64_t kWaitSlack = 24;
// Bound of the wait for the tone's activity edges after a reset: three
// toggles of 8 tone cycles at 42 MHz, two synchronizers and the 31-cycle
// guard of the request. The figure is our own.
const int64_t kResetWait = 64;
// expiry to the start of the check of the dropped window, and that check's
// own 8 orders at QMAX_SHORT 8
const int64_t kReportLead = 16;
const uint32_t kRetryMargin = 128;       // retry budget over a clean check
const double kOwnCount = 1.0;
const uint64_t kLostSlack = 24;
const uint64_t kLostClear = 4000;
const uint64_t kQuietCycles = 4000;

// BOOT write to the end of one tone check
struct CheckTimes {
  uint64_t write = 0;    // the BOOT write completed
  uint64_t expiry = 0;   // first poll finding WDOG_STATUS bit 1, 0 if none
  uint64_t left = 0;     // first poll past the check state, 0 if none
  uint32_t state = 0;    // STATE at that poll
  uint32_t count = 0;    // TONE_SHORT read right after it

  int64_t lasted() const { return int64_t(left) - int64_t(write); }
};

// init_done at every clk edge while armed
struct InitWatch : Agent {
  bool armed = false;
  uint64_t low_at = 0;

  void arm() {
    armed = true;
    low_at = 0;
  }
  void clk_after_edge(Bench &b) override {
    if (armed && !low_at && !b.top->init_done) low_at = b.clk_cycles;
  }
};

void write_settings(CalEnv &env, uint32_t qmax_short, unsigned retries) {
  env.ref.qmax_short = int(qmax_short);
  env.configure();
  env.bench.apb_write(PMR_RETRY_CFG,
                      (PMR_RETRY_CFG_RESET & ~PMR_RETRY_MAX_MASK) |
                          PMR_RETRY_MAX(retries));
}

void ideal_models(CalEnv &env, std::mt19937_64 &rng) {
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    env.bank.make_ideal(pi);
    env.start_index[pi] = int(rng() % 128);
  }
}

// Writes CTRL.BOOT and polls STATUS back to back until the check state
// (TONE or RECHECK) has been seen and left. Until an expiry shows,
// WDOG_STATUS is read in every poll. On the expiry WDOG1 is set to
// next_budget, which the retry loads at its request, and WDOG_STATUS is
// cleared, so that an expiry of the retry shows by itself.
CheckTimes run_check(CalEnv &env, const char *when, uint32_t check_state,
                     uint32_t next_budget) {
  Bench &b = env.bench;
  CheckTimes times;
  env.probe.clear();
  env.cal_end_seen = false;
  b.apb_write(PMR_CTRL, PMR_CTRL_BOOT);
  env.boot_tone_start = b.tone_cycles;
  times.write = b.clk_cycles;
  bool seen = false;
  while (b.clk_cycles < times.write + kCheckCycles) {
    uint32_t state = PMR_STATUS_STATE(b.apb_read(PMR_STATUS));
    if (state == check_state) {
      seen = true;
    } else if (seen) {
      times.left = b.clk_cycles;
      times.state = state;
      times.count = b.apb_read(PMR_TONE_SHORT);
      break;
    } else if (b.clk_cycles > times.write + kStartCycles) {
      b.error("%s: STATE %u %llu cycles after the BOOT write, expected %u",
              when, state, (unsigned long long)(b.clk_cycles - times.write),
              check_state);
      return times;
    }
    if (!times.expiry &&
        (b.apb_read(PMR_WDOG_STATUS) & PMR_WDOG_BIT(PMR_WDOG_TONE))) {
      times.expiry = b.clk_cycles;
      b.apb_write(PMR_WDOG(PMR_WDOG_TONE), next_budget);
      b.apb_write(PMR_WDOG_STATUS, PMR_WDOG_STATUS_MASK);
    }
  }
  if (!times.left)
    b.error("%s: still in STATE %u %llu cycles after the BOOT write", when,
            check_state, (unsigned long long)kCheckCycles);
  return times;
}

// sticky bit of the verdict on a short count; a band failure leaves the
// ratio verdict open
void check_verdict(Bench &b, const char *when, uint32_t count,
                   const calref::Config &cfg, uint32_t sticky) {
  bool band = calref::band_ok(count, cfg);
  bool ratio = calref::short_ratio_ok(count, cfg);
  bool band_seen = sticky & PMR_STK_TONE_BAND;
  bool ratio_seen = sticky & PMR_STK_TONE_RATIO;
  if (band_seen != !band || (band && ratio_seen != !ratio))
    b.error("%s: STICKY 0x%04x, a short count of %u at QMAX_SHORT %d gives "
            "band %s, ratio %s",
            when, sticky, count, cfg.qmax_short, band ? "ok" : "fail",
            ratio ? "ok" : "fail");
}

void check_own_count(Bench &b, const char *when, uint32_t count) {
  double ideal = short_ideal(b);
  if (std::fabs(double(count) - ideal) > kOwnCount)
    b.error("%s: TONE_SHORT %u as the check ended, ideal %.2f", when, count,
            ideal);
}

// rst_n while no window runs, then the settings, with the BOOT write due
// kPastWait cycles after the release
void reset_idle(CalEnv &env, uint32_t qmax_short, unsigned retries) {
  Bench &b = env.bench;
  b.set_rst_n(false);
  b.run_clk(4);
  b.set_rst_n(true);
  uint64_t released = b.clk_cycles;
  write_settings(env, qmax_short, retries);
  b.run_clk(released + kPastWait - b.clk_cycles);
}

// what a refused recalibration must leave as it was
struct Kept {
  uint32_t valid = 0;
  int code[PiBank::kPiNum];
  uint64_t strobes[PiBank::kPiNum];
};

Kept keep(CalEnv &env) {
  Kept kept;
  kept.valid = env.bench.apb_read(PMR_TABLE_VALID);
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    kept.code[pi] = env.bank.taken_code(pi);
    kept.strobes[pi] = env.bank.strobes(pi);
  }
  return kept;
}

void check_kept(CalEnv &env, const char *when, const Kept &before,
                const InitWatch &watch) {
  Bench &b = env.bench;
  Kept after = keep(env);
  uint32_t status = b.apb_read(PMR_STATUS);
  if (PMR_STATUS_STATE(status) != PMR_BOOT_DONE ||
      (status & (PMR_STATUS_BUSY | PMR_STATUS_TONE_OK)) ||
      !(status & PMR_STATUS_INIT_DONE))
    b.error("%s: STATUS 0x%08x, expected DONE with init_done, no BUSY and no "
            "TONE_OK",
            when, status);
  if (watch.low_at)
    b.error("%s: init_done low at cycle %llu", when,
            (unsigned long long)watch.low_at);
  if (after.valid != before.valid)
    b.error("%s: TABLE_VALID 0x%04x, 0x%04x before", when, after.valid,
            before.valid);
  for (int pi = 0; pi < PiBank::kPiNum; pi++)
    if (after.code[pi] != before.code[pi] ||
        after.strobes[pi] != before.strobes[pi])
      b.error("%s: interpolator %d on code %d after %llu strobes, code %d "
              "after %llu before",
              when, pi, after.code[pi], (unsigned long long)after.strobes[pi],
              before.code[pi], (unsigned long long)before.strobes[pi]);
}

}  // namespace

// TONE RETRY AT QMAX_SHORT 511
// At QMAX_SHORT 511 the check of a short count runs over 500 cycles, so the
// check of a dropped window can outlast the wait of about 512 cycles after
// a watchdog 1 expiry. Odd seeds
// write every BOOT in IDLE, 2,048 cycles after a pulse of rst_n, and even
// seeds in DONE after a boot of 128 samples with all 13 tables valid, so
// that the check runs in RECHECK. A clean check at QMAX_SHORT 8 and one at
// 511 give T8 and T511, from the BOOT write to the first poll past the
// check state. Each trial (two, one with --quick) then sets WDOG1 to 10,000
// to 40,000 cycles, below the band, and RETRY_MAX to 1 or 2 by seed. When
// the expiry shows, WDOG1 is set to T511 + 128, which covers the retry from
// its request to its verdict but not the wait before it, and WDOG_STATUS is
// cleared. No count passes the ratio check at 511 orders, so the 77.3 MHz
// tone is rejected on its ratio and a report of the dropped window would
// show as a band failure. Checked: the expiry within 12 cycles of the
// budget, TONE_SHORT within one of the ideal as the check ends, the verdict
// that the reference gives for that count at 511, RETRY, no second expiry,
// and the retry's verdict W cycles later than T511 plus the budget, with
// 488 <= W <= max(512, T511 - T8 + 16) + 24. A boot must then match the
// calibration reference. A refused recalibration must leave the state,
// init_done, the valid flags and the codes as they were.
PMR_TEST(tone_retry_qmax) {
  std::mt19937_64 rng(args.seed);
  BenchConfig config;
  config.seed = args.seed;
  config.tone_mhz = kToneMhz;
  InitWatch watch;
  CalEnv env(config, rng());
  Bench &b = env.bench;
  b.add_agent(&watch);
  env.ref.sample_log2 = kCalLog2;
  env.ref.qmax = kQmaxLong;
  ideal_models(env, rng);
  bool recheck = args.seed % 2 == 0;
  unsigned retries = 1 + unsigned((args.seed / 2) % 2);
  int trials = args.quick ? 1 : 2;
  uint32_t check_state = recheck ? PMR_BOOT_RECHECK : PMR_BOOT_TONE;
  pmr_set_watchdog(uint64_t(trials + 3) * kBootCycles);

  calref::Config top = env.ref;
  top.qmax_short = kQmaxShortTop;
  double ideal = short_ideal(b);
  b.info("%s, RETRY_MAX %u, ideal short count %.2f rejected at order %d of "
         "%u",
         recheck ? "recalibrations" : "boots from IDLE", retries, ideal,
         calref::ratio_reject_order(uint64_t(std::lround(ideal)),
                                    calref::kShortLog2, kQmaxShortTop,
                                    top.ratio_limit),
         kQmaxShortTop);

  BootExpect expect;
  b.power_on();
  write_settings(env, calref::Config().qmax_short, retries);
  b.run_clk(kPastWait);
  if (recheck) {
    env.start_boot(0);
    env.wait_done(kBootCycles);
    BootOutcome out;
    env.check_boot(expect, out);
    if (out.valid != PMR_PI_MASK)
      b.error("first boot: TABLE_VALID 0x%04x", out.valid);
  }

  // clean check at QMAX_SHORT 8
  b.apb_write(PMR_STICKY, PMR_STK_ALL);
  CheckTimes clean8 = run_check(env, "QMAX_SHORT 8", check_state,
                                PMR_WDOG_RESET(PMR_WDOG_TONE));
  env.wait_done(kBootCycles);
  BootOutcome out8;
  env.check_boot(expect, out8);
  if (out8.valid != PMR_PI_MASK)
    b.error("QMAX_SHORT 8: TABLE_VALID 0x%04x", out8.valid);
  if (!clean8.left) return int(b.errors());
  if (clean8.expiry) b.error("QMAX_SHORT 8: expiry at the reset budget");

  // clean check at QMAX_SHORT 511
  if (recheck)
    write_settings(env, kQmaxShortTop, retries);
  else
    reset_idle(env, kQmaxShortTop, retries);
  Kept kept = keep(env);
  b.apb_write(PMR_STICKY, PMR_STK_ALL);
  watch.arm();
  CheckTimes clean = run_check(env, "QMAX_SHORT 511", check_state,
                               PMR_WDOG_RESET(PMR_WDOG_TONE));
  if (!clean.left) return int(b.errors());
  if (clean.expiry) b.error("QMAX_SHORT 511: expiry at the reset budget");
  check_own_count(b, "QMAX_SHORT 511", clean.count);
  uint32_t sticky = b.apb_read(PMR_STICKY);
  check_verdict(b, "QMAX_SHORT 511", clean.count, top, sticky);
  if (recheck) {
    if (!(sticky & PMR_STK_RECAL_REFUSED))
      b.error("QMAX_SHORT 511: STICKY 0x%04x, no RECAL_REFUSED", sticky);
    check_kept(env, "QMAX_SHORT 511", kept, watch);
  } else {
    env.wait_done(kBootCycles);
    BootOutcome out;
    env.check_boot(expect, out);
  }
  watch.armed = false;

  int64_t check_extra = clean.lasted() - clean8.lasted();
  int64_t wait_low = kRetryWait - kWaitSlack;
  int64_t wait_high =
      std::max(kRetryWait, check_extra + kReportLead) + kWaitSlack;
  uint32_t retry_budget = uint32_t(clean.lasted()) + kRetryMargin;
  b.info("T8 %lld, T511 %lld cycles, so the check at 511 takes %lld more; "
         "wait after the expiry %lld to %lld, retry budget %u",
         (long long)clean8.lasted(), (long long)clean.lasted(),
         (long long)check_extra, (long long)wait_low, (long long)wait_high,
         retry_budget);

  for (int trial = 0; trial < trials; trial++) {
    uint32_t budget = 10000 + uint32_t(rng() % 30001);
    char when[64];
    std::snprintf(when, sizeof when, "budget %u", budget);
    if (!recheck) reset_idle(env, kQmaxShortTop, retries);
    kept = keep(env);
    b.apb_write(PMR_WDOG(PMR_WDOG_TONE), budget);
    b.apb_write(PMR_WDOG_STATUS, PMR_WDOG_STATUS_MASK);
    b.apb_write(PMR_STICKY, PMR_STK_ALL);
    watch.arm();
    CheckTimes run = run_check(env, when, check_state, retry_budget);
    if (!run.left) continue;
    check_own_count(b, when, run.count);
    sticky = b.apb_read(PMR_STICKY);
    uint32_t wdog = b.apb_read(PMR_WDOG_STATUS);
    check_verdict(b, when, run.count, top, sticky);

    if (!run.expiry) {
      b.error("%s: no expiry in WDOG_STATUS", when);
      continue;
    }
    uint64_t end = run.write + budget;
    if (run.expiry < end || run.expiry > end + kExpirySlack)
      b.error("%s: expiry seen at cycle %llu, expected %u to %llu", when,
              (unsigned long long)(run.expiry - run.write), budget,
              (unsigned long long)(budget + kExpirySlack));
    if (wdog)
      b.error("%s: WDOG_STATUS 0x%02x after the retry, whose budget of %u "
              "covers its window and check",
              when, wdog, retry_budget);
    uint32_t want = PMR_STK_RETRY | PMR_STK_WDOG;
    if (recheck) want |= PMR_STK_RECAL_REFUSED;
    if ((sticky & want) != want || (sticky & PMR_STK_FALLBACK))
      b.error("%s: STICKY 0x%04x, expected 0x%04x set and no FALLBACK", when,
              sticky, want);

    int64_t wait = run.lasted() - int64_t(budget) - clean.lasted();
    b.info("%s: expiry seen at %llu, check left at %lld, TONE_SHORT %u, "
           "STICKY 0x%04x, wait %lld",
           when, (unsigned long long)(run.expiry - run.write),
           (long long)run.lasted(), run.count, sticky, (long long)wait);
    if (wait < wait_low || wait > wait_high)
      b.error("%s: retry verdict %lld cycles later than T511 plus the "
              "budget, expected %lld to %lld",
              when, (long long)wait, (long long)wait_low,
              (long long)wait_high);

    if (recheck) {
      check_kept(env, when, kept, watch);
    } else {
      env.wait_done(kBootCycles);
      BootOutcome out;
      env.check_boot(expect, out);
    }
    watch.armed = false;
    b.apb_write(PMR_WDOG(PMR_WDOG_TONE), PMR_WDOG_RESET(PMR_WDOG_TONE));
  }
  return int(b.errors());
}

// TONE CHECK OF THE FIRST BOOT AFTER A RESET
// Odd seeds use the 77.3 MHz tone and even seeds 42 MHz, which fails the
// reset band. A boot of 128 samples written 2,048 cycles after power-on,
// past the wait, gives T_late, from the BOOT write to the first poll past
// TONE, and a recalibration in DONE gives T_recheck to the first poll past
// RECHECK. Then rst_n is pulsed for 3 to 6 cycles in DONE, where no window
// runs, and CTRL.BOOT is written at edge 4. The first short request after a
// reset waits for three edges of the tone's activity toggle and no longer,
// so TONE of that boot must last T_late to T_late + 64. The pulse and boot
// are run twice (once with --quick), and both must agree within 8 cycles. T_recheck must lie within 24 of T_late. Every
// TONE_SHORT read as the check ends lies within one of the ideal, and every
// boot matches the calibration reference, the reset settings after a
// pulse. With --quick the boot after the pulse is not run to DONE.
PMR_TEST(tone_reset_wait) {
  std::mt19937_64 rng(args.seed);
  BenchConfig config;
  config.seed = args.seed;
  config.tone_mhz = args.seed % 2 ? kToneMhz : kLowToneMhz;
  CalEnv env(config, rng());
  Bench &b = env.bench;
  env.ref.sample_log2 = kCalLog2;
  env.ref.qmax = kQmaxLong;
  ideal_models(env, rng);
  int rounds = args.quick ? 1 : 2;
  pmr_set_watchdog(3 * kBootCycles +
                   uint64_t(rounds) * (kResetCalBoot + kCheckCycles));
  unsigned pulse = 3 + unsigned(rng() % 4);
  b.info("tone %.1f MHz, ideal short count %.2f, rst_n pulse of %u cycles",
         config.tone_mhz, short_ideal(b), pulse);

  // boot past the wait, then a recalibration
  BootExpect expect;
  b.power_on();
  env.configure();
  b.run_clk(kPastWait);
  CheckTimes late = run_check(env, "late boot", PMR_BOOT_TONE,
                              PMR_WDOG_RESET(PMR_WDOG_TONE));
  if (!late.left) return int(b.errors());
  check_own_count(b, "late boot", late.count);
  env.wait_done(kBootCycles);
  BootOutcome out;
  env.check_boot(expect, out);
  CheckTimes again = run_check(env, "recalibration", PMR_BOOT_RECHECK,
                               PMR_WDOG_RESET(PMR_WDOG_TONE));
  if (!again.left) return int(b.errors());
  check_own_count(b, "recalibration", again.count);
  env.wait_done(kBootCycles);
  env.check_boot(expect, out);
  b.info("T_late %lld, T_recheck %lld cycles", (long long)late.lasted(),
         (long long)again.lasted());
  if (std::llabs(again.lasted() - late.lasted()) > kWaitSlack)
    b.error("RECHECK lasted %lld cycles, TONE of a boot past the wait "
            "%lld",
            (long long)again.lasted(), (long long)late.lasted());

  // BOOT at edge 4 after each pulse, at the reset settings
  env.ref = calref::Config();
  for (int pi = 0; pi < PiBank::kPiNum; pi++) env.start_index[pi] = 0;
  int64_t first = 0;
  for (int round = 0; round < rounds; round++) {
    char when[64];
    std::snprintf(when, sizeof when, "pulse %d", round + 1);
    b.set_rst_n(false);
    b.run_clk(pulse);
    FirstBoot times =
        boot_at_release(env, when, [&]() { b.set_rst_n(true); }, 0);
    if (!times.left) break;
    check_own_count(b, when, times.count);
    int64_t lasted = int64_t(times.left) - int64_t(times.write);
    int64_t extra = lasted - late.lasted();
    b.info("%s: TONE lasted %lld cycles, %lld more than T_late", when,
           (long long)lasted, (long long)extra);
    if (extra < 0 || extra > kResetWait)
      b.error("%s: TONE lasted %lld cycles from the BOOT write at edge 4, "
              "T_late %lld, expected 0 to %lld more",
              when, (long long)lasted, (long long)late.lasted(),
              (long long)kResetWait);
    if (round == 0) first = lasted;
    else if (std::llabs(lasted - first) > 8)
      b.error("%s: TONE lasted %lld cycles, %lld after the first pulse", when,
              (long long)lasted, (long long)first);
    if (args.quick) break;
    if (!env.wait_done(kResetCalBoot)) break;
    env.check_boot(expect, out);
    if (b.apb_read(PMR_WDOG_STATUS))
      b.error("%s: WDOG_STATUS 0x%02x", when, b.apb_read(PMR_WDOG_STATUS));
  }
  return int(b.errors());
}

// LOST TONE WHILE RECHECK WAITS FOR ITS RETRY
// A boot of 128 samples with all 13 tables valid, then two recalibrations
// whose first short window is dropped by WDOG1 at 10,000 to 30,000 cycles,
// with RETRY_MAX 1 or 2 by seed. On the expiry WDOG1 is set to 1, so that
// a further short window request would expire at once, and WDOG_STATUS is
// cleared. In the first the tone is taken away 40 to 200 cycles after the
// expiry seen, by stopping it on odd seeds and holding tone_rst_n low on
// even seeds, with LOST_LIMIT at 64. In the second LOST_LIMIT is 300 and
// the tone stops 100 cycles before the budget ends, so the tone side keeps
// its short gate high and the wait can never end by itself. Either way the
// tone is lost within LOST_LIMIT + 24 cycles, inside the wait of about 512
// cycles. Checked: the loss after the expiry, STATUS.TONE_LOST within
// LOST_LIMIT + 24 cycles of the stop, back in DONE before 488 cycles after
// the expiry, RECAL_REFUSED, TONE_LOST and WDOG with no band, ratio or
// table bit, no further expiry, init_done high in every cycle, and the
// valid flags and codes unchanged. The tone then returns and nothing may
// change for 4,000 cycles. A recalibration at the reset budget must then
// pass and match the calibration reference.
PMR_TEST(recheck_lost_wait) {
  std::mt19937_64 rng(args.seed);
  BenchConfig config;
  config.seed = args.seed;
  config.tone_mhz = kToneMhz;
  InitWatch watch;
  CalEnv env(config, rng());
  Bench &b = env.bench;
  b.add_agent(&watch);
  env.ref.sample_log2 = kCalLog2;
  env.ref.qmax = kQmaxLong;
  ideal_models(env, rng);
  unsigned retries = 1 + unsigned((args.seed / 2) % 2);
  bool tone_reset = args.seed % 2 == 0;
  pmr_set_watchdog(4 * kBootCycles);

  BootExpect expect;
  b.power_on();
  write_settings(env, calref::Config().qmax_short, retries);
  env.start_boot(0);
  env.wait_done(kBootCycles);
  BootOutcome out;
  env.check_boot(expect, out);
  if (out.valid != PMR_PI_MASK)
    b.error("first boot: TABLE_VALID 0x%04x", out.valid);

  for (int variant = 0; variant < 2; variant++) {
    bool in_window = variant == 1;
    uint32_t lost_limit = in_window ? 300 : PMR_LOST_LIMIT_RESET;
    uint32_t budget = 10000 + uint32_t(rng() % 20001);
    uint64_t delay = 40 + rng() % 161;
    char when[96];
    std::snprintf(when, sizeof when, "%s, budget %u",
                  in_window ? "tone stopped in the window"
                  : tone_reset ? "tone_rst_n in the wait"
                               : "tone stopped in the wait",
                  budget);

    Kept kept = keep(env);
    b.apb_write(PMR_LOST_LIMIT, lost_limit);
    b.apb_write(PMR_WDOG(PMR_WDOG_TONE), budget);
    b.apb_write(PMR_WDOG_STATUS, PMR_WDOG_STATUS_MASK);
    b.apb_write(PMR_STICKY, PMR_STK_ALL);
    watch.arm();
    b.apb_write(PMR_CTRL, PMR_CTRL_BOOT);
    uint64_t write = b.clk_cycles;

    // expiry, with the tone stopped ahead of it in the window
    uint64_t stop = 0;
    if (in_window) {
      b.run_clk(write + budget - 100 - b.clk_cycles);
      b.tone_running = false;
      stop = b.clk_cycles;
    }
    uint64_t expiry = 0;
    while (!expiry && b.clk_cycles < write + budget + 1000)
      if (b.apb_read(PMR_WDOG_STATUS) & PMR_WDOG_BIT(PMR_WDOG_TONE))
        expiry = b.clk_cycles;
    if (!expiry) {
      b.error("%s: no expiry by cycle %llu", when,
              (unsigned long long)(b.clk_cycles - write));
      break;
    }
    b.apb_write(PMR_WDOG(PMR_WDOG_TONE), 1);
    b.apb_write(PMR_WDOG_STATUS, PMR_WDOG_STATUS_MASK);
    if (!in_window) {
      b.run_clk(expiry + delay - b.clk_cycles);
      if (tone_reset)
        b.set_tone_rst_n(false);
      else
        b.tone_running = false;
      stop = b.clk_cycles;
    }

    // refusal
    uint64_t lost = 0, done = 0;
    uint32_t status = 0;
    while (!done && b.clk_cycles < expiry + kQuietCycles) {
      status = b.apb_read(PMR_STATUS);
      if (!lost && (status & PMR_STATUS_TONE_LOST)) lost = b.clk_cycles;
      if (PMR_STATUS_STATE(status) != PMR_BOOT_RECHECK) done = b.clk_cycles;
    }
    b.info("%s: expiry seen at %llu, tone taken away at %llu, TONE_LOST at "
           "%llu, STATE %u at %llu, cycles from the BOOT write",
           when, (unsigned long long)(expiry - write),
           (unsigned long long)(stop - write),
           (unsigned long long)(lost ? lost - write : 0),
           PMR_STATUS_STATE(status),
           (unsigned long long)(done ? done - write : 0));
    if (!done)
      b.error("%s: still in RECHECK %llu cycles after the expiry", when,
              (unsigned long long)kQuietCycles);
    else if (done > expiry + uint64_t(kRetryWait - kWaitSlack))
      b.error("%s: RECHECK left %llu cycles after the expiry, the tone lost "
              "at %llu inside the wait",
              when, (unsigned long long)(done - expiry),
              (unsigned long long)(lost ? lost - expiry : 0));
    if (!lost || lost > stop + lost_limit + kLostSlack + 4)
      b.error("%s: STATUS.TONE_LOST at %llu cycles after the stop, "
              "LOST_LIMIT %u",
              when, (unsigned long long)(lost ? lost - stop : 0), lost_limit);
    if (lost && lost < expiry)
      b.error("%s: tone lost %llu cycles before the expiry seen, not in the "
              "wait",
              when, (unsigned long long)(expiry - lost));
    uint32_t sticky = b.apb_read(PMR_STICKY);
    uint32_t want =
        PMR_STK_RECAL_REFUSED | PMR_STK_TONE_LOST | PMR_STK_WDOG;
    uint32_t never = PMR_STK_TONE_BAND | PMR_STK_TONE_RATIO |
                     PMR_STK_TABLE_FAIL | PMR_STK_FALLBACK;
    if ((sticky & want) != want || (sticky & never))
      b.error("%s: STICKY 0x%04x, expected 0x%04x set and 0x%04x clear", when,
              sticky, want, never);

    // the tone back, and nothing more
    b.run_clk(64);
    if (tone_reset && !in_window)
      b.set_tone_rst_n(true);
    else
      b.tone_running = true;
    uint64_t limit = b.clk_cycles + kLostClear;
    while ((b.apb_read(PMR_STATUS) & PMR_STATUS_TONE_LOST) &&
           b.clk_cycles < limit) {
    }
    b.run_clk(kQuietCycles);
    uint32_t wdog = b.apb_read(PMR_WDOG_STATUS);
    if (wdog)
      b.error("%s: WDOG_STATUS 0x%02x, a short window was requested after "
              "the expiry",
              when, wdog);
    check_kept(env, when, kept, watch);
    if (b.apb_read(PMR_STATUS) & PMR_STATUS_TONE_LOST)
      b.error("%s: STATUS.TONE_LOST still set %llu cycles after the tone "
              "returned",
              when, (unsigned long long)(kLostClear + kQuietCycles));
    watch.armed = false;
    b.apb_write(PMR_WDOG(PMR_WDOG_TONE), PMR_WDOG_RESET(PMR_WDOG_TONE));
    b.apb_write(PMR_LOST_LIMIT, PMR_LOST_LIMIT_RESET);
  }

  // recalibration with the tone back
  b.apb_write(PMR_STICKY, PMR_STK_ALL);
  env.start_boot(0);
  env.wait_done(kBootCycles);
  env.check_boot(expect, out);
  if (out.valid != PMR_PI_MASK)
    b.error("recalibration: TABLE_VALID 0x%04x", out.valid);
  return int(b.errors());
}
