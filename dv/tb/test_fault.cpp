#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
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
  // Retrains are compared with the reference built from the log. A test
  // that stops a run on purpose (a parity error) clears this.
  bool exact_retrain = true;
  int parked_rdqs[dram::kLanes] = {};
  bool trace = std::getenv("PMR_TRACE") != nullptr;

  void start(unsigned drift_lanes);
  // installs the window and poll checks on a bench already in mission
  void attach();
  // waits for tracking to settle and checks that every lane is tracked
  void settle();
  // injects between windows and waits for LANE_FAULT of the lane
  bool detect(LaneFault &f, const std::string &kind);
  // waits for the retrain of a lane to end
  Outcome recover(int lane);
  // windows a recovery may take, by the bound of the interface note
  unsigned recovery_windows() const;

 private:
  uint32_t last_faulty = 0;
  uint64_t slots_from = 0;  // windows before this hold no slice to check
  uint64_t retrain_from[dram::kLanes] = {};
  void window_end(unsigned number);
  void check_retrain(int lane, bool passed);
};

void Mission::start(unsigned drift_lanes) {
  Bench &b = env.bench;
  env.train.dram.randomize(20, 36, 20, 36);
  env.boot_to_mission();
  for (int l = 0; l < dram::kLanes; l++)
    if (drift_lanes >> l & 1u)
      env.drift.rate[l] = (b.rng() & 1 ? 1.0 : -1.0) * kDriftStepsPerCycle;
  attach();
  settle();
}

// Hooks of the mission checks. The first poll that shows a lane in retrain
// marks where its slices may start: after the window before the last one
// that ended, because the first slice can run in the window of LANE_FAULT.
void Mission::attach() {
  env.on_window_end = [this](unsigned number) { window_end(number); };
  env.on_poll = [this](const Poll &p) {
    uint32_t before = history.empty() ? 0 : history.back().lane_state;
    for (int l = 0; l < dram::kLanes; l++) {
      if (!PMR_LANE_RETRAINING(p.lane_state, l) ||
          PMR_LANE_RETRAINING(before, l))
        continue;
      size_t ended = env.windows.ends.size();
      retrain_from[l] = ended >= 2 ? env.windows.ends[ended - 2] : 0;
    }
    if (history.empty() || history.back().lane_state != p.lane_state)
      history.push_back(p);
  };
}

void Mission::settle() {
  if (!env.wait_windows(kSettleWindows))
    env.fail("no maintenance window in %u intervals", kSettleWindows + 2);
  for (int l = 0; l < dram::kLanes; l++)
    if (!PMR_LANE_TRACKED(env.last.lane_state, l))
      env.fail("lane %d not tracked after the boot (LANE_STATE 0x%04x)", l,
               env.last.lane_state);
}

