#include <algorithm>
#include <cstdint>
#include <string>
#include <vector>

#include "../models/ctrl_model.h"
#include "../../sw/pmr_regs.h"
#include "Vpmr_top.h"
#include "bench.h"
#include "mission_env.h"

namespace {

// A window with a slot lasts the tracker's part (about 610 cycles for a
// retry window at reset settings) and a slice of 300 cycles with its last
// point, its first walk of up to 64 codes and the search of a full circle.
const uint64_t kWindowLimit = 3000;
const unsigned kSliceBudget = 300;  // T + P at which a mission slice pauses
const unsigned kSettleWindows = 4;
const unsigned kStartWindows = 60;  // the retrain's first slice comes by then
const unsigned kFollowWindows = 3;  // restore window, walk slot, retry slot

uint32_t opcode_bit(int op) { return 1u << op; }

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

// Common mission of the tests: reset settings, tracking and recovery on,
// grants of windows and commands as the test sets them.
struct DropBench {
  MissionConfig cfg;
  MissionEnv env;
  WindowLimit limit;

  explicit DropBench(uint64_t seed) : env(seed, cfg) {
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
};

// The slice of a slot that ran, or the walk of a slot that sent nothing
std::string slot_text(const WindowRecord &w) {
  if (!w.slot_start) return "no slot command";
  return std::to_string(w.slot_commands) + " slot commands from cycle " +
         std::to_string(w.slot_start);
}

}  // namespace

// DROP AT THE PAUSE OF A WRITE-EYE SLICE
// One lane is retrained on CTRL.RETRAIN while the other lanes turn faulty
// and wait for it. Windows are granted 3 to 8 cycles after maint_req rises.
// maint_ack falls 1 to 8 edges after a point of a write-eye slice has ended
// with T + P past the budget, so at or just after the pause, while the
// window is still open, and the restore window is granted 3 to 8 edges
// later. Every window must close, and a slice of the lane must run in one
// of the two tracking windows after the restore window: the next slice, or
// after a slot that only walks the lane, the retry.
PMR_TEST(drop_slice_pause) {
  DropBench t(args.seed);
  MissionEnv &env = t.env;
  env.ctrl.cfg.ack_min = 3;
  env.ctrl.cfg.ack_max = 8;
  env.ctrl.cfg.ack_long_prob = 0.0;
  if (!t.start()) return env.finish();

  int lane = int(env.rng() % dram::kLanes);
  env.follow(lane, false);
  env.bench.apb_write(PMR_CTRL,
                      PMR_CTRL_RETRAIN | PMR_CTRL_RETRAIN_LANES(1u << lane));
  if (!t.wait_retraining(lane)) {
    if (t.limit.hung) t.report_hang("before the first drop");
    env.fail("lane %d never in RETRAINING", lane);
    return env.finish();
  }
  for (int l = 0; l < dram::kLanes; l++) {
    if (l == lane) continue;
    env.dram.lane[l].dq_stuck_bit = 1 + int(env.rng() % 7);
    env.dram.lane[l].dq_stuck_value = int(env.rng() & 1);
  }
  env.bench.info("lane %d in retrain, the other lanes given a stuck DQ bit",
                 lane);
  // A faulty lane leaves the reference, which would otherwise check the
  // slices of its own retrain once the drops are over.
  env.on_window = [&](const track_ref::WindowLog &) {
    for (int l = 0; l < dram::kLanes; l++)
      if (l != lane && (env.ref.faulty() >> l & 1u) && env.ref.followed(l))
        env.follow(l, false);
  };

  // One drop at a time, each checked before the next is armed. A step keeps
  // its last attempt free of drops, so the lane does not fall back and the
  // waiting lanes stay out of the run.
  // Offsets from the edge after the point's last read retired, nearest the
  // pause first, because a step can spend only three attempts on drops.
  // Each offset is tried with two restore delays in a row.
  const unsigned kOffsets[8] = {3, 2, 4, 1, 5, 0, 6, 7};
  const unsigned kDrops = args.quick ? 8 : 16;
  const unsigned kLeast = 3;  // one step's worth of drops
  const uint64_t kDropWindows = 160;  // the write eye comes after the read eye
  unsigned fired = 0;
  unsigned retry_max = PMR_RETRY_CFG_RESET & PMR_RETRY_MAX_MASK;
  for (unsigned i = 0; i < kDrops; i++) {
    DropPlan plan;
    plan.window = env.ctrl.mission_grants;
    plan.event = DROP_PAUSE;
    plan.skip = kSliceBudget + 4;
    plan.delay = kOffsets[i / 2 % 8];
    plan.restore_delay = 3 + (i + unsigned(args.seed)) % 6;
    env.ctrl.drops.push_back(plan);
    size_t index = env.ctrl.drops.size() - 1;
    bool ended = false;
    bool came = t.run(kDropWindows * t.cfg.interval, [&] {
      if (env.ctrl.drops[index].fired) return true;
      uint32_t recov = env.bench.apb_read(PMR_RECOV_STATUS);
      if (PMR_RECOV_ATTEMPT(recov) >= retry_max)
        env.ctrl.drops[index].window = env.ctrl.mission_grants + 1;
      ended = !PMR_LANE_RETRAINING(t.lane_state(), lane);
      return ended;
    });
    if (t.limit.hung) {
      t.report_hang("a window after a drop at a write-eye pause never ended");
      break;
    }
    if (!came || ended) break;
    fired++;
    const DropPlan &p = env.ctrl.drops[index];
    env.bench.info("drop %u at cycle %llu, %llu edges after the point ended "
                   "with T + P at %u, restore granted %u edges later",
                   i, (unsigned long long)p.cycle,
                   (unsigned long long)(p.cycle - p.anchor), p.slice_time,
                   p.restore_delay);

    // the restore window and two tracking windows after it
    int restore = -1, first = -1, second = -1;
    t.run((kFollowWindows + 2) * uint64_t(t.cfg.interval), [&] {
      restore = t.restore_of(p);
      first = restore < 0 ? -1 : t.tracking_after(restore, 1);
      second = restore < 0 ? -1 : t.tracking_after(restore, 2);
      return t.closed(second);
    });
    if (t.limit.hung) {
      t.report_hang("a window after a drop at a write-eye pause never ended");
      break;
    }
    if (!t.closed(second)) {
      env.fail("drop at cycle %llu: two tracking windows did not follow its "
               "restore window",
               (unsigned long long)p.cycle);
      break;
    }
    const WindowRecord &w1 = env.ctrl.windows[first];
    const WindowRecord &w2 = env.ctrl.windows[second];
    if (!w1.slot_commands && !w2.slot_commands)
      env.fail("drop at cycle %llu: no slice in the two windows after its "
               "restore window (granted at %llu with %s, and at %llu with %s)",
               (unsigned long long)p.cycle, (unsigned long long)w1.ack_rise,
               slot_text(w1).c_str(), (unsigned long long)w2.ack_rise,
               slot_text(w2).c_str());
  }

  env.on_window = nullptr;
  if (!t.limit.hung && fired < kLeast)
    env.fail("%u of %u drops came at a write-eye pause", fired, kDrops);
  env.bench.info("%u drops at write-eye pauses, longest window %llu cycles",
                 fired, (unsigned long long)t.limit.longest);
  return env.finish();
}

// DROP BETWEEN THE TRACKER'S PART AND THE SLICE
// The read eye of one lane moves 33 steps, so the lane turns faulty and is
// retrained, and every window has a slot. maint_ack falls 1 to 6 edges
// after the tracker's part of a window has ended, before the slice has sent
// a command, and the restore window is granted 3 to 6 edges later. No mode
// is open, so the restore window must take no command. Then either the slot
// had not started, and the next slot runs a slice, or it had, and the next
// slot only walks the lane, RECOV_STATUS.ATTEMPT rises and the slot after
// it runs the retry.
PMR_TEST(drop_slot_start) {
  DropBench t(args.seed);
  MissionEnv &env = t.env;
  if (!t.start()) return env.finish();

  // The lane is queued at once, so that the tracker and the reference leave
  // it in the same window, instead of two failed center checks later.
  int lane = int(env.rng() % dram::kLanes);
  env.bench.run_until([&] { return env.watch.open() && env.watch.current().grant; },
                      4 * uint64_t(t.cfg.interval));
  env.dram.lane[lane].rd_center += 33.0;
  env.follow(lane, false);
  env.bench.apb_write(PMR_CTRL,
                      PMR_CTRL_RETRAIN | PMR_CTRL_RETRAIN_LANES(1u << lane));
  env.bench.info("lane %d read eye moved 33 steps, lane queued", lane);
  if (!t.wait_retraining(lane)) {
    if (t.limit.hung) t.report_hang("before the first drop");
    env.fail("lane %d never in RETRAINING after its read eye moved", lane);
    return env.finish();
  }

  // the tracker's commands of the next window, from the reference
  size_t armed = 0;
  env.on_window = [&](const track_ref::WindowLog &) {
    if (armed >= env.ctrl.drops.size()) return;
    DropPlan &plan = env.ctrl.drops[armed];
    if (!plan.fired)
      plan.skip = env.ref.restore_due() ? 0 : unsigned(env.ref.preview().commands.size());
  };

  const unsigned kDrops = args.quick ? 6 : 12;
  const uint64_t kDropWindows = 12;
  unsigned fired = 0;
  for (unsigned i = 0; i < kDrops; i++) {
    uint32_t before = env.bench.apb_read(PMR_RECOV_STATUS);
    DropPlan plan;
    plan.window = env.ctrl.mission_grants;
    plan.event = DROP_PART_END;
    plan.skip = env.ref.restore_due() ? 0 : unsigned(env.ref.preview().commands.size());
    plan.delay = i % 6;
    plan.restore_delay = 3 + (i + unsigned(args.seed)) % 4;
    env.ctrl.drops.push_back(plan);
    armed = env.ctrl.drops.size() - 1;
    bool came = t.run(kDropWindows * t.cfg.interval,
                      [&] { return env.ctrl.drops[armed].fired; });
    if (t.limit.hung) {
      t.report_hang("a window after a drop at the start of a slot never ended");
      break;
    }
    t.requeue(lane);
    if (!came) continue;
    fired++;
    const DropPlan &p = env.ctrl.drops[armed];
    env.bench.info("drop %u at cycle %llu, %llu edges after the tracker's part "
                   "ended, restore granted %u edges later",
                   i, (unsigned long long)p.cycle,
                   (unsigned long long)(p.cycle - p.anchor), p.restore_delay);

    int restore = -1, first = -1, second = -1;
    t.run((kFollowWindows + 2) * uint64_t(t.cfg.interval), [&] {
      restore = t.restore_of(p);
      first = restore < 0 ? -1 : t.tracking_after(restore, 1);
      second = restore < 0 ? -1 : t.tracking_after(restore, 2);
      return t.closed(second);
    });
    if (t.limit.hung) {
      t.report_hang("a window after a drop at the start of a slot never ended");
      break;
    }
    if (!t.closed(second)) {
      env.fail("drop at cycle %llu: two tracking windows did not follow its "
               "restore window",
               (unsigned long long)p.cycle);
      break;
    }
    uint32_t after = env.bench.apb_read(PMR_RECOV_STATUS);
    const WindowRecord &w1 = env.ctrl.windows[first];
    const WindowRecord &w2 = env.ctrl.windows[second];
    bool same_step = PMR_RECOV_STATE(after) == PMR_RECOV_STATE(before);
    // a drop in the last attempt ends the retrain with the fallback walk
    bool fell = !PMR_LANE_RETRAINING(t.lane_state(), lane) &&
                (env.bench.apb_read(PMR_LANE_FALLBACK) >> lane & 1u);
    if (w1.slot_commands || fell) continue;
    // the slot had started: a walk, then the retry with a higher attempt
    if (!w2.slot_commands)
      env.fail("drop at cycle %llu: no slice in the two windows after its "
               "restore window (granted at %llu and %llu)",
               (unsigned long long)p.cycle, (unsigned long long)w1.ack_rise,
               (unsigned long long)w2.ack_rise);
    else if (same_step &&
             PMR_RECOV_ATTEMPT(after) != PMR_RECOV_ATTEMPT(before) + 1)
      env.fail("drop at cycle %llu: the slot granted at %llu only walked the "
               "lane, but RECOV_STATUS.ATTEMPT went from %u to %u (RECOV_STATUS "
               "0x%08x, then 0x%08x)",
               (unsigned long long)p.cycle, (unsigned long long)w1.ack_rise,
               PMR_RECOV_ATTEMPT(before), PMR_RECOV_ATTEMPT(after), before,
               after);
  }
  env.on_window = nullptr;

  if (!t.limit.hung && fired < kDrops / 2)
    env.fail("%u of %u drops came between the tracker's part and the slice",
             fired, kDrops);
  env.bench.info("%u drops at the start of a slot", fired);
  return env.finish();
}

// SLICE COMMAND WITHDRAWN AT A DROP
// A retrained lane's slices run with commands granted with probability 0.3,
// so their commands wait. maint_ack falls while a slice command (MPR_READ,
// PAT_WRITE or PAT_READ) waits, and the restore window is granted one or two
// edges later. The withdrawn command must never be sent: the restore window
// takes only the MPR_EXIT of an open MPR mode.
PMR_TEST(drop_withdrawn) {
  DropBench t(args.seed);
  MissionEnv &env = t.env;
  if (!t.start()) return env.finish();
  env.ctrl.cfg.gnt_prob = 0.3;

  int lane = int(env.rng() % dram::kLanes);
  env.follow(lane, false);
  env.bench.apb_write(PMR_CTRL,
                      PMR_CTRL_RETRAIN | PMR_CTRL_RETRAIN_LANES(1u << lane));
  if (!t.wait_retraining(lane)) {
    if (t.limit.hung) t.report_hang("before the first drop");
    env.fail("lane %d never in RETRAINING", lane);
    return env.finish();
  }

  const unsigned kDrops = args.quick ? 6 : 12;
  const uint64_t kDropWindows = 8;
  unsigned fired = 0;
  for (unsigned i = 0; i < kDrops; i++) {
    DropPlan plan;
    plan.window = env.ctrl.mission_grants + 1;
    plan.event = DROP_WAITING;
    plan.opcodes = opcode_bit(ctrl::kMprRead) | opcode_bit(ctrl::kPatWrite) |
                   opcode_bit(ctrl::kPatRead);
    plan.delay = (i / 2) % 3;
    plan.restore_delay = 1 + i % 2;
    env.ctrl.drops.push_back(plan);
    size_t index = env.ctrl.drops.size() - 1;
    bool came = t.run(kDropWindows * t.cfg.interval,
                      [&] { return env.ctrl.drops[index].fired; });
    if (t.limit.hung) {
      t.report_hang("a window after a withdrawn command never ended");
      break;
    }
    t.requeue(lane);
    if (!came) continue;
    fired++;
    const DropPlan &p = env.ctrl.drops[index];
    env.bench.info("drop %u at cycle %llu with 0x%02x waiting since cycle %llu, "
                   "restore granted %u edges later",
                   i, (unsigned long long)p.cycle, p.waiting,
                   (unsigned long long)p.anchor, p.restore_delay);
    if (!p.waiting)
      env.fail("drop at cycle %llu found no command waiting",
               (unsigned long long)p.cycle);
  }

  if (!t.limit.hung && fired < kDrops / 2)
    env.fail("%u of %u drops came with a slice command waiting", fired,
             kDrops);
  // the last restore window closes before the log is judged
  t.run(2 * uint64_t(t.cfg.interval), nullptr);
  env.bench.info("%u drops with a slice command waiting", fired);
  return env.finish();
}
