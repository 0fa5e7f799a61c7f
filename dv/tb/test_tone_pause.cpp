#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <iterator>
#include <random>
#include <stdexcept>
#include <vector>

#include "../../sw/pmr_regs.h"
#include "Vpmr_top.h"
#include "cal_env.h"
#include "train_env.h"

namespace {

const uint64_t kShortBoot = 400000;    // bound on a boot of 128 samples
const uint64_t kRequestCycles = 5000;  // BOOT write to the short request
const uint64_t kLeadMax = 8;           // tone edges from a request to its gate
const uint64_t kPollCycles = 64;

// PAUSE
// A short window must fit in the budget, so the tone is above 83.3 MHz.
const uint32_t kPauseBudget = 63000;
const double kPauseLowMhz = 83.5;
const double kPauseHighMhz = 83.9;
// Under RETRY_MAX 1 a failed table would retry the sweep, which the
// reference does not model, so the boots count 128 samples as in
// tone_retry_wait.
const int kPauseLog2 = 7;
const uint32_t kPauseLostOdd = 64000;
const uint32_t kPauseLostEven = 65535;
const int kBackFrom = 505;
const int kBackTo = 515;
const int kQuickBacks[] = {505, 510, 513};
const uint64_t kRetryCycles = 2000;    // window of the retry to the end of TONE

// STOPPED TONE
const uint32_t kLostBudget = 20000;
const uint32_t kLostLimit = 65535;
const uint64_t kStopFrom = 1000;       // gate open to the stop
const uint64_t kStopSpread = 8000;
const uint64_t kStatePolls = 4096;
const uint64_t kLeaveCycles = 2000;    // the loss to the end of TONE or RECHECK

// MERGED LONG WINDOWS
const int kMergeLog2 = 10;
const uint64_t kMergeBoot = 800000;    // bound on a boot of 1,024 samples
const int kMergeGaps[] = {1, 0, 2, 3};
// A clk edge misses a low of one tone cycle with the odds (T_clk - T_tone)
// / T_clk, about 4 % from 83 to 84 MHz.
const double kMergeLowMhz = 80.0;
const double kMissLowMhz = 83.0;
const double kMergeHighMhz = 84.0;
const int kMergeTrials = 120;
const int kMergeAttempts = 16;
const uint64_t kDrawCycles = 100000;     // power-on to the long gate of boot 1
const uint64_t kAttemptCycles = 300000;  // and on to the next LONG request
const uint64_t kPulseCycles = 3;
const uint64_t kPulseRecovery = 8;

// The sweep samples an interpolator at as many phases as the order of the
// tone's ratio, so a tone close to a ratio of low order leaves gaps in the
// tables. Tones are drawn until the short count also passes the ratio
// check up to this order.
const int kSpreadOrder = 48;

double spread_tone(const calref::Config &ref, double clk_mhz,
                   std::mt19937_64 &rng, double low_mhz, double high_mhz) {
  for (int draw = 0; draw < 1000; draw++) {
    double tone = pick_tone(ref, clk_mhz, rng, low_mhz, high_mhz);
    long count = std::lround(std::ldexp(clk_mhz / tone, calref::kShortLog2));
    bool spread = true;
    for (long d = -2; d <= 2 && spread; d++)
      spread = calref::ratio_reject_order(uint64_t(count + d),
                                          calref::kShortLog2, kSpreadOrder,
                                          ref.ratio_limit) == 0;
    if (spread) return tone;
  }
  throw std::runtime_error("no tone in the range passes the order check");
}

calref::Config short_ref() {
  calref::Config ref;
  ref.sample_log2 = 6;
  ref.qmax = 8;
  return ref;
}

void ideal_models(CalEnv &env) {
  for (int pi = 0; pi < PiBank::kPiNum; pi++) env.bank.make_ideal(pi);
}

// one retry of the tone check, with the given watchdog 1 budget and LOST_LIMIT
void limit_tone_check(Bench &b, uint32_t budget, uint32_t lost_limit) {
  b.apb_write(PMR_RETRY_CFG,
              (PMR_RETRY_CFG_RESET & ~PMR_RETRY_MAX_MASK) | PMR_RETRY_MAX(1));
  b.apb_write(PMR_WDOG(PMR_WDOG_TONE), budget);
  b.apb_write(PMR_LOST_LIMIT, lost_limit);
  b.apb_write(PMR_STICKY, PMR_STK_ALL);
  b.apb_write(PMR_WDOG_STATUS, PMR_WDOG_STATUS_MASK);
}

// BOOT written from IDLE with no poll after it, so that the test can follow
// the request from its first edge
void write_boot(CalEnv &env) {
  env.probe.clear();
  env.cal_end_seen = false;
  env.bench.apb_write(PMR_CTRL, PMR_CTRL_BOOT);
  env.boot_tone_start = env.bench.tone_cycles;
}

// Tone edges from the short request seen at the tone side to its gate seen
// open, measured on a boot just written. 0 after an error.
uint64_t gate_lead(CalEnv &env, ToneProbe &tone) {
  Bench &b = env.bench;
  uint64_t limit = b.clk_cycles + kRequestCycles;
  while (!tone.short_rise && b.clk_cycles < limit) b.run_clk(1);
  if (!tone.short_rise || !tone.short_req_rise) {
    b.error("short gate not open %llu cycles after the BOOT write",
            (unsigned long long)kRequestCycles);
    return 0;
  }
  uint64_t lead = tone.short_rise - tone.short_req_rise;
  if (lead < 2 || lead > kLeadMax) {
    b.error("short gate seen open %llu tone edges after its request",
            (unsigned long long)lead);
    return 0;
  }
  return lead;
}

bool flags_as_expected(Bench &b, const char *when, uint32_t set,
                       uint32_t clear) {
  uint32_t sticky = b.apb_read(PMR_STICKY);
  if ((sticky & set) == set && !(sticky & clear)) return true;
  b.error("%s: STICKY 0x%04x, expected 0x%04x set and 0x%04x clear", when,
          sticky, set, clear);
  return false;
}

// clk edges at which irq rose and init_done was first low, once armed
struct PortWatch : Agent {
  bool armed = false;
  uint64_t irq_rise = 0;
  uint64_t init_low = 0;

