#include "fault_env.h"

#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>

#include "Vpmr_top.h"
#include "pmr_fields.h"

namespace {

const double kCenterSteps = 1.5;  // trained center from the true center
const unsigned kDriftPeriod = 64;

double phase_of_index(const TrainEnv &t, int pi, int index) {
  return t.bank.code_phase(pi, t.tables[pi].code[index]) + t.bank.offset(pi);
}

}  // namespace

// WINDOW LOG
bool WindowLog::idle(const Bench &b) const {
  return !b.top->maint_req && !b.top->maint_ack;
}

bool WindowLog::open(const Bench &b) const { return b.top->maint_ack; }

void WindowLog::clk_after_edge(Bench &) {
  const std::vector<WindowRecord> &records = ctrl.windows;
  while (starts.size() < records.size())
    starts.push_back(records[starts.size()].ack_rise);
  while (ends.size() < records.size()) {
    const WindowRecord &w = records[ends.size()];
    if (w.req_fall)
      ends.push_back(w.req_fall);
    else if (w.early || w.cut)
      ends.push_back(w.ack_fall);
    else
      break;
  }
}

std::vector<recov_ref::WindowSpan> WindowLog::spans(uint64_t after) const {
  std::vector<recov_ref::WindowSpan> list;
  for (size_t i = 0; i < ends.size(); i++)
    if (starts[i] > after) list.push_back({starts[i], ends[i]});
  return list;
}

// CODE WATCH
void CodeWatch::clk_after_edge(Bench &b) {
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    int code = gray_to_binary(pi_code_field(b.top->pi_code, pi));
    if (known && code != last[pi]) changes.push_back({b.clk_cycles, pi, code});
    last[pi] = code;
  }
  known = true;
}

unsigned CodeWatch::moves(int pi, uint64_t from, uint64_t to) const {
  unsigned count = 0;
  for (const Change &c : changes)
    count += c.pi == pi && c.cycle > from && c.cycle <= to;
  return count;
}

// IRQ WATCH
void IrqWatch::clk_after_edge(Bench &b) {
  bool now = b.top->irq;
  if (now && !last) {
    rises.push_back(b.clk_cycles);
    if (on_rise) on_rise();
  }
  last = now;
}

uint64_t IrqWatch::first_after(uint64_t cycle) const {
  for (uint64_t rise : rises)
    if (rise > cycle) return rise;
  return 0;
}

// DRIFT
void DriftAgent::clk_after_edge(Bench &) {
  if (++cycle % kDriftPeriod) return;
  for (int l = 0; l < dram::kLanes; l++) {
    if (rate[l] == 0.0) continue;
    double step = rate[l] * kDriftPeriod;
    DramLane &d = dram.lane[l];
    d.rd_center = dram::wrap(d.rd_center + step);
    // the write eye sits a quarter period after the ideal write DQS
    d.skew = dram::wrap(d.skew - step);
    moved[l] += step;
  }
}

// ENVIRONMENT
FaultEnv::FaultEnv(uint64_t seed, const CtrlConfig &ctrl_config)
    : train(seed, ctrl_config),
      bench(train.bench),
      sram(train.bench),
      windows(train.ctrl),
      drift(train.dram),
      steps(train.bench),
      track_windows(train.bench) {
  // 128 samples, so that a table rarely needs a retry
  train.sample_log2 = 7;
  // a failing read returns random data, as the tracker's counts expect
  train.dram.fail_random = true;
  bench.add_agent(&sram);
  bench.add_agent(&windows);
  bench.add_agent(&codes);
  bench.add_agent(&irq);
  bench.add_agent(&drift);
  bench.add_agent(&steps);
  bench.add_agent(&track_windows);
  for (unsigned n = 0; n < recov_ref::kWatchdogs; n++)
    wdog[n] = PMR_WDOG_RESET(n);
  if (!sram.found()) fail("table SRAM model memory not found");
}

