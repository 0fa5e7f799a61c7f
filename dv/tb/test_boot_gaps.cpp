#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <random>
#include <vector>

#include "../../sw/pmr_regs.h"
#include "Vpmr_top.h"
#include "cal_env.h"
#include "fault_env.h"
#include "train_env.h"

namespace {

const int kFastLog2 = 6;
const uint32_t kAllEnables =
    PMR_CTRL_WL_EN | PMR_CTRL_RDEYE_EN | PMR_CTRL_WREYE_EN;
// write DQS and write DQ of every lane
const uint32_t kWritePis = 0x6DB;

uint64_t fast_boot_cycles() {
  return (128ull * ((1ull << (kFastLog2 + 1)) + 200) + 70000) * 3 / 2 + 200000;
}

size_t count_cmds(const CtrlModel &ctrl, int opcode) {
  size_t n = 0;
  for (const CmdRecord &c : ctrl.cmds) n += (c.cmd & 0xF) == opcode;
  return n;
}

// Register picture that a refused recalibration must leave alone
struct Picture {
  uint32_t valid = 0;
  uint32_t entries[PiBank::kPiNum][128] = {};
  uint32_t code[PiBank::kPiNum] = {};
  uint32_t work[PiBank::kPiNum] = {};
  uint32_t lane_rd[dram::kLanes] = {};
  uint32_t lane_wr[dram::kLanes] = {};
  uint32_t lane_state = 0;
  uint32_t recov = 0;
  uint32_t lane_fallback = 0;
  uint32_t pi_fallback = 0;
};

void take_picture(Bench &b, Picture &p, bool with_codes) {
  p.valid = b.apb_read(PMR_TABLE_VALID);
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    b.apb_write(PMR_TBL_SEL, uint32_t(pi));
    for (int k = 0; k < 128; k++) p.entries[pi][k] = b.apb_read(PMR_TBL_ENTRY(k));
    if (!with_codes) continue;
    p.code[pi] = b.apb_read(PMR_CODE(pi));
    p.work[pi] = b.apb_read(PMR_WORK(pi));
  }
  for (int l = 0; l < dram::kLanes; l++) {
    p.lane_rd[l] = b.apb_read(PMR_LANE_RD(l));
    p.lane_wr[l] = b.apb_read(PMR_LANE_WR(l));
  }
  p.lane_state = b.apb_read(PMR_LANE_STATE);
  p.recov = b.apb_read(PMR_RECOV_STATUS);
  p.lane_fallback = b.apb_read(PMR_LANE_FALLBACK);
  p.pi_fallback = b.apb_read(PMR_PI_FALLBACK);
}

void compare_pictures(FaultEnv &env, const char *when, const Picture &before,
                      const Picture &after, bool with_codes) {
  if (after.valid != before.valid)
    env.fail("%s: TABLE_VALID 0x%04x, 0x%04x before", when, after.valid,
             before.valid);
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    int differ = 0;
    for (int k = 0; k < 128; k++) differ += after.entries[pi][k] != before.entries[pi][k];
    if (differ) env.fail("%s: %d entries of pi %d changed", when, differ, pi);
    if (!with_codes) continue;
    if (after.code[pi] != before.code[pi] || after.work[pi] != before.work[pi])
      env.fail("%s: pi %d CODE 0x%08x WORK 0x%08x, before 0x%08x 0x%08x", when,
               pi, after.code[pi], after.work[pi], before.code[pi],
               before.work[pi]);
  }
  for (int l = 0; l < dram::kLanes; l++)
    if (after.lane_rd[l] != before.lane_rd[l] ||
        after.lane_wr[l] != before.lane_wr[l])
      env.fail("%s: lane %d LANE_RD 0x%08x LANE_WR 0x%08x, before 0x%08x "
               "0x%08x",
               when, l, after.lane_rd[l], after.lane_wr[l], before.lane_rd[l],
               before.lane_wr[l]);
  if (after.lane_state != before.lane_state || after.recov != before.recov ||
      after.lane_fallback != before.lane_fallback ||
      after.pi_fallback != before.pi_fallback)
    env.fail("%s: LANE_STATE 0x%04x RECOV_STATUS 0x%06x LANE_FALLBACK 0x%x "
             "PI_FALLBACK 0x%04x, before 0x%04x 0x%06x 0x%x 0x%04x",
             when, after.lane_state, after.recov, after.lane_fallback,
             after.pi_fallback, before.lane_state, before.recov,
             before.lane_fallback, before.pi_fallback);
}

}  // namespace