  void clk_after_edge(Bench &b) override {
    if (!armed) return;
    if (b.top->irq && !irq_rise) irq_rise = b.clk_cycles;
    if (!b.top->init_done && !init_low) init_low = b.clk_cycles;
  }
};

// boot 1 of the merge test, up to the opening of its long gate
struct FirstLong {
  bool ok = false;
  uint64_t lead = 0;      // short request to short gate, tone edges
  uint64_t gate = 0;      // tone edge that showed the long gate open
  double gate_ps = 0.0;
  uint64_t gate_clk = 0;
  uint64_t setup = 0;     // clk cycles from configure to the LONG request seen
};

FirstLong boot_to_long(CalEnv &env, ToneProbe &tone) {
  Bench &b = env.bench;
  FirstLong first;
  b.power_on();
  tone.forget();
  uint64_t from = b.clk_cycles;
  env.configure();
  write_boot(env);
  first.lead = gate_lead(env, tone);
  if (!first.lead) return first;

  uint64_t limit = b.clk_cycles + kMergeBoot;
  while (!tone.long_req_rise && b.clk_cycles < limit) b.run_clk(1);
  first.setup = b.clk_cycles - from;
  while (!tone.long_rise && b.clk_cycles < limit) b.run_clk(1);
  if (!tone.long_rise) {
    b.error("boot 1: long gate not open in %llu cycles",
            (unsigned long long)kMergeBoot);
    return first;
  }
  first.ok = true;
  first.gate = tone.long_rise;
  first.gate_ps = tone.long_rise_ps;
  first.gate_clk = b.clk_cycles;
  return first;
}

// true when no rising clk edge comes in the tone period after fall_ps
bool low_missed(const Bench &b, double fall_ps) {
  double clk_period = 1.0e6 / b.cfg.clk_mhz;
  double tone_period = 1.0e6 / b.cfg.tone_mhz;
  // rising clk edges at half a period and every period after
  double first = clk_period / 2.0;
  double rise =
      first + clk_period * std::ceil((fall_ps - first) / clk_period);
  if (rise <= fall_ps) rise += clk_period;
  return rise > fall_ps + tone_period;
}

}  // namespace

