#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <string>
#include <vector>

#include "../../sw/pmr_regs.h"
#include "../models/ctrl_model.h"
#include "../models/dram_model.h"
#include "../models/monitors.h"
#include "../models/pi_model.h"
#include "../ref/train_ref.h"
#include "Vpmr_top.h"
#include "bench.h"
#include "pmr_fields.h"

namespace {

// SETTINGS
const double kToneMhz = 77.3;
const unsigned kSampleLog2 = 6;
// The long check at 64 samples widens its limit by q*q*2^14, which rejects
// every tone past q = 24, so the long check stops at 16 orders.
const unsigned kQmaxLong = 16;
const uint64_t kTrainLimit = 300000;  // WL start to WREYE end, cycles
const uint64_t kBootTimeout = 3000000;

BenchConfig bench_config(uint64_t seed) {
  BenchConfig config;
  config.seed = seed;
  config.tone_mhz = kToneMhz;
  return config;
}

struct BootFigures {
  bool done = false;
  uint64_t train_cycles = 0;
  uint64_t cal_tone_cycles = 0;
};

// BENCH WITH THE TRAINING MODELS
class TrainEnv {
 public:
  TrainEnv(uint64_t seed, const CtrlConfig &ctrl_config)
      : bench(bench_config(seed)),
        bank(bench, seed * 3 + 1),
        monitor(bench),
        dram(bench, bank, seed * 5 + 2),
        ctrl(bench, dram, ctrl_config, seed * 7 + 3) {
    for (int pi = 0; pi < PiBank::kPiNum; pi++) bank.make_ideal(pi);
    // The noise band of the boot checks assumes sharp eye edges.
    dram.edge_jitter = 0.0;
    bench.add_agent(&bank);
    bench.add_agent(&monitor);
    bench.add_agent(&dram);
    bench.add_agent(&ctrl);
    pmr_set_watchdog(12000000);
  }

  Bench bench;
  PiBank bank;
  PiMonitor monitor;
  DramModel dram;
  CtrlModel ctrl;
  train_ref::TrainConfig cfg;
  std::vector<train_ref::Table> tables;
  bool enforce_time = true;
  unsigned qmax_long = kQmaxLong;
  train_ref::LaneResult seen[dram::kLanes];  // results of the last boot
  std::vector<std::string> messages;
  std::function<void(uint32_t)> on_state;  // called with every STATUS.STATE

  void fail(const char *fmt, ...);
  int finish();

  void configure();
  void start_boot();
  BootFigures wait_done();
  void read_tables();
  void check(const BootFigures &figures);
  void power_on_and_boot();

