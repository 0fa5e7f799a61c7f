#include <cmath>
#include <cstdio>
#include <random>
#include <vector>

#include "../../sw/pmr_regs.h"
#include "cal_env.h"

namespace {

const double kDramRatio = 320.0;   // DRAM clock in MHz over r
const int kSweepPoints = 41;
const double kSweepLow = 70.0;
const double kSweepHigh = 84.0;

struct ToneRun {
  double tone_mhz;
  int sample_log2;
  int qmax;
  double tone_jitter_ps;
};

uint64_t tone_boot_cycles(int log2n) {
  return (128ull * ((1ull << log2n) + 200) + 70000) * 3 / 2 + 100000;
}

// one boot on the given tone; the reference judges the verdicts
BootOutcome tone_boot(uint64_t seed, const ToneRun &run) {
  std::mt19937_64 rng(seed);
  BenchConfig cfg;
  cfg.seed = seed;
  cfg.tone_mhz = run.tone_mhz;
  cfg.tone_jitter_ps = run.tone_jitter_ps;
  CalEnv env(cfg, rng());
  env.ref.sample_log2 = run.sample_log2;
  env.ref.qmax = run.qmax;
  random_models(env.bank, 1.0, rng);

  env.bench.power_on();
  env.configure();
  env.start_boot(0);
  env.wait_done(tone_boot_cycles(run.sample_log2));
  BootExpect expect;
  BootOutcome out;
  env.check_boot(expect, out);

  uint32_t sticky = env.bench.apb_read(PMR_STICKY);
  bool accepted = out.short_ok && out.long_ok;
  if (!accepted && out.valid != 0)
    env.bench.error("TABLE_VALID 0x%04x on a rejected tone", out.valid);
  std::printf("tone %.6f MHz: N_S %u N_L %u short %s long %s, STICKY 0x%03x "
              "TABLE_VALID 0x%04x\n",
              run.tone_mhz, out.short_count, out.long_count,
              out.short_ok ? "pass" : "reject",
              !out.short_ok ? "-" : (out.long_ok ? "pass" : "reject"), sticky,
              out.valid);
  return out;
}

double ideal_short(double tone_mhz) {
  return std::ldexp(80.0 / tone_mhz, calref::kShortLog2);
}

}  // namespace

// OUT OF BAND
PMR_TEST(tone_band) {
  const double tones[] = {69.0, 85.5, 70.05, 83.95};
  const bool in_band[] = {false, false, true, true};
  pmr_set_watchdog(4 * tone_boot_cycles(6));
  int extra = 0;
  for (int i = 0; i < 4; i++) {
    ToneRun run{tones[i], 6, 8, 0.0};
    BootOutcome out = tone_boot(args.seed + i, run);
    calref::Config cfg;
    bool band = calref::band_ok(out.short_count, cfg);
    if (band != in_band[i]) {
      std::printf("ERROR tone %.2f MHz: N_S %u is %s the band\n", tones[i],
                  out.short_count, band ? "in" : "out of");
      extra++;
    }
  }
  return static_cast<int>(pmr_total_errors()) + extra;
}

// EXACT LOW-ORDER RATIOS
PMR_TEST(tone_ratio_exact) {
  // r = 320 / f_tone, and s = 2r
  const double ratios[] = {54.0 / 13.0, 129.0 / 31.0, 187.0 / 45.0,
                           533.0 / 128.0, 557.0 / 134.0};
  int log2n = args.quick ? 8 : 10;
  pmr_set_watchdog(5 * tone_boot_cycles(log2n));
  int extra = 0;
  for (int i = 0; i < 5; i++) {
    ToneRun run{kDramRatio / ratios[i], log2n, 80, 0.0};
    BootOutcome out = tone_boot(args.seed + i, run);
    if (out.short_ok && out.long_ok) {
      std::printf("ERROR r = %.6f accepted\n", ratios[i]);
      extra++;
    }
  }
  return static_cast<int>(pmr_total_errors()) + extra;
}

// NEAR THE LOW-ORDER RATIOS
PMR_TEST(tone_ratio_near) {
  const double ratios[] = {54.0 / 13.0, 129.0 / 31.0, 187.0 / 45.0,
                           533.0 / 128.0, 557.0 / 134.0};
  const double detune[] = {3e-5, -1e-4, 3e-4, -1e-3};
  int log2n = args.quick ? 8 : 10;
  int runs = args.quick ? 5 : 10;
  pmr_set_watchdog(runs * tone_boot_cycles(log2n));
  std::mt19937_64 rng(args.seed);
  int rejected = 0;
  for (int i = 0; i < runs; i++) {
    double ratio = ratios[i % 5];
    double shift = detune[(i + rng() % 4) % 4];
    ToneRun run{kDramRatio / ratio * (1.0 + shift), log2n, 80, 3.0};
    BootOutcome out = tone_boot(args.seed * 100 + i, run);
    if (!(out.short_ok && out.long_ok)) rejected++;
  }
  std::printf("tone_ratio_near: %d of %d rejected\n", rejected, runs);
  return static_cast<int>(pmr_total_errors());
}

// COMMENSURATE TONE
PMR_TEST(tone_commensurate) {
  pmr_set_watchdog(tone_boot_cycles(6));
  ToneRun run{80.0, 6, 8, 0.0};
  BootOutcome out = tone_boot(args.seed, run);
  int extra = 0;
  if (out.short_ok) {
    std::printf("ERROR tone at 80 MHz passed the short check\n");
    extra++;
  }
  return static_cast<int>(pmr_total_errors()) + extra;
}

// BAND SWEEP
PMR_TEST(tone_sweep) {
  int points = args.quick ? 8 : kSweepPoints;
  pmr_set_watchdog(points * tone_boot_cycles(6));
  std::mt19937_64 rng(args.seed);
  std::uniform_real_distribution<double> nudge(-0.1, 0.1);
  int rejected = 0;
  for (int i = 0; i < points; i++) {
    double tone = kSweepLow + (kSweepHigh - kSweepLow) * i / (points - 1);
    if (i > 0 && i + 1 < points) tone += nudge(rng);
    ToneRun run{tone, 6, 8, 3.0};
    BootOutcome out = tone_boot(args.seed * 1000 + i, run);
    if (!(out.short_ok && out.long_ok)) rejected++;
  }
  std::printf("tone_sweep: %d of %d tones rejected (%.1f %%) at 64 samples, "
              "QMAX 8\n",
              rejected, points, 100.0 * rejected / points);

  // the rule itself over the band at reset settings, from ideal counts
  calref::Config cfg;
  const int dense = 14001;
  int rule_rejected = 0;
  for (int i = 0; i < dense; i++) {
    double tone = kSweepLow + (kSweepHigh - kSweepLow) * i / (dense - 1);
    uint32_t short_count =
        static_cast<uint32_t>(std::lround(ideal_short(tone)));
    uint32_t long_count = static_cast<uint32_t>(
        std::lround(std::ldexp(80.0 / tone, 14 + calref::kLongExtraLog2)));
    bool pass = calref::band_ok(short_count, cfg) &&
                calref::short_ratio_ok(short_count, cfg) &&
                calref::long_ratio_ok(long_count, cfg);
    if (!pass) rule_rejected++;
  }
  std::printf("tone_sweep: the rule at reset settings (16384 samples, QMAX "
              "256) rejects %.1f %% of 70-84 MHz\n",
              100.0 * rule_rejected / dense);
  return static_cast<int>(pmr_total_errors());
}
