#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "../ref/recov_ref.h"
#include "bench.h"
#include "mission_env.h"
#include "../../sw/pmr_regs.h"
#include "sram_inject.h"
#include "train_env.h"

// STATUS.STATE and RECOV_STATUS.RECOV_STATE values
const uint32_t kBootRecheck = 10;
const uint32_t kRecovFallback = 4;

// SETTINGS
const unsigned kWindowInterval = 1000;  // cycles between window requests
const unsigned kPollCycles = 40;
const unsigned kDetectLimit = 2;        // windows from a fault to its flag
const unsigned kNotFlagged = ~0u;       // latency of a fault never flagged
const double kDriftStepsPerCycle = 1.0 / 20000.0;

// MAINTENANCE WINDOWS
// The controller model grants the windows. This log follows its grant
// records and keeps the rise of maint_ack of every grant and the end of
// every closed one: the fall of maint_req, an early drop or a reset.
class WindowLog : public Agent {
 public:
  explicit WindowLog(CtrlModel &ctrl) : ctrl(ctrl) {}

  std::vector<uint64_t> starts;
  std::vector<uint64_t> ends;  // one per closed grant, in order
  // ended windows that started after a cycle
  std::vector<recov_ref::WindowSpan> spans(uint64_t after = 0) const;

  bool open(const Bench &b) const;
  bool idle(const Bench &b) const;
  // grants are withheld while set, and a held request is granted at once
  // when it is cleared
  void withhold(bool hold) { ctrl.cfg.withhold = hold; }

  void clk_after_edge(Bench &b) override;

 private:
  CtrlModel &ctrl;
};

// Every code change of every interpolator, with its cycle
class CodeWatch : public Agent {
 public:
  struct Change {
    uint64_t cycle;
    int pi;
    int code;
  };
  std::vector<Change> changes;

  unsigned moves(int pi, uint64_t from, uint64_t to) const;
  void clk_after_edge(Bench &b) override;

 private:
  int last[PiBank::kPiNum] = {};
  bool known = false;
  uint64_t cycle = 0;
};

// Rises of irq, with an optional action at each
class IrqWatch : public Agent {
 public:
  std::vector<uint64_t> rises;
  std::function<void()> on_rise;
  uint64_t first_after(uint64_t cycle) const;
  void clk_after_edge(Bench &b) override;

 private:
  bool last = false;
};

// Moves the read and write eyes of chosen lanes at a steady rate
class DriftAgent : public Agent {
 public:
  explicit DriftAgent(DramModel &dram) : dram(dram) {}

  double rate[dram::kLanes] = {};  // steps per cycle, either sign
  double moved[dram::kLanes] = {};

  void clk_after_edge(Bench &b) override;

 private:
  DramModel &dram;
  uint64_t cycle = 0;
};

// Register picture of one poll
struct Poll {
  uint64_t cycle = 0;
  uint32_t sticky = 0;
  uint32_t lane_state = 0;
  uint32_t lane_fallback = 0;
  uint32_t recov = 0;
};

class FaultEnv {
 public:
  FaultEnv(uint64_t seed, const CtrlConfig &ctrl_config = CtrlConfig());

  TrainEnv train;
  Bench &bench;
  SramInjector sram;
  WindowLog windows;
  CodeWatch codes;
  IrqWatch irq;
  DriftAgent drift;
  // One step per window on every interpolator of a tracked lane, judged
  // from the codes at the ports. Lanes out of tracking are left out.
  StepMonitor steps;

  // MISSION REGISTERS
  uint32_t trk_cfg = PMR_TRK_CFG_RESET | PMR_TRK_TRACK_EN;
  uint32_t interval = kWindowInterval;
  recov_ref::RetryConfig retry;
  uint32_t wdog[recov_ref::kWatchdogs];
  uint32_t irq_en = 0;
  uint32_t lost_limit = PMR_LOST_LIMIT_RESET;
  // distance in steps that a drifting lane outside a fault may keep from its
  // eye center, read DQS and write DQ; the isolation test holds read DQS to
  // the drift target, the others only catch a lane dragged off its eye
  double drift_bound = 3.0;
  double drift_bound_write = 3.0;

  // TRACKING REFERENCE
  // Set before the mission starts, it checks every window of the lanes
  // outside a fault against the tracking reference, from the boot on. A
  // lane leaves it at mark_isolation and comes back once a retrain of it
  // has passed.
  bool track_check = false;
  track_ref::Tracker track;
  WindowWatch track_windows;

  void fail(const char *fmt, ...);
  int finish();
  // length and spacing of the windows with a retrain slot, and the spacing
  // of the points of their slices
  void report_slots();

