#include <algorithm>
#include <atomic>
#include <cmath>
#include <cstdio>
#include <mutex>
#include <string>
#include <thread>
#include <vector>

#include "../../sw/pmr_regs.h"
#include "cal_env.h"

namespace {

const uint64_t kBootTimeLimit = 2300000;   // tone cycles at 16,384 samples
const double kLinInl = 0.5;                // linearity target, steps
const double kLinAllowance = 0.25;         // measurement allowance, steps
const int kLinBoots = 16;
const int kLinThreads = 4;

int full_log2(const TestArgs &args) { return args.quick ? 12 : 14; }
// at 4,096 samples the long check at QMAX 256 rejects most tones
int full_qmax(const TestArgs &args) { return args.quick ? 64 : 256; }

uint64_t boot_cycles(int log2n) {
  // sweep, short window and margin, in clk cycles
  return (128ull * ((1ull << log2n) + 200) + 70000) * 3 / 2 + 200000;
}

void random_starts(CalEnv &env, std::mt19937_64 &rng) {
  std::uniform_int_distribution<int> index(0, 127);
  for (int pi = 0; pi < PiBank::kPiNum; pi++)
    env.start_index[pi] = index(rng);
}

// worst distance in steps from a grid point to the nearest code of the
// true static curve, codes 0 to 127 and code 0 one period on
double linearity_floor(const PiBank &bank, int pi) {
  double worst = 0.0;
  for (int k = 0; k < 128; k++) {
    double best = std::fabs(128.0 - k);
    for (int c = 0; c < 128; c++)
      best = std::min(best, std::fabs(bank.code_phase(pi, c) - k));
    worst = std::max(worst, best);
  }
  return worst;
}

}  // namespace

// FULL BOOT
PMR_TEST(boot_cal_full) {
  std::mt19937_64 rng(args.seed);
  calref::Config ref;
  ref.sample_log2 = full_log2(args);
  ref.qmax = full_qmax(args);
  BenchConfig cfg;
  cfg.seed = args.seed;
  cfg.tone_mhz = pick_tone(ref, cfg.clk_mhz, rng);
  CalEnv env(cfg, rng());
  env.ref = ref;
  uint64_t budget = boot_cycles(env.ref.sample_log2);
  pmr_set_watchdog(budget + 100000);
  random_models(env.bank, 4.0, rng);
  random_starts(env, rng);

  env.bench.power_on();
  env.configure();
  env.start_boot(0);
  env.wait_done(budget);

  BootExpect expect;
  BootOutcome out;
  env.check_boot(expect, out);
  if (out.valid != 0x1FFF)
    env.bench.error("TABLE_VALID 0x%04x, every random table should pass",
                    out.valid);
  if (!env.cal_end_seen) env.bench.error("end of FINE not observed");
  env.bench.info("calibration boot time %llu tone cycles at %d samples "
                 "(limit %llu at 16384)",
                 static_cast<unsigned long long>(out.cal_tone_cycles),
                 1 << env.ref.sample_log2,
                 static_cast<unsigned long long>(kBootTimeLimit));
  if (env.ref.sample_log2 == 14 && out.cal_tone_cycles > kBootTimeLimit)
    env.bench.error("calibration boot time above the limit");
  env.bench.info("worst count deviation %.2f sigma", env.probe.worst_sigma());
  return static_cast<int>(env.bench.errors());
}

// LINEARITY AGAINST THE TARGET
namespace {

struct LinModel {
  int boot;
  int pi;
  bool valid;
  double inl;
  double floor;
  bool monotonic;
  bool strict;
  double back;     // backward step placed at the quadrant boundaries
};

void lin_boot(uint64_t seed, int boot, int log2n, int qmax,
              std::vector<LinModel> &out, std::mutex &lock) {
  std::mt19937_64 rng(seed * 1000003ull + boot);
  calref::Config ref;
  ref.sample_log2 = log2n;
  ref.qmax = qmax;
  BenchConfig cfg;
  cfg.seed = rng();
  cfg.tone_mhz = pick_tone(ref, cfg.clk_mhz, rng);
  CalEnv env(cfg, rng());
  env.ref = ref;
  std::uniform_real_distribution<double> inl(0.5, 4.0);
  std::uniform_real_distribution<double> back(0.2, 1.5);
  std::uniform_real_distribution<double> where(0.0, 128.0);
  double backs[PiBank::kPiNum];
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    backs[pi] = 0.0;
    if (pi % 4 == boot % 4) {
      backs[pi] = back(rng);
      env.bank.make_backstep(pi, inl(rng) / 2.0, backs[pi]);
    } else {
      env.bank.make_random(pi, inl(rng));
    }
    env.bank.set_offset(pi, where(rng));
  }
  random_starts(env, rng);