// TONE PAUSED WITH THE SHORT REQUEST IN THE TONE SYNCHRONIZER
// Boots of 128 samples on a tone in 83.5 to 83.9 MHz whose counts pass
// every check, RETRY_MAX 1, WDOG1 63,000 and LOST_LIMIT 64,000 (odd seeds)
// or 65,535 (even seeds). The tone stops one tone edge before the edge at
// which a clean boot of the same seed opens the short gate, counted from
// the request as the probe sees it at the tone side, so the tone side
// holds the synchronized request with the gate closed. Watchdog 1 expires
// during the pause and the tone comes back 505 to 515 cycles after the
// request fell (505, 510 and 513 with --quick), each after a power-on. The
// retry must count a window of its own: TONE ends no sooner than a short
// window after the tone came back and within 2,000 cycles more (the test's
// own figure), CAL follows, TONE_SHORT lies within one of the ideal, and
// the boot matches the calibration reference with all 13 tables valid,
// WDOG_STATUS bit 1, WDOG, RETRY and BOOT_DONE and no tone verdict.
PMR_TEST(tone_pause_retry) {
  calref::Config ref;
  ref.sample_log2 = kPauseLog2;
  ref.qmax = kQmaxLong;
  const uint32_t lost_limit = args.seed % 2 ? kPauseLostOdd : kPauseLostEven;
  std::vector<int> backs;
  if (args.quick)
    backs.assign(std::begin(kQuickBacks), std::end(kQuickBacks));
  else
    for (int back = kBackFrom; back <= kBackTo; back++) backs.push_back(back);

  std::mt19937_64 rng(args.seed);
  BenchConfig cfg;
  cfg.seed = args.seed;
  cfg.tone_mhz =
      spread_tone(ref, cfg.clk_mhz, rng, kPauseLowMhz, kPauseHighMhz);
  uint64_t model_seed = rng();
  double ideal = std::ldexp(cfg.clk_mhz / cfg.tone_mhz, calref::kShortLog2);
  pmr_set_watchdog(uint64_t(backs.size() + 1) *
                   (kPauseBudget + kBackTo + uint64_t(ideal) + kRetryCycles +
                    kShortBoot));
  std::printf("INFO: tone %.4f MHz, short ideal %.2f, LOST_LIMIT %u\n",
              cfg.tone_mhz, ideal, lost_limit);

  // clean boot: tone edges from the request to the open gate
  uint64_t lead = 0;
  {
    CalEnv env(cfg, model_seed);
    env.ref = ref;
    ideal_models(env);
    ToneProbe tone(env.bench);
    env.bench.power_on();
    env.configure();
    tone.forget();
    write_boot(env);
    lead = gate_lead(env, tone);
    if (!lead) return int(env.bench.errors());
    std::printf("INFO: short gate seen open %llu tone edges after its "
                "request\n",
                (unsigned long long)lead);
  }

  int failed = 0;
  for (int back : backs) {
    CalEnv env(cfg, model_seed);
    env.ref = ref;
    ideal_models(env);
    Bench &b = env.bench;
    unsigned errors_before = b.errors();
    ToneProbe tone(b);
    b.power_on();
    env.configure();
    limit_tone_check(b, kPauseBudget, lost_limit);
    tone.forget();
    write_boot(env);

    // pause with the request synchronized and the gate closed
    uint64_t limit = b.clk_cycles + kRequestCycles;
    while (!tone.short_req_rise && b.clk_cycles < limit) b.step();
    if (!tone.short_req_rise) {
      b.error("back %d: no short request at the tone side", back);
      return int(b.errors());
    }
    uint64_t stop_edge = tone.short_req_rise + lead - 2;
    while (b.tone_cycles < stop_edge) b.step();
    env.bank.set_tone_running(false);
    uint64_t stopped = b.clk_cycles;

    // the expiry drops the request, and the tone comes back
    limit = b.clk_cycles + kPauseBudget + 1000;
    while (!tone.req_fall && b.clk_cycles < limit) b.run_clk(1);
    if (!tone.req_fall) {
      b.error("back %d: request still up %llu cycles after the tone stopped",
              back, (unsigned long long)(b.clk_cycles - stopped));
      return int(b.errors());
    }
    b.run_clk(uint64_t(back) - 1);
    env.bank.set_tone_running(true);
    uint64_t resumed = b.clk_cycles;

    // retry
    uint64_t left = 0;
    uint32_t status = 0;
    limit = resumed + uint64_t(ideal) + kRetryCycles;
    while (b.clk_cycles < limit) {
      status = b.apb_read(PMR_STATUS);
      if (PMR_STATUS_STATE(status) != PMR_BOOT_TONE) {
        left = b.clk_cycles;
        break;
      }
      b.run_clk(kPollCycles);
    }
    uint32_t count = b.apb_read(PMR_TONE_SHORT);
    std::printf("INFO: back %d: tone stopped at tone edge %llu for %llu "
                "cycles, TONE left %lld cycles after it came back, state %u, "
                "TONE_SHORT %u\n",
                back, (unsigned long long)stop_edge,
                (unsigned long long)(resumed - stopped),
                left ? (long long)(left - resumed) : -1LL,
                PMR_STATUS_STATE(status), count);
    if (!left) {
      b.error("back %d: still in TONE %llu cycles after the tone came back",
              back, (unsigned long long)(b.clk_cycles - resumed));
      failed++;
      continue;
    }
    if (left < resumed + uint64_t(ideal))
      b.error("back %d: TONE ended %llu cycles after the tone came back, "
              "sooner than a short window (%.2f)",
              back, (unsigned long long)(left - resumed), ideal);
    if (PMR_STATUS_STATE(status) != PMR_BOOT_CAL)
      b.error("back %d: state %u after TONE, expected CAL", back,
              PMR_STATUS_STATE(status));
    if (std::fabs(double(count) - ideal) > 1.0)
      b.error("back %d: TONE_SHORT %u, ideal %.2f", back, count, ideal);

    if (env.wait_done(kShortBoot)) {
      BootExpect expect;
      BootOutcome out;
      env.check_boot(expect, out);
      if (out.valid != PMR_PI_MASK)
        b.error("back %d: TABLE_VALID 0x%04x", back, out.valid);
      char when[32];
      std::snprintf(when, sizeof when, "back %d", back);
      flags_as_expected(b, when,
                        PMR_STK_BOOT_DONE | PMR_STK_WDOG | PMR_STK_RETRY,
                        PMR_STK_TONE_BAND | PMR_STK_TONE_RATIO |
                            PMR_STK_TONE_LOST | PMR_STK_TABLE_FAIL);
      uint32_t wdog = b.apb_read(PMR_WDOG_STATUS);
      if (wdog != PMR_WDOG_BIT(PMR_WDOG_TONE))
        b.error("back %d: WDOG_STATUS 0x%02x, expected 0x%02x", back, wdog,
                PMR_WDOG_BIT(PMR_WDOG_TONE));
    }
    if (b.errors() != errors_before) failed++;
  }
  std::printf("INFO: %d of %zu returns failed\n", failed, backs.size());
  return int(pmr_total_errors());
}

