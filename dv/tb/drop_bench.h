#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "../models/ctrl_model.h"
#include "../../sw/pmr_regs.h"
#include "Vpmr_top.h"
#include "bench.h"
#include "mission_env.h"
#include "pmr_fields.h"

namespace drop_bench {

// A window with a slot lasts the tracker's part (about 610 cycles for a
// retry window at reset settings) and a slice of 300 cycles with its last
// point, its first walk of up to 64 codes and the search of a full circle.
const uint64_t kWindowLimit = 3000;
const unsigned kSliceBudget = 300;  // T + P at which a mission slice pauses
const unsigned kSettleWindows = 4;
const unsigned kStartWindows = 60;  // the retrain's first slice comes by then
const unsigned kFollowWindows = 3;  // restore window, walk slot, retry slot

inline uint32_t opcode_bit(int op) { return 1u << op; }

// Cycles in which maint_req and maint_ack have both been high in a row. A
// window that passes the limit has hung, and the test stops there.
class WindowLimit : public Agent {
 public:
  uint64_t open_since = 0;
  uint64_t hung = 0;  // edge from which the hung window was open
  uint64_t longest = 0;

  void clk_after_edge(Bench &b) override {
    if (!(b.top->maint_req && b.top->maint_ack)) {
      open_since = 0;
      return;
    }
    if (!open_since) open_since = b.clk_cycles;
    longest = std::max(longest, b.clk_cycles - open_since + 1);
    if (!hung && b.clk_cycles - open_since + 1 > kWindowLimit) hung = open_since;
  }
};

// Registers read between two windows, once the window of the controller's
// log with index windows - 1 has closed, and the lanes' codes at the ports
struct StatusPoll {
  size_t windows = 0;
  uint64_t cycle = 0;
  uint32_t recov = 0;
  uint32_t lane_state = 0;
  uint32_t lane_fallback = 0;
  uint32_t sticky = 0;
  int codes[PiBank::kPiNum] = {};
  // raw working and last-good codes of the lanes in RETRAINING, else -1
  int work[PiBank::kPiNum];
  int good[PiBank::kPiNum];
};

inline int port_code(const Bench &b, int pi) {
  return gray_to_binary(pi_code_field(b.top->pi_code, pi));
}

// Common mission of the drop tests: tracking and recovery on, reset settings
// unless the test passes others, grants of windows and commands as the test
// sets them.
struct DropBench {
  MissionConfig cfg;
  MissionEnv env;
  WindowLimit limit;
  std::vector<StatusPoll> polls;
  std::function<void()> on_poll;  // after each new poll

  explicit DropBench(uint64_t seed) : DropBench(seed, MissionConfig()) {}
  DropBench(uint64_t seed, const MissionConfig &config)
      : cfg(config), env(seed, cfg) {
    env.bench.add_agent(&limit);
    env.sticky_allowed = PMR_STK_RETRY | PMR_STK_RETRAIN_OK | PMR_STK_EYE_FAIL |
                         PMR_STK_LANE_FAULT | PMR_STK_FALLBACK;
  }

  bool start() {
    env.power_on();
    env.configure();
    if (!env.boot()) return false;
    env.start_tracking();
    env.run(kSettleWindows * uint64_t(cfg.interval));
    return true;
  }

  // runs in steps of one interval until done() or a hung window
  bool run(uint64_t cycles, const std::function<bool()> &done) {
    uint64_t end = env.bench.clk_cycles + cycles;
    while (env.bench.clk_cycles < end) {
      env.run(cfg.interval);
      if (limit.hung) return false;
      if (done && done()) return true;
    }
    return !done;
  }

  // Runs with a poll after every window that closes, until done() turns
  // true between windows or a window hangs.
  bool run_polled(uint64_t cycles, const std::function<bool()> &done) {
    Bench &b = env.bench;
    uint64_t end = b.clk_cycles + cycles;
    bool stop = false;
    while (b.clk_cycles < end && !stop) {
      env.run(std::min<uint64_t>(cfg.interval, end - b.clk_cycles), [&] {
        if (polls.empty() || polls.back().windows != env.ctrl.windows.size()) {
          poll();
          if (on_poll) on_poll();
        }
        stop = done && done();
        return stop;
      });
      if (limit.hung) return false;
    }
    return stop || !done;
  }

  void poll() {
    Bench &b = env.bench;
    StatusPoll p;
    p.windows = env.ctrl.windows.size();
    p.cycle = b.clk_cycles;
    for (int pi = 0; pi < PiBank::kPiNum; pi++) p.codes[pi] = port_code(b, pi);
    p.recov = b.apb_read(PMR_RECOV_STATUS);
    p.lane_state = b.apb_read(PMR_LANE_STATE);
    p.lane_fallback = b.apb_read(PMR_LANE_FALLBACK);
    p.sticky = b.apb_read(PMR_STICKY);
    // also a lane whose retrain has just ended
    uint32_t lanes = p.lane_state;
    if (!polls.empty()) lanes |= polls.back().lane_state;
    for (int pi = 0; pi < PiBank::kPiNum; pi++) {
      p.work[pi] = p.good[pi] = -1;
      if (pi >= 3 * dram::kLanes || !PMR_LANE_RETRAINING(lanes, pi / 3))
        continue;
      uint32_t work = b.apb_read(PMR_WORK(pi));
      p.work[pi] = raw_of(pi, int(PMR_WORK_INDEX(work)));
      p.good[pi] = raw_of(pi, int(PMR_GOOD_INDEX(work)));
    }
    polls.push_back(p);
  }

