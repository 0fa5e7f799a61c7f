#include "train_env.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>

#include "../../sw/pmr_regs.h"
#include "Vpmr_top.h"
#include "pmr_fields.h"

BenchConfig bench_config(uint64_t seed) {
  BenchConfig config;
  config.seed = seed;
  config.tone_mhz = kToneMhz;
  return config;
}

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
              PMR_CAL_SAMPLE_LOG2(sample_log2) | PMR_CAL_MONO_TOL(64));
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
  b.apb_write(PMR_RETRY_CFG, PMR_RETRY_MAX(cfg.retry_max) |
                                 PMR_RETRY_WL_VOTES(cfg.wl_votes_wide) |
                                 PMR_RETRY_READS(cfg.reads_wide) |
                                 PMR_RETRY_SPAN(retry_span));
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
    if (!cal_seen && state >= PMR_BOOT_START && state != PMR_BOOT_DONE &&
        state != PMR_BOOT_RECHECK) {
      cal_seen = true;
      figures.cal_tone_cycles = bench.tone_cycles - boot_tone;
    }
    if (!wl_seen && state == PMR_BOOT_WL) {
      wl_seen = true;
      wl_start = bench.clk_cycles;
    }
    if (wl_seen && !end_seen && state > PMR_BOOT_WREYE && state != PMR_BOOT_RECHECK) {
      end_seen = true;
      figures.train_cycles = bench.clk_cycles - wl_start;
    }
    if (running && state == PMR_BOOT_DONE) {
      figures.done = true;
      figures.done_cycle = bench.clk_cycles;
      break;
    }
  }
  if (!figures.done) {
    fail("boot did not reach DONE in %llu cycles",
         (unsigned long long)kBootTimeout);
  } else if (states_seen && (!wl_seen || !end_seen)) {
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
  // commands of maintenance windows after the boot are left out
  CtrlModel boot_log = ctrl;
  auto late_cmd = [&](const CmdRecord &c) {
    return c.cycle > figures.done_cycle;
  };
  auto late_read = [&](const ReadRecord &r) {
    return r.taken > figures.done_cycle;
  };
  boot_log.cmds.erase(
      std::remove_if(boot_log.cmds.begin(), boot_log.cmds.end(), late_cmd),
      boot_log.cmds.end());
  boot_log.reads.erase(
      std::remove_if(boot_log.reads.begin(), boot_log.reads.end(), late_read),
      boot_log.reads.end());
  std::vector<std::string> problems;
  train_ref::Prediction exact =
      train_ref::predict_from_log(cfg, tables, boot_log, problems);
  for (auto &text : problems) fail("command log: %s", text.c_str());
  train_ref::Prediction ideal =
      train_ref::predict_ideal(cfg, tables, bank, dram);
  // every run that ends with a failed lane raises its stage's flag, a run
  // cut by a watchdog raises none
  bool wl_fail = false, eye_fail = false;
  for (const train_ref::RunRecord &run : exact.runs) {
    if (run.aborted || !run.failed) continue;
    if (run.stage == train_ref::STAGE_WL)
      wl_fail = true;
    else
      eye_fail = true;
  }
  for (int l = 0; l < dram::kLanes; l++) {
    compare(l, seen[l], exact.lane[l], true);
    if (!(ideal_skip >> l & 1u)) compare(l, seen[l], ideal.lane[l], false);
  }
  for (const train_ref::RunRecord &run : exact.runs)
    if (run.attempt > 0 || run.aborted)
      b.info("training run: stage %d attempt %u lanes 0x%x failed 0x%x%s",
             run.stage, run.attempt, run.lanes, run.failed,
             run.aborted ? " (aborted)" : "");
  if (bool(sticky & PMR_STK_WL_FAIL) != wl_fail ||
      bool(sticky & PMR_STK_EYE_FAIL) != eye_fail)
    fail("STICKY 0x%03x, reference WL_FAIL %d EYE_FAIL %d", sticky, wl_fail,
         eye_fail);

  // noise band of 4 sigma of jitter, plus the feedback chatter
  train_ref::NoiseBand band;
  band.eye = 4 * bank.jitter_steps();
  band.leveling = dram.wl_chatter + band.eye;
  for (auto &text :
       train_ref::check_noise_band(cfg, tables, bank, dram, seen, exact, band))
    fail("noise band: %s", text.c_str());

  if (!dram.app_intact()) fail("application data region changed");
  uint64_t marks[4] = {};
  for (auto &c : boot_log.cmds) {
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
      (unsigned long long)figures.cal_tone_cycles, 1u << sample_log2);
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
CodeSnapshot snapshot(TrainEnv &env, int pi) {
  CodeSnapshot s;
  s.code = env.bench.apb_read(PMR_CODE(pi));
  s.work = env.bench.apb_read(PMR_WORK(pi));
  s.taken = env.bank.taken_code(pi);
  return s;
}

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