 private:
  void compare(int lane, const train_ref::LaneResult &got,
               const train_ref::LaneResult &want, bool exact);
};

void TrainEnv::fail(const char *fmt, ...) {
  char text[400];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  bench.error("%s", text);
  if (messages.size() < 30) messages.push_back(text);
}

// The bench prints only its first errors, so the training checks are
// repeated here in case other checkers used up that budget.
int TrainEnv::finish() {
  for (auto &text : ctrl.messages) bench.info("check: %s", text.c_str());
  for (auto &text : messages) bench.info("check: %s", text.c_str());
  return bench.errors();
}

void TrainEnv::configure() {
  Bench &b = bench;
  b.apb_write(PMR_CAL_CFG,
              PMR_CAL_SAMPLE_LOG2(kSampleLog2) | PMR_CAL_MONO_TOL(64));
  b.apb_write(PMR_RATIO_QMAX,
              PMR_RATIO_QMAX_F(qmax_long) | PMR_RATIO_QMAX_SHORT_F(8));
  b.apb_write(PMR_TRN_CFG, PMR_TRN_WL_VOTES(cfg.wl_votes) |
                               PMR_TRN_WL_CONFIRM(cfg.wl_confirm) |
                               PMR_TRN_READS(cfg.reads));
  b.apb_write(PMR_TRN_LAT, PMR_LAT_MIN(ctrl.cfg.lat_min) |
                               PMR_LAT_MAX(ctrl.cfg.lat_max) |
                               PMR_WR_LAT(ctrl.cfg.wr_lat));
  b.apb_write(PMR_SWEEP, PMR_SWEEP_FIRST(cfg.sweep.first) |
                             PMR_SWEEP_COUNT(cfg.sweep.count));
  for (int word = 0; word < 4; word++) {
    uint32_t value = 0;
    for (int n = 4 * word; n < 4 * word + 4 && n < PiBank::kPiNum; n++)
      value |= uint32_t(cfg.start[n]) << PMR_START_CODE_SHIFT(n);
    b.apb_write(PMR_START_CODE(4 * word), value);
  }
}

void TrainEnv::start_boot() {
  uint32_t control = PMR_CTRL_BOOT;
  if (cfg.wl_en) control |= PMR_CTRL_WL_EN;
  if (cfg.rd_en) control |= PMR_CTRL_RDEYE_EN;
  if (cfg.wr_en) control |= PMR_CTRL_WREYE_EN;
  ctrl.clear_log();
  bench.apb_write(PMR_STICKY, 0x1FF);
  bench.apb_write(PMR_CTRL, control);
}

// Polls STATUS, so the measured times carry the few cycles of one read.
BootFigures TrainEnv::wait_done() {
  BootFigures figures;
  uint64_t boot_tone = bench.tone_cycles;
  uint64_t wl_start = 0;
  bool running = false, cal_seen = false, wl_seen = false, end_seen = false;
  uint64_t limit = bench.clk_cycles + kBootTimeout;
  while (bench.clk_cycles < limit) {
    uint32_t state = PMR_STATUS_STATE(bench.apb_read(PMR_STATUS));
    if (state != PMR_BOOT_DONE && state != PMR_BOOT_IDLE) running = true;
    if (on_state && running) on_state(state);
    if (!cal_seen && state >= PMR_BOOT_START && state != PMR_BOOT_DONE) {
      cal_seen = true;
      figures.cal_tone_cycles = bench.tone_cycles - boot_tone;
    }
    if (!wl_seen && state == PMR_BOOT_WL) {
      wl_seen = true;
      wl_start = bench.clk_cycles;
    }
    if (wl_seen && !end_seen && state > PMR_BOOT_WREYE) {
      end_seen = true;
      figures.train_cycles = bench.clk_cycles - wl_start;
    }
    if (running && state == PMR_BOOT_DONE) {
      figures.done = true;
      break;
    }
  }
  if (!figures.done) {
    fail("boot did not reach DONE in %llu cycles",
         (unsigned long long)kBootTimeout);
  } else if (!wl_seen || !end_seen) {
    fail("STATUS never showed WL or the end of WREYE");
  }
  return figures;
}

// Only a valid table is read, an invalid one maps every index to itself.
void TrainEnv::read_tables() {
  tables.assign(PiBank::kPiNum, train_ref::Table());
  uint32_t valid = bench.apb_read(PMR_TABLE_VALID);
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    if (!(valid >> pi & 1)) continue;
    train_ref::Table &t = tables[pi];
    t.valid = true;
    bench.apb_write(PMR_TBL_SEL, pi);
    for (int k = 0; k < 128; k++) {
      uint32_t entry = bench.apb_read(PMR_TBL_ENTRY(k));
      t.code[k] = PMR_TBL_CODE(entry);
      t.residue[k] = PMR_TBL_RESIDUE(entry);
      // 64 samples place codes of ideal interpolators within a few steps
      if (train_ref::index_distance(t.code[k], k) > 4)
        fail("pi %d table entry %d holds raw code %d", pi, k, t.code[k]);
    }
  }
  bench.info("tables valid 0x%04x", valid);
}

void TrainEnv::compare(int lane, const train_ref::LaneResult &got,
                       const train_ref::LaneResult &want, bool exact) {
  const char *kind = exact ? "log" : "noise-free";
  auto field = [&](const char *name, int value, int expected) {
    if (value != expected)
      fail("lane %d %s %d, %s reference %d", lane, name, value, kind, expected);
  };
  auto flag = [&](const char *name, bool value, bool expected) {
    if (value != expected)
      fail("lane %d %s %d, %s reference %d", lane, name, value, kind, expected);
  };
  // the note does not say what a skipped stage leaves in its fields
  if (cfg.wl_en) flag("WL_OK", got.wl_ok, want.wl_ok);
  if (cfg.rd_en) flag("RD_OK", got.rd_ok, want.rd_ok);
  if (cfg.wr_en) flag("WR_OK", got.wr_ok, want.wr_ok);
  // positions against the noise-free rule are judged by the noise band
  if (!exact) return;
  if (cfg.wl_en && got.wl_ok && want.wl_ok)
    field("WL_EDGE", got.edge, want.edge);
  if (cfg.rd_en && got.rd_ok && want.rd_ok) {
    field("RD_LEFT", got.rd_left, want.rd_left);
    field("RD_RIGHT", got.rd_right, want.rd_right);
    field("RD_CENTER", got.rd_center, want.rd_center);
  }
  if (cfg.wr_en && got.wr_ok && want.wr_ok) {
    field("WR_LEFT", got.wr_left, want.wr_left);
    field("WR_RIGHT", got.wr_right, want.wr_right);
    field("WR_CENTER", got.wr_center, want.wr_center);
  }
  static const char *names[3] = {"write DQS", "write DQ", "read DQS"};
  for (int k = 0; k < 3; k++)
    field(names[k], got.final_index[k], want.final_index[k]);
}

