#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "../../sw/pmr_regs.h"
#include "Vpmr_top.h"
#include "fault_env.h"

namespace {

const uint32_t kAllEnables = PMR_CTRL_WL_EN | PMR_CTRL_RDEYE_EN | PMR_CTRL_WREYE_EN;
const uint64_t kRetrainCycles = 600000;
const unsigned kIdleWindows = 3;  // windows read after a step, with none running

// READINGS
// RECOV_STATUS read between two reads of STATUS, kept only when both show
// the same boot state, so that every reading belongs to one state.
struct Reading {
  uint64_t cycle = 0;
  uint32_t state = 0;  // STATUS.STATE
  uint32_t recov = 0;
  unsigned attempt() const { return PMR_RECOV_ATTEMPT(recov); }
};

class Readings {
 public:
  std::vector<Reading> list;

  void take(Bench &bench, uint32_t state) {
    Reading r;
    r.cycle = bench.clk_cycles;
    r.state = state;
    r.recov = bench.apb_read(PMR_RECOV_STATUS);
    if (PMR_STATUS_STATE(bench.apb_read(PMR_STATUS)) == state) list.push_back(r);
  }
  void add(const Poll &p, uint32_t state) {
    Reading r;
    r.cycle = p.cycle;
    r.state = state;
    r.recov = p.recov;
    list.push_back(r);
  }

  // attempts read in a boot state, in order
  std::vector<unsigned> in_state(uint32_t state) const {
    std::vector<unsigned> out;
    for (const Reading &r : list)
      if (r.state == state) out.push_back(r.attempt());
    return out;
  }
};

// counts of each attempt value, for the messages
std::string tally(const std::vector<unsigned> &attempts) {
  unsigned count[4] = {};
  for (unsigned a : attempts) count[a & 3]++;
  char text[80];
  std::snprintf(text, sizeof text, "0/1/2/3 read %u/%u/%u/%u times", count[0], count[1], count[2],
                count[3]);
  return text;
}

// The attempts of one step: 0 first, then each retry up to last, never
// falling and never past last.
void expect_steps(FaultEnv &env, const char *step, const std::vector<unsigned> &attempts,
                  unsigned last) {
  if (attempts.empty()) {
    env.fail("%s: no reading of RECOV_STATUS", step);
    return;
  }
  bool ordered = attempts.front() == 0 && attempts.back() == last;
  for (size_t i = 1; i < attempts.size(); i++)
    ordered = ordered && attempts[i] >= attempts[i - 1] && attempts[i] <= last;
  bool all_seen = true;
  for (unsigned a = 0; a <= last; a++) {
    bool seen = false;
    for (unsigned value : attempts) seen = seen || value == a;
    all_seen = all_seen && seen;
  }
  if (!ordered || !all_seen)
    env.fail("%s: RECOV_STATUS.ATTEMPT %s, expected 0 up to %u in order", step,
             tally(attempts).c_str(), last);
}

// every reading after a step has ended shows that step's last attempt
void expect_kept(FaultEnv &env, const char *after, const std::vector<unsigned> &attempts,
                 unsigned last) {
  if (attempts.empty()) {
    env.fail("no reading of RECOV_STATUS after %s", after);
    return;
  }
  for (unsigned a : attempts)
    if (a != last) {
      env.fail("RECOV_STATUS.ATTEMPT %s after %s, expected %u", tally(attempts).c_str(), after,
               last);
      return;
    }
}

// A boot, with RECOV_STATUS read along every STATUS poll and a few more
// times in DONE
void boot_with_readings(FaultEnv &env, Readings &readings) {
  env.train.on_state = [&](uint32_t state) { readings.take(env.bench, state); };
  env.train.start_boot();
  clear_status(env);
  BootFigures figures = env.train.wait_done();
  env.train.on_state = nullptr;
  for (int i = 0; i < 4 && figures.done; i++) {
    env.bench.run_clk(500);
    readings.take(env.bench, PMR_BOOT_DONE);
  }
  env.train.check(figures);
}

void retrain(FaultEnv &env, int lane) {
  env.bench.apb_write(PMR_CTRL,
                      kAllEnables | PMR_CTRL_RETRAIN | PMR_CTRL_RETRAIN_LANES(1u << lane));
}

// RECOV_STATUS once the read eye of a retrain of the lane is in progress
bool wait_retrain_start(FaultEnv &env, int lane, Poll &start) {
  return env.run_until(
      [&](const Poll &p) {
        start = p;
        return PMR_RECOV_STATE(p.recov) == PMR_RECOV_RDEYE && int(PMR_RECOV_LANE(p.recov)) == lane;
      },
      kRetrainCycles);
}

// A retrain of a lane whose eyes stay put: its read eye starts at attempt
// 0, every step passes in it and RETRAIN_OK leaves ATTEMPT at 0.
void retrain_at_first_attempt(FaultEnv &env, int lane, const char *before) {
  env.clear_sticky(PMR_STK_RETRAIN_OK);
  retrain(env, lane);
  Poll start;
  if (!wait_retrain_start(env, lane, start)) {
    env.fail("the retrain of lane %d never showed RDEYE in RECOV_STATUS", lane);
    return;
  }
  if (PMR_RECOV_ATTEMPT(start.recov) != 0)
    env.fail("RECOV_STATUS 0x%08x when the read eye of the retrain of lane %d started after %s, "
             "expected ATTEMPT 0",
             start.recov, lane, before);
  if (!env.wait_sticky(PMR_STK_RETRAIN_OK, kRetrainCycles)) {
    env.fail("the retrain of lane %d did not end with RETRAIN_OK", lane);
    return;
  }
  Readings after;
  env.on_poll = [&](const Poll &p) { after.add(p, PMR_BOOT_DONE); };
  env.wait_windows(kIdleWindows);
  env.on_poll = nullptr;
  expect_kept(env, "a retrain that passed every step in attempt 0", after.in_state(PMR_BOOT_DONE), 0);
}

// A controller reset returns RECOV_STATUS to its reset value
void expect_reset_value(FaultEnv &env) {
  Bench &b = env.bench;
  b.set_rst_n(false);
  b.run_clk(8);
  b.set_rst_n(true);
  b.run_clk(8);
  uint32_t recov = b.apb_read(PMR_RECOV_STATUS);
  if (recov != 0) env.fail("RECOV_STATUS 0x%08x after rst_n, reset value 0", recov);
}

}  // namespace

