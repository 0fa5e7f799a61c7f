#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "../ref/recov_ref.h"
#include "Vpmr_top.h"
#include "fault_env.h"
#include "pmr_fields.h"

namespace {

const int kStickyLaneFault = 12;
const unsigned kSettleWindows = 4;   // tracking settles after the boot
const unsigned kCenterWindows = 12;  // tracking catches up after a retrain
const unsigned kLatchWindows = 30;   // a fallen-back lane is left alone

int bit_index(uint32_t mask) { return __builtin_ctz(mask); }

// DRAM FAULTS OF ONE LANE
enum FaultType { FAULT_STUCK, FAULT_READ_EYE, FAULT_WRITE_EYE };

struct LaneFault {
  FaultType type = FAULT_STUCK;
  int lane = 0;
  int bit = 0;
  int value = 0;
  double saved = 0.0;
};

std::string describe(const LaneFault &f) {
  char text[80];
  if (f.type == FAULT_STUCK)
    std::snprintf(text, sizeof text, "lane %d DQ%d stuck at %d", f.lane, f.bit,
                  f.value);
  else
    std::snprintf(text, sizeof text, "lane %d %s eye gone", f.lane,
                  f.type == FAULT_READ_EYE ? "read" : "write");
  return text;
}

void apply(FaultEnv &env, LaneFault &f) {
  DramLane &d = env.train.dram.lane[f.lane];
  switch (f.type) {
    case FAULT_STUCK:
      d.dq_stuck_bit = f.bit;
      d.dq_stuck_value = f.value;
      break;
    case FAULT_READ_EYE:
      f.saved = d.rd_width;
      d.rd_width = 0.0;
      break;
    case FAULT_WRITE_EYE:
      f.saved = d.wr_width;
      d.wr_width = 0.0;
      break;
  }
  env.bench.info("fault: %s", describe(f).c_str());
}

void remove(FaultEnv &env, const LaneFault &f) {
  DramLane &d = env.train.dram.lane[f.lane];
  if (f.type == FAULT_STUCK) d.dq_stuck_bit = -1;
  if (f.type == FAULT_READ_EYE) d.rd_width = f.saved;
  if (f.type == FAULT_WRITE_EYE) d.wr_width = f.saved;
  env.bench.info("fault removed: %s", describe(f).c_str());
}

// A stuck bit other than DQ0, so that leveling feedback stays intact
LaneFault random_stuck(Bench &b, int lane, int value) {
  LaneFault f;
  f.type = FAULT_STUCK;
  f.lane = lane;
  f.bit = 1 + int(b.rng() % 7);
  f.value = value;
  return f;
}

// MISSION WITH THE RECOVERY REFERENCE
// Feeds the reference with the noise-free center check of every lane at the
// end of every window and compares what the design reports.
class Mission {
 public:
  enum Outcome { OUTCOME_NONE, OUTCOME_RETRAINED, OUTCOME_FELL_BACK };

  explicit Mission(FaultEnv &environment)
      : env(environment), ref(environment.retry) {}

  FaultEnv &env;
  recov_ref::Supervisor ref;
  std::vector<Poll> history;  // polls whose LANE_STATE changed

  void start(unsigned drift_lanes);
  // injects between windows and waits for LANE_FAULT of the lane
  bool detect(LaneFault &f, const std::string &kind);
  // waits for the retrain of a lane to end
  Outcome recover(int lane);
  // windows a recovery may take, by the bound of the interface note
  unsigned recovery_windows() const;
  unsigned slice_count(unsigned points) const {
    return (points + kSliceMax - 1) / kSliceMax;
  }