// CALIBRATION WATCHDOG WITH NO RETRY LEFT
// Watchdog 0 gets a budget of 2,000 to 7,000 cycles, well inside the sweep
// of 64 or 128 samples per code, so the request is withdrawn while the tone
// side counts. RETRY_MAX is 3, 0 or 1 by seed, and every attempt takes the
// same short budget. Checked: WDOG_STATUS bit 0 alone, WDOG, FALLBACK,
// RETRY exactly when RETRY_MAX is above 0, ATTEMPT reaching RETRY_MAX in
// CAL, no table valid, PI_FALLBACK on all 13 and no LANE_FALLBACK, irq on
// FALLBACK, and every interpolator on its start code as a raw code. The
// budget is then restored and a recalibration must match the calibration
// reference in its counts, window counts, verdicts and tables.
PMR_TEST(cal_wdog_fallback) {
  std::mt19937_64 rng(args.seed);
  calref::Config ref;
  ref.sample_log2 = kFastLog2;
  ref.qmax = kQmaxLong;
  BenchConfig config;
  config.seed = args.seed;
  // the tone of the training benches, whose 64-sample tables pass
  config.tone_mhz = kToneMhz;
  CalEnv env(config, rng());
  env.ref = ref;
  Bench &b = env.bench;
  pmr_set_watchdog(6 * fast_boot_cycles());
  // near-ideal curves, so that the tables of the recalibration pass and are
  // compared entry by entry
  for (int pi = 0; pi < PiBank::kPiNum; pi++) env.bank.make_ideal(pi);
  for (int pi = 0; pi < PiBank::kPiNum; pi++)
    env.start_index[pi] = int(rng() % 128);
  const unsigned retry_max[3] = {3, 0, 1};
  unsigned retries = retry_max[args.seed % 3];
  uint32_t budget = 2000 + uint32_t(rng() % 5001);
  b.info("tone %.3f MHz, RETRY_MAX %u, WDOG0 %u", config.tone_mhz, retries,
         budget);

  b.power_on();
  env.configure();
  b.apb_write(PMR_RETRY_CFG,
              (PMR_RETRY_CFG_RESET & ~PMR_RETRY_MAX_MASK) | PMR_RETRY_MAX(retries));
  b.apb_write(PMR_WDOG(PMR_WDOG_CAL), budget);
  b.apb_write(PMR_IRQ_EN, PMR_STK_FALLBACK);
  b.apb_write(PMR_STICKY, PMR_STK_ALL);
  b.apb_write(PMR_WDOG_STATUS, PMR_WDOG_STATUS_MASK);
  b.apb_write(PMR_PI_FALLBACK, PMR_PI_FALLBACK_MASK);
  b.apb_write(PMR_LANE_FALLBACK, PMR_LANE_FALLBACK_MASK);
  // The probe stays unarmed, because it follows whole sweeps only.
  b.apb_write(PMR_CTRL, PMR_CTRL_BOOT);

  // boot with the short budget
  unsigned top_attempt = 0;
  bool cal_seen = false, done = false;
  uint64_t limit = b.clk_cycles + 2 * fast_boot_cycles();
  while (b.clk_cycles < limit) {
    uint32_t state = env.state();
    uint32_t recov = b.apb_read(PMR_RECOV_STATUS);
    if (state == PMR_BOOT_CAL) {
      cal_seen = true;
      top_attempt = std::max(top_attempt, unsigned(PMR_RECOV_ATTEMPT(recov)));
    }
    if (state == PMR_BOOT_DONE) {
      done = true;
      break;
    }
    b.run_clk(64);
  }
  if (!done || !cal_seen) {
    b.error("boot under WDOG0 %u: CAL seen %d, DONE seen %d", budget, cal_seen,
            done);
    return int(b.errors());
  }
  env.check_finish();

  uint32_t status = b.apb_read(PMR_STATUS);
  uint32_t sticky = b.apb_read(PMR_STICKY);
  uint32_t wdog = b.apb_read(PMR_WDOG_STATUS);
  uint32_t valid = b.apb_read(PMR_TABLE_VALID);
  uint32_t pi_fallback = b.apb_read(PMR_PI_FALLBACK);
  uint32_t lane_fallback = b.apb_read(PMR_LANE_FALLBACK);
  b.info("after the boot: STATUS 0x%08x STICKY 0x%04x WDOG_STATUS 0x%02x "
         "PI_FALLBACK 0x%04x, highest ATTEMPT in CAL %u",
         status, sticky, wdog, pi_fallback, top_attempt);
  if (!(status & PMR_STATUS_INIT_DONE) || !b.top->init_done)
    b.error("init_done low after the fallback boot");
  if (wdog != PMR_WDOG_BIT(PMR_WDOG_CAL))
    b.error("WDOG_STATUS 0x%02x, expected watchdog 0 alone", wdog);
  uint32_t want_set = PMR_STK_BOOT_DONE | PMR_STK_WDOG | PMR_STK_FALLBACK |
                      (retries ? PMR_STK_RETRY : 0u);
  uint32_t want_clear = PMR_STK_TONE_LOST | PMR_STK_TONE_BAND |
                        PMR_STK_PARITY | (retries ? 0u : PMR_STK_RETRY);
  if ((sticky & want_set) != want_set || (sticky & want_clear))
    b.error("STICKY 0x%04x, expected 0x%04x set and 0x%04x clear", sticky,
            want_set, want_clear);
  if (valid != 0) b.error("TABLE_VALID 0x%04x after the fallback", valid);
  if (pi_fallback != PMR_PI_FALLBACK_MASK || lane_fallback != 0)
    b.error("PI_FALLBACK 0x%04x LANE_FALLBACK 0x%x, expected 0x1fff and 0",
            pi_fallback, lane_fallback);
  if (!b.top->irq) b.error("irq low with FALLBACK set and enabled");
  if (top_attempt != retries)
    b.error("ATTEMPT read at most %u in CAL, RETRY_MAX %u", top_attempt,
            retries);
  BootExpect fallback_expect;
  BootOutcome fallback_out;
  fallback_out.calibrated = false;
  fallback_out.valid = valid;
  env.check_starts(fallback_expect, fallback_out);

  // recalibration with the reset budget
  b.apb_write(PMR_WDOG(PMR_WDOG_CAL), PMR_WDOG_RESET(PMR_WDOG_CAL));
  env.configure();
  b.apb_write(PMR_STICKY, PMR_STK_ALL);
  env.start_boot(0);
  env.wait_done(2 * fast_boot_cycles());
  BootExpect expect;
  BootOutcome out;
  env.check_boot(expect, out);
  b.info("recalibration: TONE_SHORT %u TONE_LONG %u TABLE_VALID 0x%04x "
         "STICKY 0x%04x FAIL mono 0x%04x gap 0x%04x span 0x%04x",
         out.short_count, out.long_count, out.valid, b.apb_read(PMR_STICKY),
         b.apb_read(PMR_FAIL_MONO), b.apb_read(PMR_FAIL_GAP),
         b.apb_read(PMR_FAIL_SPAN));
  return int(b.errors());
}

