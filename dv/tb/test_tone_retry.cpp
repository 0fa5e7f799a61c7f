#include <algorithm>
#include <cstdio>
#include <random>
#include <vector>

#include "../../sw/pmr_regs.h"
#include "cal_env.h"
#include "train_env.h"

namespace {

const int kCalLog2 = 7;
const uint64_t kBootAt = 1024;         // CTRL.BOOT write, cycles after power-on
const uint64_t kBootCycles = 400000;   // bound on one boot of 128 samples
const uint64_t kPollCycles = 256;
const int kStartPolls = 8;
const uint64_t kLastRead = 1024;       // last ATTEMPT read before the expiry
const uint64_t kExpirySlack = 10;      // budget end to the expiry seen
const int64_t kRetryWait = 512;
const int64_t kWaitSlack = 24;
const uint64_t kCloseIn = 2048;        // back-to-back polls ahead of the end of TONE
const uint32_t kLowBudget = 2000;
const uint32_t kHighMargin = 2500;     // below T_clean

bool left_tone(uint32_t status) {
  return PMR_STATUS_STATE(status) > PMR_BOOT_TONE;
}

// Power-on, registers, then the BOOT write at a fixed clk cycle after the
// power-on. The tone runs on through the power-on, so its phase at the
// write differs by boot and the tone check may move by a cycle or two.
// The write comes after the wait of about 512 cycles that holds back the
// first short window request after a reset, because the time from a BOOT
// write inside that wait to the request is not given. Returns the cycle of
// the write.
uint64_t boot_after_power_on(CalEnv &env, unsigned retries, uint32_t budget) {
  Bench &b = env.bench;
  b.power_on();
  uint64_t on = b.clk_cycles;
  env.configure();
  b.apb_write(PMR_RETRY_CFG, (PMR_RETRY_CFG_RESET & ~PMR_RETRY_MAX_MASK) |
                                 PMR_RETRY_MAX(retries));
  b.apb_write(PMR_WDOG(PMR_WDOG_TONE), budget);
  b.apb_write(PMR_WDOG_STATUS, PMR_WDOG_STATUS_MASK);
  if (b.clk_cycles >= on + kBootAt)
    b.error("setup took %llu cycles, BOOT is due at %llu",
            (unsigned long long)(b.clk_cycles - on),
            (unsigned long long)kBootAt);
  else
    b.run_clk(on + kBootAt - b.clk_cycles);
  env.probe.clear();
  env.cal_end_seen = false;
  b.apb_write(PMR_CTRL, PMR_CTRL_BOOT);
  env.boot_tone_start = b.tone_cycles;
  return b.clk_cycles;
}

// A table failure at 128 samples is reported with its flags, never skipped.
void check_done(CalEnv &env, const char *when, uint32_t want_set,
                uint32_t want_wdog) {
  Bench &b = env.bench;
  if (!env.wait_done(kBootCycles)) return;
  BootExpect expect;
  BootOutcome out;
  env.check_boot(expect, out);
  uint32_t sticky = b.apb_read(PMR_STICKY);
  uint32_t wdog = b.apb_read(PMR_WDOG_STATUS);
  uint32_t want_clear = PMR_STK_TONE_BAND | PMR_STK_TONE_RATIO |
                        PMR_STK_TONE_LOST | PMR_STK_TABLE_FAIL |
                        PMR_STK_FALLBACK;
  if (sticky & PMR_STK_TABLE_FAIL)
    b.error("%s: TABLE_FAIL, FAIL_MONO/GAP/SPAN 0x%04x/0x%04x/0x%04x", when,
            b.apb_read(PMR_FAIL_MONO), b.apb_read(PMR_FAIL_GAP),
            b.apb_read(PMR_FAIL_SPAN));
  if ((sticky & want_set) != want_set || (sticky & want_clear))
    b.error("%s: STICKY 0x%04x, expected 0x%04x set and 0x%04x clear", when,
            sticky, want_set, want_clear);
  if (out.valid != PMR_PI_MASK)
    b.error("%s: TABLE_VALID 0x%04x, TONE_SHORT %u", when, out.valid,
            out.short_count);
  if (wdog != want_wdog)
    b.error("%s: WDOG_STATUS 0x%02x, expected 0x%02x", when, wdog, want_wdog);
}

}  // namespace

