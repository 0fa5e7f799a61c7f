#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "../../sw/pmr_regs.h"
#include "../models/ctrl_model.h"
#include "../models/dram_model.h"
#include "../models/monitors.h"
#include "../models/pi_model.h"
#include "Vpmr_top.h"
#include "bench.h"
#include "mission_env.h"

namespace {

// SETTINGS
const double kToneMhz = 77.3;
const unsigned kSampleLog2 = 6;
// The full long check rejects the tone at 64 samples, so every table maps
// an index to itself, which is exact for the ideal interpolators here.
const unsigned kQmaxLong = 256;
const uint64_t kBootTimeout = 3000000;
const unsigned kInterval = 1000;
const double kDriftPerCycle = 1.0 / 20000;  // steps
const unsigned kSettleWindows = 12;   // before the distances count
const unsigned kWindowBudget = 300;
// longest preparation of a window after the fall of maint_req, with the
// slack of the controller's release of maint_ack (interface note, section
// Mission, Decision)
const unsigned kPrepMax = 420 + 4;
// The target is one step from the eye center. A sharp eye of a whole number
// of steps gives edge estimates on half steps and puts the worst distance
// near 1.2 steps, so the smoke tests only check that the codes follow the
// drift and leave the target to the drift tests.
const double kFollowLimit = 1.5;

// WINDOW WATCH
// The controller model grants and drops the windows. This agent only
// records the rises and falls of maint_req and the cycles of each window
// with maint_req and maint_ack both high.
class MaintWatch : public Agent {
 public:
  std::vector<uint64_t> rises;
  std::vector<unsigned> lengths;  // cycles with maint_req and maint_ack high
  std::vector<uint64_t> ends;     // cycle of each fall of maint_req
  std::vector<bool> dropped;      // an early drop came before that fall
  unsigned drops = 0;

  void clk_after_edge(Bench &b) override {
    cycle++;
    bool req = b.top->maint_req;
    bool ack = b.top->maint_ack;
    if (req && !last_req) {
      rises.push_back(cycle);
      length = 0;
      early = false;
    }
    if (req && ack) length++;
    if (req && last_req && last_ack && !ack) {
      drops++;
      early = true;
    }
    if (!req && last_req) {
      lengths.push_back(length);
      ends.push_back(cycle);
      dropped.push_back(early);
    }
    last_req = req;
    last_ack = ack;
  }

 private:
  uint64_t cycle = 0;
  bool last_req = false;
  bool last_ack = false;
  bool early = false;
  unsigned length = 0;
};

BenchConfig bench_config(uint64_t seed) {
  BenchConfig config;
  config.seed = seed;
  config.tone_mhz = kToneMhz;
  return config;
}

// BENCH WITH TRACKING
class TrackEnv {
 public:
  explicit TrackEnv(uint64_t seed)
      : bench(bench_config(seed)),
        bank(bench, seed * 3 + 1),
        monitor(bench),
        dram(bench, bank, seed * 5 + 2),
        ctrl(bench, dram, CtrlConfig(), seed * 7 + 3) {
    for (int pi = 0; pi < PiBank::kPiNum; pi++) bank.make_ideal(pi);
    bench.add_agent(&bank);
    bench.add_agent(&monitor);
    bench.add_agent(&dram);
    bench.add_agent(&ctrl);
    bench.add_agent(&maint);
    pmr_set_watchdog(20000000);
    // SETTLE is left at its reset value
    ctrl.cfg.settle = PMR_SETTLE_RESET;
    // 40-step eyes, failing bursts of random data
    dram.randomize(40, 40, 40, 40);
    dram.fail_random = true;
  }

  Bench bench;
  PiBank bank;
  PiMonitor monitor;
  DramModel dram;
  CtrlModel ctrl;
  MaintWatch maint;
  double worst_rd = 0.0;
  double worst_wr = 0.0;
  unsigned distances = 0;

