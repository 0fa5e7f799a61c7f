#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "../../sw/pmr_regs.h"
#include "../models/ctrl_model.h"
#include "Vpmr_top.h"
#include "bench.h"
#include "drop_bench.h"
#include "mission_env.h"

using namespace drop_bench;

namespace {

const unsigned kRetryMax = PMR_RETRY_CFG_RESET & PMR_RETRY_MAX_MASK;
const unsigned kEyeBudget = 150;   // every mission slice outlasts it
const unsigned kPortBudget = 200;  // far above any grant or read latency
const unsigned kHoldPast = 60;     // a held grant comes this long after the expiry
const unsigned kExitWait = 12;     // edges an exit waits before a drop
const unsigned kAfterWindows = 6;
const uint64_t kRunWindows = 400;

int opcode(uint8_t cmd) { return cmd & 0xF; }

const char *mode_text(dram::Mode mode) {
  return mode == dram::MODE_MPR ? "MPR mode" : mode == dram::MODE_WL ? "leveling mode" : "no mode";
}

// commands of the tracker's part of a window at the probe span of every
// tracked lane, SPAN or RETRY_CFG.SPAN
unsigned tracker_commands(const track_ref::Settings &s, bool write, bool widened) {
  unsigned points = 2u * unsigned(s.span_used(widened));
  return 2 + (write ? 2 * points * unsigned(s.write_reads_used()) : points * unsigned(s.reads_used()));
}

// READ-EYE SLOT AT THE PORTS
// Follows the open window as the ports show it. Hooks run at every new
// MPR_READ request after the window's MPR_ENTER and at the first MPR_EXIT
// request while that MPR mode is open. Grants can be held from a hook.
class SlotFollow : public Agent {
 public:
  SlotFollow(CtrlModel &ctrl, DramModel &dram)
      : ctrl(ctrl), dram(dram), seen_windows(ctrl.windows.size()), cursor(ctrl.cmds.size()) {
    if (seen_windows) window = seen_windows - 1;
  }

  std::function<void(Bench &, unsigned)> on_read;  // number of the read in the window
  std::function<void(Bench &)> on_exit;
  size_t window = 0;     // index of the open grant in the controller's log
  bool entered = false;  // MPR_ENTER taken in this window
  uint64_t exit_at = 0;  // request of the exit that closes it

  // no grant at all for the given cycles
  void hold_grants(Bench &b, unsigned cycles) {
    saved_prob = ctrl.cfg.gnt_prob;
    ctrl.cfg.gnt_prob = 0.0;
    release_at = b.clk_cycles + cycles;
  }
  // the next exit waits the given cycles, in this window only
  void hold_exit(unsigned cycles) { ctrl.cfg.exit_hold = cycles; }

  void clk_after_edge(Bench &b) override {
    Vpmr_top *top = b.top;
    if (release_at && b.clk_cycles >= release_at) {
      ctrl.cfg.gnt_prob = saved_prob;
      release_at = 0;
    }
    if (ctrl.windows.size() != seen_windows) {
      seen_windows = ctrl.windows.size();
      window = seen_windows - 1;
      entered = false;
      reads = 0;
      exit_at = 0;
      ctrl.cfg.exit_hold = 0;
    }
    for (; cursor < ctrl.cmds.size(); cursor++) {
      int op = opcode(ctrl.cmds[cursor].cmd);
      if (op == ctrl::kMprEnter) entered = true;
      if (op == ctrl::kMprExit && exit_at) ctrl.cfg.exit_hold = 0;
    }

    bool taken = last_req && top->trn_gnt;
    bool fresh = top->trn_req && (!last_req || taken || top->trn_cmd != last_cmd);
    last_req = top->trn_req;
    last_cmd = top->trn_cmd;
    if (!fresh || !entered) return;
    int op = opcode(top->trn_cmd);
    if (op == ctrl::kMprRead) {
      reads++;
      if (on_read) on_read(b, reads);
    } else if (op == ctrl::kMprExit && !exit_at && dram.mode == dram::MODE_MPR) {
      exit_at = b.clk_cycles;
      if (on_exit) on_exit(b);
    }
  }

