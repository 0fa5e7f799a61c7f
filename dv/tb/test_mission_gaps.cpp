#include <algorithm>
#include <cstdint>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "../models/ctrl_model.h"
#include "../../sw/pmr_regs.h"
#include "Vpmr_top.h"
#include "bench.h"
#include "drop_bench.h"
#include "mission_env.h"

using namespace drop_bench;

namespace {

const unsigned kNever = 1u << 30;
const unsigned kLanePis = 3 * dram::kLanes;

// Every lane interpolator on the raw code of its WORK index, codes as the
// ports showed them at the close of a window and WORK read now. The write
// DQS of a lane is never moved in mission and checks as well.
bool lanes_home(DropBench &t, const int *codes, const char *when) {
  MissionEnv &env = t.env;
  bool ok = true;
  for (int pi = 0; pi < int(kLanePis); pi++) {
    uint32_t work = env.bench.apb_read(PMR_WORK(pi));
    int want = t.raw_of(pi, int(PMR_WORK_INDEX(work)));
    if (codes[pi] == want) continue;
    ok = false;
    env.fail("%s: pi %d on raw code %d, its working index %u is raw code %d",
             when, pi, codes[pi], PMR_WORK_INDEX(work), want);
  }
  return ok;
}

// Commands taken in [from, to], as opcodes
std::vector<int> opcodes_between(const CtrlModel &ctrl, uint64_t from,
                                 uint64_t to) {
  std::vector<int> ops;
  for (const CmdRecord &c : ctrl.cmds)
    if (c.cycle >= from && c.cycle <= to) ops.push_back(c.cmd & 0xF);
  return ops;
}

// Arms a second plan in the restore window of a first one, once the first
// has fired, and withdraws it when the restore window closes without it.
// Also keeps the DRAM mode at the first drop.
class RestoreDrop : public Agent {
 public:
  explicit RestoreDrop(MissionEnv &env) : env(env) {}
  int first = -1;
  DropPlan second;
  int armed = -1;
  dram::Mode mode = dram::MODE_NONE;

  void clk_after_edge(Bench &b) override {
    CtrlModel &ctrl = env.ctrl;
    bool req = b.top->maint_req;
    if (first >= 0 && armed < 0 && ctrl.drops[size_t(first)].fired) {
      mode = env.dram.mode;
      second.window = ctrl.mission_grants;
      ctrl.drops.push_back(second);
      armed = int(ctrl.drops.size()) - 1;
    }
    if (armed >= 0 && req_level && !req && !ctrl.drops[size_t(armed)].fired)
      ctrl.drops[size_t(armed)].window = kNever;
    req_level = req;
  }

 private:
  MissionEnv &env;
  bool req_level = false;
};

}  // namespace