  void configure();
  // A boot sweep of count indices from a random first one, over eyes 20 to
  // 24 steps wide. Returns the first index.
  int partial_sweep(int count);
  // write and read eye centers of a lane at offsets past the first index of
  // the sweep, with CK/CA on index 0 at phase 0
  void place_eyes(int lane, int first, double write_offset, double read_offset);
  // power-on, a checked boot with tracking off, then tracking on
  void boot_to_mission();
  void start_mission();
  // tables and working indices of the step check, from the registers
  void sync_steps();

  // MISSION RUN
  // Polls the status registers every kPollCycles cycles and keeps the cycle
  // at which each sticky bit was first seen since the last clear.
  Poll poll();
  Poll last;
  uint64_t first_seen[16] = {};
  std::function<void(const Poll &)> on_poll;
  std::function<void(unsigned)> on_window_end;  // with the window number
  void run(uint64_t cycles);
  bool run_until(const std::function<bool(const Poll &)> &done,
                 uint64_t max_cycles);
  bool wait_sticky(uint32_t bit, uint64_t max_cycles);
  void clear_sticky(uint32_t bits);
  // waits until no window is requested or open
  bool wait_between_windows(uint64_t max_cycles = 4 * kWindowInterval);
  bool wait_windows(unsigned count);

  // DETECTION LATENCY
  unsigned latency(uint64_t injected, uint64_t detected) const;
  // prints and records the latency of one fault; finish() fails a kind
  // whose worst latency is above the limit
  void report_latency(const std::string &kind, unsigned windows);

  // LANE CHECKS
  // signed distance in steps from an index of read DQS or write DQ to the
  // noise-free center of its eye
  double center_distance(int pi, int index) const;
  // noise-free center check of a lane at the codes its interpolators hold
  bool center_ok(int l) const;
  unsigned center_fail_mask() const;
  int working(int pi);
  int last_good(int pi);
  // the lane's three interpolators sit on their last-good codes
  void check_parked(int l, const char *when);
  // read DQS and write DQ of a lane sit inside the noise-free eyes, on
  // their working codes
  void check_centered(int l, const char *when);

  // ISOLATION
  // Snapshot of the working codes outside the lanes of a fault, so that
  // check_isolation can tell whether they moved.
  void mark_isolation(unsigned fault_lanes);
  void check_isolation(const char *when);
  // the same rule on the working indices at the end of every window, for
  // the isolated lanes that have stayed tracked since the mark
  void watch_isolation(unsigned window);
  // a new boot sets new working codes, so the marks of the last one end
  void end_isolation() { isolated_lanes = 0; }

  std::map<std::string, unsigned> worst_latency;

 private:
  void step_to_poll();
  void start_track_check();
  void track_window(track_ref::WindowLog &log);
  void track_rejoin(uint32_t lane_state);
  void track_follow(int lane, bool on);
  struct Rejoin {
    bool pending = false;
    uint64_t after = 0;  // last poll that saw the lane out of tracking
    uint64_t by = 0;     // first poll that saw it tracked again
    track_ref::LaneSetup setup;
    int work[3] = {};
  };
  Rejoin rejoins[dram::kLanes];
  void apply_rejoin(track_ref::Tracker &tracker, int lane);
  size_t track_cmd = 0;
  size_t track_read = 0;
  unsigned track_problems = 0;
  uint32_t track_left = 0;     // lanes taken out of the reference
  uint32_t track_dropped = 0;  // of those, lanes seen out of tracking since
  void follow_tracked(uint32_t lane_state);
  uint32_t steps_tracked = 0;
  std::vector<std::string> messages;
  unsigned isolated_lanes = 0;
  uint64_t isolation_cycle = 0;
  unsigned isolation_tracked = 0;
  uint32_t isolation_reported = 0;  // interpolators already failed
  int isolation_index[PiBank::kPiNum] = {};
  double worst_isolation_read = 0.0;
  double worst_isolation_write = 0.0;
  double ahead_sum_read = 0.0;  // distance in the direction of the drift
  double ahead_sum_write = 0.0;
  unsigned ahead_count = 0;
  std::vector<bool> retry_windows;  // a poll saw RECOV_STATUS.ATTEMPT above 0
  uint32_t track_reported = 0;  // interpolators off the tracking reference
  unsigned windows_seen = 0;
};

// STATUS CHECKS
// WDOG_STATUS equal to want, and STICKY.WDOG set exactly when want is not 0
void expect_watchdogs(FaultEnv &env, uint32_t want, const char *when);
void expect_sticky_bits(FaultEnv &env, uint32_t set, uint32_t clear,
                        const char *when);
// clears STICKY, WDOG_STATUS, LANE_FALLBACK, PI_FALLBACK and PARITY_PI
void clear_status(FaultEnv &env);

// interpolator k (0 write DQS, 1 write DQ, 2 read DQS) of lane l
inline int lane_pi(int l, int k) { return 3 * l + k; }

// a random lane other than the one given
inline int other_lane(Bench &b, int lane) { return (lane + 1 + int(b.rng() % 3)) % dram::kLanes; }
