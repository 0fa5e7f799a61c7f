#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "../models/ctrl_model.h"
#include "train_ref.h"

namespace recov_ref {

const int kLanes = 4;
const int kPiNum = 13;
const int kMaxSampleLog2 = 15;
const int kSlicePoints = 8;
const int kRefreshMargin = 8;  // refresh points beyond each edge, attempt 0
const int kWideSlices = 16;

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
// attempts of one step before its interpolators fall back
unsigned attempts_allowed(const RetryConfig &cfg);
// SWEEP_COUNT and READS as they act
int effective_count(int sweep_count);
unsigned effective_reads(unsigned reads);

// Tables that passed an earlier attempt are kept, so a retry can only add
// valid flags.
uint32_t valid_after_retry(uint32_t kept, uint32_t retry_valid);

// Lanes of each attempt of a boot step: attempt 0 runs on every lane given,
// each retry on the lanes that failed the attempt before. fails(attempt,
// lanes) gives the failing lanes of one attempt.
struct StepPlan {
  std::vector<unsigned> lanes;  // per attempt
  unsigned fallen = 0;          // lanes failing the last attempt
};
template <typename Fails>
StepPlan plan_step(unsigned lanes, const RetryConfig &cfg, Fails fails) {
  StepPlan plan;
  for (unsigned attempt = 0; lanes && attempt < attempts_allowed(cfg);
       attempt++) {
    plan.lanes.push_back(lanes);
    lanes = fails(attempt, lanes) & lanes;
  }
  plan.fallen = lanes;
  return plan;
}

// LANE STATE IN MISSION
struct LaneView {
  bool tracked = true;
  bool faulty = false;
  bool queued = false;
  bool requested = false;  // queued by CTRL.RETRAIN
  bool retraining = false;
  bool center_fail = false;
  bool fallen = false;    // fallen back, until a passing retrain or a boot
  bool fallback = false;  // LANE_FALLBACK, cleared by software alone
  unsigned track_attempt = 0;
};

// Expected sticky events, as STICKY bits
struct Events {
  bool lane_fault = false;
  bool retry = false;
  bool fallback = false;
  bool retrain_ok = false;
};

// Recovery decisions of the mission supervisor, fed with what each window
// showed. A retrain is a read eye step and then a write eye step, each
// with its attempts.
class Supervisor {
 public:
  explicit Supervisor(const RetryConfig &cfg, bool recover_en = true);

  // One window. reported is false for a window without a center check (a
  // restore window), which counts for DETECT but breaks no row.
  void window(unsigned center_fail, bool reported = true);
  // tracking steps of the tracked lanes in the window that just ended
  void tracking(unsigned failed_lanes);
  // the attempt of the retrain step in progress has ended
  void step_result(bool passed);
  // A whole retrain has ended, passed or fallen back in one of its steps.
  // The lowest queued lane is taken for its retrain at once.
  void retrain_end(bool passed, bool write_step = false);
  // software clears LANE_FALLBACK bits or asks for a retrain, which queues
  // lanes until the next window
  void clear_fallback(unsigned lanes);
  void request_retrain(unsigned lanes);
  void new_boot();
  // lanes that fell back in the boot before tracking began
  void boot_fallback(unsigned lanes);

  LaneView lane(int l) const { return lanes[l]; }
  uint32_t lane_state() const;  // LANE_STATE
  unsigned queued_mask() const;
  unsigned fallback_mask() const;
  uint32_t pi_fallback() const { return pi_fallen; }
  int retraining() const { return current; }
  bool write_step() const { return in_write; }
  unsigned attempt() const { return attempt_number; }
  const Events &events() const { return seen; }
  void clear_events() { seen = Events(); }
  unsigned windows() const { return window_count; }
  // window in which lane l was last marked faulty, -1 if never
  int faulty_window(int l) const { return marked[l]; }
  // windows opened after the window of the first failed check of the last
  // fault, up to and including the window of its marking (RECOV_STATUS.DETECT)
  unsigned detect() const { return last_detect; }

  std::vector<std::string> log;  // decisions in order, for messages

 private:
  RetryConfig cfg;
  bool recover_en;
  LaneView lanes[kLanes];
  bool failed_before[kLanes] = {};
  int first_fail[kLanes];
  int marked[kLanes];
  int current = -1;
  bool in_write = false;
  unsigned attempt_number = 0;
  unsigned window_count = 0;
  unsigned last_detect = 0;
  uint32_t pi_fallen = 0;
  Events seen;

  void update();
  void start_next();
  void finish(bool passed);
  void fall_back(int lane, uint32_t pis);
  void note(const char *fmt, ...);
};

// DETECTION LATENCY
// Windows that began after an injection, up to and including the window in
// which the sticky bit was set. A window under way at the injection does not
// count, because its center check may have run before the fault.
unsigned detection_windows(const std::vector<uint64_t> &window_starts,
                           uint64_t injected, uint64_t detected);

// WINDOWS IN THE CONTROLLER LOG
struct WindowSpan {
  uint64_t start = 0;  // rise of maint_ack
  uint64_t end = 0;    // fall of maint_req
};

// Center check of one window: the first PAT_WRITE in the window and the
// first PAT_READ after it. found is false for a window without one.
struct CenterCheck {
  bool found = false;
  int select = 0;
  unsigned fail = 0;  // lanes whose read did not pass
};
CenterCheck center_check(const CtrlModel &ctrl, const WindowSpan &window);

// RETRAIN FROM THE CONTROLLER LOG
// Slices of one lane's retrain, taken from the windows in order. Each slice
// starts at an MPR_EXIT followed by WL_EXIT after the window's center check
// and runs to the end of the window. The reads of the slices make the
// points of each attempt in sweep order, with the attempt's settings.
struct EyeAttempt {
  bool write = false;
  bool refresh = false;  // the narrow run after the write eye
  unsigned attempt = 0;
  Attempt settings;
  std::vector<bool> pass;  // per point, in sweep order
  train_ref::Eye eye;
  int left = 0, right = 0, center = 0;  // indices
  int slices = 0;
};

std::string format_attempt(const EyeAttempt &a);

struct RetrainLog {
  std::vector<EyeAttempt> attempts;
  bool complete = false;  // the log holds the whole retrain
  bool passed = false;
  bool fell_in_write = false;
  // Edges and centers of each kind, from its refresh once that has passed
  int rd_left = 0, rd_right = 0, rd_center = 0;
  int wr_left = 0, wr_right = 0, wr_center = 0;
  std::vector<std::string> errors;
};

RetrainLog retrain_from_log(const CtrlModel &ctrl,
                            const std::vector<WindowSpan> &windows, int lane,
                            const train_ref::TrainConfig &cfg,
                            const RetryConfig &retry,
                            const std::vector<train_ref::Table> &tables,
                            int parked_rdqs);

}  // namespace recov_ref