void FaultEnv::fail(const char *fmt, ...) {
  char text[400];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  train.fail("%s", text);
}

// The worst latency of each fault kind is judged here, once per test.
int FaultEnv::finish() {
  for (auto &item : worst_latency) {
    const char *kind = item.first.c_str();
    if (item.second == kNotFlagged) {
      bench.info("worst detection latency %s: never flagged (limit %u)", kind,
                 kDetectLimit);
      fail("a fault of kind %s was never flagged", kind);
      continue;
    }
    bench.info("worst detection latency %s: %u windows (limit %u)", kind,
               item.second, kDetectLimit);
    if (item.second > kDetectLimit)
      fail("worst detection latency of %s is %u windows, limit %u", kind,
           item.second, kDetectLimit);
  }
  if (isolated_lanes)
    bench.info("worst distance of a drifting isolated lane from its eye "
               "center: read DQS %.2f, write DQ %.2f steps",
               worst_isolation_read, worst_isolation_write);
  if (ahead_count)
    bench.info("mean distance of a drifting isolated lane from its eye "
               "center, ahead of the drift: read DQS %.2f, write DQ %.2f "
               "steps over %u lane windows",
               ahead_sum_read / ahead_count, ahead_sum_write / ahead_count,
               ahead_count);
  report_slots();
  if (track_check) {
    const track_ref::Tracker::Stats &t = track.stats;
    bench.info("tracking reference: %u windows checked, %u moves, %u "
               "dropped, %u restore, %u slot commands, %u problems",
               t.tracking, t.moves, t.dropped, t.restores, t.slot_commands,
               track_problems);
    if (t.tracking == 0) fail("the tracking reference checked no window");
  }
  return train.finish();
}

// Mission windows only. The points of a slice are told apart by the reads
// per point of the first attempt, so slices of a retried run are left out.
void FaultEnv::report_slots() {
  const std::vector<WindowRecord> &records = train.ctrl.windows;
  std::vector<uint64_t> slot_lengths;
  uint64_t other_sum = 0;
  unsigned other_count = 0;
  uint64_t rise_sum[2] = {};
  unsigned rise_count[2] = {};
  uint64_t rise_longest[2] = {};
  unsigned long_slots = 0;
  unsigned per_point = recov_ref::effective_reads(train.cfg.reads);
  uint64_t spacing_sum[2] = {};
  unsigned spacing_count[2] = {};
  unsigned slices[2] = {};
  unsigned skipped = 0;
  for (size_t i = 0; i < records.size(); i++) {
    const WindowRecord &w = records[i];
    if (!w.mission || w.early || w.cut || w.restore || !w.req_fall) continue;
    bool slot = w.slot_start != 0;
    if (slot) {
      slot_lengths.push_back(w.length());
      long_slots += w.length() > 600;
    } else {
      other_sum += w.length();
      other_count++;
    }
    if (i + 1 < records.size() && records[i + 1].mission &&
        !records[i + 1].restore && records[i + 1].req_rise) {
      uint64_t rise = records[i + 1].req_rise - w.req_rise;
      rise_sum[slot] += rise;
      rise_count[slot]++;
      rise_longest[slot] = std::max(rise_longest[slot], rise);
    }
    if (!slot) continue;

    std::vector<const ReadRecord *> reads;
    for (const ReadRecord &r : train.ctrl.reads)
      if ((r.opcode == ctrl::kMprRead || r.opcode == ctrl::kPatRead) &&
          r.taken > w.slot_start && r.taken <= w.req_fall)
        reads.push_back(&r);
    if (reads.empty()) continue;
    bool retried = i < retry_windows.size() && retry_windows[i];
    if (retried || reads.size() % per_point) {
      skipped++;
      continue;
    }
    int kind = reads[0]->opcode == ctrl::kPatRead;
    slices[kind]++;
    for (size_t k = per_point; k < reads.size(); k += per_point) {
      spacing_sum[kind] += reads[k]->taken - reads[k - per_point]->taken;
      spacing_count[kind]++;
    }
  }
  if (slot_lengths.empty()) return;

  std::vector<uint64_t> sorted = slot_lengths;
  std::sort(sorted.begin(), sorted.end());
  uint64_t slot_sum = 0;
  for (uint64_t n : sorted) slot_sum += n;
  bench.info("windows with a slot: %zu, mean %.0f, longest %llu, 90 %% at "
             "most %llu, %u above 600 cycles; windows without: %u, mean %.0f "
             "cycles",
             sorted.size(), double(slot_sum) / sorted.size(),
             (unsigned long long)sorted.back(),
             (unsigned long long)sorted[(sorted.size() * 9 - 1) / 10],
             long_slots, other_count,
             other_count ? double(other_sum) / other_count : 0.0);
  bench.info("rise to next rise: mean %.0f, longest %llu cycles after a "
             "window with a slot (%u), mean %.0f, longest %llu after one "
             "without (%u)",
             rise_count[1] ? double(rise_sum[1]) / rise_count[1] : 0.0,
             (unsigned long long)rise_longest[1], rise_count[1],
             rise_count[0] ? double(rise_sum[0]) / rise_count[0] : 0.0,
             (unsigned long long)rise_longest[0], rise_count[0]);
  bench.info("slice points, first read to first read: read eye %.1f cycles "
             "(%u slices, %u gaps), write eye %.1f cycles (%u slices, %u "
             "gaps), %u slices of retried runs or odd reads left out",
             spacing_count[0] ? double(spacing_sum[0]) / spacing_count[0] : 0.0,
             slices[0], spacing_count[0],
             spacing_count[1] ? double(spacing_sum[1]) / spacing_count[1] : 0.0,
             slices[1], spacing_count[1], skipped);
}