// CHECKS AFTER A BOOT
void TrainEnv::check(const BootFigures &figures) {
  Bench &b = bench;
  if (!figures.done) return;
  read_tables();

  // status
  uint32_t status = b.apb_read(PMR_STATUS);
  uint32_t sticky = b.apb_read(PMR_STICKY);
  b.info(
      "STICKY 0x%03x TONE_SHORT %u TONE_LONG %u FAIL mono 0x%04x gap "
      "0x%04x span 0x%04x",
      sticky, b.apb_read(PMR_TONE_SHORT), b.apb_read(PMR_TONE_LONG),
      b.apb_read(PMR_FAIL_MONO), b.apb_read(PMR_FAIL_GAP),
      b.apb_read(PMR_FAIL_SPAN));
  if (!b.top->init_done || !(status & PMR_STATUS_INIT_DONE))
    fail("init_done low after DONE (STATUS 0x%08x)", status);
  if (!(sticky & PMR_STK_BOOT_DONE)) fail("STICKY.BOOT_DONE not set");
  if (sticky & PMR_STK_PARITY) fail("STICKY.PARITY set");
  bool proto = sticky & PMR_STK_PROTO;
  if (proto != (ctrl.proto_events > 0))
    fail("STICKY.PROTO %d after %u dropped or expired bursts", proto,
         ctrl.proto_events);

  // results as read
  for (int l = 0; l < dram::kLanes; l++) {
    uint32_t rd = b.apb_read(PMR_LANE_RD(l));
    uint32_t wr = b.apb_read(PMR_LANE_WR(l));
    train_ref::LaneResult &r = seen[l];
    r.wl_ok = wr & PMR_LANE_WL_OK;
    r.rd_ok = wr & PMR_LANE_RD_OK;
    r.wr_ok = wr & PMR_LANE_WR_OK;
    r.edge = PMR_LANE_WL_EDGE(rd);
    r.rd_left = PMR_LANE_RD_LEFT(rd);
    r.rd_right = PMR_LANE_RD_RIGHT(rd);
    r.rd_center = PMR_LANE_RD_CENTER(rd);
    r.wr_left = PMR_LANE_WR_LEFT(wr);
    r.wr_right = PMR_LANE_WR_RIGHT(wr);
    r.wr_center = PMR_LANE_WR_CENTER(wr);
    for (int k = 0; k < 3; k++) {
      int pi = 3 * l + k;
      uint32_t code = b.apb_read(PMR_CODE(pi));
      r.final_index[k] = PMR_CODE_INDEX(code);
      int want_raw = tables[pi].code[r.final_index[k]];
      int want_res = tables[pi].residue[r.final_index[k]];
      if (int(PMR_CODE_RAW(code)) != want_raw ||
          PMR_CODE_RESIDUE(code) != want_res)
        fail("CODE%d 0x%08x: raw or residue differ from the table (%d, %d)", pi,
             code, want_raw, want_res);
      if (!(code & PMR_CODE_SETTLED) || (code & PMR_CODE_BUSY))
        fail("CODE%d 0x%08x not settled after DONE", pi, code);
    }
    b.info("lane %d edge %d rd %d..%d c%d wr %d..%d c%d ok %d%d%d", l, r.edge,
           r.rd_left, r.rd_right, r.rd_center, r.wr_left, r.wr_right,
           r.wr_center, r.wl_ok, r.rd_ok, r.wr_ok);
  }
  uint32_t ck = b.apb_read(PMR_CODE(dram::kPiCkca));
  if (int(PMR_CODE_INDEX(ck)) != cfg.start[dram::kPiCkca])
    fail("CODE12 index %d, start index %d", PMR_CODE_INDEX(ck),
         cfg.start[dram::kPiCkca]);

  // exact reference from the bursts, noise-free reference from the DRAM
  std::vector<std::string> problems;
  train_ref::Prediction exact =
      train_ref::predict_from_log(cfg, tables, ctrl, problems);
  for (auto &text : problems) fail("command log: %s", text.c_str());
  train_ref::Prediction ideal =
      train_ref::predict_ideal(cfg, tables, bank, dram);
  bool wl_fail = false, eye_fail = false;
  for (int l = 0; l < dram::kLanes; l++) {
    const train_ref::LaneResult &r = exact.lane[l];
    wl_fail = wl_fail || (cfg.wl_en && !r.wl_ok);
    eye_fail = eye_fail || (cfg.rd_en && !r.rd_ok) || (cfg.wr_en && !r.wr_ok);
    compare(l, seen[l], r, true);
    compare(l, seen[l], ideal.lane[l], false);
  }
  if (bool(sticky & PMR_STK_WL_FAIL) != wl_fail ||
      bool(sticky & PMR_STK_EYE_FAIL) != eye_fail)
    fail("STICKY 0x%03x, reference WL_FAIL %d EYE_FAIL %d", sticky, wl_fail,
         eye_fail);

  // noise band of 4 sigma of jitter, plus the feedback chatter
  train_ref::NoiseBand band;
  band.eye = 4 * bank.jitter_steps();
  band.leveling = dram.wl_chatter + band.eye;
  for (auto &text :
       train_ref::check_noise_band(cfg, tables, bank, dram, seen, band))
    fail("noise band: %s", text.c_str());

  if (!dram.app_intact()) fail("application data region changed");
  uint64_t marks[4] = {};
  for (auto &c : ctrl.cmds) {
    int op = c.cmd & 0xF;
    if (op == ctrl::kWlEnter) marks[0] = c.cycle;
    if (op == ctrl::kMprEnter) marks[1] = c.cycle;
    if (op == ctrl::kPatWrite && !marks[2]) marks[2] = c.cycle;
    marks[3] = c.cycle;
  }
  b.info(
      "commands: WL_ENTER at cycle %llu, MPR_ENTER %llu, first PAT_WRITE "
      "%llu, last command %llu",
      (unsigned long long)marks[0], (unsigned long long)marks[1],
      (unsigned long long)marks[2], (unsigned long long)marks[3]);
  b.info(
      "training %llu cycles (limit %llu), calibration %llu tone cycles "
      "at %u samples",
      (unsigned long long)figures.train_cycles, (unsigned long long)kTrainLimit,
      (unsigned long long)figures.cal_tone_cycles, 1u << kSampleLog2);
  if (enforce_time && figures.train_cycles > kTrainLimit)
    fail("training took %llu cycles", (unsigned long long)figures.train_cycles);
}