 private:
  CtrlModel &ctrl;
  DramModel &dram;
  size_t seen_windows = 0;
  size_t cursor = 0;
  unsigned reads = 0;
  bool last_req = false;
  uint8_t last_cmd = 0;
  uint64_t release_at = 0;
  double saved_prob = 0.0;
};

// WINDOW CHECKS
// Every mission window of the controller's log, once it has closed. The
// DRAM mode is replayed from the commands taken. A window that ends at the
// fall of maint_req must leave no mode open, and a read-eye slice must end
// its window with its MPR_READs and exactly one MPR_EXIT.
struct WindowSummary {
  size_t index = 0;
  bool early = false;
  int enter = -1;  // last MPR_ENTER, indices into the command log
  int exit = -1;   // the one MPR_EXIT after it
  unsigned reads = 0;
  unsigned own = 0;  // the tracker's part, ahead of the slot
  bool probes_written = false;
  size_t first = 0;  // its commands in the log, first and one past the last
  size_t end = 0;
  size_t commands() const { return end - first; }
};

class WindowCheck {
 public:
  explicit WindowCheck(DropBench &t) : t(t) {
    MissionEnv &env = t.env;
    next = env.ctrl.windows.size();
    cursor = env.ctrl.cmds.size();
    mode = env.dram.mode;
    if (mode != dram::MODE_NONE)
      env.fail("the DRAM in %s before the retrain", mode_text(mode));
  }

  std::vector<WindowSummary> done;

  void run() {
    MissionEnv &env = t.env;
    const std::vector<WindowRecord> &windows = env.ctrl.windows;
    const std::vector<CmdRecord> &cmds = env.ctrl.cmds;
    while (next < windows.size()) {
      const WindowRecord &w = windows[next];
      uint64_t end = w.req_fall ? w.req_fall : w.ack_fall;
      if (!end) break;
      WindowSummary s;
      s.index = next;
      s.early = w.early;
      s.first = cursor;
      uint64_t enter_cycle = 0;
      for (; cursor < cmds.size() && cmds[cursor].cycle <= end; cursor++) {
        const CmdRecord &c = cmds[cursor];
        int op = opcode(c.cmd);
        if (!w.slot_start || c.cycle < w.slot_start) {
          s.own++;
          s.probes_written = s.probes_written || op == ctrl::kPrbWrite;
        }
        if (op == ctrl::kMprEnter) {
          mode = dram::MODE_MPR;
          s.enter = int(cursor);
          s.exit = -1;
          s.reads = 0;
          enter_cycle = c.cycle;
        } else if (op == ctrl::kWlEnter) {
          mode = dram::MODE_WL;
          enter_cycle = c.cycle;
        } else if (op == ctrl::kMprExit && mode == dram::MODE_MPR) {
          mode = dram::MODE_NONE;
        } else if (op == ctrl::kWlExit && mode == dram::MODE_WL) {
          mode = dram::MODE_NONE;
        }
        if (s.enter < 0 || int(cursor) == s.enter) continue;
        if (op == ctrl::kMprRead && s.exit < 0) {
          s.reads++;
        } else if (op == ctrl::kMprExit && s.exit < 0) {
          s.exit = int(cursor);
        } else {
          env.fail("window granted at %llu: command 0x%02x at cycle %llu after the MPR_ENTER at "
                   "%llu, %u MPR_READs and %s",
                   (unsigned long long)w.ack_rise, c.cmd, (unsigned long long)c.cycle,
                   (unsigned long long)cmds[s.enter].cycle, s.reads,
                   s.exit < 0 ? "no MPR_EXIT" : "its MPR_EXIT");
        }
      }
      if (!w.early && mode != dram::MODE_NONE)
        env.fail("window granted at %llu: maint_req fell at %llu with %s open, entered at %llu "
                 "and no exit after it",
                 (unsigned long long)w.ack_rise, (unsigned long long)w.req_fall, mode_text(mode),
                 (unsigned long long)enter_cycle);
      if (!w.early && s.enter >= 0 && s.exit < 0)
        env.fail("window granted at %llu: no MPR_EXIT after its MPR_ENTER at %llu and %u "
                 "MPR_READs before maint_req fell at %llu",
                 (unsigned long long)w.ack_rise, (unsigned long long)cmds[s.enter].cycle, s.reads,
                 (unsigned long long)w.req_fall);
      s.end = cursor;
      done.push_back(s);
      next++;
    }
  }