void FaultEnv::configure() {
  train.cfg.retry_max = retry.retry_max;
  train.cfg.wl_votes_wide = retry.wl_votes_wide;
  train.cfg.reads_wide = retry.reads_wide;
  train.retry_span = retry.span_wide;
  train.configure();
  bench.apb_write(PMR_IRQ_EN, irq_en);
  bench.apb_write(PMR_LOST_LIMIT, lost_limit);
  bench.apb_write(PMR_TRK_CFG, trk_cfg & ~PMR_TRK_TRACK_EN);
  bench.apb_write(PMR_TRK_INTERVAL, interval);
  for (unsigned n = 0; n < recov_ref::kWatchdogs; n++)
    bench.apb_write(PMR_WDOG(n), wdog[n]);
}

int FaultEnv::partial_sweep(int count) {
  train.dram.randomize(20, 24, 20, 24);
  int first = int(bench.rng() % 128);
  train.cfg.sweep.first = first;
  train.cfg.sweep.count = count;
  return first;
}

void FaultEnv::place_eyes(int lane, int first, double write_offset, double read_offset) {
  DramLane &d = train.dram.lane[lane];
  d.skew = dram::wrap(32.0 - (first + write_offset));
  d.rd_center = dram::wrap(first + read_offset);
}

// The training checks read the controller log of the boot alone, so
// tracking starts only after them.
void FaultEnv::boot_to_mission() {
  bench.power_on();
  configure();
  train.start_boot();
  train.check(train.wait_done());
  start_mission();
}

void FaultEnv::start_mission() {
  end_isolation();
  clear_sticky(PMR_STK_ALL);
  train.ctrl.clear_log();
  if (track_check) start_track_check();
  bench.apb_write(PMR_TRK_CFG, trk_cfg);
  sync_steps();
}

