#include <cstdint>
#include <vector>

#include "../models/ctrl_model.h"
#include "../../sw/pmr_regs.h"
#include "bench.h"
#include "mission_env.h"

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
  env.power_on();
  env.configure();
  if (!env.boot()) return env.finish();
  env.start_tracking();

  std::vector<unsigned> delays = drop_delays(args.quick);
  unsigned window = 4;
  for (unsigned delay : delays) {
    DropPlan plan;
    plan.window = window;
    plan.event = DROP_CYCLE;
    plan.delay = delay;
    env.ctrl.drops.push_back(plan);
    window += 3;
  }

  // The saves come at one edge a few cycles after the center check's read
  // has retired, wherever the read latency puts it, so drops are also timed
  // from that retirement.
  for (unsigned delay = 0; delay < kRetiredEnd; delay++) {
    DropPlan plan;
    plan.window = window;
    plan.event = DROP_RETIRED;
    plan.delay = delay;
    env.ctrl.drops.push_back(plan);
    window += 3;
  }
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
  if (env.ref.stats.restores < fired)
    env.fail("%u restore windows after %u drops", env.ref.stats.restores, fired);
  if (!(env.bench.apb_read(PMR_STICKY) & PMR_STK_WIN_DROP)) env.fail("STICKY.WIN_DROP clear");
  return env.finish();
}