// RECHECK REFUSED BY THE TONE WATCHDOG
// After a boot, WDOG1 is set to 8,000 to 30,000 cycles, far below the
// 68,000 of a short window, and CTRL.BOOT is written in DONE. Every attempt
// of the tone check expires (RETRY_MAX 1 or 3 by seed). Checked through
// RECHECK: init_done high in every cycle, STATE RECHECK with BUSY and
// TONE_OK clear, and nothing but RECHECK then DONE. Checked after it:
// RECAL_REFUSED and irq, WDOG_STATUS bit 1 alone, RETRY, no band, ratio or
// lost-tone bit, TONE_SHORT the count reached at the cut (within 64 cycles
// below the budget and 8 above), the time of all attempts, and the tables,
// results, codes, lane state, recovery and fallback registers unchanged.
// The same refusal is repeated with tracking on, where windows must go on
// through RECHECK. The budget is then restored and a recalibration must pass
// with a short count within two of the ideal and a trained boot.
PMR_TEST(recheck_wdog_refused) {
  FaultEnv env(args.seed);
  Bench &b = env.bench;
  std::mt19937_64 rng(args.seed * 11 + 5);
  env.train.dram.randomize(20, 36, 20, 36);
  env.retry.retry_max = args.seed % 2 ? 1 : 3;
  unsigned retries = env.retry.retry_max;
  b.power_on();
  env.configure();
  env.train.start_boot();
  env.train.check(env.train.wait_done());

  auto refused = [&](const char *when, bool tracking) {
    uint32_t budget = 8000 + uint32_t(rng() % 22001);
    b.info("%s: WDOG1 %u, RETRY_MAX %u", when, budget, retries);
    if (tracking) env.wait_between_windows();
    Picture before;
    take_picture(b, before, !tracking);
    clear_status(env);
    b.apb_write(PMR_WDOG(PMR_WDOG_TONE), budget);
    b.apb_write(PMR_IRQ_EN, PMR_STK_RECAL_REFUSED);
    size_t windows_before = env.train.ctrl.windows.size();
    b.apb_write(PMR_CTRL, kAllEnables | PMR_CTRL_BOOT);
    uint64_t start = b.clk_cycles;

    uint64_t limit = start + (retries + 1) * (budget + 4000) + 20000;
    uint64_t end = 0, init_low = 0;
    unsigned bad_polls = 0;
    bool recheck_seen = false;
    while (b.clk_cycles < limit && !end) {
      uint32_t status = b.apb_read(PMR_STATUS);
      uint32_t state = PMR_STATUS_STATE(status);
      if (state == PMR_BOOT_RECHECK) {
        recheck_seen = true;
        if (!(status & PMR_STATUS_BUSY) || (status & PMR_STATUS_TONE_OK) ||
            !(status & PMR_STATUS_INIT_DONE))
          if (bad_polls++ < 3)
            env.fail("%s: STATUS 0x%08x in RECHECK", when, status);
      } else if (state == PMR_BOOT_DONE && recheck_seen) {
        end = b.clk_cycles;
        break;
      } else if (state != PMR_BOOT_DONE || recheck_seen) {
        if (bad_polls++ < 3)
          env.fail("%s: STATUS 0x%08x during the refused recalibration",
                   when, status);
      }
      for (int i = 0; i < 16; i++) {
        b.run_clk(1);
        if (!b.top->init_done && !init_low) init_low = b.clk_cycles;
      }
    }
    if (!recheck_seen || !end) {
      env.fail("%s: RECHECK seen %d, back in DONE %d", when, recheck_seen,
               end != 0);
      return;
    }
    if (init_low)
      env.fail("%s: init_done low at cycle %llu", when,
               (unsigned long long)init_low);
    uint64_t lasted = end - start;
    uint64_t shortest = uint64_t(retries + 1) * budget;
    uint64_t longest = uint64_t(retries + 1) * (budget + 1100) + 2000;
    b.info("%s: RECHECK lasted %llu cycles, attempts allow %llu to %llu",
           when, (unsigned long long)lasted, (unsigned long long)shortest,
           (unsigned long long)longest);
    if (lasted < shortest || lasted > longest)
      env.fail("%s: RECHECK lasted %llu cycles, %u attempts of budget %u "
               "give %llu to %llu",
               when, (unsigned long long)lasted, retries + 1, budget,
               (unsigned long long)shortest, (unsigned long long)longest);

    expect_watchdogs(env, PMR_WDOG_BIT(PMR_WDOG_TONE), when);
    expect_sticky_bits(env,
                       PMR_STK_RECAL_REFUSED | PMR_STK_WDOG | PMR_STK_RETRY,
                       PMR_STK_TONE_BAND | PMR_STK_TONE_RATIO |
                           PMR_STK_TONE_LOST | PMR_STK_TABLE_FAIL |
                           PMR_STK_PARITY,
                       when);
    if (!b.top->irq) env.fail("%s: irq low with RECAL_REFUSED enabled", when);
    uint32_t cut = b.apb_read(PMR_TONE_SHORT);
    if (cut + 64 < budget || cut > budget + 8)
      env.fail("%s: TONE_SHORT %u after a cut at a budget of %u", when, cut,
               budget);
    if (tracking) {
      size_t opened = env.train.ctrl.windows.size() - windows_before;
      size_t due = size_t(lasted / env.interval) / 2;
      b.info("%s: %zu windows during RECHECK", when, opened);
      if (opened < due)
        env.fail("%s: %zu windows in %llu cycles of RECHECK", when, opened,
                 (unsigned long long)lasted);
      env.wait_between_windows();
    }
    Picture after;
    take_picture(b, after, !tracking);
    compare_pictures(env, when, before, after, !tracking);
    if (tracking && PMR_LANE_TRACKED(after.lane_state, 0) +
                            PMR_LANE_TRACKED(after.lane_state, 1) +
                            PMR_LANE_TRACKED(after.lane_state, 2) +
                            PMR_LANE_TRACKED(after.lane_state, 3) != 4)
      env.fail("%s: LANE_STATE 0x%04x, every lane tracked before", when,
               after.lane_state);
  };

  refused("refusal with tracking off", false);
  env.start_mission();
  env.wait_windows(4);
  refused("refusal in mission", true);

  // recalibration with the reset budget, tracking off
  b.apb_write(PMR_TRK_CFG, env.trk_cfg & ~PMR_TRK_TRACK_EN);
  env.wait_between_windows();
  b.apb_write(PMR_WDOG(PMR_WDOG_TONE), PMR_WDOG_RESET(PMR_WDOG_TONE));
  clear_status(env);
  env.train.start_boot();
  env.train.check(env.train.wait_done());
  uint32_t count = b.apb_read(PMR_TONE_SHORT);
  double ideal = short_ideal(b);
  b.info("recalibration: TONE_SHORT %u, ideal %.2f", count, ideal);
  if (std::fabs(count - ideal) > 2.0)
    env.fail("recalibration: TONE_SHORT %u, ideal %.2f", count, ideal);
  if (b.apb_read(PMR_TABLE_VALID) != PMR_PI_MASK)
    env.fail("recalibration: TABLE_VALID 0x%04x", b.apb_read(PMR_TABLE_VALID));
  expect_watchdogs(env, 0, "recalibration");
  expect_sticky_bits(env, PMR_STK_BOOT_DONE,
                     PMR_STK_RECAL_REFUSED | PMR_STK_RETRY | PMR_STK_FALLBACK,
                     "recalibration");
  return env.finish();
}

