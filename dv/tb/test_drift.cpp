#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <vector>

#include "../models/ctrl_model.h"
#include "../models/drift.h"
#include "../models/dram_model.h"
#include "../models/monitors.h"
#include "../models/pi_model.h"
#include "../ref/cal_ref.h"
#include "Vpmr_top.h"
#include "bench.h"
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

// table the calibration reference builds from noise-free counts
calref::Table counted_table(const PiBank &bank, int pi, int log2n) {
  uint32_t xor_counts[128], early_counts[128];
  double n = std::ldexp(1.0, log2n);
  for (int c = 0; c < 128; c++) {
    xor_counts[c] = uint32_t(std::lround(n * bank.xor_duty(pi, c)));
    early_counts[c] = uint32_t(std::lround(n * bank.early_prob(pi, c)));
  }
  calref::Table table;
  calref::build_table(xor_counts, early_counts, log2n, 64, table);
  return table;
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
      calref::Table t = counted_table(bank, 3, log2n);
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
    // maint_req rises again one cycle later for the restore window. A
    // launched step stays pending.
    if (running && req && ack_level && !ack && phase != IDLE) {
      req = false;
      trn_req = false;
      phase = REARM;
      restore = true;
      dropped_at = now;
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
      case REARM:
        if (now > dropped_at) {
          req = true;
          next_request = now + interval;
          phase = WAIT;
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
            code[0] = (code[0] + 1) & 0x7F;
            pending = 0;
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
  enum Phase { IDLE, REARM, WAIT, STEPS, COMMANDS, DRAIN };
  Phase phase = IDLE;
  unsigned drain;
  bool req = false, ack_level = false, restore = false;
  bool trn_req = false;
  uint8_t trn_cmd = 0;
  uint64_t next_request = 0;
  uint64_t dropped_at = 0;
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
    monitor.maint_allowed = true;
    ctrl.cfg.app_rate = 0.05;
    ctrl.cfg.ack_long_prob = 0.2;
    ctrl.cfg.ack_long_max = 300;
    fake.plan = {{{2, 1}, {5, -1}}, {{2, -1}}, {{12, -1}, {8, 1}}, {}};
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
                            (1u << 12) | (1u << 8)};
  for (int i = 0; i < 3 && i < int(moved.size()); i++)
    if (moved[i] != want[i])
      miss("clean window %d moved 0x%04x, planned 0x%04x", i, moved[i],
           want[i]);
  int code12 = env.fake.code[12];
  if (!env.steps.candidates(12)[code12])
    miss("pi 12 on raw code %d is not among its candidates", code12);
  return int(harness_misses + b.errors());
}