 private:
  uint32_t last_faulty = 0;
  void window_end(unsigned number);
};

void Mission::start(unsigned drift_lanes) {
  Bench &b = env.bench;
  env.train.dram.randomize(20, 36, 20, 36);
  env.boot_to_mission();
  for (int l = 0; l < dram::kLanes; l++)
    if (drift_lanes >> l & 1u)
      env.drift.rate[l] = (b.rng() & 1 ? 1.0 : -1.0) * kDriftStepsPerCycle;
  env.on_window_end = [this](unsigned number) { window_end(number); };
  env.on_poll = [this](const Poll &p) {
    if (history.empty() || history.back().lane_state != p.lane_state)
      history.push_back(p);
  };
  if (!env.wait_windows(kSettleWindows))
    env.fail("no maintenance window in %u intervals", kSettleWindows + 2);
  for (int l = 0; l < dram::kLanes; l++)
    if (!PMR_LANE_TRACKED(env.last.lane_state, l))
      env.fail("lane %d not tracked after the boot (LANE_STATE 0x%04x)", l,
               env.last.lane_state);
}

void Mission::window_end(unsigned number) {
  unsigned truth = env.center_fail_mask();
  ref.window(truth);
  uint32_t state = env.last.lane_state;
  for (int l = 0; l < dram::kLanes; l++) {
    bool seen_fail = PMR_LANE_CENTER_FAIL(state, l);
    if (seen_fail != bool(truth >> l & 1u))
      env.fail("window %u: lane %d CENTER_FAIL %d, noise-free check %s",
               number, l, seen_fail, truth >> l & 1u ? "fails" : "passes");
    bool faulty = PMR_LANE_FAULTY(state, l);
    bool was = last_faulty >> l & 1u;
    bool marked = ref.faulty_window(l) == int(ref.windows());
    if (faulty && !was && !marked)
      env.fail("window %u: lane %d marked faulty, reference does not", number,
               l);
    if (marked && !faulty)
      env.fail("window %u: lane %d not marked faulty after two failed "
               "center checks",
               number, l);
  }
  last_faulty = 0;
  for (int l = 0; l < dram::kLanes; l++)
    last_faulty |= uint32_t(PMR_LANE_FAULTY(state, l)) << l;
}

bool Mission::detect(LaneFault &f, const std::string &kind) {
  Bench &b = env.bench;
  if (!env.wait_between_windows()) {
    env.fail("no gap between windows for the injection");
    return false;
  }
  env.poll();
  env.clear_sticky(PMR_STK_LANE_FAULT);
  uint32_t saved_irq = env.irq_en;
  b.apb_write(PMR_IRQ_EN, PMR_STK_LANE_FAULT);
  uint64_t injected = b.clk_cycles;
  apply(env, f);
  env.mark_isolation(1u << f.lane);

  bool seen = env.run_until(
      [&](const Poll &p) { return PMR_LANE_FAULTY(p.lane_state, f.lane); },
      uint64_t(kDetectLimit + 4) * 2 * env.interval);
  uint64_t rise = env.irq.first_after(injected);
  b.apb_write(PMR_IRQ_EN, saved_irq);
  if (!seen) {
    env.fail("%s: LANE_STATE.FAULTY never set", describe(f).c_str());
    env.report_latency(kind, 99);
    return false;
  }
  if (!rise || !env.first_seen[kStickyLaneFault]) {
    env.fail("%s: LANE_FAULT or its irq missing", describe(f).c_str());
    rise = env.first_seen[kStickyLaneFault];
  }
  env.report_latency(kind, env.latency(injected, rise));
  unsigned detect = PMR_RECOV_DETECT(env.last.recov);
  if (detect != 1)
    env.fail("%s: RECOV_STATUS.DETECT %u, expected 1", describe(f).c_str(),
             detect);
  return true;
}

unsigned Mission::recovery_windows() const {
  uint32_t count = std::min(std::max(env.train.cfg.sweep.count, 1), 128);
  return 2 * (slice_count(count) + 16 * env.retry.retry_max) + 2;
}

Mission::Outcome Mission::recover(int lane) {
  uint32_t done = PMR_STK_RETRAIN_OK | PMR_STK_FALLBACK;
  size_t first = env.windows.ends.size();
  unsigned bound = recovery_windows();
  bool ended = env.run_until(
      [&](const Poll &p) {
        return (p.sticky & done) && !PMR_LANE_RETRAINING(p.lane_state, lane);
      },
      uint64_t(bound + 2) * 3 * env.interval);
  unsigned used = unsigned(env.windows.ends.size() - first);
  env.bench.info("lane %d recovery took %u windows (bound %u)", lane, used,
                 bound);
  if (!ended) {
    env.fail("lane %d: recovery did not end", lane);
    return OUTCOME_NONE;
  }
  if (used > bound)
    env.fail("lane %d: recovery took %u windows, bound %u", lane, used, bound);
  bool ok = env.last.sticky & PMR_STK_RETRAIN_OK;
  bool fell = env.last.sticky & PMR_STK_FALLBACK;
  if (ok && fell) env.fail("lane %d: RETRAIN_OK and FALLBACK both set", lane);
  ref.retrain_end(ok);
  env.clear_sticky(done);
  return ok ? OUTCOME_RETRAINED : OUTCOME_FELL_BACK;
}

// LANE OUTCOMES
void expect_retrained(FaultEnv &env, Mission &m, int lane) {
  if (m.recover(lane) != Mission::OUTCOME_RETRAINED) {
    env.fail("lane %d: retrain did not pass", lane);
    return;
  }
  env.wait_windows(1);
  uint32_t state = env.last.lane_state;
  if (!PMR_LANE_TRACKED(state, lane) || PMR_LANE_FAULTY(state, lane))
    env.fail("lane %d after its retrain: LANE_STATE 0x%04x", lane, state);
  env.check_isolation("after the retrain");
  env.wait_windows(kCenterWindows);
  env.check_centered(lane, "after the retrain");
}

// The read eye falls back when it fails, and the write eye is not run.
void expect_fallback(FaultEnv &env, Mission &m, int lane, bool write_only) {
  if (m.recover(lane) != Mission::OUTCOME_FELL_BACK) {
    env.fail("lane %d: the retrain passed with the fault in place", lane);
    return;
  }
  env.wait_between_windows();
  Poll p = env.poll();
  uint32_t pi_fallback = env.bench.apb_read(PMR_PI_FALLBACK);
  uint32_t want_pi = 1u << (write_only ? dram::pi_wdq(lane)
                                       : dram::pi_rdqs(lane));
  if (!(p.lane_fallback >> lane & 1u))
    env.fail("lane %d: LANE_FALLBACK 0x%x", lane, p.lane_fallback);
  if ((pi_fallback & (7u << (3 * lane))) != want_pi)
    env.fail("lane %d: PI_FALLBACK 0x%04x, expected bit 0x%04x", lane,
             pi_fallback, want_pi);
  if (PMR_LANE_TRACKED(p.lane_state, lane) ||
      PMR_LANE_RETRAINING(p.lane_state, lane))
    env.fail("lane %d fallen back: LANE_STATE 0x%04x", lane, p.lane_state);
  if ((env.irq_en & PMR_STK_FALLBACK) && !env.bench.top->irq)
    env.fail("irq low with FALLBACK enabled");
  env.check_parked(lane, "after the fallback");
  env.check_isolation("after the fallback");
}

// software brings a fallen-back lane back once its fault is gone
void software_retrain(FaultEnv &env, Mission &m, int lane) {
  env.bench.apb_write(PMR_LANE_FALLBACK, 1u << lane);
  env.bench.apb_write(PMR_PI_FALLBACK, 7u << (3 * lane));
  env.bench.apb_write(PMR_CTRL, PMR_CTRL_RETRAIN | PMR_CTRL_RETRAIN_LANES(
                                                       1u << lane));
  m.ref.clear_fallback(1u << lane);
  m.ref.request_retrain(1u << lane);
  env.mark_isolation(1u << lane);
  expect_retrained(env, m, lane);
}

int other_lane(Bench &b, int lane) {
  return (lane + 1 + int(b.rng() % 3)) % dram::kLanes;
}

}  // namespace