  const WindowSummary *find(size_t index) const {
    for (const WindowSummary &s : done)
      if (s.index == index) return &s;
    return nullptr;
  }

 private:
  DropBench &t;
  size_t next = 0;
  size_t cursor = 0;
  dram::Mode mode = dram::MODE_NONE;
};

// RETRAIN UNDER TEST
// One lane retrained on CTRL.RETRAIN, its aborted attempts judged from the
// registers between windows.
class AbortRun {
 public:
  explicit AbortRun(DropBench &t) : t(t), check(t) {
    MissionEnv &env = t.env;
    Bench &b = env.bench;
    lane = int(env.rng() % dram::kLanes);
    rdqs = 3 * lane + 2;
    results = b.apb_read(PMR_LANE_RD(lane));
    b.apb_write(PMR_STICKY, PMR_STK_ALL);
    b.apb_write(PMR_WDOG_STATUS, PMR_WDOG_STATUS_MASK);
  }

  DropBench &t;
  WindowCheck check;
  int lane = 0;
  int rdqs = 0;
  uint32_t results = 0;  // LANE_RD before the retrain
  unsigned attempt = 0;
  unsigned aborts = 0;
  bool fell = false;

  void queue() {
    t.env.follow(lane, false);
    t.env.bench.apb_write(PMR_CTRL, PMR_CTRL_RETRAIN | PMR_CTRL_RETRAIN_LANES(1u << lane));
    t.env.bench.info("lane %d queued for a retrain", lane);
  }

  // sweep start a few indices below read DQS, so that a slice reaches its
  // reads before the eye budget runs out
  void sweep_near(unsigned below) {
    Bench &b = t.env.bench;
    unsigned work = PMR_WORK_INDEX(b.apb_read(PMR_WORK(rdqs)));
    unsigned first = (work + 128 - below) % 128;
    b.apb_write(PMR_SWEEP, PMR_SWEEP_FIRST(first) | PMR_SWEEP_COUNT(t.env.train.sweep.count));
    b.info("sweep from index %u, read DQS of lane %d on index %u", first, lane, work);
  }

  // Outcome of an attempt aborted by watchdog n, from the poll after its
  // window: the retry or, after the last attempt, the fallback, with the lane
  // on its last-good codes and its read eye results untouched.
  void judge(const StatusPoll &p, unsigned n, const char *when) {
    MissionEnv &env = t.env;
    Bench &b = env.bench;
    uint32_t wdog = b.apb_read(PMR_WDOG_STATUS);
    uint32_t pi_fallback = b.apb_read(PMR_PI_FALLBACK);
    uint32_t rd = b.apb_read(PMR_LANE_RD(lane));
    bool last = attempt >= kRetryMax;
    aborts++;
    if (wdog != PMR_WDOG_BIT(n))
      env.fail("%s: WDOG_STATUS 0x%02x, expected watchdog %u alone", when, wdog, n);
    if (p.sticky & PMR_STK_EYE_FAIL)
      env.fail("%s: STICKY.EYE_FAIL raised by an aborted run", when);
    if (rd != results)
      env.fail("%s: LANE_RD%d 0x%08x, 0x%08x before the retrain", when, lane, rd, results);
    if (!t.lane_on(lane, p, true))
      env.fail("%s: lane %d on codes %s, last-good %s", when, lane,
               t.lane_codes(lane, p.codes).c_str(), t.lane_targets(lane, p, true).c_str());
    if (!last) {
      if (PMR_RECOV_ATTEMPT(p.recov) != attempt + 1 || !(p.sticky & PMR_STK_RETRY) ||
          !PMR_LANE_RETRAINING(p.lane_state, lane))
        env.fail("%s: RECOV_STATUS 0x%08x, STICKY 0x%04x, LANE_STATE 0x%04x, expected attempt "
                 "%u with RETRY and lane %d in RETRAINING",
                 when, p.recov, p.sticky, p.lane_state, attempt + 1, lane);
      attempt++;
    } else {
      if (!(p.lane_fallback >> lane & 1u) || !(p.sticky & PMR_STK_FALLBACK) ||
          !(pi_fallback >> rdqs & 1u) || PMR_LANE_RETRAINING(p.lane_state, lane) ||
          PMR_RECOV_ATTEMPT(p.recov) != kRetryMax)
        env.fail("%s: LANE_FALLBACK 0x%x, PI_FALLBACK 0x%04x, STICKY 0x%04x, LANE_STATE "
                 "0x%04x, RECOV_STATUS 0x%08x, expected the fallback of read DQS of lane %d "
                 "after attempt %u",
                 when, p.lane_fallback, pi_fallback, p.sticky, p.lane_state, p.recov, lane,
                 kRetryMax);
      fell = true;
    }
    b.apb_write(PMR_WDOG_STATUS, PMR_WDOG_STATUS_MASK);
    b.apb_write(PMR_STICKY, PMR_STK_RETRY);
  }