// LEVELING AND WRITE EYE WITHOUT THE READ EYE
// A full boot, then a recalibration with RDEYE_EN clear and read DQS
// started on the read center of the first boot, so that the write eye reads
// back. Checked: STATUS shows WL and WREYE and never RDEYE, no MPR_ENTER or
// MPR_READ is sent, RD_LEFT, RD_RIGHT, RD_CENTER and RD_OK keep the values
// of the first boot, read DQS stays on its start index as working and
// last-good index, and leveling and the write eye match the training
// references.
PMR_TEST(boot_skip_rdeye) {
  TrainEnv env(args.seed, default_ctrl());
  Bench &b = env.bench;
  env.dram.randomize(16, 40, 16, 40);
  env.power_on_and_boot();
  uint32_t lane_rd[dram::kLanes], lane_wr[dram::kLanes];
  for (int l = 0; l < dram::kLanes; l++) {
    lane_rd[l] = b.apb_read(PMR_LANE_RD(l));
    lane_wr[l] = b.apb_read(PMR_LANE_WR(l));
  }

  random_starts(env);
  for (int l = 0; l < dram::kLanes; l++)
    env.cfg.start[dram::pi_rdqs(l)] = env.seen[l].rd_center;
  env.cfg.rd_en = false;
  env.configure();
  bool states[16] = {};
  env.on_state = [&](uint32_t state) { states[state & 0xF] = true; };
  env.start_boot();
  env.check(env.wait_done());
  env.on_state = nullptr;

  if (states[PMR_BOOT_RDEYE]) env.fail("STATUS showed RDEYE with RDEYE_EN clear");
  if (!states[PMR_BOOT_WL] || !states[PMR_BOOT_WREYE])
    env.fail("STATUS showed WL %d and WREYE %d", states[PMR_BOOT_WL],
             states[PMR_BOOT_WREYE]);
  size_t mpr = count_cmds(env.ctrl, ctrl::kMprEnter) +
               count_cmds(env.ctrl, ctrl::kMprRead);
  if (mpr) env.fail("%zu MPR_ENTER or MPR_READ sent without the read eye", mpr);
  if (!count_cmds(env.ctrl, ctrl::kPatWrite))
    env.fail("no PAT_WRITE: the write eye did not run");

  const uint32_t read_fields = 0x7F7F7F00u;
  for (int l = 0; l < dram::kLanes; l++) {
    uint32_t rd = b.apb_read(PMR_LANE_RD(l));
    uint32_t wr = b.apb_read(PMR_LANE_WR(l));
    if ((rd & read_fields) != (lane_rd[l] & read_fields) ||
        (wr & PMR_LANE_RD_OK) != (lane_wr[l] & PMR_LANE_RD_OK))
      env.fail("lane %d LANE_RD 0x%08x RD_OK %d, the first boot left "
               "0x%08x and %d",
               l, rd, bool(wr & PMR_LANE_RD_OK), lane_rd[l],
               bool(lane_wr[l] & PMR_LANE_RD_OK));
    if (!env.seen[l].wl_ok || !env.seen[l].wr_ok)
      env.fail("lane %d WL_OK %d WR_OK %d", l, env.seen[l].wl_ok,
               env.seen[l].wr_ok);
    int pi = dram::pi_rdqs(l);
    check_parked(env, "read DQS", pi, snapshot(env, pi), env.cfg.start[pi]);
  }
  return env.finish();
}