// DROP OF A RESTORE WINDOW
// A lane is kept in a retrain on CTRL.RETRAIN, so that windows have slots
// and read-eye slices leave the DRAM in MPR mode. In each round a window is
// dropped just after a strobe (a walk in progress), in MPR mode, or at a
// random cycle, and its restore window is dropped in turn, a few cycles
// after its grant, with a step of its return waiting for its strobe or just
// after a strobe. The restore window after that must send exactly the exit of the
// mode left open at the first drop and no other command, close with the
// DRAM in neither mode, and leave every lane interpolator on its working
// code.
PMR_TEST(drop_restore_again) {
  DropBench t(args.seed);
  MissionEnv &env = t.env;
  Bench &b = env.bench;
  env.ctrl.cfg.ack_min = 3;
  env.ctrl.cfg.ack_max = 8;
  env.ctrl.cfg.ack_long_prob = 0.0;
  RestoreDrop chain(env);
  b.add_agent(&chain);
  if (!t.start()) return env.finish();

  int lane = int(env.rng() % dram::kLanes);
  env.follow(lane, false);
  b.apb_write(PMR_CTRL, PMR_CTRL_RETRAIN | PMR_CTRL_RETRAIN_LANES(1u << lane));
  if (!t.wait_retraining(lane)) {
    if (t.limit.hung) t.report_hang("before the first drop");
    env.fail("lane %d never in RETRAINING", lane);
    return env.finish();
  }

  const char *const kFirst[3] = {"in a walk", "MPR mode", "cycle"};
  const char *const kSecond[3] = {"cycle", "pending strobe", "in a walk"};
  const unsigned rounds = args.quick ? 6 : 12;
  unsigned chained[3] = {}, modes = 0;
  for (unsigned round = 0; round < rounds && !t.limit.hung; round++) {
    t.requeue(lane);
    int kind = int(round % 3);
    DropPlan p;
    p.window = env.ctrl.mission_grants;
    p.restore_delay = 1 + unsigned(env.rng() % 6);
    if (kind == 0) {
      p.event = DROP_STROBE;
      p.delay = unsigned(env.rng() % 2);
    } else if (kind == 1) {
      p.event = DROP_MPR;
      p.delay = 1 + unsigned(env.rng() % 6);
    } else {
      p.event = DROP_CYCLE;
      p.delay = 1 + unsigned(env.rng() % 40);
    }
    DropPlan second;
    int later = int(env.rng() % 3);
    const DropEvent kLater[3] = {DROP_CYCLE, DROP_PENDING, DROP_STROBE};
    second.event = kLater[later];
    second.delay = later ? 0 : 1 + unsigned(env.rng() % 4);
    second.restore_delay = 1 + unsigned(env.rng() % 6);
    chain.second = second;
    chain.armed = -1;
    env.ctrl.drops.push_back(p);
    chain.first = int(env.ctrl.drops.size()) - 1;

    // the restore window after the dropped one closes normally
    const std::vector<WindowRecord> &w = env.ctrl.windows;
    int last = -1;
    bool came = t.run_polled(200 * uint64_t(t.cfg.interval), [&] {
      if (chain.armed < 0) return false;
      const DropPlan &c = env.ctrl.drops[size_t(chain.armed)];
      if (!c.fired) return c.window == kNever;
      for (size_t i = 0; i < w.size(); i++)
        if (w[i].restore && !w[i].early && w[i].req_fall &&
            w[i].ack_rise > c.cycle)
          last = int(i);
      return last >= 0;
    });
    if (t.limit.hung) {
      t.report_hang("a window after a dropped restore window never ended");
      break;
    }
    const DropPlan &a = env.ctrl.drops[size_t(chain.first)];
    if (!came || last < 0) {
      // The first plan never came, or its restore window ended before the
      // second. Both are withdrawn and the round is skipped.
      if (!a.fired) env.ctrl.drops[size_t(chain.first)].window = kNever;
      if (chain.armed >= 0) env.ctrl.drops[size_t(chain.armed)].window = kNever;
      chain.first = chain.armed = -1;
      int r = a.fired ? t.restore_of(a) : -1;
      b.info("round %u (%s, then %s): no chain, first drop %s at %llu, its "
             "restore window %llu cycles long", round, kFirst[kind],
             kSecond[later], a.fired ? "fired" : "not fired",
             (unsigned long long)a.cycle,
             (unsigned long long)(r >= 0 ? w[size_t(r)].length() : 0));
      t.run(2 * uint64_t(t.cfg.interval), nullptr);
      continue;
    }
    const DropPlan &c = env.ctrl.drops[size_t(chain.armed)];
    const WindowRecord &end = w[size_t(last)];
    chained[kind]++;
    bool mpr = chain.mode == dram::MODE_MPR;
    modes += mpr;
    b.info("round %u: drop (%s) at cycle %llu in mode %d, restore window "
           "dropped (%s) at cycle %llu, next restore granted at %llu and "
           "closed at %llu",
           round, kFirst[kind], (unsigned long long)a.cycle, int(chain.mode),
           kSecond[later], (unsigned long long)c.cycle,
           (unsigned long long)end.ack_rise, (unsigned long long)end.req_fall);
    chain.first = chain.armed = -1;

    // exactly the exit of the open mode, and nothing else
    std::vector<int> ops = opcodes_between(env.ctrl, a.cycle, end.req_fall);
    unsigned exits = 0, others = 0;
    for (int op : ops) {
      if (op == ctrl::kMprExit) exits++;
      else others++;
    }
    if (others || exits != (mpr ? 1u : 0u))
      env.fail("drop at cycle %llu with the DRAM in mode %d and its restore "
               "window dropped at %llu: %u MPR_EXIT and %u other commands "
               "taken up to the close of the next restore window at %llu",
               (unsigned long long)a.cycle, int(chain.mode),
               (unsigned long long)c.cycle, exits, others,
               (unsigned long long)end.req_fall);
    if (env.dram.mode != dram::MODE_NONE)
      env.fail("DRAM in mode %d after the restore window closed at %llu",
               int(env.dram.mode), (unsigned long long)end.req_fall);
    lanes_home(t, t.polls.back().codes,
               "after a dropped restore window and the next one");
    t.run(3 * uint64_t(t.cfg.interval), nullptr);
  }

  unsigned total = chained[0] + chained[1] + chained[2];
  b.info("%u chains: %u in a walk, %u in MPR mode, %u at a cycle; %u with "
         "MPR open",
         total, chained[0], chained[1], chained[2], modes);
  if (!t.limit.hung && (!chained[0] || !chained[1] || !modes))
    env.fail("too few chains: %u in a walk, %u in MPR mode, %u with MPR open",
             chained[0], chained[1], modes);
  return env.finish();
}

// DROP AT THE FALL OF MAINT_REQ
namespace {

// Drives a plan so that maint_ack falls at a chosen edge after the window
// went quiet, with no command request, every read retired, no strobe
// pending and the last strobe SETTLE cycles old. The edge from which it has been quiet
// is kept, and so is the edge of the fall of maint_req after it. With
// closing set, only the quiet after the closing MPR_EXIT of a read-eye
// slice counts, because the tracker's part and the points of a slice have
// quiet spells of their own.
class FallTrigger : public Agent {
 public:
  explicit FallTrigger(CtrlModel &ctrl) : ctrl(ctrl) {}
  int plan = -1;
  unsigned offset = 0;        // edges from the quiet start to the drop
  uint64_t quiet_from = 0;    // 0 while busy
  uint64_t fall = 0;          // last fall of maint_req
  uint64_t fall_quiet = 0;    // quiet start at that fall
  bool fall_slot = false;     // that window had a slot command
  uint64_t fired_quiet = 0;   // quiet start at the drop of the plan
  bool closing = false;
  bool fall_closed = false;   // the window of the last fall had closed its
                              // slice