  // The exit of an aborted slice comes after the walk to the last-good
  // codes and moves nothing, so the codes at the exit are those of the poll.
  void exit_after_walk(const WindowSummary &s, const StatusPoll &p, const char *when) {
    MissionEnv &env = t.env;
    if (s.exit < 0) return;
    const CmdRecord &c = env.ctrl.cmds[s.exit];
    for (int pi = 0; pi < 3 * dram::kLanes; pi++)
      if (c.codes[pi] != p.codes[pi]) {
        env.fail("%s: pi %d on raw code %d at the MPR_EXIT (cycle %llu), %d after the window", when,
                 pi, c.codes[pi], (unsigned long long)c.cycle, p.codes[pi]);
        return;
      }
  }

  // every lane interpolator on the raw code of its working index
  void on_working(const char *when) {
    MissionEnv &env = t.env;
    Bench &b = env.bench;
    for (int pi = 0; pi < 3 * dram::kLanes; pi++) {
      int index = int(PMR_WORK_INDEX(b.apb_read(PMR_WORK(pi))));
      int code = port_code(b, pi);
      if (code != t.raw_of(pi, index))
        env.fail("%s: pi %d on raw code %d, working index %d holds %d", when, pi, code, index,
                 t.raw_of(pi, index));
    }
  }

  // An MPR_READ unretired at the expiry edge, or offered then and taken
  // later. The edge is taken as the slot's first request plus the budget.
  bool reads_at_expiry(const WindowSummary &s, unsigned budget) const {
    const CtrlModel &ctrl = t.env.ctrl;
    const WindowRecord &w = ctrl.windows[s.index];
    if (!w.slot_start || s.enter < 0) return false;
    uint64_t expiry = w.slot_start + budget;
    for (const ReadRecord &r : ctrl.reads) {
      if (r.opcode != ctrl::kMprRead || r.taken < w.ack_rise) continue;
      uint64_t retired = 0;
      for (int l = 0; l < dram::kLanes; l++) retired = std::max(retired, r.retired_at[l]);
      if (r.taken > expiry || (r.taken <= expiry && retired > expiry)) return true;
    }
    return false;
  }

  int finish() {
    check.run();
    return t.env.finish();
  }
};

}  // namespace