// RETRIES IN A BOOT THAT PASS
// Over a sweep of 64 points one lane's read eye and another lane's write eye
// lie outside it, so each eye fails attempt 0 and passes the widened retry.
// ATTEMPT is 1 in each retry and 0 when the write eye starts after the read
// eye's retry. It stays 1 after the write eye, in FINISH, DONE and mission,
// until the read eye of a retrain starts at 0. A controller reset clears it.
PMR_TEST(attempt_boot_retry) {
  FaultEnv env(args.seed);
  Bench &b = env.bench;
  int first = env.partial_sweep(64);
  int read_lane = int(b.rng() % dram::kLanes);
  int write_lane = other_lane(b, read_lane);
  int quiet_lane = 0;
  while (quiet_lane == read_lane || quiet_lane == write_lane) quiet_lane++;

  // leveling edges inside the sweep
  for (int l = 0; l < dram::kLanes; l++)
    env.place_eyes(l, first, l == write_lane ? 84.5 : 40.5, l == read_lane ? 100.5 : 24.5);
  b.info("sweep %d+64: read eye of lane %d and write eye of lane %d outside it", first, read_lane,
         write_lane);
  b.power_on();
  env.configure();
  Readings boot;
  boot_with_readings(env, boot);
  uint32_t sticky = b.apb_read(PMR_STICKY);
  if (!(sticky & PMR_STK_RETRY) || (sticky & PMR_STK_FALLBACK))
    env.fail("STICKY 0x%04x, expected RETRY without FALLBACK", sticky);

  // the attempts of each step
  std::vector<unsigned> leveling = boot.in_state(PMR_BOOT_WL);
  for (unsigned a : leveling)
    if (a != 0) {
      env.fail("RECOV_STATUS.ATTEMPT %s in WL, which passes in attempt 0", tally(leveling).c_str());
      break;
    }
  expect_steps(env, "read eye", boot.in_state(PMR_BOOT_RDEYE), 1);
  expect_steps(env, "write eye", boot.in_state(PMR_BOOT_WREYE), 1);

  // the write eye's attempt after it, into mission
  std::vector<unsigned> kept = boot.in_state(PMR_BOOT_FINISH);
  for (unsigned a : boot.in_state(PMR_BOOT_DONE)) kept.push_back(a);
  env.start_mission();
  Readings mission;
  env.on_poll = [&](const Poll &p) { mission.add(p, PMR_BOOT_DONE); };
  env.wait_windows(kIdleWindows);
  env.on_poll = nullptr;
  for (unsigned a : mission.in_state(PMR_BOOT_DONE)) kept.push_back(a);
  expect_kept(env, "a boot whose write eye passed in attempt 1 (FINISH, DONE and mission)", kept, 1);

  retrain_at_first_attempt(env, quiet_lane, "a boot that ended in attempt 1");
  expect_reset_value(env);
  return env.finish();
}