  env.bench.power_on();
  env.configure();
  env.start_boot(0);
  env.wait_done(boot_cycles(log2n));
  BootExpect expect;
  BootOutcome result;
  env.check_boot(expect, result);

  std::vector<LinModel> models;
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    LinModel m{boot, pi, (result.valid >> pi & 1u) != 0, 0.0, 0.0, true,
               true, backs[pi]};
    const calref::Table &t = result.table[pi];
    double previous = -1.0e9;
    for (int k = 0; k < 128; k++) {
      double phase = env.true_phase(pi, t.candidate[k]);
      m.inl = std::max(m.inl, std::fabs(phase - k));
      if (phase < previous) m.monotonic = false;
      if (phase <= previous) m.strict = false;
      previous = phase;
    }
    m.floor = linearity_floor(env.bank, pi);
    if (!m.valid)
      env.bench.error("boot %d pi %d: table not valid", boot, pi);
    else if (m.inl > m.floor + kLinAllowance)
      env.bench.error("boot %d pi %d: INL %.3f above floor %.3f + %.2f", boot,
                      pi, m.inl, m.floor, kLinAllowance);
    models.push_back(m);
  }
  if (!result.calibrated) env.bench.error("boot %d: no sweep", boot);
  std::lock_guard<std::mutex> guard(lock);
  out.insert(out.end(), models.begin(), models.end());
}

}  // namespace

PMR_TEST(lin_target) {
  int boots = args.quick ? 2 : kLinBoots;
  int log2n = full_log2(args);
  pmr_set_watchdog(boots * boot_cycles(log2n));
  std::vector<LinModel> models;
  std::mutex lock;
  std::vector<std::thread> workers;
  std::atomic<int> next{0};
  std::atomic<bool> stopped{false};
  for (int t = 0; t < kLinThreads; t++)
    workers.emplace_back([&]() {
      for (int boot = next++; boot < boots; boot = next++) {
        try {
          lin_boot(args.seed, boot, log2n, full_qmax(args), models, lock);
        } catch (const WatchdogHit &) {
          stopped = true;
          return;
        } catch (const std::exception &problem) {
          std::printf("ERROR boot %d: %s\n", boot, problem.what());
          stopped = true;
          return;
        }
      }
    });
  for (std::thread &worker : workers) worker.join();
  if (stopped) throw WatchdogHit();

  std::sort(models.begin(), models.end(),
            [](const LinModel &a, const LinModel &b) {
              return a.boot != b.boot ? a.boot < b.boot : a.pi < b.pi;
            });
  int misses = 0;
  double worst = 0.0;
  std::string miss_list;
  for (const LinModel &m : models) {
    std::printf("model b%02d pi%02d back %.2f: inl %.3f floor %.3f "
                "monotonic %d strict %d valid %d\n",
                m.boot, m.pi, m.back, m.inl, m.floor, m.monotonic, m.strict,
                m.valid);
    worst = std::max(worst, m.inl);
    if (m.inl > kLinInl || !m.strict || !m.valid) {
      misses++;
      char text[96];
      std::snprintf(text, sizeof text, " b%02d/pi%02d(inl %.3f floor %.3f%s)",
                    m.boot, m.pi, m.inl, m.floor, m.strict ? "" : " nonstrict");
      miss_list += text;
    }
  }
  std::printf("misses:%s\n", miss_list.empty() ? " none" : miss_list.c_str());
  std::printf("lin_target: models=%zu misses=%d worst_inl=%.3f\n",
              models.size(), misses, worst);
  return static_cast<int>(pmr_total_errors());
}