// STUCK SAMPLER BITS UNDER DRIFT
// Four faults on random lanes and bits: two that clear once flagged, so the
// retrain passes, and two that stay, so the lane falls back and software
// brings it back after the fault is gone.
PMR_TEST(fault_stuck_bit) {
  FaultEnv env(args.seed);
  Bench &b = env.bench;
  env.irq_en = PMR_STK_FALLBACK;
  Mission m(env);
  m.start(0xF);
  for (int round = 0; round < 4; round++) {
    int lane = int(b.rng() % dram::kLanes);
    LaneFault f = random_stuck(b, lane, round % 2);
    bool stays = round >= 2;
    if (!m.detect(f, "stuck bit")) break;
    if (!stays) {
      remove(env, f);
      expect_retrained(env, m, lane);
      continue;
    }
    expect_fallback(env, m, lane, false);
    remove(env, f);
    software_retrain(env, m, lane);
  }
  return env.finish();
}

// An eye that closes and returns, then one that closes for good
PMR_TEST(fault_eye_vanish) {
  FaultEnv env(args.seed);
  Bench &b = env.bench;
  env.irq_en = PMR_STK_FALLBACK;
  Mission m(env);
  m.start(0xF);

  LaneFault back;
  back.type = b.rng() & 1 ? FAULT_READ_EYE : FAULT_WRITE_EYE;
  back.lane = int(b.rng() % dram::kLanes);
  if (m.detect(back, "eye vanish")) {
    remove(env, back);
    expect_retrained(env, m, back.lane);
  }

  LaneFault gone;
  gone.type = back.type == FAULT_READ_EYE ? FAULT_WRITE_EYE : FAULT_READ_EYE;
  gone.lane = other_lane(b, back.lane);
  if (m.detect(gone, "eye vanish"))
    expect_fallback(env, m, gone.lane, gone.type == FAULT_WRITE_EYE);
  return env.finish();
}

