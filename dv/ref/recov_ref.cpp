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

// Reports form a row whatever the lane was doing, but only a lane that is
// neither faulty, queued nor in retrain is marked.
void Supervisor::window(unsigned center_fail) {
  window_count++;
  for (int l = 0; l < kLanes; l++) {
    LaneView &v = lanes[l];
    bool fail = center_fail >> l & 1u;
    bool eligible = !v.faulty && !(queue >> l & 1u) && current != l;
    v.center_fail = fail;
    if (fail && !failed_before[l]) first_fail[l] = int(window_count);
    if (eligible && fail && failed_before[l]) {
      v.faulty = true;
      marked[l] = int(window_count);
      last_detect = window_count - unsigned(first_fail[l]);
      seen.lane_fault = true;
      note("window %u: lane %d faulty", window_count, l);
    }
    failed_before[l] = fail;
  }
  update_queue();
  start_next();
}

void Supervisor::update_queue() {
  for (int l = 0; l < kLanes; l++) {
    const LaneView &v = lanes[l];
    if (v.faulty && recover_en && !v.fallback && current != l)
      queue |= 1u << l;
  }
  for (int l = 0; l < kLanes; l++) {
    LaneView &v = lanes[l];
    v.retraining = current == l;
    v.tracked = !v.fallback && !v.faulty && !(queue >> l & 1u) &&
                !v.retraining;
  }
}

void Supervisor::start_next() {
  if (current < 0 && queue) {
    current = __builtin_ctz(queue);
    queue &= ~(1u << current);
    in_write = false;
    attempt_number = 0;
    note("window %u: lane %d retrain starts", window_count, current);
  }
  update_queue();
}

void Supervisor::finish(bool passed) {
  LaneView &v = lanes[current];
  if (passed) {
    v.faulty = false;
    seen.retrain_ok = true;
    note("window %u: lane %d retrained", window_count, current);
  } else {
    v.fallback = true;
    seen.fallback = true;
    pi_fallen |= 1u << (3 * current + (in_write ? 1 : 2));
    note("window %u: lane %d falls back in its %s eye", window_count,
         current, in_write ? "write" : "read");
  }
  current = -1;
  update_queue();
  start_next();
}

void Supervisor::step_result(bool passed) {
  if (current < 0) {
    note("window %u: step result without a retrain", window_count);
    return;
  }
  if (passed && !in_write) {
    in_write = true;
    attempt_number = 0;
    return;
  }
  if (passed) {
    finish(true);
    return;
  }
  attempt_number++;
  if (attempt_number <= cfg.retry_max) {
    seen.retry = true;
    return;
  }
  finish(false);
}

void Supervisor::retrain_end(bool passed, bool write_step) {
  if (current < 0) {
    note("window %u: retrain end without a retrain", window_count);
    return;
  }
  in_write = write_step;
  finish(passed);
}

void Supervisor::clear_fallback(unsigned lane_mask) {
  for (int l = 0; l < kLanes; l++)
    if (lane_mask >> l & 1u) lanes[l].fallback = false;
  update_queue();
  start_next();
}

void Supervisor::request_retrain(unsigned lane_mask) {
  for (int l = 0; l < kLanes; l++)
    if ((lane_mask >> l & 1u) && current != l) queue |= 1u << l;
  start_next();
}

uint32_t Supervisor::lane_state() const {
  uint32_t value = 0;
  for (int l = 0; l < kLanes; l++) {
    const LaneView &v = lanes[l];
    value |= uint32_t(v.tracked) << l;
    value |= uint32_t(v.faulty) << (4 + l);
    value |= uint32_t(v.retraining) << (8 + l);
    value |= uint32_t(v.center_fail) << (12 + l);
  }
  return value;
}

unsigned Supervisor::fallback_mask() const {
  unsigned mask = 0;
  for (int l = 0; l < kLanes; l++) mask |= unsigned(lanes[l].fallback) << l;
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
