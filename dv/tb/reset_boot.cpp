#include "reset_boot.h"

#include <cmath>

#include "../../sw/pmr_regs.h"
#include "Vpmr_top.h"

namespace {

const uint64_t kIdlePolls = 200;
const uint64_t kBootEdge = 4;  // first access cycle after a release
const double kReleaseCountSlack = 2.0;

}  // namespace

bool boot_into_tone(CalEnv &env, const char *when, uint64_t cycles) {
  Bench &b = env.bench;
  b.power_on();
  b.apb_write(PMR_STICKY, PMR_STK_ALL);
  uint32_t status = b.apb_read(PMR_STATUS);
  for (uint64_t poll = 0;
       (status & PMR_STATUS_TONE_LOST) && poll < kIdlePolls; poll++)
    status = b.apb_read(PMR_STATUS);
  if (status & (PMR_STATUS_TONE_LOST | PMR_STATUS_BUSY)) {
    b.error("%s: STATUS 0x%08x after power-on", when, status);
    return false;
  }
  b.apb_write(PMR_CTRL, PMR_CTRL_BOOT);
  uint64_t polls = 0;
  while (PMR_STATUS_STATE(b.apb_read(PMR_STATUS)) != PMR_BOOT_TONE &&
         polls < kIdlePolls)
    polls++;
  if (polls == kIdlePolls) {
    b.error("%s: the boot to be cut shows no TONE", when);
    return false;
  }

  b.run_clk(cycles);
  if (PMR_STATUS_STATE(b.apb_read(PMR_STATUS)) != PMR_BOOT_TONE) {
    b.error("%s: the boot to be cut left TONE within %llu cycles", when,
            (unsigned long long)cycles);
    return false;
  }
  return true;
}

void watch_tone(CalEnv &env, const char *when, uint64_t released,
                double count_slack, FirstBoot &times) {
  Bench &b = env.bench;
  uint64_t limit = b.clk_cycles + kToneCheckCycles;
  while (b.clk_cycles < limit) {
    uint32_t state = PMR_STATUS_STATE(b.apb_read(PMR_STATUS));
    if (state == PMR_BOOT_TONE && !times.tone)
      times.tone = b.clk_cycles - released;
    if (state != PMR_BOOT_TONE && state != PMR_BOOT_IDLE) {
      times.left = b.clk_cycles - released;
      times.count = b.apb_read(PMR_TONE_SHORT);
      break;
    }
    if (state == PMR_BOOT_IDLE && times.tone) {
      b.error("%s: STATUS back in IDLE after TONE", when);
      break;
    }
  }
  b.info("%s: from the release, BOOT written at edge %llu, first poll in "
         "TONE at %llu, first poll past TONE at %llu, TONE_SHORT %u then",
         when, (unsigned long long)times.write, (unsigned long long)times.tone,
         (unsigned long long)times.left, times.count);
  if (!times.tone) b.error("%s: no STATUS poll in TONE", when);
  if (!times.left)
    b.error("%s: still in TONE %llu cycles after the release", when,
            (unsigned long long)kToneCheckCycles);
  double ideal = short_ideal(b);
  if (times.left && std::fabs(double(times.count) - ideal) > count_slack)
    b.error("%s: TONE_SHORT %u as TONE ended, ideal %.2f", when, times.count,
            ideal);
}

// A tone whose whole short window passes the band and ratio checks must
// leave BOOT_DONE alone in STICKY and all 13 tables valid. Any other tone
// must raise the cause of its own window and nothing else, and leave no
// table valid. No expiry, retry or fallback in either case.
bool check_reset_boot(CalEnv &env, const char *when, const FirstBoot &times) {
  Bench &b = env.bench;
  if (!env.wait_done(kResetCalBoot)) return false;
  BootExpect expect;
  BootOutcome out;
  env.check_boot(expect, out);

  uint32_t ideal = uint32_t(std::lround(short_ideal(b)));
  bool band = calref::band_ok(ideal, env.ref);
  bool ratio = calref::short_ratio_ok(ideal, env.ref);
  uint32_t want = PMR_STK_BOOT_DONE;
  if (!band) want |= PMR_STK_TONE_BAND;
  if (band && !ratio) want |= PMR_STK_TONE_RATIO;
  uint32_t open = !band && !ratio ? PMR_STK_TONE_RATIO : 0;
  uint32_t want_valid = band && ratio ? PMR_PI_MASK : 0;

  uint32_t sticky = b.apb_read(PMR_STICKY);
  uint32_t wdog = b.apb_read(PMR_WDOG_STATUS);
  if ((sticky & ~open) != want)
    b.error("%s: STICKY 0x%04x, expected 0x%04x for a short count of %u, "
            "TONE_SHORT %u as TONE ended",
            when, sticky, want, ideal, times.count);
  if (out.valid != want_valid)
    b.error("%s: TABLE_VALID 0x%04x, expected 0x%04x, TONE_SHORT %u, "
            "TONE_LONG %u",
            when, out.valid, want_valid, out.short_count, out.long_count);
  if (wdog) b.error("%s: WDOG_STATUS 0x%02x", when, wdog);
  b.info("%s: DONE, STICKY 0x%04x, TONE_SHORT %u, TONE_LONG %u, TABLE_VALID "
         "0x%04x, calibration %llu tone cycles",
         when, sticky, out.short_count, out.long_count, out.valid,
         (unsigned long long)out.cal_tone_cycles);
  return true;
}

void write_boot_at(CalEnv &env, const char *when, uint64_t released,
                   uint64_t edge) {
  Bench &b = env.bench;
  if (b.clk_cycles + 2 > released + edge) {
    b.error("%s: edge %llu already passed before the BOOT write", when,
            (unsigned long long)(b.clk_cycles - released));
    return;
  }
  b.run_clk(released + edge - 2 - b.clk_cycles);
  env.probe.clear();
  env.cal_end_seen = false;
  b.apb_write(PMR_CTRL, PMR_CTRL_BOOT);
  env.boot_tone_start = b.tone_cycles;
  uint64_t seen = b.clk_cycles - released;
  if (seen != edge || b.apb_cycles != 1)
    b.error("%s: BOOT write completed at edge %llu in %u access cycles, "
            "expected edge %llu in one",
            when, (unsigned long long)seen, b.apb_cycles,
            (unsigned long long)edge);
}

FirstBoot boot_at_release(CalEnv &env, const char *when,
                          const std::function<void()> &release,
                          uint32_t settle) {
  Bench &b = env.bench;
  FirstBoot times;
  release();
  uint64_t released = b.clk_cycles;
  write_boot_at(env, when, released, kBootEdge);
  times.write = b.clk_cycles - released;
  if (settle) b.apb_write(PMR_SETTLE, settle);
  watch_tone(env, when, released, kReleaseCountSlack, times);
  return times;
}