void TrainEnv::power_on_and_boot() {
  bench.power_on();
  configure();
  start_boot();
  check(wait_done());
}

CtrlConfig default_ctrl() { return CtrlConfig(); }

// FAILURE PATH CHECKS
struct CodeSnapshot {
  uint32_t code = 0;
  uint32_t work = 0;
  int taken = -1;  // raw code the interpolator model holds
};

CodeSnapshot snapshot(TrainEnv &env, int pi) {
  CodeSnapshot s;
  s.code = env.bench.apb_read(PMR_CODE(pi));
  s.work = env.bench.apb_read(PMR_WORK(pi));
  s.taken = env.bank.taken_code(pi);
  return s;
}

// An interpolator parked on an index holds it as working and last-good
// index, on the table's raw code, and the interpolator has taken that code.
void check_parked(TrainEnv &env, const char *when, int pi,
                  const CodeSnapshot &s, int index) {
  const train_ref::Table &t = env.tables[pi];
  if (int(PMR_CODE_INDEX(s.code)) != index ||
      int(PMR_WORK_INDEX(s.work)) != index ||
      int(PMR_GOOD_INDEX(s.work)) != index)
    env.fail("%s: pi %d CODE 0x%08x WORK 0x%08x, expected index %d", when, pi,
             s.code, s.work, index);
  if (int(PMR_CODE_RAW(s.code)) != t.code[index] ||
      PMR_CODE_RESIDUE(s.code) != t.residue[index])
    env.fail("%s: pi %d CODE 0x%08x, table holds raw %d residue %d", when, pi,
             s.code, t.code[index], t.residue[index]);
  if (s.taken != t.code[index])
    env.fail("%s: pi %d interpolator holds raw code %d, table %d", when, pi,
             s.taken, t.code[index]);
  if (!(s.code & PMR_CODE_SETTLED) || (s.code & PMR_CODE_BUSY))
    env.fail("%s: pi %d CODE 0x%08x not settled", when, pi, s.code);
}

void clear_lane_fail(TrainEnv &env) {
  env.bench.apb_write(PMR_LANE_FAIL, 0xFFFFFFFFu);
  env.dram.clear_fail_bits();
}

// LANE_FAIL against the DQ bits that the DRAM model returned wrong
void check_lane_fail(TrainEnv &env) {
  uint32_t value = env.bench.apb_read(PMR_LANE_FAIL);
  env.bench.info("LANE_FAIL 0x%08x", value);
  for (int l = 0; l < dram::kLanes; l++) {
    unsigned got = PMR_LANE_FAIL_BITS(value, l);
    unsigned want = env.dram.fail_bits(l);
    if (got != want)
      env.fail("lane %d LANE_FAIL bits 0x%02x, DRAM returned 0x%02x wrong", l,
               got, want);
  }
}

// result fields of a failed stage read 0
void check_failed_fields(TrainEnv &env) {
  for (int l = 0; l < dram::kLanes; l++) {
    const train_ref::LaneResult &r = env.seen[l];
    if (env.cfg.wl_en && !r.wl_ok && r.edge != 0)
      env.fail("lane %d failed leveling with WL_EDGE %d", l, r.edge);
    if (env.cfg.rd_en && !r.rd_ok &&
        (r.rd_left != 0 || r.rd_right != 0 || r.rd_center != 0))
      env.fail("lane %d failed the read eye with fields %d %d %d", l,
               r.rd_left, r.rd_right, r.rd_center);
    if (env.cfg.wr_en && !r.wr_ok &&
        (r.wr_left != 0 || r.wr_right != 0 || r.wr_center != 0))
      env.fail("lane %d failed the write eye with fields %d %d %d", l,
               r.wr_left, r.wr_right, r.wr_center);
  }
}

void expect_sticky(TrainEnv &env, uint32_t bit, const char *name) {
  uint32_t sticky = env.bench.apb_read(PMR_STICKY);
  if (!(sticky & bit)) env.fail("STICKY 0x%03x without %s", sticky, name);
}

void random_starts(TrainEnv &env) {
  for (int pi = 0; pi < PiBank::kPiNum; pi++)
    env.cfg.start[pi] = int(env.bench.rng() % 128);
}

void clear_faults(TrainEnv &env) {
  for (auto &d : env.dram.lane) {
    d.feedback_stuck = -1;
    d.dq_stuck_bit = -1;
  }
}

}  // namespace