// TRACKING REFERENCE
// Started from the tables and trained results that the training checks
// have passed, and the working indices that the boot left.
void FaultEnv::start_track_check() {
  track = track_ref::Tracker();
  track.settings.span = trk_cfg >> 4 & 0xFu;
  track.settings.reads = trk_cfg >> 8 & 0xFu;
  track.settings.edge_set = trk_cfg >> 12 & 0xFu;
  track.settings.hyst = trk_cfg >> 16 & 0xFFu;
  track.settings.acc = trk_cfg >> 24 & 0xFu;
  track.settings.retry_span = retry.span_wide;
  track.tables = train.tables;
  track_ref::LaneSetup lanes[dram::kLanes];
  for (int l = 0; l < dram::kLanes; l++) {
    uint32_t rd = bench.apb_read(PMR_LANE_RD(l));
    uint32_t wr = bench.apb_read(PMR_LANE_WR(l));
    lanes[l] = {bool(wr & PMR_LANE_RD_OK), bool(wr & PMR_LANE_WR_OK),
                int(PMR_LANE_RD_LEFT(rd)),  int(PMR_LANE_RD_RIGHT(rd)),
                int(PMR_LANE_WR_LEFT(wr)),  int(PMR_LANE_WR_RIGHT(wr))};
  }
  int work[PiBank::kPiNum];
  for (int pi = 0; pi < PiBank::kPiNum; pi++) work[pi] = working(pi);
  track.start(lanes, work);
  track_windows.done.clear();
  track_cmd = track_read = 0;
  track_left = track_dropped = 0;
  for (Rejoin &r : rejoins) r = Rejoin();
}

void FaultEnv::track_follow(int lane, bool on) {
  track.follow(lane, on);
  uint32_t bit = 1u << lane;
  track_left = on ? track_left & ~bit : track_left | bit;
  track_dropped &= ~bit;
  rejoins[lane] = Rejoin();
  track.slots = track_left != 0;
}

// A lane taken out comes back once it has left tracking and been tracked
// again, which only a passed retrain does. The reference arms it in the
// first window prepared after that, from the results of the retrain, whose
// centers are the new working indices. Polls bound the cycle at which the
// lane came back, and a window that opened between the two polls is checked
// both ways, the one that agrees being kept.
void FaultEnv::track_rejoin(uint32_t lane_state) {
  for (int l = 0; l < dram::kLanes; l++) {
    uint32_t bit = 1u << l;
    Rejoin &r = rejoins[l];
    if (!(track_left & bit) || r.pending) continue;
    if (!PMR_LANE_TRACKED(lane_state, l)) {
      track_dropped |= bit;
      r.after = bench.clk_cycles;
      continue;
    }
    if (!(track_dropped & bit)) continue;
    uint32_t rd = bench.apb_read(PMR_LANE_RD(l));
    uint32_t wr = bench.apb_read(PMR_LANE_WR(l));
    r.setup = {bool(wr & PMR_LANE_RD_OK), bool(wr & PMR_LANE_WR_OK),
               int(PMR_LANE_RD_LEFT(rd)),  int(PMR_LANE_RD_RIGHT(rd)),
               int(PMR_LANE_WR_LEFT(wr)),  int(PMR_LANE_WR_RIGHT(wr))};
    r.work[0] = working(lane_pi(l, 0));
    r.work[1] = int(PMR_LANE_WR_CENTER(wr));
    r.work[2] = int(PMR_LANE_RD_CENTER(rd));
    r.by = bench.clk_cycles;
    r.pending = true;
  }
}

void FaultEnv::apply_rejoin(track_ref::Tracker &tracker, int l) {
  const Rejoin &r = rejoins[l];
  tracker.rejoin(l, r.setup, r.work);
  tracker.slots = false;
  for (int k = 0; k < dram::kLanes; k++)
    tracker.slots = tracker.slots || !tracker.followed(k);
}

