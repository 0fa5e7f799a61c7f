#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstring>
#include <random>
#include <vector>

#include "../../sw/pmr_regs.h"
#include "cal_env.h"

namespace {

const int kFirstLog2 = 14;
const int kWideLog2 = 15;
const int kFreqCountSlack = 2;
const double kShortSpanSteps = 125.0;

uint64_t sweep_cycles(int log2n) {
  // sweep, short window and margin, in clk cycles
  return (128ull * ((1ull << log2n) + 200) + 70000) * 3 / 2 + 200000;
}

double long_ideal(const Bench &bench, int log2n) {
  return std::ldexp(bench.cfg.clk_mhz / bench.cfg.tone_mhz,
                    log2n + calref::kLongExtraLog2);
}

bool long_passes(const calref::Config &cfg, double clk_mhz, double tone_mhz,
                 int log2n) {
  int k_log2 = log2n + calref::kLongExtraLog2;
  long ideal = std::lround(std::ldexp(clk_mhz / tone_mhz, k_log2));
  for (long d = -kFreqCountSlack; d <= kFreqCountSlack; d++)
    if (calref::ratio_reject_order(ideal + d, k_log2, cfg.qmax,
                                   cfg.ratio_limit) != 0)
      return false;
  return true;
}

void check_entries(Bench &bench, int pi, const calref::Table &table,
                   const char *which) {
  bench.apb_write(PMR_TBL_SEL, static_cast<uint32_t>(pi));
  int mismatches = 0;
  for (int k = 0; k < calref::kCodeNum; k++) {
    uint32_t entry = bench.apb_read(PMR_TBL_ENTRY(k));
    int code = PMR_TBL_CODE(entry);
    int residue = PMR_TBL_RESIDUE(entry);
    int parity = (entry & PMR_TBL_PARITY_BIT) ? 1 : 0;
    bool parity_error = entry & PMR_TBL_PARITY_ERR;
    if (code == table.code[k] && residue == table.residue[k] &&
        parity == table.parity[k] && !parity_error)
      continue;
    if (mismatches++ < 4)
      bench.error("pi %d index %d: entry code %d res %d par %d err %d, %s "
                  "reference code %d res %d",
                  pi, k, code, residue, parity, parity_error, which,
                  table.code[k], table.residue[k]);
  }
  if (mismatches > 4)
    bench.error("pi %d: %d entries differ from the %s reference", pi,
                mismatches, which);
}

}  // namespace