// TESTS
PMR_TEST(boot_train_full) {
  TrainEnv env(args.seed, default_ctrl());
  env.dram.randomize(16, 40, 16, 40);
  env.power_on_and_boot();
  return env.finish();
}

PMR_TEST(wl_chatter) {
  TrainEnv env(args.seed, default_ctrl());
  env.dram.randomize(16, 40, 16, 40);
  env.dram.wl_chatter = 0.95;
  env.power_on_and_boot();

  // the noise must really have split votes next to the edges
  unsigned split = 0;
  auto pulses = env.ctrl.reads_of(ctrl::kWlPulse);
  unsigned votes = env.cfg.wl_votes;
  for (size_t i = 0; i + votes <= pulses.size(); i += votes)
    for (int l = 0; l < dram::kLanes; l++) {
      unsigned ones = 0;
      for (unsigned k = 0; k < votes; k++) ones += pulses[i + k]->feedback[l];
      split += ones > 0 && ones < votes;
    }
  env.bench.info("%u points with split feedback", split);
  if (split == 0) env.fail("no point saw chattering feedback");
  return env.finish();
}

// Skews are set so that the noise-free edges fall on the given points. The
// full long check rejects the tone, so every table maps an index to itself
// and the points are exact.
PMR_TEST(wl_edge_wrap) {
  TrainEnv env(args.seed, default_ctrl());
  env.dram.randomize(16, 40, 16, 40);
  env.dram.wl_chatter = 0.3;
  env.qmax_long = 256;
  const int edges[2][dram::kLanes] = {{125, 126, 127, 0}, {1, 0, 127, 126}};
  env.bench.power_on();
  env.configure();
  for (int run = 0; run < 2; run++) {
    for (int l = 0; l < dram::kLanes; l++)
      env.dram.lane[l].skew = dram::wrap(0.5 - edges[run][l]);
    env.start_boot();
    env.check(env.wait_done());
    for (int pi = 0; pi < PiBank::kPiNum; pi++)
      if (env.tables[pi].valid) env.fail("table of pi %d is valid", pi);
    for (int l = 0; l < dram::kLanes; l++)
      if (!env.seen[l].wl_ok || env.seen[l].edge != edges[run][l])
        env.fail("lane %d edge %d, placed at %d", l, env.seen[l].edge,
                 edges[run][l]);
  }
  return env.finish();
}

PMR_TEST(eye_wrap) {
  TrainEnv env(args.seed, default_ctrl());
  env.dram.randomize(16, 40, 16, 40);
  DramLane *lane = env.dram.lane;
  // lane 0 read eye, lane 1 write eye, lane 2 both, lane 3 random
  lane[0].rd_center = 0.05;
  lane[0].rd_width = 20.9;
  lane[1].skew = 34.5;
  lane[1].wr_width = 22.1;
  lane[2].rd_center = 126.0;
  lane[2].rd_width = 16.9;
  lane[2].skew = 29.5;
  lane[2].wr_width = 30.2;
  env.power_on_and_boot();
  return env.finish();
}

// Faults sit on points well away from every eye and edge, so they change
// no decision and only PROTO and the drain of the reads are tested.
PMR_TEST(bursts) {
  TrainEnv env(args.seed, default_ctrl());
  env.dram.randomize(16, 40, 16, 40);
  const int reads = int(env.cfg.reads);
  const int votes = int(env.cfg.wl_votes);
  const FaultKind kinds[3] = {FAULT_DROP, FAULT_EXTRA, FAULT_LATE};
  for (int l = 0; l < dram::kLanes; l++) {
    const DramLane &d = env.dram.lane[l];
    int edge = int(dram::wrap(-d.skew) + 0.5) % 128;
    int solid[2] = {(edge + 32) % 128, (edge + 96) % 128};
    int rd_far = int(dram::wrap(d.rd_center + 64));
    int wr_far = int(dram::wrap(env.dram.wr_center(l, 0.0) + 64));
    for (int k = 0; k < 3; k++) {
      FaultKind kind = kinds[(k + l) % 3];
      unsigned delay = 1 + unsigned(k);
      env.ctrl.faults.push_back(
          {kind, ctrl::kWlPulse, unsigned(solid[k % 2] * votes + k), l, delay});
      env.ctrl.faults.push_back({kind, ctrl::kMprRead,
                                 unsigned((rd_far + k) % 128 * reads + k), l,
                                 delay});
      env.ctrl.faults.push_back({kind, ctrl::kPatRead,
                                 unsigned((wr_far + k) % 128 * reads + k), l,
                                 delay});
    }
  }
  env.power_on_and_boot();
  env.bench.info("%u faults applied, %u PROTO events", env.ctrl.faults_applied,
                 env.ctrl.proto_events);
  if (env.ctrl.faults_applied != env.ctrl.faults.size())
    env.fail("only %u of %zu faults reached a command", env.ctrl.faults_applied,
             env.ctrl.faults.size());
  if (env.ctrl.proto_events == 0) env.fail("no fault gave a PROTO event");
  return env.finish();
}