void FaultEnv::track_window(track_ref::WindowLog &log) {
  std::vector<const CmdRecord *> outside;
  collect_window(train.ctrl, track_cmd, track_read, log, outside);
  for (const CmdRecord *c : outside)
    fail("command 0x%02x taken at cycle %llu outside every window", c->cmd,
         (unsigned long long)c->cycle);
  if (!log.grant) return;

  // lanes back from a retrain, settled or still open for this window
  uint32_t open = 0;
  for (int l = 0; l < dram::kLanes; l++) {
    Rejoin &r = rejoins[l];
    if (!r.pending || log.open <= r.after) continue;
    if (log.open > r.by) {
      bench.info("tracking reference: lane %d back from its retrain, read "
                 "%d..%d write %d..%d, working %d %d %d",
                 l, r.setup.rd_left, r.setup.rd_right, r.setup.wr_left,
                 r.setup.wr_right, r.work[0], r.work[1], r.work[2]);
      apply_rejoin(track, l);
      track_follow(l, true);
    } else {
      open |= 1u << l;
    }
  }
  std::vector<std::string> problems;
  if (open) {
    track_ref::Tracker joined = track;
    for (int l = 0; l < dram::kLanes; l++)
      if (open >> l & 1u) apply_rejoin(joined, l);
    std::vector<std::string> joined_problems;
    track_ref::Tracker before = track;
    before.window(log, problems);
    joined.window(log, joined_problems);
    if (joined_problems.empty() || !problems.empty()) {
      track = joined;
      problems = joined_problems;
      for (int l = 0; l < dram::kLanes; l++)
        if (open >> l & 1u) {
          rejoins[l].pending = false;
          track_left &= ~(1u << l);
          track_dropped &= ~(1u << l);
        }
    } else {
      track = before;
    }
  } else {
    track.window(log, problems);
  }
  for (const std::string &text : problems)
    if (track_problems++ < 12)
      fail("tracking reference, window at cycle %llu: %s",
           (unsigned long long)log.open, text.c_str());
}

// STEP CHECK
void FaultEnv::sync_steps() {
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    if (train.tables.size() > size_t(pi) && train.tables[pi].valid)
      steps.set_table(pi, train.tables[pi].code);
    else
      steps.clear_table(pi);
  }
  steps.set_index(dram::kPiCkca, working(dram::kPiCkca));
  steps_tracked = 0;
  steps.unchecked = PMR_PI_MASK & ~(1u << dram::kPiCkca);
  follow_tracked(bench.apb_read(PMR_LANE_STATE));
}

// A lane that leaves tracking is left out of the step check, and one that
// comes back is checked again from its working indices.
void FaultEnv::follow_tracked(uint32_t lane_state) {
  uint32_t tracked = lane_state & 0xFu;
  for (int l = 0; l < dram::kLanes; l++) {
    bool now = tracked >> l & 1u;
    if (now == bool(steps_tracked >> l & 1u)) continue;
    uint32_t pis = 7u << (3 * l);
    if (!now) {
      steps.unchecked |= pis;
      continue;
    }
    for (int k = 0; k < 3; k++)
      steps.set_index(lane_pi(l, k), working(lane_pi(l, k)));
    steps.unchecked &= ~pis;
  }
  steps_tracked = tracked;
}

// POLLING
// Only windows that ended before the reads are passed on, so that their
// LANE_STATE is the one read here.
Poll FaultEnv::poll() {
  size_t ended = windows.ends.size();
  Poll p;
  p.cycle = bench.clk_cycles;
  p.sticky = bench.apb_read(PMR_STICKY);
  p.lane_state = bench.apb_read(PMR_LANE_STATE);
  p.lane_fallback = bench.apb_read(PMR_LANE_FALLBACK);
  p.recov = bench.apb_read(PMR_RECOV_STATUS);
  for (int bit = 0; bit < 16; bit++)
    if ((p.sticky >> bit & 1u) && !first_seen[bit]) first_seen[bit] = p.cycle;
  last = p;
  if (PMR_RECOV_ATTEMPT(p.recov)) {
    size_t open = train.ctrl.windows.size();
    if (retry_windows.size() < open + 1) retry_windows.resize(open + 1);
    retry_windows[open] = true;
    if (open) retry_windows[open - 1] = true;
  }
  follow_tracked(p.lane_state);
  if (!track_check) track_windows.done.clear();
  if (track_check) {
    track_rejoin(p.lane_state);
    while (!track_windows.done.empty()) {
      track_ref::WindowLog log = track_windows.done.front();
      track_windows.done.erase(track_windows.done.begin());
      track_window(log);
    }
  }
  if (on_poll) on_poll(p);
  while (windows_seen < ended) {
    windows_seen++;
    if (on_window_end) on_window_end(windows_seen);
    if (isolated_lanes) watch_isolation(windows_seen);
  }
  return p;
}

