#include <cmath>
#include <cstdio>
#include <random>
#include <stdexcept>

#include "../../sw/pmr_regs.h"
#include "cal_env.h"

namespace {

const int kSlowLog2 = 6;
const int kFastLog2 = 10;
const int kFastRounds = 8;
const int kFreqCountSlack = 2;
const uint32_t kShortFieldMax = 0x1FFFF;  // TONE_SHORT is 17 bits wide

double ideal_count(const Bench &bench, int log2_cycles) {
  return std::ldexp(bench.cfg.clk_mhz / bench.cfg.tone_mhz, log2_cycles);
}

// A tone in [low, high] MHz whose ideal counts, give or take two, pass the
// band and both ratio checks of cfg.
double pick_tone_between(const calref::Config &cfg, double clk_mhz, double low,
                         double high, std::mt19937_64 &rng) {
  std::uniform_real_distribution<double> band(low, high);
  int long_log2 =
      calref::effective_log2(cfg.sample_log2) + calref::kLongExtraLog2;
  for (int attempt = 0; attempt < 100000; attempt++) {
    double tone = band(rng);
    long short_ideal =
        std::lround(std::ldexp(clk_mhz / tone, calref::kShortLog2));
    long long_ideal = std::lround(std::ldexp(clk_mhz / tone, long_log2));
    bool good = true;
    for (long d = -kFreqCountSlack; d <= kFreqCountSlack && good; d++)
      good = calref::band_ok(short_ideal + d, cfg) &&
             calref::short_ratio_ok(short_ideal + d, cfg) &&
             calref::long_ratio_ok(long_ideal + d, cfg);
    if (good) return tone;
  }
  throw std::runtime_error("no tone in the range passes the tone checks");
}

// SLOW TONE, ONE BOOT
// Returns the short count as read, after checking the band verdict against
// the ideal count, which may not fit the 17-bit field.
uint32_t slow_tone_boot(uint64_t seed, double tone_mhz) {
  std::mt19937_64 rng(seed);
  BenchConfig cfg;
  cfg.seed = seed;
  cfg.tone_mhz = tone_mhz;
  CalEnv env(cfg, rng());
  env.ref.sample_log2 = kSlowLog2;
  env.ref.qmax = 8;
  Bench &bench = env.bench;
  random_models(env.bank, 1.0, rng);

  double ideal = ideal_count(bench, calref::kShortLog2);
  uint64_t budget = static_cast<uint64_t>(ideal) +
                    128ull * ((1ull << kSlowLog2) + 200) * 4 + 100000;
  bench.power_on();
  env.configure();
  env.start_boot(0);
  env.wait_done(budget);

  uint32_t status = bench.apb_read(PMR_STATUS);
  uint32_t sticky = bench.apb_read(PMR_STICKY);
  uint32_t count = bench.apb_read(PMR_TONE_SHORT);
  uint32_t valid = bench.apb_read(PMR_TABLE_VALID);
  bool band = ideal >= env.ref.band_min + kFreqCountSlack &&
              ideal <= env.ref.band_max - kFreqCountSlack;
  bench.info("tone %.3f MHz: N_S ideal %.1f, TONE_SHORT %u, STICKY 0x%04x",
             tone_mhz, ideal, count, sticky);

  if (PMR_STATUS_STATE(status) != PMR_BOOT_DONE)
    bench.error("STATUS 0x%08x, boot not in DONE", status);
  if (sticky & PMR_STK_TONE_LOST)
    bench.error("STICKY.TONE_LOST set on a %.3f MHz tone", tone_mhz);
  if (band) {
    bench.error("tone %.3f MHz was meant to lie outside the band", tone_mhz);
  } else {
    if (!(sticky & PMR_STK_TONE_BAND))
      bench.error("STICKY.TONE_BAND clear, N_S %.1f is outside the band",
                  ideal);
    if (status & PMR_STATUS_TONE_OK) bench.error("STATUS.TONE_OK set");
    if (valid != 0) bench.error("TABLE_VALID 0x%04x", valid);
    if (env.probe.result_count() != 0)
      bench.error("%d sweep results after a band failure",
                  env.probe.result_count());
  }

  // a count that fits must be exact, one that does not must not read in band
  if (ideal < kShortFieldMax - kFreqCountSlack) {
    if (std::fabs(count - ideal) > kFreqCountSlack)
      bench.error("TONE_SHORT %u, ideal %.1f", count, ideal);
  } else if (count <= env.ref.band_max) {
    bench.error("TONE_SHORT %u for N_S %.1f reads at or below BAND_MAX",
                count, ideal);
  }
  BootExpect expect;
  BootOutcome out;
  env.check_starts(expect, out);
  return count;
}

}  // namespace

// SHORT COUNT AT THE TOP OF ITS FIELD
// At 26.25 MHz the short window counts about 199,700 clk cycles, which
// taken modulo 2^17 would land inside the band. At 40.5 MHz the count still
// fits the field.
PMR_TEST(tone_count_wrap) {
  const double tones[] = {26.25, 40.5};
  pmr_set_watchdog(700000);
  for (int i = 0; i < 2; i++) slow_tone_boot(args.seed + i, tones[i]);
  return static_cast<int>(pmr_total_errors());
}