// BACKWARD STEPS AT THE WRAP
// No shorter form, because at 256 samples a code a table of seed 1 fails
// its checks.
PMR_TEST(backstep_wrap) {
  std::mt19937_64 rng(args.seed);
  calref::Config ref;
  ref.sample_log2 = 10;
  ref.qmax = 64;
  BenchConfig cfg;
  cfg.seed = args.seed;
  cfg.tone_mhz = pick_tone(ref, cfg.clk_mhz, rng);
  CalEnv env(cfg, rng());
  env.ref = ref;
  pmr_set_watchdog(boot_cycles(env.ref.sample_log2) + 100000);

  // code 127 past the period, and code 1 before code 0
  const double wrap_back[] = {128.3, 128.5, 128.7, 128.5, 129.6};
  const double start_back[] = {-0.3, -0.7, -1.2, -0.5, -2.6};
  std::vector<double> ideal(128);
  for (int c = 0; c < 128; c++) ideal[c] = c;
  for (int i = 0; i < 5; i++) {
    std::vector<double> wrap = ideal;
    wrap[127] = wrap_back[i];
    if (i == 3) wrap[126] = 127.2;
    env.bank.set_phase_table(i, wrap);
    std::vector<double> start = ideal;
    start[1] = start_back[i];
    if (i == 3) start[2] = -0.2;
    env.bank.set_phase_table(5 + i, start);
  }
  std::vector<double> both = ideal;
  both[127] = 128.5;
  both[1] = -0.5;
  env.bank.set_phase_table(10, both);
  env.bank.make_backstep(11, 1.0, 1.5);
  env.bank.make_backstep(12, 0.5, 1.0);
  std::uniform_real_distribution<double> where(0.0, 128.0);
  for (int pi = 0; pi < PiBank::kPiNum; pi++)
    env.bank.set_offset(pi, where(rng));
  random_starts(env, rng);
  // starts on the corners themselves
  env.start_index[0] = 127;
  env.start_index[5] = 0;
  env.start_index[6] = 1;

  env.bench.power_on();
  env.configure();
  env.start_boot(0);
  env.wait_done(boot_cycles(env.ref.sample_log2));
  BootExpect expect;
  BootOutcome out;
  env.check_boot(expect, out);

  // within two steps of tolerance the corners must give valid tables, and
  // 129.6 (span) and -2.6 (monotonic) must fail
  uint32_t must_pass = 0x1FFF & ~((1u << 4) | (1u << 9));
  if ((out.valid & must_pass) != must_pass)
    env.bench.error("TABLE_VALID 0x%04x, expected 0x%04x valid", out.valid,
                    must_pass);
  if (out.valid & ((1u << 4) | (1u << 9)))
    env.bench.error("TABLE_VALID 0x%04x, pi 4 and 9 must fail", out.valid);
  if (!out.table[4].fail_span || !out.table[9].fail_mono)
    env.bench.error("reference: pi 4 span %d, pi 9 monotonic %d",
                    out.table[4].fail_span, out.table[9].fail_mono);
  return static_cast<int>(env.bench.errors());
}

// RANDOM INITIAL STATE
PMR_TEST(random_init_boot) {
  std::mt19937_64 rng(args.seed);
  calref::Config ref;
  ref.sample_log2 = 6;
  ref.qmax = 8;
  BenchConfig cfg;
  cfg.seed = args.seed;
  cfg.random_init = true;
  cfg.tone_mhz = pick_tone(ref, cfg.clk_mhz, rng);
  CalEnv env(cfg, rng());
  env.ref = ref;
  pmr_set_watchdog(boot_cycles(6) + 100000);
  random_models(env.bank, 3.0, rng);
  random_starts(env, rng);

  env.bench.power_on();
  env.configure();
  env.start_boot(0);
  env.wait_done(boot_cycles(6));
  BootExpect expect;
  BootOutcome out;
  env.check_boot(expect, out);
  return static_cast<int>(env.bench.errors());
}