// The next window can open a few cycles after the last one ends, so a
// window end is polled at once, before its successor can change LANE_STATE.
void FaultEnv::step_to_poll() {
  size_t ended = windows.ends.size();
  for (unsigned n = 0; n < kPollCycles; n++) {
    bench.run_clk(1);
    if (windows.ends.size() != ended) return;
  }
}

void FaultEnv::run(uint64_t cycles) {
  uint64_t target = bench.clk_cycles + cycles;
  while (bench.clk_cycles < target) {
    poll();
    step_to_poll();
  }
}

bool FaultEnv::run_until(const std::function<bool(const Poll &)> &done,
                         uint64_t max_cycles) {
  uint64_t limit = bench.clk_cycles + max_cycles;
  while (bench.clk_cycles < limit) {
    if (done(poll())) return true;
    step_to_poll();
  }
  return false;
}

bool FaultEnv::wait_sticky(uint32_t bit, uint64_t max_cycles) {
  return run_until([&](const Poll &p) { return (p.sticky & bit) != 0; },
                   max_cycles);
}

void FaultEnv::clear_sticky(uint32_t bits) {
  bench.apb_write(PMR_STICKY, bits);
  for (int bit = 0; bit < 16; bit++)
    if (bits >> bit & 1u) first_seen[bit] = 0;
}

bool FaultEnv::wait_between_windows(uint64_t max_cycles) {
  return bench.run_until([&] { return windows.idle(bench); }, max_cycles);
}

bool FaultEnv::wait_windows(unsigned count) {
  size_t target = windows.ends.size() + count;
  return run_until([&](const Poll &) { return windows.ends.size() >= target; },
                   uint64_t(count + 2) * 4 * interval);
}

// LATENCY
unsigned FaultEnv::latency(uint64_t injected, uint64_t detected) const {
  return recov_ref::detection_windows(windows.starts, injected, detected);
}

void FaultEnv::report_latency(const std::string &kind, unsigned count) {
  if (count == kNotFlagged)
    bench.info("detection latency %s: never flagged", kind.c_str());
  else
    bench.info("detection latency %s: %u windows", kind.c_str(), count);
  unsigned &worst = worst_latency[kind];
  worst = std::max(worst, count);
}

// LANE CHECKS
bool FaultEnv::center_ok(int l) const {
  const PiBank &bank = train.bank;
  double ck = bank.phase_steps(dram::kPiCkca);
  return train.dram.rd_inside(l, bank.phase_steps(dram::pi_rdqs(l))) &&
         train.dram.wr_inside(l, bank.phase_steps(dram::pi_wdq(l)), ck);
}

unsigned FaultEnv::center_fail_mask() const {
  unsigned mask = 0;
  for (int l = 0; l < dram::kLanes; l++) mask |= unsigned(!center_ok(l)) << l;
  return mask;
}

int FaultEnv::working(int pi) {
  return int(PMR_WORK_INDEX(bench.apb_read(PMR_WORK(pi))));
}

int FaultEnv::last_good(int pi) {
  return int(PMR_GOOD_INDEX(bench.apb_read(PMR_WORK(pi))));
}