  void clk_after_edge(Bench &b) override {
    Vpmr_top *top = b.top;
    uint64_t edge = b.clk_cycles;
    bool req = top->maint_req;
    bool ack = top->maint_ack;
    if (req && ack && !ack_level) {
      quiet_from = 0;
      slot_reads = 0;
      closed = false;
      seen_cmds = ctrl.cmds.size();
    }
    ack_level = ack;
    for (; seen_cmds < ctrl.cmds.size(); seen_cmds++) {
      if (ctrl.windows.empty() || !ctrl.windows.back().slot_start) continue;
      int op = ctrl.cmds[seen_cmds].cmd & 0xF;
      if (op == ctrl::kMprRead) slot_reads++;
      if (op == ctrl::kMprExit && slot_reads) closed = true;
    }
    bool busy = top->trn_req || (top->pi_update & 0x1FFF);
    for (int pi = 0; pi < PiBank::kPiNum; pi++) {
      int code = port_code(b, pi);
      if (code != codes[pi]) pending[pi] = true;
      if (top->pi_update >> pi & 1u) pending[pi] = false;
      codes[pi] = code;
      busy = busy || pending[pi];
    }
    if (top->pi_update & 0x1FFF) last_strobe = edge;
    size_t recent = std::min<size_t>(ctrl.reads.size(), 4);
    for (size_t i = ctrl.reads.size() - recent; i < ctrl.reads.size(); i++)
      for (int l = 0; l < dram::kLanes; l++)
        if (!ctrl.reads[i].retired[l]) busy = true;
    if (edge < last_strobe + ctrl.cfg.settle) busy = true;
    if (busy || (closing && !closed)) quiet_from = 0;
    else if (!quiet_from) quiet_from = edge + 1;

    if (req_level && !req) {
      fall = edge;
      fall_quiet = quiet_before;
      fall_slot = !ctrl.windows.empty() && ctrl.windows.back().slot_start;
      fall_closed = closed;
      // only the window that the plan is armed for withdraws it
      if (plan >= 0 && armed(ctrl.drops[size_t(plan)])) {
        if (!ctrl.drops[size_t(plan)].fired)
          ctrl.drops[size_t(plan)].window = kNever;
        plan = -1;
      }
    }
    quiet_before = quiet_from;
    req_level = req;

    if (plan < 0 || !req || !ack) return;
    DropPlan &p = ctrl.drops[size_t(plan)];
    if (p.fired) {
      plan = -1;
      return;
    }
    if (!armed(p) || ctrl.windows.back().restore) return;
    // due at edge quiet_from + offset, the plan counting from the grant
    if (quiet_from) {
      p.delay = unsigned(quiet_from + offset - ctrl.windows.back().ack_rise);
      fired_quiet = quiet_from;
    } else {
      p.delay = kNever;
    }
  }

 private:
  CtrlModel &ctrl;
  bool req_level = false;
  bool ack_level = false;
  uint64_t quiet_before = 0;
  uint64_t last_strobe = 0;
  size_t seen_cmds = 0;
  unsigned slot_reads = 0;
  bool closed = false;
  int codes[PiBank::kPiNum] = {};
  bool armed(const DropPlan &p) const {
    return p.window < kNever && ctrl.mission_grants >= p.window + 1;
  }
  bool pending[PiBank::kPiNum] = {};
};

}  // namespace

