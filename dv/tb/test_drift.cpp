#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <string>
#include <vector>

#include "../models/ctrl_model.h"
#include "../models/drift.h"
#include "../models/dram_model.h"
#include "../models/monitors.h"
#include "../models/pi_model.h"
#include "../ref/cal_ref.h"
#include "../ref/track_ref.h"
#include "Vpmr_top.h"
#include "../../sw/pmr_regs.h"
#include "bench.h"
#include "mission_env.h"
#include "pmr_fields.h"

namespace {

// nearest-code table of a model, straight from its phases
std::vector<int> nearest_table(const PiBank &bank, int pi) {
  std::vector<int> codes(128);
  for (int k = 0; k < 128; k++) {
    int best = 0;
    double best_distance = 1e9;
    for (int c = 0; c <= 128; c++) {
      double phase = c == 128 ? 128.0 : bank.code_phase(pi, c);
      double distance = std::fabs(phase - k);
      if (distance < best_distance) {
        best = c % 128;
        best_distance = distance;
      }
    }
    codes[k] = best;
  }
  return codes;
}

// floor by dense sampling of the arc, to check the gap-middle shortcut
double sampled_floor(const PiBank &bank, int pi, double low, double high) {
  const int kPoints = 20000;
  double worst = 0.0;
  for (int i = 0; i <= kPoints; i++)
    worst = std::max(worst, code_distance(bank, pi, low + (high - low) * i /
                                                         kPoints));
  return worst;
}

}  // namespace

// Mission models against cases worked by hand, so that a wrong model cannot
// pass for a right one in the drift tests.
PMR_TEST(mission_models) {
  BenchConfig config;
  config.seed = args.seed;
  Bench bench(config);
  PiBank bank(bench, args.seed * 11 + 5);
  DramModel dram(bench, bank, args.seed * 13 + 7);
  bench.add_agent(&bank);
  bench.add_agent(&dram);
  auto near = [&](const char *name, double got, double want, double tolerance) {
    if (std::fabs(got - want) > tolerance)
      bench.error("%s: %.4f, expected %.4f", name, got, want);
  };

  // DRIFT PATH
  DriftPath path;
  path.origin = 100;
  path.add(1000, 0.001);
  path.add(500, -0.002);
  near("before the origin", path.at(50), 0.0, 1e-12);
  near("first segment", path.at(600), 0.5, 1e-12);
  near("turn", path.at(1100), 1.0, 1e-12);
  near("second segment", path.at(1350), 0.5, 1e-12);
  near("after the last segment", path.at(5000), 0.0, 1e-12);
  double low = 0.0, high = 0.0;
  path.range(300, 1500, low, high);
  near("range low", low, 0.2, 1e-12);
  near("range high", high, 1.0, 1e-12);

  std::mt19937_64 rng(args.seed);
  const double kRate = 1.0 / 20000;
  path.origin = 0;
  path.randomize(rng, 800000, kRate, 20000, 200000);
  if (path.peak_rate() > kRate * (1 + 1e-12))
    bench.error("random path rate %.3g above %.3g", path.peak_rate(), kRate);
  int turns = 0;
  double last_step = 0.0;
  for (uint64_t t = 0; t < 800000; t += 1000) {
    double step = path.at(t + 1000) - path.at(t);
    if (std::fabs(step) > 1000 * kRate * (1 + 1e-9))
      bench.error("random path moves %.4f steps in 1,000 cycles", step);
    if (step * last_step < 0) turns++;
    if (step != 0) last_step = step;
  }
  if (turns < 3) bench.error("random path turned only %d times", turns);
  if (path.end() < 800000) bench.error("random path ends at %llu",
                                       (unsigned long long)path.end());

  // HALF-GAP FLOOR
  bank.make_ideal(0);
  bank.set_offset(0, 0.0);
  near("floor inside a gap", half_gap_floor(bank, 0, 10.2, 10.4), 0.4, 1e-9);
  near("floor over a gap middle", half_gap_floor(bank, 0, 10.2, 11.2), 0.5,
       1e-9);
  near("floor across the wrap", half_gap_floor(bank, 0, 127.7, 128.1), 0.3,
       1e-9);
  near("floor over the wrap middle", half_gap_floor(bank, 0, 127.4, 128.1), 0.5,
       1e-9);
  bank.set_offset(0, 0.25);
  near("floor with an offset", half_gap_floor(bank, 0, 10.2, 10.2), 0.05, 1e-9);
  DriftPath short_path;
  short_path.add(100, 0.01);
  near("floor along a path", path_floor(bank, 0, 3.0, short_path, 0, 100),
       0.5, 1e-9);
  for (int trial = 0; trial < 20; trial++) {
    bank.make_random(1, 4.0);
    bank.set_offset(1, double(rng() % 12800) / 100);
    double from = double(rng() % 12800) / 100;
    double to = from + double(rng() % 1500) / 100;
    double fast = half_gap_floor(bank, 1, from, to);
    double slow = sampled_floor(bank, 1, from, to);
    if (fast < slow - 1e-9 || fast > slow + 0.01)
      bench.error("floor over %.2f..%.2f: %.4f, sampled %.4f", from, to, fast,
                  slow);
  }

  // INTERPOLATOR MODELS
  bank.make_near_ideal(2, 0.1);
  double inl = 0.0;
  for (int c = 0; c < 128; c++)
    inl = std::max(inl, std::fabs(bank.code_phase(2, c) - c));
  near("near-ideal INL", inl, 0.1, 1e-9);

  for (int variant = 0; variant < 4; variant++) {
    int clump = 2 + variant % 2;
    bool below = variant >= 2;
    double phase = 37.3 + 20 * variant;
    bank.make_repeated(3, phase, clump, 2.8, below);
    int k = PiBank::kRepeatIndex;
    near("repeated pair position", bank.offset(3) + k, phase, 1e-9);
    std::vector<int> codes = nearest_table(bank, 3);
    if (codes[k] != codes[k + 1] || codes[k - 1] == codes[k] ||
        codes[k + 2] == codes[k])
      bench.error("repeated model %d: indices %d..%d hold %d %d %d %d",
                  variant, k - 1, k + 2, codes[k - 1], codes[k], codes[k + 1],
                  codes[k + 2]);
    for (int log2n : {10, 14}) {
      calref::Table t = noise_free_table(bank, 3, log2n);
      if (!t.checks_ok() || t.code[k] != t.code[k + 1])
        bench.error("repeated model %d at 2^%d samples: checks %d%d%d, "
                    "indices %d and %d hold %d and %d",
                    variant, log2n, t.fail_mono, t.fail_gap, t.fail_span, k,
                    k + 1, t.code[k], t.code[k + 1]);
    }
  }

  // EYE EDGES
  // Read DQS of lane 0 is placed by the offset of its interpolator, which
  // holds code 0 of an ideal model.
  bench.power_on();
  bench.run_clk(8);
  int rdqs = dram::pi_rdqs(0);
  bank.make_ideal(rdqs);
  bank.jitter_ps = 0.0;
  DramLane &lane = dram.lane[0];
  lane.rd_center = 64.0;
  lane.rd_width = 30.0;
  // A failing bit reads a random value, so the share of mismatching bits
  // is half the share of failing ones.
  auto mismatch = [&](double phase, int bursts) {
    bank.set_offset(rdqs, phase);
    uint64_t wrong = 0;
    for (int i = 0; i < bursts; i++) {
      Burst b = dram.mpr_burst(dram.begin(0));
      wrong += __builtin_popcountll(b.dq ^ dram::kPatMpr);
    }
    return double(wrong) / (64.0 * bursts);
  };
  dram.edge_jitter = 1.0;
  dram.grain = dram::GRAIN_BIT;
  near("pass at the center", mismatch(64.0, 100), 0.0, 0.0);
  near("fail far out", mismatch(64.0 + 23.0, 400), 0.5, 0.01);
  near("fail at the edge", mismatch(64.0 + 15.0, 800), 0.25, 0.02);
  near("fail one sigma inside", mismatch(64.0 + 14.0, 800), 0.0793, 0.015);
  near("fail one sigma outside", mismatch(79.0 + 1.0, 800), 0.4207, 0.02);
  near("fail at the left edge", mismatch(49.0, 800), 0.25, 0.02);

  // edge draws per bit and per beat
  auto failing = [&](double phase, int draws, bool &grouped) {
    uint64_t count = 0;
    grouped = true;
    for (int i = 0; i < draws; i++) {
      uint64_t errors = dram.eye_errors(phase, 64.0, 30.0);
      count += __builtin_popcountll(errors);
      for (int beat = 0; beat < 8; beat++) {
        uint8_t byte = uint8_t(errors >> (8 * beat));
        grouped = grouped && (byte == 0 || byte == 0xFF);
      }
    }
    return double(count) / (64.0 * draws);
  };
  bool grouped = false;
  near("bit draws at the edge", failing(79.0, 400, grouped), 0.5, 0.02);
  if (grouped) bench.error("per-bit jitter failed whole beats only");
  dram.grain = dram::GRAIN_BEAT;
  near("beat draws at the edge", failing(79.0, 800, grouped), 0.5, 0.03);
  if (!grouped) bench.error("per-beat jitter split a beat");
  dram.grain = dram::GRAIN_BURST;
  near("burst draws one sigma in", failing(78.0, 4000, grouped), 0.1587, 0.03);
  dram.grain = dram::GRAIN_BIT;

  // drift carries the center, and the model reports it
  lane.rd_drift.clear();
  lane.rd_drift.origin = bench.clk_cycles;
  lane.rd_drift.add(1000, -0.01);
  bench.run_clk(500);
  near("drifted center", dram.rd_center_at(0, bench.clk_cycles), 59.0, 1e-9);
  near("drifted edge", mismatch(74.0, 800), 0.25, 0.02);
  lane.rd_vanished = true;
  near("vanished eye", mismatch(59.0, 400), 0.5, 0.01);
  lane.rd_vanished = false;
  near("reopened eye", mismatch(59.0, 50), 0.0, 0.0);

  // write eye through pattern writes and reads at the read center
  bank.make_ideal(dram::pi_wdq(0));
  bank.make_ideal(dram::kPiCkca);
  lane.skew = 0.0;
  lane.wr_width = 30.0;
  double write_center = dram.wr_center_at(0, bench.clk_cycles);
  near("write center", write_center, 32.0, 1e-9);
  bank.set_offset(dram::pi_wdq(0), write_center + 15.0);
  uint64_t wrong = 0;
  const int kWrites = 800;
  for (int i = 0; i < kWrites; i++) {
    dram.pat_write(dram.begin(0), i % 4);
    wrong += __builtin_popcountll(dram.stored(0) ^ dram::kPatterns[i % 4]);
  }
  near("write fail at the edge", double(wrong) / (64.0 * kWrites), 0.25, 0.02);

  // APPLICATION REGION AND MODES
  dram.mode = dram::MODE_NONE;
  dram.app_write(1, 5, 0x1234);
  if (dram.app_read(1, 5) != 0x1234) bench.error("application write lost");
  dram.mode = dram::MODE_MPR;
  dram.app_write(1, 5, 0x5678);
  if (dram.app_read(1, 5) != dram::kPatMpr)
    bench.error("a read in MPR mode returned array data");
  dram.mode = dram::MODE_NONE;
  if (dram.app_read(1, 5) != 0x1234)
    bench.error("a write in MPR mode reached the array");
  if (!dram.app_intact()) bench.error("application region changed");
  dram.stray_write(2, 0);
  if (dram.app_intact()) bench.error("a stray write went unseen");
  return bench.errors();
}

