#include <algorithm>
#include <cstdint>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "../../sw/pmr_regs.h"
#include "../models/ctrl_model.h"
#include "Vpmr_top.h"
#include "bench.h"
#include "drop_bench.h"
#include "mission_env.h"

using namespace drop_bench;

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
    DropBench::Follow f;
    if (!t.await_follow(
            p, "a window after a drop at a write-eye pause never ended", f))
      break;
    const WindowRecord &w1 = env.ctrl.windows[f.first];
    const WindowRecord &w2 = env.ctrl.windows[f.second];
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
// it runs the retry. In the last attempt that walk is the fallback, ATTEMPT
// stays at RETRY_MAX and the lane is queued again once it has been checked.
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
  const unsigned retry_max = PMR_RETRY_CFG_RESET & PMR_RETRY_MAX_MASK;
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
    if (!came) {
      t.requeue(lane);
      continue;
    }
    fired++;
    const DropPlan &p = env.ctrl.drops[armed];
    env.bench.info("drop %u at cycle %llu, %llu edges after the tracker's part "
                   "ended, restore granted %u edges later",
                   i, (unsigned long long)p.cycle,
                   (unsigned long long)(p.cycle - p.anchor), p.restore_delay);

    DropBench::Follow f;
    if (!t.await_follow(
            p, "a window after a drop at the start of a slot never ended", f))
      break;
    uint32_t after = env.bench.apb_read(PMR_RECOV_STATUS);
    const WindowRecord &w1 = env.ctrl.windows[f.first];
    const WindowRecord &w2 = env.ctrl.windows[f.second];
    bool same_step = PMR_RECOV_STATE(after) == PMR_RECOV_STATE(before);

    // A drop in the last attempt ends the retrain with the fallback walk.
    // The lane is queued again only after these reads, because a retrain
    // that has started again hides the fallback and shows ATTEMPT 0.
    bool fell = !PMR_LANE_RETRAINING(t.lane_state(), lane) &&
                (env.bench.apb_read(PMR_LANE_FALLBACK) >> lane & 1u);
    if (fell && PMR_RECOV_ATTEMPT(after) != retry_max)
      env.fail("drop at cycle %llu: lane %d fell back with RECOV_STATUS.ATTEMPT "
               "%u (RECOV_STATUS 0x%08x, then 0x%08x)",
               (unsigned long long)p.cycle, lane, PMR_RECOV_ATTEMPT(after),
               before, after);
    t.requeue(lane);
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