  // the poll taken once window index had closed, and no later one
  const StatusPoll *poll_after(int index) const {
    for (const StatusPoll &p : polls)
      if (index >= 0 && p.windows == size_t(index) + 1) return &p;
    return nullptr;
  }

  int raw_of(int pi, int index) const {
    const train_ref::Table &table = env.tables[pi];
    return table.valid ? table.code[index] : index;
  }

  // the lane's three interpolators on their working or last-good codes
  bool lane_on(int lane, const StatusPoll &p, bool good) {
    for (int k = 0; k < 3; k++) {
      int pi = 3 * lane + k;
      if (p.codes[pi] != (good ? p.good[pi] : p.work[pi])) return false;
    }
    return true;
  }
  std::string lane_codes(int lane, const int *codes) {
    char text[64];
    std::snprintf(text, sizeof text, "%d %d %d", codes[3 * lane],
                  codes[3 * lane + 1], codes[3 * lane + 2]);
    return text;
  }
  std::string lane_targets(int lane, const StatusPoll &p, bool good) {
    const int *codes = good ? p.good : p.work;
    return lane_codes(lane, codes);
  }

  void report_hang(const char *what) {
    Bench &b = env.bench;
    env.fail("window open since cycle %llu is still open at cycle %llu, above "
             "the %llu-cycle bound (trn_req %d, cmd 0x%02x): %s",
             (unsigned long long)limit.hung, (unsigned long long)b.clk_cycles,
             (unsigned long long)kWindowLimit, b.top->trn_req, b.top->trn_cmd,
             what);
  }

  uint32_t lane_state() { return env.bench.apb_read(PMR_LANE_STATE); }

  // A lane whose drops used up its attempts falls back, and is queued again
  // so that the drops can go on.
  void requeue(int lane) {
    Bench &b = env.bench;
    if (PMR_LANE_RETRAINING(lane_state(), lane)) return;
    b.info("lane %d out of its retrain, queued again", lane);
    b.apb_write(PMR_LANE_FALLBACK, 1u << lane);
    b.apb_write(PMR_PI_FALLBACK, 7u << (3 * lane));
    b.apb_write(PMR_CTRL, PMR_CTRL_RETRAIN | PMR_CTRL_RETRAIN_LANES(1u << lane));
  }

  bool wait_retraining(int lane) {
    return run(kStartWindows * uint64_t(cfg.interval), [&] {
      return PMR_LANE_RETRAINING(lane_state(), lane) != 0;
    });
  }

  // the grant that answers maint_req after a drop, and the tracking windows
  // that follow it
  int restore_of(const DropPlan &plan) const {
    const std::vector<WindowRecord> &w = env.ctrl.windows;
    for (size_t i = 0; i < w.size(); i++)
      if (w[i].restore && w[i].ack_rise > plan.cycle) return int(i);
    return -1;
  }
  int tracking_after(int index, unsigned count) const {
    const std::vector<WindowRecord> &w = env.ctrl.windows;
    for (size_t i = size_t(index) + 1; i < w.size(); i++)
      if (!w[i].restore && w[i].mission && count-- == 1) return int(i);
    return -1;
  }
  bool closed(int index) const {
    return index >= 0 && env.ctrl.windows[index].req_fall != 0;
  }

  // the restore window of a drop and the two tracking windows after it
  struct Follow {
    int restore = -1, first = -1, second = -1;
  };
  Follow follow_of(const DropPlan &plan) const {
    Follow f;
    f.restore = restore_of(plan);
    if (f.restore < 0) return f;
    f.first = tracking_after(f.restore, 1);
    f.second = tracking_after(f.restore, 2);
    return f;
  }

  // Runs until both tracking windows after the restore window have closed,
  // and fails the run on a hung window or when they do not come.
  bool await_follow(const DropPlan &plan, const char *hang, Follow &f) {
    run((kFollowWindows + 2) * uint64_t(cfg.interval), [&] {
      f = follow_of(plan);
      return closed(f.second);
    });
    if (limit.hung) {
      report_hang(hang);
      return false;
    }
    if (!closed(f.second)) {
      env.fail("drop at cycle %llu: two tracking windows did not follow its "
               "restore window",
               (unsigned long long)plan.cycle);
      return false;
    }
    return true;
  }
};

// The slice of a slot that ran, or the walk of a slot that sent nothing
inline std::string slot_text(const WindowRecord &w) {
  if (!w.slot_start) return "no slot command";
  return std::to_string(w.slot_commands) + " slot commands from cycle " +
         std::to_string(w.slot_start);
}

}  // namespace drop_bench
