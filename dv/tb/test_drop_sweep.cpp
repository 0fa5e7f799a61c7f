#include <algorithm>
#include <cstdint>
#include <vector>

#include "../models/ctrl_model.h"
#include "../../sw/pmr_regs.h"
#include "Vpmr_top.h"
#include "bench.h"
#include "mission_env.h"
#include "pmr_fields.h"

namespace {

const unsigned kEarlyEnd = 120;   // center check and its saves lie in here
const unsigned kLateEnd = 1200;   // past the longest window at reset settings
const unsigned kRetiredEnd = 8;   // the saves follow the center check's read

// Drop delays after the grant, every cycle over the start of a window and
// coarser over the rest of it. The saves of step 3 take a single cycle, which
// moves with the read latency of the center check.
std::vector<unsigned> drop_delays(bool quick) {
  std::vector<unsigned> delays;
  unsigned late_step = quick ? 25 : 15;
  for (unsigned delay = 1; delay < kEarlyEnd; delay++) delays.push_back(delay);
  for (unsigned delay = kEarlyEnd; delay < kLateEnd; delay += late_step) delays.push_back(delay);
  return delays;
}

}  // namespace

// EARLY DROPS ACROSS A WINDOW
// maint_ack is taken back at a delay after the grant that sweeps the whole
// window, one drop in every third window, so that a drop meets every step of
// the window. The tracking reference checks every restore window and the
// windows after it, as in maint_ack_drop.
PMR_TEST(drop_sweep) {
  MissionConfig cfg;
  MissionEnv env(args.seed, cfg);
  if (!env.boot_and_track()) return env.finish();

  // one drop in every third window
  unsigned window = 4;
  auto plan_drop = [&](DropEvent event, unsigned delay) {
    DropPlan plan;
    plan.window = window;
    plan.event = event;
    plan.delay = delay;
    env.ctrl.drops.push_back(plan);
    window += 3;
  };
  std::vector<unsigned> delays = drop_delays(args.quick);
  for (unsigned delay : delays) plan_drop(DROP_CYCLE, delay);

  // The saves come at one edge a few cycles after the center check's read
  // has retired, wherever the read latency puts it, so drops are also timed
  // from that retirement.
  for (unsigned delay = 0; delay < kRetiredEnd; delay++) plan_drop(DROP_RETIRED, delay);
  env.run(uint64_t(window + 4) * cfg.interval);

  // every window outlasts the dense part, so each of its drops must fire
  unsigned fired = 0;
  unsigned early_missed = 0;
  for (const DropPlan &plan : env.ctrl.drops) {
    fired += plan.fired;
    if (!plan.fired && (plan.event == DROP_RETIRED || plan.delay < kEarlyEnd)) early_missed++;
  }
  env.bench.info("%u of %zu drops fired, delays 1 to %u cycles after the grant", fired,
                 env.ctrl.drops.size(), delays.back());
  if (early_missed)
    env.fail("%u drops within %u cycles of the grant or timed from a read did not fire", early_missed,
             kEarlyEnd);
  // Every fired plan is an early drop, and the design answers each early
  // drop with one restore window, so the counts must match exactly.
  unsigned early = 0;
  unsigned unanswered = 0;
  const std::vector<WindowRecord> &windows = env.ctrl.windows;
  for (size_t i = 0; i < windows.size(); i++) {
    if (!windows[i].mission || !windows[i].early) continue;
    early++;
    if (i + 1 == windows.size() || !windows[i + 1].restore) unanswered++;
  }
  if (early != fired) env.fail("%u windows dropped early by %u drops", early, fired);
  if (unanswered) env.fail("%u early drops not followed by a restore grant", unanswered);
  if (env.ref.stats.restores != fired)
    env.fail("%u restore windows after %u drops", env.ref.stats.restores, fired);
  if (!(env.bench.apb_read(PMR_STICKY) & PMR_STK_WIN_DROP)) env.fail("STICKY.WIN_DROP clear");
  return env.finish();
}

// DROPS AROUND THE SAVES OF A MOVE
namespace {

// Arms one drop, timed from the retire edge of the center-check read, in a
// tracking window whose step 1 changed a code. The raw codes that step 1
// reached and those the restore window left are kept for each drop.
class SaveDropArm : public Agent {
 public:
  SaveDropArm(CtrlModel &ctrl, const std::vector<unsigned> &delays) : ctrl(ctrl), delays(delays) {}

  struct Armed {
    unsigned delay = 0;
    size_t plan = 0;
    uint64_t grant = 0;
    int before[PiBank::kPiNum] = {};
    int moved[PiBank::kPiNum] = {};
    int restored[PiBank::kPiNum] = {};
    bool closed = false;  // the restore window has ended
  };
  std::vector<Armed> armed;
  unsigned gap = 3;  // grants between a restore window and the next drop