// A widened calibration retry at the reset sample count. One interpolator
// spans 125 steps in the first attempt, so its table fails the span check
// at 16,384 samples. Its model is then given back its own curve, and the
// retry must count 32,768 samples per code over a long window of 2^22 tone
// cycles and build that table from them, keeping the other twelve.
PMR_TEST(cal_retry_wide) {
  std::mt19937_64 rng(args.seed);
  calref::Config ref;
  ref.sample_log2 = kFirstLog2;
  BenchConfig cfg;
  cfg.seed = args.seed;
  do {
    cfg.tone_mhz = pick_tone(ref, cfg.clk_mhz, rng);
  } while (!long_passes(ref, cfg.clk_mhz, cfg.tone_mhz, kWideLog2));
  CalEnv env(cfg, rng());
  env.ref = ref;
  Bench &b = env.bench;
  uint64_t budget = sweep_cycles(kFirstLog2) + sweep_cycles(kWideLog2);
  pmr_set_watchdog(budget + 100000);
  random_models(env.bank, 4.0, rng);

  int wide_pi = static_cast<int>(rng() % calref::kPiNum);
  std::vector<double> own_curve(calref::kCodeNum);
  std::vector<double> short_curve(calref::kCodeNum);
  for (int c = 0; c < calref::kCodeNum; c++) {
    own_curve[c] = env.bank.code_phase(wide_pi, c);
    short_curve[c] = c * kShortSpanSteps / calref::kCodeNum;
  }
  env.bank.set_phase_table(wide_pi, short_curve);
  b.info("pi %d spans %.0f steps in the first attempt, tone %.3f MHz",
         wide_pi, kShortSpanSteps, cfg.tone_mhz);

  b.power_on();
  env.configure();
  b.apb_write(PMR_RETRY_CFG,
              (PMR_RETRY_CFG_RESET & ~PMR_RETRY_MAX_MASK) | PMR_RETRY_MAX(1));
  env.start_boot(0);

  // FIRST ATTEMPT
  uint64_t limit = b.clk_cycles + sweep_cycles(kFirstLog2);
  while (!env.probe.complete() && b.clk_cycles < limit) b.run_clk(256);
  if (!env.probe.complete()) {
    b.error("first sweep delivered %d results", env.probe.result_count());
    return static_cast<int>(b.errors());
  }
  env.probe.check_counts(kFirstLog2);
  static uint32_t first_xor[calref::kPiNum][calref::kCodeNum];
  static uint32_t first_early[calref::kPiNum][calref::kCodeNum];
  std::memcpy(first_xor, env.probe.xor_count, sizeof(first_xor));
  std::memcpy(first_early, env.probe.early_count, sizeof(first_early));
  calref::Table first[calref::kPiNum];
  for (int pi = 0; pi < calref::kPiNum; pi++)
    calref::build_table(first_xor[pi], first_early[pi], kFirstLog2,
                        ref.mono_tol, first[pi]);
  if (!first[wide_pi].fail_span)
    b.error("pi %d passes its span check at 16,384 samples", wide_pi);

  // The retry sweeps long after the last count, so the model can change here.
  env.bank.set_phase_table(wide_pi, own_curve);
  env.probe.clear();

  // RETRY
  env.wait_done(budget);
  if (!env.probe.complete()) {
    b.error("retry sweep delivered %d results", env.probe.result_count());
    return static_cast<int>(b.errors());
  }
  env.probe.check_counts(kWideLog2);
  uint32_t peak = 0;
  for (int pi = 0; pi < calref::kPiNum; pi++)
    for (int c = 0; c < calref::kCodeNum; c++)
      peak = std::max(peak, env.probe.early_count[pi][c]);
  if (peak <= (1u << kFirstLog2))
    b.error("retry counts peak at %u, not above 16,384", peak);

  calref::Table wide;
  calref::build_table(env.probe.xor_count[wide_pi],
                      env.probe.early_count[wide_pi], kWideLog2, ref.mono_tol,
                      wide);
  if (!wide.checks_ok())
    b.error("pi %d: its own curve fails the reference at 32,768 samples",
            wide_pi);

  uint32_t long_count = b.apb_read(PMR_TONE_LONG);
  double ideal = long_ideal(b, kWideLog2);
  if (std::fabs(long_count - ideal) > kFreqCountSlack)
    b.error("TONE_LONG %u, ideal %.2f over 2^22 tone cycles", long_count,
            ideal);

  uint32_t want_valid = 0;
  for (int pi = 0; pi < calref::kPiNum; pi++) {
    bool ok = (pi == wide_pi) ? wide.checks_ok() : first[pi].checks_ok();
    want_valid |= static_cast<uint32_t>(ok) << pi;
  }
  uint32_t valid = b.apb_read(PMR_TABLE_VALID);
  if (valid != want_valid)
    b.error("TABLE_VALID 0x%04x, reference 0x%04x", valid, want_valid);
  uint32_t fail_span = b.apb_read(PMR_FAIL_SPAN);
  if (fail_span >> wide_pi & 1u)
    b.error("FAIL_SPAN 0x%04x keeps pi %d after the retry", fail_span,
            wide_pi);
  uint32_t sticky = b.apb_read(PMR_STICKY);
  uint32_t want_sticky = PMR_STK_RETRY | PMR_STK_TABLE_FAIL;
  if ((sticky & want_sticky) != want_sticky || (sticky & PMR_STK_FALLBACK))
    b.error("STICKY 0x%04x, expected RETRY and TABLE_FAIL without FALLBACK",
            sticky);
  if (b.apb_read(PMR_PI_FALLBACK) != 0) b.error("PI_FALLBACK set");

  // the retried table from the counts at 2^15, the others kept
  for (int pi = 0; pi < calref::kPiNum; pi++) {
    if (pi == wide_pi)
      check_entries(b, pi, wide, "2^15");
    else if (first[pi].checks_ok())
      check_entries(b, pi, first[pi], "first attempt");
  }
  return static_cast<int>(b.errors());
}