// HARNESS SELF-TEST
// A scripted stand-in for the block drives the outputs of the top level
// after every edge, ahead of every model, so that the controller model and
// the monitors can be run through windows, drops and planted faults without
// the tracker. The design under it stays idle and its own outputs are
// overwritten.
namespace {

struct FakeStep {
  int pi;
  int delta;  // +1 or -1 raw code
};

struct FakeFaults {
  bool double_step = false;    // two linear steps of one interpolator
  bool fall_pending = false;   // maint_req falls with a strobe pending
  bool strobe_closed = false;  // a strobe with maint_ack low
  bool leave_mpr = false;      // the window ends in MPR mode
  bool request_outside = false;  // trn_req raised between windows
};

class FakeBlock : public Agent {
 public:
  explicit FakeBlock(unsigned lat_max)
      : drain(lat_max + 4), next_request(first_request) {}

  unsigned interval = 600;
  unsigned settle = 4;
  unsigned first_request = 300;
  std::vector<std::vector<FakeStep>> plan;  // steps of window n, cycled
  std::vector<int> commands = {ctrl::kWlEnter,  ctrl::kWlPulse,
                               ctrl::kWlExit,   ctrl::kMprEnter,
                               ctrl::kMprRead,  ctrl::kMprRead,
                               ctrl::kMprExit,  ctrl::kPatWrite,
                               ctrl::kPatRead};
  FakeFaults faults;
  int code[PiBank::kPiNum] = {};
  unsigned windows_done = 0;
  unsigned restores = 0;

  void on_por(Bench &) override {
    for (int &c : code) c = 0;
    phase = IDLE;
    req = trn_req = false;
    pending = -1;
  }

  void clk_after_edge(Bench &bench) override {
    Vpmr_top *top = bench.top;
    uint64_t now = bench.clk_cycles;
    bool ack = top->maint_ack;
    bool gnt = top->trn_gnt;
    uint32_t update = 0;
    if (trn_req && gnt) trn_req = false;
    bool running = top->por_n && top->rst_n;

    if (faults.strobe_closed && req && !ack && pending >= 0) {
      faults.strobe_closed = false;
      update = 1u << pending;
      pending = -1;
    }

    // An early drop withdraws a waiting command and ends the window, and
    // maint_req stays up as the request of the restore window. A launched
    // step stays pending.
    if (running && req && ack_level && !ack && phase != IDLE) {
      trn_req = false;
      phase = WAIT;
      restore = true;
    }
    ack_level = ack;
    bool settled = now >= settle_until;

    switch (running ? phase : IDLE) {
      case IDLE:
        if (running && now >= next_request) {
          req = true;
          next_request = now + interval;
          for (int pi = 0; pi < PiBank::kPiNum; pi++) start[pi] = code[pi];
          load_window();
          phase = WAIT;
        }
        if (faults.request_outside && windows_done == 2 && !trn_req &&
            running) {
          faults.request_outside = false;
          trn_req = true;
          trn_cmd = ctrl::kPatRead;
        }
        break;
      case WAIT:
        if (ack) {
          if (restore) load_restore(now);
          phase = STEPS;
        }
        break;
      case STEPS:
        if (pending >= 0) {
          if (ack && now >= changed_at + 2) {
            update = 1u << pending;
            pending = -1;
            settle_until = now + settle;
          }
        } else if (ack && settled && !steps.empty()) {
          FakeStep s = steps.front();
          steps.erase(steps.begin());
          code[s.pi] = (code[s.pi] + s.delta) & 0x7F;
          pending = s.pi;
          changed_at = now;
        } else if (settled && steps.empty()) {
          phase = COMMANDS;
        }
        break;
      case COMMANDS:
        if (!trn_req && !queue.empty() && ack) {
          trn_req = true;
          trn_cmd = uint8_t(queue.front());
          queue.erase(queue.begin());
        } else if (!trn_req && queue.empty()) {
          drain_until = now + drain;
          phase = DRAIN;
        }
        break;
      case DRAIN:
        if (now >= drain_until && settled) {
          if (faults.fall_pending) {
            faults.fall_pending = false;
            code[1] = (code[1] + 1) & 0x7F;
            pending = 1;
            changed_at = now;
          }
          req = false;
          restore = false;
          windows_done++;
          phase = IDLE;
        }
        break;
    }

    // DRIVE THE OUTPUTS
    top->maint_req = req;
    top->init_done = running && now > first_request / 2;
    top->trn_req = trn_req;
    top->trn_cmd = trn_cmd;
    top->pi_update = update;
    uint64_t words[2] = {0, 0};
    for (int pi = 0; pi < PiBank::kPiNum; pi++) {
      uint64_t gray = uint64_t(binary_to_gray(code[pi]));
      int bit = 7 * pi;
      words[bit / 64] |= gray << (bit % 64);
      if (bit % 64 > 57) words[bit / 64 + 1] |= gray >> (64 - bit % 64);
    }
    top->pi_code[0] = uint32_t(words[0]);
    top->pi_code[1] = uint32_t(words[0] >> 32);
    top->pi_code[2] = uint32_t(words[1]) & 0x7FFFFFFu;
  }

 private:
  enum Phase { IDLE, WAIT, STEPS, COMMANDS, DRAIN };
  Phase phase = IDLE;
  unsigned drain;
  bool req = false, ack_level = false, restore = false;
  bool trn_req = false;
  uint8_t trn_cmd = 0;
  uint64_t next_request = 0;
  uint64_t changed_at = 0, settle_until = 0, drain_until = 0;
  int pending = -1;
  int start[PiBank::kPiNum] = {};
  std::vector<FakeStep> steps;
  std::vector<int> queue;

  void load_window() {
    steps.clear();
    if (!plan.empty()) steps = plan[windows_done % plan.size()];
    if (faults.double_step && windows_done == 1) {
      faults.double_step = false;
      steps = {{5, 1}, {5, 1}};
    }
    queue = commands;
    if (faults.leave_mpr && windows_done == 1) {
      faults.leave_mpr = false;
      queue = {ctrl::kMprEnter, ctrl::kMprRead};
    }
  }

  // Every code goes back to where the window found it, once the reads of
  // the cut window have retired, and the exits follow.
  void load_restore(uint64_t now) {
    restores++;
    settle_until = std::max(settle_until, now + drain);
    queue = {ctrl::kMprExit, ctrl::kWlExit};
    steps.clear();
    for (int pi = 0; pi < PiBank::kPiNum; pi++) {
      int delta = (start[pi] - code[pi]) & 0x7F;
      int count = delta > 64 ? 128 - delta : delta;
      for (int i = 0; i < count; i++)
        steps.push_back({pi, delta > 64 ? -1 : 1});
    }
  }
};

struct HarnessEnv {
  explicit HarnessEnv(uint64_t seed)
      : bench(config(seed)),
        fake(CtrlConfig().lat_max),
        bank(bench, seed * 3 + 1),
        monitor(bench),
        steps(bench),
        dram(bench, bank, seed * 5 + 2),
        ctrl(bench, dram, CtrlConfig(), seed * 7 + 3) {
    bench.add_agent(&fake);
    bench.add_agent(&bank);
    bench.add_agent(&monitor);
    bench.add_agent(&steps);
    bench.add_agent(&dram);
    bench.add_agent(&ctrl);
      ctrl.cfg.app_rate = 0.05;
    ctrl.cfg.ack_long_prob = 0.2;
    ctrl.cfg.ack_long_max = 300;
    fake.plan = {{{2, 1}, {5, -1}}, {{2, -1}}, {{11, -1}, {8, 1}}, {}};
    for (int pi = 0; pi < PiBank::kPiNum; pi++) steps.set_index(pi, 0);
  }

  static BenchConfig config(uint64_t seed) {
    BenchConfig c;
    c.seed = seed;
    return c;
  }

  Bench bench;
  FakeBlock fake;
  PiBank bank;
  PiMonitor monitor;
  StepMonitor steps;
  DramModel dram;
  CtrlModel ctrl;

  void run(uint64_t cycles) {
    bench.power_on();
    bench.run_clk(cycles);
  }
};

// restarts the run's error count once the planted faults are judged
const uint64_t kHarnessWatchdog = 2000000;
unsigned harness_misses = 0;

void miss(const char *fmt, ...) {
  char text[300];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  std::printf("ERROR harness: %s\n", text);
  harness_misses++;
}

}  // namespace