// RESTARTED LONG WINDOW ON A FAST TONE
// rst_n in early CAL leaves the long window of the cut sweep open in the tone
// domain, and the next boot's long window must be counted on its own. The
// tone runs near 2.5 times clk. The cut follows the request by a fixed number
// of tone edges, so at this ratio a gap of fewer than four tone cycles
// between the two windows can fall between two clk edges, which it cannot
// at ratios near 3.5.
PMR_TEST(tone_fast_restart) {
  std::mt19937_64 rng(args.seed);
  calref::Config ref;
  ref.sample_log2 = kFastLog2;
  ref.qmax = 16;
  ref.band_min = 24000;
  ref.band_max = 28500;
  BenchConfig cfg;
  cfg.seed = args.seed;
  cfg.tone_mhz = pick_tone_between(ref, cfg.clk_mhz, 195.0, 205.0, rng);
  CalEnv env(cfg, rng());
  env.ref = ref;
  Bench &bench = env.bench;
  random_models(env.bank, 1.0, rng);
  uint64_t long_tone = 128ull << kFastLog2;
  uint64_t boot_budget = 400000;
  int rounds = args.quick ? 2 : kFastRounds;
  pmr_set_watchdog(rounds * 2 * boot_budget);
  bench.info("tone %.4f MHz", cfg.tone_mhz);

  bench.power_on();
  for (int round = 0; round < rounds; round++) {
    env.configure();
    env.start_boot(0);
    if (!env.wait_state(PMR_BOOT_CAL, boot_budget)) {
      bench.error("round %d: CAL not reached", round);
      break;
    }
    uint64_t cut_cal = bench.tone_cycles;
    bench.run_clk(500 + rng() % 4000);
    bench.set_rst_n(false);
    bench.run_clk(4);
    bench.set_rst_n(true);
    bench.run_clk(8);

    env.configure();
    env.start_boot(0);
    if (!env.wait_state(PMR_BOOT_CAL, boot_budget)) {
      bench.error("round %d: CAL of the new boot not reached", round);
      break;
    }
    // the old window must still be open when the new one is asked for
    uint64_t since = bench.tone_cycles - cut_cal;
    if (since + 1000 > long_tone)
      bench.error("round %d: new CAL %llu tone cycles after the cut one, the "
                  "old window had closed",
                  round, static_cast<unsigned long long>(since));
    env.wait_done(boot_budget);
    BootExpect expect;
    BootOutcome out;
    env.check_boot(expect, out);
    bench.info("round %d: N_L %u, ideal %.1f", round, out.long_count,
               ideal_count(bench, kFastLog2 + calref::kLongExtraLog2));
  }
  return static_cast<int>(bench.errors());
}

// LONG VERDICT OF EACH BOOT
// One tone whose long count passes the ratio check at a QMAX of 16 and
// fails it at 256, at 1,024 samples, where the tables pass their checks. Three boots, the second and third recalibrations with no reset
// between, take 256, 8 and 256, and each must follow its own long verdict
// however the boot before it ended.
PMR_TEST(long_verdict_change) {
  std::mt19937_64 rng(args.seed);
  calref::Config pass_cfg;
  pass_cfg.sample_log2 = kFastLog2;
  pass_cfg.qmax = 16;
  calref::Config fail_cfg = pass_cfg;
  fail_cfg.qmax = 256;
  int long_log2 = calref::effective_log2(kFastLog2) + calref::kLongExtraLog2;
  double tone = 0.0;
  for (int attempt = 0; attempt < 1000 && tone == 0.0; attempt++) {
    double candidate = pick_tone(pass_cfg, 80.0, rng);
    long ideal = std::lround(std::ldexp(80.0 / candidate, long_log2));
    bool fails = true;
    for (long d = -kFreqCountSlack; d <= kFreqCountSlack; d++)
      fails = fails && !calref::long_ratio_ok(ideal + d, fail_cfg);
    if (fails) tone = candidate;
  }
  BenchConfig cfg;
  cfg.seed = args.seed;
  cfg.tone_mhz = tone > 0.0 ? tone : 77.0;
  CalEnv env(cfg, rng());
  Bench &bench = env.bench;
  if (tone == 0.0) {
    bench.error("no tone passes the long check at QMAX 16 and fails at 256");
    return static_cast<int>(bench.errors());
  }
  random_models(env.bank, 0.25, rng);
  double ideal = ideal_count(bench, calref::kShortLog2);
  uint64_t budget = static_cast<uint64_t>(ideal) +
                    128ull * ((1ull << kFastLog2) + 200) * 4 + 100000;
  pmr_set_watchdog(3 * budget + 100000);
  bench.info("tone %.3f MHz", tone);

  bench.power_on();
  const unsigned qmax[3] = {256, 16, 256};
  for (int n = 0; n < 3; n++) {
    env.ref = n == 1 ? pass_cfg : fail_cfg;
    env.configure();
    bench.apb_write(PMR_STICKY, PMR_STK_ALL);
    env.start_boot(0);
    env.wait_done(budget);
    BootExpect expect;
    BootOutcome out;
    env.check_boot(expect, out);
    bench.info("boot %d at QMAX %u: TONE_LONG %u, TABLE_VALID 0x%04x", n,
               qmax[n], out.long_count, out.valid);
    if (n == 1 && out.valid == 0)
      bench.error("boot 1: no table valid, so the valid flags show nothing");
    if (out.long_ok != (n == 1))
      bench.error("boot %d: the long count %u %s the check at QMAX %u", n,
                  out.long_count, out.long_ok ? "passes" : "fails", qmax[n]);
  }
  return static_cast<int>(bench.errors());
}