// TONE RETRY AFTER A WATCHDOG 1 EXPIRY
// Short boots of 128 samples. A first boot with the reset WDOG1 gives
// T_clean, the cycles from the BOOT write to the first poll out of TONE.
// Each trial then powers on again, sets RETRY_MAX to 1 to 3 by seed and
// WDOG1 to a budget of 2,000 to T_clean - 2,500 cycles (three budgets, one
// with --quick), writes BOOT at the same point and sets WDOG1 back to its
// reset value once the expiry shows. Checked: ATTEMPT 0 and RECOV_STATE
// IDLE while the budget runs, read again in its last 1,024 cycles, the
// expiry in WDOG_STATUS within 10 cycles of the budget, ATTEMPT 1 in every
// poll of the wait that finds RETRY, RETRY, ATTEMPT 1 and RECOV_STATE
// RETRY in the retry, TONE left 512 +/- 24 cycles later than T_clean plus
// the budget, and a boot that matches the calibration reference with all
// 13 tables valid, no tone verdict and no TABLE_FAIL.
PMR_TEST(tone_retry_wait) {
  std::mt19937_64 rng(args.seed);
  BenchConfig config;
  config.seed = args.seed;
  config.tone_mhz = kToneMhz;
  CalEnv env(config, rng());
  env.ref.sample_log2 = kCalLog2;
  env.ref.qmax = kQmaxLong;
  Bench &b = env.bench;
  // Ideal curves with no offset keep the 128-sample tables clear of the gap
  // limit, so that no calibration retry follows the tone retry.
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    env.bank.make_ideal(pi);
    env.start_index[pi] = int(rng() % 128);
  }
  unsigned retries = 1 + unsigned(args.seed % 3);
  int trials = args.quick ? 1 : 3;
  pmr_set_watchdog(uint64_t(trials + 1) * 3 * kBootCycles);

  // boot with the reset budget
  uint64_t write = boot_after_power_on(env, retries,
                                       PMR_WDOG_RESET(PMR_WDOG_TONE));
  uint64_t leave = 0;
  while (!leave && b.clk_cycles < write + kBootCycles)
    if (left_tone(b.apb_read(PMR_STATUS))) leave = b.clk_cycles;
  if (!leave) {
    b.error("first boot still in TONE after %llu cycles",
            (unsigned long long)kBootCycles);
    return int(b.errors());
  }
  uint64_t clean = leave - write;
  b.info("T_clean %llu cycles, RETRY_MAX %u", (unsigned long long)clean,
         retries);
  check_done(env, "first boot", PMR_STK_BOOT_DONE, 0);
  if (clean < kLowBudget + kHighMargin + 3) {
    b.error("T_clean %llu leaves no budget range", (unsigned long long)clean);
    return int(b.errors());
  }

  // budgets spread over the range, one per part
  std::vector<uint32_t> budgets;
  uint32_t span = uint32_t(clean) - kHighMargin - kLowBudget;
  for (int i = 0; i < trials; i++)
    budgets.push_back(kLowBudget + span * i / trials +
                      uint32_t(rng() % (span / trials + 1)));

  for (uint32_t budget : budgets) {
    char when[64];
    std::snprintf(when, sizeof when, "budget %u", budget);
    write = boot_after_power_on(env, retries, budget);
    uint64_t end = write + budget;

    // The boot request reaches the sequencer a few cycles after the write.
    int polls = 0;
    while (polls < kStartPolls &&
           PMR_STATUS_STATE(b.apb_read(PMR_STATUS)) != PMR_BOOT_TONE)
      polls++;
    if (polls == kStartPolls) {
      b.error("%s: no TONE in %d polls after the BOOT write", when, polls);
      continue;
    }

    // budget running
    uint64_t last_read = 0;
    unsigned bad = 0;
    for (;;) {
      uint32_t status = b.apb_read(PMR_STATUS);
      uint32_t recov = b.apb_read(PMR_RECOV_STATUS);
      uint32_t wdog = b.apb_read(PMR_WDOG_STATUS);
      last_read = b.clk_cycles;
      if ((PMR_STATUS_STATE(status) != PMR_BOOT_TONE ||
           PMR_RECOV_ATTEMPT(recov) != 0 ||
           PMR_RECOV_STATE(recov) != PMR_RECOV_IDLE || wdog) &&
          bad++ < 3)
        b.error("%s: cycle %llu: STATUS 0x%08x RECOV_STATUS 0x%06x "
                "WDOG_STATUS 0x%02x, expected TONE, ATTEMPT 0, IDLE, none",
                when, (unsigned long long)(last_read - write), status, recov,
                wdog);
      if (last_read >= end - kLastRead / 2) break;
      b.run_clk(std::min(kPollCycles, end - kLastRead / 2 - last_read));
    }
    if (last_read + kLastRead < end || last_read >= end)
      b.error("%s: last ATTEMPT read at cycle %llu, not in the last %llu "
              "cycles of the budget",
              when, (unsigned long long)(last_read - write),
              (unsigned long long)kLastRead);

    // expiry
    uint64_t seen = 0;
    while (!seen && b.clk_cycles < end + kPollCycles)
      if (b.apb_read(PMR_WDOG_STATUS) & PMR_WDOG_BIT(PMR_WDOG_TONE))
        seen = b.clk_cycles;
    b.apb_write(PMR_WDOG(PMR_WDOG_TONE), PMR_WDOG_RESET(PMR_WDOG_TONE));
    if (!seen) {
      b.error("%s: no expiry in WDOG_STATUS by cycle %llu", when,
              (unsigned long long)(b.clk_cycles - write));
      continue;
    }
    if (seen < end || seen > end + kExpirySlack)
      b.error("%s: expiry seen at cycle %llu, expected %u to %llu", when,
              (unsigned long long)(seen - write), budget,
              (unsigned long long)(budget + kExpirySlack));

    // The retry must show in ATTEMPT by the edge that sets RETRY, so every
    // poll of the wait that finds RETRY must find ATTEMPT 1 as well.
    uint64_t wait_end = seen + uint64_t(kRetryWait - kWaitSlack);
    unsigned wait_polls = 0, retry_seen = 0;
    bad = 0;
    while (b.clk_cycles < wait_end) {
      uint32_t sticky = b.apb_read(PMR_STICKY);
      uint32_t recov = b.apb_read(PMR_RECOV_STATUS);
      wait_polls++;
      if (!(sticky & PMR_STK_RETRY)) continue;
      retry_seen++;
      if (PMR_RECOV_ATTEMPT(recov) != 1 && bad++ < 3)
        b.error("%s: cycle %llu after the expiry: STICKY 0x%04x with RETRY "
                "but RECOV_STATUS 0x%06x, expected ATTEMPT 1",
                when, (unsigned long long)(b.clk_cycles - seen), sticky,
                recov);
    }

    // retry, with back-to-back polls near its expected end
    uint64_t due = write + clean + budget + uint64_t(kRetryWait);
    uint64_t retry_from = seen + uint64_t(kRetryWait + kWaitSlack);
    unsigned retry_polls = 0;
    bad = 0;
    leave = 0;
    while (!leave && b.clk_cycles < due + kCloseIn) {
      uint32_t status = b.apb_read(PMR_STATUS);
      if (left_tone(status)) {
        leave = b.clk_cycles;
        break;
      }
      if (b.clk_cycles + kPollCycles >= due - kCloseIn) continue;
      if (b.clk_cycles >= retry_from) {
        uint32_t sticky = b.apb_read(PMR_STICKY);
        uint32_t recov = b.apb_read(PMR_RECOV_STATUS);
        retry_polls++;
        if ((PMR_STATUS_STATE(status) != PMR_BOOT_TONE ||
             !(sticky & PMR_STK_RETRY) || PMR_RECOV_ATTEMPT(recov) != 1 ||
             PMR_RECOV_STATE(recov) != PMR_RECOV_RETRY) &&
            bad++ < 3)
          b.error("%s: cycle %llu of the retry: STATUS 0x%08x STICKY 0x%04x "
                  "RECOV_STATUS 0x%06x, expected TONE, RETRY, ATTEMPT 1, "
                  "RETRY state",
                  when, (unsigned long long)(b.clk_cycles - seen), status,
                  sticky, recov);
      }
      b.run_clk(kPollCycles);
    }
    if (!retry_polls)
      b.error("%s: no poll in TONE from %lld cycles after the expiry", when,
              (long long)(kRetryWait + kWaitSlack));
    if (!leave) {
      b.error("%s: still in TONE at cycle %llu, due at %llu", when,
              (unsigned long long)(b.clk_cycles - write),
              (unsigned long long)(due - write));
      continue;
    }
    int64_t offset = int64_t(leave - write) - int64_t(clean) - int64_t(budget);
    b.info("%s: expiry seen at %llu, TONE left at %llu, offset %lld, "
           "RETRY in %u of %u polls of the wait, %u polls in the retry",
           when, (unsigned long long)(seen - write),
           (unsigned long long)(leave - write), (long long)offset,
           retry_seen, wait_polls, retry_polls);
    if (offset < kRetryWait - kWaitSlack || offset > kRetryWait + kWaitSlack)
      b.error("%s: TONE left at cycle %llu, offset %lld from T_clean %llu "
              "plus the budget, expected %lld to %lld",
              when, (unsigned long long)(leave - write), (long long)offset,
              (unsigned long long)clean, (long long)(kRetryWait - kWaitSlack),
              (long long)(kRetryWait + kWaitSlack));

    check_done(env, when, PMR_STK_BOOT_DONE | PMR_STK_WDOG | PMR_STK_RETRY,
               PMR_WDOG_BIT(PMR_WDOG_TONE));
  }
  return int(b.errors());
}