// PARITY ERROR ON A START LOOKUP
PMR_TEST(parity_start) {
  std::mt19937_64 rng(args.seed);
  calref::Config ref;
  // 1,024 samples give tables that pass their checks, and a lookup reaches
  // the SRAM only in a valid table
  ref.sample_log2 = 10;
  ref.qmax = 16;
  BenchConfig cfg;
  cfg.seed = args.seed;
  cfg.tone_mhz = pick_tone(ref, cfg.clk_mhz, rng);
  CalEnv env(cfg, rng());
  env.ref = ref;
  uint64_t budget = boot_cycles(10);
  pmr_set_watchdog(budget + 100000);
  random_models(env.bank, 1.0, rng);
  random_starts(env, rng);
  // an index whose entry is written well before the sweep ends
  int target = static_cast<int>(rng() % PiBank::kPiNum);
  env.start_index[target] = static_cast<int>(rng() % 100);
  int index = env.start_index[target];

  env.bench.power_on();
  env.configure();
  env.start_boot(0);
  int results = calref::kPiNum * (index + 24);
  if (!env.bench.run_until(
          [&]() { return env.probe.result_count() >= results; }, budget)) {
    env.bench.error("sweep did not pass code %d", index + 24);
    return static_cast<int>(env.bench.errors());
  }

  // code bit 0 of the entry, in the half word of its index
  int word = target * 64 + index / 2;
  int bit = (index % 2) * 16;
  if (!sram_flip(env.bench, word, bit)) {
    env.bench.error("table SRAM model memory not found");
    return static_cast<int>(env.bench.errors());
  }

  // the code that the target holds when START begins
  while (env.state() < PMR_BOOT_START && env.bench.clk_cycles < budget) {
  }
  int held = env.bank.taken_code(target);
  uint64_t strobes = env.bank.strobes(target);
  env.bench.info("flipped pi %d index %d (word %d bit %d), code held %d",
                 target, index, word, bit, held);
  std::string starts;
  for (int pi = 0; pi < PiBank::kPiNum; pi++)
    starts += " " + std::to_string(env.start_index[pi]);
  env.bench.info("start indices:%s", starts.c_str());
  env.wait_done(budget);
  if (env.bank.strobes(target) != strobes)
    env.bench.error("pi %d strobed %llu times after the failed lookup", target,
                    static_cast<unsigned long long>(env.bank.strobes(target) -
                                                    strobes));

  BootExpect expect;
  expect.skip_start = 1u << target;
  expect.skip_entries = 1u << target;
  BootOutcome out;
  env.check_boot(expect, out);

  uint32_t valid = env.bench.apb_read(PMR_TABLE_VALID);
  if (!(valid & (1u << target)))
    env.bench.error("pi %d: table invalid (TABLE_VALID 0x%04x), so the case did not run",
                    target, valid);
  uint32_t sticky = env.bench.apb_read(PMR_STICKY);
  uint32_t parity_pi = env.bench.apb_read(PMR_PARITY_PI);
  if (!(sticky & PMR_STK_PARITY)) env.bench.error("STICKY.PARITY clear");
  if (parity_pi != (1u << target))
    env.bench.error("PARITY_PI 0x%04x, expected 0x%04x", parity_pi,
                    1u << target);
  uint32_t code_reg = env.bench.apb_read(PMR_CODE(target));
  if (static_cast<int>(PMR_CODE_RAW(code_reg)) != held)
    env.bench.error("pi %d: CODE raw %u index %u res %d after the parity "
                    "error, held %d, entry code %d res %d",
                    target, PMR_CODE_RAW(code_reg), PMR_CODE_INDEX(code_reg),
                    PMR_CODE_RESIDUE(code_reg), held,
                    out.table[target].code[index],
                    out.table[target].residue[index]);
  if (env.bank.taken_code(target) != held)
    env.bench.error("pi %d: interpolator moved to %d, held %d", target,
                    env.bank.taken_code(target), held);

  // the flipped entry reads back with its parity error
  env.bench.apb_write(PMR_TBL_SEL, static_cast<uint32_t>(target));
  uint32_t entry = env.bench.apb_read(PMR_TBL_ENTRY(index));
  const calref::Table &t = out.table[target];
  if (!(entry & PMR_TBL_PARITY_ERR))
    env.bench.error("entry %d of pi %d reads without a parity error", index,
                    target);
  if (static_cast<int>(PMR_TBL_CODE(entry)) != (t.code[index] ^ 1))
    env.bench.error("entry %d of pi %d code %u, expected flipped %d", index,
                    target, PMR_TBL_CODE(entry), t.code[index] ^ 1);
  return static_cast<int>(env.bench.errors());
}