// WRITE-EYE COMMAND WITHDRAWN AT A DROP
// The write eye and write refresh of a retrained lane run with commands
// granted with probability 0.3. maint_ack falls while a PAT_WRITE or
// PAT_READ of a slice waits for its grant, and the restore window is granted
// one, two or three edges later. No mode is open, so the restore window must
// take no command. The slice was still measuring, so the attempt fails: the
// restore window returns the lane to its working codes, the next slot only
// walks it to its last-good codes and the slot after that runs the retry,
// or after the last attempt the walk is the fallback and the retrain ends.
PMR_TEST(drop_withdrawn_write) {
  DropBench t(args.seed);
  MissionEnv &env = t.env;
  if (!t.start()) return env.finish();
  env.ctrl.cfg.gnt_prob = 0.3;
  const unsigned retry_max = PMR_RETRY_CFG_RESET & PMR_RETRY_MAX_MASK;
  const unsigned kNever = 1u << 30;

  int lane = int(env.rng() % dram::kLanes);
  env.follow(lane, false);
  env.bench.apb_write(PMR_CTRL,
                      PMR_CTRL_RETRAIN | PMR_CTRL_RETRAIN_LANES(1u << lane));

  // a lane that fell back is queued again, so that its write eye comes back
  auto in_write_eye = [&] {
    const StatusPoll &p = t.polls.back();
    if (!PMR_LANE_RETRAINING(p.lane_state, lane) && (p.lane_fallback >> lane & 1u)) {
      t.requeue(lane);
      return false;
    }
    return PMR_LANE_RETRAINING(p.lane_state, lane) &&
           PMR_RECOV_STATE(p.recov) == PMR_RECOV_WREYE;
  };

  const unsigned kDrops = args.quick ? 6 : 12;
  const uint64_t kWriteWindows = 400;  // a read eye, or a whole retrain again
  unsigned fired = 0, fallbacks = 0;
  for (unsigned i = 0; i < kDrops; i++) {
    if (!t.run_polled(kWriteWindows * t.cfg.interval, in_write_eye)) {
      if (t.limit.hung) t.report_hang("a window before a write-eye drop never ended");
      else env.fail("lane %d not in a write eye after %llu windows", lane,
                    (unsigned long long)kWriteWindows);
      break;
    }
    // RETRY cleared, so that the polls show when the retry is raised
    env.bench.apb_write(PMR_STICKY, PMR_STK_RETRY);
    DropPlan plan;
    plan.window = env.ctrl.mission_grants;
    plan.event = DROP_WAITING;
    plan.opcodes = opcode_bit(ctrl::kPatWrite) | opcode_bit(ctrl::kPatRead);
    plan.delay = (i / 3) % 3;
    plan.restore_delay = 1 + i % 3;
    env.ctrl.drops.push_back(plan);
    size_t index = env.ctrl.drops.size() - 1;
    bool came = t.run_polled(4 * uint64_t(t.cfg.interval),
                             [&] { return env.ctrl.drops[index].fired; });
    if (t.limit.hung) {
      t.report_hang("a window after a withdrawn write-eye command never ended");
      break;
    }
    if (!came) {
      env.ctrl.drops[index].window = kNever;
      continue;
    }
    fired++;
    const DropPlan &p = env.ctrl.drops[index];
    env.bench.info("drop %u at cycle %llu with 0x%02x waiting since cycle %llu, "
                   "restore granted %u edges later",
                   i, (unsigned long long)p.cycle, p.waiting,
                   (unsigned long long)p.anchor, p.restore_delay);
    int op = p.waiting & 0xF;
    if (op != ctrl::kPatWrite && op != ctrl::kPatRead)
      env.fail("drop at cycle %llu found 0x%02x waiting, not a PAT_WRITE or "
               "PAT_READ", (unsigned long long)p.cycle, p.waiting);

    // the restore window and the two tracking windows after it
    DropBench::Follow follow;
    t.run_polled((kFollowWindows + 2) * uint64_t(t.cfg.interval), [&] {
      follow = t.follow_of(p);
      return t.poll_after(follow.second) != nullptr;
    });
    int restore = follow.restore, first = follow.first, second = follow.second;
    if (t.limit.hung) {
      t.report_hang("a window after a withdrawn write-eye command never ended");
      break;
    }
    const StatusPoll *restored = t.poll_after(restore);
    const StatusPoll *walked = t.poll_after(first);
    const StatusPoll *retried = t.poll_after(second);
    if (!restored || !walked || !retried) {
      env.fail("drop at cycle %llu: the restore window and two tracking "
               "windows did not follow, or closed with no poll between",
               (unsigned long long)p.cycle);
      break;
    }
    const WindowRecord &r = env.ctrl.windows[restore];
    const WindowRecord &w1 = env.ctrl.windows[first];
    const WindowRecord &w2 = env.ctrl.windows[second];
    if (r.commands)
      env.fail("drop at cycle %llu: the restore window granted at %llu took %u "
               "commands with no mode open",
               (unsigned long long)p.cycle, (unsigned long long)r.ack_rise,
               r.commands);

    // The restore window returns the lane to its working codes with the
    // tracker's interpolators, and the walk ends on its last-good codes.
    int dropped = -1;
    for (size_t w = 0; w < env.ctrl.windows.size(); w++)
      if (env.ctrl.windows[w].drop == int(index)) dropped = int(w);
    if (!t.lane_on(lane, *restored, false))
      env.fail("drop at cycle %llu: lane %d on codes %s after the restore "
               "window (closed by cycle %llu), its working codes are %s",
               (unsigned long long)p.cycle, lane,
               t.lane_codes(lane, restored->codes).c_str(),
               (unsigned long long)restored->cycle,
               t.lane_targets(lane, *restored, false).c_str());
    bool fell = !PMR_LANE_RETRAINING(walked->lane_state, lane);
    if (!t.lane_on(lane, *walked, true))
      env.fail("drop at cycle %llu: lane %d on codes %s after the walk slot "
               "granted at %llu, its last-good codes are %s",
               (unsigned long long)p.cycle, lane,
               t.lane_codes(lane, walked->codes).c_str(),
               (unsigned long long)w1.ack_rise, t.lane_targets(lane, *walked, true).c_str());

    // The retry shows, and raises RETRY, once the cut slice is judged,
    // before the restore window has ended. A step that started in the
    // dropped window shows its attempt 0 there, and its retry shows 1. After
    // the last attempt ATTEMPT stays and the walk is the fallback.
    const StatusPoll *before = t.poll_after(dropped - 1);
    unsigned previous = before ? PMR_RECOV_ATTEMPT(before->recov) : 0;
    unsigned shown = PMR_RECOV_ATTEMPT(restored->recov);
    bool last = previous >= retry_max && shown == previous;
    bool retry = shown >= 1 && (shown == previous + 1 || shown == 1);
    if (w1.slot_commands)
      env.fail("drop at cycle %llu: the slot after the restore window (granted "
               "at %llu) ran %s, where the cut slice leaves it only the walk",
               (unsigned long long)p.cycle, (unsigned long long)w1.ack_rise,
               slot_text(w1).c_str());
    if (before && ((!last && !retry) ||
                   PMR_RECOV_ATTEMPT(walked->recov) != shown ||
                   bool(restored->sticky & PMR_STK_RETRY) != retry))
      env.fail("drop at cycle %llu: RECOV_STATUS 0x%08x before the dropped "
               "window, 0x%08x after the restore window (RETRY %s) and 0x%08x "
               "after the walk granted at %llu, where the retry shows before "
               "the restore window ends, or after the last attempt ATTEMPT "
               "stays",
               (unsigned long long)p.cycle, before->recov, restored->recov,
               restored->sticky & PMR_STK_RETRY ? "raised" : "clear",
               walked->recov, (unsigned long long)w1.ack_rise);
    if (last) {
      fallbacks++;
      if (!fell || !(walked->lane_fallback >> lane & 1u) ||
          !(walked->sticky & PMR_STK_FALLBACK))
        env.fail("drop at cycle %llu in the last attempt: after the walk "
                 "LANE_STATE 0x%04x, LANE_FALLBACK 0x%x, STICKY 0x%04x, where "
                 "the lane falls back and its retrain ends",
                 (unsigned long long)p.cycle, walked->lane_state,
                 walked->lane_fallback, walked->sticky);
      continue;
    }
    if (fell)
      env.fail("drop at cycle %llu: the retrain ended in the walk (LANE_STATE "
               "0x%04x, LANE_FALLBACK 0x%x) with RECOV_STATUS 0x%08x, before "
               "its last attempt", (unsigned long long)p.cycle,
               walked->lane_state, walked->lane_fallback, restored->recov);
    else if (!w2.slot_commands ||
             PMR_RECOV_ATTEMPT(retried->recov) != shown ||
             PMR_RECOV_STATE(retried->recov) != PMR_RECOV_WREYE)
      env.fail("drop at cycle %llu: the second slot after the restore window "
               "(granted at %llu) ran %s and left RECOV_STATUS 0x%08x, where "
               "the retry runs there with ATTEMPT %u",
               (unsigned long long)p.cycle, (unsigned long long)w2.ack_rise,
               slot_text(w2).c_str(), retried->recov, shown);
  }

  if (!t.limit.hung && fired < kDrops / 2)
    env.fail("%u of %u drops came with a write-eye command waiting", fired,
             kDrops);
  t.run(2 * uint64_t(t.cfg.interval), nullptr);
  env.bench.info("%u drops with a write-eye command waiting, %u in a last "
                 "attempt", fired, fallbacks);
  return env.finish();
}