// LOST TONE UNDER DRIFT
PMR_TEST(fault_tone_lost) {
  FaultEnv env(args.seed);
  Bench &b = env.bench;
  env.irq_en = PMR_STK_TONE_LOST;
  Mission m(env);
  m.start(0xF);

  env.wait_between_windows();
  env.poll();
  uint32_t valid = b.apb_read(PMR_TABLE_VALID);
  uint64_t injected = b.clk_cycles;
  env.train.bank.set_tone_running(false);
  env.mark_isolation(0);
  if (!env.wait_sticky(PMR_STK_TONE_LOST, 4 * env.interval))
    env.fail("TONE_LOST not raised");
  uint64_t rise = env.irq.first_after(injected);
  if (!rise) env.fail("no irq for TONE_LOST");
  uint64_t flagged = rise ? rise : env.last.cycle;
  env.report_latency("tone lost", env.latency(injected, flagged));
  uint64_t limit = env.lost_limit + 24 + 2;
  if (flagged - injected > limit)
    env.fail("TONE_LOST %llu cycles after the tone stopped, limit %llu",
             (unsigned long long)(flagged - injected),
             (unsigned long long)limit);
  if (!(b.apb_read(PMR_STATUS) & PMR_STATUS_TONE_LOST))
    env.fail("STATUS.TONE_LOST clear while the tone is stopped");

  // tracking goes on
  uint32_t windows_before = PMR_TRK_WINDOWS(b.apb_read(PMR_TRK_STATUS));
  env.wait_windows(10);
  uint32_t windows_after = PMR_TRK_WINDOWS(b.apb_read(PMR_TRK_STATUS));
  if (uint16_t(windows_after - windows_before) < 10)
    env.fail("TRK_STATUS.WINDOWS went from %u to %u in ten windows",
             windows_before, windows_after);
  env.check_isolation("with the tone lost");

  // recalibration refused while lost
  env.clear_sticky(PMR_STK_RECAL_REFUSED);
  b.apb_write(PMR_CTRL, PMR_CTRL_BOOT);
  b.run_clk(4);
  uint32_t status = b.apb_read(PMR_STATUS);
  if (!(b.apb_read(PMR_STICKY) & PMR_STK_RECAL_REFUSED))
    env.fail("CTRL.BOOT with the tone lost: RECAL_REFUSED not raised");
  if (PMR_STATUS_STATE(status) != PMR_BOOT_DONE || !b.top->init_done)
    env.fail("CTRL.BOOT with the tone lost: STATUS 0x%08x, init_done %d",
             status, b.top->init_done);
  if (b.apb_read(PMR_TABLE_VALID) != valid)
    env.fail("TABLE_VALID changed by a refused recalibration");
  env.wait_windows(3);
  env.check_isolation("after the refused recalibration");

  // accepted once the tone is back and passes
  env.train.bank.set_tone_running(true);
  if (!b.run_until([&] { return !(b.apb_read(PMR_STATUS) &
                                  PMR_STATUS_TONE_LOST); },
                   20000))
    env.fail("STATUS.TONE_LOST still set after the tone returned");
  env.clear_sticky(PMR_STK_ALL);
  bool recheck = false;
  env.train.on_state = [&](uint32_t state) {
    if (state == PMR_BOOT_RECHECK) recheck = true;
    // the training checks read only the commands of the new boot
    if (state == PMR_BOOT_CAL) env.train.ctrl.clear_log();
  };
  b.apb_write(PMR_CTRL, PMR_CTRL_BOOT | PMR_CTRL_WL_EN | PMR_CTRL_RDEYE_EN |
                            PMR_CTRL_WREYE_EN);
  env.train.check(env.train.wait_done());
  env.train.on_state = nullptr;
  if (!recheck) env.fail("STATUS never showed RECHECK");
  uint32_t sticky = b.apb_read(PMR_STICKY);
  if (sticky & PMR_STK_RECAL_REFUSED)
    env.fail("recalibration with the tone back refused (STICKY 0x%04x)",
             sticky);
  if (!(b.apb_read(PMR_STATUS) & PMR_STATUS_TONE_OK))
    env.fail("STATUS.TONE_OK clear after the recalibration");
  return env.finish();
}