// Tracking windows without a slot, then windows with a read-eye slice of a
// retrain on CTRL.RETRAIN, whose closing MPR_EXIT ends the slot. Windows are
// first watched to learn how many edges after
// the window went quiet maint_req falls (L). maint_ack is then dropped L
// edges after the window goes quiet, which is the edge at which maint_req
// falls, and L - 1 edges after it, the edge before. The controller's
// release after a fall has no delay in this test, so maint_ack also falls
// at the edge after the fall of maint_req in every other window.
// A drop at an edge at which maint_req is still high is an early drop
// (interface note, section Mission, Early drop and restore window). The
// controller model fails a fall of maint_req before the restore grant, and
// the mission checks count the dropped window and its restore window in
// TRK_STATUS.WINDOWS, expect WIN_DROP and repeat the window number. The
// restore window must take no command but the exit of an open mode and
// leave the DRAM in neither mode. A window whose maint_req fell first has
// ended normally, and no restore window may follow it.
PMR_TEST(drop_at_fall) {
  DropBench t(args.seed);
  MissionEnv &env = t.env;
  Bench &b = env.bench;
  env.ctrl.cfg.ack_min = 3;
  env.ctrl.cfg.ack_max = 8;
  env.ctrl.cfg.ack_long_prob = 0.0;
  env.ctrl.cfg.release_max = 0;
  FallTrigger trigger(env.ctrl);
  b.add_agent(&trigger);
  if (!t.start()) return env.finish();

  const unsigned per_phase = args.quick ? 8 : 16;
  int lane = -1;
  for (int phase = 0; phase < 2 && !t.limit.hung; phase++) {
    const char *what = phase ? "slot window" : "tracking window";
    trigger.closing = phase == 1;
    if (phase) {
      lane = int(env.rng() % dram::kLanes);
      env.follow(lane, false);
      b.apb_write(PMR_CTRL,
                  PMR_CTRL_RETRAIN | PMR_CTRL_RETRAIN_LANES(1u << lane));
      if (!t.wait_retraining(lane)) {
        env.fail("lane %d never in RETRAINING", lane);
        break;
      }
    }

    // learn L from windows of the phase's kind
    std::vector<unsigned> seen;
    uint64_t last_fall = trigger.fall;
    t.run(40 * uint64_t(t.cfg.interval), [&] {
      if (trigger.fall != last_fall) {
        last_fall = trigger.fall;
        const WindowRecord &w = env.ctrl.windows.back();
        if (bool(trigger.fall_slot) == bool(phase) && !w.restore &&
            !w.early && trigger.fall_quiet &&
            (!phase || trigger.fall_closed))
          seen.push_back(unsigned(trigger.fall - trigger.fall_quiet));
      }
      return seen.size() >= 6;
    });
    if (seen.size() < 6) {
      env.fail("%s: only %zu windows to learn from", what, seen.size());
      continue;
    }
    std::sort(seen.begin(), seen.end());
    unsigned fall_after = seen[seen.size() / 2];
    b.info("%s: maint_req falls %u to %u edges after the window went quiet, "
           "median %u",
           what, seen.front(), seen.back(), fall_after);

    unsigned at_fall = 0, before = 0, normal = 0;
    for (unsigned i = 0; i < per_phase && !t.limit.hung; i++) {
      if (phase) t.requeue(lane);
      unsigned offset = fall_after - (i % 2);
      DropPlan p;
      p.window = env.ctrl.mission_grants;
      p.event = DROP_CYCLE;
      p.delay = kNever;
      p.restore_delay = 2 + unsigned(env.rng() % 4);
      env.ctrl.drops.push_back(p);
      int index = int(env.ctrl.drops.size()) - 1;
      trigger.plan = index;
      trigger.offset = offset;
      size_t from_window = env.ctrl.windows.size();

      // the planned window closes, by a fall or by the drop
      bool kind_ok = true;
      t.run(10 * uint64_t(t.cfg.interval), [&] {
        return env.ctrl.drops[size_t(index)].fired ||
               env.ctrl.drops[size_t(index)].window == kNever;
      });
      const DropPlan &d = env.ctrl.drops[size_t(index)];
      if (!d.fired && d.window != kNever) {
        // no read-eye slice came to close, the write eye has begun
        env.ctrl.drops[size_t(index)].window = kNever;
        trigger.plan = -1;
        b.info("%s: no slice closed in 10 windows", what);
        break;
      }
      if (!d.fired) {
        // maint_req fell first, an ordinary end
        normal++;
        b.info("%s closed at %llu, %llu edges after it went quiet, before "
               "the drop %u edges after", what,
               (unsigned long long)trigger.fall,
               (unsigned long long)(trigger.fall_quiet
                                        ? trigger.fall - trigger.fall_quiet
                                        : 0),
               offset);
        t.run(2 * uint64_t(t.cfg.interval), nullptr);
        for (size_t k = from_window; k < env.ctrl.windows.size(); k++)
          if (env.ctrl.windows[k].restore)
            env.fail("%s closed at %llu: a restore window followed it, "
                     "granted at %llu",
                     what, (unsigned long long)trigger.fall,
                     (unsigned long long)env.ctrl.windows[k].ack_rise);
        continue;
      }
      unsigned after = unsigned(d.cycle - trigger.fired_quiet);
      const WindowRecord *cut = nullptr;
      for (size_t k = from_window; k < env.ctrl.windows.size(); k++)
        if (env.ctrl.windows[k].drop == index) cut = &env.ctrl.windows[k];
      kind_ok = cut && bool(cut->slot_start) == bool(phase);
      if (kind_ok && after == fall_after) at_fall++;
      else if (kind_ok && after + 1 == fall_after) before++;

      // the restore window, and the window after it
      DropBench::Follow f;
      if (!t.await_follow(d, "a window after a drop at the fall never ended",
                          f))
        break;
      const WindowRecord &r = env.ctrl.windows[size_t(f.restore)];
      b.info("%s: drop at cycle %llu, %u edges after the window went quiet "
             "(falls after %u), restore granted at %llu and closed at %llu "
             "with %u commands; %s%s",
             what, (unsigned long long)d.cycle, after, fall_after,
             (unsigned long long)r.ack_rise, (unsigned long long)r.req_fall,
             r.commands, cut ? slot_text(*cut).c_str() : "",
             kind_ok ? "" : " (in a window of the other kind)");
      std::vector<int> ops = opcodes_between(env.ctrl, d.cycle, r.req_fall);
      unsigned others = 0;
      for (int op : ops) others += op != ctrl::kMprExit;
      if (others)
        env.fail("drop at cycle %llu: %u commands other than MPR_EXIT taken "
                 "up to the close of its restore window at %llu",
                 (unsigned long long)d.cycle, others,
                 (unsigned long long)r.req_fall);
      if (env.dram.mode != dram::MODE_NONE)
        env.fail("DRAM in mode %d after the restore window closed at %llu",
                 int(env.dram.mode), (unsigned long long)r.req_fall);
    }
    b.info("%s: %u drops at the edge of the fall, %u at the edge before, %u "
           "windows ended first",
           what, at_fall, before, normal);
    if (!t.limit.hung && (!at_fall || !before))
      env.fail("%s: %u drops at the edge at which maint_req falls and %u at "
               "the edge before, at least one of each needed",
               what, at_fall, before);
  }
  return env.finish();
}

// RECALIBRATION BEFORE THE FIRST SLOT OF A RETRAIN
namespace {

// Edges at which init_done and maint_req fell, and maint_req rises after
// the fall of init_done
class FallWatch : public Agent {
 public:
  uint64_t init_fall = 0;
  uint64_t req_fall = 0;
  bool req_at_fall = false;  // maint_req high at the edge init_done fell
  unsigned rises_after = 0;

  void clk_after_edge(Bench &b) override {
    bool init = b.top->init_done, req = b.top->maint_req;
    if (init_level && !init) {
      init_fall = b.clk_cycles;
      req_at_fall = req_level;
    }
    if (req_level && !req) req_fall = b.clk_cycles;
    if (!req_level && req && init_fall) rises_after++;
    init_level = init;
    req_level = req;
  }
  void clear() { init_fall = req_fall = rises_after = 0; }