// TONE STOPPED IN THE SHORT WINDOW AT LOST_LIMIT 65535
// A boot of 64 samples (odd seeds), or a recalibration after one (even
// seeds), with RETRY_MAX 1, WDOG1 20,000 and LOST_LIMIT 65,535, and irq
// enabled for TONE_LOST alone. The tone stops 1,000 to 9,000 cycles after
// the probe sees the short gate open, so watchdog 1 expires and the retry
// waits for a tone that never comes back. The loss must raise irq, and
// with it STATUS.TONE_LOST, no later than LOST_LIMIT + 26 cycles after the
// last tone edge (24 of the interface note and 2 for the read, as in the
// neighbours) and no sooner than LOST_LIMIT - 8 (the activity toggle may
// have changed last 7 tone cycles before that edge). Up to the loss every
// STATUS poll reads TONE (RECHECK). Then TONE ends calibration with
// TONE_LOST and goes on to START, and the boot reaches DONE with invalid
// tables, no sweep result, WDOG_STATUS bit 1 and WDOG. RECHECK refuses
// with RECAL_REFUSED and TONE_LOST and returns to DONE with TABLE_VALID,
// CODE and WORK as before and init_done high throughout.
PMR_TEST(lost_limit_top) {
  const calref::Config ref = short_ref();
  const bool recheck = args.seed % 2 == 0;
  const uint32_t check_state = recheck ? PMR_BOOT_RECHECK : PMR_BOOT_TONE;
  const char *name = recheck ? "RECHECK" : "TONE";
  std::mt19937_64 rng(args.seed);
  BenchConfig cfg;
  cfg.seed = args.seed;
  cfg.tone_mhz = pick_tone(ref, cfg.clk_mhz, rng);
  CalEnv env(cfg, rng());
  env.ref = ref;
  Bench &b = env.bench;
  ideal_models(env);
  for (int pi = 0; pi < PiBank::kPiNum; pi++)
    env.start_index[pi] = int(rng() % 128);
  uint64_t into = kStopFrom + rng() % kStopSpread;
  ToneProbe tone(b);
  PortWatch watch;
  b.add_agent(&watch);
  pmr_set_watchdog((recheck ? kShortBoot : 0) + kRequestCycles + into +
                   kLostLimit + kLeaveCycles + kShortBoot);

  b.power_on();
  env.configure();
  uint32_t valid = 0;
  uint32_t code[PiBank::kPiNum] = {}, work[PiBank::kPiNum] = {};
  if (recheck) {
    env.start_boot(0);
    if (!env.wait_done(kShortBoot)) return int(b.errors());
    BootExpect expect;
    BootOutcome out;
    env.check_boot(expect, out);
    valid = out.valid;
    for (int pi = 0; pi < PiBank::kPiNum; pi++) {
      code[pi] = b.apb_read(PMR_CODE(pi));
      work[pi] = b.apb_read(PMR_WORK(pi));
    }
  }
  limit_tone_check(b, kLostBudget, kLostLimit);
  b.apb_write(PMR_IRQ_EN, PMR_STK_TONE_LOST);
  if (b.top->irq) b.error("irq high before the BOOT write");
  tone.forget();
  watch.armed = true;
  if (recheck)
    b.apb_write(PMR_CTRL, PMR_CTRL_BOOT);
  else
    write_boot(env);

  // stop the tone in the open window, just after a rising edge
  uint64_t limit = b.clk_cycles + kRequestCycles;
  while (!tone.short_rise && b.clk_cycles < limit) b.run_clk(1);
  if (!tone.short_rise) {
    b.error("short gate not open %llu cycles after the BOOT write",
            (unsigned long long)kRequestCycles);
    return int(b.errors());
  }
  b.run_clk(into);
  uint64_t edges = b.tone_cycles;
  while (b.tone_cycles == edges) b.step();
  env.bank.set_tone_running(false);
  uint64_t last_edge = b.clk_cycles;
  if (!tone.gate_short)
    b.error("short gate closed before the tone stopped, %llu cycles in",
            (unsigned long long)into);

  // loss
  uint64_t earliest = last_edge + kLostLimit - 8;
  uint64_t latest = last_edge + kLostLimit + 24 + 2;
  uint64_t next_poll = b.clk_cycles;
  unsigned bad = 0;
  while (!watch.irq_rise && b.clk_cycles <= latest + kLeaveCycles) {
    if (b.clk_cycles >= next_poll) {
      uint32_t status = b.apb_read(PMR_STATUS);
      if (watch.irq_rise) break;
      if (PMR_STATUS_STATE(status) != check_state && bad++ < 3)
        b.error("%llu cycles after the last tone edge: STATUS 0x%08x, "
                "expected %s until the loss",
                (unsigned long long)(b.clk_cycles - last_edge), status, name);
      next_poll = b.clk_cycles + kStatePolls;
    }
    b.run_clk(1);
  }
  uint32_t status = b.apb_read(PMR_STATUS);
  std::printf("INFO: %s, tone stopped %llu cycles into the window: irq %lld "
              "cycles after the last tone edge, STATUS 0x%08x\n",
              name, (unsigned long long)into,
              watch.irq_rise ? (long long)(watch.irq_rise - last_edge) : -1LL,
              status);
  if (!watch.irq_rise) {
    b.error("no irq for TONE_LOST %llu cycles after the last tone edge, "
            "LOST_LIMIT %u, STATUS 0x%08x",
            (unsigned long long)(b.clk_cycles - last_edge), kLostLimit, status);
    return int(b.errors());
  }
  if (watch.irq_rise < earliest || watch.irq_rise > latest)
    b.error("irq for TONE_LOST %llu cycles after the last tone edge, "
            "expected %u to %u",
            (unsigned long long)(watch.irq_rise - last_edge), kLostLimit - 8,
            kLostLimit + 26);
  if (!(status & PMR_STATUS_TONE_LOST))
    b.error("STATUS.TONE_LOST clear after the irq (STATUS 0x%08x)", status);

  // the state that follows
  uint32_t next = check_state;
  limit = b.clk_cycles + kLeaveCycles;
  while (next == check_state && b.clk_cycles < limit)
    next = PMR_STATUS_STATE(b.apb_read(PMR_STATUS));
  uint32_t want = recheck ? PMR_BOOT_DONE : PMR_BOOT_START;
  if (next != want) {
    b.error("%s after the loss went to state %u, expected %u", name, next,
            want);
    return int(b.errors());
  }

  uint32_t wdog = b.apb_read(PMR_WDOG_STATUS);
  if (!(wdog & PMR_WDOG_BIT(PMR_WDOG_TONE)))
    b.error("WDOG_STATUS 0x%02x without the expiry of watchdog 1", wdog);
  if (recheck) {
    flags_as_expected(b, name,
                      PMR_STK_RECAL_REFUSED | PMR_STK_TONE_LOST | PMR_STK_WDOG,
                      PMR_STK_TONE_BAND | PMR_STK_TONE_RATIO);
    status = b.apb_read(PMR_STATUS);
    if (!(status & PMR_STATUS_INIT_DONE) || (status & PMR_STATUS_BUSY))
      b.error("STATUS 0x%08x after the refusal", status);
    if (watch.init_low)
      b.error("init_done low at edge %llu, %lld cycles after the last tone "
              "edge",
              (unsigned long long)watch.init_low,
              (long long)(watch.init_low - last_edge));
    uint32_t now_valid = b.apb_read(PMR_TABLE_VALID);
    if (now_valid != valid)
      b.error("TABLE_VALID 0x%04x after the refusal, 0x%04x before",
              now_valid, valid);
    for (int pi = 0; pi < PiBank::kPiNum; pi++) {
      uint32_t now_code = b.apb_read(PMR_CODE(pi));
      uint32_t now_work = b.apb_read(PMR_WORK(pi));
      if (now_code != code[pi] || now_work != work[pi])
        b.error("pi %d: CODE 0x%08x WORK 0x%08x after the refusal, "
                "0x%08x 0x%08x before",
                pi, now_code, now_work, code[pi], work[pi]);
    }
  } else {
    if (!env.wait_done(kShortBoot)) return int(b.errors());
    BootExpect expect;
    expect.tone_lost = true;
    BootOutcome out;
    env.check_boot(expect, out);
    if (env.probe.result_count() != 0)
      b.error("%d sweep results after the loss in TONE",
              env.probe.result_count());
    flags_as_expected(b, name,
                      PMR_STK_BOOT_DONE | PMR_STK_TONE_LOST | PMR_STK_WDOG,
                      PMR_STK_TONE_BAND | PMR_STK_TONE_RATIO);
  }
  return int(b.errors());
}