PMR_TEST(mission_harness) {
  harness_misses = 0;

  // PLANTED FAULTS
  // Each fault runs on a bench of its own and must be reported. Their
  // errors are then dropped from the run's count, and a fault that goes
  // unreported counts as an error instead.
  const char *names[5] = {"two steps in one window",
                          "maint_req falls pending",
                          "strobe with maint_ack low",
                          "window ends in MPR mode",
                          "request between windows"};
  for (int fault = 0; fault < 5; fault++) {
    HarnessEnv env(args.seed + 100 + fault);
    FakeFaults &f = env.fake.faults;
    f.double_step = fault == 0;
    f.fall_pending = fault == 1;
    f.strobe_closed = fault == 2;
    f.leave_mpr = fault == 3;
    f.request_outside = fault == 4;
    if (fault == 2) env.ctrl.drops.push_back({0, DROP_PENDING, 0, 0});
    std::printf("INFO  planted fault, errors expected: %s\n", names[fault]);
    env.run(3000);
    bool seen = false;
    if (fault == 0)
      seen = env.steps.step_errors > 0;
    else if (fault == 2)
      seen = env.bench.errors() > 0 && env.ctrl.drops[0].fired;
    else if (fault == 3)
      seen = env.ctrl.window_errors > 0 && env.ctrl.app_errors > 0;
    else
      seen = env.ctrl.window_errors > 0;
    if (!seen)
      miss("%s went unreported (%u errors)", names[fault], env.bench.errors());
  }
  pmr_set_watchdog(kHarnessWatchdog);

  // CLEAN RUN WITH DROPS
  HarnessEnv env(args.seed);
  Bench &b = env.bench;
  const int kEvents = 6;
  const DropEvent events[kEvents] = {DROP_CYCLE, DROP_PENDING, DROP_STROBE,
                                     DROP_MPR,   DROP_READ,    DROP_WL};
  // a pending strobe comes two cycles after its change, so that drop can
  // wait one cycle at most
  for (int i = 0; i < kEvents; i++)
    env.ctrl.drops.push_back({unsigned(3 + 3 * i), events[i], 0,
                              events[i] == DROP_PENDING ? 1u : 2u});
  env.run(22 * env.fake.interval);

  for (size_t i = 0; i < env.ctrl.drops.size(); i++)
    if (!env.ctrl.drops[i].fired) miss("drop plan %zu did not fire", i);
  unsigned ended = 0, early = 0;
  uint64_t longest = 0;
  for (const WindowRecord &w : env.ctrl.windows) {
    if (!w.mission) continue;
    ended += w.ack_fall != 0;
    early += w.early;
    longest = std::max(longest, w.length());
    if (!w.early && w.req_fall == 0 && w.ack_fall != 0)
      miss("window granted at %llu ended without a maint_req fall",
           (unsigned long long)w.ack_rise);
  }
  b.info("%zu grants, %u early drops, %u restore passes, longest window %llu "
         "cycles, %llu application reads, %llu writes, %llu region checks",
         env.ctrl.windows.size(), early, env.fake.restores,
         (unsigned long long)longest, (unsigned long long)env.ctrl.app_reads,
         (unsigned long long)env.ctrl.app_writes,
         (unsigned long long)env.ctrl.app_checks);
  if (early != unsigned(kEvents))
    miss("%u early drops, expected %d", early, kEvents);
  if (env.fake.restores != unsigned(kEvents))
    miss("%u restore passes", env.fake.restores);
  if (env.ctrl.app_checks != ended)
    miss("%llu region checks after %u windows",
         (unsigned long long)env.ctrl.app_checks, ended);
  if (env.ctrl.app_reads == 0 || env.ctrl.app_writes == 0)
    miss("no application traffic");

  // the first clean windows move exactly the interpolators of the plan
  std::vector<uint32_t> moved;
  for (const auto &w : env.steps.windows)
    if (!w.cut) moved.push_back(w.moved);
  const uint32_t want[3] = {(1u << 2) | (1u << 5), 1u << 2,
                            (1u << 11) | (1u << 8)};
  for (int i = 0; i < 3 && i < int(moved.size()); i++)
    if (moved[i] != want[i])
      miss("clean window %d moved 0x%04x, planned 0x%04x", i, moved[i],
           want[i]);
  int code11 = env.fake.code[11];
  if (!env.steps.candidates(11)[code11])
    miss("pi 11 on raw code %d is not among its candidates", code11);
  return int(harness_misses + b.errors());
}

// TRACKER REFERENCE RULES
// Cases worked by hand from the interface note, section Mission, so that a
// wrong reference cannot agree with a wrong design.
PMR_TEST(track_rules) {
  using namespace track_ref;
  BenchConfig config;
  config.seed = args.seed;
  Bench bench(config);
  auto expect = [&](const char *name, int64_t got, int64_t want) {
    if (got != want)
      bench.error("%s: %lld, expected %lld", name, (long long)got,
                  (long long)want);
  };

  // arithmetic
  expect("sd of 0x8000", sd(0x8000), -32768);
  expect("sd of 0x7FFF", sd(0x7FFF), 32767);
  expect("sd of -1", sd(-1), -1);
  expect("sd past a period", sd(65536 + 5), 5);
  expect("shift of -1", shift_down(-1, 7), -1);
  expect("shift of -128", shift_down(-128, 7), -1);
  expect("shift of -129", shift_down(-129, 7), -2);
  expect("shift of 127", shift_down(127, 7), 0);

  train_ref::Table table;
  table.valid = true;
  table.residue[5] = -3;
  table.residue[127] = 20;
  table.residue[0] = -16;
  expect("ph with a residue", ph(table, 5), 2512);
  expect("ph of index 127", ph(table, 127), 65344);
  expect("ph below zero", ph(table, 0), 65280);
  expect("ph of index 128", ph(table, 128), 65280);
  train_ref::Table invalid;
  invalid.residue[5] = -3;
  expect("ph of an invalid table", ph(invalid, 5), 2560);

  // probe points
  int points[kMaxPoints];
  expect("left count", probe_points(5220, 2, true, points), 4);
  expect("left outside", points[0], 9);
  expect("left inside", points[3], 12);
  probe_points(5220, 2, false, points);
  expect("right outside", points[0], 12);
  expect("right inside", points[3], 9);
  probe_points(100, 2, true, points);
  expect("left across the wrap", points[0], 127);
  expect("left across the wrap, second", points[1], 0);
  probe_points(127 * 512 + 5, 1, false, points);
  expect("right across the wrap", points[0], 0);
  expect("right across the wrap, inside", points[1], 127);
  expect("span 4", probe_points(5220, 4, true, points), 8);
  expect("span 4 outside", points[0], 7);

  // window estimate
  {
    int x[4] = {4608, 5120, 5632, 6144};
    int m[4] = {32, 40, 60, 64};
    expect("left edge, one read", window_estimate(x, m, 4, 1, true), 5312);
  }
  {
    int x[4] = {15360, 14848, 14336, 13824};
    int m[4] = {64, 64, 100, 128};
    expect("right edge, two reads", window_estimate(x, m, 4, 2, false),
           14368);
  }
  {
    int x[4] = {65024, 0, 512, 1024};
    int m[4] = {0, 10, 32, 64};
    expect("left edge across the wrap", window_estimate(x, m, 4, 1, true),
           768);
  }
  {
    int x[4] = {1000, 900, 1500, 2000};
    int m[4] = {64, 32, 32, 32};
    expect("backward step rounds down", window_estimate(x, m, 4, 1, true),
           2050);
  }

  // end term: every point fails, every point passes, three of four reads
  {
    int x[2] = {5120, 5632};
    int m[2] = {128, 128};
    expect("all fail, one step past the innermost",
           window_estimate(x, m, 2, 4, true), 6144);
  }
  {
    int x[2] = {10240, 9728};
    int m[2] = {256, 256};
    expect("all pass, one step outside the outermost",
           window_estimate(x, m, 2, 4, false), 10752);
  }
  {
    int x[2] = {5120, 5632};
    int m[2] = {150, 220};
    int arrived[2] = {3, 4};
    expect("G of three reads of four", point_count(150, 3, 4), 144);
    expect("three reads of four",
           window_estimate(x, m, 2, 4, true, arrived), 5160);
  }
  {
    int x[2] = {5120, 5632};
    int m[2] = {80, 100};
    expect("two reads with an end term", window_estimate(x, m, 2, 2, true),
           5520);
  }

  // end points held against their grid points
  {
    // innermost raw code far below its grid point, every point failing
    int x[2] = {5120, 5200};
    int m[2] = {128, 128};
    int index[2] = {10, 11};
    expect("failing inside held a step past its grid point",
           window_estimate(x, m, 2, 4, true, nullptr, index), 6144);
    expect("a write edge is held two steps past it",
           window_estimate(x, m, 2, 4, true, nullptr, index, 1024), 6656);
    expect("without indices nothing is held",
           window_estimate(x, m, 2, 4, true), 5712);
  }
  {
    // right edge, outermost raw code far inside its grid point, all passing
    int x[2] = {10300, 10240};
    int m[2] = {256, 256};
    int index[2] = {21, 20};
    expect("passing outside held a step past its grid point",
           window_estimate(x, m, 2, 4, false, nullptr, index), 11264);
    int beyond[2] = {11000, 10240};
    expect("passing outside beyond the hold is kept",
           window_estimate(beyond, m, 2, 4, false, nullptr, index), 11512);
    int even[2] = {10752, 10240};
    int two[2] = {128, 128};
    expect("a passing write edge of two reads is held two steps out",
           window_estimate(even, two, 2, 2, false, nullptr, index, 1024),
           11776);
  }

  // settings as they act
  Settings set;
  for (unsigned r : {0u, 1u, 2u, 3u, 4u, 5u, 15u}) {
    set.reads = r;
    int want = r >= 4 ? 4 : r >= 2 ? 2 : 1;
    expect("TRK_READS acts as", set.reads_used(), want);
    expect("write reads", set.write_reads_used(), std::min(want, 2));
  }
  set.persist = 0;
  expect("PERSIST 0", set.persist_used(), 1);
  set.persist = 9;
  expect("PERSIST 9", set.persist_used(), 8);
  expect("reset TRK_CFG", Settings().trk_cfg(false, true), 0x1420F412);
  expect("window 2 reads", write_window(2), 0);
  expect("window 3 writes", write_window(3), 1);
  expect("window 6 reads", write_window(6), 0);
  expect("window 7 writes", write_window(7), 1);
  expect("window 11 writes", write_window(11), 1);
  expect("window 12 reads", write_window(12), 0);

  // persistence of K = 3
  {
    int direction = 0, count = 0;
    expect("first wanted", persist(true, 1, 3, direction, count), 0);
    expect("second wanted", persist(true, 1, 3, direction, count), 0);
    expect("count of two", count, 2);
    expect("third wanted moves", persist(true, 1, 3, direction, count), 1);
    expect("count cleared by the move", count, 0);
    expect("direction kept by the move", direction, 1);
    persist(true, 1, 3, direction, count);
    persist(true, 1, 3, direction, count);
    expect("the other way restarts", persist(true, -1, 3, direction, count),
           0);
    expect("count restarted", count, 1);
    expect("direction taken", direction, -1);
    persist(true, -1, 3, direction, count);
    expect("no move wanted clears", persist(false, -1, 3, direction, count),
           0);
    expect("count cleared", count, 0);
    expect("direction kept", direction, -1);
    expect("K of 1 moves at once", persist(true, -1, 1, direction, count), 1);
  }

  // accumulation
  History h;
  h.slot[5] = 1100;
  h.valid[5] = true;
  h.slot[3] = 1301;
  h.valid[3] = true;
  h.slot[1] = 9999;  // outside the depth
  h.valid[1] = true;
  expect("two slots", accumulate(1000, h, 5, 4), 1201);
  h.clear();
  h.slot[0] = 995;
  h.slot[7] = 994;
  h.slot[6] = 1001;
  for (int s : {0, 7, 6}) h.valid[s] = true;
  expect("three slots across n mod 8 rounds down", accumulate(1000, h, 0, 3),
         997);
  h.clear();
  h.slot[2] = 100;
  h.valid[2] = true;
  expect("slot across the period", accumulate(65500, h, 2, 1), 100);
  expect("no valid slot", accumulate(4321, History(), 2, 8), 4321);
  expect("Q(3)", q_of(3), 21845);
  expect("Q(7)", q_of(7), 9362);

  // decision
  train_ref::Table ideal;
  ideal.valid = true;
  Decision d = decide(ideal, 20, 10 * 512, 31 * 512, 32);
  expect("center", d.center, 256);
  expect("neighbour", d.neighbour, 21);
  expect("neighbour distance", d.distance, 512);
  expect("half a step stays", d.move, 0);
  expect("tie stays", decide(ideal, 20, 10 * 512, 31 * 512, 0).move, 0);
  expect("past the tie moves", decide(ideal, 20, 10 * 512, 31 * 512 + 2, 0).move,
         1);
  expect("hysteresis holds", decide(ideal, 20, 10 * 512, 31 * 512 + 2, 32).move,
         0);
  d = decide(ideal, 20, 5 * 512, 30 * 512, 32);
  expect("down", d.direction, -1);
  expect("down target", d.target, 19);
  d = decide(ideal, 127, 120 * 512, 9 * 512, 32);
  expect("center across the wrap", d.center, 768);
  expect("neighbour across the wrap", d.neighbour, 0);
  expect("move across the wrap", d.target, 0);

  train_ref::Table repeated;
  repeated.valid = true;
  repeated.code[21] = 20;
  repeated.residue[20] = 2;
  repeated.residue[21] = -29;
  d = decide(repeated, 20, 5120, 16824, 32);
  expect("repeated center", d.center, 700);
  expect("repeated neighbour", d.neighbour, 22);
  expect("repeated neighbour distance", d.distance, 992);
  expect("repeated code moves one index", d.target, 21);
  repeated.code[22] = 20;
  repeated.code[23] = 20;
  repeated.code[24] = 20;
  d = decide(repeated, 20, 5120, 16824, 32);
  expect("no other code in four", d.neighbour, 24);
  expect("no other code in four, distance", d.distance, 2016);
  expect("far neighbour holds", d.move, 0);

  // A neighbour of another raw code within HYST of P, or behind it, is
  // passed over for the next one beyond HYST.
  train_ref::Table close;
  close.valid = true;
  close.residue[41] = -29;  // 48 units above index 40, past HYST
  close.residue[42] = -62;  // 32 units above index 40, not past it
  d = decide(close, 40, 30 * 512, 51 * 512 + 400, 32);
  expect("short step center", d.center, 456);
  expect("short step beyond HYST", d.neighbour, 41);
  expect("short step distance", d.distance, 48);
  expect("short step moves", d.target, 41);
  close.residue[41] = -31;  // 16 units above, within HYST
  d = decide(close, 40, 30 * 512, 51 * 512 + 400, 32);
  expect("both within HYST, the next beyond", d.neighbour, 43);
  expect("both within HYST, distance", d.distance, 1536);
  close.residue[41] = -33;  // behind P
  close.residue[42] = 0;
  d = decide(close, 40, 30 * 512, 51 * 512 + 400, 32);
  expect("a neighbour behind P is passed over", d.neighbour, 42);
  close.residue[41] = -30;  // 32 units above
  d = decide(close, 40, 30 * 512, 51 * 512 + 400, 0);
  expect("HYST of 0 takes the first beyond P", d.neighbour, 41);

  // edge register
  expect("edge below", edge_field(5220, 20), -39);
  expect("edge clamped low", edge_field(wrap16(10240 - 20000), 20), -128);
  expect("edge clamped high", edge_field(10240 + 16320, 20), 127);
  expect("edge on the grid", edge_field(10240 + 512, 20), 4);
  return bench.errors();
}