// SECOND FAULT DURING A RETRAIN
PMR_TEST(fault_second_lane) {
  FaultEnv env(args.seed);
  Bench &b = env.bench;
  Mission m(env);
  m.start(0xF);

  int first = int(b.rng() % dram::kLanes);
  int second = other_lane(b, first);
  LaneFault a = random_stuck(b, first, int(b.rng() & 1));
  if (!m.detect(a, "stuck bit")) return env.finish();
  remove(env, a);
  if (!env.run_until(
          [&](const Poll &p) { return PMR_LANE_RETRAINING(p.lane_state, first); },
          4 * env.interval))
    env.fail("lane %d retrain did not start", first);
  env.wait_windows(2);

  LaneFault c;
  c.type = b.rng() & 1 ? FAULT_READ_EYE : FAULT_STUCK;
  c.lane = second;
  c.bit = 1 + int(b.rng() % 7);
  c.value = int(b.rng() & 1);
  if (!m.detect(c, "second lane")) return env.finish();
  env.mark_isolation((1u << first) | (1u << second));
  if (!PMR_LANE_RETRAINING(env.last.lane_state, first))
    env.fail("lane %d retrain ended before lane %d was flagged, so the case "
             "did not run",
             first, second);
  if (PMR_LANE_RETRAINING(env.last.lane_state, second))
    env.fail("lane %d retrain started while lane %d was in retrain", second,
             first);
  remove(env, c);

  // the first lane ends before the second starts
  if (m.recover(first) != Mission::OUTCOME_RETRAINED)
    env.fail("lane %d retrain did not pass", first);
  if (m.recover(second) != Mission::OUTCOME_RETRAINED)
    env.fail("lane %d retrain did not pass", second);
  for (const Poll &p : m.history)
    if (PMR_LANE_RETRAINING(p.lane_state, first) &&
        PMR_LANE_RETRAINING(p.lane_state, second))
      env.fail("LANE_STATE 0x%04x at cycle %llu: two lanes in retrain",
               p.lane_state, (unsigned long long)p.cycle);
  env.check_isolation("after both retrains");
  env.wait_windows(kCenterWindows);
  env.check_centered(first, "after both retrains");
  env.check_centered(second, "after both retrains");
  return env.finish();
}

// ISOLATION
// Still eyes on the other lanes first, so that none of their working codes
// may move, then drifting ones, which must stay within a step of their
// drift. The second fault stays and falls back.
PMR_TEST(fault_isolation) {
  FaultEnv env(args.seed);
  Bench &b = env.bench;
  Mission m(env);
  m.start(0);
  for (int run = 0; run < 2; run++) {
    int lane = int(b.rng() % dram::kLanes);
    for (int l = 0; l < dram::kLanes; l++)
      env.drift.rate[l] = run == 1 && l != lane ? kDriftStepsPerCycle : 0.0;
    LaneFault f = random_stuck(b, lane, int(b.rng() & 1));
    if (!m.detect(f, "stuck bit")) break;
    if (run == 0) {
      remove(env, f);
      expect_retrained(env, m, lane);
    } else {
      expect_fallback(env, m, lane, false);
      env.wait_windows(kLatchWindows / 3);
      env.check_isolation("after the fallback");
    }
  }
  return env.finish();
}