// A BOOT THAT FALLS BACK IN ITS LAST STEP
// One lane's write eye has vanished, so the write eye fails all four
// attempts and the lane's write DQ falls back. ATTEMPT reads 3 from the last
// retry through DONE and through the tone check of a recalibration, which
// RECOV_STATUS does not show, and 0 once the sweep of CAL has started. A
// controller reset clears it.
PMR_TEST(attempt_boot_fallback) {
  FaultEnv env(args.seed);
  Bench &b = env.bench;
  DramModel &dram = env.train.dram;
  dram.randomize(20, 36, 20, 36);
  int lane = int(b.rng() % dram::kLanes);
  dram.lane[lane].wr_vanished = true;
  b.info("write eye of lane %d vanished", lane);
  b.power_on();
  env.configure();
  Readings boot;
  boot_with_readings(env, boot);
  uint32_t sticky = b.apb_read(PMR_STICKY);
  uint32_t want = PMR_STK_RETRY | PMR_STK_FALLBACK | PMR_STK_EYE_FAIL;
  if ((sticky & want) != want) env.fail("STICKY 0x%04x, expected 0x%04x set", sticky, want);
  if (b.apb_read(PMR_LANE_FALLBACK) != 1u << lane)
    env.fail("LANE_FALLBACK 0x%x, expected lane %d", b.apb_read(PMR_LANE_FALLBACK), lane);

  expect_steps(env, "write eye", boot.in_state(PMR_BOOT_WREYE), env.retry.retry_max);

  // recalibration, with tracking off so that no window delays the sweep
  b.apb_write(PMR_CTRL, PMR_CTRL_BOOT | kAllEnables);
  Readings recal;
  uint64_t limit = b.clk_cycles + 200000;
  bool cal_zero = false;
  while (b.clk_cycles < limit && !cal_zero) {
    uint32_t state = PMR_STATUS_STATE(b.apb_read(PMR_STATUS));
    if (state != PMR_BOOT_DONE && state != PMR_BOOT_RECHECK && state != PMR_BOOT_CAL) break;
    if (state == PMR_BOOT_DONE) continue;
    recal.take(b, state);
    cal_zero = !recal.list.empty() && recal.list.back().state == PMR_BOOT_CAL &&
               recal.list.back().attempt() == 0;
  }
  std::vector<unsigned> kept = boot.in_state(PMR_BOOT_FINISH);
  for (unsigned a : boot.in_state(PMR_BOOT_DONE)) kept.push_back(a);
  for (unsigned a : recal.in_state(PMR_BOOT_RECHECK)) kept.push_back(a);
  expect_kept(env, "a boot whose write eye fell back after its last attempt (FINISH, DONE, RECHECK)",
              kept, env.retry.retry_max);
  if (recal.in_state(PMR_BOOT_RECHECK).empty())
    env.fail("no reading of RECOV_STATUS in RECHECK");
  if (!cal_zero)
    env.fail("RECOV_STATUS.ATTEMPT never read 0 in CAL of the recalibration (%s in CAL)",
             tally(recal.in_state(PMR_BOOT_CAL)).c_str());
  expect_reset_value(env);
  return env.finish();
}