// The center check of the window comes from the controller log, as the
// design must judge it, and the noise-free rule only tells where a fault
// was put.
void Mission::window_end(unsigned number) {
  if (number > env.windows.ends.size()) return;
  recov_ref::WindowSpan span{env.windows.starts[number - 1],
                             env.windows.ends[number - 1]};
  recov_ref::CenterCheck check = recov_ref::center_check(env.train.ctrl, span);
  ref.window(check.fail, check.found);
  ref.tracking(0);
  uint32_t state = env.last.lane_state;
  for (int l = 0; l < dram::kLanes; l++) {
    bool seen_fail = PMR_LANE_CENTER_FAIL(state, l);
    if (check.found && seen_fail != bool(check.fail >> l & 1u))
      env.fail("window %u: lane %d CENTER_FAIL %d, its center read %s", number,
               l, seen_fail, check.fail >> l & 1u ? "failed" : "passed");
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
  if (trace) {
    std::string text;
    for (int l = 0; l < dram::kLanes; l++) {
      char item[80];
      int rdqs = env.working(dram::pi_rdqs(l));
      int wdq = env.working(dram::pi_wdq(l));
      std::snprintf(item, sizeof item, " | %d: rd %3d %+5.2f wr %3d %+5.2f", l,
                    rdqs, env.center_distance(dram::pi_rdqs(l), rdqs), wdq,
                    env.center_distance(dram::pi_wdq(l), wdq));
      text += item;
    }
    env.bench.info("window %u %llu..%llu state 0x%04x center fail 0x%x%s",
                   number, (unsigned long long)span.start,
                   (unsigned long long)span.end, state, check.fail,
                   text.c_str());
  }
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
  parked_rdqs[f.lane] = env.last_good(dram::pi_rdqs(f.lane));
  apply(env, f);
  env.mark_isolation(1u << f.lane);

  // other lanes can raise LANE_FAULT too, so the lane's own bit times it
  bool seen = env.run_until(
      [&](const Poll &p) { return PMR_LANE_FAULTY(p.lane_state, f.lane); },
      uint64_t(kDetectLimit + 4) * 2 * env.interval);
  uint64_t rise = env.irq.first_after(injected);
  b.apb_write(PMR_IRQ_EN, saved_irq);
  if (!seen) {
    env.fail("%s: LANE_STATE.FAULTY never set", describe(f).c_str());
    env.report_latency(kind, kNotFlagged);
    return false;
  }
  // A poll reads STICKY ahead of LANE_STATE, so a fault marked between the
  // two reads has its sticky bit only in a later read.
  bool sticky = env.first_seen[kStickyLaneFault] ||
                (b.apb_read(PMR_STICKY) & PMR_STK_LANE_FAULT);
  if (!rise || !sticky)
    env.fail("%s: LANE_FAULT %s, irq %s", describe(f).c_str(),
             sticky ? "set" : "missing", rise ? "raised" : "missing");
  env.report_latency(kind, env.latency(injected, env.last.cycle));
  unsigned detect = PMR_RECOV_DETECT(env.last.recov);
  if (detect != 1)
    env.fail("%s: RECOV_STATUS.DETECT %u, expected 1", describe(f).c_str(),
             detect);
  return true;
}

// A slice measures at least one point, so an attempt takes at most one
// slot per sweep point.
unsigned Mission::recovery_windows() const {
  uint32_t count = std::min(std::max(env.train.cfg.sweep.count, 1), 128);
  return 2 * count + 128 * (4 * env.retry.retry_max + 2) + 2;
}

// The lane's own bits tell its outcome, because another lane's retrain can
// raise RETRAIN_OK or FALLBACK in the meantime.
Mission::Outcome Mission::recover(int lane) {
  unsigned bound = recovery_windows();
  uint64_t limit = uint64_t(4 * bound + 8) * 3 * env.interval;
  uint32_t fallback_before = env.poll().lane_fallback;
  if (!env.run_until(
          [&](const Poll &p) { return PMR_LANE_RETRAINING(p.lane_state, lane); },
          limit)) {
    env.fail("lane %d: retrain never started", lane);
    return OUTCOME_NONE;
  }
  size_t ended = env.windows.ends.size();
  slots_from = retrain_from[lane];
  bool over = env.run_until(
      [&](const Poll &p) {
        return !PMR_LANE_RETRAINING(p.lane_state, lane);
      },
      uint64_t(bound + 4) * 3 * env.interval);
  unsigned used = unsigned(env.windows.ends.size() - ended);
  env.bench.info("lane %d recovery took %u windows (bound %u)", lane, used,
                 bound);
  if (!over) {
    env.fail("lane %d: retrain did not end", lane);
    return OUTCOME_NONE;
  }
  if (used > bound)
    env.fail("lane %d: recovery took %u windows, bound %u", lane, used, bound);

  // A poll reads STICKY ahead of LANE_STATE, so a retrain that ended
  // between the two reads has its outcome bit only in a later read.
  Poll p = env.last;
  p.sticky |= env.bench.apb_read(PMR_STICKY);
  bool fell = (p.lane_fallback & ~fallback_before) >> lane & 1u;
  bool ok = !fell && !PMR_LANE_FAULTY(p.lane_state, lane);
  uint32_t want = ok ? PMR_STK_RETRAIN_OK : PMR_STK_FALLBACK;
  if (!(p.sticky & want))
    env.fail("lane %d %s: STICKY 0x%04x", lane,
             ok ? "retrained" : "fallen back", p.sticky);
  if (!ok && !fell)
    env.fail("lane %d left its retrain faulty without a fallback", lane);
  if (fell && (env.irq_en & PMR_STK_FALLBACK) && !env.bench.top->irq)
    env.fail("irq low with FALLBACK raised and enabled");

  // the window of the last slice ends before the log is read
  env.wait_between_windows();
  env.poll();
  check_retrain(lane, ok);
  env.clear_sticky(PMR_STK_RETRAIN_OK | PMR_STK_FALLBACK);
  return ok ? OUTCOME_RETRAINED : OUTCOME_FELL_BACK;
}

// commands of each window since a cycle, with the lane's codes at reads
void trace_windows(FaultEnv &env, uint64_t from, int lane) {
  const CtrlModel &ctrl = env.train.ctrl;
  size_t read = 0;
  for (const recov_ref::WindowSpan &w : env.windows.spans(from)) {
    std::string text;
    for (const CmdRecord &c : ctrl.cmds) {
      if (c.cycle < w.start || c.cycle > w.end) continue;
      int op = c.cmd & 0xF;
      text += " " + std::to_string(op);
      if (op == ctrl::kMprRead || op == ctrl::kPatRead) {
        while (read < ctrl.reads.size() && ctrl.reads[read].taken < c.cycle)
          read++;
        if (read < ctrl.reads.size()) {
          const ReadRecord &r = ctrl.reads[read];
          text += "/" + std::to_string(r.codes[3 * lane + 2]) + "," +
                  std::to_string(r.codes[3 * lane + 1]) +
                  (r.matched[lane] && r.pass[lane] ? "p" : "f");
        }
      }
    }
    env.bench.info("window %llu..%llu:%s", (unsigned long long)w.start,
                   (unsigned long long)w.end, text.c_str());
  }
}

// Slices, results and codes of a retrain against the log reference
void Mission::check_retrain(int lane, bool passed) {
  Bench &b = env.bench;
  if (std::getenv("PMR_TRACE")) trace_windows(env, slots_from, lane);
  recov_ref::RetrainLog log = recov_ref::retrain_from_log(
      env.train.ctrl, env.windows.spans(slots_from), lane, env.train.cfg,
      env.retry, env.train.tables, parked_rdqs[lane]);
  bool write_step = log.complete && !log.passed && log.fell_in_write;
  ref.retrain_end(passed, write_step);
  // A lane whose eyes drift comes back with read DQS on the index nearest
  // the center of its eye as it stands at the end of the retrain, or on a
  // neighbour of it. The distance in steps also holds the raw gap of the
  // interpolator, so it is printed for both interpolators.
  if (passed && env.drift.rate[lane] != 0.0) {
    int rdqs = env.working(dram::pi_rdqs(lane));
    int wdq = env.working(dram::pi_wdq(lane));
    int nearest = 0;
    for (int k = 1; k < 128; k++)
      if (std::fabs(env.center_distance(dram::pi_rdqs(lane), k)) <
          std::fabs(env.center_distance(dram::pi_rdqs(lane), nearest)))
        nearest = k;
    b.info("lane %d back %.2f (read DQS, index %d, nearest %d) and %.2f steps "
           "(write DQ) from its drifting centers",
           lane, env.center_distance(dram::pi_rdqs(lane), rdqs), rdqs, nearest,
           env.center_distance(dram::pi_wdq(lane), wdq));
    if (train_ref::index_distance(rdqs, nearest) > 1)
      env.fail("lane %d back with read DQS on index %d, the index nearest its "
               "drifting center is %d",
               lane, rdqs, nearest);
  }
  if (!exact_retrain) return;
  for (const std::string &text : log.errors)
    env.fail("lane %d retrain log: %s", lane, text.c_str());
  std::string attempts;
  for (const recov_ref::EyeAttempt &a : log.attempts)
    attempts += recov_ref::format_attempt(a) + "; ";
  b.info("lane %d retrain: %s", lane, attempts.c_str());
  if (!log.complete) {
    env.fail("lane %d: the log holds no complete retrain", lane);
    return;
  }
  if (log.passed != passed)
    env.fail("lane %d: retrain %s, log reference %s", lane,
             passed ? "passed" : "fell back",
             log.passed ? "passes" : "falls back");
  // tracking retries of other lanes raise RETRY too, so only its absence
  // after a retried step is a failure
  bool retried = false;
  for (const recov_ref::EyeAttempt &a : log.attempts) retried |= a.attempt > 0;
  if (retried && !(env.last.sticky & PMR_STK_RETRY))
    env.fail("lane %d: STICKY.RETRY clear after a retried step", lane);

  uint32_t rd = b.apb_read(PMR_LANE_RD(lane));
  uint32_t wr = b.apb_read(PMR_LANE_WR(lane));
  if (log.passed) {
    if (int(PMR_LANE_RD_LEFT(rd)) != log.rd_left ||
        int(PMR_LANE_RD_RIGHT(rd)) != log.rd_right ||
        int(PMR_LANE_RD_CENTER(rd)) != log.rd_center ||
        int(PMR_LANE_WR_LEFT(wr)) != log.wr_left ||
        int(PMR_LANE_WR_RIGHT(wr)) != log.wr_right ||
        int(PMR_LANE_WR_CENTER(wr)) != log.wr_center ||
        !(wr & PMR_LANE_RD_OK) || !(wr & PMR_LANE_WR_OK))
      env.fail("lane %d: LANE_RD 0x%08x LANE_WR 0x%08x, reference read "
               "%d..%d c%d write %d..%d c%d",
               lane, rd, wr, log.rd_left, log.rd_right, log.rd_center,
               log.wr_left, log.wr_right, log.wr_center);
    // tracking may have made one move since
    int rdqs = env.working(dram::pi_rdqs(lane));
    int wdq = env.working(dram::pi_wdq(lane));
    if (train_ref::index_distance(rdqs, log.rd_center) > 1 ||
        train_ref::index_distance(wdq, log.wr_center) > 1)
      env.fail("lane %d: working read DQS %d write DQ %d, centers %d and %d",
               lane, rdqs, wdq, log.rd_center, log.wr_center);
  } else {
    uint32_t pi_fallback = b.apb_read(PMR_PI_FALLBACK);
    int pi = log.fell_in_write ? dram::pi_wdq(lane) : dram::pi_rdqs(lane);
    if (!(pi_fallback >> pi & 1u))
      env.fail("lane %d: PI_FALLBACK 0x%04x without pi %d", lane, pi_fallback,
               pi);
  }
  Poll after = env.poll();
  uint32_t want = ref.lane_state() & 0x0FFFu;
  uint32_t seen = after.lane_state & 0x0FFFu;
  if (seen != want)
    env.fail("lane %d after its retrain: LANE_STATE 0x%03x, reference 0x%03x "
             "(RECOV_STATUS 0x%08x)",
             lane, seen, want, after.recov);
  // the lowest queued lane is taken as soon as this retrain has ended
  int next = ref.retraining();
  unsigned state = PMR_RECOV_STATE(after.recov);
  if (next >= 0 && (state != PMR_RECOV_RDEYE ||
                    int(PMR_RECOV_LANE(after.recov)) != next))
    env.fail("lane %d after its retrain: RECOV_STATUS 0x%08x, expected the "
             "read eye of lane %d",
             lane, after.recov, next);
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
  m.parked_rdqs[lane] = env.last_good(dram::pi_rdqs(lane));
  env.mark_isolation(1u << lane);
  expect_retrained(env, m, lane);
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
  // The training checks compare the new boot with still eyes and read only
  // its own commands, so the drift stops and tracking is switched off once
  // the recalibration has passed RECHECK.
  for (int l = 0; l < dram::kLanes; l++) env.drift.rate[l] = 0.0;
  bool recheck = false;
  bool calibrating = false;
  env.train.on_state = [&](uint32_t state) {
    if (state == kBootRecheck) recheck = true;
    if (state != PMR_BOOT_CAL || calibrating) return;
    calibrating = true;
    b.apb_write(PMR_TRK_CFG, env.trk_cfg & ~PMR_TRK_TRACK_EN);
    env.train.ctrl.clear_log();
  };
  b.apb_write(PMR_CTRL, PMR_CTRL_BOOT | PMR_CTRL_WL_EN | PMR_CTRL_RDEYE_EN |
                            PMR_CTRL_WREYE_EN);
  m.ref.new_boot();
  env.train.check(env.train.wait_done());
  env.train.on_state = nullptr;
  if (!recheck) env.fail("STATUS never showed RECHECK");
  uint32_t sticky = b.apb_read(PMR_STICKY);
  if (sticky & PMR_STK_RECAL_REFUSED)
    env.fail("recalibration with the tone back refused (STICKY 0x%04x)",
             sticky);
  if (!(b.apb_read(PMR_STATUS) & PMR_STATUS_TONE_OK))
    env.fail("STATUS.TONE_OK clear after the recalibration");
  b.apb_write(PMR_TRK_CFG, env.trk_cfg);
  env.end_isolation();
  env.sync_steps();
  env.wait_windows(kSettleWindows);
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
// may move, then drifting ones through a retrain and through a fallback.
// Read DQS of a drifting lane must stay within the drift target, one step
// of its eye center, and write DQ within the half-gap floor of the ideal
// interpolators plus the budget of the design note. Every window of the
// lanes outside the fault is checked against the tracking reference.
PMR_TEST(fault_isolation) {
  FaultEnv env(args.seed);
  Bench &b = env.bench;
  env.drift_bound = 1.0;
  env.drift_bound_write = 0.5 + DriftBudget().total(false);
  env.track_check = true;
  Mission m(env);
  m.start(0);
  for (int run = 0; run < 3; run++) {
    int lane = int(b.rng() % dram::kLanes);
    for (int l = 0; l < dram::kLanes; l++)
      env.drift.rate[l] = run > 0 && l != lane ? kDriftStepsPerCycle : 0.0;
    LaneFault f = random_stuck(b, lane, int(b.rng() & 1));
    b.info("run %d: lane %d, other eyes %s, fault %s", run, lane,
           run > 0 ? "drifting" : "still", run < 2 ? "removed" : "kept");
    if (!m.detect(f, "stuck bit")) break;
    if (run < 2) {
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
  env.windows.withhold(true);
  b.run_until([&] { return b.top->maint_req && !env.windows.open(b); },
              4 * env.interval);
  std::vector<EntrySpot> spots;
  for (int k = 0; k < 128; k++) spots.push_back(locate_entry(b, env.sram, pi, k));
  env.windows.withhold(false);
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
  uint64_t injected = b.clk_cycles;
  corrupt(env, spots);
  if (env.wait_sticky(PMR_STK_PARITY, 6 * env.interval)) {
    env.report_latency("parity", env.latency(injected, env.last.cycle));
  } else {
    env.fail("tracking: no PARITY after corrupting pi %d", pi);
    env.report_latency("parity", kNotFlagged);
  }
  env.wait_between_windows();
  if (env.sram.active()) env.fail("tracking: flips still in place");
  uint32_t parity_pi = b.apb_read(PMR_PARITY_PI);
  if (parity_pi != (1u << pi))
    env.fail("tracking: PARITY_PI 0x%04x, expected 0x%04x", parity_pi,
             1u << pi);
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
    m.exact_retrain = false;
    if (m.recover(first) != Mission::OUTCOME_RETRAINED)
      env.fail("retrain: lane %d did not pass after one parity error", first);
    // the drift target holds for the lane as it comes back
    int index = env.working(rdqs);
    double off = env.center_distance(rdqs, index);
    b.info("retrain: lane %d back on read DQS index %d, %.2f steps from its "
           "drifting eye center",
           first, index, off);
    if (std::fabs(off) > 1.0)
      env.fail("retrain: lane %d back on read DQS index %d, %.2f steps from "
               "its drifting eye center, above one step",
               first, index, off);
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
    m.exact_retrain = false;
    env.run_until(
        [&](const Poll &p) {
          return PMR_RECOV_ATTEMPT(p.recov) == env.retry.retry_max &&
                 PMR_RECOV_LANE(p.recov) == unsigned(third);
        },
        uint64_t(m.recovery_windows()) * 3 * env.interval);
    env.wait_between_windows();
    env.clear_sticky(PMR_STK_PARITY);
    corrupt(env, spots);
    expect_fallback(env, m, third, false);
    // the widened sweep of the last attempt reads every corrupt entry
    if (!(b.apb_read(PMR_STICKY) & PMR_STK_PARITY))
      env.fail("fallback: no PARITY from the corrupt entries of pi %d",
               third_rdqs);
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
    // a lookup of an invalid table never reaches the SRAM
    std::vector<int> valid;
    for (int pi = 0; pi < PiBank::kPiNum; pi++)
      if (env.tables[pi].valid) valid.push_back(pi);
    if (valid.empty()) {
      env.fail("no valid table to inject into");
      break;
    }
    int pi = valid[b.rng() % valid.size()];
    int index = int(b.rng() % 128);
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
  expect("lane 0 tracked", s.lane(0).tracked, 1);
  expect("lowest queued lane taken at once", s.retraining(), 1);
  expect("lanes still queued", s.queued_mask(), 0xC);

  // attempts: RETRY_MAX retries, then a fallback of the failed step
  for (unsigned n = 0; n < cfg.retry_max; n++) s.step_result(false);
  expect("still in retrain after the retries", s.retraining(), 1);
  expect("attempt", s.attempt(), cfg.retry_max);
  s.step_result(false);
  expect("fallen back", s.lane(1).fallback, 1);
  expect("fallen-back lane stays faulty", s.lane(1).faulty, 1);
  expect("PI_FALLBACK read DQS of lane 1", s.pi_fallback(), 1 << 5);
  expect("next lane", s.retraining(), 2);

  // A fallen-back lane is queued again once its bit is cleared, and its
  // retrain waits for a slot.
  for (int n = 0; n < 4; n++) s.step_result(true);
  expect("queue empty", s.retraining(), -1);
  s.clear_fallback(0x2);
  expect("cleared lane queued", s.queued_mask(), 0x2);
  expect("no retrain before its slot", s.retraining(), -1);
  s.window(0x2);
  expect("cleared lane retrained", s.retraining(), 1);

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

  // a retrain rebuilt from a log written by hand: a sweep of 16 points from
  // index 10 with two reads a point, so each eye takes two slices
  PiBank bank(bench, 1);
  DramModel dram(bench, bank, 1);
  CtrlModel log(bench, dram, CtrlConfig(), 1);
  std::vector<recov_ref::WindowSpan> spans;
  std::vector<train_ref::Table> tables(PiBank::kPiNum);
  train_ref::TrainConfig train;
  train.sweep.first = 10;
  train.sweep.count = 16;
  train.reads = 2;
  const int lane = 1;
  uint64_t cycle = 100;
  int write_position = 0;
  auto add_cmd = [&](int op, int select) {
    log.cmds.push_back({++cycle, uint8_t(op | select << 4)});
  };
  auto add_read = [&](int op, int select, bool pass, int rdqs, int wdq) {
    add_cmd(op, 0);
    ReadRecord r;
    r.opcode = op;
    r.select = select;
    r.taken = cycle;
    for (int l = 0; l < 4; l++) {
      r.retired[l] = r.matched[l] = true;
      r.pass[l] = l != lane || pass;
    }
    r.codes[3 * lane + 2] = rdqs;
    r.codes[3 * lane + 1] = wdq;
    log.reads.push_back(r);
  };
  // a window with its center check and one slice of points of the sweep
  // that starts at index first
  auto add_window = [&](bool write, int first, int from, int points, int rdqs,
                        const std::function<bool(int)> &passes) {
    recov_ref::WindowSpan span;
    span.start = ++cycle;
    add_cmd(ctrl::kPatWrite, 2);
    add_read(ctrl::kPatRead, 2, true, rdqs, 0);
    add_cmd(ctrl::kMprExit, 0);
    add_cmd(ctrl::kWlExit, 0);
    if (!write) add_cmd(ctrl::kMprEnter, 0);
    for (int p = from; p < from + points; p++) {
      int index = (first + p) % 128;
      if (write) add_cmd(ctrl::kPatWrite, write_position % 4);
      for (int k = 0; k < 2; k++) {
        if (write)
          add_read(ctrl::kPatRead, write_position % 4, passes(index), rdqs,
                   index);
        else
          add_read(ctrl::kMprRead, 0, passes(index), index, 0);
      }
      write_position += write;
    }
    if (!write) add_cmd(ctrl::kMprExit, 0);
    span.end = ++cycle;
    spans.push_back(span);
  };
  auto read_pass = [](int index) { return index >= 13 && index <= 17; };
  auto write_pass = [](int index) { return index >= 12; };
  add_window(false, 10, 0, 8, 40, read_pass);
  add_window(false, 10, 8, 8, 40, read_pass);
  add_window(true, 10, 0, 8, 15, write_pass);
  add_window(true, 10, 8, 8, 15, write_pass);
  // Both eyes have drifted when they are refreshed. The write refresh sweeps
  // 30 points from 4 and the read refresh 21 from 5, and each eye lies
  // inside its sweep.
  auto read_moved = [](int index) { return index >= 14 && index <= 18; };
  auto write_moved = [](int index) { return index >= 13 && index <= 26; };
  write_position = 0;
  add_window(true, 4, 0, 8, 15, write_moved);
  add_window(true, 4, 8, 8, 15, write_moved);
  add_window(true, 4, 16, 8, 15, write_moved);
  add_window(true, 4, 24, 6, 15, write_moved);
  add_window(false, 5, 0, 8, 15, read_moved);
  add_window(false, 5, 8, 8, 15, read_moved);
  add_window(false, 5, 16, 5, 15, read_moved);
  recov_ref::RetrainLog rebuilt =
      recov_ref::retrain_from_log(log, spans, lane, train, cfg, tables, 40);
  for (const std::string &text : rebuilt.errors)
    bench.error("hand log: %s", text.c_str());
  expect("hand log complete", rebuilt.complete, 1);
  expect("hand log passes", rebuilt.passed, 1);
  expect("read left", rebuilt.rd_left, 14);
  expect("read right", rebuilt.rd_right, 18);
  expect("read center", rebuilt.rd_center, 16);
  expect("write left", rebuilt.wr_left, 13);
  expect("write right", rebuilt.wr_right, 26);
  expect("write center, half up", rebuilt.wr_center, 20);
  expect("four steps", long(rebuilt.attempts.size()), 4);
  expect("two slices a step", rebuilt.attempts[0].slices, 2);
  expect("read eye center, half down", rebuilt.attempts[0].center, 15);
  expect("write eye center", rebuilt.attempts[1].center, 19);
  expect("four slices of the write refresh", rebuilt.attempts[2].slices, 4);
  expect("three slices of the read refresh", rebuilt.attempts[3].slices, 3);
  recov_ref::CenterCheck check = recov_ref::center_check(log, spans[0]);
  expect("center check found", check.found, 1);
  expect("center check passes", check.fail, 0);
  expect("center check pattern", check.select, 2);

  // detection latency
  std::vector<uint64_t> starts = {1000, 2000, 3000, 4000};
  expect("window under way does not count",
         recov_ref::detection_windows(starts, 1500, 3100), 2);
  expect("window starting at the injection does not count",
         recov_ref::detection_windows(starts, 2000, 3000), 1);
  return bench.errors();
}


// BOOT STEPS UNDER WATCHDOGS AND RETRIES
namespace {

size_t count_reads(const CtrlModel &ctrl, int opcode) {
  size_t n = 0;
  for (const ReadRecord &r : ctrl.reads) n += r.opcode == opcode;
  return n;
}

// runs until the controller has taken `after` reads of an opcode
bool run_to_reads(FaultEnv &env, int opcode, size_t after) {
  Bench &b = env.bench;
  uint64_t limit = b.clk_cycles + kBootTimeout;
  while (b.clk_cycles < limit) {
    if (count_reads(env.train.ctrl, opcode) >= after) return true;
    b.run_clk(16);
  }
  env.fail("never reached %zu reads of opcode %d", after, opcode);
  return false;
}

void stall_grants(FaultEnv &env, uint64_t cycles) {
  CtrlModel &ctrl = env.train.ctrl;
  double saved = ctrl.cfg.gnt_prob;
  ctrl.cfg.gnt_prob = 0.0;
  env.bench.run_clk(cycles);
  ctrl.cfg.gnt_prob = saved;
}

// every lane passes every training stage of the last boot
void expect_trained(FaultEnv &env, unsigned lanes, const char *when) {
  for (int l = 0; l < dram::kLanes; l++) {
    if (!(lanes >> l & 1u)) continue;
    const train_ref::LaneResult &r = env.train.seen[l];
    if (!r.wl_ok || !r.rd_ok || !r.wr_ok)
      env.fail("%s: lane %d OK bits %d%d%d", when, l, r.wl_ok, r.rd_ok,
               r.wr_ok);
  }
}

}  // namespace

// A controller that stops granting for three port budgets, in leveling, in
// the read eye and in a maintenance window
PMR_TEST(wdog_gnt) {
  FaultEnv env(args.seed);
  Bench &b = env.bench;
  env.train.dram.randomize(20, 36, 20, 36);
  uint64_t stall = 3ull * env.wdog[PMR_WDOG_PORT];
  // the stalls run before the STATUS polls, which then start in the read eye
  env.train.states_seen = false;
  b.power_on();
  env.configure();
  env.train.start_boot();
  clear_status(env);
  if (run_to_reads(env, ctrl::kWlPulse, 100)) stall_grants(env, stall);
  if (run_to_reads(env, ctrl::kMprRead, 100)) stall_grants(env, stall);
  env.train.check(env.train.wait_done());
  expect_watchdogs(env, PMR_WDOG_BIT(PMR_WDOG_PORT), "boot");
  expect_sticky_bits(env, PMR_STK_RETRY, PMR_STK_FALLBACK, "boot");
  expect_trained(env, 0xF, "boot");
  if (b.apb_read(PMR_PI_FALLBACK) != 0) env.fail("PI_FALLBACK set after boot");

  env.start_mission();
  clear_status(env);
  env.wait_windows(kSettleWindows);
  env.mark_isolation(0);
  b.run_until([&] { return env.windows.open(b); }, 4 * env.interval);
  uint64_t stalled = b.clk_cycles;
  stall_grants(env, stall);
  env.wait_windows(3);
  uint64_t expired = env.first_seen[bit_index(PMR_STK_WDOG)];
  env.report_latency("grant stall",
                     expired ? env.latency(stalled, expired) : kNotFlagged);
  expect_watchdogs(env, PMR_WDOG_BIT(PMR_WDOG_PORT), "mission");
  expect_sticky_bits(env, PMR_STK_RETRY,
                     PMR_STK_FALLBACK | PMR_STK_LANE_FAULT, "mission");
  for (int l = 0; l < dram::kLanes; l++)
    if (!PMR_LANE_TRACKED(env.last.lane_state, l))
      env.fail("lane %d not tracked after the stall", l);
  env.check_isolation("after the stall");
  return env.finish();
}

// Leveling and eye budgets too short for one run: each first run is
// aborted, the budget is put back, and the retry on every lane passes.
PMR_TEST(wdog_engines) {
  FaultEnv env(args.seed);
  Bench &b = env.bench;
  env.train.dram.randomize(20, 36, 20, 36);
  env.wdog[PMR_WDOG_WL] = 3000;
  env.wdog[PMR_WDOG_EYE] = 3000;
  env.train.states_seen = false;
  b.power_on();
  env.configure();
  env.train.start_boot();
  clear_status(env);
  const unsigned engines[2] = {PMR_WDOG_WL, PMR_WDOG_EYE};
  for (unsigned n : engines) {
    if (!b.run_until([&] { return b.apb_read(PMR_WDOG_STATUS) &
                                  PMR_WDOG_BIT(n); },
                     kBootTimeout)) {
      env.fail("watchdog %u never expired on a budget of 3,000 cycles", n);
      break;
    }
    b.apb_write(PMR_WDOG(n), PMR_WDOG_RESET(n));
  }
  env.train.check(env.train.wait_done());
  expect_watchdogs(env, PMR_WDOG_BIT(PMR_WDOG_WL) | PMR_WDOG_BIT(PMR_WDOG_EYE),
                   "engine budgets");
  expect_sticky_bits(env, PMR_STK_RETRY, PMR_STK_FALLBACK, "engine budgets");
  expect_trained(env, 0xF, "engine budgets");
  unsigned aborted = 0;
  std::vector<std::string> problems;
  train_ref::Prediction plan = train_ref::predict_from_log(
      env.train.cfg, env.train.tables, env.train.ctrl, problems);
  for (const train_ref::RunRecord &run : plan.runs) aborted += run.aborted;
  if (aborted < 2)
    env.fail("%u aborted runs in the log, expected one in leveling and one "
             "in the read eye",
             aborted);
  return env.finish();
}

// A DRAM that never returns the bursts of one lane: its leveling pulses in
// the boot, then every read of another lane in mission. Expired reads
// retire as fails, so no watchdog expires and the lanes fall back.
PMR_TEST(wdog_bursts) {
  FaultEnv env(args.seed);
  Bench &b = env.bench;
  CtrlModel &ctrl = env.train.ctrl;
  env.irq_en = PMR_STK_FALLBACK;
  env.train.dram.randomize(20, 36, 20, 36);
  int lane = int(b.rng() % dram::kLanes);
  unsigned pulses = 128 * (env.train.cfg.wl_votes +
                           env.retry.retry_max * env.retry.wl_votes_wide);
  for (unsigned n = 0; n < pulses; n++)
    ctrl.faults.push_back({FAULT_DROP, ctrl::kWlPulse, n, lane, 0});
  // the noise-free rule knows nothing of the lost bursts
  env.train.ideal_skip = 1u << lane;
  b.power_on();
  env.configure();
  env.train.start_boot();
  clear_status(env);
  env.train.check(env.train.wait_done());
  expect_watchdogs(env, 0, "boot");
  expect_sticky_bits(env,
                     PMR_STK_WL_FAIL | PMR_STK_PROTO | PMR_STK_RETRY |
                         PMR_STK_FALLBACK,
                     0, "boot");
  uint32_t pi_fallback = b.apb_read(PMR_PI_FALLBACK);
  uint32_t want = (1u << dram::pi_wdqs(lane)) | (1u << dram::pi_wdq(lane));
  if (pi_fallback != want)
    env.fail("PI_FALLBACK 0x%04x, expected 0x%04x", pi_fallback, want);
  if (b.apb_read(PMR_LANE_FALLBACK) != 1u << lane)
    env.fail("LANE_FALLBACK 0x%x, expected lane %d", b.apb_read(PMR_LANE_FALLBACK),
             lane);
  if (!b.top->irq) env.fail("irq low with FALLBACK enabled");
  int wdqs = dram::pi_wdqs(lane);
  if (env.working(wdqs) != env.train.cfg.start[wdqs])
    env.fail("write DQS of lane %d on index %d, last-good %d", lane,
             env.working(wdqs), env.train.cfg.start[wdqs]);
  expect_trained(env, 0xFu & ~(1u << lane), "boot");

  // every read of another lane lost from now on
  Mission m(env);
  m.ref.boot_fallback(1u << lane);
  env.start_mission();
  clear_status(env);
  m.attach();
  env.wait_windows(kSettleWindows);
  int target = other_lane(b, lane);
  unsigned base_pat = unsigned(count_reads(ctrl, ctrl::kPatRead));
  unsigned base_mpr = unsigned(count_reads(ctrl, ctrl::kMprRead));
  env.wait_between_windows();
  env.poll();
  uint64_t injected = b.clk_cycles;
  for (unsigned n = 0; n < 4000; n++) {
    ctrl.faults.push_back({FAULT_DROP, ctrl::kPatRead, base_pat + n, target, 0});
    ctrl.faults.push_back({FAULT_DROP, ctrl::kMprRead, base_mpr + n, target, 0});
  }
  env.mark_isolation((1u << lane) | (1u << target));
  if (!env.run_until(
          [&](const Poll &p) { return PMR_LANE_FAULTY(p.lane_state, target); },
          8 * env.interval))
    env.fail("lane %d with no bursts never marked faulty", target);
  env.report_latency("missing bursts",
                     env.latency(injected, env.last.cycle));
  expect_fallback(env, m, target, false);
  expect_watchdogs(env, 0, "mission");
  return env.finish();
}

// A tone that stops in the short window past the tone budget, one that
// stops in the sweep past the calibration budget, and one that stops for
// good, which is a lost tone and not retried.
PMR_TEST(wdog_tone) {
  FaultEnv env(args.seed);
  Bench &b = env.bench;
  PiBank &bank = env.train.bank;
  env.train.dram.randomize(20, 36, 20, 36);
  // a short window takes about 68,000 cycles of clk at this tone
  env.lost_limit = 0xFFFF;
  env.wdog[PMR_WDOG_TONE] = 72000;
  env.wdog[PMR_WDOG_CAL] = 45000;

  for (int run = 0; run < 3; run++) {
    const char *names[3] = {"short window", "sweep", "lost tone"};
    if (run == 2) env.lost_limit = PMR_LOST_LIMIT_RESET;
    b.info("run %d: tone stops in the %s", run, names[run]);
    b.power_on();
    env.configure();
    env.train.start_boot();
    clear_status(env);
    uint32_t stop_state = run == 0 ? PMR_BOOT_TONE : PMR_BOOT_CAL;
    if (!b.run_until([&] { return PMR_STATUS_STATE(b.apb_read(PMR_STATUS)) ==
                                  stop_state; },
                     200000))
      env.fail("run %d: boot never reached state %u", run, stop_state);
    b.run_clk(run == 0 ? 2000 : 3000);
    bank.set_tone_running(false);
    b.run_clk(run == 0 ? 20000 : run == 1 ? 45000 : 2000);
    bank.set_tone_running(true);
    env.train.check(env.train.wait_done());

    uint32_t valid = b.apb_read(PMR_TABLE_VALID);
    if (run < 2) {
      expect_watchdogs(env, PMR_WDOG_BIT(run == 0 ? PMR_WDOG_TONE
                                                  : PMR_WDOG_CAL),
                       names[run]);
      expect_sticky_bits(env, PMR_STK_RETRY,
                         PMR_STK_TONE_LOST | PMR_STK_FALLBACK, names[run]);
      if (valid != PMR_PI_MASK)
        env.fail("%s: TABLE_VALID 0x%04x after the retry", names[run], valid);
      if (!(b.apb_read(PMR_STATUS) & PMR_STATUS_TONE_OK))
        env.fail("%s: STATUS.TONE_OK clear", names[run]);
    } else {
      expect_watchdogs(env, 0, names[run]);
      expect_sticky_bits(env, PMR_STK_TONE_LOST,
                         PMR_STK_RETRY | PMR_STK_FALLBACK, names[run]);
      if (valid != 0)
        env.fail("lost tone: TABLE_VALID 0x%04x", valid);
    }
    expect_trained(env, 0xF, names[run]);
  }
  return env.finish();
}

// TRACKER WATCHDOG
namespace {

// edge at which a window ended, 0 while it is open
uint64_t window_end(const WindowRecord &w) {
  if (w.req_fall) return w.req_fall;
  if (w.early || w.cut) return w.ack_fall;
  return 0;
}

// center-check pattern of a tracking window, -1 when it took no PAT_WRITE
int center_pattern(const CtrlModel &ctrl, const WindowRecord &w) {
  uint64_t end = window_end(w);
  for (const CmdRecord &cmd : ctrl.cmds)
    if (cmd.cycle >= w.ack_rise && cmd.cycle <= end &&
        (cmd.cmd & 0xF) == ctrl::kPatWrite)
      return cmd.cmd >> 4;
  return -1;
}

void read_work(FaultEnv &env, uint32_t *work) {
  for (int pi = 0; pi < PiBank::kPiNum; pi++)
    work[pi] = env.bench.apb_read(PMR_WORK(pi));
}

// Grants the next window under a tracker budget and returns its index in the
// controller log once it has ended, or -1 when none ended in time.
long window_under_budget(FaultEnv &env, uint32_t budget) {
  Bench &b = env.bench;
  const CtrlModel &ctrl = env.train.ctrl;
  b.apb_write(PMR_WDOG(PMR_WDOG_WIN), budget);
  size_t index = ctrl.windows.size();
  if (!b.run_until([&] { return ctrl.windows.size() > index &&
                                window_end(ctrl.windows[index]) != 0; },
                   4 * env.interval)) {
    env.fail("no window ended under a tracker budget of %u", budget);
    return -1;
  }
  return long(index);
}

// The expiry comes at edge g + budget, with g the first edge of the grant,
// and sets WDOG_STATUS and STICKY.WDOG, so irq with only WDOG enabled, at the
// next edge. From edge g + budget + 3 the tracker takes no command and
// makes no save.
void check_early_expiry(FaultEnv &env, uint32_t budget) {
  Bench &b = env.bench;
  const CtrlModel &ctrl = env.train.ctrl;
  uint32_t work_before[PiBank::kPiNum];
  read_work(env, work_before);
  b.apb_write(PMR_IRQ_EN, PMR_STK_WDOG);
  uint64_t set_at = b.clk_cycles;
  long index = window_under_budget(env, budget);
  if (index < 0) return;
  const WindowRecord w = ctrl.windows[size_t(index)];
  uint64_t expiry = w.ack_rise + budget;
  uint64_t quiet = expiry + 3;
  uint64_t end = window_end(w);
  b.info("window granted at edge %llu, budget %u: expiry due at %llu, "
         "window ended at %llu",
         (unsigned long long)w.ack_rise, budget, (unsigned long long)expiry,
         (unsigned long long)end);
  if (end <= expiry) {
    env.fail("window ended at edge %llu, before the expiry at %llu",
             (unsigned long long)end, (unsigned long long)expiry);
    return;
  }

  // status edge
  uint64_t rise = env.irq.first_after(set_at);
  if (rise != expiry + 1)
    env.fail("irq (WDOG) rose at edge %llu, expected %llu, the edge after "
             "the expiry",
             (unsigned long long)rise, (unsigned long long)(expiry + 1));

  // commands
  unsigned late = 0;
  for (const CmdRecord &cmd : ctrl.cmds) {
    if (cmd.cycle < quiet || cmd.cycle > end) continue;
    if (late++ < 4)
      env.fail("command 0x%02x taken at edge %llu, after the tracker acted on "
               "the expiry at %llu",
               cmd.cmd, (unsigned long long)cmd.cycle,
               (unsigned long long)quiet);
  }
  if (late > 4) env.fail("%u more commands taken after the expiry", late - 4);

  // Saves come four edges or more after the center-check read retired, so
  // WORK can only have changed in this window by a save at quiet or later
  // when that read retired at quiet - 5 or later.
  uint64_t retired = 0;
  bool center_read = false;
  for (const ReadRecord &r : ctrl.reads) {
    if (r.opcode != ctrl::kPatRead || r.taken < w.ack_rise || r.taken > end)
      continue;
    center_read = true;
    for (int l = 0; l < dram::kLanes; l++)
      retired = std::max(retired, r.retired[l] ? r.retired_at[l] : end);
    break;
  }
  if (center_read && retired + 4 < quiet) {
    env.fail("center-check read retired at edge %llu, so a save before edge "
             "%llu is allowed and WORK cannot show a late one",
             (unsigned long long)retired, (unsigned long long)quiet);
    return;
  }
  uint32_t work_after[PiBank::kPiNum];
  read_work(env, work_after);
  for (int pi = 0; pi < PiBank::kPiNum; pi++)
    if (work_after[pi] != work_before[pi])
      env.fail("WORK%d 0x%08x after the aborted window, 0x%08x before it", pi,
               work_after[pi], work_before[pi]);
}

// An expiry on the edge at which maint_req falls is only reported: no retry,
// and the window counts, so the next center check uses the next pattern.
// The budget is the length of the window before, which the controller
// settings below make repeat. A window of another length is tried again.
void check_expiry_on_fall(FaultEnv &env) {
  Bench &b = env.bench;
  CtrlModel &ctrl = env.train.ctrl;
  // The eyes stop while the lanes are still off their marks, so the
  // isolation marks are taken again once tracking has come to rest.
  for (int l = 0; l < dram::kLanes; l++) env.drift.rate[l] = 0.0;
  env.end_isolation();
  ctrl.cfg.gnt_prob = 1.0;
  ctrl.cfg.stall_prob = 0.0;
  ctrl.cfg.lat_fixed = true;
  ctrl.cfg.lat_value = (ctrl.cfg.lat_min + ctrl.cfg.lat_max) / 2;
  b.apb_write(PMR_TRK_CFG, env.trk_cfg & ~PMR_TRK_EDGE_SET_MASK);
  env.wait_windows(3);
  env.wait_between_windows();
  env.mark_isolation(0);

  const int kAttempts = 6;
  for (int attempt = 0; attempt < kAttempts; attempt++) {
    env.wait_between_windows();
    env.poll();
    const WindowRecord &last = ctrl.windows.back();
    if (last.early || !last.req_fall) {
      env.fail("window before the budget did not end with a fall");
      return;
    }
    uint32_t budget = uint32_t(last.req_fall - last.ack_rise);
    clear_status(env);
    b.apb_write(PMR_IRQ_EN, PMR_STK_WDOG);
    uint64_t set_at = b.clk_cycles;
    long index = window_under_budget(env, budget);
    b.apb_write(PMR_WDOG(PMR_WDOG_WIN), env.wdog[PMR_WDOG_WIN]);
    if (index < 0) return;
    const WindowRecord w = ctrl.windows[size_t(index)];
    if (w.early || w.req_fall != w.ack_rise + budget) {
      b.info("attempt %d: budget %u, window granted at %llu ended at %llu; "
             "trying again",
             attempt, budget, (unsigned long long)w.ack_rise,
             (unsigned long long)window_end(w));
      env.wait_windows(3);
      continue;
    }
    b.info("attempt %d: budget %u, expiry on the fall of maint_req at edge "
           "%llu",
           attempt, budget, (unsigned long long)w.req_fall);

    uint64_t rise = env.irq.first_after(set_at);
    if (rise != w.req_fall + 1)
      env.fail("irq (WDOG) rose at edge %llu, expected %llu",
               (unsigned long long)rise, (unsigned long long)(w.req_fall + 1));
    env.wait_windows(2);
    expect_watchdogs(env, PMR_WDOG_BIT(PMR_WDOG_WIN), "expiry on the fall");
    expect_sticky_bits(env, 0,
                       PMR_STK_RETRY | PMR_STK_WIN_DROP | PMR_STK_FALLBACK |
                           PMR_STK_LANE_FAULT,
                       "expiry on the fall");
    int pattern = center_pattern(ctrl, w);
    int next = size_t(index) + 1 < ctrl.windows.size()
                   ? center_pattern(ctrl, ctrl.windows[size_t(index) + 1])
                   : -1;
    if (pattern < 0 || next != (pattern + 1) % 4)
      env.fail("center pattern %d in the window of the expiry and %d in the "
               "next, expected the next to count on",
               pattern, next);
    return;
  }
  env.fail("no window in %d ended on the edge of its tracker budget",
           kAttempts);
}

}  // namespace

// maint_ack withheld for five intervals, then a tracker budget too short
// for one window, then one that runs out on the fall of maint_req
PMR_TEST(wdog_maint_ack) {
  FaultEnv env(args.seed);
  Bench &b = env.bench;
  Mission m(env);
  m.start(0xF);
  clear_status(env);
  env.mark_isolation(0);

  env.wait_between_windows();
  env.poll();
  uint32_t before = PMR_TRK_WINDOWS(b.apb_read(PMR_TRK_STATUS));
  env.windows.withhold(true);
  uint64_t held = b.clk_cycles;
  bool asked = false;
  unsigned drops = 0;
  for (uint64_t n = 0; n < 5ull * env.interval; n++) {
    b.run_clk(1);
    if (b.top->maint_req) asked = true;
    if (asked && !b.top->maint_req) drops++;
  }
  if (!asked) env.fail("no window requested in five intervals");
  if (drops) env.fail("maint_req fell %u times without maint_ack", drops);
  for (int pi = 0; pi < PiBank::kPiNum; pi++)
    if (unsigned n = env.codes.moves(pi, held, b.clk_cycles))
      env.fail("pi %d moved %u times with no window open", pi, n);
  uint32_t during = PMR_TRK_WINDOWS(b.apb_read(PMR_TRK_STATUS));
  if (during != before)
    env.fail("TRK_STATUS.WINDOWS went from %u to %u with no window", before,
             during);
  env.windows.withhold(false);
  env.wait_windows(kCenterWindows);
  expect_watchdogs(env, 0, "withheld maint_ack");
  env.check_isolation("after the withheld windows");

  // one window under a budget it cannot meet
  env.wait_between_windows();
  env.poll();
  clear_status(env);
  uint64_t budget_set = b.clk_cycles;
  check_early_expiry(env, 16);
  b.apb_write(PMR_IRQ_EN, env.irq_en);
  if (b.apb_read(PMR_WDOG_STATUS) != PMR_WDOG_BIT(PMR_WDOG_WIN)) {
    env.fail("tracker watchdog did not expire on a budget of 16 cycles");
    env.report_latency("tracker budget", kNotFlagged);
  } else {
    env.report_latency("tracker budget",
                       env.latency(budget_set, b.clk_cycles));
  }
  b.apb_write(PMR_WDOG(PMR_WDOG_WIN), env.wdog[PMR_WDOG_WIN]);
  env.wait_between_windows();
  for (int l = 0; l < dram::kLanes; l++)
    for (int k = 1; k < 3; k++) {
      int pi = lane_pi(l, k);
      uint32_t code = b.apb_read(PMR_CODE(pi));
      if (int(PMR_CODE_INDEX(code)) != env.working(pi))
        env.fail("pi %d not back on its working code after the abort", pi);
    }
  env.wait_windows(3);
  expect_watchdogs(env, PMR_WDOG_BIT(PMR_WDOG_WIN), "tracker budget");
  expect_sticky_bits(env, PMR_STK_RETRY,
                     PMR_STK_FALLBACK | PMR_STK_LANE_FAULT, "tracker budget");
  env.check_isolation("after the tracker abort");

  // a budget that runs out on the fall of maint_req
  check_expiry_on_fall(env);
  b.apb_write(PMR_IRQ_EN, env.irq_en);
  env.check_isolation("after the expiry on the fall");
  return env.finish();
}

// The START walk of CK/CA runs past the stepper budget and stops where it
// is. Training then runs against CK/CA where it stopped.
PMR_TEST(wdog_step) {
  FaultEnv env(args.seed);
  Bench &b = env.bench;
  env.train.dram.randomize(20, 36, 20, 36);
  const int target = 60;
  env.train.cfg.start[dram::kPiCkca] = target;
  env.wdog[PMR_WDOG_STEP] = 200;
  b.power_on();
  env.configure();
  b.apb_write(PMR_SETTLE, 8);
  env.train.start_boot();
  clear_status(env);
  if (!b.run_until([&] { return PMR_STATUS_STATE(b.apb_read(PMR_STATUS)) ==
                                PMR_BOOT_WL; },
                   kBootTimeout))
    env.fail("boot never reached WL");
  b.apb_write(PMR_WDOG(PMR_WDOG_STEP), PMR_WDOG_RESET(PMR_WDOG_STEP));
  if (!b.run_until([&] { return PMR_STATUS_STATE(b.apb_read(PMR_STATUS)) ==
                                PMR_BOOT_DONE; },
                   kBootTimeout))
    env.fail("boot never reached DONE");

  expect_watchdogs(env, PMR_WDOG_BIT(PMR_WDOG_STEP), "START walk");
  uint32_t code = b.apb_read(PMR_CODE(dram::kPiCkca));
  int raw = int(PMR_CODE_RAW(code));
  b.info("CK/CA stopped on raw code %d (CODE 0x%08x WORK 0x%08x)", raw, code,
         b.apb_read(PMR_WORK(dram::kPiCkca)));
  if (raw <= 0 || raw >= target)
    env.fail("CK/CA on raw code %d, expected a code on the walk to %d", raw,
             target);
  if (env.train.bank.taken_code(dram::kPiCkca) != raw)
    env.fail("CK/CA interpolator on %d, CODE shows %d",
             env.train.bank.taken_code(dram::kPiCkca), raw);
  if (code & PMR_CODE_BUSY) env.fail("CK/CA still busy in DONE");
  for (int l = 0; l < dram::kLanes; l++) {
    uint32_t wr = b.apb_read(PMR_LANE_WR(l));
    if ((wr & (PMR_LANE_WL_OK | PMR_LANE_RD_OK | PMR_LANE_WR_OK)) !=
        (PMR_LANE_WL_OK | PMR_LANE_RD_OK | PMR_LANE_WR_OK))
      env.fail("lane %d LANE_WR 0x%08x after the cut walk", l, wr);
  }
  return env.finish();
}

namespace {

const unsigned kBlindToneCycles = 768;
const uint64_t kSlowCalCycles = 12000000;  // two sweeps of 2^14 and 2^15
const double kLongCountSlack = 2.0;

// TONE_LONG of the last attempt is the clk count over 128 times its sample
// count, which shows the sample count that the attempt used
void expect_long_count(FaultEnv &env, int sample_log2, const char *when) {
  Bench &b = env.bench;
  double ideal = std::ldexp(b.cfg.clk_mhz / b.cfg.tone_mhz, sample_log2 + 7);
  uint32_t count = b.apb_read(PMR_TONE_LONG);
  b.info("%s: TONE_LONG %u, %.1f at %u samples", when, count, ideal,
         1u << sample_log2);
  if (std::fabs(double(count) - ideal) > kLongCountSlack)
    env.fail("%s: TONE_LONG %u, expected %.1f from %u samples per code", when,
             count, ideal, 1u << sample_log2);
}

// polls STATUS sparsely, for boots longer than the training wait allows
bool wait_state_from(FaultEnv &env, uint32_t state, uint64_t max_cycles) {
  Bench &b = env.bench;
  uint64_t limit = b.clk_cycles + max_cycles;
  while (b.clk_cycles < limit) {
    uint32_t now = PMR_STATUS_STATE(b.apb_read(PMR_STATUS));
    if (now >= state && now != kBootRecheck) return true;
    b.run_clk(1000);
  }
  return false;
}

}  // namespace

// The first attempt fails and the widened one passes: a leveling edge and a
// read eye outside a partial sweep, tables that fail their gap check at 32
// samples and pass at 64, and a table that fails at 16,384 samples and
// passes at 32,768.
PMR_TEST(retry_widened) {
  FaultEnv env(args.seed);
  Bench &b = env.bench;
  DramModel &dram = env.train.dram;
  train_ref::TrainConfig &cfg = env.train.cfg;
  int first = env.partial_sweep(48);
  int edge_lane = int(b.rng() % dram::kLanes);
  int eye_lane = other_lane(b, edge_lane);
  for (int l = 0; l < dram::kLanes; l++)
    env.place_eyes(l, first, l == edge_lane ? 16.5 : 36.5, l == eye_lane ? 88.5 : 24.5);
  b.info("sweep %d+48: lane %d edge at %d, lane %d read eye at %d", first,
         edge_lane, (first + 113) % 128, eye_lane, (first + 88) % 128);
  b.power_on();
  env.configure();
  env.train.start_boot();
  clear_status(env);
  env.train.check(env.train.wait_done());
  expect_sticky_bits(env, PMR_STK_RETRY, PMR_STK_FALLBACK, "partial sweep");
  expect_watchdogs(env, 0, "partial sweep");
  expect_trained(env, 0xF, "partial sweep");

  // tables at 32 samples
  env.train.sample_log2 = 5;
  cfg.sweep.first = 0;
  cfg.sweep.count = 128;
  dram.randomize(20, 36, 20, 36);
  b.power_on();
  env.configure();
  env.train.start_boot();
  clear_status(env);
  env.train.check(env.train.wait_done());
  uint32_t valid = b.apb_read(PMR_TABLE_VALID);
  uint32_t gap = b.apb_read(PMR_FAIL_GAP);
  if (valid != PMR_PI_MASK || gap != 0)
    env.fail("tables at twice the samples: TABLE_VALID 0x%04x FAIL_GAP "
             "0x%04x",
             valid, gap);
  expect_sticky_bits(env, PMR_STK_RETRY | PMR_STK_TABLE_FAIL,
                     PMR_STK_FALLBACK, "tables");
  if (b.apb_read(PMR_PI_FALLBACK) != 0) env.fail("PI_FALLBACK set");
  expect_long_count(env, 6, "tables at 64 samples");

  // A blind phase detector biases the counts near both folds by the blind
  // share of the count, which opens a gap of about 1,960 units at 16,384
  // samples and 1,240 at 32,768, against the limit of 1,536.
  int blind = int(b.rng() % PiBank::kPiNum);
  env.train.bank.make_near_ideal(blind);
  env.train.bank.pd_blind_cycles[blind] = kBlindToneCycles;
  env.train.sample_log2 = 14;
  env.retry.retry_max = 1;
  b.info("pi %d blind for %u tone cycles after each update", blind,
         kBlindToneCycles);
  b.power_on();
  env.configure();
  env.train.start_boot();
  clear_status(env);
  if (!wait_state_from(env, PMR_BOOT_START, kSlowCalCycles))
    env.fail("calibration at 16,384 samples and its retry did not end");
  env.train.check(env.train.wait_done());
  valid = b.apb_read(PMR_TABLE_VALID);
  uint32_t failed = b.apb_read(PMR_FAIL_MONO) | b.apb_read(PMR_FAIL_GAP) |
                    b.apb_read(PMR_FAIL_SPAN);
  if (valid != PMR_PI_MASK || failed != 0)
    env.fail("table of pi %d at 32,768 samples: TABLE_VALID 0x%04x, failed "
             "checks 0x%04x",
             blind, valid, failed);
  expect_sticky_bits(env, PMR_STK_RETRY | PMR_STK_TABLE_FAIL,
                     PMR_STK_FALLBACK, "tables at 16,384 samples");
  uint32_t pi_fallback = b.apb_read(PMR_PI_FALLBACK);
  if (pi_fallback != 0)
    env.fail("tables at 16,384 samples: PI_FALLBACK 0x%04x", pi_fallback);
  expect_long_count(env, 15, "retry of a table at 16,384 samples");
  return env.finish();
}

// Every attempt fails: a stuck sampler bit fails both eyes of one lane in
// the boot, and an interpolator whose curve spans 125 steps fails its table
// at every sample count. The other lanes then track on.
PMR_TEST(fallback) {
  FaultEnv env(args.seed);
  Bench &b = env.bench;
  env.irq_en = PMR_STK_FALLBACK;
  env.train.dram.randomize(20, 36, 20, 36);
  int lane = int(b.rng() % dram::kLanes);
  LaneFault f = random_stuck(b, lane, int(b.rng() & 1));
  apply(env, f);
  int short_pi = int(b.rng() % PiBank::kPiNum);
  std::vector<double> curve(128);
  for (int c = 0; c < 128; c++) curve[c] = c * 125.0 / 128.0;
  env.train.bank.set_phase_table(short_pi, curve);
  for (int pi = 0; pi < PiBank::kPiNum; pi++)
    env.train.cfg.start[pi] = int(b.rng() % 128);
  b.info("pi %d spans 125 steps", short_pi);

  b.power_on();
  env.configure();
  env.train.start_boot();
  clear_status(env);
  env.train.check(env.train.wait_done());
  expect_sticky_bits(env,
                     PMR_STK_RETRY | PMR_STK_FALLBACK | PMR_STK_EYE_FAIL |
                         PMR_STK_TABLE_FAIL,
                     0, "boot");
  if (!b.top->irq) env.fail("irq low with FALLBACK enabled");
  uint32_t want_pi = (1u << dram::pi_rdqs(lane)) | (1u << dram::pi_wdq(lane)) |
                     (1u << short_pi);
  uint32_t pi_fallback = b.apb_read(PMR_PI_FALLBACK);
  if (pi_fallback != want_pi)
    env.fail("PI_FALLBACK 0x%04x, expected 0x%04x", pi_fallback, want_pi);
  if (b.apb_read(PMR_LANE_FALLBACK) != 1u << lane)
    env.fail("LANE_FALLBACK 0x%x, expected lane %d",
             b.apb_read(PMR_LANE_FALLBACK), lane);
  uint32_t valid = b.apb_read(PMR_TABLE_VALID);
  if (valid != (PMR_PI_MASK & ~(1u << short_pi)))
    env.fail("TABLE_VALID 0x%04x, pi %d alone should fail", valid, short_pi);
  if (!(b.apb_read(PMR_FAIL_SPAN) >> short_pi & 1u))
    env.fail("FAIL_SPAN of pi %d clear", short_pi);
  // CK/CA is moved by START alone
  uint32_t ck = b.apb_read(PMR_CODE(dram::kPiCkca));
  int ck_start = env.train.cfg.start[dram::kPiCkca];
  if (short_pi == dram::kPiCkca && int(PMR_CODE_RAW(ck)) != ck_start)
    env.fail("CK/CA on raw code %d, start code %d as a raw code",
             PMR_CODE_RAW(ck), ck_start);

  // read DQS falls back to its start code, write DQ to its leveled code
  int rdqs = dram::pi_rdqs(lane);
  int wdq = dram::pi_wdq(lane);
  int leveled = (env.train.seen[lane].edge + 32) % 128;
  if (!env.train.seen[lane].wl_ok) env.fail("lane %d failed leveling", lane);
  if (env.working(rdqs) != env.train.cfg.start[rdqs])
    env.fail("pi %d on index %d, last-good %d", rdqs, env.working(rdqs),
             env.train.cfg.start[rdqs]);
  if (env.working(wdq) != leveled)
    env.fail("pi %d on index %d, last-good %d", wdq, env.working(wdq),
             leveled);
  env.check_parked(lane, "boot");
  unsigned others = 0xFu & ~(1u << lane);
  expect_trained(env, others, "boot");

  // the other lanes track on, the fallen-back lane stays where it is
  env.start_mission();
  for (int l = 0; l < dram::kLanes; l++)
    if (others >> l & 1u) env.drift.rate[l] = kDriftStepsPerCycle;
  env.mark_isolation(~others & 0xFu);
  uint64_t parked = b.clk_cycles;
  env.wait_windows(kLatchWindows);
  for (int k = 0; k < 3; k++)
    if (unsigned n = env.codes.moves(lane_pi(lane, k), parked, b.clk_cycles))
      env.fail("pi %d of the fallen-back lane moved %u times",
               lane_pi(lane, k), n);
  Poll p = env.poll();
  if (PMR_LANE_TRACKED(p.lane_state, lane) ||
      PMR_LANE_RETRAINING(p.lane_state, lane))
    env.fail("fallen-back lane %d: LANE_STATE 0x%04x", lane, p.lane_state);
  env.check_isolation("with one lane fallen back");
  return env.finish();
}

namespace {

// The open window holds a slice start (MPR_EXIT then WL_EXIT) and the last
// command taken is an MPR command of the read eye (mpr) or a pattern
// command of the write eye.
bool slice_point(const CtrlModel &ctrl, uint64_t window_start, bool mpr) {
  const std::vector<CmdRecord> &cmds = ctrl.cmds;
  if (cmds.empty() || cmds.back().cycle < window_start) return false;
  int last = cmds.back().cmd & 0xF;
  bool entered = false;
  for (size_t i = cmds.size() - 1; i > 0; i--) {
    if (cmds[i - 1].cycle < window_start) break;
    int op = cmds[i].cmd & 0xF;
    entered |= op == ctrl::kMprEnter;
    if ((cmds[i - 1].cmd & 0xF) != ctrl::kMprExit || op != ctrl::kWlExit)
      continue;
    if (mpr)
      return entered && (last == ctrl::kMprEnter || last == ctrl::kMprRead);
    return !entered && (last == ctrl::kPatWrite || last == ctrl::kPatRead);
  }
  return false;
}

}  // namespace

// rst_n alone in a retrain slice outside its MPR part, inside it, and in a
// fallback walk of the boot, each followed by an APB access in the first
// cycle after the reset and a boot that must pass
PMR_TEST(fault_resets) {
  FaultEnv env(args.seed);
  Bench &b = env.bench;
  CtrlModel &ctrl = env.train.ctrl;
  Mission m(env);
  m.start(0);
  for (int run = 0; run < 3; run++) {
    const char *names[3] = {"retrain", "MPR part of a retrain",
                            "fallback walk"};
    int lane = int(b.rng() % dram::kLanes);
    LaneFault f = random_stuck(b, lane, int(b.rng() & 1));
    b.info("run %d: rst_n in a %s", run, names[run]);
    if (run < 2) {
      if (!m.detect(f, "stuck bit")) break;
      remove(env, f);
      // The cut comes inside a slice of the open window, which starts at
      // its MPR_EXIT and WL_EXIT pair. Outside MPR it falls on a pattern
      // command of the write eye, so that the tracker's own center check
      // is never taken for a slice.
      bool cut = b.run_until(
          [&] {
            if (!env.windows.open(b) || env.windows.starts.empty())
              return false;
            return slice_point(ctrl, env.windows.starts.back(), run == 1);
          },
          uint64_t(m.recovery_windows()) * 3 * env.interval);
      if (!cut) env.fail("run %d: no %s seen", run, names[run]);
    } else {
      // leveling fails on the lane, so its write interpolators walk back
      env.train.dram.lane[lane].feedback_stuck = 0;
      for (int pi = 0; pi < PiBank::kPiNum; pi++)
        env.train.cfg.start[pi] = int(b.rng() % 128);
      env.trk_cfg &= ~PMR_TRK_TRACK_EN;
      env.configure();
      env.train.start_boot();
      bool walking = b.run_until(
          [&] {
            return PMR_RECOV_STATE(b.apb_read(PMR_RECOV_STATUS)) ==
                   kRecovFallback;
          },
          kBootTimeout);
      if (!walking) env.fail("run %d: no fallback walk seen", run);
      b.run_clk(b.rng() % 8);
      env.train.dram.lane[lane].feedback_stuck = -1;
    }

    b.set_rst_n(false);
    b.run_clk(3);
    b.set_rst_n(true);
    bool slverr = false;
    uint32_t id = b.apb_read(PMR_ID, &slverr);
    if (id != PMR_ID_VALUE || slverr)
      env.fail("run %d: ID read 0x%08x (slverr %d) after rst_n", run, id,
               slverr);
    // setup ends at edge 1, so pready is low at edges 2 and 3 and high at 4
    if (b.apb_cycles != 3)
      env.fail("run %d: ID read in the first cycle after rst_n took %u "
               "access cycles, expected 3",
               run, b.apb_cycles);
    uint32_t status = b.apb_read(PMR_STATUS);
    if (PMR_STATUS_STATE(status) != PMR_BOOT_IDLE || b.top->init_done)
      env.fail("run %d: STATUS 0x%08x after rst_n", run, status);

    // a clean boot from where the interpolators were left
    env.windows.withhold(false);
    env.trk_cfg |= PMR_TRK_TRACK_EN;
    env.configure();
    env.train.start_boot();
    env.train.check(env.train.wait_done());
    expect_trained(env, 0xF, names[run]);
    expect_sticky_bits(env, 0, PMR_STK_FALLBACK, names[run]);
    m.ref = recov_ref::Supervisor(env.retry);
    env.start_mission();
    env.wait_windows(kSettleWindows);
  }
  return env.finish();
}