// EYE WATCHDOG IN A READ-EYE SLICE
// A lane is retrained on CTRL.RETRAIN with an eye budget of 150 cycles and
// its sweep starting one to three indices below read DQS, so every slice
// expires in MPR mode, mostly with MPR_READs in flight or waiting. Every
// attempt must fail with WDOG bit 3 and RETRY, the lane walks to its
// last-good codes and only then is MPR_EXIT sent, before maint_req falls.
// After the last attempt read DQS falls back. With seed 3 the budget is set
// back after the first abort, and the retrain must end in RETRAIN_OK. No
// window may close with a mode open, and no application command may meet
// one.
PMR_TEST(abort_exit_wdog) {
  DropBench t(args.seed);
  MissionEnv &env = t.env;
  Bench &b = env.bench;
  env.sticky_allowed |= PMR_STK_WDOG;
  if (!t.start()) return env.finish();

  AbortRun run(t);
  bool goes_on = args.seed % 3 == 0;
  run.sweep_near(1 + unsigned(args.seed % 3));
  b.apb_write(PMR_WDOG(PMR_WDOG_EYE), kEyeBudget);
  run.queue();

  unsigned with_reads = 0;
  bool restored = false;
  size_t after_from = 0;
  t.on_poll = [&] {
    const StatusPoll &p = t.polls.back();
    size_t from = run.check.done.size();
    run.check.run();
    for (size_t i = from; i < run.check.done.size(); i++) {
      const WindowSummary &s = run.check.done[i];
      if (s.enter < 0) continue;
      char when[96];
      std::snprintf(when, sizeof when, "window granted at %llu",
                    (unsigned long long)env.ctrl.windows[s.index].ack_rise);
      if (restored) {
        uint32_t wdog = b.apb_read(PMR_WDOG_STATUS);
        if (wdog)
          env.fail("%s: WDOG_STATUS 0x%02x with the eye budget back at reset", when, wdog);
        continue;
      }
      if (run.fell) continue;
      bool reads = run.reads_at_expiry(s, kEyeBudget);
      with_reads += reads;
      b.info("%s: slot from %llu, %u MPR_READs, %s at the expiry", when,
             (unsigned long long)env.ctrl.windows[s.index].slot_start, s.reads,
             reads ? "reads in flight or waiting" : "no read in flight or waiting");
      run.judge(p, PMR_WDOG_EYE, when);
      run.exit_after_walk(s, p, when);
      if (goes_on) {
        b.apb_write(PMR_WDOG(PMR_WDOG_EYE), PMR_WDOG_RESET(PMR_WDOG_EYE));
        restored = true;
      }
    }
    if (run.fell && !after_from) after_from = env.ctrl.windows.size();
  };

  bool ended = t.run_polled(kRunWindows * t.cfg.interval, [&] {
    if (goes_on) return (t.polls.back().sticky & PMR_STK_RETRAIN_OK) != 0;
    return after_from && env.ctrl.windows.size() >= after_from + kAfterWindows;
  });
  if (t.limit.hung) t.report_hang("a window of the retrain never closed");

  // OUTCOME
  if (!ended)
    env.fail("%s not reached in %llu windows after %u aborts",
             goes_on ? "RETRAIN_OK" : "the fallback and the windows after it",
             (unsigned long long)kRunWindows, run.aborts);
  if (goes_on && run.aborts != 1)
    env.fail("%u aborted attempts, expected 1 before the budget went back", run.aborts);
  if (!goes_on && run.aborts != kRetryMax + 1)
    env.fail("%u aborted attempts, expected %u", run.aborts, kRetryMax + 1);
  if (goes_on && ended) {
    uint32_t state = t.lane_state();
    if (PMR_LANE_RETRAINING(state, run.lane) || !PMR_LANE_TRACKED(state, run.lane))
      env.fail("LANE_STATE 0x%04x after RETRAIN_OK, lane %d not tracked", state, run.lane);
  }
  for (const WindowSummary &s : run.check.done)
    if (after_from && s.index >= after_from && s.enter >= 0)
      env.fail("window granted at %llu entered MPR mode after the fallback",
               (unsigned long long)env.ctrl.windows[s.index].ack_rise);
  if (run.aborts && !with_reads)
    env.fail("no abort came with an MPR_READ in flight or waiting");
  b.info("%u aborted slices, %u with MPR_READs in flight or waiting at the expiry", run.aborts,
         with_reads);
  return run.finish();
}