// A fault that never clears: one fallback, no retrain until software clears
// LANE_FALLBACK, while the other lanes track on.
PMR_TEST(fault_permanent) {
  FaultEnv env(args.seed);
  Bench &b = env.bench;
  env.irq_en = PMR_STK_FALLBACK;
  Mission m(env);
  int lane = int(b.rng() % dram::kLanes);
  m.start(0xFu & ~(1u << lane));
  LaneFault f = random_stuck(b, lane, int(b.rng() & 1));
  if (!m.detect(f, "stuck bit")) return env.finish();
  expect_fallback(env, m, lane, false);

  uint64_t parked = b.clk_cycles;
  size_t polls = m.history.size();
  env.wait_windows(kLatchWindows);
  for (size_t i = polls; i < m.history.size(); i++)
    if (PMR_LANE_RETRAINING(m.history[i].lane_state, lane))
      env.fail("lane %d retrained again without software", lane);
  for (int k = 0; k < 3; k++)
    if (unsigned n = env.codes.moves(lane_pi(lane, k), parked, b.clk_cycles))
      env.fail("pi %d of the fallen-back lane moved %u times", lane_pi(lane, k),
               n);
  if (env.last.sticky & (PMR_STK_FALLBACK | PMR_STK_RETRAIN_OK))
    env.fail("STICKY 0x%04x while the lane is left alone", env.last.sticky);
  if (!PMR_LANE_FAULTY(env.last.lane_state, lane))
    env.fail("lane %d no longer faulty (LANE_STATE 0x%04x)", lane,
             env.last.lane_state);
  env.check_isolation("with the lane fallen back");

  // still latched once the fault is gone
  remove(env, f);
  env.wait_windows(kLatchWindows / 3);
  if (PMR_LANE_RETRAINING(env.last.lane_state, lane))
    env.fail("lane %d retrained without software", lane);

  // clearing LANE_FALLBACK queues the faulty lane
  env.bench.apb_write(PMR_LANE_FALLBACK, 1u << lane);
  m.ref.clear_fallback(1u << lane);
  env.mark_isolation(1u << lane);
  expect_retrained(env, m, lane);
  return env.finish();
}

// PARITY ERRORS
// Entries are found while windows are withheld, so that no lookup runs.
// Transient errors are undone at the irq of PARITY.
namespace {

std::vector<EntrySpot> locate_all(FaultEnv &env, int pi) {
  Bench &b = env.bench;
  env.windows.grant = false;
  b.run_until([&] { return b.top->maint_req && !env.windows.open(); },
              4 * env.interval);
  std::vector<EntrySpot> spots;
  for (int k = 0; k < 128; k++) spots.push_back(locate_entry(b, env.sram, pi, k));
  env.windows.grant = true;
  return spots;
}

void corrupt(FaultEnv &env, const std::vector<EntrySpot> &spots) {
  for (const EntrySpot &s : spots) {
    if (!s.ok()) continue;
    int bit = bit_index(s.mask);
    env.sram.flip(s.word, bit);
  }
}

}  // namespace

