#include <algorithm>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "../../sw/pmr_regs.h"
#include "../ref/train_ref.h"
#include "Vpmr_top.h"
#include "bench.h"
#include "pmr_fields.h"
#include "train_env.h"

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
  // the port watchdog is set above the longest stall, which the fault tests
  // cover past its budget
  env.bench.power_on();
  env.configure();
  env.bench.apb_write(PMR_WDOG(PMR_WDOG_PORT), 4 * config.stall_max);
  env.start_boot();
  env.check(env.wait_done());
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
      if (taken || state <= PMR_BOOT_WL || state == PMR_BOOT_DONE ||
          state == PMR_BOOT_RECHECK)
        return;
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

  // leveling runs rebuilt from a log written by hand: 8 points with one
  // vote, lane 2 has no edge there and is retried alone over 128 points
  PiBank bank(bench, 1);
  DramModel dram(bench, bank, 1);
  std::vector<train_ref::Table> tables(PiBank::kPiNum);
  train_ref::TrainConfig cfg;
  cfg.sweep.count = 8;
  cfg.wl_votes = 1;
  cfg.wl_votes_wide = 1;
  cfg.retry_max = 1;
  cfg.rd_en = false;
  cfg.wr_en = false;
  cfg.exit_commands = false;
  auto leveling = [&](CtrlModel &log, int points,
                      const std::function<bool(int, int)> &one) {
    if (cfg.exit_commands) {
      log.cmds.push_back({log.cmds.size() + 1, ctrl::kMprExit});
      log.cmds.push_back({log.cmds.size() + 1, ctrl::kWlExit});
    }
    log.cmds.push_back({log.cmds.size() + 1, ctrl::kWlEnter});
    for (int i = 0; i < points; i++) {
      log.cmds.push_back({log.cmds.size() + 1, ctrl::kWlPulse});
      ReadRecord r;
      r.opcode = ctrl::kWlPulse;
      for (int l = 0; l < dram::kLanes; l++) {
        r.retired[l] = r.matched[l] = true;
        r.feedback[l] = one(l, i);
        r.codes[3 * l] = i;
      }
      log.reads.push_back(r);
    }
    log.cmds.push_back({log.cmds.size() + 1, ctrl::kWlExit});
  };
  auto first_run = [](int l, int i) { return l == 2 || i >= 2; };
  auto wide_run = [](int l, int i) {
    return l == 2 ? i >= 100 || i < 36 : i >= 2 && i < 64;
  };
  CtrlModel log(bench, dram, CtrlConfig(), 1);
  leveling(log, 8, first_run);
  leveling(log, 128, wide_run);
  std::vector<std::string> problems;
  train_ref::Prediction plan =
      train_ref::predict_from_log(cfg, tables, log, problems);
  for (auto &text : problems) bench.error("hand log: %s", text.c_str());
  expect("runs", long(plan.runs.size()), 2);
  expect("first run fails lane 2", plan.runs[0].failed, 0x4);
  expect("retry on lane 2 alone", plan.runs[1].lanes, 0x4);
  expect("retried edge", plan.lane[2].edge, 100);
  expect("retried edge sweep", plan.lane[2].sweep[train_ref::STAGE_WL].count,
         128);
  expect("edge of the first run", plan.lane[0].edge, 2);
  expect("write DQ a quarter on", plan.lane[2].final_index[1], 4);

  // a first run cut after five pulses sends no closing exit and fails
  // every lane
  CtrlModel cut(bench, dram, CtrlConfig(), 1);
  leveling(cut, 5, first_run);
  cut.cmds.pop_back();
  leveling(cut, 128, wide_run);
  problems.clear();
  plan = train_ref::predict_from_log(cfg, tables, cut, problems);
  for (auto &text : problems) bench.error("hand log, cut: %s", text.c_str());
  expect("cut run aborted", plan.runs[0].aborted, 1);
  expect("retry on every lane", plan.runs[1].lanes, 0xF);
  expect("lane 0 edge from the retry", plan.lane[0].edge, 2);
  expect("lane 0 retry sweep", plan.lane[0].sweep[train_ref::STAGE_WL].count,
         128);

  // the same with the exit commands that open every run
  cfg.exit_commands = true;
  CtrlModel opened(bench, dram, CtrlConfig(), 1);
  leveling(opened, 5, first_run);
  opened.cmds.pop_back();
  leveling(opened, 128, wide_run);
  problems.clear();
  plan = train_ref::predict_from_log(cfg, tables, opened, problems);
  for (auto &text : problems) bench.error("hand log, exits: %s", text.c_str());
  expect("cut run with exits aborted", plan.runs[0].aborted, 1);
  expect("lane 2 edge after exits", plan.lane[2].edge, 100);
  return bench.errors();
}