// PORT WATCHDOG ON AN MPR_READ
// The port budget is 200 cycles. In the first read-eye slot of a lane's
// retrain the controller withholds every grant from the n-th MPR_READ on
// (n = 1 to 3) until 60 cycles past the budget. The eye run is aborted with
// WDOG bit 5, the held read is taken, the lane walks to its last-good codes
// and MPR_EXIT follows before maint_req falls. By then the attempt shows as
// failed (ATTEMPT 1, RETRY). With seed 3 that MPR_EXIT is held past the
// budget as well, which aborts the tracker: the exit is still taken before
// the window ends, every lane interpolator is left on its working code,
// WDOG bit 5 is raised again, and the next tracking window probes every
// tracked lane at RETRY_CFG.SPAN with RETRY raised, the one after it at
// SPAN again.
PMR_TEST(abort_exit_grant) {
  DropBench t(args.seed);
  MissionEnv &env = t.env;
  Bench &b = env.bench;
  env.sticky_allowed |= PMR_STK_WDOG;
  if (!t.start()) return env.finish();

  AbortRun run(t);
  bool exit_held = args.seed % 3 == 0;
  unsigned nth = 1 + unsigned(args.seed % 3);
  b.apb_write(PMR_WDOG(PMR_WDOG_PORT), kPortBudget);
  SlotFollow follow(env.ctrl, env.dram);
  b.add_agent(&follow);
  const size_t kNone = ~size_t(0);
  size_t held = kNone;
  follow.on_read = [&](Bench &bench, unsigned n) {
    if (held != kNone || n != nth) return;
    held = follow.window;
    follow.hold_grants(bench, kPortBudget + kHoldPast);
    bench.info("grants withheld from MPR_READ %u of the slot at cycle %llu", n,
               (unsigned long long)bench.clk_cycles);
  };
  follow.on_exit = [&](Bench &bench) {
    if (follow.window != held || !exit_held) return;
    follow.hold_exit(kPortBudget + kHoldPast);
    bench.info("MPR_EXIT requested at cycle %llu, its grant held",
               (unsigned long long)bench.clk_cycles);
  };
  run.queue();

  // up to the exit of the held window, every window before it checked
  uint64_t limit = b.clk_cycles + kStartWindows * uint64_t(t.cfg.interval);
  auto at_exit = [&] {
    return held != kNone && (follow.exit_at || t.closed(int(held)));
  };
  while (b.clk_cycles < limit && !at_exit() && !t.limit.hung) env.run(1);
  if (held == kNone) {
    env.fail("no MPR_READ of lane %d was requested in %u windows", run.lane, kStartWindows);
    return run.finish();
  }
  if (follow.window == held && follow.exit_at) {
    uint32_t recov = b.apb_read(PMR_RECOV_STATUS);
    uint32_t sticky = b.apb_read(PMR_STICKY);
    uint32_t wdog = b.apb_read(PMR_WDOG_STATUS);
    if (PMR_RECOV_ATTEMPT(recov) != 1 || !(sticky & PMR_STK_RETRY) ||
        wdog != PMR_WDOG_BIT(PMR_WDOG_PORT))
      env.fail("MPR_EXIT requested at %llu: RECOV_STATUS 0x%08x, STICKY 0x%04x, WDOG_STATUS "
               "0x%02x, expected attempt 1, RETRY and watchdog 5 alone",
               (unsigned long long)follow.exit_at, recov, sticky, wdog);
    for (int k = 0; k < 3; k++) {
      int pi = 3 * run.lane + k;
      int good = t.raw_of(pi, int(PMR_GOOD_INDEX(b.apb_read(PMR_WORK(pi)))));
      if (port_code(b, pi) != good)
        env.fail("MPR_EXIT requested at %llu: pi %d on raw code %d, last-good %d",
                 (unsigned long long)follow.exit_at, pi, port_code(b, pi), good);
    }
    if (exit_held) {
      b.apb_write(PMR_STICKY, PMR_STK_RETRY);
      b.apb_write(PMR_WDOG_STATUS, PMR_WDOG_STATUS_MASK);
    }
  }

  // The tracking reference knows no tracker abort, so after one the windows
  // are followed without it.
  uint64_t close_limit = b.clk_cycles + 4 * uint64_t(t.cfg.interval);
  while (b.clk_cycles < close_limit && !t.closed(int(held)) && !t.limit.hung) {
    if (exit_held)
      b.run_clk(1);
    else
      env.run(1);
  }
  if (!t.closed(int(held))) {
    t.report_hang("the window of the held MPR_READ never closed");
    return run.finish();
  }
  run.check.run();
  const WindowSummary *s = run.check.find(held);
  char when[96];
  std::snprintf(when, sizeof when, "window granted at %llu",
                (unsigned long long)env.ctrl.windows[held].ack_rise);

  if (!exit_held) {
    // the retry runs on, with no further expiry
    while (env.watch.open()) env.run(1);
    t.poll();
    const StatusPoll &p = t.polls.back();
    run.judge(p, PMR_WDOG_PORT, when);
    if (s) run.exit_after_walk(*s, p, when);
    t.on_poll = [&] {
      run.check.run();
      const StatusPoll &q = t.polls.back();
      uint32_t wdog = b.apb_read(PMR_WDOG_STATUS);
      if (wdog || PMR_RECOV_ATTEMPT(q.recov) != 1 || !PMR_LANE_RETRAINING(q.lane_state, run.lane))
        env.fail("poll at %llu: WDOG_STATUS 0x%02x, RECOV_STATUS 0x%08x, LANE_STATE 0x%04x, "
                 "expected no expiry and the retry of lane %d",
                 (unsigned long long)q.cycle, wdog, q.recov, q.lane_state, run.lane);
    };
    size_t windows = env.ctrl.windows.size();
    t.run_polled(2 * kAfterWindows * uint64_t(t.cfg.interval),
                 [&] { return env.ctrl.windows.size() >= windows + kAfterWindows; });
    if (t.limit.hung) t.report_hang("a window after the abort never closed");
    return run.finish();
  }

  // TRACKER ABORT
  uint32_t wdog = b.apb_read(PMR_WDOG_STATUS);
  if (wdog != PMR_WDOG_BIT(PMR_WDOG_PORT))
    env.fail("%s: WDOG_STATUS 0x%02x after its MPR_EXIT was held, expected watchdog 5 alone",
             when, wdog);
  run.on_working(when);
  if (s && s->exit >= 0)
    b.info("%s: MPR_EXIT taken at %llu, %llu cycles after its request, maint_req fell at %llu",
           when, (unsigned long long)env.ctrl.cmds[s->exit].cycle,
           (unsigned long long)(env.ctrl.cmds[s->exit].cycle - follow.exit_at),
           (unsigned long long)env.ctrl.windows[held].req_fall);

  // the retry window at RETRY_CFG.SPAN, then SPAN
  bool came = b.run_until(
      [&] { return env.ctrl.windows.size() > held + 2 && t.closed(int(held + 2)); },
      6 * uint64_t(t.cfg.interval));
  run.check.run();
  if (!came) {
    env.fail("two windows did not follow the tracker abort");
    return run.finish();
  }
  uint32_t sticky = b.apb_read(PMR_STICKY);
  uint32_t recov = b.apb_read(PMR_RECOV_STATUS);
  if (!(sticky & PMR_STK_RETRY) || PMR_RECOV_ATTEMPT(recov) != 1)
    env.fail("after the tracking retry: STICKY 0x%04x, RECOV_STATUS 0x%08x, expected RETRY "
             "and the eye's attempt 1",
             sticky, recov);
  for (size_t k = 1; k <= 2; k++) {
    const WindowSummary *next = run.check.find(held + k);
    if (!next) continue;
    unsigned want = tracker_commands(env.ref.settings, next->probes_written, k == 1);
    if (next->own != want)
      env.fail("window granted at %llu, %s the tracker abort: %u tracker commands, %u expected "
               "at %s",
               (unsigned long long)env.ctrl.windows[held + k].ack_rise,
               k == 1 ? "first after" : "second after", next->own, want,
               k == 1 ? "RETRY_CFG.SPAN" : "SPAN");
  }
  return run.finish();
}

