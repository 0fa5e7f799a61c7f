#include "recov_ref.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>

namespace recov_ref {

namespace {

std::string format(const char *fmt, ...) {
  char text[240];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  return text;
}

}  // namespace

const char *step_name(int step) {
  static const char *names[kWatchdogs] = {
      "calibration", "tone check", "write leveling", "eye trainer",
      "tracker window", "command port", "stepper move"};
  return step >= 0 && step < kWatchdogs ? names[step] : "unknown";
}

// RETRIES
unsigned attempts_allowed(const RetryConfig &cfg) { return 1 + cfg.retry_max; }

int effective_count(int sweep_count) {
  return std::min(std::max(sweep_count, 1), 128);
}

unsigned effective_reads(unsigned reads) { return reads ? reads : 1; }

Attempt attempt_settings(const Attempt &programmed, const RetryConfig &cfg,
                         unsigned attempt) {
  Attempt a = programmed;
  a.sweep.count = effective_count(programmed.sweep.count);
  a.reads = effective_reads(programmed.reads);
  if (attempt == 0) return a;
  a.widened = true;
  a.sample_log2 = std::min(programmed.sample_log2 + 1, kMaxSampleLog2);
  a.sweep.count = 128;
  a.wl_votes = cfg.wl_votes_wide;
  a.reads = effective_reads(cfg.reads_wide);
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
// neither faulty, queued nor in retrain is marked, and a passing retrain
// starts the row of its lane again.
void Supervisor::window(unsigned center_fail, bool reported) {
  window_count++;
  if (!reported) return;
  for (int l = 0; l < kLanes; l++) {
    LaneView &v = lanes[l];
    bool fail = center_fail >> l & 1u;
    bool eligible = !v.faulty && !v.queued && !v.retraining;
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
  update();
  start_next();
}

void Supervisor::tracking(unsigned failed_lanes) {
  for (int l = 0; l < kLanes; l++) {
    LaneView &v = lanes[l];
    if (!v.tracked) continue;
    if (!(failed_lanes >> l & 1u)) {
      v.track_attempt = 0;
      continue;
    }
    v.track_attempt++;
    if (v.track_attempt <= cfg.retry_max) {
      seen.retry = true;
      continue;
    }
    fall_back(l, 3u << (3 * l + 1));
    note("window %u: lane %d tracking falls back", window_count, l);
  }
  update();
}

void Supervisor::fall_back(int lane, uint32_t pis) {
  lanes[lane].fallen = true;
  lanes[lane].fallback = true;
  lanes[lane].track_attempt = 0;
  pi_fallen |= pis;
  seen.fallback = true;
}

void Supervisor::update() {
  for (int l = 0; l < kLanes; l++) {
    LaneView &v = lanes[l];
    v.retraining = current == l;
    v.queued = !v.retraining &&
               (v.requested || (v.faulty && recover_en && !v.fallback));
    v.tracked = !v.fallen && !v.faulty && !v.queued && !v.retraining;
  }
}

void Supervisor::start_next() {
  update();
  if (current >= 0) return;
  for (int l = 0; l < kLanes; l++) {
    if (!lanes[l].queued) continue;
    current = l;
    lanes[l].requested = false;
    in_write = false;
    attempt_number = 0;
    note("window %u: lane %d retrain starts", window_count, l);
    break;
  }
  update();
}

void Supervisor::finish(bool passed) {
  LaneView &v = lanes[current];
  if (passed) {
    v.faulty = false;
    v.fallen = false;
    failed_before[current] = false;
    v.track_attempt = 0;
    seen.retrain_ok = true;
    note("window %u: lane %d retrained", window_count, current);
  } else {
    fall_back(current, 1u << (3 * current + (in_write ? 1 : 2)));
    note("window %u: lane %d falls back in its %s eye", window_count,
         current, in_write ? "write" : "read");
  }
  current = -1;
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

// A lane queued by software with no retrain running waits for the slot of
// its first slice, so its retrain is started by the next window.
void Supervisor::clear_fallback(unsigned lane_mask) {
  for (int l = 0; l < kLanes; l++)
    if (lane_mask >> l & 1u) lanes[l].fallback = false;
  update();
}

void Supervisor::request_retrain(unsigned lane_mask) {
  for (int l = 0; l < kLanes; l++)
    if ((lane_mask >> l & 1u) && !lanes[l].queued && current != l)
      lanes[l].requested = true;
  update();
}

void Supervisor::new_boot() {
  for (int l = 0; l < kLanes; l++) {
    LaneView &v = lanes[l];
    bool bit = v.fallback;
    v = LaneView();
    v.fallback = bit;
    failed_before[l] = false;
  }
  current = -1;
  update();
}

void Supervisor::boot_fallback(unsigned lane_mask) {
  for (int l = 0; l < kLanes; l++) {
    if (!(lane_mask >> l & 1u)) continue;
    lanes[l].fallen = true;
    lanes[l].fallback = true;
  }
  update();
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

unsigned Supervisor::queued_mask() const {
  unsigned mask = 0;
  for (int l = 0; l < kLanes; l++) mask |= unsigned(lanes[l].queued) << l;
  return mask;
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

// CENTER CHECK
CenterCheck center_check(const CtrlModel &ctrl, const WindowSpan &window) {
  CenterCheck check;
  uint64_t written = 0;
  for (const CmdRecord &c : ctrl.cmds) {
    if (c.cycle < window.start || c.cycle > window.end) continue;
    if ((c.cmd & 0xF) != ctrl::kPatWrite) continue;
    written = c.cycle;
    check.select = c.cmd >> 4;
    break;
  }
  if (!written) return check;
  for (const ReadRecord &r : ctrl.reads) {
    if (r.opcode != ctrl::kPatRead || r.taken <= written ||
        r.taken > window.end)
      continue;
    check.found = true;
    for (int l = 0; l < kLanes; l++)
      if (!(r.matched[l] && r.pass[l])) check.fail |= 1u << l;
    break;
  }
  return check;
}

// RETRAIN FROM THE LOG
std::string format_attempt(const EyeAttempt &a) {
  int passing = 0;
  for (bool p : a.pass) passing += p;
  const char *kind = a.write ? (a.refresh ? "write refresh" : "write eye")
                             : (a.refresh ? "read refresh" : "read eye");
  if (!a.eye.found)
    return format("%s attempt %u: %d slices, no eye", kind, a.attempt,
                  a.slices);
  return format("%s attempt %u: %d slices, %d passing, %d..%d c%d", kind,
                a.attempt, a.slices, passing, a.left, a.right, a.center);
}

RetrainLog retrain_from_log(const CtrlModel &ctrl,
                            const std::vector<WindowSpan> &windows, int lane,
                            const train_ref::TrainConfig &cfg,
                            const RetryConfig &retry,
                            const std::vector<train_ref::Table> &tables,
                            int parked_rdqs) {
  RetrainLog out;
  Attempt programmed;
  programmed.sweep = cfg.sweep;
  programmed.reads = cfg.reads;
  int rdqs = 3 * lane + 2;
  int wdq = 3 * lane + 1;
  int rdqs_index = parked_rdqs;

  EyeAttempt ea;
  ea.settings = attempt_settings(programmed, retry, 0);
  int position = 0;
  // A refresh sweeps from a margin below the left edge of the eye of its
  // kind to a margin above the right edge, 128 points at most. The edges are
  // those of the eye found before the refresh, and the margin doubles at
  // every retry.
  int refresh_left = 0;
  int refresh_right = 0;
  auto refresh = [&](bool write, unsigned attempt) {
    EyeAttempt next;
    next.write = write;
    next.refresh = true;
    next.attempt = attempt;
    next.settings = attempt_settings(programmed, retry, attempt);
    int margin = kRefreshMargin << attempt;
    next.settings.sweep.first = (refresh_left - margin + 128) % 128;
    next.settings.sweep.count = std::min(
        128, (refresh_right - refresh_left + 128) % 128 + 2 * margin + 1);
    return next;
  };
  unsigned code_errors = 0;
  auto code_check = [&](const ReadRecord *r, int pi, int index,
                        const char *what) {
    int want = tables[pi].code[index];
    if (r->codes[pi] != want && code_errors++ < 4)
      out.errors.push_back(format("%s: pi %d on raw code %d for index %d "
                                  "(raw code %d)",
                                  what, pi, r->codes[pi], index, want));
  };

  for (const WindowSpan &w : windows) {
    // slice start
    const CmdRecord *first = nullptr;
    for (size_t i = 0; i + 1 < ctrl.cmds.size(); i++) {
      const CmdRecord &c = ctrl.cmds[i];
      if (c.cycle < w.start || c.cycle > w.end) continue;
      if ((c.cmd & 0xF) == ctrl::kMprExit &&
          (ctrl.cmds[i + 1].cmd & 0xF) == ctrl::kWlExit &&
          ctrl.cmds[i + 1].cycle <= w.end) {
        first = &c;
        break;
      }
    }
    if (!first) continue;

    int opcode = ea.write ? ctrl::kPatRead : ctrl::kMprRead;
    std::vector<const ReadRecord *> reads;
    for (const ReadRecord &r : ctrl.reads)
      if (r.opcode == opcode && r.taken > first->cycle && r.taken <= w.end)
        reads.push_back(&r);

    // slices of another lane's retrain before this one's first slice
    int swept = ea.write ? wdq : rdqs;
    bool started = !out.attempts.empty() || position > 0;
    if (!started &&
        (reads.empty() ||
         reads[0]->codes[swept] != tables[swept].code[ea.settings.sweep.point(0)]))
      continue;
    // A slice that runs out of time measures fewer points, but never none.
    unsigned per_point = ea.settings.reads;
    int count = ea.settings.sweep.count;
    int most = std::min(kSlicePoints, count - position);
    int expected = int(reads.size() / per_point);
    if (reads.size() % per_point != 0 || expected < 1 || expected > most) {
      out.errors.push_back(format(
          "lane %d %s eye attempt %u slice %d: %zu reads, expected 1 to %d "
          "points of %u",
          lane, ea.write ? "write" : "read", ea.attempt, ea.slices,
          reads.size(), most, per_point));
      return out;
    }

    for (int p = 0; p < expected; p++, position++) {
      int index = ea.settings.sweep.point(position);
      bool pass = true;
      for (unsigned k = 0; k < per_point; k++) {
        const ReadRecord *r = reads[size_t(p) * per_point + k];
        pass = pass && r->matched[lane] && r->pass[lane];
        if (ea.write) {
          code_check(r, wdq, index, "write eye");
          code_check(r, rdqs, rdqs_index, "write eye read DQS");
          if (r->select != position % 4 && code_errors++ < 4)
            out.errors.push_back(format("write eye point %d read pattern %d",
                                        position, r->select));
        } else {
          code_check(r, rdqs, index, "read eye");
        }
      }
      ea.pass.push_back(pass);
    }
    ea.slices++;
    if (position < count) continue;

    // the run has ended
    int pi = ea.write ? wdq : rdqs;
    ea.eye = train_ref::find_eye(ea.pass, count == 128);
    if (ea.eye.found) {
      ea.left = ea.settings.sweep.point(ea.eye.left);
      ea.right = ea.settings.sweep.point(ea.eye.right);
      ea.center = train_ref::eye_center(ea.left, ea.right,
                                        tables[pi].residue[ea.left],
                                        tables[pi].residue[ea.right]);
    }
    // A refresh whose eye reaches its first or last point fails.
    bool open_end = ea.eye.found && ea.refresh && count < 128 &&
                    (ea.left == ea.settings.sweep.point(0) ||
                     ea.right == ea.settings.sweep.point(count - 1));
    out.attempts.push_back(ea);
    bool write = ea.write;
    unsigned attempt = ea.attempt;
    bool refreshed = ea.refresh;
    bool found = ea.eye.found && !open_end;
    if (found && !write) {
      out.rd_left = ea.left;
      out.rd_right = ea.right;
      out.rd_center = ea.center;
      rdqs_index = ea.center;
      if (refreshed) {
        out.passed = true;
        out.complete = true;
        return out;
      }
      ea = EyeAttempt();
      ea.write = true;
      ea.settings = attempt_settings(programmed, retry, 0);
    } else if (found) {
      out.wr_left = ea.left;
      out.wr_right = ea.right;
      out.wr_center = ea.center;
      refresh_left = refreshed ? out.rd_left : out.wr_left;
      refresh_right = refreshed ? out.rd_right : out.wr_right;
      ea = refresh(!refreshed, 0);
    } else if (attempt + 1 >= attempts_allowed(retry)) {
      out.fell_in_write = write;
      out.complete = true;
      return out;
    } else if (refreshed) {
      ea = refresh(write, attempt + 1);
    } else {
      ea = EyeAttempt();
      ea.write = write;
      ea.attempt = attempt + 1;
      ea.settings = attempt_settings(programmed, retry, ea.attempt);
    }
    position = 0;
  }
  return out;
}

}  // namespace recov_ref