 private:
  bool init_level = false;
  bool req_level = false;
};

// A recalibration written while the controller withholds the grant of the
// window that would hold the slot. Checks the outcome of the section Window
// protocol and the section Requests during a boot, a retrain or a window,
// and runs the new boot to DONE. Tracking is switched off once the request
// has fallen, so that it starts again from a write after the boot.
bool recalibrate(DropBench &t, FallWatch &falls, const char *what) {
  MissionEnv &env = t.env;
  Bench &b = env.bench;
  size_t windows = env.ctrl.windows.size();
  falls.clear();
  env.begin_boot();
  b.apb_write(PMR_CTRL, PMR_CTRL_BOOT | PMR_CTRL_WL_EN | PMR_CTRL_RDEYE_EN |
                            PMR_CTRL_WREYE_EN);
  uint64_t written = b.clk_cycles;
  if (!b.run_until([&] { return falls.init_fall != 0; }, 400000)) {
    env.fail("%s: init_done still high %llu cycles after the recalibration "
             "was written", what, (unsigned long long)(b.clk_cycles - written));
    return false;
  }
  b.info("%s: recalibration written at %llu, init_done fell at %llu with a "
         "request %s", what, (unsigned long long)written,
         (unsigned long long)falls.init_fall,
         falls.req_at_fall ? "waiting for its grant" : "not yet raised");
  if (!falls.req_at_fall)
    env.fail("%s: no request waited for its grant when init_done fell", what);
  if (env.ctrl.windows.size() != windows)
    env.fail("%s: a window was granted at %llu while the grant was withheld",
             what, (unsigned long long)env.ctrl.windows.back().ack_rise);
  b.run_clk(4);
  env.ctrl.cfg.withhold = false;
  if (b.top->maint_req || (falls.req_fall && falls.req_fall > falls.init_fall + 1))
    env.fail("%s: the ungranted request fell at %llu, init_done at %llu",
             what, (unsigned long long)falls.req_fall,
             (unsigned long long)falls.init_fall);
  b.apb_write(PMR_TRK_CFG, t.cfg.settings.trk_cfg(false, t.cfg.recover));

  // the commands of the new boot only
  uint64_t limit = b.clk_cycles + 100000;
  while (PMR_STATUS_STATE(b.apb_read(PMR_STATUS)) == PMR_BOOT_RECHECK &&
         b.clk_cycles < limit)
    b.run_clk(64);
  if (b.clk_cycles >= limit)
    env.fail("%s: STATUS still RECHECK after init_done fell", what);
  env.ctrl.clear_log();
  if (!env.await_boot()) return false;
  if (falls.rises_after)
    env.fail("%s: maint_req rose %u times between the fall of init_done and "
             "the end of the new boot", what, falls.rises_after);
  if (env.ctrl.windows.size() != windows)
    env.fail("%s: %zu windows granted from the recalibration to DONE", what,
             env.ctrl.windows.size() - windows);

  // a new boot clears the queue, the faults and the retrain
  uint32_t state = b.apb_read(PMR_LANE_STATE);
  uint32_t recov = b.apb_read(PMR_RECOV_STATUS);
  if ((state & 0xFF0u) || (state & 0xFu) != 0xFu ||
      PMR_RECOV_STATE(recov) != PMR_RECOV_IDLE)
    env.fail("%s: LANE_STATE 0x%04x and RECOV_STATUS 0x%08x after the new "
             "boot, where every lane is tracked and no lane is faulty, queued "
             "or in a retrain", what, state, recov);
  return true;
}

// the windows of the controller's log from index on with a slot command
void expect_no_slot(DropBench &t, size_t from, const char *what) {
  const std::vector<WindowRecord> &w = t.env.ctrl.windows;
  for (size_t i = from; i < w.size(); i++)
    if (w[i].slot_start)
      t.env.fail("%s: the window granted at %llu after the new boot has %s",
                 what, (unsigned long long)w[i].ack_rise,
                 slot_text(w[i]).c_str());
}

}  // namespace

// Two cases of a retrain cut by a recalibration before its lane gets a slot.
// - Two lanes are queued on CTRL.RETRAIN. Once the retrain of the lower one
//   has ended, the higher one is in RETRAINING and waits for its first
//   slot, and the controller withholds every grant from then on.
// - One lane is queued on CTRL.RETRAIN from IDLE, between two windows, so
//   that the slot is requested, and every grant is withheld at once.
// CTRL.BOOT is then written, with the tone present, and passes RECHECK. The
// request that waits for its grant must fall at the edge after init_done,
// no window may be requested up to DONE, and the new boot must leave every
// lane tracked, none faulty, queued or in a retrain, and RECOV_STATE IDLE.
// Tracking is then enabled again, and no window after it may hold a slot.
PMR_TEST(recal_before_slot) {
  DropBench t(args.seed);
  MissionEnv &env = t.env;
  Bench &b = env.bench;
  env.ctrl.cfg.ack_min = 3;
  env.ctrl.cfg.ack_max = 8;
  env.ctrl.cfg.ack_long_prob = 0.0;
  FallWatch falls;
  b.add_agent(&falls);
  if (!t.start()) return env.finish();

  // CANCEL OF A CHOSEN LANE
  int first = int(env.rng() % (dram::kLanes - 1));
  int second = first + 1 + int(env.rng() % (dram::kLanes - 1 - first));
  env.follow(first, false);
  env.follow(second, false);
  b.apb_write(PMR_CTRL, PMR_CTRL_RETRAIN |
                            PMR_CTRL_RETRAIN_LANES((1u << first) | (1u << second)));
  b.info("lanes %d and %d queued", first, second);
  bool chosen = t.run_polled(4000 * uint64_t(t.cfg.interval), [&] {
    const StatusPoll &p = t.polls.back();
    if (PMR_LANE_RETRAINING(p.lane_state, second)) {
      env.ctrl.cfg.withhold = true;
      return true;
    }
    return false;
  });
  if (t.limit.hung) {
    t.report_hang("in the retrain of the first lane");
    return env.finish();
  }
  if (!chosen) {
    env.fail("lane %d never in RETRAINING after lane %d", second, first);
    return env.finish();
  }
  const StatusPoll &p = t.polls.back();
  size_t chosen_at = p.windows;
  b.info("lane %d in RETRAINING at cycle %llu (RECOV_STATUS 0x%08x), "
         "grants withheld", second, (unsigned long long)p.cycle, p.recov);
  if (PMR_LANE_RETRAINING(p.lane_state, first))
    env.fail("lanes %d and %d both in RETRAINING", first, second);
  if (env.ctrl.windows.size() > chosen_at &&
      env.ctrl.windows.back().slot_start)
    env.fail("lane %d had a slot before the recalibration", second);
  if (!recalibrate(t, falls, "chosen lane")) return env.finish();
  size_t from = env.ctrl.windows.size();
  env.start_tracking();
  env.run(6 * uint64_t(t.cfg.interval));
  expect_no_slot(t, from, "chosen lane");

  // CANCEL OF A REQUESTED SLOT
  int lane = int(env.rng() % dram::kLanes);
  env.follow(lane, false);
  b.apb_write(PMR_CTRL, PMR_CTRL_RETRAIN | PMR_CTRL_RETRAIN_LANES(1u << lane));
  env.ctrl.cfg.withhold = true;
  b.run_clk(8);
  uint32_t recov = b.apb_read(PMR_RECOV_STATUS);
  uint32_t state = b.apb_read(PMR_LANE_STATE);
  b.info("lane %d queued at cycle %llu, grants withheld (RECOV_STATUS "
         "0x%08x, LANE_STATE 0x%04x)", lane, (unsigned long long)b.clk_cycles,
         recov, state);
  if (PMR_LANE_TRACKED(state, lane) || PMR_LANE_RETRAINING(state, lane) ||
      PMR_RECOV_STATE(recov) != PMR_RECOV_WAIT)
    env.fail("lane %d queued: LANE_STATE 0x%04x and RECOV_STATUS 0x%08x, "
             "where it waits, untracked and not yet in RETRAINING", lane,
             state, recov);
  if (!recalibrate(t, falls, "requested slot")) return env.finish();
  from = env.ctrl.windows.size();
  env.start_tracking();
  env.run(6 * uint64_t(t.cfg.interval));
  expect_no_slot(t, from, "requested slot");
  return env.finish();
}