PMR_TEST(fault_parity) {
  FaultEnv env(args.seed);
  Bench &b = env.bench;
  Mission m(env);
  m.start(0xF);
  b.apb_write(PMR_IRQ_EN, PMR_STK_PARITY);
  env.irq.on_rise = [&] { env.sram.restore(); };

  // tracking lookup
  int lane = int(b.rng() % dram::kLanes);
  int pi = dram::pi_rdqs(lane);
  std::vector<EntrySpot> spots = locate_all(env, pi);
  env.wait_between_windows();
  env.poll();
  env.clear_sticky(PMR_STK_ALL);
  b.apb_write(PMR_PARITY_PI, PMR_PI_MASK);
  env.mark_isolation(1u << lane);
  int work_before = env.working(pi);
  corrupt(env, spots);
  size_t windows_before = env.windows.ends.size();
  if (!env.wait_sticky(PMR_STK_PARITY, 6 * env.interval))
    env.fail("tracking: no PARITY after corrupting pi %d", pi);
  size_t error_window = env.windows.ends.size();
  env.wait_between_windows();
  if (env.sram.active()) env.fail("tracking: flips still in place");
  int work_after = env.working(pi);
  uint32_t parity_pi = b.apb_read(PMR_PARITY_PI);
  if (parity_pi != (1u << pi))
    env.fail("tracking: PARITY_PI 0x%04x, expected 0x%04x", parity_pi,
             1u << pi);
  if (error_window == windows_before && work_after != work_before)
    env.fail("tracking: working index of pi %d moved %d -> %d in the window "
             "of the parity error",
             pi, work_before, work_after);
  env.wait_windows(3);
  if (!(env.last.sticky & PMR_STK_RETRY))
    env.fail("tracking: the failed step was not retried (STICKY 0x%04x)",
             env.last.sticky);
  if (env.last.sticky & (PMR_STK_FALLBACK | PMR_STK_LANE_FAULT))
    env.fail("tracking: STICKY 0x%04x after one parity error",
             env.last.sticky);
  if (!PMR_LANE_TRACKED(env.last.lane_state, lane))
    env.fail("tracking: lane %d not tracked after the retry", lane);
  env.check_isolation("after the tracking parity error");

  // retrain lookup
  int first = other_lane(b, lane);
  int rdqs = dram::pi_rdqs(first);
  spots = locate_all(env, rdqs);
  env.clear_sticky(PMR_STK_ALL);
  b.apb_write(PMR_PARITY_PI, PMR_PI_MASK);
  LaneFault f = random_stuck(b, first, int(b.rng() & 1));
  if (m.detect(f, "stuck bit")) {
    remove(env, f);
    b.apb_write(PMR_IRQ_EN, PMR_STK_PARITY);
    env.run_until(
        [&](const Poll &p) { return PMR_LANE_RETRAINING(p.lane_state, first); },
        4 * env.interval);
    env.wait_between_windows();
    corrupt(env, spots);
    if (m.recover(first) != Mission::OUTCOME_RETRAINED)
      env.fail("retrain: lane %d did not pass after one parity error", first);
    uint32_t parity = b.apb_read(PMR_PARITY_PI);
    if (!(env.first_seen[bit_index(PMR_STK_PARITY)]) || parity != (1u << rdqs))
      env.fail("retrain: PARITY_PI 0x%04x, expected 0x%04x", parity,
               1u << rdqs);
    if (!env.first_seen[bit_index(PMR_STK_RETRY)])
      env.fail("retrain: no RETRY after the parity error");
  }
  env.sram.restore();

  // fallback walk over corrupt entries
  env.irq.on_rise = nullptr;
  int third = other_lane(b, first);
  int third_rdqs = dram::pi_rdqs(third);
  spots = locate_all(env, third_rdqs);
  LaneFault g = random_stuck(b, third, int(b.rng() & 1));
  if (m.detect(g, "stuck bit")) {
    // corrupt the entries once the last attempt has started
    env.run_until(
        [&](const Poll &p) {
          return PMR_RECOV_ATTEMPT(p.recov) == env.retry.retry_max &&
                 PMR_RECOV_LANE(p.recov) == unsigned(third);
        },
        uint64_t(m.recovery_windows()) * 3 * env.interval);
    env.wait_between_windows();
    corrupt(env, spots);
    expect_fallback(env, m, third, false);
    env.sram.restore();
  }
  return env.finish();
}

// SRAM INJECTION
// The injection path itself: each entry found has 16 bits, a flip with a
// budget of one read shows in exactly one debug read, and a kept flip shows
// until it is undone.
PMR_TEST(sram_inject) {
  TrainEnv env(args.seed, default_ctrl());
  Bench &b = env.bench;
  SramInjector sram(b);
  b.add_agent(&sram);
  env.dram.randomize(20, 36, 20, 36);
  env.power_on_and_boot();
  if (!sram.found()) {
    b.error("table SRAM model memory not found");
    return env.finish();
  }
  std::vector<int> words;
  for (int n = 0; n < 6; n++) {
    int pi = int(b.rng() % PiBank::kPiNum);
    int index = int(b.rng() % 128);
    if (!env.tables[pi].valid) {
      env.fail("pi %d table invalid, so its entries never reach the SRAM", pi);
      continue;
    }
    EntrySpot spot = locate_entry(b, sram, pi, index);
    if (!spot.ok()) continue;
    words.push_back(spot.word);
    int bit = bit_index(spot.mask) + int(b.rng() % 4);
    while (!(spot.mask >> bit & 1u)) bit++;

    sram.flip(spot.word, bit, 1);
    uint32_t first = b.apb_read(PMR_TBL_ENTRY(index));
    uint32_t second = b.apb_read(PMR_TBL_ENTRY(index));
    if (!(first & PMR_TBL_PARITY_ERR) || (second & PMR_TBL_PARITY_ERR))
      env.fail("pi %d entry %d one-read flip of bit %d: reads 0x%05x 0x%05x",
               pi, index, bit, first, second);
    if (sram.active() != 0) env.fail("one-read flip still in place");

    sram.flip(spot.word, bit);
    b.apb_read(PMR_TBL_ENTRY(index));
    uint32_t kept = b.apb_read(PMR_TBL_ENTRY(index));
    sram.restore();
    uint32_t clean = b.apb_read(PMR_TBL_ENTRY(index));
    if (!(kept & PMR_TBL_PARITY_ERR) || (clean & PMR_TBL_PARITY_ERR))
      env.fail("pi %d entry %d kept flip: reads 0x%05x, after restore 0x%05x",
               pi, index, kept, clean);
    if (PMR_TBL_CODE(clean) != unsigned(env.tables[pi].code[index]))
      env.fail("pi %d entry %d code %u after restore, table %d", pi, index,
               PMR_TBL_CODE(clean), env.tables[pi].code[index]);
  }
  b.info("entries found in SRAM words:%s", [&] {
    std::string text;
    for (int w : words) text += " " + std::to_string(w);
    return text;
  }().c_str());
  return env.finish();
}