namespace {
const double kDriftRate = 1.0 / 20000;  // steps per cycle, at most
}  // namespace

// EYE CENTERS BETWEEN INDICES
namespace {

// true phase in steps of the raw code that index k of a table holds
double index_phase(const PiBank &bank, const train_ref::Table &table, int pi,
                   int k) {
  int raw = table.valid ? table.code[k & 127] : (k & 127);
  return dram::wrap(bank.code_phase(pi, raw) + bank.offset(pi));
}

// center of the gap between index k and the next index of another raw code
double midpoint(const PiBank &bank, const train_ref::Table &table, int pi,
                int k) {
  int next = k + 1;
  while (table.code[next & 127] == table.code[k & 127] && next < k + 4) next++;
  double low = index_phase(bank, table, pi, k);
  double high = index_phase(bank, table, pi, next);
  return dram::wrap(low + dram::diff(high, low) / 2);
}

}  // namespace

// TRACKER REFERENCE IN CLOSED LOOP
// The reference plans each window, the models answer its commands at the
// planned codes with no design in the loop, and the reference then checks
// the window it planned. This shows what the rules of the note achieve on a
// drifting eye and that the reference follows its own plan. Windows take no
// time here, one every period cycles.
namespace {

class ModelLoop {
 public:
  ModelLoop(Bench &bench, PiBank &bank, DramModel &dram,
            track_ref::Tracker &ref)
      : bench(bench), bank(bank), dram(dram), ref(ref) {}

  unsigned problems = 0;
  unsigned settle = 16;  // windows before the distances count
  double worst[dram::kLanes][2] = {};  // read DQS, write DQ
  unsigned moved[dram::kLanes][2] = {};  // windows that moved a working index
  int work_before[track_ref::kPiNum] = {};

  static const int kProbeWrite = 9;
  static const int kProbeRead = 10;

  void window(uint64_t cycle) {
    using namespace track_ref;
    bench.clk_cycles = cycle;
    measure();
    for (int pi = 0; pi < kPiNum; pi++) work_before[pi] = ref.work(pi);
    Plan p = ref.preview();
    WindowLog log;
    log.open = log.grant = cycle;
    int current[kPiNum];
    for (int pi = 0; pi < kPiNum; pi++)
      current[pi] = log.code_open[pi] = bank.taken_code(pi);
    auto place = [&](const int *want, uint64_t at) {
      for (int pi = 0; pi < kPiNum; pi++) {
        if (want[pi] < 0) continue;
        while (current[pi] != want[pi]) {
          int up = (want[pi] - current[pi]) & 0x7F;
          current[pi] = (current[pi] + (up <= 64 ? 1 : 127)) & 0x7F;
          log.changes.push_back({at, pi, current[pi]});
        }
        bank.hold(pi, current[pi]);
      }
    };

    bool passed[kLanes] = {true, true, true, true};
    int want[kPiNum];
    for (size_t i = 0; i <= p.commands.size(); i++) {
      uint64_t at = cycle + i;
      ref.expected_codes(p, passed, i, want);
      place(want, at);
      if (i == p.commands.size()) break;
      Command c;
      c.cycle = at;
      c.cmd = p.commands[i];
      for (int pi = 0; pi < kPiNum; pi++) c.codes[pi] = current[pi];
      if (c.opcode() == ctrl::kPatWrite)
        for (int l = 0; l < kLanes; l++) dram.pat_write(dram.begin(l), c.select());
      // A probe word is written through the training location and read
      // back at once, on the read DQS code of the write. The read-back of
      // the window then returns it.
      if (c.opcode() == kProbeWrite)
        for (int l = 0; l < kLanes; l++) {
          dram.pat_write(dram.begin(l), c.select() & 3);
          probe[l][c.select()] = dram.pat_read(dram.begin(l));
        }
      if (c.opcode() == kProbeRead) {
        c.read = true;
        c.retired = at + 1;
        for (int l = 0; l < kLanes; l++) {
          c.matched[l] = true;
          c.dq[l] = probe[l][c.select()].dq;
          c.dqs[l] = probe[l][c.select()].dqs;
        }
      }
      if (c.opcode() == ctrl::kPatRead) {
        c.read = true;
        c.retired = at + 1;
        for (int l = 0; l < kLanes; l++) {
          Burst b = dram.pat_read(dram.begin(l));
          c.matched[l] = true;
          c.dq[l] = b.dq;
          c.dqs[l] = b.dqs;
        }
      }
      log.commands.push_back(c);
      if (i == 1)
        for (int l = 0; l < kLanes; l++) passed[l] = read_passes(c, l);
    }
    log.close = cycle + p.commands.size() + 1;
    for (int pi = 0; pi < kPiNum; pi++) log.code_close[pi] = current[pi];

    std::vector<std::string> found;
    ref.window(log, found);
    for (auto &text : found)
      if (problems++ < 10) bench.error("reference: %s", text.c_str());
    if (ref.n() > settle)
      for (int l = 0; l < kLanes; l++) {
        moved[l][0] += ref.work(pi_rdqs(l)) != work_before[pi_rdqs(l)];
        moved[l][1] += ref.work(pi_wdq(l)) != work_before[pi_wdq(l)];
      }
    measure();
  }

 private:
  Bench &bench;
  PiBank &bank;
  DramModel &dram;
  track_ref::Tracker &ref;
  Burst probe[dram::kLanes][16];

  void measure() {
    if (ref.n() < settle) return;
    for (int l = 0; l < dram::kLanes; l++) {
      double rd = std::fabs(dram::diff(bank.phase_steps(dram::pi_rdqs(l)),
                                       dram.rd_center_at(l, bench.clk_cycles)));
      double wr = std::fabs(dram::diff(bank.phase_steps(dram::pi_wdq(l)),
                                       dram.wr_center_at(l, bench.clk_cycles)));
      worst[l][0] = std::max(worst[l][0], rd);
      worst[l][1] = std::max(worst[l][1], wr);
    }
  }
};

}  // namespace