// RANDOM DROPS IN RETRAINS STARTED BY FAULTS
// In each round one lane is given a fault that fails its center check. Its
// read eye or its write eye vanishes, or a sampler bit sticks. The tracker
// flags the lane after two failed checks and retrains it (RECOVER_EN). The
// fault is cleared as the retrain starts, except in the last round of the
// full form, where it stays and the lane must fall back. Windows are
// granted 1 to 8 cycles after the request, commands at a probability drawn
// per window, and 3 to 10 % of the windows of a retrain (drawn per seed),
// but none in the last attempt of a step, are dropped at a random cycle, at a waiting slice command, at a write-eye
// pause, between the tracker's part and the slot, in MPR mode or with a
// strobe pending, restore windows 1 to 8 edges later. Every window closes
// within the bound of a slot, every restore window leaves the lane on its
// working codes, and every retrain ends within the recovery bound of the
// section Retrain in mission, in RETRAIN_OK with the lane tracked and no
// longer faulty, or in a fallback when the fault stays.
PMR_TEST(drop_stress_fault) {
  DropBench t(args.seed);
  MissionEnv &env = t.env;
  Bench &b = env.bench;
  env.ctrl.cfg.ack_min = 1;
  env.ctrl.cfg.ack_max = 8;
  env.ctrl.cfg.ack_long_prob = 0.0;
  if (!t.start()) return env.finish();

  std::mt19937_64 &rng = env.rng;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const unsigned retry_max = PMR_RETRY_CFG_RESET & PMR_RETRY_MAX_MASK;
  unsigned sweep = (b.apb_read(PMR_SWEEP) >> 8) & 0xFFu;
  sweep = std::min(128u, std::max(1u, sweep));
  const unsigned slot_bound = 2 * sweep + 128 * (4 * retry_max + 2);
  const double share = 0.03 + 0.07 * unit(rng);
  const unsigned rounds = args.quick ? 2 : 4;
  const char *const kFaults[3] = {"read eye vanished", "write eye vanished",
                                  "stuck bit"};
  b.info("drops in %.0f%% of the windows, recovery bound %u slots",
         100.0 * share, slot_bound);

  int lane = -1;
  bool waiting = false;  // the fault is in, the lane not yet in RETRAINING

  int armed = -1;
  size_t armed_at = 0;
  unsigned fired = 0, restores = 0;
  std::vector<size_t> dropped;  // log index of each dropped window
  auto plan_next = [&](const StatusPoll &cur) {
    if (armed >= 0 && cur.windows > armed_at) {
      DropPlan &p = env.ctrl.drops[size_t(armed)];
      if (p.fired) {
        fired++;
        for (size_t i = armed_at; i < env.ctrl.windows.size(); i++)
          if (env.ctrl.windows[i].drop == armed) dropped.push_back(i);
      } else {
        p.window = kNever;
      }
      armed = -1;
    }
    env.ctrl.cfg.gnt_prob = 0.3 + 0.6 * unit(rng);
    // The last attempt of a step is kept free of drops, so that a lane
    // whose fault has cleared cannot fall back on drops alone.
    if (waiting || armed >= 0 || !PMR_LANE_RETRAINING(cur.lane_state, lane) ||
        PMR_RECOV_ATTEMPT(cur.recov) >= retry_max || unit(rng) >= share)
      return;
    DropPlan p;
    p.window = env.ctrl.mission_grants;
    p.restore_delay = 1 + unsigned(rng() % 8);
    switch (rng() % 6) {
      case 0:
        p.event = DROP_WAITING;
        p.opcodes = opcode_bit(ctrl::kMprEnter) | opcode_bit(ctrl::kMprRead) |
                    opcode_bit(ctrl::kMprExit) | opcode_bit(ctrl::kPatWrite) |
                    opcode_bit(ctrl::kPatRead);
        p.delay = unsigned(rng() % 4);
        break;
      case 1:
        p.event = DROP_PAUSE;
        p.skip = kSliceBudget + 4;
        p.delay = unsigned(rng() % 8);
        break;
      case 2:
        p.event = DROP_PART_END;
        p.skip = unsigned(env.ref.preview().commands.size());
        p.delay = unsigned(rng() % 6);
        break;
      case 3:
        p.event = DROP_MPR;
        p.delay = 1 + unsigned(rng() % 20);
        break;
      case 4:
        p.event = DROP_PENDING;
        p.delay = unsigned(rng() % 2);
        break;
      default:
        p.event = DROP_CYCLE;
        p.delay = 1 + unsigned(rng() % 800);
        break;
    }
    env.ctrl.drops.push_back(p);
    armed = int(env.ctrl.drops.size()) - 1;
    armed_at = cur.windows;
  };

  // a restore window that closed leaves the lane on its working codes
  t.on_poll = [&] {
    const StatusPoll &cur = t.polls.back();
    const WindowRecord &w = env.ctrl.windows[cur.windows - 1];
    if (lane >= 0 && w.restore && !w.early && cur.work[3 * lane] >= 0) {
      restores++;
      if (!t.lane_on(lane, cur, false))
        env.fail("lane %d on codes %s after the restore window granted at "
                 "%llu, its working codes are %s", lane,
                 t.lane_codes(lane, cur.codes).c_str(),
                 (unsigned long long)w.ack_rise,
                 t.lane_targets(lane, cur, false).c_str());
    }
    if (lane >= 0) plan_next(cur);
  };

  for (unsigned round = 0; round < rounds && !t.limit.hung; round++) {
    bool stays = !args.quick && round + 1 == rounds;
    int kind = int(rng() % 3);
    lane = int(rng() % dram::kLanes);
    // The lane leaves the tracking reference and the step check with its
    // fault, because its flagging and its first slot are the design's own.
    env.follow(lane, false);
    DramLane &d = env.dram.lane[lane];
    if (kind == 0) d.rd_vanished = true;
    if (kind == 1) d.wr_vanished = true;
    if (kind == 2) {
      d.dq_stuck_bit = int(rng() % 8);
      d.dq_stuck_value = int(rng() & 1);
    }
    b.apb_write(PMR_STICKY, PMR_STK_RETRAIN_OK | PMR_STK_FALLBACK |
                                PMR_STK_LANE_FAULT);
    b.info("round %u: lane %d %s%s", round, lane, kFaults[kind],
           stays ? ", for good" : "");
    waiting = true;
    if (!t.run_polled(40 * uint64_t(t.cfg.interval), [&] {
          return PMR_LANE_RETRAINING(t.polls.back().lane_state, lane) != 0;
        })) {
      if (t.limit.hung) t.report_hang("before the retrain");
      env.fail("lane %d never in RETRAINING after its fault", lane);
      break;
    }
    waiting = false;
    size_t first = t.polls.back().windows - 1;
    uint32_t sticky = b.apb_read(PMR_STICKY);
    if (!(sticky & PMR_STK_LANE_FAULT))
      env.fail("lane %d retrained with no LANE_FAULT (STICKY 0x%04x)", lane,
               sticky);
    if (!stays) {
      d.rd_vanished = d.wr_vanished = false;
      d.dq_stuck_bit = -1;
    }

    uint64_t most = uint64_t(2 * slot_bound + 200) * t.cfg.interval;
    bool ended = t.run_polled(most, [&] {
      return !PMR_LANE_RETRAINING(t.polls.back().lane_state, lane);
    });
    if (t.limit.hung) {
      t.report_hang("a window after a drop in a retrain never ended");
      break;
    }
    if (!ended) {
      env.fail("retrain of lane %d not ended after %llu cycles", lane,
               (unsigned long long)most);
      break;
    }
    const StatusPoll &cur = t.polls.back();
    size_t used = cur.windows - first;
    unsigned without = 0, cut = 0;
    for (size_t i = first; i < cur.windows; i++) {
      const WindowRecord &w = env.ctrl.windows[i];
      if (w.restore) without++;
      else if (w.early) cut++;
    }
    size_t bound = slot_bound + without + 2 * cut + 1;
    bool fallback = cur.lane_fallback >> lane & 1u;
    b.info("retrain of lane %d ended in %s after %zu windows (%u restore, %u "
           "cut), bound %zu", lane, fallback ? "a fallback" : "RETRAIN_OK",
           used, without, cut, bound);
    if (used > bound)
      env.fail("retrain of lane %d took %zu windows, above the bound of %zu",
               lane, used, bound);
    if (stays) {
      if (!fallback || !(cur.sticky & PMR_STK_FALLBACK))
        env.fail("lane %d kept its fault through its retrain: LANE_FALLBACK "
                 "0x%x, STICKY 0x%04x, where it falls back", lane,
                 cur.lane_fallback, cur.sticky);
      break;
    }
    if (fallback || !(cur.sticky & PMR_STK_RETRAIN_OK) ||
        !PMR_LANE_TRACKED(cur.lane_state, lane) ||
        PMR_LANE_FAULTY(cur.lane_state, lane))
      env.fail("retrain of lane %d with its fault cleared ended with "
               "LANE_FALLBACK 0x%x, STICKY 0x%04x, LANE_STATE 0x%04x, where "
               "it passes and the lane is tracked and not faulty", lane,
               cur.lane_fallback, cur.sticky, cur.lane_state);
    else
      env.rejoin(lane);
    t.run_polled(3 * uint64_t(t.cfg.interval), nullptr);
  }

  t.on_poll = nullptr;
  b.info("%u drops in fault retrains, %u restore windows checked, longest "
         "window %llu cycles", fired, restores,
         (unsigned long long)t.limit.longest);
  if (!t.limit.hung && (fired < rounds || restores < rounds))
    env.fail("%u drops and %u restore windows, too few for the test", fired,
             restores);
  return env.finish();
}