// LONG WINDOW OF A CUT CAL ENDING NEXT TO THE NEW BOOT'S LONG REQUEST
// Boots of 1,024 samples on a tone in 80 to 84 MHz (83 to 84 MHz for a gap
// of one) whose counts pass every check. A pulse of rst_n of 3 cycles in
// CAL of boot 1 leaves its long window running at the tone side, and the
// next boot's sweep sends its LONG request close to the end of that
// window. The gap runs from the tone edge at which the cut window ends,
// 2^17 tone edges after the probe saw it open, to the edge at which the
// tone side takes the LONG request, as many edges after the probe sees it
// there as a short request takes to open its gate in boot 1. Seed 1 places
// the pulse for a gap of one tone cycle, and seeds 2, 3 and 4 for gaps of
// 0, 2 and 3. The pulse is moved a cycle at a time until the gap is
// reached, each attempt from a new power-on (16 attempts in all). Seeds
// and tones are drawn anew while two neighbouring pulse times give gaps on
// either side of the one wanted, and for a gap of one also until the
// one-cycle low between the two windows falls between two rising clk edges
// (120 draws at most, and that second condition dropped with --quick).
// The new boot must count its own long window: TONE_LONG within two of
// the ideal, TONE_SHORT within two, STICKY BOOT_DONE alone, and the
// verdicts and all 13 tables as the calibration reference gives them.
PMR_TEST(long_window_merge) {
  calref::Config ref;
  ref.sample_log2 = kMergeLog2;
  ref.qmax = 8;
  const int gap_want = kMergeGaps[(args.seed - 1) % 4];
  const uint64_t window = uint64_t(1) << (kMergeLog2 + calref::kLongExtraLog2);
  pmr_set_watchdog(uint64_t(kMergeTrials) * kDrawCycles +
                   uint64_t(kMergeAttempts) * kAttemptCycles + kMergeBoot);
  std::mt19937_64 rng(args.seed);
  int attempt = 0;

  for (int draw = 1; draw <= kMergeTrials; draw++) {
    // a seed and tone whose cut window ends where the gap shows
    BenchConfig cfg;
    cfg.seed = rng();
    cfg.tone_mhz = spread_tone(ref, cfg.clk_mhz, rng,
                               gap_want == 1 ? kMissLowMhz : kMergeLowMhz,
                               kMergeHighMhz);
    uint64_t model_seed = rng();
    FirstLong first;
    {
      CalEnv env(cfg, model_seed);
      env.ref = ref;
      ideal_models(env);
      ToneProbe tone(env.bench);
      first = boot_to_long(env, tone);
      if (!first.ok) return int(pmr_total_errors());
      double period = 1.0e6 / cfg.tone_mhz;
      double fall_ps = first.gate_ps - period + double(window) * period;
      if (gap_want == 1 && !args.quick && !low_missed(env.bench, fall_ps))
        continue;
    }
    double ratio = cfg.clk_mhz / cfg.tone_mhz;
    double long_ideal = std::ldexp(ratio, kMergeLog2 + calref::kLongExtraLog2);
    uint64_t cut_end = first.gate - 1 + window;
    std::printf("INFO: draw %d: tone %.4f MHz, gap %d, long gate seen open "
                "at tone edge %llu, cut window ends at %llu, long ideal "
                "%.2f\n",
                draw, cfg.tone_mhz, gap_want, (unsigned long long)first.gate,
                (unsigned long long)cut_end, long_ideal);

    // The gap grows with the pulse time, so the pulse is kept between the
    // latest time known to give less and the earliest known to give more.
    uint64_t reset_at = first.gate_clk + uint64_t(double(window) * ratio) -
                        first.setup - kPulseCycles - kPulseRecovery;
    uint64_t below = 0, above = UINT64_MAX;
    while (attempt < kMergeAttempts) {
      attempt++;
      CalEnv env(cfg, model_seed);
      env.ref = ref;
      ideal_models(env);
      Bench &b = env.bench;
      ToneProbe tone(b);
      FirstLong again = boot_to_long(env, tone);
      if (!again.ok) return int(pmr_total_errors());
      if (again.gate != first.gate) {
        b.error("boot 1 opened its long gate at tone edge %llu, before at "
                "%llu",
                (unsigned long long)again.gate,
                (unsigned long long)first.gate);
        return int(pmr_total_errors());
      }
      if (b.clk_cycles + 8 > reset_at) {
        b.error("pulse due at cycle %llu, already at %llu",
                (unsigned long long)reset_at,
                (unsigned long long)b.clk_cycles);
        return int(pmr_total_errors());
      }
      b.run_clk(reset_at - 8 - b.clk_cycles);
      if (env.state() != PMR_BOOT_CAL)
        b.error("boot 1 not in CAL ahead of the pulse");
      b.run_clk(reset_at - b.clk_cycles);
      b.set_rst_n(false);
      b.run_clk(kPulseCycles);
      b.set_rst_n(true);
      b.run_clk(kPulseRecovery);
      tone.forget();
      env.configure();
      env.start_boot(0);

      uint64_t limit = b.clk_cycles + kMergeBoot;
      while (!tone.long_req_rise && b.clk_cycles < limit) b.run_clk(1);
      if (!tone.long_req_rise) {
        b.error("no LONG request at the tone side in %llu cycles",
                (unsigned long long)kMergeBoot);
        return int(pmr_total_errors());
      }
      int64_t taken = int64_t(tone.long_req_rise + first.lead) - 1;
      int64_t gap = taken - int64_t(cut_end);
      while (b.tone_cycles < uint64_t(taken) + kLeadMax) b.step();
      std::printf("INFO: attempt %d, pulse at cycle %llu: LONG taken at "
                  "tone edge %lld, gap %lld, long gate seen closed at %llu "
                  "and open at %llu\n",
                  attempt, (unsigned long long)reset_at, (long long)taken,
                  (long long)gap, (unsigned long long)tone.long_fall,
                  (unsigned long long)tone.long_rise);
      if (gap != gap_want) {
        if (gap < gap_want)
          below = std::max(below, reset_at);
        else
          above = std::min(above, reset_at);
        if (above == below + 1) {
          std::printf("INFO: pulses at cycles %llu and %llu miss gap %d, "
                      "next draw\n",
                      (unsigned long long)below, (unsigned long long)above,
                      gap_want);
          break;
        }
        int64_t shift = std::llround(double(gap_want - gap) * ratio);
        if (shift == 0) shift = gap < gap_want ? 1 : -1;
        reset_at = uint64_t(int64_t(reset_at) + shift);
        if (reset_at <= below) reset_at = below + 1;
        if (reset_at >= above) reset_at = above - 1;
        continue;
      }

      // the new boot to DONE
      if (!env.wait_done(kMergeBoot)) return int(pmr_total_errors());
      BootExpect expect;
      BootOutcome out;
      env.check_boot(expect, out);
      std::printf("INFO: TONE_LONG %u ideal %.2f, TONE_SHORT %u, TABLE_VALID "
                  "0x%04x\n",
                  out.long_count, long_ideal, out.short_count, out.valid);
      if (out.valid != PMR_PI_MASK)
        b.error("TABLE_VALID 0x%04x, the ideal long count passes",
                out.valid);
      flags_as_expected(b, "new boot", PMR_STK_BOOT_DONE,
                        PMR_STK_ALL & ~PMR_STK_BOOT_DONE);
      return int(pmr_total_errors());
    }
    if (attempt == kMergeAttempts) break;
  }
  std::printf("ERROR: gap of %d tone cycles not placed in %d draws and %d "
              "attempts\n",
              gap_want, kMergeTrials, attempt);
  return 1;
}