PMR_TEST(gnt_stall) {
  CtrlConfig config;
  config.gnt_prob = 0.5;
  config.stall_prob = 0.002;
  config.stall_min = 300;
  config.stall_max = 3000;
  config.lat_fixed = true;
  config.lat_value = config.lat_max;
  TrainEnv env(args.seed, config);
  env.enforce_time = false;
  env.dram.randomize(16, 40, 16, 40);
  env.power_on_and_boot();
  env.bench.info("%llu cycles of requests held in stalls",
                 (unsigned long long)env.ctrl.stalled_requests);
  if (env.ctrl.stalled_requests < 10000)
    env.fail("stalls held requests for only %llu cycles",
             (unsigned long long)env.ctrl.stalled_requests);
  return env.finish();
}

PMR_TEST(resets) {
  TrainEnv env(args.seed, default_ctrl());
  env.dram.randomize(16, 40, 16, 40);
  Bench &b = env.bench;
  b.power_on();

  for (int run = 0; run < 2; run++) {
    bool por = run == 1;
    env.configure();
    env.start_boot();
    // rst_n in mid leveling, por_n in mid read eye
    size_t cut = por ? 128 * env.cfg.wl_votes + 200 : 300;
    if (!b.run_until([&] { return env.ctrl.reads.size() > cut; }, kBootTimeout))
      env.fail("training never reached %zu reads", cut);
    if (por)
      b.set_por_n(false);
    else
      b.set_rst_n(false);
    b.run_clk(3);
    if (por) {
      for (int pi = 0; pi < PiBank::kPiNum; pi++)
        if (pi_code_field(b.top->pi_code, pi) != 0)
          env.fail("pi %d code not 0 under por_n", pi);
      b.set_por_n(true);
    } else {
      b.set_rst_n(true);
    }

    // APB access in the first cycle after the release
    bool slverr = false;
    uint32_t id = b.apb_read(PMR_ID, &slverr);
    if (id != PMR_ID_VALUE || slverr)
      env.fail("ID read 0x%08x (slverr %d) after %s", id, slverr,
               por ? "por_n" : "rst_n");
    uint32_t status = b.apb_read(PMR_STATUS);
    uint32_t control = b.apb_read(PMR_CTRL);
    if (PMR_STATUS_STATE(status) != PMR_BOOT_IDLE ||
        (status & (PMR_STATUS_BUSY | PMR_STATUS_INIT_DONE)))
      env.fail("STATUS 0x%08x after reset", status);
    if (control != (PMR_CTRL_WL_EN | PMR_CTRL_RDEYE_EN | PMR_CTRL_WREYE_EN))
      env.fail("CTRL 0x%08x after reset", control);

    env.configure();
    env.start_boot();
    env.check(env.wait_done());
  }
  return env.finish();
}

// Three boots with fresh lanes: a full sweep, a partial sweep across the
// wrap from random start codes, and a boot without the write eye that
// leaves write DQ at E + 32.
PMR_TEST(seeds) {
  TrainEnv env(args.seed, default_ctrl());
  env.bench.power_on();
  for (int run = 0; run < 3; run++) {
    env.dram.randomize(12, 48, 12, 48);
    env.cfg.sweep.first = run == 1 ? 96 : 0;
    env.cfg.sweep.count = run == 1 ? 96 : 128;
    env.cfg.wr_en = run != 2;
    // random start codes move CK/CA, and with it every lane's edge
    for (int pi = 0; pi < PiBank::kPiNum; pi++)
      env.cfg.start[pi] = run == 1 ? int(env.bench.rng() % 128) : 0;
    env.configure();
    env.start_boot();
    env.check(env.wait_done());
  }
  return env.finish();
}

// FAILURE PATHS