// A RETRAIN WHOSE READ REFRESH NEEDS A RETRY
// Once the write refresh of a retrain has ended, the lane's read eye moves
// 12 steps, past the 8-step margin of the read refresh's attempt 0 and
// within the 16 steps of attempt 1. ATTEMPT reads 0 then 1 in the read
// refresh and keeps 1 after RETRAIN_OK, until the read eye of the next
// retrain starts at 0.
PMR_TEST(attempt_refresh_retry) {
  FaultEnv env(args.seed);
  Bench &b = env.bench;
  DramModel &dram = env.train.dram;
  dram.randomize(24, 36, 24, 36);
  env.boot_to_mission();
  env.wait_windows(kIdleWindows);
  int lane = int(b.rng() % dram::kLanes);
  int next_lane = (lane + 1 + int(b.rng() % 3)) % dram::kLanes;
  const double kMove = 12.0;

  // steps of the retrain as RECOV_STATE shows them
  enum { READ_EYE, WRITE_STEPS, READ_REFRESH } step = READ_EYE;
  bool write_seen = false;
  Readings refresh;
  env.on_poll = [&](const Poll &p) {
    uint32_t state = PMR_RECOV_STATE(p.recov);
    if (int(PMR_RECOV_LANE(p.recov)) != lane) return;
    if (state == PMR_RECOV_WREYE) {
      write_seen = true;
      step = WRITE_STEPS;
    }
    if (state == PMR_RECOV_RDEYE && step == WRITE_STEPS) {
      step = READ_REFRESH;
      dram.lane[lane].rd_center = dram::wrap(dram.lane[lane].rd_center + kMove);
      b.info("read eye of lane %d moved %.0f steps at cycle %llu", lane, kMove,
             (unsigned long long)p.cycle);
    }
    if (step == READ_REFRESH && state == PMR_RECOV_RDEYE) refresh.add(p, PMR_BOOT_DONE);
  };
  env.clear_sticky(PMR_STK_RETRAIN_OK);
  retrain(env, lane);
  bool passed = env.wait_sticky(PMR_STK_RETRAIN_OK, kRetrainCycles);
  env.on_poll = nullptr;
  if (!write_seen || step != READ_REFRESH) {
    env.fail("RECOV_STATE of the retrain of lane %d never showed the write steps and then the read "
             "refresh",
             lane);
    return env.finish();
  }
  if (!passed) {
    env.fail("the retrain of lane %d did not end with RETRAIN_OK", lane);
    return env.finish();
  }
  expect_steps(env, "read refresh", refresh.in_state(PMR_BOOT_DONE), 1);
  uint32_t sticky = b.apb_read(PMR_STICKY);
  if (!(sticky & PMR_STK_RETRY) || (sticky & PMR_STK_FALLBACK))
    env.fail("STICKY 0x%04x, expected RETRY without FALLBACK", sticky);

  Readings after;
  env.on_poll = [&](const Poll &p) { after.add(p, PMR_BOOT_DONE); };
  env.wait_windows(kIdleWindows);
  env.on_poll = nullptr;
  expect_kept(env, "RETRAIN_OK of a retrain whose read refresh passed in attempt 1",
              after.in_state(PMR_BOOT_DONE), 1);

  retrain_at_first_attempt(env, next_lane, "a retrain that ended in attempt 1");
  return env.finish();
}