// Settings, all optional, with --set KEY=VALUE:
//   span, reads, edges, hyst, acc, persist   TRK_CFG fields as written
//   period       cycles from one window to the next (1000)
//   drift        cycles per step of the fastest drift, 0 for still eyes
//                (20000)
//   cycles       length of the run after the first window (800000)
//   inl          INL of the random models in steps (4)
//   ideal        1 to run the near-ideal models as well (1)
//   halfway      1 to start every eye center half-way between two indices
//   jitter       eye edge jitter in steps rms (1)
//   judge        0 to print the results without judging them (1)
// With still eyes a run fails on any move of a working index after the
// first 16 windows; otherwise on a distance above the floor plus the budget
// of the design note, and a near-ideal read DQS also above one step.
PMR_TEST(track_loop) {
  BenchConfig config;
  config.seed = args.seed;
  Bench bench(config);
  PiBank bank(bench, args.seed * 3 + 1);
  DramModel dram(bench, bank, args.seed * 5 + 2);
  std::mt19937_64 rng(args.seed);
  track_ref::Settings settings;
  settings.span = unsigned(args.number("span", settings.span));
  settings.reads = unsigned(args.number("reads", settings.reads));
  settings.edge_set = unsigned(args.number("edges", settings.edge_set));
  settings.hyst = unsigned(args.number("hyst", settings.hyst));
  settings.acc = unsigned(args.number("acc", settings.acc));
  settings.persist = unsigned(args.number("persist", settings.persist));
  const uint64_t kPeriod = uint64_t(args.number("period", 1000));
  const double drift_cycles = args.number("drift", 20000);
  const uint64_t kMission =
      uint64_t(args.number("cycles", args.quick ? 200000 : 800000));
  const double inl = args.number("inl", 4.0);
  const bool with_ideal = args.number("ideal", 1) != 0;
  const bool halfway = args.number("halfway", 0) != 0;
  dram.edge_jitter = args.number("jitter", 1.0);
  const bool judge = args.number("judge", 1) != 0;
  const bool still = drift_cycles == 0;
  const int kLog2n = 10;
  DriftBudget budget;
  budget.follow(settings);
  bench.info("settings: SPAN %u TRK_READS %u EDGE_SET 0x%x HYST %u ACC %u "
             "PERSIST %u, a window every %llu cycles, drift %s, %llu cycles",
             settings.span, settings.reads, settings.edge_set, settings.hyst,
             settings.acc, settings.persist, (unsigned long long)kPeriod,
             still ? "none" : ("one step per " +
                               std::to_string(uint64_t(drift_cycles)) +
                               " cycles").c_str(),
             (unsigned long long)kMission);

  std::vector<bool> runs = {false};
  if (with_ideal) runs.push_back(true);
  for (bool near_ideal : runs) {
    int redraws = draw_models(bank, near_ideal ? 0.1 : inl, near_ideal,
                              kLog2n, rng);
    for (int pi = 0; pi < PiBank::kPiNum; pi++) bank.hold(pi, 0);
    dram.randomize(16, 40, 16, 40);
    // the design is never clocked here, so its strobe outputs are cleared
    // for the settling rule of the DRAM model
    bench.top->pi_update = 0;
    for (int i = 0; i < 4; i++) dram.clk_after_edge(bench);

    // tables from noise-free counts, eyes from the noise-free rule
    track_ref::Tracker ref;
    ref.settings = settings;
    ref.tables.resize(PiBank::kPiNum);
    for (int pi = 0; pi < PiBank::kPiNum; pi++)
      ref.tables[pi] = to_train_table(noise_free_table(bank, pi, kLog2n));
    if (halfway) {
      double ck = bank.phase_steps(dram::kPiCkca);
      std::uniform_int_distribution<int> index(0, 127);
      for (int l = 0; l < dram::kLanes; l++) {
        DramLane &d = dram.lane[l];
        d.rd_center = midpoint(bank, ref.tables[dram::pi_rdqs(l)],
                               dram::pi_rdqs(l), index(rng));
        double wr = midpoint(bank, ref.tables[dram::pi_wdq(l)],
                             dram::pi_wdq(l), index(rng));
        d.skew = dram::wrap(ck + 32 - wr);
      }
    }
    train_ref::TrainConfig cfg;
    bench.clk_cycles = 0;
    double jitter = dram.edge_jitter;
    dram.edge_jitter = 0.0;
    train_ref::Prediction trained =
        train_ref::predict_ideal(cfg, ref.tables, bank, dram);
    dram.edge_jitter = jitter;
    track_ref::LaneSetup lanes[dram::kLanes];
    int work[PiBank::kPiNum] = {};
    for (int l = 0; l < dram::kLanes; l++) {
      const train_ref::LaneResult &r = trained.lane[l];
      lanes[l] = {r.rd_ok, r.wr_ok, r.rd_left, r.rd_right, r.wr_left,
                  r.wr_right};
      for (int k = 0; k < 3; k++) work[3 * l + k] = r.final_index[k];
      if (!r.rd_ok || !r.wr_ok) bench.error("lane %d untrained", l);
    }
    for (int pi = 0; pi < PiBank::kPiNum; pi++)
      bank.hold(pi, ref.tables[pi].code[work[pi]]);
    ref.start(lanes, work);

    // drift from the first window on
    for (int l = 0; l < dram::kLanes; l++) {
      DramLane &d = dram.lane[l];
      d.rd_drift.clear();
      d.wr_drift.clear();
      d.rd_drift.origin = d.wr_drift.origin = kPeriod;
      if (still) continue;
      d.rd_drift.randomize(rng, kMission, 1.0 / drift_cycles, 20000, 200000);
      d.wr_drift.randomize(rng, kMission, 1.0 / drift_cycles, 20000, 200000);
    }
    ModelLoop loop(bench, bank, dram, ref);
    unsigned windows = 0;
    for (uint64_t t = kPeriod; t <= kMission + kPeriod; t += kPeriod) {
      loop.window(t);
      windows++;
    }

    // the same judgement as the drift tests on the design
    const char *label = near_ideal ? "near-ideal" : "random INL";
    double ck = bank.phase_steps(dram::kPiCkca);
    double worst_excess[2] = {-9, -9}, worst_distance[2] = {0, 0};
    unsigned moves[2] = {0, 0};
    for (int l = 0; l < dram::kLanes; l++) {
      const DramLane &d = dram.lane[l];
      double floors[2] = {
          path_floor(bank, dram::pi_rdqs(l), d.rd_center, d.rd_drift,
                     kPeriod, kMission + kPeriod),
          path_floor(bank, dram::pi_wdq(l), dram.wr_center(l, ck), d.wr_drift,
                     kPeriod, kMission + kPeriod)};
      for (int k = 0; k < 2; k++) {
        const char *name = k == 0 ? "read DQS" : "write DQ";
        double worst = loop.worst[l][k];
        double bound = floors[k] + budget.total(k == 0);
        if (near_ideal && k == 0) bound = std::min(bound, 1.0);
        worst_excess[k] = std::max(worst_excess[k], worst - floors[k]);
        worst_distance[k] = std::max(worst_distance[k], worst);
        moves[k] += loop.moved[l][k];
        bench.info("%s lane %d %s: worst %.3f step, floor %.3f, bound %.3f, "
                   "moves in %u windows",
                   label, l, name, worst, floors[k], bound, loop.moved[l][k]);
        if (!judge) continue;
        if (still && loop.moved[l][k])
          bench.error("%s lane %d %s: the working index moved in %u windows "
                      "of still eyes",
                      label, l, name, loop.moved[l][k]);
        if (!still && worst > bound)
          bench.error("%s lane %d %s: the note's rules leave it %.3f step "
                      "from the eye center, above %.3f",
                      label, l, name, worst, bound);
      }
    }
    const track_ref::Tracker::Stats &s = ref.stats;
    bench.info("%s: %d models drawn again, %u windows, %u moves, probes %u %u "
               "%u %u, %u failed center checks, %u decisions held by a "
               "neighbour within HYST",
               label, redraws, s.tracking, s.moves, s.probes[0], s.probes[1],
               s.probes[2], s.probes[3], s.center_fails, s.held);
    bench.info("RESULT track_loop seed %llu %s: read DQS worst %.3f step "
               "(%.3f over its floor), write DQ worst %.3f (%.3f over), "
               "windows with a move read %u write %u of %u",
               (unsigned long long)args.seed, label, worst_distance[0],
               worst_excess[0], worst_distance[1], worst_excess[1], moves[0],
               moves[1], windows);
  }
  return bench.errors();
}

// DRIFT TESTS ON THE DESIGN
namespace {

MissionConfig precise_config() {
  MissionConfig cfg;
  cfg.sample_log2 = 10;
  cfg.qmax = 32;
  return cfg;
}

void random_paths(MissionEnv &env, uint64_t horizon) {
  for (DramLane &d : env.dram.lane) {
    d.rd_drift.randomize(env.rng, horizon, kDriftRate, 20000, 200000);
    d.wr_drift.randomize(env.rng, horizon, kDriftRate, 20000, 200000);
  }
}

// Prints the worst distance of read DQS and write DQ from their eye
// centers against the half-gap floor of the models and lists each one over
// a step as a miss. When judged, it fails above the floor plus the budget,
// and a read DQS also above read_limit when that is positive.
void drift_report(MissionEnv &env, const char *label, uint64_t seed,
                  double read_limit, bool judged = true) {
  const DriftBudget &b = env.budget;
  env.bench.info("budget above the floor: hysteresis %.3f + lag %.3f (read) "
                 "or %.3f (write) + decision delay %.3f + persistence %.3f + "
                 "estimate noise %.3f (read) or %.3f (write) + uneven probe "
                 "points %.3f = %.3f or %.3f step",
                 b.hysteresis, b.lag_read, b.lag_write, b.delay, b.persistence,
                 b.noise_read, b.noise_write, b.uneven, b.total(true),
                 b.total(false));
  static const char *names[2] = {"read DQS", "write DQ"};
  for (int l = 0; l < dram::kLanes; l++)
    for (int k = 0; k < 2; k++) {
      if (!env.ref.followed(l)) continue;
      const DriftRecord &r = env.drift[l][k];
      double bound = r.floor + b.total(k == 0);
      bool targeted = k == 0 && read_limit > 0;
      env.bench.info("%s seed %llu lane %d %s: worst %.3f step at cycle %llu, "
                     "floor %.3f, budget bound %.3f, target %s (%.3f with "
                     "the first %u windows)",
                     label, (unsigned long long)seed, l, names[k], r.worst,
                     (unsigned long long)r.cycle, r.floor, bound,
                     targeted ? "1 step" : "none", env.first[l][k].worst,
                     env.settle_windows);
      if (r.cycle == 0) {
        env.fail("lane %d %s: no distance measured", l, names[k]);
        continue;
      }
      if (r.worst > 1.0)
        env.bench.info("MISS %s seed %llu lane %d %s: %.3f step, floor %.3f",
                       label, (unsigned long long)seed, l, names[k], r.worst,
                       r.floor);
      if (!judged) continue;
      if (r.worst > bound)
        env.fail("lane %d %s %.3f step from its eye center, above floor %.3f "
                 "plus budget %.3f",
                 l, names[k], r.worst, r.floor, b.total(k == 0));
      if (targeted && r.worst > read_limit)
        env.fail("lane %d %s %.3f step from its eye center, above %.2f", l,
                 names[k], r.worst, read_limit);
    }
}

int drift_target_run(const TestArgs &args, bool near_ideal) {
  MissionConfig cfg = precise_config();
  MissionEnv env(args.seed, cfg);
  int redraws = draw_models(env.bank, near_ideal ? 0.1 : 4.0, near_ideal,
                            cfg.sample_log2, env.rng);
  env.bench.info("%s models, %d drawn again for a failing table",
                 near_ideal ? "near-ideal" : "random INL up to 4 steps",
                 redraws);
  env.power_on();
  env.configure();
  if (!env.boot()) return env.finish();
  uint64_t mission = args.quick ? 200000 : 800000;
  random_paths(env, mission);
  env.start_tracking();
  uint64_t from = env.enabled_at;
  env.run(mission);
  env.drift_floors(from, env.bench.clk_cycles);
  drift_report(env, near_ideal ? "drift_target_ideal" : "drift_target",
               args.seed, near_ideal ? 1.0 : -1.0);
  return env.finish();
}

}  // namespace