// One lane's feedback is stuck at 0, then at 1, so it never shows an edge.
// Its write interpolators are read back once leveling is over, because the
// write eye moves write DQ again.
PMR_TEST(wl_no_edge) {
  TrainEnv env(args.seed, default_ctrl());
  Bench &b = env.bench;
  b.power_on();
  for (int run = 0; run < 2; run++) {
    env.dram.randomize(16, 40, 16, 40);
    clear_faults(env);
    int bad = int(b.rng() % dram::kLanes);
    env.dram.lane[bad].feedback_stuck = run;
    random_starts(env);
    b.info("run %d: lane %d feedback stuck at %d", run, bad, run);
    env.configure();
    clear_lane_fail(env);

    // codes once leveling is over
    bool taken = false;
    uint32_t state_seen = 0;
    CodeSnapshot wdqs[dram::kLanes], wdq[dram::kLanes];
    uint32_t lane_rd[dram::kLanes], lane_wr[dram::kLanes];
    env.on_state = [&](uint32_t state) {
      if (taken || state <= PMR_BOOT_WL || state == PMR_BOOT_DONE) return;
      taken = true;
      state_seen = state;
      for (int l = 0; l < dram::kLanes; l++) {
        wdqs[l] = snapshot(env, dram::pi_wdqs(l));
        wdq[l] = snapshot(env, dram::pi_wdq(l));
        lane_rd[l] = b.apb_read(PMR_LANE_RD(l));
        lane_wr[l] = b.apb_read(PMR_LANE_WR(l));
      }
    };
    env.start_boot();
    env.check(env.wait_done());
    env.on_state = nullptr;
    if (!taken || state_seen != PMR_BOOT_RDEYE) {
      env.fail("run %d: no STATUS read in RDEYE (state %u)", run, state_seen);
      continue;
    }

    expect_sticky(env, PMR_STK_WL_FAIL, "WL_FAIL");
    if (env.seen[bad].wl_ok) env.fail("lane %d WL_OK set", bad);
    check_failed_fields(env);
    check_lane_fail(env);
    for (int l = 0; l < dram::kLanes; l++) {
      bool ok = lane_wr[l] & PMR_LANE_WL_OK;
      int edge = PMR_LANE_WL_EDGE(lane_rd[l]);
      if (l == bad) {
        if (ok || edge != 0)
          env.fail("after WL: lane %d LANE_RD 0x%08x LANE_WR 0x%08x", l,
                   lane_rd[l], lane_wr[l]);
        check_parked(env, "after WL", dram::pi_wdqs(l), wdqs[l],
                     env.cfg.start[dram::pi_wdqs(l)]);
        check_parked(env, "after WL", dram::pi_wdq(l), wdq[l],
                     env.cfg.start[dram::pi_wdq(l)]);
      } else if (!ok || edge != env.seen[l].edge) {
        env.fail("after WL: lane %d LANE_RD 0x%08x LANE_WR 0x%08x, edge %d", l,
                 lane_rd[l], lane_wr[l], env.seen[l].edge);
      } else {
        check_parked(env, "after WL", dram::pi_wdqs(l), wdqs[l], edge);
        check_parked(env, "after WL", dram::pi_wdq(l), wdq[l],
                     (edge + 32) % 128);
      }
    }
    int wdqs_bad = dram::pi_wdqs(bad);
    check_parked(env, "end", wdqs_bad, snapshot(env, wdqs_bad),
                 env.cfg.start[wdqs_bad]);
  }
  return env.finish();
}

// An empty read eye on one lane, then an empty write eye on another. The
// empty read eye leaves read DQS off the eye, so that lane's write eye is
// empty as well.
PMR_TEST(eye_none) {
  TrainEnv env(args.seed, default_ctrl());
  Bench &b = env.bench;
  b.power_on();
  for (int run = 0; run < 2; run++) {
    bool read = run == 0;
    env.dram.randomize(16, 40, 16, 40);
    clear_faults(env);
    int bad = int(b.rng() % dram::kLanes);
    if (read)
      env.dram.lane[bad].rd_width = 0;
    else
      env.dram.lane[bad].wr_width = 0;
    random_starts(env);
    b.info("run %d: lane %d %s eye empty", run, bad, read ? "read" : "write");
    env.configure();
    clear_lane_fail(env);
    env.start_boot();
    env.check(env.wait_done());

    const train_ref::LaneResult &r = env.seen[bad];
    expect_sticky(env, PMR_STK_EYE_FAIL, "EYE_FAIL");
    if (r.wr_ok || (read && r.rd_ok))
      env.fail("lane %d RD_OK %d WR_OK %d", bad, r.rd_ok, r.wr_ok);
    if (!r.wl_ok) env.fail("lane %d failed leveling", bad);
    check_failed_fields(env);
    check_lane_fail(env);

    int rdqs = dram::pi_rdqs(bad);
    int wdq = dram::pi_wdq(bad);
    int good_rdqs = read ? env.cfg.start[rdqs] : r.rd_center;
    check_parked(env, "end", rdqs, snapshot(env, rdqs), good_rdqs);
    check_parked(env, "end", wdq, snapshot(env, wdq), (r.edge + 32) % 128);
  }
  return env.finish();
}