  bool done() const { return armed.size() == delays.size() && armed.back().closed; }

  void clk_after_edge(Bench &bench) override {
    int code[PiBank::kPiNum];
    for (int pi = 0; pi < PiBank::kPiNum; pi++)
      code[pi] = gray_to_binary(pi_code_field(bench.top->pi_code, pi));

    if (ctrl.windows.size() != grants_seen) {
      grants_seen = ctrl.windows.size();
      const WindowRecord &w = ctrl.windows.back();
      watching = w.mission && !w.restore && grants_seen >= quiet_until && armed.size() < delays.size();
      step_one = true;
      commands_at_grant = ctrl.cmds.size();
      std::copy(code, code + PiBank::kPiNum, at_grant);
      if (w.restore && !armed.empty() && !armed.back().closed) restore_open = true;
    }

    // restore window of the last drop
    if (restore_open && !bench.top->maint_req) {
      Armed &a = armed.back();
      std::copy(code, code + PiBank::kPiNum, a.restored);
      a.closed = true;
      restore_open = false;
      quiet_until = grants_seen + gap;
    }

    // step 1 ends with the first command of the window
    if (watching && step_one) {
      if (ctrl.cmds.size() != commands_at_grant || ctrl.windows.back().early) {
        step_one = false;
        bool moved = false;
        for (int pi = 0; pi < dram::kPiCkca; pi++)
          moved = moved || (pi % 3 != 0 && last[pi] != at_grant[pi]);
        if (moved) arm(last);
      }
    }
    std::copy(code, code + PiBank::kPiNum, last);
  }

 private:
  CtrlModel &ctrl;
  std::vector<unsigned> delays;
  size_t grants_seen = 0;
  size_t quiet_until = 0;
  size_t commands_at_grant = 0;
  bool watching = false;
  bool step_one = false;
  bool restore_open = false;
  int at_grant[PiBank::kPiNum] = {};
  int last[PiBank::kPiNum] = {};

  void arm(const int *moved) {
    Armed a;
    a.delay = delays[armed.size()];
    a.plan = ctrl.drops.size();
    a.grant = ctrl.windows.back().ack_rise;
    std::copy(at_grant, at_grant + PiBank::kPiNum, a.before);
    std::copy(moved, moved + PiBank::kPiNum, a.moved);
    armed.push_back(a);
    DropPlan plan;
    plan.window = ctrl.mission_grants - 1;
    plan.event = DROP_RETIRED;
    plan.delay = a.delay;
    ctrl.drops.push_back(plan);
    watching = false;
  }
};

}  // namespace

// maint_ack falls at the third to seventh edges after the edge at which the
// center-check read retired, in windows whose step 1 moved a code. The saves
// are made at the fourth, so drops at the fifth to seventh keep them and the
// restore window returns the moved interpolators to their new codes. A steady
// drift of every read eye makes moves frequent.
PMR_TEST(drop_after_saves) {
  MissionConfig cfg;
  MissionEnv env(args.seed, cfg);
  if (!env.boot_and_track()) return env.finish();

  const double kRate = 1.0 / 5000;  // steps per cycle
  const uint64_t kHorizon = 2000000;
  env.drift_read_eyes(kRate, kHorizon);

  // the fifth edge first, then the sweep around it
  const std::vector<unsigned> delays = {4, 2, 3, 5, 6};
  SaveDropArm arm(env.ctrl, delays);
  env.bench.add_agent(&arm);
  env.run_past(kHorizon, [&] { return arm.done(); });
  if (!arm.done()) {
    env.fail("%zu of %zu drops after a move came in %llu cycles", arm.armed.size(), delays.size(),
             (unsigned long long)kHorizon);
    return env.finish();
  }

  // codes after the restore window against the single save edge
  const unsigned kSaveEdge = 4;
  for (const SaveDropArm::Armed &a : arm.armed) {
    const DropPlan &plan = env.ctrl.drops[a.plan];
    unsigned edge = a.delay + 1;
    bool kept = edge > kSaveEdge;
    env.bench.info("drop at edge %u after the retire edge (cycle %llu, window granted at %llu): %s", edge,
                   (unsigned long long)plan.cycle, (unsigned long long)a.grant,
                   kept ? "saves kept" : "no saves");
    for (int pi = 0; pi < dram::kPiCkca; pi++) {
      if (pi % 3 == 0 || a.moved[pi] == a.before[pi]) continue;
      int want = kept ? a.moved[pi] : a.before[pi];
      env.bench.info("  pi %d raw code %d before, %d after step 1, %d after the restore window", pi,
                     a.before[pi], a.moved[pi], a.restored[pi]);
      if (a.restored[pi] != want)
        env.fail("drop at edge %u after the center-check read retired: pi %d on raw code %d after the "
                 "restore window, expected %d",
                 edge, pi, a.restored[pi], want);
    }
  }
  return env.finish();
}