  bool boot();
  void enable_tracking();
  void run_windows(unsigned windows);
  void check_working_codes();
  void check_intervals();
  unsigned window_max() const;
  double window_mean() const;
};

bool TrackEnv::boot() {
  Bench &b = bench;
  b.power_on();
  b.apb_write(PMR_CAL_CFG, PMR_CAL_SAMPLE_LOG2(kSampleLog2) | PMR_CAL_MONO_TOL(64));
  b.apb_write(PMR_RATIO_QMAX, PMR_RATIO_QMAX_F(kQmaxLong) | PMR_RATIO_QMAX_SHORT_F(8));
  b.apb_write(PMR_TRN_LAT, PMR_LAT_MIN(ctrl.cfg.lat_min) | PMR_LAT_MAX(ctrl.cfg.lat_max) |
                               PMR_WR_LAT(ctrl.cfg.wr_lat));
  ctrl.clear_log();
  b.apb_write(PMR_CTRL, PMR_CTRL_BOOT | PMR_CTRL_WL_EN | PMR_CTRL_RDEYE_EN | PMR_CTRL_WREYE_EN);
  uint64_t limit = b.clk_cycles + kBootTimeout;
  while (b.clk_cycles < limit) {
    if (PMR_STATUS_STATE(b.apb_read(PMR_STATUS)) == PMR_BOOT_DONE) break;
    b.run_clk(100);
  }
  if (!b.top->init_done) {
    b.error("boot did not reach DONE");
    return false;
  }
  for (int l = 0; l < dram::kLanes; l++) {
    uint32_t wr = b.apb_read(PMR_LANE_WR(l));
    if (!(wr & PMR_LANE_RD_OK) || !(wr & PMR_LANE_WR_OK)) b.error("lane %d eyes not trained (0x%08x)", l, wr);
  }
  return true;
}

void TrackEnv::enable_tracking() {
  bench.apb_write(PMR_TRK_INTERVAL, kInterval);
  bench.apb_write(PMR_TRK_CFG, PMR_TRK_CFG_RESET | PMR_TRK_TRACK_EN);
}

// Runs window by window. The eyes drift between windows, and the distance
// of every tracked interpolator to its eye center is taken while no window
// is open.
void TrackEnv::run_windows(unsigned windows) {
  Bench &b = bench;
  size_t first = maint.rises.size();
  uint64_t drift_cycle = b.clk_cycles;
  uint64_t limit = b.clk_cycles + uint64_t(windows + 2) * kInterval * 2;
  while (maint.ends.size() < first + windows && b.clk_cycles < limit) {
    size_t ended = maint.ends.size();
    b.run_until([&] { return maint.ends.size() > ended; }, 4 * kInterval);
    if (maint.ends.size() == ended) break;
    if (maint.ends.size() - first > kSettleWindows && !maint.dropped.back()) {
      double ck = bank.phase_steps(dram::kPiCkca);
      for (int l = 0; l < dram::kLanes; l++) {
        double rd = std::fabs(dram::diff(bank.phase_steps(dram::pi_rdqs(l)), dram.lane[l].rd_center));
        double wr = std::fabs(dram::diff(bank.phase_steps(dram::pi_wdq(l)), dram.wr_center(l, ck)));
        worst_rd = std::max(worst_rd, rd);
        worst_wr = std::max(worst_wr, wr);
        distances++;
      }
    }
    double drift = double(b.clk_cycles - drift_cycle) * kDriftPerCycle;
    drift_cycle = b.clk_cycles;
    for (int l = 0; l < dram::kLanes; l++) {
      DramLane &d = dram.lane[l];
      d.rd_center = dram::wrap(d.rd_center + drift);
      d.skew = dram::wrap(d.skew - drift);
    }
  }
  if (distances == 0) b.error("no distance to an eye center was taken");
  if (maint.ends.size() < first + windows)
    b.error("%zu windows ended, %u expected", maint.ends.size() - first, windows);
}

// Between windows every tracked interpolator sits on its working code.
void TrackEnv::check_working_codes() {
  Bench &b = bench;
  b.run_until([&] { return !b.top->maint_req; }, 4 * kInterval);
  for (int l = 0; l < dram::kLanes; l++) {
    for (int pi : {dram::pi_wdq(l), dram::pi_rdqs(l)}) {
      uint32_t code = b.apb_read(PMR_CODE(pi));
      uint32_t work = b.apb_read(PMR_WORK(pi));
      if (PMR_CODE_INDEX(code) != PMR_WORK_INDEX(work))
        b.error("pi %d on index %u between windows, working index %u", pi, PMR_CODE_INDEX(code),
                PMR_WORK_INDEX(work));
      if (int(PMR_CODE_RAW(code)) != bank.taken_code(pi))
        b.error("pi %d CODE raw %u, interpolator holds %d", pi, PMR_CODE_RAW(code), bank.taken_code(pi));
    }
  }
}

// A rise comes exactly one interval after the one before, unless the
// window before it was still open or its grant still high then, or the
// preparation of the next window had not finished.
void TrackEnv::check_intervals() {
  Bench &b = bench;
  uint64_t held = 0;
  for (size_t n = 1; n < maint.rises.size() && n <= maint.ends.size(); n++) {
    uint64_t due = maint.rises[n - 1] + kInterval;
    uint64_t free_at = maint.ends[n - 1] + kPrepMax;
    if (maint.rises[n] > due) held = std::max(held, maint.rises[n] - maint.ends[n - 1]);
    if (maint.rises[n] < due || maint.rises[n] > std::max(due, free_at))
      b.error("window %zu rose %llu cycles after the one before, %llu after the last fall", n,
              (unsigned long long)(maint.rises[n] - maint.rises[n - 1]),
              (unsigned long long)(maint.rises[n] - maint.ends[n - 1]));
  }
  b.info("longest time from a fall of maint_req to a rise held past its interval: %llu cycles",
         (unsigned long long)held);
}

unsigned TrackEnv::window_max() const {
  unsigned top = 0;
  for (unsigned len : maint.lengths) top = std::max(top, len);
  return top;
}

double TrackEnv::window_mean() const {
  if (maint.lengths.empty()) return 0.0;
  double sum = 0;
  for (unsigned len : maint.lengths) sum += len;
  return sum / maint.lengths.size();
}

}  // namespace