// A stuck sampler bit fails every read of its lane. Run 0 gives that lane an
// eye over every point, so that the stuck bit is its only failing bit. Run 1
// gives every lane such an eye and sticks DQ0, which also carries the
// leveling feedback.
PMR_TEST(stuck_dq) {
  TrainEnv env(args.seed, default_ctrl());
  Bench &b = env.bench;
  b.power_on();
  for (int run = 0; run < 2; run++) {
    env.dram.randomize(16, 40, 16, 40);
    clear_faults(env);
    int bad = int(b.rng() % dram::kLanes);
    int bit = run == 0 ? 1 + int(b.rng() % 7) : 0;
    int value = int(b.rng() & 1);
    for (int l = 0; l < dram::kLanes; l++) {
      if (l != bad && run == 0) continue;
      env.dram.lane[l].rd_width = 200;
      env.dram.lane[l].wr_width = 200;
    }
    env.dram.lane[bad].dq_stuck_bit = bit;
    env.dram.lane[bad].dq_stuck_value = value;
    random_starts(env);
    b.info("run %d: lane %d DQ%d stuck at %d", run, bad, bit, value);
    env.configure();
    clear_lane_fail(env);
    env.start_boot();
    env.check(env.wait_done());

    const train_ref::LaneResult &r = env.seen[bad];
    expect_sticky(env, PMR_STK_EYE_FAIL, "EYE_FAIL");
    if (r.rd_ok || r.wr_ok)
      env.fail("lane %d RD_OK %d WR_OK %d", bad, r.rd_ok, r.wr_ok);
    if (bit == 0) {
      expect_sticky(env, PMR_STK_WL_FAIL, "WL_FAIL");
      if (r.wl_ok) env.fail("lane %d WL_OK set with DQ0 stuck", bad);
    }
    check_failed_fields(env);
    check_lane_fail(env);

    uint32_t lane_fail = b.apb_read(PMR_LANE_FAIL);
    for (int l = 0; l < dram::kLanes; l++) {
      unsigned want = l == bad ? 1u << bit : 0u;
      if (l != bad && run == 0) continue;
      if (PMR_LANE_FAIL_BITS(lane_fail, l) != want)
        env.fail("lane %d LANE_FAIL bits 0x%02x, expected 0x%02x", l,
                 PMR_LANE_FAIL_BITS(lane_fail, l), want);
    }
    int rdqs = dram::pi_rdqs(bad);
    int wdqs = dram::pi_wdqs(bad);
    int wdq = dram::pi_wdq(bad);
    check_parked(env, "end", rdqs, snapshot(env, rdqs), env.cfg.start[rdqs]);
    check_parked(env, "end", wdqs, snapshot(env, wdqs),
                 r.wl_ok ? r.edge : env.cfg.start[wdqs]);
    check_parked(env, "end", wdq, snapshot(env, wdq),
                 r.wl_ok ? (r.edge + 32) % 128 : env.cfg.start[wdq]);
  }
  return env.finish();
}

// Decision rules of the reference against cases worked by hand from the
// interface note, so that a wrong reference cannot agree with a wrong design.
PMR_TEST(train_rules) {
  BenchConfig config;
  config.seed = args.seed;
  Bench bench(config);
  auto expect = [&](const char *name, int got, int want) {
    if (got != want) bench.error("%s: %d, expected %d", name, got, want);
  };
  auto span = [](std::vector<int> &v, int from, int to, int value) {
    for (int i = from; i <= to; i++) v[i % v.size()] = value;
  };

  // leveling edge
  std::vector<int> v(128, 0);
  span(v, 10, 70, 1);
  expect("plain edge", train_ref::wl_edge(v, 4, true), 10);
  v[11] = 0;
  expect("chatter before the run", train_ref::wl_edge(v, 4, true), 12);
  std::fill(v.begin(), v.end(), 0);
  span(v, 120, 178, 1);
  expect("run across the wrap", train_ref::wl_edge(v, 4, true), 120);
  std::fill(v.begin(), v.end(), 0);
  span(v, 10, 19, 1);
  span(v, 50, 59, 1);
  expect("equal runs", train_ref::wl_edge(v, 4, true), 10);
  span(v, 50, 70, 1);
  expect("longest run", train_ref::wl_edge(v, 4, true), 50);
  std::fill(v.begin(), v.end(), 0);
  span(v, 10, 12, 1);
  expect("run below WL_CONFIRM", train_ref::wl_edge(v, 4, true), -1);
  std::fill(v.begin(), v.end(), 1);
  expect("no zero vote", train_ref::wl_edge(v, 4, true), -1);
  std::vector<int> part = {1, 1, 1, 0, 0, 1, 1, 1, 1};
  expect("partial sweep", train_ref::wl_edge(part, 4, false), 5);
  part.back() = 0;
  expect("partial sweep, short run", train_ref::wl_edge(part, 4, false), -1);

  // eye
  std::vector<bool> p(128, false);
  for (int i = 120; i <= 133; i++) p[i % 128] = true;
  train_ref::Eye eye = train_ref::find_eye(p, true);
  expect("wrapped eye left", eye.left, 120);
  expect("wrapped eye right", eye.right, 5);
  std::fill(p.begin(), p.end(), false);
  for (int i = 124; i <= 131; i++) p[i % 128] = true;
  for (int i = 50; i <= 57; i++) p[i] = true;
  eye = train_ref::find_eye(p, true);
  expect("equal eyes, earliest start", eye.left, 50);
  std::vector<bool> linear(128, false);
  for (int i = 125; i <= 127; i++) linear[i] = true;
  for (int i = 0; i <= 3; i++) linear[i] = true;
  eye = train_ref::find_eye(linear, false);
  expect("partial sweep eye does not wrap", eye.left, 0);
  expect("circular eye wraps", train_ref::find_eye(linear, true).left, 125);
  expect("no eye",
         train_ref::find_eye(std::vector<bool>(128, false), true).found, 0);

  // center
  expect("center across the wrap", train_ref::eye_center(120, 5, 0, 0), 127);
  expect("center with residues", train_ref::eye_center(10, 20, -16, 8), 15);
  expect("center below index 0", train_ref::eye_center(0, 0, -100, -100), 125);
  expect("center rounds half up", train_ref::eye_center(10, 11, 0, 0), 11);
  return bench.errors();
}