// RANDOM DROPS OVER RETRAIN SLOTS
namespace {

enum StressEvent {
  AT_SLOT_START,
  AT_PAUSE,
  AT_LAST_COMMAND,
  AT_END,
  AT_WAITING,
  AT_UNIFORM,
  kStressEvents
};
const char *const kStressNames[kStressEvents] = {
    "slot start", "slice pause", "last command", "slot end", "waiting",
    "uniform"};

// Drops at port events that the controller has no plan kind for. The plan
// waits as a DROP_CYCLE plan with a far delay, and the delay is set once
// the closing command of a slice is taken: the MPR_EXIT after a read-eye
// slice's reads, or a PAT_READ late in a write-eye slice (its last point).
// The controller model would also take maint_ack away after maint_req has
// fallen, and mark the next window a restore window, so the plan of the
// window is withdrawn at the fall.
class SliceTrigger : public Agent {
 public:
  explicit SliceTrigger(CtrlModel &ctrl) : ctrl(ctrl) {}
  int plan = -1;
  int armed = -1;  // plan of the window, of any kind
  unsigned offset = 0;  // edges from the taken command to the drop

  void clk_after_edge(Bench &b) override {
    Vpmr_top *top = b.top;
    bool ack = top->maint_ack;
    if (!top->maint_req && maint_req && armed >= 0) {
      DropPlan &p = ctrl.drops[size_t(armed)];
      if (!p.fired) p.window = 1u << 30;
      armed = plan = -1;
    }
    maint_req = top->maint_req;
    if (ack && !ack_level) {
      ack_rise = b.clk_cycles;
      slot_start = 0;
      reads = writes = 0;
    }
    ack_level = ack;
    bool taken = req_level && top->trn_gnt;
    int op = cmd_level & 0xF;
    req_level = top->trn_req;
    cmd_level = top->trn_cmd;
    if (!ack || ctrl.windows.empty() || ctrl.windows.back().restore) return;
    if (!slot_start && top->trn_req && (top->trn_cmd & 0xF) == ctrl::kMprExit)
      slot_start = b.clk_cycles;
    if (!taken || !slot_start) return;
    if (op == ctrl::kMprRead) reads++;
    if (op == ctrl::kPatWrite) writes++;
    bool closing = (op == ctrl::kMprExit && reads) ||
                   (op == ctrl::kPatRead &&
                    (writes >= 8 || b.clk_cycles - slot_start >= kLate));
    if (!closing || plan < 0) return;
    DropPlan &p = ctrl.drops[size_t(plan)];
    if (p.fired) return;
    p.delay = unsigned(b.clk_cycles - ack_rise) + std::max(1u, offset);
    plan = -1;
  }

