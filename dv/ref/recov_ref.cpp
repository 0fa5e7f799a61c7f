#include "recov_ref.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>

namespace recov_ref {

const char *step_name(int step) {
  static const char *names[kWatchdogs] = {
      "calibration", "tone check", "write leveling", "eye trainer",
      "tracker window", "command port", "stepper move"};
  return step >= 0 && step < kWatchdogs ? names[step] : "unknown";
}

// RETRIES
unsigned attempts_allowed(const RetryConfig &cfg) { return 1 + cfg.retry_max; }

Attempt attempt_settings(const Attempt &programmed, const RetryConfig &cfg,
                         unsigned attempt) {
  Attempt a = programmed;
  if (attempt == 0) return a;
  a.widened = true;
  a.sample_log2 = std::min(programmed.sample_log2 + 1, kMaxSampleLog2);
  a.sweep.count = 128;
  a.wl_votes = cfg.wl_votes_wide;
  a.reads = cfg.reads_wide;
  a.span = cfg.span_wide;
  return a;
}

uint32_t valid_after_retry(uint32_t kept, uint32_t retry_valid) {
  return kept | retry_valid;
}

// SUPERVISOR
Supervisor::Supervisor(const RetryConfig &config, bool recover)
    : cfg(config), recover_en(recover) {
  for (int l = 0; l < kLanes; l++) {
    first_fail[l] = -1;
    marked[l] = -1;
  }
}

void Supervisor::note(const char *fmt, ...) {
  char text[200];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  log.push_back(text);
}

// A lane that is faulty, in retrain or fallen back is not marked again, and
// its run of failed checks starts afresh once it is tracked again.
void Supervisor::window(unsigned center_fail) {
  window_count++;
  for (int l = 0; l < kLanes; l++) {
    LaneView &v = lanes[l];
    bool fail = center_fail >> l & 1u;
    v.center_fail = fail;
    if (v.faulty || v.retraining || v.fallback) {
      failed_before[l] = false;
      continue;
    }
    if (fail && failed_before[l]) {
      v.faulty = true;
      v.tracked = false;
      marked[l] = static_cast<int>(window_count);
      last_detect = window_count - static_cast<unsigned>(first_fail[l]);
      seen.lane_fault = true;
      note("window %u: lane %d faulty", window_count, l);
      if (recover_en) queue.push_back(l);
    } else if (fail) {
      first_fail[l] = static_cast<int>(window_count);
    }
    failed_before[l] = fail;
  }
  start_next();
}

void Supervisor::start_next() {
  if (current >= 0 || queue.empty()) return;
  current = queue.front();
  queue.pop_front();
  attempt_number = 0;
  lanes[current].retraining = true;
  note("window %u: lane %d retrain starts", window_count, current);
}

void Supervisor::retrain_result(bool passed) {
  if (current < 0) {
    note("window %u: retrain result without a lane in retrain", window_count);
    return;
  }
  LaneView &v = lanes[current];
  if (passed) {
    v.retraining = false;
    v.faulty = false;
    v.tracked = true;
    seen.retrain_ok = true;
    note("window %u: lane %d retrained at attempt %u", window_count, current,
         attempt_number);
    current = -1;
    start_next();
    return;
  }
  attempt_number++;
  if (attempt_number < attempts_allowed(cfg)) {
    seen.retry = true;
    note("window %u: lane %d retry %u", window_count, current, attempt_number);
    return;
  }
  v.retraining = false;
  v.fallback = true;
  v.tracked = false;
  seen.fallback = true;
  note("window %u: lane %d falls back", window_count, current);
  current = -1;
  start_next();
}

void Supervisor::clear_fallback(unsigned lane_mask) {
  for (int l = 0; l < kLanes; l++)
    if (lane_mask >> l & 1u) lanes[l].fallback = false;
}

void Supervisor::request_retrain(unsigned lane_mask) {
  for (int l = 0; l < kLanes; l++) {
    if (!(lane_mask >> l & 1u) || l == current) continue;
    if (std::find(queue.begin(), queue.end(), l) != queue.end()) continue;
    lanes[l].faulty = false;
    lanes[l].tracked = false;
    queue.push_back(l);
  }
  start_next();
}

uint32_t Supervisor::lane_state() const {
  uint32_t value = 0;
  for (int l = 0; l < kLanes; l++) {
    const LaneView &v = lanes[l];
    value |= static_cast<uint32_t>(v.tracked) << l;
    value |= static_cast<uint32_t>(v.faulty) << (4 + l);
    value |= static_cast<uint32_t>(v.retraining) << (8 + l);
    value |= static_cast<uint32_t>(v.center_fail) << (12 + l);
  }
  return value;
}

unsigned Supervisor::fallback_mask() const {
  unsigned mask = 0;
  for (int l = 0; l < kLanes; l++) mask |= unsigned(lanes[l].fallback) << l;
  return mask;
}

uint32_t Supervisor::pi_fallback() const {
  uint32_t mask = 0;
  for (int l = 0; l < kLanes; l++)
    if (lanes[l].fallback) mask |= 7u << (3 * l);
  return mask;
}

// DETECTION LATENCY
unsigned detection_windows(const std::vector<uint64_t> &window_starts,
                           uint64_t injected, uint64_t detected) {
  unsigned count = 0;
  for (uint64_t start : window_starts)
    count += start > injected && start <= detected;
  return count;
}

}  // namespace recov_ref