PMR_TEST(drift_target) { return drift_target_run(args, false); }

PMR_TEST(drift_target_ideal) { return drift_target_run(args, true); }

// Eyes placed so that raw code 127/0 of their interpolator falls at offsets
// across the whole eye, in two boots, and drift that carries the centers
// that start within five steps of the wrap across it. The offset is that of
// the eye center from the phase of raw code 0.
PMR_TEST(drift_wrap) {
  MissionConfig cfg = precise_config();
  MissionEnv env(args.seed, cfg);
  const double kWidth = 24.0;
  const double kOffsets[2][2][dram::kLanes] = {
      {{-13.5, -8.25, -4.0, -1.0}, {13.5, 8.25, 4.0, 1.0}},
      {{-11.0, -6.0, -2.5, 0.0}, {11.0, 6.0, 2.5, 0.5}}};
  const uint64_t kMission = args.quick ? 80000 : 180000;
  int redraws = draw_models(env.bank, 2.0, false, cfg.sample_log2, env.rng);
  env.bench.info("%d models drawn again for a failing table", redraws);

  // toward the wrap, and past it by four steps when it is near
  auto path = [&](DriftPath &p, double offset) {
    double sign = offset >= 0 ? -1.0 : 1.0;
    double want = std::fabs(offset) <= 5.0 ? std::fabs(offset) + 4.0 : 8.0;
    double rate = std::min(kDriftRate, want / double(kMission));
    p.clear();
    p.add(kMission, sign * rate);
    return rate * double(kMission) > std::fabs(offset) + 1.0;
  };

  for (int run = 0; run < 2; run++) {
    env.power_on();
    double ck = env.bank.offset(dram::kPiCkca) +
                env.bank.code_phase(dram::kPiCkca, 0);
    bool crosses[dram::kLanes][2];
    for (int l = 0; l < dram::kLanes; l++) {
      DramLane &d = env.dram.lane[l];
      double rd = kOffsets[run][0][l];
      double wr = kOffsets[run][1][l];
      d.rd_width = kWidth - 0.3 + 0.1 * l;
      d.wr_width = kWidth + 0.3 - 0.1 * l;
      d.rd_center = dram::wrap(env.bank.offset(dram::pi_rdqs(l)) + rd);
      d.skew = dram::wrap(ck + 32 - env.bank.offset(dram::pi_wdq(l)) - wr);
      crosses[l][0] = path(d.rd_drift, rd);
      crosses[l][1] = path(d.wr_drift, wr);
      env.bench.info("run %d lane %d: read eye center %+.2f and write eye "
                     "center %+.2f steps from raw code 0, drifting %+.2f and "
                     "%+.2f",
                     run, l, rd, wr, d.rd_drift.at(~0ull),
                     d.wr_drift.at(~0ull));
    }
    env.configure();
    if (!env.boot()) break;
    env.start_tracking();
    uint64_t from = env.enabled_at;
    env.run(kMission);
    env.drift_floors(from, env.bench.clk_cycles);

    // a center that started above raw code 0 ends below it, on high indices
    for (int l = 0; l < dram::kLanes; l++)
      for (int k = 0; k < 2; k++) {
        int pi = k == 0 ? dram::pi_rdqs(l) : dram::pi_wdq(l);
        if (!crosses[l][k] || !env.ref.owned(pi)) continue;
        bool high = env.ref.work(pi) >= 64;
        if (high != (kOffsets[run][k][l] >= 0))
          env.fail("run %d lane %d: pi %d ends on index %d, its center did "
                   "not cross the wrap",
                   run, l, pi, env.ref.work(pi));
      }
    drift_report(env, "drift_wrap", args.seed, -1.0);
    for (int l = 0; l < dram::kLanes; l++)
      for (int k = 0; k < 2; k++) env.drift[l][k] = env.first[l][k] = DriftRecord();
  }
  return env.finish();
}

// Raw codes repeated at and next to each eye center, with drift up and down
// through them. The model clumps two or three codes a quarter step off the
// grid, so that indices 64 and 65 hold one raw code.
// The calibration runs 4,096 samples a code, because the code beyond the
// gap lies only 0.15 step past the decision against the clump and the gap
// is 0.2 step inside the three-step limit. At 1,024 samples the table
// missed the repeat or failed the gap check on some seeds.
const int kRepeatSampleLog2 = 12;

PMR_TEST(drift_repeated_codes) {
  MissionConfig cfg = precise_config();
  cfg.sample_log2 = kRepeatSampleLog2;
  MissionEnv env(args.seed, cfg);
  const double kNear[dram::kLanes] = {0.0, 1.0, -1.5, 0.5};
  const uint64_t kLeg = args.quick ? 40000 : 80000;
  int redraws = draw_models(env.bank, 1.0, false, cfg.sample_log2, env.rng);
  env.bench.info("%d models drawn again for a failing table", redraws);
  double ck = env.bank.offset(dram::kPiCkca) +
              env.bank.code_phase(dram::kPiCkca, 0);
  for (int l = 0; l < dram::kLanes; l++) {
    DramLane &d = env.dram.lane[l];
    int clump = 2 + l % 2;
    env.bank.make_repeated(dram::pi_rdqs(l), d.rd_center + kNear[l], clump,
                           2.8, l >= 2);
    double wr_center = dram::wrap(ck - d.skew + 32);
    env.bank.make_repeated(dram::pi_wdq(l), wr_center - kNear[l], clump, 2.8,
                           l < 2);
    for (DriftPath *path : {&d.rd_drift, &d.wr_drift}) {
      double sign = path == &d.rd_drift ? 1.0 : -1.0;
      path->clear();
      path->add(kLeg, sign * kDriftRate);
      path->add(2 * kLeg, -sign * kDriftRate);
      path->add(kLeg, sign * kDriftRate);
    }
    env.bench.info("lane %d: %d codes repeated %+.1f step from the read "
                   "center and %+.1f from the write center",
                   l, clump, kNear[l], -kNear[l]);
  }
  env.power_on();
  env.configure();
  if (!env.boot()) return env.finish();
  for (int l = 0; l < dram::kLanes; l++)
    for (int pi : {dram::pi_rdqs(l), dram::pi_wdq(l)}) {
      const train_ref::Table &t = env.tables[pi];
      int k = PiBank::kRepeatIndex;
      if (!t.valid || t.code[k] != t.code[k + 1])
        env.fail("pi %d: table valid %d, indices %d and %d hold %d and %d", pi,
                 t.valid, k, k + 1, t.code[k], t.code[k + 1]);
    }
  env.start_tracking();
  uint64_t from = env.enabled_at;
  env.run(4 * kLeg);
  env.drift_floors(from, env.bench.clk_cycles);
  drift_report(env, "drift_repeated_codes", args.seed, -1.0);
  return env.finish();
}

// STILL EYES
// Eyes that never drift, half of the centers placed half-way between the
// phases of two neighbouring indices, the others at random. After the boot
// no working code may move in 2,000 tracking windows. The boot runs with
// sharp edges so that every trained code is one of the two nearest the
// center, and the edges carry their jitter from the first window on.
PMR_TEST(still_eyes) {
  const unsigned kWindows = 2000;
  MissionConfig cfg = precise_config();
  // Still eyes do not need the drift interval, and a shorter one halves the
  // run time.
  cfg.interval = 500;
  MissionEnv env(args.seed, cfg);
  unsigned windows = args.quick ? 200 : kWindows;
  int redraws = draw_models(env.bank, 4.0, false, cfg.sample_log2, env.rng);
  env.bench.info("random INL up to 4 steps, %d models drawn again", redraws);

  // read centers half-way on even lanes, write centers on odd lanes
  double ck = env.bank.offset(dram::kPiCkca) +
              env.bank.code_phase(dram::kPiCkca, 0);
  std::uniform_int_distribution<int> index(0, 127);
  for (int l = 0; l < dram::kLanes; l++) {
    DramLane &d = env.dram.lane[l];
    d.rd_drift.clear();
    d.wr_drift.clear();
    for (int k = 0; k < 2; k++) {
      int pi = k == 0 ? dram::pi_rdqs(l) : dram::pi_wdq(l);
      train_ref::Table table =
          to_train_table(noise_free_table(env.bank, pi, cfg.sample_log2));
      if (!table.valid || (l + k) % 2) continue;
      double center = midpoint(env.bank, table, pi, index(env.rng));
      if (k == 0)
        d.rd_center = center;
      else
        d.skew = dram::wrap(ck + 32 - center);
    }
  }

  env.dram.edge_jitter = 0.0;
  env.power_on();
  env.configure();
  if (!env.boot()) return env.finish();
  env.dram.edge_jitter = 1.0;

  // where each center lies between the indices around it
  int boot_index[PiBank::kPiNum];
  int boot_code[PiBank::kPiNum];
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    boot_index[pi] = env.ref.work(pi);
    boot_code[pi] = env.bank.taken_code(pi);
  }
  unsigned halfway = 0;
  for (int l = 0; l < dram::kLanes; l++)
    for (int k = 0; k < 2; k++) {
      int pi = k == 0 ? dram::pi_rdqs(l) : dram::pi_wdq(l);
      if (!env.ref.owned(pi)) continue;
      const train_ref::Table &t = env.tables[pi];
      double center = k == 0 ? env.dram.rd_center_at(l, env.bench.clk_cycles)
                             : env.dram.wr_center_at(l, env.bench.clk_cycles);
      int w = boot_index[pi];
      auto same = [&](int k) { return t.valid && t.code[k & 127] == t.code[w]; };
      int low = w, high = w;
      if (dram::diff(center, index_phase(env.bank, t, pi, w)) >= 0)
        do high++; while (same(high) && high < w + 4);
      else
        do low--; while (same(low) && low > w - 4);
      double from = index_phase(env.bank, t, pi, low);
      double gap = dram::diff(index_phase(env.bank, t, pi, high), from);
      double share = gap > 0 ? dram::diff(center, from) / gap : 0.0;
      bool half = std::fabs(share - 0.5) < 0.1;
      halfway += half;
      env.bench.info("lane %d %s pi %d: trained index %d, center %.2f of the "
                     "way from index %d to %d (%.2f steps apart)%s",
                     l, k == 0 ? "read DQS" : "write DQ", pi, w, share,
                     low & 127, high & 127, gap, half ? ", half-way" : "");
      if (share < 0 || share > 1)
        env.fail("pi %d trained on index %d, which is not next to its eye "
                 "center",
                 pi, w);
    }
  if (halfway < 2)
    env.fail("only %u centers half-way between two indices", halfway);

  // every complete window must close on the codes of the boot
  std::map<int, unsigned> moved;
  env.on_window = [&](const track_ref::WindowLog &log) {
    if (log.early() || env.ref.restore_due()) return;
    unsigned n = env.ref.n() - 1;
    for (int pi = 0; pi < PiBank::kPiNum; pi++) {
      int index_now = env.ref.work(pi);
      bool code_moved = log.code_close[pi] != boot_code[pi];
      bool index_moved = index_now != boot_index[pi];
      if (!code_moved && !index_moved) continue;
      if (moved[pi]++ < 3)
        env.fail("window %u: pi %d (lane %d) closed on raw code %d, working "
                 "index %d in the reference; the boot left index %d on raw "
                 "code %d",
                 n, pi, pi / 3, log.code_close[pi], index_now, boot_index[pi],
                 boot_code[pi]);
    }
  };

  env.start_tracking();
  env.run(uint64_t(windows) * 3 * cfg.interval,
          [&] { return env.ref.stats.tracking >= windows; });
  for (const auto &entry : moved)
    env.bench.info("pi %d moved off its boot code in %u windows", entry.first,
                   entry.second);
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    uint32_t work = env.bench.apb_read(PMR_WORK(pi));
    if (int(PMR_WORK_INDEX(work)) != boot_index[pi])
      env.fail("pi %d WORK index %u at the end, %d after the boot", pi,
               PMR_WORK_INDEX(work), boot_index[pi]);
  }
  if (env.ref.stats.tracking < windows)
    env.fail("%u tracking windows ran, %u wanted", env.ref.stats.tracking,
             windows);
  return env.finish();
}

