#include <algorithm>
#include <cmath>
#include <cstdio>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <utility>
#include <vector>

#include "../../sw/pmr_regs.h"
#include "../models/ctrl_model.h"
#include "../models/dram_model.h"
#include "Vpmr_top.h"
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

// CALIBRATION BENCH
// The bench seed is drawn first and the models after it, from the caller's
// generator.
std::unique_ptr<CalEnv> cal_bench(uint64_t seed, double tone_mhz,
                                  const calref::Config &ref, double inl_steps,
                                  std::mt19937_64 &rng) {
  BenchConfig cfg;
  cfg.seed = seed;
  cfg.tone_mhz = tone_mhz;
  std::unique_ptr<CalEnv> env(new CalEnv(cfg, rng()));
  env->ref = ref;
  random_models(env->bank, inl_steps, rng);
  return env;
}

BootOutcome checked_boot(CalEnv &env) {
  BootOutcome out;
  env.check_boot(BootExpect(), out);
  return out;
}

// SLOW TONE, ONE BOOT
// Returns the short count as read, after checking the band verdict against
// the ideal count, which may not fit the 17-bit field.
uint32_t slow_tone_boot(uint64_t seed, double tone_mhz) {
  std::mt19937_64 rng(seed);
  calref::Config ref;
  ref.sample_log2 = kSlowLog2;
  ref.qmax = 8;
  std::unique_ptr<CalEnv> held = cal_bench(seed, tone_mhz, ref, 1.0, rng);
  CalEnv &env = *held;
  Bench &bench = env.bench;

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
  env.check_starts(BootExpect(), BootOutcome());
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
  double tone = pick_tone_between(ref, BenchConfig().clk_mhz, 195.0, 205.0, rng);
  std::unique_ptr<CalEnv> held = cal_bench(args.seed, tone, ref, 1.0, rng);
  CalEnv &env = *held;
  Bench &bench = env.bench;
  uint64_t long_tone = 128ull << kFastLog2;
  uint64_t boot_budget = 400000;
  int rounds = args.quick ? 2 : kFastRounds;
  pmr_set_watchdog(rounds * 2 * boot_budget);
  bench.info("tone %.4f MHz", tone);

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
    BootOutcome out = checked_boot(env);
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
  std::unique_ptr<CalEnv> held =
      cal_bench(args.seed, tone > 0.0 ? tone : 77.0, calref::Config(), 0.25, rng);
  CalEnv &env = *held;
  Bench &bench = env.bench;
  if (tone == 0.0) {
    bench.error("no tone passes the long check at QMAX 16 and fails at 256");
    return static_cast<int>(bench.errors());
  }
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
    BootOutcome out = checked_boot(env);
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

// LONG CHECK AT THE END OF A SHORT SWEEP
// At 16 samples, SETTLE 0 and a tone eight times faster than clk the sweep
// lasts little longer than its long window, while the long check takes one
// cycle for each of its 511 orders. The long count fails that check at
// 16 samples, which is a verdict on the tone: the boot must go on with
// TONE_RATIO, invalid tables and no retry or fallback.
PMR_TEST(long_check_short_sweep) {
  std::mt19937_64 rng(args.seed);
  calref::Config ref;
  ref.sample_log2 = 4;
  ref.qmax = 511;
  ref.band_min = 7600;
  ref.band_max = 8800;
  const double clk_mhz = BenchConfig().clk_mhz;
  std::uniform_real_distribution<double> band(600.0, 680.0);
  double tone = 0.0;
  for (int attempt = 0; attempt < 100000 && tone == 0.0; attempt++) {
    double candidate = band(rng);
    long ideal = std::lround(std::ldexp(clk_mhz / candidate, calref::kShortLog2));
    bool good = true;
    for (long d = -kFreqCountSlack; d <= kFreqCountSlack && good; d++)
      good = calref::band_ok(ideal + d, ref) && calref::short_ratio_ok(ideal + d, ref);
    if (good) tone = candidate;
  }
  if (tone == 0.0) throw std::runtime_error("no tone passes the short check");
  std::unique_ptr<CalEnv> held = cal_bench(args.seed, tone, ref, 0.25, rng);
  CalEnv &env = *held;
  Bench &bench = env.bench;
  pmr_set_watchdog(200000);
  bench.info("tone %.4f MHz", tone);

  bench.power_on();
  env.configure(0);
  bench.apb_write(PMR_RETRY_CFG, PMR_RETRY_CFG_RESET);
  env.start_boot(0);
  env.wait_done(150000);
  BootOutcome out = checked_boot(env);
  uint32_t sticky = bench.apb_read(PMR_STICKY);
  if (sticky & (PMR_STK_RETRY | PMR_STK_FALLBACK))
    bench.error("STICKY 0x%04x shows a retry or a fallback", sticky);
  if (!(sticky & PMR_STK_TONE_RATIO))
    bench.error("STICKY 0x%04x, TONE_RATIO clear after a long count of %u",
                sticky, out.long_count);
  return static_cast<int>(bench.errors());
}

// ATTEMPT OF A CALIBRATION RETRY
// The tone stops in the sweep for longer than the calibration budget, short
// of LOST_LIMIT, so watchdog 0 expires and the sweep runs again as attempt 1
// with RECOV_STATE RETRY. The retry then passes.
PMR_TEST(cal_retry_attempt) {
  std::mt19937_64 rng(args.seed);
  calref::Config ref;
  ref.sample_log2 = 6;
  ref.qmax = 16;
  double tone = pick_tone(ref, BenchConfig().clk_mhz, rng);
  std::unique_ptr<CalEnv> held = cal_bench(args.seed, tone, ref, 0.25, rng);
  CalEnv &env = *held;
  Bench &bench = env.bench;
  pmr_set_watchdog(600000);
  // covers a widened sweep at 128 samples and stays below LOST_LIMIT
  const uint32_t budget = 50000;

  bench.power_on();
  env.configure();
  bench.apb_write(PMR_RETRY_CFG, PMR_RETRY_CFG_RESET);
  bench.apb_write(PMR_LOST_LIMIT, 0xFFFF);
  bench.apb_write(PMR_WDOG(PMR_WDOG_CAL), budget);
  bench.apb_write(PMR_STICKY, PMR_STK_ALL);
  env.start_boot(0);
  if (!env.wait_state(PMR_BOOT_CAL, 200000)) {
    bench.error("CAL not reached");
    return static_cast<int>(bench.errors());
  }
  bench.run_clk(1000);
  env.bank.set_tone_running(false);
  bench.run_clk(budget + 5000);
  env.probe.clear();
  env.bank.set_tone_running(true);

  unsigned seen[4] = {};
  bool retry_state = false;
  uint64_t limit = bench.clk_cycles + 200000;
  while (bench.clk_cycles < limit) {
    uint32_t status = bench.apb_read(PMR_STATUS);
    uint32_t recov = bench.apb_read(PMR_RECOV_STATUS);
    if (PMR_STATUS_STATE(status) != PMR_BOOT_CAL) break;
    seen[PMR_RECOV_ATTEMPT(recov)]++;
    if (PMR_RECOV_ATTEMPT(recov) != 0)
      retry_state = retry_state || PMR_RECOV_STATE(recov) == PMR_RECOV_RETRY;
  }
  bench.info("ATTEMPT read 0, 1, 2, 3: %u, %u, %u, %u times in CAL", seen[0],
             seen[1], seen[2], seen[3]);
  if (seen[1] == 0 || seen[2] != 0 || seen[3] != 0)
    bench.error("the retry of CAL did not show as attempt 1 alone");
  if (!retry_state) bench.error("RECOV_STATE never read RETRY in the retry");

  env.wait_done(200000);
  uint32_t sticky = bench.apb_read(PMR_STICKY);
  uint32_t wdog = bench.apb_read(PMR_WDOG_STATUS);
  if (!(sticky & PMR_STK_RETRY) || (sticky & PMR_STK_FALLBACK) ||
      (sticky & PMR_STK_TONE_LOST))
    bench.error("STICKY 0x%04x, expected RETRY without FALLBACK or TONE_LOST",
                sticky);
  if (wdog != PMR_WDOG_BIT(PMR_WDOG_CAL))
    bench.error("WDOG_STATUS 0x%02x, expected watchdog 0 alone", wdog);
  return static_cast<int>(bench.errors());
}

namespace {

// MISSION BENCH
// The tone domain is held in reset, so the boot skips calibration, trains
// on invalid tables and reaches DONE quickly.
const double kMissionTone = 77.3;
const uint64_t kMissionBoot = 1500000;
const uint32_t kAllEnables =
    PMR_CTRL_WL_EN | PMR_CTRL_RDEYE_EN | PMR_CTRL_WREYE_EN;
const uint64_t kPrepareCycles = 420;  // longest preparation after a fall

// Edges at which maint_req rises and falls after a grant, edges at which
// maint_ack is first seen low after a window, and per window the edges
// with maint_req and maint_ack both high.
struct RequestLog : public Agent {
  std::vector<uint64_t> rises;
  std::vector<uint64_t> ends;
  std::vector<uint64_t> ack_lows;
  std::vector<unsigned> both_high;
  bool last_request = false;
  bool granted = false;
  bool ack_was_high = false;

  void clk_before_edge(Bench &bench) override {
    bool ack = bench.top->maint_ack;
    if (bench.top->maint_req && ack) {
      if (!granted) both_high.push_back(0);
      granted = true;
      both_high.back()++;
    }
    if (ack_was_high && !ack) ack_lows.push_back(bench.clk_cycles + 1);
    ack_was_high = ack;
  }
  void clk_after_edge(Bench &bench) override {
    bool request = bench.top->maint_req;
    if (request && !last_request) rises.push_back(bench.clk_cycles);
    if (!request && last_request && granted) {
      ends.push_back(bench.clk_cycles);
      granted = false;
    }
    last_request = request;
  }
};

class MissionBench {
 public:
  MissionBench(uint64_t seed, const CtrlConfig &ctrl_cfg)
      : cal(config(seed), seed * 3 + 1, false),
        bench(cal.bench),
        dram(cal.bench, cal.bank, seed * 5 + 2),
        ctrl(cal.bench, dram, ctrl_cfg, seed * 7 + 3) {
    bench.add_agent(&dram);
    bench.add_agent(&ctrl);
    bench.add_agent(&log);
    dram.randomize(16, 40, 16, 40);
  }

  CalEnv cal;
  Bench &bench;
  DramModel dram;
  CtrlModel ctrl;
  RequestLog log;

  bool start(uint32_t interval);

 private:
  static BenchConfig config(uint64_t seed) {
    BenchConfig cfg;
    cfg.seed = seed;
    cfg.tone_mhz = kMissionTone;
    return cfg;
  }
};

// Power-on, a boot with every training state and DONE. The tone domain
// leaves reset ahead of the controller and is then held in reset.
bool MissionBench::start(uint32_t interval) {
  bench.power_on_tone_first();
  bench.set_tone_rst_n(false);
  bench.run_clk(8);

  bench.apb_write(PMR_TRK_INTERVAL, interval);
  ctrl.clear_log();
  bench.apb_write(PMR_STICKY, PMR_STK_ALL);
  bench.apb_write(PMR_CTRL, kAllEnables | PMR_CTRL_BOOT);
  bool done = bench.run_until(
      [&]() { return bench.top->init_done != 0; }, kMissionBoot);
  if (!done) bench.error("init_done did not rise");
  bench.run_clk(16);
  return done;
}

// COMMANDS OF A TRACKING WINDOW
// Window n holds the center check of pattern n mod 4, then 2S points of R
// reads for a read edge, then 2S points of one write and R reads for a
// write edge, with S and R after their limits.
struct ProbeSetting {
  uint32_t span;
  uint32_t reads;
  uint32_t edge_set;
};

typedef std::vector<std::pair<int, int>> Stream;  // opcode and pattern

Stream expected_stream(const ProbeSetting &set, unsigned n) {
  unsigned span = set.span == 0 ? 1 : std::min(set.span, 4u);
  unsigned reads = set.reads >= 4 ? 4 : set.reads >= 2 ? 2 : 1;
  unsigned words = std::min(reads, 2u);
  unsigned phase = n % 8;
  bool write_window = (phase & 3) == 3;
  bool read_right = phase == 1 || phase == 4 || phase == 6;
  bool write_right = phase == 7;
  bool read_edge = !write_window && ((set.edge_set >> (read_right ? 1 : 0)) & 1u);
  bool write_edge = write_window && ((set.edge_set >> (write_right ? 3 : 2)) & 1u);
  int center = static_cast<int>(n % 4);
  Stream stream = {{ctrl::kPatWrite, center}, {ctrl::kPatRead, center}};
  if (read_edge)
    for (unsigned k = 0; k < 2 * span * reads; k++)
      stream.push_back({ctrl::kPatRead, center});
  if (write_edge) {
    for (unsigned w = 0; w < 2 * span * words; w++)
      stream.push_back({ctrl::kPrbWrite, static_cast<int>(w)});
    for (unsigned w = 0; w < 2 * span * words; w++)
      stream.push_back({ctrl::kPrbRead, static_cast<int>(w)});
  }
  return stream;
}

Stream seen_stream(const CtrlModel &ctrl, const WindowRecord &window) {
  Stream seen;
  for (const CmdRecord &cmd : ctrl.cmds)
    if (cmd.cycle >= window.ack_rise && cmd.cycle <= window.ack_fall)
      seen.push_back({cmd.cmd & 0xF, cmd.cmd >> 4});
  return seen;
}

std::string stream_text(const Stream &stream) {
  std::string text;
  for (const auto &cmd : stream)
    text += " " + std::to_string(cmd.first) + "/" + std::to_string(cmd.second);
  return text;
}

uint32_t probe_cfg(const ProbeSetting &set) {
  const uint32_t keep = PMR_TRK_CFG_RESET &
                        ~(PMR_TRK_SPAN_MASK | PMR_TRK_READS_MASK |
                          PMR_TRK_EDGE_SET_MASK);
  return keep | PMR_TRK_SPAN(set.span) | PMR_TRK_READS(set.reads) |
         PMR_TRK_EDGE_SET(set.edge_set) | PMR_TRK_TRACK_EN;
}

// EDGE ESTIMATES
// Fields of TRK_EDGE in 1/4 step plus four times the working index of
// their interpolator, which cancels a move of the working index between
// two reads. No window moves an interpolator before its first accumulation,
// because arming puts the center on the working phase.
struct EdgeReading {
  bool armed = false;
  int absolute[4] = {};  // read left, read right, write left, write right
  int trained[4] = {};   // the same from the trained edges, as armed
};

int quarter_steps(int estimate, int work) {
  int distance = static_cast<int16_t>(static_cast<uint16_t>(estimate - 512 * work));
  int field = (distance + 64) >> 7;
  return std::max(-128, std::min(127, field));
}

// Arming centers both edges of an interpolator on its working phase, half
// the trained eye width and half a step either side. Tables are invalid
// here, so ph(W) is 512 W. arm_work holds W of the read DQS and the write
// DQ at arming, or -1 to take the working indices read now.
EdgeReading read_edges(Bench &bench, int lane, int *arm_work) {
  EdgeReading reading;
  uint32_t rd = bench.apb_read(PMR_LANE_RD(lane));
  uint32_t wr = bench.apb_read(PMR_LANE_WR(lane));
  reading.armed = (wr & PMR_LANE_RD_OK) && (wr & PMR_LANE_WR_OK);
  uint32_t edges = bench.apb_read(PMR_TRK_EDGE(lane));
  int work_rd = PMR_WORK_INDEX(bench.apb_read(PMR_WORK(3 * lane + 2)));
  int work_wr = PMR_WORK_INDEX(bench.apb_read(PMR_WORK(3 * lane + 1)));
  if (arm_work[0] < 0) {
    arm_work[0] = work_rd;
    arm_work[1] = work_wr;
  }
  const int work[4] = {work_rd, work_rd, work_wr, work_wr};
  int width_rd = (PMR_LANE_RD_RIGHT(rd) - PMR_LANE_RD_LEFT(rd)) & 0x7F;
  int width_wr = (PMR_LANE_WR_RIGHT(wr) - PMR_LANE_WR_LEFT(wr)) & 0x7F;
  const int armed_at[4] = {512 * arm_work[0] - 256 * width_rd - 256,
                           512 * arm_work[0] + 256 * width_rd + 256,
                           512 * arm_work[1] - 256 * width_wr - 256,
                           512 * arm_work[1] + 256 * width_wr + 256};
  for (int e = 0; e < 4; e++) {
    reading.absolute[e] = PMR_TRK_EDGE_EST(edges, e) + 4 * work[e];
    reading.trained[e] = quarter_steps(armed_at[e], work[e]) + 4 * work[e];
  }
  return reading;
}

}  // namespace

// WINDOW REQUESTS AND TRK_STATUS
// No edge is probed and the interval leaves room for the preparation of
// the next window, so every rise comes exactly one interval after the one
// before. TRACK_EN cleared in an open window lets that window end as the
// last. TRK_STATUS is checked against the windows seen at the ports.
PMR_TEST(window_requests_status) {
  CtrlConfig ctrl_cfg;
  ctrl_cfg.ack_min = 4;
  ctrl_cfg.ack_max = 60;
  MissionBench env(args.seed, ctrl_cfg);
  Bench &bench = env.bench;
  pmr_set_watchdog(2 * kMissionBoot);
  const uint32_t interval = 1500;
  const uint32_t no_probes = PMR_TRK_CFG_RESET & ~PMR_TRK_EDGE_SET_MASK;
  if (!env.start(interval)) return static_cast<int>(bench.errors());
  bench.apb_write(PMR_TRK_CFG, no_probes | PMR_TRK_TRACK_EN);

  std::vector<uint64_t> &rises = env.log.rises;
  const size_t wanted = 6;
  if (!bench.run_until([&]() { return rises.size() >= wanted; },
                       (wanted + 2) * interval))
    bench.error("%zu window requests, expected %zu", rises.size(), wanted);
  for (size_t i = 1; i < rises.size(); i++) {
    uint64_t due = rises[i - 1] + interval;
    uint64_t ended = 0;
    for (uint64_t end : env.log.ends)
      if (end > rises[i - 1] && end <= rises[i]) ended = end;
    uint64_t ack_low = 0;
    for (uint64_t low : env.log.ack_lows)
      if (low > rises[i - 1] && low <= rises[i]) ack_low = low;
    if (ended == 0 || ack_low == 0) {
      bench.error("request %zu at edge %llu came before the window of the "
                  "one before had ended",
                  i, static_cast<unsigned long long>(rises[i]));
      continue;
    }
    if (ended + kPrepareCycles >= due || ack_low >= due) {
      bench.error("window %zu ended at edge %llu, too late for an exact "
                  "interval",
                  i - 1, static_cast<unsigned long long>(ended));
      continue;
    }
    if (rises[i] != due)
      bench.error("request %zu at edge %llu, %llu after the one before, "
                  "expected %u",
                  i, static_cast<unsigned long long>(rises[i]),
                  static_cast<unsigned long long>(rises[i] - rises[i - 1]),
                  interval);
  }

  if (!bench.run_until([&]() { return bench.top->maint_ack != 0; },
                       2 * interval))
    bench.error("no window opened");
  bench.apb_write(PMR_TRK_CFG, no_probes);
  size_t open = rises.size();
  if (!bench.run_until([&]() { return !bench.top->maint_req; }, 5000))
    bench.error("the open window did not end");
  bench.run_clk(3 * interval);
  if (rises.size() != open)
    bench.error("%zu requests after TRACK_EN was cleared", rises.size() - open);

  uint32_t status = bench.apb_read(PMR_TRK_STATUS);
  unsigned longest = 0;
  for (unsigned cycles : env.log.both_high) longest = std::max(longest, cycles);
  size_t windows = env.log.ends.size();
  bench.info("%zu windows, longest %u cycles with maint_req and maint_ack "
             "high, TRK_STATUS 0x%08x",
             windows, longest, status);
  if (PMR_TRK_WINDOWS(status) != (windows & 0xFFFF) ||
      PMR_TRK_WIN_LEN_MAX(status) != std::min(longest, 65535u))
    bench.error("TRK_STATUS 0x%08x, expected WINDOWS %zu and WIN_LEN_MAX %u",
                status, windows, std::min(longest, 65535u));
  return static_cast<int>(bench.errors());
}

// TRACKING FIELDS, WINDOW COMMANDS AND EDGE ESTIMATES
// Each setting is written while a window is open, so the preparation after
// that window samples it for the next one. The first setting goes with the
// write that enables tracking. Over the first four windows every edge has
// at most one valid history slot, so an edge that a window does not probe
// keeps its estimate exactly while it has one valid slot, and an edge never
// probed shows the value it was armed with from the trained eye width.
PMR_TEST(trk_fields_windows) {
  MissionBench env(args.seed, CtrlConfig());
  Bench &bench = env.bench;
  pmr_set_watchdog(3 * kMissionBoot);
  const uint32_t interval = 3000;
  const unsigned windows_each = 4;
  const std::vector<ProbeSetting> settings = {
      {3, 2, 0xF}, {2, 1, 0xF}, {0, 2, 0xF}, {9, 5, 0x3}, {1, 0, 0xC},
      {4, 1, 0x6}};
  if (!env.start(interval)) return static_cast<int>(bench.errors());

  // edges probed in windows 0 to 3: read left 0 and 2, read right 1, write
  // left 3
  const bool probed[4][4] = {{true, false, false, false},
                             {false, true, false, false},
                             {true, false, false, false},
                             {false, false, true, false}};
  EdgeReading before[4];
  int arm_work[4][2] = {{-1, -1}, {-1, -1}, {-1, -1}, {-1, -1}};
  int checked = 0;

  const std::vector<WindowRecord> &windows = env.ctrl.windows;
  size_t first = windows.size();
  bench.apb_write(PMR_TRK_CFG, probe_cfg(settings[0]));
  unsigned n = 0;
  for (size_t i = 0; i < settings.size(); i++) {
    for (unsigned k = 0; k < windows_each; k++, n++) {
      bool last_of_setting = k + 1 == windows_each && i + 1 < settings.size();
      if (last_of_setting) {
        auto open = [&]() {
          return windows.size() > first + n && windows[first + n].ack_rise != 0;
        };
        if (!bench.run_until(open, 4 * interval)) {
          bench.error("window %u was not granted", n);
          return static_cast<int>(bench.errors());
        }
        bench.apb_write(PMR_TRK_CFG, probe_cfg(settings[i + 1]));
        if (bench.top->maint_req == 0 || bench.top->maint_ack == 0)
          bench.error("window %u closed before the setting was written", n);
      }
      auto ended = [&]() {
        return windows.size() > first + n && windows[first + n].ack_fall != 0;
      };
      if (!bench.run_until(ended, 4 * interval)) {
        bench.error("window %u did not end", n);
        return static_cast<int>(bench.errors());
      }
      const WindowRecord &w = windows[first + n];
      if (w.early) bench.error("window %u dropped early", n);
      Stream want = expected_stream(settings[i], n);
      Stream seen = seen_stream(env.ctrl, w);
      if (seen != want)
        bench.error("SPAN %u TRK_READS %u EDGE_SET 0x%x, window %u: %zu "
                    "commands (opcode/pattern)%s, expected %zu",
                    settings[i].span, settings[i].reads, settings[i].edge_set,
                    n, seen.size(), stream_text(seen).c_str(), want.size());

      if (n >= 4) continue;
      bench.run_clk(100);
      for (int lane = 0; lane < 4; lane++) {
        EdgeReading now = read_edges(bench, lane, arm_work[lane]);
        if (!now.armed) continue;
        for (int e = 0; e < 4; e++) {
          int slots = 0;
          for (unsigned m = 0; m <= n; m++) slots += probed[m][e] ? 1 : 0;
          int expect;
          if (slots == 0)
            expect = now.trained[e];
          else if (slots == 1 && !probed[n][e])
            expect = before[lane].absolute[e];
          else
            continue;
          checked++;
          if (now.absolute[e] != expect)
            bench.error("window %u, lane %d, edge %d: TRK_EDGE plus four "
                        "working indices reads %d, expected %d",
                        n, lane, e, now.absolute[e], expect);
        }
        before[lane] = now;
      }
    }
  }
  if (checked == 0) bench.error("no lane was tracked with both eyes trained");
  return static_cast<int>(bench.errors());
}