// REFERENCE RULES
// Cases worked by hand from the interface note
PMR_TEST(recov_rules) {
  BenchConfig config;
  config.seed = args.seed;
  Bench bench(config);
  auto expect = [&](const char *name, long got, long want) {
    if (got != want) bench.error("%s: %ld, expected %ld", name, got, want);
  };
  recov_ref::RetryConfig cfg;

  // two failed checks in a row, a restore window between them does not count
  recov_ref::Supervisor s(cfg);
  s.window(0x1);
  expect("one failed check", s.lane(0).faulty, 0);
  s.window(0x0);
  s.window(0x1);
  expect("checks not in a row", s.lane(0).faulty, 0);
  s.window(0x1);
  expect("two in a row", s.lane(0).faulty, 1);
  expect("marked in window", s.faulty_window(0), 4);
  expect("DETECT", s.detect(), 1);
  expect("retrain starts", s.retraining(), 0);

  // a second lane waits, the lowest queued lane goes first
  s.window(0x8);
  s.window(0xC);
  s.window(0xE);
  s.window(0xE);
  expect("lane 3 faulty", s.lane(3).faulty, 1);
  expect("lane 2 faulty", s.lane(2).faulty, 1);
  expect("lane 1 faulty", s.lane(1).faulty, 1);
  expect("lane 0 still first", s.retraining(), 0);
  expect("queued lanes not tracked", s.lane_state() & 0xF, 0);
  s.step_result(true);
  expect("write eye after the read eye", s.write_step(), 1);
  s.step_result(true);
  expect("lowest queued lane next", s.retraining(), 1);
  expect("lane 0 tracked", s.lane(0).tracked, 1);

  // attempts: RETRY_MAX retries, then a fallback of the failed step
  for (unsigned n = 0; n < cfg.retry_max; n++) s.step_result(false);
  expect("still in retrain after the retries", s.retraining(), 1);
  expect("attempt", s.attempt(), cfg.retry_max);
  s.step_result(false);
  expect("fallen back", s.lane(1).fallback, 1);
  expect("fallen-back lane stays faulty", s.lane(1).faulty, 1);
  expect("PI_FALLBACK read DQS of lane 1", s.pi_fallback(), 1 << 5);
  expect("next lane", s.retraining(), 2);

  // a fallen-back lane is queued again once its bit is cleared
  for (int n = 0; n < 4; n++) s.step_result(true);
  expect("queue empty", s.retraining(), -1);
  s.clear_fallback(0x2);
  expect("cleared lane queued", s.retraining(), 1);

  // widened settings
  recov_ref::Attempt first;
  first.sample_log2 = 14;
  first.sweep.first = 40;
  first.sweep.count = 24;
  recov_ref::Attempt wide = recov_ref::attempt_settings(first, cfg, 1);
  expect("samples doubled at most to 2^15", wide.sample_log2, 15);
  expect("full circle", wide.sweep.count, 128);
  expect("from SWEEP_FIRST", wide.sweep.first, 40);
  expect("votes", wide.wl_votes, 9);
  expect("reads", wide.reads, 8);
  expect("span", wide.span, 4);
  expect("attempts", recov_ref::attempts_allowed(cfg), 4);

  // detection latency
  std::vector<uint64_t> starts = {1000, 2000, 3000, 4000};
  expect("window under way does not count",
         recov_ref::detection_windows(starts, 1500, 3100), 2);
  expect("window starting at the injection does not count",
         recov_ref::detection_windows(starts, 2000, 3000), 1);
  return bench.errors();
}