// WINDOW LENGTH
namespace {

const uint64_t kWindowLimit = 300;

// Time that the commands of the design wait for trn_gnt, one entry per
// command taken, in cycles with trn_req high and trn_gnt low
class GrantWatch : public Agent {
 public:
  struct Taken {
    uint64_t cycle;
    unsigned wait;
  };
  std::vector<Taken> taken;

  // summed and longest wait of the commands taken in [from, to]
  void waits(uint64_t from, uint64_t to, unsigned &total, unsigned &longest) {
    total = longest = 0;
    while (cursor < taken.size() && taken[cursor].cycle < from) cursor++;
    for (size_t i = cursor; i < taken.size() && taken[i].cycle <= to; i++) {
      total += taken[i].wait;
      longest = std::max(longest, taken[i].wait);
    }
  }

  // The controller model sets trn_gnt in its own call ahead of this one.
  void clk_before_edge(Bench &bench) override {
    if (!bench.top->trn_req) {
      wait = 0;
      return;
    }
    if (!bench.top->trn_gnt) {
      wait++;
      return;
    }
    taken.push_back({bench.clk_cycles + 1, wait});
    wait = 0;
  }

 private:
  unsigned wait = 0;
  size_t cursor = 0;
};

// The longest window at reset settings with 40-step eyes against 300 cycles.
// The longest window and every window over the limit are printed with their
// walks, grant waits and the lower bound of their content by the note: one
// step of a walk takes at least SETTLE + 1 cycles, a read at least LAT_MIN
// cycles before its lane moves and a pattern write WR_LAT cycles. With
// windows at zero the run lasts cycles, otherwise until that many tracking
// windows have closed.
int window_length_run(const TestArgs &args, uint64_t cycles, unsigned windows,
                      bool drifting) {
  MissionConfig cfg;
  cfg.settle = PMR_SETTLE_RESET;
  cfg.rd_width_min = cfg.rd_width_max = 40;
  cfg.wr_width_min = cfg.wr_width_max = 40;
  MissionEnv env(args.seed, cfg);
  // Windows are granted within 40 cycles, so that a window of 300 cycles
  // leaves every rise of maint_req due on its interval. Commands inside a
  // window are granted with probability 0.7 in each cycle and may wait
  // without bound.
  env.ctrl.cfg.ack_long_prob = 0.0;
  ChannelWatch channel;
  GrantWatch grants;
  env.bench.add_agent(&channel);
  env.bench.add_agent(&grants);
  uint64_t least = 0;
  uint64_t worst_length = 0;
  std::string worst;
  unsigned over = 0, over_write = 0, over_moved = 0;
  env.on_window = [&](const track_ref::WindowLog &log) {
    if (log.early() || env.ref.restore_due()) return;
    const track_ref::Plan &p = env.ref.plan();
    const CtrlConfig &c = env.ctrl.cfg;
    uint64_t step = std::max(cfg.settle, 2u) + 1;
    int per = p.per_point;
    auto walk = [](int from, int to) {
      int up = (to - from) & 0x7F;
      return uint64_t(up <= 64 ? up : 128 - up);
    };
    uint64_t out = 0, back = 0, moves = 0;
    for (int l = 0; l < dram::kLanes; l++)
      for (int e = 0; e < track_ref::kEdgeNum; e++) {
        if (!p.probed[l][e]) continue;
        int pi = track_ref::edge_pi(l, e);
        const train_ref::Table &t = env.tables[pi];
        int m = p.count[l][e];
        int moved = t.code[p.moved[pi]];
        int first = t.code[p.points[l][e][m - 1]];
        int last = t.code[p.points[l][e][0]];
        out = std::max(out, walk(moved, first));
        back = std::max(back, walk(last, moved));
      }
    for (int pi = 0; pi < track_ref::kPiNum; pi++)
      if (p.decided[pi] && p.moved[pi] != p.work[pi]) moves = 1;
    int points = p.write ? p.write_steps : p.read_steps;
    uint64_t content = moves * step + 2 + c.lat_min + out * step;
    if (points) content += (points - 1) * step + back * step;
    if (p.write)
      content += points * (per + c.wr_lat) + points * per + c.lat_min;
    else
      content += points * (per + c.lat_min);
    least = std::max(least, content);

    uint64_t length = log.close - log.grant;
    if (length <= kWindowLimit && length <= worst_length) return;
    unsigned waited, longest_wait;
    grants.waits(log.grant, log.close, waited, longest_wait);
    char text[400];
    std::snprintf(text, sizeof text,
                  "window %u (%s) lasted %llu cycles from the rise of "
                  "maint_ack to the fall of maint_req, %s, walks of %llu "
                  "codes out and %llu back, grants waited %u cycles in all "
                  "and %u at most, content of at least %llu cycles",
                  env.ref.n() - 1, p.write ? "write" : "read",
                  (unsigned long long)length,
                  moves ? "a move in step 1" : "no move",
                  (unsigned long long)out, (unsigned long long)back, waited,
                  longest_wait, (unsigned long long)content);
    if (length > worst_length) {
      worst_length = length;
      worst = text;
    }
    if (length <= kWindowLimit) return;
    over_write += p.write;
    over_moved += moves;
    if (over++ < 10)
      env.fail("%s; limit %llu", text, (unsigned long long)kWindowLimit);
  };

  env.power_on();
  env.configure();
  if (!env.boot()) return env.finish();
  for (int l = 0; l < dram::kLanes; l++)
    env.bench.info("lane %d: read eye %.2f steps, write eye %.2f steps", l,
                   env.dram.lane[l].rd_width, env.dram.lane[l].wr_width);
  if (windows) cycles = uint64_t(windows) * 2 * cfg.interval;
  if (drifting)
    for (DramLane &d : env.dram.lane) {
      d.rd_drift.randomize(env.rng, cycles, kDriftRate, 20000, 200000, 1.0);
      d.wr_drift.randomize(env.rng, cycles, kDriftRate, 20000, 200000, 1.0);
    }
  env.start_tracking();
  channel.start(env.enabled_at);
  if (windows)
    env.run(cycles, [&] { return env.ref.stats.tracking >= windows; });
  else
    env.run(cycles);

  std::vector<unsigned> lengths;
  for (const WindowRecord &w : env.ctrl.windows)
    if (w.mission && !w.early && w.req_fall) lengths.push_back(w.length());
  std::sort(lengths.begin(), lengths.end());
  uint64_t longest = lengths.empty() ? 0 : lengths.back();
  size_t above = lengths.end() - std::upper_bound(lengths.begin(), lengths.end(),
                                                  unsigned(kWindowLimit));
  uint32_t status = env.bench.apb_read(PMR_TRK_STATUS);
  env.bench.info("longest window %llu cycles from the rise of maint_ack to "
                 "the fall of maint_req (WIN_LEN_MAX %u), limit %llu; the "
                 "note's window content needs at least %llu",
                 (unsigned long long)longest, PMR_TRK_WIN_LEN_MAX(status),
                 (unsigned long long)kWindowLimit, (unsigned long long)least);
  if (!lengths.empty())
    env.bench.info("RESULT %s seed %llu: %zu windows, median %u cycles, "
                   "99.9th percentile %u, longest %llu, %zu above %llu",
                   args.name.c_str(), (unsigned long long)args.seed,
                   lengths.size(),
                   lengths[lengths.size() / 2],
                   lengths[lengths.size() * 999 / 1000],
                   (unsigned long long)longest, above,
                   (unsigned long long)kWindowLimit);
  if (!worst.empty()) env.bench.info("longest: %s", worst.c_str());
  if (over)
    env.bench.info("%u windows above %llu: %u read and %u write, %u with a "
                   "move in step 1",
                   over, (unsigned long long)kWindowLimit, over - over_write,
                   over_write, over_moved);
  report_channel(env.bench, channel, cfg.interval);
  unsigned wanted = windows ? windows : 8;
  if (env.ref.stats.tracking < wanted)
    env.fail("only %u tracking windows ran, %u wanted", env.ref.stats.tracking,
             wanted);
  if (longest > kWindowLimit)
    env.fail("longest window %llu cycles, above %llu",
             (unsigned long long)longest, (unsigned long long)kWindowLimit);
  return env.finish();
}

}  // namespace

PMR_TEST(window_budget) {
  return window_length_run(args, args.quick ? 20000 : 40000, 0, false);
}

// The window length under the controller of the note's derivation, over
// many windows: 40-step eyes whose centers drift one step per 20,000 cycles
// in runs of 20,000 to 200,000 cycles.
PMR_TEST(window_length) {
  return window_length_run(args, 0, args.quick ? 200 : 1500, true);
}