// SWEEP POINTS WITHOUT COMMANDS AND LATE EXITS
// WL_VOTES is 0, so the first leveling run sweeps its points and sends no
// pulse, and every MPR_EXIT and WL_EXIT waits five cycles for its grant.
// Odd seeds retry with 9 votes: the stream opens with MPR_EXIT, WL_EXIT,
// WL_ENTER, WL_EXIT, WL_FAIL and RETRY are raised and the retry trains every
// lane. Even seeds retry with 0 votes too: every lane falls back in leveling
// (FALLBACK, LANE_FALLBACK 0xF, PI_FALLBACK on write DQS and write DQ),
// write DQS stays on its start index and the later states still train the
// lanes. Both check the training references, the count of pulses and that
// every exit was granted late.
PMR_TEST(sweep_no_pulse) {
  CtrlConfig config;
  config.exit_hold = 5;
  TrainEnv env(args.seed, config);
  Bench &b = env.bench;
  bool retry_votes = args.seed % 2;
  env.dram.randomize(16, 40, 16, 40);
  env.cfg.wl_votes = 0;
  env.cfg.retry_max = 1;
  env.cfg.wl_votes_wide = retry_votes ? 9 : 0;
  random_starts(env);
  b.power_on();
  env.configure();
  b.apb_write(PMR_LANE_FALLBACK, PMR_LANE_FALLBACK_MASK);
  b.apb_write(PMR_PI_FALLBACK, PMR_PI_FALLBACK_MASK);
  unsigned held_before = env.ctrl.exits_held;
  env.start_boot();
  env.check(env.wait_done());

  const int opening[4] = {ctrl::kMprExit, ctrl::kWlExit, ctrl::kWlEnter,
                          ctrl::kWlExit};
  for (int i = 0; i < 4; i++)
    if (env.ctrl.cmds.size() <= size_t(i) ||
        (env.ctrl.cmds[size_t(i)].cmd & 0xF) != opening[i]) {
      env.fail("command %d of the boot is not opcode %d", i, opening[i]);
      break;
    }
  size_t pulses = count_cmds(env.ctrl, ctrl::kWlPulse);
  size_t want_pulses = retry_votes ? 128 * 9 : 0;
  if (pulses != want_pulses)
    env.fail("%zu WL_PULSE sent, expected %zu", pulses, want_pulses);
  size_t exits = count_cmds(env.ctrl, ctrl::kMprExit) +
                 count_cmds(env.ctrl, ctrl::kWlExit);
  unsigned held = env.ctrl.exits_held - held_before;
  b.info("%zu exits, %u granted after the hold", exits, held);
  if (held != exits) env.fail("%u of %zu exits granted late", held, exits);

  uint32_t sticky = b.apb_read(PMR_STICKY);
  uint32_t lane_fallback = b.apb_read(PMR_LANE_FALLBACK);
  uint32_t pi_fallback = b.apb_read(PMR_PI_FALLBACK);
  uint32_t want_set = PMR_STK_WL_FAIL | PMR_STK_RETRY |
                      (retry_votes ? 0u : PMR_STK_FALLBACK);
  uint32_t want_clear = retry_votes ? PMR_STK_FALLBACK : 0u;
  if ((sticky & want_set) != want_set || (sticky & want_clear))
    env.fail("STICKY 0x%04x, expected 0x%04x set and 0x%04x clear", sticky,
             want_set, want_clear);
  uint32_t want_lanes = retry_votes ? 0u : PMR_LANE_FALLBACK_MASK;
  uint32_t want_pis = retry_votes ? 0u : kWritePis;
  if (lane_fallback != want_lanes || pi_fallback != want_pis)
    env.fail("LANE_FALLBACK 0x%x PI_FALLBACK 0x%04x, expected 0x%x 0x%04x",
             lane_fallback, pi_fallback, want_lanes, want_pis);
  for (int l = 0; l < dram::kLanes; l++) {
    if (env.seen[l].wl_ok != retry_votes)
      env.fail("lane %d WL_OK %d", l, env.seen[l].wl_ok);
    if (!retry_votes) {
      int pi = dram::pi_wdqs(l);
      check_parked(env, "write DQS after the fallback", pi, snapshot(env, pi),
                   env.cfg.start[pi]);
    }
  }
  return env.finish();
}