void FaultEnv::check_parked(int l, const char *when) {
  for (int k = 0; k < 3; k++) {
    int pi = lane_pi(l, k);
    uint32_t code = bench.apb_read(PMR_CODE(pi));
    int good = last_good(pi);
    int raw = train.tables[pi].code[good];
    // a fallback walk is a raw move, which may leave the raw code as index
    int index = int(PMR_CODE_INDEX(code));
    if ((index != good && index != raw) || int(PMR_CODE_RAW(code)) != raw ||
        train.bank.taken_code(pi) != raw)
      fail("%s: pi %d CODE 0x%08x, interpolator on %d, last-good index %d "
           "is raw code %d",
           when, pi, code, train.bank.taken_code(pi), good, raw);
  }
}

void FaultEnv::check_centered(int l, const char *when) {
  const DramModel &dram = train.dram;
  double ck = train.bank.phase_steps(dram::kPiCkca);
  struct Item {
    int pi;
    double center;
    double half;
  } items[2] = {
      {dram::pi_rdqs(l), dram.lane[l].rd_center, dram.lane[l].rd_width / 2},
      {dram::pi_wdq(l), dram.wr_center(l, ck), dram.lane[l].wr_width / 2}};
  for (const Item &item : items) {
    int index = working(item.pi);
    uint32_t code = bench.apb_read(PMR_CODE(item.pi));
    double phase = phase_of_index(train, item.pi, index);
    double off = std::fabs(dram::diff(phase, item.center));
    if (int(PMR_CODE_INDEX(code)) != index ||
        train.bank.taken_code(item.pi) != train.tables[item.pi].code[index])
      fail("%s: pi %d CODE 0x%08x, interpolator on %d, working index %d", when,
           item.pi, code, train.bank.taken_code(item.pi), index);
    if (off > kCenterSteps || off > item.half)
      fail("%s: pi %d working index %d lies %.2f steps from the eye center "
           "(half width %.2f)",
           when, item.pi, index, off, item.half);
  }
}

// ISOLATION
void FaultEnv::mark_isolation(unsigned fault_lanes) {
  isolated_lanes = ~fault_lanes & 0xFu;
  if (track_check)
    for (int l = 0; l < dram::kLanes; l++)
      if (fault_lanes >> l & 1u) track_follow(l, false);
  isolation_tracked = isolated_lanes;
  isolation_reported = 0;
  isolation_cycle = bench.clk_cycles;
  for (int l = 0; l < dram::kLanes; l++)
    for (int k = 1; k < 3; k++) {
      int pi = lane_pi(l, k);
      isolation_index[pi] = working(pi);
    }
}

double FaultEnv::center_distance(int pi, int index) const {
  int l = pi / 3;
  const DramModel &dram = train.dram;
  double center = pi % 3 == 2
                      ? dram.lane[l].rd_center
                      : dram.wr_center(l, train.bank.phase_steps(dram::kPiCkca));
  return dram::diff(phase_of_index(train, pi, index), center);
}

void FaultEnv::watch_isolation(unsigned window) {
  isolation_tracked &= last.lane_state & 0xFu;
  for (int l = 0; l < dram::kLanes; l++) {
    if (!(isolation_tracked >> l & 1u)) continue;
    for (int k = 1; k < 3; k++) {
      int pi = lane_pi(l, k);
      int index = working(pi);
      bool still = drift.rate[l] == 0.0;
      double off = still ? 0.0 : center_distance(pi, index);
      if (!still) {
        double ahead = drift.rate[l] > 0.0 ? off : -off;
        (k == 2 ? ahead_sum_read : ahead_sum_write) += ahead;
        ahead_count += k == 2;
      }
      double bound = k == 2 ? drift_bound : drift_bound_write;
      double &worst = k == 2 ? worst_isolation_read : worst_isolation_write;
      worst = std::max(worst, std::fabs(off));
      if (track_check && track.owned(pi) && !track.save_open(pi) &&
          index != track.work(pi) && !(track_reported >> pi & 1u)) {
        track_reported |= 1u << pi;
        fail("window %u: pi %d of lane %d on working index %d, the tracking "
             "reference has %d",
             window, pi, l, index, track.work(pi));
      }
      bool bad = still ? index != isolation_index[pi]
                       : std::fabs(off) > bound;
      if (!bad || (isolation_reported >> pi & 1u)) continue;
      isolation_reported |= 1u << pi;
      if (still)
        fail("window %u: pi %d of lane %d on working index %d, %d at the "
             "injection, with its eye still",
             window, pi, l, index, isolation_index[pi]);
      else
        fail("window %u: pi %d of lane %d on index %d, %.2f steps from its "
             "drifting eye center, above %.2f",
             window, pi, l, index, off, bound);
    }
  }
}