// EARLY DROPS
// maint_ack is taken back at random points of tracking windows: a random
// cycle after the grant, between a code change and its strobe, after a
// strobe with steps still to come, and with a read in flight. A lane is then
// handed to a retrain, and its slices are cut inside MPR mode. After each
// drop the restore window must send the exits that the DRAM needs, walk the
// tracker's interpolators home and leave tracking to go on as the reference
// has it.
PMR_TEST(maint_ack_drop) {
  MissionConfig cfg;
  MissionEnv env(args.seed, cfg);
  std::mt19937_64 &rng = env.rng;
  // The note does not say whether an eye attempt cut by a drop raises
  // EYE_FAIL, so the bit is allowed here.
  env.sticky_allowed = PMR_STK_RETRY | PMR_STK_RETRAIN_OK | PMR_STK_EYE_FAIL;
  env.power_on();
  env.configure();
  if (!env.boot()) return env.finish();
  env.start_tracking();

  // drops in tracking windows, one in about every third window
  const DropEvent kinds[4] = {DROP_CYCLE, DROP_PENDING, DROP_STROBE,
                              DROP_READ};
  const unsigned kTrackingDrops = args.quick ? 8 : 16;
  unsigned window = 4;
  for (unsigned i = 0; i < kTrackingDrops; i++) {
    DropPlan p;
    p.window = window;
    p.event = kinds[i % 4];
    switch (p.event) {
      case DROP_CYCLE:
        // within the 300 cycles that a window may last
        p.delay = 1 + unsigned(rng() % 250);
        break;
      case DROP_PENDING:
        p.skip = unsigned(rng() % 24);
        p.delay = unsigned(rng() % 2);
        break;
      case DROP_STROBE:
        p.skip = unsigned(rng() % 24);
        p.delay = unsigned(rng() % 4);
        break;
      default:
        p.skip = unsigned(rng() % 6);
        p.delay = unsigned(rng() % 8);
        break;
    }
    env.ctrl.drops.push_back(p);
    window += 2 + unsigned(rng() % 3);
  }
  env.run(uint64_t(window + 4) * cfg.interval);
  unsigned fired = 0;
  for (const DropPlan &p : env.ctrl.drops) fired += p.fired;
  env.bench.info("%u of %zu drops in tracking windows fired", fired,
                 env.ctrl.drops.size());
  if (fired < env.ctrl.drops.size() * 3 / 4)
    env.fail("only %u of %zu drops fired", fired, env.ctrl.drops.size());

  // a retrain, written while a window is open, with drops in MPR mode
  int lane = int(rng() % dram::kLanes);
  env.bench.run_until([&] { return env.watch.open() && env.watch.current().grant; },
                      4 * cfg.interval);
  env.follow(lane, false);
  env.bench.apb_write(PMR_CTRL, PMR_CTRL_RETRAIN | PMR_CTRL_WL_EN |
                                    PMR_CTRL_RDEYE_EN | PMR_CTRL_WREYE_EN |
                                    (1u << (4 + lane)));
  env.bench.info("lane %d handed to a retrain", lane);
  size_t mpr_first = env.ctrl.drops.size();
  for (unsigned i = 0; i < 3; i++) {
    DropPlan p;
    p.window = env.ctrl.mission_grants + 2 + 3 * i;
    p.event = DROP_MPR;
    p.delay = unsigned(rng() % 60);
    env.ctrl.drops.push_back(p);
  }
  bool back = false;
  env.run(400 * uint64_t(cfg.interval), [&] {
    uint32_t sticky = env.bench.apb_read(PMR_STICKY);
    back = sticky & PMR_STK_RETRAIN_OK;
    return back;
  });
  unsigned mpr_fired = 0;
  for (size_t i = mpr_first; i < env.ctrl.drops.size(); i++)
    mpr_fired += env.ctrl.drops[i].fired;
  env.bench.info("%u of 3 drops in MPR mode fired", mpr_fired);
  if (mpr_fired == 0) env.fail("no drop came in MPR mode");
  if (!back) {
    env.fail("the retrain of lane %d did not end with RETRAIN_OK", lane);
    return env.finish();
  }

  // the lane is tracked again and the reference follows it
  env.rejoin(lane);
  env.run(30 * uint64_t(cfg.interval));
  uint32_t state = env.bench.apb_read(PMR_LANE_STATE);
  if (!PMR_LANE_TRACKED(state, lane) || PMR_LANE_RETRAINING(state, lane))
    env.fail("LANE_STATE 0x%04x after the retrain of lane %d", state, lane);
  if (env.ref.stats.restores < fired + mpr_fired)
    env.fail("%u restore windows after %u drops", env.ref.stats.restores,
             fired + mpr_fired);
  return env.finish();
}

// RESETS IN MISSION
namespace {

// An APB read whose setup phase is the first cycle after the release
void read_after_release(MissionEnv &env, const char *reset) {
  bool slverr = false;
  uint32_t id = env.bench.apb_read(PMR_ID, &slverr);
  if (id != PMR_ID_VALUE || slverr)
    env.fail("ID 0x%08x (slverr %d) in the first access after %s", id, slverr,
             reset);
}

// the controller-domain state after rst_n or por_n
void check_reset_state(MissionEnv &env, const char *reset) {
  Bench &b = env.bench;
  uint32_t status = b.apb_read(PMR_STATUS);
  if (PMR_STATUS_STATE(status) != PMR_BOOT_IDLE ||
      (status & (PMR_STATUS_BUSY | PMR_STATUS_INIT_DONE)) || b.top->init_done)
    env.fail("STATUS 0x%08x after %s", status, reset);
  uint32_t trk = b.apb_read(PMR_TRK_STATUS);
  uint32_t lanes = b.apb_read(PMR_LANE_STATE);
  uint32_t cfg = b.apb_read(PMR_TRK_CFG);
  uint32_t interval = b.apb_read(PMR_TRK_INTERVAL);
  // reset values of the interface note, section Registers
  const uint32_t kTrkCfgReset = track_ref::Settings().trk_cfg(false, true);
  const uint32_t kIntervalReset = 1000;
  if (trk != 0 || lanes != 0 || cfg != kTrkCfgReset ||
      interval != kIntervalReset)
    env.fail("after %s: TRK_STATUS 0x%08x LANE_STATE 0x%04x TRK_CFG 0x%08x "
             "TRK_INTERVAL %u",
             reset, trk, lanes, cfg, interval);
  for (int l = 0; l < dram::kLanes; l++)
    if (uint32_t e = b.apb_read(PMR_TRK_EDGE(l)))
      env.fail("TRK_EDGE%d 0x%08x after %s", l, e, reset);
  if (b.top->maint_req) env.fail("maint_req high after %s", reset);
}

// codes held and no walk in the cycles after rst_n, the pending strobe
// excepted
void check_codes_held(MissionEnv &env, const int *before) {
  env.bench.run_clk(200);
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    int code = gray_to_binary(pi_code_field(env.bench.top->pi_code, pi));
    if (code != before[pi])
      env.fail("pi %d moved from %d to %d after rst_n", pi, before[pi], code);
    if (env.monitor.pending(pi))
      env.fail("pi %d still has its strobe pending 200 cycles after rst_n",
               pi);
    if (env.bank.taken_code(pi) != code)
      env.fail("pi %d holds raw code %d, the bus shows %d after rst_n", pi,
               env.bank.taken_code(pi), code);
  }
}

void rejoin_mission(MissionEnv &env, unsigned windows) {
  env.configure();
  if (!env.boot()) return;
  env.start_tracking();
  env.run(uint64_t(windows) * env.cfg.interval);
}

}  // namespace

PMR_TEST(mission_resets) {
  MissionConfig cfg;
  MissionEnv env(args.seed, cfg);
  Bench &b = env.bench;
  std::mt19937_64 &rng = env.rng;
  const unsigned kWindows = args.quick ? 8 : 16;
  int codes[PiBank::kPiNum];
  auto bus_codes = [&] {
    for (int pi = 0; pi < PiBank::kPiNum; pi++)
      codes[pi] = gray_to_binary(pi_code_field(b.top->pi_code, pi));
  };
  env.power_on();
  rejoin_mission(env, kWindows);

  // rst_n at a random cycle of a granted window
  unsigned cut = 20 + unsigned(rng() % 200);
  b.run_until([&] {
    return env.watch.open() && env.watch.current().grant &&
           b.clk_cycles >= env.watch.current().grant + cut;
  }, 4 * cfg.interval);
  b.info("rst_n %u cycles into the window granted at cycle %llu", cut,
         (unsigned long long)env.watch.current().grant);
  b.set_rst_n(false);
  b.run_clk(3);
  bus_codes();
  b.set_rst_n(true);
  read_after_release(env, "rst_n in a window");
  check_reset_state(env, "rst_n in a window");
  check_codes_held(env, codes);
  rejoin_mission(env, kWindows);

  // rst_n in a walk, right after a code change with more to come
  b.run_until([&] {
    const track_ref::WindowLog &w = env.watch.current();
    return env.watch.open() && w.changes.size() >= 3 &&
           w.changes.back().cycle == b.clk_cycles;
  }, 8 * cfg.interval);
  b.info("rst_n after code change %zu of the window opened at cycle %llu",
         env.watch.current().changes.size(),
         (unsigned long long)env.watch.current().open);
  b.set_rst_n(false);
  bus_codes();
  b.run_clk(2);
  b.set_rst_n(true);
  read_after_release(env, "rst_n in a walk");
  check_reset_state(env, "rst_n in a walk");
  check_codes_held(env, codes);
  rejoin_mission(env, kWindows);

  // tone_rst_n alone: tracking goes on as the reference has it
  env.sticky_allowed |= PMR_STK_TONE_LOST;
  b.run_until([&] { return env.watch.open() && env.watch.current().grant; },
              4 * cfg.interval);
  b.set_tone_rst_n(false);
  b.run_clk(300);
  uint32_t status = b.apb_read(PMR_STATUS);
  if (!(status & PMR_STATUS_TONE_LOST) || !(status & PMR_STATUS_INIT_DONE))
    env.fail("STATUS 0x%08x with the tone domain in reset", status);
  b.set_tone_rst_n(true);
  read_after_release(env, "tone_rst_n");
  if (!(b.apb_read(PMR_STICKY) & PMR_STK_TONE_LOST))
    env.fail("STICKY.TONE_LOST clear after tone_rst_n");
  unsigned before = env.ref.stats.tracking;
  env.run(uint64_t(kWindows) * cfg.interval);
  if (env.ref.stats.tracking < before + kWindows / 2)
    env.fail("tracking stopped after tone_rst_n (%u windows)",
             env.ref.stats.tracking - before);
  env.sticky_allowed &= ~PMR_STK_TONE_LOST;

  // por_n in a window
  b.run_until([&] { return env.watch.open() && env.watch.current().grant; },
              4 * cfg.interval);
  b.set_por_n(false);
  b.run_clk(3);
  for (int pi = 0; pi < PiBank::kPiNum; pi++)
    if (pi_code_field(b.top->pi_code, pi) != 0)
      env.fail("pi %d code not 0 under por_n", pi);
  b.set_por_n(true);
  read_after_release(env, "por_n");
  check_reset_state(env, "por_n");
  rejoin_mission(env, kWindows);
  return env.finish();
}