// EARLY DROP WHILE THE EXIT WAITS
// The eye budget is 150 cycles, so every slice of the retrained lane is
// aborted. In the windows of the first two attempts the controller holds the
// MPR_EXIT that follows the slot for 12 edges and drops maint_ack after 1 to
// 4 of them, granting the restore window 1 to 4 edges later. The exit must be
// withdrawn, the restore window must take exactly one MPR_EXIT and nothing
// else and leave every lane interpolator on its working code. The drop
// comes after the slice was judged, so the attempt stays failed and the next
// tracking window runs the retry. The third attempt closes as in
// abort_exit_wdog and the fourth falls back.
PMR_TEST(abort_exit_drop) {
  DropBench t(args.seed);
  MissionEnv &env = t.env;
  Bench &b = env.bench;
  env.sticky_allowed |= PMR_STK_WDOG;
  if (!t.start()) return env.finish();

  AbortRun run(t);
  run.sweep_near(2);
  b.apb_write(PMR_WDOG(PMR_WDOG_EYE), kEyeBudget);
  SlotFollow follow(env.ctrl, env.dram);
  b.add_agent(&follow);
  const unsigned kDrops = 2;
  std::vector<size_t> plans;
  follow.on_exit = [&](Bench &bench) {
    if (plans.size() >= kDrops) return;
    DropPlan plan;
    plan.window = env.ctrl.mission_grants - 1;
    plan.event = DROP_WAITING;
    plan.opcodes = opcode_bit(ctrl::kMprExit);
    plan.delay = unsigned(args.seed + plans.size()) % 4;
    plan.restore_delay = 1 + unsigned(3 * args.seed + plans.size()) % 4;
    env.ctrl.drops.push_back(plan);
    plans.push_back(env.ctrl.drops.size() - 1);
    follow.hold_exit(kExitWait);
    bench.info("MPR_EXIT requested at cycle %llu, drop %zu armed",
               (unsigned long long)bench.clk_cycles, plans.size() - 1);
  };
  run.queue();

  unsigned restores = 0;
  const size_t kNone = ~size_t(0);
  size_t slice_due = kNone;  // a tracking window after a restore window
  size_t after_from = 0;
  t.on_poll = [&] {
    const StatusPoll &p = t.polls.back();
    const std::vector<WindowRecord> &windows = env.ctrl.windows;
    size_t from = run.check.done.size();
    run.check.run();
    for (size_t i = from; i < run.check.done.size(); i++) {
      const WindowSummary &s = run.check.done[i];
      const WindowRecord &w = windows[s.index];
      char when[96];
      std::snprintf(when, sizeof when, "%s granted at %llu",
                    w.restore ? "restore window" : "window", (unsigned long long)w.ack_rise);
      if (slice_due != kNone && !w.restore && !run.fell) {
        if (s.enter < 0)
          env.fail("%s: no slice after the restore window, expected the retry", when);
        slice_due = kNone;
      }
      if (w.restore) {
        restores++;
        bool one_exit = s.commands() == 1 && opcode(env.ctrl.cmds[s.first].cmd) == ctrl::kMprExit;
        if (!one_exit)
          env.fail("%s: %zu commands (first 0x%02x), expected one MPR_EXIT", when, s.commands(),
                   s.commands() ? env.ctrl.cmds[s.first].cmd : 0);
        run.on_working(when);
        slice_due = s.index;
        continue;
      }
      if (s.early && s.exit >= 0)
        env.fail("%s: MPR_EXIT taken at %llu before the drop", when,
                 (unsigned long long)env.ctrl.cmds[s.exit].cycle);
      if (s.enter < 0 || run.fell) continue;
      run.judge(p, PMR_WDOG_EYE, when);
      if (!s.early) run.exit_after_walk(s, p, when);
    }
    if (run.fell && !after_from) after_from = windows.size();
  };

  t.run_polled(kRunWindows * t.cfg.interval, [&] {
    return after_from && env.ctrl.windows.size() >= after_from + kAfterWindows;
  });
  if (t.limit.hung) t.report_hang("a window of the retrain never closed");

  // OUTCOME
  unsigned fired = 0;
  for (size_t index : plans) {
    const DropPlan &p = env.ctrl.drops[index];
    if (!p.fired) continue;
    fired++;
    b.info("drop at cycle %llu with 0x%02x waiting since cycle %llu, restore granted %u edges "
           "later",
           (unsigned long long)p.cycle, p.waiting, (unsigned long long)p.anchor, p.restore_delay);
    if (p.waiting != ctrl::kMprExit)
      env.fail("drop at cycle %llu found 0x%02x waiting, expected MPR_EXIT",
               (unsigned long long)p.cycle, p.waiting);
  }
  if (fired != kDrops || restores != kDrops)
    env.fail("%u of %u drops came with the MPR_EXIT waiting, %u restore windows", fired, kDrops,
             restores);
  if (!run.fell) env.fail("read DQS of lane %d did not fall back, %u aborts", run.lane, run.aborts);
  return run.finish();
}