 private:
  static const uint64_t kLate = 270;  // a point's reads past here are late
  CtrlModel &ctrl;
  bool maint_req = false;
  bool ack_level = false;
  bool req_level = false;
  uint8_t cmd_level = 0;
  uint64_t ack_rise = 0;
  uint64_t slot_start = 0;
  unsigned reads = 0;
  unsigned writes = 0;
};

// one retrain of the test, from its CTRL.RETRAIN write to its end
struct Retrain {
  int lane = 0;
  bool started = false;
  bool ended = false;
  bool passed = false;
  size_t first = 0;  // log index of its first window, once in RETRAINING
  size_t last = 0;
  unsigned attempt = 0;  // last ATTEMPT polled while it ran
};

// a fired drop whose outcome waits for the windows after it
struct StressDrop {
  int window = -1;  // dropped grant in the controller's log
  StressEvent event = AT_UNIFORM;
  unsigned part = 0;     // commands of the tracker's part, from the reference
  bool in_part = false;  // dropped before the tracker had taken them all
  bool done = false;
};

}  // namespace

// One or two lanes at a time are retrained on CTRL.RETRAIN, through the
// read eye, write eye and both refreshes. Windows are granted 1 to 8 cycles
// after maint_req, commands with a probability drawn per window from 0.3 to
// 0.9. A share of the windows, drawn per seed, has an early drop near a
// slot boundary (the slot's start, a slice's pause, its closing command,
// the end of the slot), while a slice command waits, or anywhere in the
// window, and a fifth of the drops is followed by one in the next window.
// The restore window is granted 1 to 8 edges after the drop.
// Checked at the ports and between windows:
// - every window closes within the bound of the slot
// - the restore window takes no command after a write-eye slot (the
//   controller model flags any but an open mode's exit), and it returns the
//   lane to its working codes
// - a drop inside the tracker's part leaves the next slot its slice
// - after a drop the next slot runs a slice or walks the lane to its
//   last-good codes, and after a walk the retry runs with ATTEMPT one
//   higher, or the lane falls back after its last attempt
// - ATTEMPT changes only when a step or a retry starts, and keeps the last
//   step's value when a retrain ends
// - every retrain ends in RETRAIN_OK or a fallback within the recovery bound
// - the tracking reference agrees on every window of the other lanes
PMR_TEST(drop_stress) {
  DropBench t(args.seed);
  MissionEnv &env = t.env;
  Bench &b = env.bench;
  env.ctrl.cfg.ack_min = 1;
  env.ctrl.cfg.ack_max = 8;
  env.ctrl.cfg.ack_long_prob = 0.0;
  SliceTrigger trigger(env.ctrl);
  b.add_agent(&trigger);
  if (!t.start()) return env.finish();

  std::mt19937_64 &rng = env.rng;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const unsigned retry_max = PMR_RETRY_CFG_RESET & PMR_RETRY_MAX_MASK;
  const unsigned kNever = 1u << 30;
  unsigned sweep = (b.apb_read(PMR_SWEEP) >> 8) & 0xFFu;
  sweep = std::min(128u, std::max(1u, sweep));
  const unsigned slot_bound = 2 * sweep + 128 * (4 * retry_max + 2);
  const double share = 0.03 + 0.07 * unit(rng);
  const unsigned rounds = args.quick ? 1 : 3;
  b.info("drops in %.0f%% of the windows, recovery bound %u slots",
         100.0 * share, slot_bound);

  std::vector<Retrain> retrains;
  std::vector<StressDrop> fired;
  unsigned armed_kind[kStressEvents] = {};
  unsigned walk_kind[kStressEvents] = {};
  unsigned armed_part = 0;
  unsigned fired_kind[kStressEvents] = {};
  unsigned outcomes = 0, chained = 0, walks = 0, kept = 0;
  int armed = -1;            // plan waiting for its window
  size_t armed_window = 0;   // log index of that window
  StressEvent armed_event = AT_UNIFORM;
  size_t quiet_until = 0;    // no drop planned before this log index
  bool chain_next = false;   // a drop planned in the next window for sure
  unsigned last_length = 600;

  auto retraining = [&](const StatusPoll &p, int lane) {
    return PMR_LANE_RETRAINING(p.lane_state, lane) != 0;
  };

  // OUTCOME OF ONE DROP
  // The restore windows that follow it, then two tracking windows.
  auto judge = [&](StressDrop &d) {
    const std::vector<WindowRecord> &w = env.ctrl.windows;
    int r = d.window + 1;
    bool chain = false;
    while (r < int(w.size()) && w[r].restore && w[r].early) {
      chain = true;
      r++;
    }
    if (r >= int(w.size()) || !w[r].restore || !w[r].req_fall) return false;
    int w1 = t.tracking_after(r, 1), w2 = t.tracking_after(r, 2);
    const StatusPoll *before = t.poll_after(d.window - 1);
    const StatusPoll *restored = t.poll_after(r);
    const StatusPoll *walked = t.poll_after(w1);
    const StatusPoll *retried = t.poll_after(w2);
    bool met = (w1 >= 0 && w[w1].early) || (w2 >= 0 && w[w2].early);
    if (!met && (w2 < 0 || !w[w2].req_fall)) return false;
    d.done = true;
    uint64_t at = w[d.window].ack_fall;
    if (w[r].commands && restored &&
        PMR_RECOV_STATE(restored->recov) == PMR_RECOV_WREYE)
      env.fail("drop at cycle %llu (%s): the restore window granted at %llu "
               "took %u commands after a write-eye slot",
               (unsigned long long)at, kStressNames[d.event],
               (unsigned long long)w[r].ack_rise, w[r].commands);
    if (!before || !restored || !walked || !retried || chain || met) {
      chained++;
      return true;
    }
    int lane = -1;
    for (int l = 0; l < dram::kLanes; l++)
      if (retraining(*before, l) && retraining(*restored, l)) lane = l;
    if (lane < 0) return true;
    outcomes++;

    if (!t.lane_on(lane, *restored, false))
      env.fail("drop at cycle %llu (%s): lane %d on codes %s after the restore "
               "window (closed by cycle %llu), its working codes are %s",
               (unsigned long long)at, kStressNames[d.event], lane,
               t.lane_codes(lane, restored->codes).c_str(),
               (unsigned long long)restored->cycle,
               t.lane_targets(lane, *restored, false).c_str());

    unsigned previous = PMR_RECOV_ATTEMPT(before->recov);
    unsigned shown = PMR_RECOV_ATTEMPT(restored->recov);
    bool after_walk = d.window > 0 && !w[d.window - 1].slot_commands;

    // a drop inside the tracker's part comes before the slot
    if (d.in_part && !after_walk && !w[w1].slot_commands &&
        retraining(*walked, lane))
      env.fail("drop at cycle %llu (%s) after %u of the tracker's %u "
               "commands, before the slot: the next slot (granted at %llu) "
               "ran no slice", (unsigned long long)at, kStressNames[d.event],
               w[d.window].commands, d.part, (unsigned long long)w[w1].ack_rise);

    // A slice that goes on keeps the attempt, or shows 0 for a step that
    // started in the dropped window.
    if (w[w1].slot_commands) {
      kept++;
      if (shown != previous && shown != 0)
        env.fail("drop at cycle %llu (%s): RECOV_STATUS 0x%08x before the "
                 "dropped window and 0x%08x after its restore window, and "
                 "the next slot (granted at %llu) runs a slice with no walk",
                 (unsigned long long)at, kStressNames[d.event], before->recov,
                 restored->recov, (unsigned long long)w[w1].ack_rise);
      return true;
    }
    if (!retraining(*walked, lane)) return true;  // ended, judged below
    walks++;
    walk_kind[d.event]++;
    if (!t.lane_on(lane, *walked, true))
      env.fail("drop at cycle %llu (%s): lane %d on codes %s after the walk "
               "slot granted at %llu, its last-good codes are %s",
               (unsigned long long)at, kStressNames[d.event], lane,
               t.lane_codes(lane, walked->codes).c_str(),
               (unsigned long long)w[w1].ack_rise,
               t.lane_targets(lane, *walked, true).c_str());

    // A cut slice is judged before its restore window ends, so its retry
    // shows from then on (1 for a step that started in the dropped window). A walk
    // cut before it ended, or a slot cut before its slice began, is made
    // again with the attempt as it was. The retry runs after the walk.
    bool sliced = w[d.window].slot_commands > 0;
    bool retry = shown >= 1 && (shown == previous + 1 || shown == 1);
    bool again = shown == previous && !sliced;
    if (sliced && shown == previous && previous >= retry_max) {
      env.fail("drop at cycle %llu (%s) in the last attempt: lane %d still "
               "in RETRAINING after the walk granted at %llu, RECOV_STATUS "
               "0x%08x", (unsigned long long)at, kStressNames[d.event], lane,
               (unsigned long long)w[w1].ack_rise, walked->recov);
      return true;
    }
    if ((!retry && !again) || PMR_RECOV_ATTEMPT(walked->recov) != shown) {
      env.fail("drop at cycle %llu (%s): RECOV_STATUS 0x%08x before the "
               "dropped window (%s), 0x%08x after its restore window and "
               "0x%08x after the walk slot",
               (unsigned long long)at, kStressNames[d.event], before->recov,
               sliced ? "a slice cut" : "no slice command", restored->recov,
               walked->recov);
      return true;
    }
    if (!w[w2].slot_commands ||
        PMR_RECOV_ATTEMPT(retried->recov) != shown ||
        PMR_RECOV_STATE(retried->recov) != PMR_RECOV_STATE(walked->recov))
      env.fail("drop at cycle %llu (%s): after the walk the slot granted at "
               "%llu ran %s and left RECOV_STATUS 0x%08x (0x%08x after the "
               "walk), where the retry runs there with that ATTEMPT",
               (unsigned long long)at, kStressNames[d.event],
               (unsigned long long)w[w2].ack_rise, slot_text(w[w2]).c_str(),
               retried->recov, walked->recov);
    return true;
  };

  // ATTEMPT BETWEEN TWO POLLS
  // It holds within a step but for a retry, one higher, and for the next
  // step, which starts at 0. After a retrain it keeps the value of its last
  // step.
  auto check_attempt = [&](const StatusPoll &prev, const StatusPoll &cur) {
    unsigned a0 = PMR_RECOV_ATTEMPT(prev.recov);
    unsigned a1 = PMR_RECOV_ATTEMPT(cur.recov);
    for (Retrain &r : retrains) {
      if (!r.started || r.ended) continue;
      bool was = retraining(prev, r.lane), is = retraining(cur, r.lane);
      if (was && !is && a1 != r.attempt)
        env.fail("RECOV_STATUS 0x%08x once the retrain of lane %d ended "
                 "(window granted at %llu), where ATTEMPT keeps %u, the "
                 "attempt of its last step", cur.recov, r.lane,
                 (unsigned long long)env.ctrl.windows[cur.windows - 1].ack_rise,
                 r.attempt);
      // a dropped window is judged with its drop
      if (!was || !is || env.ctrl.windows[cur.windows - 1].restore) continue;
      bool same = PMR_RECOV_STATE(prev.recov) == PMR_RECOV_STATE(cur.recov);
      if (a1 != a0 && a1 != 0 && !(a1 == a0 + 1 && same))
        env.fail("RECOV_STATUS from 0x%08x to 0x%08x over the window granted "
                 "at %llu in the retrain of lane %d", prev.recov, cur.recov,
                 (unsigned long long)env.ctrl.windows[cur.windows - 1].ack_rise,
                 r.lane);
    }
  };

  // END OF A RETRAIN
  auto check_end = [&](Retrain &r, const StatusPoll &cur) {
    r.ended = true;
    r.last = cur.windows;
    bool fallback = cur.lane_fallback >> r.lane & 1u;
    size_t used = r.last - r.first;
    unsigned without = 0, cut = 0;
    for (size_t i = r.first; i < r.last; i++) {
      const WindowRecord &w = env.ctrl.windows[i];
      if (w.restore) without++;
      else if (w.early) cut++;
    }
    size_t bound = slot_bound + without + 2 * cut + 1;
    b.info("retrain of lane %d ended in %s after %zu windows (%u restore, %u "
           "cut), ATTEMPT %u", r.lane, fallback ? "a fallback" : "RETRAIN_OK",
           used, without, cut, PMR_RECOV_ATTEMPT(cur.recov));
    if (used > bound)
      env.fail("retrain of lane %d took %zu windows, above the bound of %zu",
               r.lane, used, bound);
    if (fallback) {
      if (!(cur.sticky & PMR_STK_FALLBACK))
        env.fail("lane %d in LANE_FALLBACK with STICKY 0x%04x", r.lane,
                 cur.sticky);
      return;
    }
    r.passed = true;
    if (!(cur.sticky & PMR_STK_RETRAIN_OK) || !PMR_LANE_TRACKED(cur.lane_state, r.lane))
      env.fail("retrain of lane %d out of RETRAINING with STICKY 0x%04x, "
               "LANE_STATE 0x%04x and no fallback", r.lane, cur.sticky,
               cur.lane_state);
    b.apb_write(PMR_STICKY, PMR_STK_RETRAIN_OK);
    env.rejoin(r.lane);
  };

  // PLAN OF THE NEXT WINDOW
  auto plan_next = [&](const StatusPoll &cur) {
    bool running = false;
    for (const Retrain &r : retrains)
      running = running || (r.started && !r.ended && retraining(cur, r.lane));
    bool chain = chain_next;
    chain_next = false;
    if (!running) return;
    if (!chain && (cur.windows < quiet_until || unit(rng) >= share)) return;
    bool write = PMR_RECOV_STATE(cur.recov) == PMR_RECOV_WREYE;
    StressEvent e = StressEvent(rng() % kStressEvents);
    DropPlan p;
    p.window = env.ctrl.mission_grants;
    p.restore_delay = 1 + unsigned(rng() % 8);
    switch (e) {
      case AT_SLOT_START:
        p.event = DROP_PART_END;
        p.skip = unsigned(env.ref.preview().commands.size());
        p.delay = unsigned(rng() % 6);
        break;
      case AT_PAUSE:
      case AT_END:
        if (write) {
          p.event = DROP_PAUSE;
          p.skip = kSliceBudget + 4;
          p.delay = e == AT_PAUSE ? unsigned(rng() % 4) : 3 + unsigned(rng() % 8);
        } else {
          p.event = DROP_CYCLE;
          p.delay = kNever;
          trigger.offset = e == AT_PAUSE ? 1 + unsigned(rng() % 4)
                                         : 3 + unsigned(rng() % 10);
        }
        break;
      case AT_LAST_COMMAND:
        p.event = DROP_CYCLE;
        p.delay = kNever;
        trigger.offset = 1 + unsigned(rng() % 3);
        break;
      case AT_WAITING:
        p.event = DROP_WAITING;
        p.opcodes = opcode_bit(ctrl::kMprEnter) | opcode_bit(ctrl::kMprRead) |
                    opcode_bit(ctrl::kMprExit) | opcode_bit(ctrl::kPatWrite) |
                    opcode_bit(ctrl::kPatRead);
        p.delay = unsigned(rng() % 4);
        break;
      default:
        p.event = DROP_CYCLE;
        p.delay = 1 + unsigned(rng() % last_length);
        break;
    }
    env.ctrl.drops.push_back(p);
    armed = int(env.ctrl.drops.size()) - 1;
    armed_window = cur.windows;
    armed_event = e;
    armed_part = unsigned(env.ref.preview().commands.size());
    armed_kind[e]++;
    trigger.armed = armed;
    if (p.event == DROP_CYCLE && p.delay == kNever) trigger.plan = armed;
  };

  t.on_poll = [&] {
    const StatusPoll &cur = t.polls.back();
    const std::vector<WindowRecord> &w = env.ctrl.windows;
    env.ctrl.cfg.gnt_prob = 0.3 + 0.6 * unit(rng);
    const WindowRecord &closed = w[cur.windows - 1];
    if (!closed.restore && !closed.early && closed.slot_start)
      last_length = std::max<unsigned>(50, unsigned(closed.length()));

    // the plan of the window just ended
    if (armed >= 0 && cur.windows > armed_window) {
      DropPlan &p = env.ctrl.drops[size_t(armed)];
      if (p.fired) {
        StressDrop d;
        for (size_t i = armed_window; i < w.size(); i++)
          if (w[i].drop == armed) d.window = int(i);
        d.event = armed_event;
        d.part = armed_part;
        d.in_part = d.window >= 0 && w[size_t(d.window)].commands < armed_part;
        fired_kind[armed_event]++;
        fired.push_back(d);
        // The two slots that judge a drop stay clear, but a fifth of the
        // drops is followed by one in the next slot, the walk slot when the
        // drop failed an attempt.
        quiet_until = cur.windows + 2;
        chain_next = unit(rng) < 0.2;
      } else {
        p.window = kNever;
      }
      armed = -1;
      trigger.plan = trigger.armed = -1;
    }

    if (t.polls.size() >= 2) check_attempt(t.polls[t.polls.size() - 2], cur);
    for (Retrain &r : retrains) {
      if (r.ended) continue;
      if (!r.started && retraining(cur, r.lane)) {
        r.started = true;
        r.first = cur.windows - 1;
      }
      if (r.started && !retraining(cur, r.lane))
        check_end(r, cur);
      else if (r.started)
        r.attempt = PMR_RECOV_ATTEMPT(cur.recov);
    }
    for (StressDrop &d : fired)
      if (!d.done) judge(d);
    if (armed < 0) plan_next(cur);
  };

  for (unsigned round = 0; round < rounds && !t.limit.hung; round++) {
    unsigned mask = 1u << (rng() % dram::kLanes);
    if (rng() & 1) mask |= 1u << ((__builtin_ctz(mask) + 1 + rng() % 3) % 4);
    size_t from = retrains.size();
    for (int l = 0; l < dram::kLanes; l++) {
      if (!(mask >> l & 1u)) continue;
      env.follow(l, false);
      Retrain r;
      r.lane = l;
      retrains.push_back(r);
    }
    b.apb_write(PMR_LANE_FALLBACK, mask);
    for (int l = 0; l < dram::kLanes; l++)
      if (mask >> l & 1u) b.apb_write(PMR_PI_FALLBACK, 7u << (3 * l));
    b.apb_write(PMR_CTRL, PMR_CTRL_RETRAIN | PMR_CTRL_RETRAIN_LANES(mask));
    b.info("round %u: lanes 0x%x queued", round, mask);

    // each retrain within its bound, counted in windows
    uint64_t most = uint64_t(2 * slot_bound + 200) * t.cfg.interval;
    bool ended = t.run_polled(most, [&] {
      for (size_t i = from; i < retrains.size(); i++) {
        const Retrain &r = retrains[i];
        if (!r.ended) {
          if (r.started && env.ctrl.windows.size() - r.first > 2 * slot_bound)
            return true;
          return false;
        }
      }
      return true;
    });
    if (t.limit.hung) {
      t.report_hang("a window after a drop in a retrain slot never ended");
      break;
    }
    for (size_t i = from; i < retrains.size(); i++)
      if (!retrains[i].ended)
        env.fail("retrain of lane %d not ended after %llu cycles%s",
                 retrains[i].lane, (unsigned long long)most,
                 ended ? "" : " of the round");
  }

  // the last drops judged
  if (!t.limit.hung) t.run_polled(4 * uint64_t(t.cfg.interval), nullptr);
  t.on_poll = nullptr;
  unsigned total = 0, open = 0, passed = 0;
  for (const StressDrop &d : fired) open += !d.done;
  for (const Retrain &r : retrains) passed += r.passed;
  for (int e = 0; e < kStressEvents; e++) {
    total += fired_kind[e];
    b.info("drops at %s: %u of %u planned, %u followed by a walk",
           kStressNames[e], fired_kind[e], armed_kind[e], walk_kind[e]);
  }
  b.info("%u drops: %u judged on a lane in retrain (%u kept the slice, %u "
         "walked), %u met another drop, %u still open; %u of %zu retrains "
         "passed; longest window %llu cycles",
         total, outcomes, kept, walks, chained, open, passed, retrains.size(),
         (unsigned long long)t.limit.longest);
  if (!t.limit.hung && (total < 10 || outcomes < 5))
    env.fail("%u drops fired and %u were judged, too few for the test", total,
             outcomes);
  return env.finish();
}