// TESTS
// Drift of one step per 20,000 cycles on 40-step eyes: windows come at the
// interval, codes sit on their working codes between windows, and every
// read DQS and write DQ follows its eye center.
PMR_TEST(track_smoke) {
  TrackEnv env(args.seed);
  if (!env.boot()) return env.bench.errors();
  env.enable_tracking();
  unsigned windows = args.quick ? 30 : 80;
  env.run_windows(windows);
  env.check_working_codes();
  env.check_intervals();
  env.bench.info("%zu windows, longest %u cycles, mean %.1f, worst distance read DQS %.2f, write DQ %.2f steps",
                 env.maint.lengths.size(), env.window_max(), env.window_mean(), env.worst_rd, env.worst_wr);
  if (env.worst_rd > kFollowLimit) env.bench.error("read DQS %.2f steps from its eye center", env.worst_rd);
  if (env.worst_wr > kFollowLimit) env.bench.error("write DQ %.2f steps from its eye center", env.worst_wr);
  if (!env.dram.app_intact()) env.bench.error("application data region changed");
  return env.bench.errors();
}

// Early drops at random points of a window: every restore window puts the
// codes back, and tracking goes on.
PMR_TEST(track_drop) {
  TrackEnv env(args.seed);
  if (!env.boot()) return env.bench.errors();
  std::mt19937_64 rng(args.seed * 13 + 7);
  for (unsigned w = 0; w < 90; w++) {
    if (rng() % 10 >= 3) continue;
    DropPlan plan;
    plan.window = w;
    plan.event = DROP_CYCLE;
    plan.delay = 1 + unsigned(rng() % 500);
    env.ctrl.drops.push_back(plan);
  }
  env.enable_tracking();
  env.run_windows(args.quick ? 30 : 60);
  env.check_working_codes();
  uint32_t sticky = env.bench.apb_read(PMR_STICKY);
  env.bench.info("%u early drops, %zu windows, worst distance read DQS %.2f, write DQ %.2f steps",
                 env.maint.drops, env.maint.lengths.size(), env.worst_rd, env.worst_wr);
  if (env.maint.drops == 0) env.bench.error("no window was dropped");
  if (!(sticky & PMR_STK_WIN_DROP)) env.bench.error("STICKY 0x%04x without WIN_DROP", sticky);
  if (env.worst_rd > kFollowLimit) env.bench.error("read DQS %.2f steps from its eye center", env.worst_rd);
  if (env.worst_wr > kFollowLimit) env.bench.error("write DQ %.2f steps from its eye center", env.worst_wr);
  return env.bench.errors();
}

// The window budget at reset settings with 40-step eyes: at most 300 cycles
// from the rise of maint_ack to the fall of maint_req.
PMR_TEST(track_window_budget) {
  TrackEnv env(args.seed);
  // Grants come within 40 cycles, so that a window of 300 cycles leaves
  // every rise of maint_req due on its interval.
  env.ctrl.cfg.ack_long_prob = 0.0;
  ChannelWatch channel;
  env.bench.add_agent(&channel);
  if (!env.boot()) return env.bench.errors();
  env.enable_tracking();
  channel.start(env.bench.clk_cycles + 1);
  env.run_windows(args.quick ? kSettleWindows + 4 : 24);
  env.check_intervals();
  report_channel(env.bench, channel, kInterval);
  std::vector<unsigned> sorted = env.maint.lengths;
  std::sort(sorted.begin(), sorted.end());
  env.bench.info("window lengths: shortest %u, median %u, longest %u cycles over %zu windows",
                 sorted.empty() ? 0 : sorted.front(), sorted.empty() ? 0 : sorted[sorted.size() / 2],
                 env.window_max(), sorted.size());
  // commands of the shortest and the longest window, in cycles from the grant
  const WindowRecord *shortest = nullptr;
  const WindowRecord *longest = nullptr;
  for (const WindowRecord &w : env.ctrl.windows) {
    if (!w.mission || w.early || !w.req_fall) continue;
    if (!shortest || w.length() < shortest->length()) shortest = &w;
    if (!longest || w.length() > longest->length()) longest = &w;
  }
  for (const WindowRecord *w : {shortest, longest}) {
    if (!w) continue;
    std::string text;
    for (const CmdRecord &c : env.ctrl.cmds) {
      if (c.cycle < w->ack_rise || c.cycle > w->req_fall) continue;
      char item[24];
      std::snprintf(item, sizeof item, " %s@%llu", (c.cmd & 0xF) == 7 ? "W" : "R",
                    (unsigned long long)(c.cycle - w->ack_rise));
      text += item;
    }
    env.bench.info("window of %llu cycles, commands:%s", (unsigned long long)w->length(), text.c_str());
  }
  if (env.window_max() > kWindowBudget)
    env.bench.error("longest window %u cycles, budget %u", env.window_max(), kWindowBudget);
  return env.bench.errors();
}