// READS AT THE LARGEST ARRIVAL WINDOW
// LAT_MAX is 255 and every burst comes 255 cycles after its command. The
// first boot must match the training references with no PROTO, and every
// read must retire at exactly 255 cycles. The second boot drops some bursts
// and delays others to 256 cycles, on points away from every eye and edge:
// those reads expire at the end of the window, PROTO is raised, the late
// bursts are dropped, and the results still match the references.
PMR_TEST(lat_max_late) {
  CtrlConfig config;
  config.lat_max = 255;
  config.lat_fixed = true;
  config.lat_value = 255;
  TrainEnv env(args.seed, config);
  Bench &b = env.bench;
  env.enforce_time = false;
  env.dram.randomize(16, 40, 16, 40);
  b.power_on();
  env.configure();
  env.start_boot();
  env.check(env.wait_done());
  if (env.ctrl.proto_events) env.fail("%u PROTO events", env.ctrl.proto_events);
  unsigned off_age = 0, reads = 0;
  for (const ReadRecord &r : env.ctrl.reads)
    for (int l = 0; l < dram::kLanes; l++) {
      reads++;
      if (!r.retired[l] || r.retired_at[l] - r.taken != 255) off_age++;
    }
  b.info("%u bursts expected, %u not retired at age 255", reads,
         off_age);
  if (!reads || off_age) env.fail("%u of %u reads not retired at 255 cycles",
                                  off_age, reads);

  // expired reads at the largest age
  const int read_count = int(env.cfg.reads);
  const int votes = int(env.cfg.wl_votes);
  for (int l = 0; l < dram::kLanes; l++) {
    const DramLane &d = env.dram.lane[l];
    int edge = int(dram::wrap(-d.skew) + 0.5) % 128;
    int solid = (edge + 32 + 32 * (l % 2)) % 128;
    int rd_far = int(dram::wrap(d.rd_center + 64));
    int wr_far = int(dram::wrap(env.dram.wr_center(l, 0.0) + 64));
    FaultKind kind = l % 2 ? FAULT_LATE : FAULT_DROP;
    env.ctrl.faults.push_back(
        {kind, ctrl::kWlPulse, unsigned(solid * votes + 1), l, 1});
    env.ctrl.faults.push_back(
        {kind, ctrl::kMprRead, unsigned(rd_far * read_count + 2), l, 1});
    env.ctrl.faults.push_back(
        {kind, ctrl::kPatRead, unsigned(wr_far * read_count + 3), l, 1});
  }
  env.start_boot();
  env.check(env.wait_done());
  b.info("%u faults applied, %u PROTO events", env.ctrl.faults_applied,
         env.ctrl.proto_events);
  if (env.ctrl.faults_applied != env.ctrl.faults.size())
    env.fail("only %u of %zu faults reached a command",
             env.ctrl.faults_applied, env.ctrl.faults.size());
  expect_sticky(env, PMR_STK_PROTO, "PROTO");
  // A late burst can meet the window of the next read of its lane, so only
  // the dropped bursts are sure to leave a read without one.
  unsigned expired = 0, dropped = 0;
  for (const ReadRecord &r : env.ctrl.reads)
    for (int l = 0; l < dram::kLanes; l++)
      expired += r.retired[l] && !r.matched[l];
  for (const Fault &f : env.ctrl.faults) dropped += f.kind == FAULT_DROP;
  b.info("%u reads expired", expired);
  if (expired < dropped)
    env.fail("%u reads expired for %u dropped bursts", expired, dropped);
  return env.finish();
}