// COUNTERS AT 65,535 CYCLES
namespace {

// MissionConfig of the test, with the largest WINDOW_INTERVAL
MissionConfig longest_interval() {
  MissionConfig cfg;
  cfg.interval = PMR_TRK_INTERVAL_MASK;
  return cfg;
}

}  // namespace

// WINDOW_INTERVAL at 65,535, with the window and command-port watchdogs
// set to their largest budget. Every rise of maint_req must come 65,535
// cycles after the one before, or as soon as the rule of the section Window
// protocol lets it. A grant is then withheld for 70,000 cycles, so that the
// next rise falls due while the window is still requested, and must come
// once the window has ended and been released. Then trn_gnt is held low
// for 70,000 cycles inside a window, and TRK_STATUS.WIN_LEN_MAX must read
// 65,535 (section Window status), no watchdog may expire, and the next
// windows must run as before.
PMR_TEST(window_saturation) {
  MissionConfig cfg = longest_interval();
  cfg.watchdog = 120000000;
  MissionEnv env(args.seed, cfg);
  Bench &b = env.bench;
  const uint64_t kHold = 70000;
  env.ctrl.cfg.ack_long_prob = 0.0;
  env.power_on();
  env.configure();
  b.apb_write(PMR_WDOG(PMR_WDOG_WIN), PMR_WDOG_BUDGET_MASK);
  b.apb_write(PMR_WDOG(PMR_WDOG_PORT), PMR_WDOG_BUDGET_MASK);
  if (!env.boot()) return env.finish();
  env.start_tracking();
  env.run(3 * uint64_t(cfg.interval) + 1000);

  // a grant withheld past the interval
  b.run_until([&] { return b.top->maint_req && !b.top->maint_ack; },
              2 * uint64_t(cfg.interval));
  env.ctrl.cfg.withhold = true;
  uint64_t held_from = b.clk_cycles;
  size_t rises = env.ctrl.req_rises.size();
  env.run(kHold);
  env.ctrl.cfg.withhold = false;
  b.info("grant withheld from cycle %llu to %llu", (unsigned long long)held_from,
         (unsigned long long)b.clk_cycles);
  if (env.ctrl.req_rises.size() != rises)
    env.fail("maint_req rose %zu times while its window waited for the grant",
             env.ctrl.req_rises.size() - rises);
  env.run(2 * uint64_t(cfg.interval));
  const WindowRecord *held = nullptr;
  for (const WindowRecord &w : env.ctrl.windows)
    if (w.req_rise <= held_from && w.ack_rise >= held_from + kHold) held = &w;
  if (!held) {
    env.fail("no grant after the withheld one");
  } else {
    uint64_t next = 0;
    for (uint64_t r : env.ctrl.req_rises)
      if (r > held->req_fall && !next) next = r;
    uint64_t free_at = std::max(held->req_fall, held->ack_fall);
    b.info("withheld window requested at %llu, granted at %llu, closed at "
           "%llu; next request at %llu", (unsigned long long)held->req_rise,
           (unsigned long long)held->ack_rise,
           (unsigned long long)held->req_fall, (unsigned long long)next);
    if (!next || next > free_at + kPrepareCycles + 2)
      env.fail("after the withheld window (released at %llu) maint_req rose "
               "at %llu, where it is due once the window is released and the "
               "next one prepared (within %llu cycles)",
               (unsigned long long)free_at, (unsigned long long)next,
               (unsigned long long)kPrepareCycles);
  }

  // a window held open past 65,535 cycles
  b.run_until([&] { return b.top->maint_req && b.top->maint_ack; },
              2 * uint64_t(cfg.interval));
  env.ctrl.cfg.gnt_prob = 0.0;
  uint64_t stalled_from = b.clk_cycles;
  b.run_until([&] { return b.top->trn_req != 0; }, 2000);
  env.run(kHold);
  env.ctrl.cfg.gnt_prob = 0.7;
  env.run(2 * uint64_t(cfg.interval));
  uint32_t status = b.apb_read(PMR_TRK_STATUS);
  uint32_t wdog = b.apb_read(PMR_WDOG_STATUS);
  uint64_t longest = 0;
  for (const WindowRecord &w : env.ctrl.windows)
    longest = std::max(longest, w.length());
  b.info("grants stopped at cycle %llu for %llu cycles; longest window %llu "
         "cycles, TRK_STATUS 0x%08x, WDOG_STATUS 0x%02x",
         (unsigned long long)stalled_from, (unsigned long long)kHold,
         (unsigned long long)longest, status, wdog);
  if (longest <= 65535)
    env.fail("longest window %llu cycles, the test needs one above 65,535",
             (unsigned long long)longest);
  if (PMR_TRK_WIN_LEN_MAX(status) != 65535)
    env.fail("TRK_STATUS.WIN_LEN_MAX %u after a window of %llu cycles, where "
             "it saturates at 65,535", PMR_TRK_WIN_LEN_MAX(status),
             (unsigned long long)longest);
  if (wdog)
    env.fail("WDOG_STATUS 0x%02x with every budget above the hold", wdog);
  return env.finish();
}