// Write DQS and CK/CA are never moved in mission. With still eyes no working
// code of read DQS or write DQ may move, and with drifting eyes each must
// stay within drift_bound of its eye center.
void FaultEnv::check_isolation(const char *when) {
  uint64_t now = bench.clk_cycles;
  for (int l = 0; l < dram::kLanes; l++) {
    if (!(isolated_lanes >> l & 1u)) continue;
    int wdqs = lane_pi(l, 0);
    if (unsigned n = codes.moves(wdqs, isolation_cycle, now))
      fail("%s: write DQS pi %d of lane %d moved %u times", when, wdqs, l, n);
    for (int k = 1; k < 3; k++) {
      int pi = lane_pi(l, k);
      int index = working(pi);
      if (drift.rate[l] == 0.0) {
        if (index != isolation_index[pi])
          fail("%s: pi %d of lane %d on working index %d, %d before, with "
               "its eye still",
               when, pi, l, index, isolation_index[pi]);
        continue;
      }
      double off = center_distance(pi, index);
      double bound = k == 2 ? drift_bound : drift_bound_write;
      double &worst = k == 2 ? worst_isolation_read : worst_isolation_write;
      worst = std::max(worst, std::fabs(off));
      if (std::fabs(off) > bound)
        fail("%s: pi %d of lane %d on index %d, %.2f steps from its "
             "drifting eye center, above %.2f",
             when, pi, l, index, off, bound);
    }
  }
  if (unsigned n = codes.moves(dram::kPiCkca, isolation_cycle, now))
    fail("%s: CK/CA moved %u times", when, n);
}

// STATUS CHECKS
void expect_watchdogs(FaultEnv &env, uint32_t want, const char *when) {
  uint32_t status = env.bench.apb_read(PMR_WDOG_STATUS);
  uint32_t sticky = env.bench.apb_read(PMR_STICKY);
  if (status != want)
    env.fail("%s: WDOG_STATUS 0x%02x, expected 0x%02x", when, status, want);
  if (bool(sticky & PMR_STK_WDOG) != (want != 0))
    env.fail("%s: STICKY 0x%04x, WDOG expected %d", when, sticky, want != 0);
}

void expect_sticky_bits(FaultEnv &env, uint32_t set, uint32_t clear,
                        const char *when) {
  uint32_t sticky = env.bench.apb_read(PMR_STICKY);
  if ((sticky & set) != set || (sticky & clear))
    env.fail("%s: STICKY 0x%04x, expected 0x%04x set and 0x%04x clear", when,
             sticky, set, clear);
}

void clear_status(FaultEnv &env) {
  Bench &b = env.bench;
  env.clear_sticky(PMR_STK_ALL);
  b.apb_write(PMR_WDOG_STATUS, PMR_WDOG_STATUS_MASK);
  b.apb_write(PMR_LANE_FALLBACK, PMR_LANE_FALLBACK_MASK);
  b.apb_write(PMR_PI_FALLBACK, PMR_PI_FALLBACK_MASK);
  b.apb_write(PMR_PARITY_PI, PMR_PI_MASK);
}