namespace {

const unsigned kTonePhases = 16;     // tone edges in one turn of the activity divider
const int kClkSlots = 64;            // places of a tone edge within a clk period
const uint64_t kAlignToneCycles = 1u << 16;
const uint64_t kPollLead = 400;      // first poll ahead of the expiry or verdict
const uint64_t kLostClearCycles = 2000;
const uint64_t kResetWaitCycles = 1024;  // release to a BOOT write past the wait
const int64_t kRetryDelay = 512;     // expiry to the request of the retry
const int64_t kRetryDelaySlack = 24; // polls and the tone synchronizers

// Steps the bench to a rising tone edge whose count is phase modulo
// kTonePhases and that falls in the given slot after a rising clk edge.
bool wait_tone_phase(Bench &b, unsigned phase, int slot) {
  double period = 1.0e6 / b.cfg.clk_mhz;
  double last_rise = -1.0;
  uint64_t limit = b.tone_cycles + kAlignToneCycles;
  while (b.tone_cycles < limit) {
    uint64_t clk_before = b.clk_cycles, tone_before = b.tone_cycles;
    b.step();
    if (b.clk_cycles != clk_before) last_rise = b.now_ps;
    if (b.tone_cycles == tone_before || last_rise < 0.0 ||
        b.tone_cycles % kTonePhases != phase)
      continue;
    if (int((b.now_ps - last_rise) / period * kClkSlots) == slot) return true;
  }
  return false;
}

// SHORT WINDOWS CUT AT THEIR END
// A first boot measures the short count. Every later boot is written either
// in DONE, as a recalibration whose tone check runs in RECHECK, or in IDLE
// after a pulse of rst_n, which leaves no table valid and the registers at
// their reset values, so that the check runs in TONE. The settings are then
// written again. The tone budget ends at or next to the end of the short
// window, so that the window is withdrawn while the tone side still counts,
// or between the fall of its gate and its report. Once the expiry shows in
// WDOG_STATUS, WDOG1 is set back to its reset value, so that the retry runs
// to its end. The budget is found by bisection between the measured count
// less 64 cycles and the count plus 400, then the two budgets either side
// are run as well (not from IDLE with --quick). Every boot must reach DONE,
// match the calibration reference, and count a short window within two of
// the ideal, so that no report of the cut window is taken for the retry. An
// expiry must come with RETRY unless it came at the edge of the verdict,
// which may hold for one budget only, outcomes may only go from cut to
// whole as the budget grows, and both must be seen. A boot with the reset
// budget first gives the latency of a clean check, from the BOOT write to
// the first STATUS poll past TONE or RECHECK. A check that was cut and
// retried must end 512 +/- 24 cycles after the clean latency plus its
// budget, because the retry is requested about 512 cycles after the expiry.
int run_tone_cut_scan(const TestArgs &args, bool from_idle) {
  std::mt19937_64 rng(args.seed);
  calref::Config ref;
  ref.sample_log2 = kFastLog2 + 1;
  ref.qmax = kQmaxLong;
  BenchConfig config;
  config.seed = args.seed;
  config.tone_mhz = kToneMhz;
  CalEnv env(config, rng());
  env.ref = ref;
  Bench &b = env.bench;
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    env.bank.make_ideal(pi);
    env.start_index[pi] = int(rng() % 128);
  }
  pmr_set_watchdog(40 * fast_boot_cycles());
  const uint32_t retry_cfg =
      (PMR_RETRY_CFG_RESET & ~PMR_RETRY_MAX_MASK) | PMR_RETRY_MAX(1);

  b.power_on();
  env.configure();
  b.apb_write(PMR_RETRY_CFG, retry_cfg);
  env.start_boot(0);
  env.wait_done(2 * fast_boot_cycles());
  BootExpect expect;
  BootOutcome first;
  env.check_boot(expect, first);
  int count = int(first.short_count);

  // Every BOOT write waits for a tone edge of one count modulo 16 and one
  // place within the clk period, both drawn per seed. The tone runs apart
  // from clk, so without it a count near a boundary would move by one
  // between trials and the edge of the verdict would wander between budgets.
  const unsigned tone_phase = unsigned(rng() % kTonePhases);
  const int clk_slot = int(rng() % kClkSlots);
  const uint32_t check_state = from_idle ? PMR_BOOT_TONE : PMR_BOOT_RECHECK;
  b.info("%s: BOOT written at tone edge %u of %u, slot %d of %d after clk",
         from_idle ? "boots from IDLE" : "recalibrations", tone_phase,
         kTonePhases, clk_slot, kClkSlots);

  // rst_n, then the settings it cleared. The first short window request
  // after a reset waits about 512 cycles, and the time from a BOOT write
  // inside that wait to the request is not given, so the write comes later.
  auto reach_idle = [&](int budget) -> bool {
    b.set_rst_n(false);
    b.run_clk(4);
    b.set_rst_n(true);
    uint64_t released = b.clk_cycles;
    b.run_clk(8);
    env.configure();
    b.apb_write(PMR_RETRY_CFG, retry_cfg);
    uint64_t limit = b.clk_cycles + kLostClearCycles;
    uint32_t status = b.apb_read(PMR_STATUS);
    while ((status & PMR_STATUS_TONE_LOST) && b.clk_cycles < limit)
      status = b.apb_read(PMR_STATUS);
    uint32_t valid = b.apb_read(PMR_TABLE_VALID);
    if (b.clk_cycles < released + kResetWaitCycles)
      b.run_clk(released + kResetWaitCycles - b.clk_cycles);
    if (PMR_STATUS_STATE(status) == PMR_BOOT_IDLE && valid == 0 &&
        !(status & (PMR_STATUS_BUSY | PMR_STATUS_INIT_DONE |
                    PMR_STATUS_TONE_LOST)))
      return true;
    b.error("budget %d: STATUS 0x%08x TABLE_VALID 0x%04x after rst_n, "
            "expected IDLE with the tone present and no valid table",
            budget, status, valid);
    return false;
  };

