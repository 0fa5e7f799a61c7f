#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "train_ref.h"

namespace recov_ref {

const int kLanes = 4;
const int kPiNum = 13;
const int kMaxSampleLog2 = 15;

// RETRY_CFG
struct RetryConfig {
  unsigned retry_max = 3;
  unsigned wl_votes_wide = 9;
  unsigned reads_wide = 8;
  unsigned span_wide = 4;
};

// ENGINE STEPS, numbered as their watchdogs WDOG0 to WDOG6
enum Step {
  STEP_CAL = 0,
  STEP_TONE = 1,
  STEP_WL = 2,
  STEP_EYE = 3,
  STEP_TRACK = 4,
  STEP_PORT = 5,
  STEP_MOVE = 6
};
const int kWatchdogs = 7;
const char *step_name(int step);

// Settings of one attempt of a step. Attempt 0 runs with the programmed
// settings and every retry with the widened ones.
struct Attempt {
  int sample_log2 = 14;
  train_ref::Sweep sweep;
  unsigned wl_votes = 5;
  unsigned reads = 4;
  unsigned span = 2;
  bool widened = false;
};
Attempt attempt_settings(const Attempt &programmed, const RetryConfig &cfg,
                         unsigned attempt);
// attempts of one step before its lane or interpolator falls back
unsigned attempts_allowed(const RetryConfig &cfg);

// Tables that passed an earlier attempt are kept, so a retry can only add
// valid flags.
uint32_t valid_after_retry(uint32_t kept, uint32_t retry_valid);

// LANE STATE IN MISSION
struct LaneView {
  bool tracked = true;
  bool faulty = false;
  bool retraining = false;
  bool center_fail = false;
  bool fallback = false;  // LANE_FALLBACK
};

// Expected sticky events, as STICKY bits
struct Events {
  bool lane_fault = false;
  bool retry = false;
  bool fallback = false;
  bool retrain_ok = false;
  bool recal_refused = false;
};

// Recovery decisions of the mission supervisor, fed with what each window
// showed. A retrain is a read eye step and then a write eye step, each
// with its attempts.
class Supervisor {
 public:
  explicit Supervisor(const RetryConfig &cfg, bool recover_en = true);

  // center check verdicts of one window, bit L set for a failing lane
  void window(unsigned center_fail);
  // the attempt of the retrain step in progress has ended
  void step_result(bool passed);
  // a whole retrain has ended, passed or fallen back in one of its steps
  void retrain_end(bool passed, bool write_step = false);
  // software clears LANE_FALLBACK bits or asks for a retrain
  void clear_fallback(unsigned lanes);
  void request_retrain(unsigned lanes);

  LaneView lane(int l) const { return lanes[l]; }
  uint32_t lane_state() const;  // LANE_STATE
  unsigned fallback_mask() const;
  uint32_t pi_fallback() const { return pi_fallen; }
  int retraining() const { return current; }
  bool write_step() const { return in_write; }
  unsigned attempt() const { return attempt_number; }
  unsigned queued() const { return queue; }
  const Events &events() const { return seen; }
  void clear_events() { seen = Events(); }
  unsigned windows() const { return window_count; }
  // window in which lane l was last marked faulty, -1 if never
  int faulty_window(int l) const { return marked[l]; }
  // windows from the first failed center check of the last fault to its
  // marking, as RECOV_STATUS.DETECT
  unsigned detect() const { return last_detect; }

  std::vector<std::string> log;  // decisions in order, for messages

 private:
  RetryConfig cfg;
  bool recover_en;
  LaneView lanes[kLanes];
  bool failed_before[kLanes] = {};
  int first_fail[kLanes];
  int marked[kLanes];
  unsigned queue = 0;  // lanes waiting for a retrain, as a mask
  int current = -1;
  bool in_write = false;
  unsigned attempt_number = 0;
  unsigned window_count = 0;
  unsigned last_detect = 0;
  uint32_t pi_fallen = 0;
  Events seen;

  void update_queue();
  void start_next();
  void finish(bool passed);
  void note(const char *fmt, ...);
};

// DETECTION LATENCY
// Windows that began after an injection, up to and including the window in
// which the sticky bit was set. A window under way at the injection does not
// count, because its center check may have run before the fault.
unsigned detection_windows(const std::vector<uint64_t> &window_starts,
                           uint64_t injected, uint64_t detected);

}  // namespace recov_ref