  // BOOT write to the first poll past the tone check, 0 on a failure
  auto tone_check = [&](int budget, uint32_t wdog) -> uint64_t {
    if (from_idle && !reach_idle(budget)) return 0;
    b.apb_write(PMR_WDOG(PMR_WDOG_TONE), wdog);
    b.apb_write(PMR_STICKY, PMR_STK_ALL);
    b.apb_write(PMR_WDOG_STATUS, PMR_WDOG_STATUS_MASK);
    env.probe.clear();
    if (!wait_tone_phase(b, tone_phase, clk_slot)) {
      b.error("budget %d: no tone edge in slot %d of the clk period", budget,
              clk_slot);
      return 0;
    }
    b.apb_write(PMR_CTRL, PMR_CTRL_BOOT);
    uint64_t written = b.clk_cycles;
    b.run_clk(uint64_t(std::min(budget, count)) - kPollLead);
    uint64_t limit = written + 2 * uint64_t(count) + wdog + 4000;
    bool restored = false;
    for (int poll = 0; b.clk_cycles < limit; poll++) {
      uint32_t status = b.apb_read(PMR_STATUS);
      if (PMR_STATUS_STATE(status) != check_state) {
        if (poll > 0) return b.clk_cycles - written;
        b.error("budget %d: STATUS 0x%08x at the first poll, %llu cycles "
                "after the BOOT write",
                budget, status, (unsigned long long)(b.clk_cycles - written));
        return 0;
      }
      bool expired =
          b.apb_read(PMR_WDOG_STATUS) & PMR_WDOG_BIT(PMR_WDOG_TONE);
      if (expired && !restored) {
        b.apb_write(PMR_WDOG(PMR_WDOG_TONE), PMR_WDOG_RESET(PMR_WDOG_TONE));
        restored = true;
      }
    }
    b.error("budget %d: still in the tone check %llu cycles after the BOOT "
            "write",
            budget, (unsigned long long)(b.clk_cycles - written));
    return 0;
  };

  // latency of a clean check
  uint64_t clean = tone_check(count, PMR_WDOG_RESET(PMR_WDOG_TONE));
  if (!clean) return int(b.errors());
  env.wait_done(4 * fast_boot_cycles());
  BootOutcome reference;
  env.check_boot(expect, reference);
  uint32_t clean_sticky = b.apb_read(PMR_STICKY);
  b.info("clean check left after %llu cycles, TONE_SHORT %u, STICKY 0x%04x",
         (unsigned long long)clean, reference.short_count, clean_sticky);
  if (clean_sticky & (PMR_STK_WDOG | PMR_STK_RETRY))
    b.error("STICKY 0x%04x after a check with the reset budget",
            clean_sticky);

  // 2 cut and retried, 1 expiry on the edge of the verdict, 0 whole
  std::map<int, int> outcome;
  auto trial = [&](int budget) -> int {
    if (outcome.count(budget)) return outcome[budget];
    uint64_t leave = tone_check(budget, uint32_t(budget));
    env.wait_done(4 * fast_boot_cycles());
    BootOutcome out;
    env.check_boot(expect, out);
    uint32_t sticky = b.apb_read(PMR_STICKY);
    bool expired = b.apb_read(PMR_WDOG_STATUS) & PMR_WDOG_BIT(PMR_WDOG_TONE);
    bool retried = sticky & PMR_STK_RETRY;
    int result = expired ? (retried ? 2 : 1) : 0;
    b.info("budget %d (count %+d): TONE_SHORT %u, STICKY 0x%04x, outcome %d, "
           "left after %llu cycles",
           budget, budget - count, out.short_count, sticky, result,
           (unsigned long long)leave);
    if (sticky & PMR_STK_RECAL_REFUSED)
      b.error("budget %d: recalibration refused", budget);
    if (retried && !expired && !(sticky & PMR_STK_TABLE_FAIL))
      b.error("budget %d: RETRY without an expiry or a failed table", budget);
    if (result == 2 && leave) {
      int64_t offset = int64_t(leave) - int64_t(clean) - budget;
      b.info("budget %d: retry verdict %lld cycles after the end of the "
             "budget would give it",
             budget, (long long)offset);
      if (offset < kRetryDelay - kRetryDelaySlack ||
          offset > kRetryDelay + kRetryDelaySlack)
        b.error("budget %d: tone check left %lld cycles later than a clean "
                "check plus the budget, expected %lld +/- %lld",
                budget, (long long)offset, (long long)kRetryDelay,
                (long long)kRetryDelaySlack);
    }
    outcome[budget] = result;
    return result;
  };

  int low = count - 64, high = count + 400;
  if (trial(low) != 2 || trial(high) != 0) {
    b.error("budgets %d and %d do not bracket the end of the short window",
            low, high);
    return int(b.errors());
  }
  while (high - low > 1) {
    int middle = (low + high) / 2;
    if (trial(middle) == 2)
      low = middle;
    else
      high = middle;
  }
  if (!(from_idle && args.quick))
    for (int budget = low - 2; budget <= high + 2; budget++) trial(budget);

  int last = 2, edges = 0;
  for (const auto &item : outcome) {
    if (item.second > last)
      b.error("budget %d gives outcome %d after %d at a smaller budget",
              item.first, item.second, last);
    last = item.second;
    edges += item.second == 1;
  }
  if (edges > 1) b.error("%d budgets expire on the edge of the verdict", edges);
  b.info("last cut budget %d, first whole budget %d, count %d", low, high,
         count);
  return int(b.errors());
}

}  // namespace

// RECALIBRATIONS CUT AT THE END OF THE SHORT WINDOW
// The scan above with every BOOT written in DONE, so that the tone check
// runs in RECHECK with init_done high.
PMR_TEST(tone_cut_scan) { return run_tone_cut_scan(args, false); }

// BOOTS FROM IDLE CUT AT THE END OF THE SHORT WINDOW
// The scan above with every BOOT written in IDLE after rst_n, so that the
// tone check runs in TONE. With --quick the budgets either side of the edge
// are left out.
PMR_TEST(boot_tone_cut_scan) { return run_tone_cut_scan(args, true); }
