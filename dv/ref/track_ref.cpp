#include "track_ref.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>

namespace track_ref {

namespace {

const int kOpPatWrite = 7;
const int kOpPatRead = 8;
const int kOpPrbWrite = 9;
const int kOpPrbRead = 10;
const int kOpWlEnter = 1;
const int kOpWlExit = 3;
const int kOpMprEnter = 4;
const int kOpMprExit = 6;
const unsigned kProblemLimit = 12;  // per window

const uint64_t kPatMpr = 0xFF00FF00FF00FF00ull;
const uint64_t kPatterns[4] = {0xAA55AA5555AA55AAull, 0x0F0FF0F0C3C33C3Cull,
                               0xFE01FD02FB04F708ull, 0x01FE02FD04FB08F7ull};
const uint8_t kDqsExpect = 0x55;

std::string format(const char *fmt, ...) {
  char text[300];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  return text;
}

uint64_t pattern_of(const Command &read) {
  return read.opcode() == 5 ? kPatMpr : kPatterns[read.select() & 3];
}

// next raw code on the walk from a to b, the shorter way round
int walk_step(int from, int to) {
  int up = mod128(to - from);
  return mod128(from + (up <= 64 ? 1 : -1));
}

// the rotation of edges by n mod 8
bool rotation_names(unsigned n, int edge) {
  switch (n % 8) {
    case 0:
    case 2:
    case 5:
      return edge == RD_LEFT;
    case 1:
    case 4:
    case 6:
      return edge == RD_RIGHT;
    case 3:
      return edge == WR_LEFT;
    default:
      return edge == WR_RIGHT;
  }
}

int log2_of(int reads) { return reads >= 4 ? 2 : reads >= 2 ? 1 : 0; }

}  // namespace

// SETTINGS
int Settings::span_used(bool widened) const {
  unsigned s = widened ? retry_span : span;
  return int(std::min(4u, std::max(1u, s)));
}

int Settings::reads_used() const {
  unsigned r = reads & 0xFu;
  return r >= 4 ? 4 : r >= 2 ? 2 : 1;
}

int Settings::write_reads_used() const { return std::min(2, reads_used()); }

int Settings::acc_used() const { return int(std::min(8u, std::max(1u, acc))); }

int Settings::persist_used() const {
  return int(std::min(8u, std::max(1u, persist)));
}

uint32_t Settings::trk_cfg(bool track_en, bool recover_en) const {
  return (track_en ? 1u : 0u) | (recover_en ? 2u : 0u) | (span & 0xFu) << 4 |
         (reads & 0xFu) << 8 | (edge_set & 0xFu) << 12 | (hyst & 0xFFu) << 16 |
         (acc & 0xFu) << 24 | (persist & 0xFu) << 28;
}

bool write_window(unsigned n) { return n % 8 == 3 || n % 8 == 7; }

// PHASE ARITHMETIC
int mod128(int value) { return ((value % 128) + 128) % 128; }

int wrap16(int64_t value) {
  return int(((value % kPeriod) + kPeriod) % kPeriod);
}

int sd(int64_t value) {
  int w = wrap16(value);
  return w >= kPeriod / 2 ? w - kPeriod : w;
}

int64_t shift_down(int64_t value, int bits) {
  int64_t unit = int64_t(1) << bits;
  int64_t q = value / unit;
  if (value % unit != 0 && value < 0) q--;
  return q;
}

int ph(const train_ref::Table &table, int index) {
  int k = mod128(index);
  int residue = table.valid ? table.residue[k] : 0;
  return wrap16(512 * int64_t(k) + 16 * int64_t(residue));
}

int probe_points(int estimate, int span, bool left, int points[kMaxPoints]) {
  int b = wrap16(estimate) >> 9;
  int m = 2 * span;
  for (int i = 0; i < m; i++)
    points[i] = left ? mod128(b - span + 1 + i) : mod128(b + span - i);
  return m;
}

int64_t point_count(int matches, int arrived, int reads) {
  if (arrived <= 0) return 0;
  // U(r) = 4096 R / r rounded to nearest
  int64_t scale = (2 * 4096 * int64_t(reads) + arrived) / (2 * arrived);
  int64_t corrected = std::max<int64_t>(0, 2 * int64_t(matches) - 64 * arrived);
  return (corrected * scale + 2048) >> 12;
}

int window_estimate(const int *phases, const int *matches, int count,
                    int reads, bool left, const int *arrived,
                    const int *indices, int reach) {
  int d = left ? 1 : -1;
  std::vector<int64_t> g(count);
  for (int i = 0; i < count; i++)
    g[i] = point_count(matches[i], arrived ? arrived[i] : reads, reads);
  int64_t area = 0;
  for (int i = 0; i + 1 < count; i++)
    area += (g[i] + g[i + 1]) * d * sd(phases[i + 1] - phases[i]);
  int s = 7 + log2_of(reads);
  int64_t shift = shift_down(area + (int64_t(1) << (s - 1)), s);
  // the probe extended two steps at both ends, passing inside, failing out
  int64_t tail = 8 * (64 * int64_t(reads) - g[0] - g[count - 1]) / reads;
  int estimate = wrap16(phases[count - 1] - d * shift + d * tail);
  if (!indices) return estimate;

  // end points held against their grid points
  int inner = wrap16(512 * int64_t(mod128(indices[count - 1])) + reach * d);
  int outer = wrap16(512 * int64_t(mod128(indices[0])) - reach * d);
  if (g[count - 1] < 8 * reads) {
    if (d * sd(estimate - inner) < 0) estimate = inner;
  } else if (g[0] > 56 * reads) {
    if (d * sd(estimate - outer) > 0) estimate = outer;
  }
  return estimate;
}

int64_t q_of(int count) {
  static const int64_t q[9] = {0,     65536, 32768, 21845, 16384,
                               13107, 10923, 9362,  8192};
  return q[std::min(8, std::max(0, count))];
}

void History::clear() {
  for (int i = 0; i < kSlots; i++) {
    slot[i] = 0;
    valid[i] = false;
  }
}

int accumulate(int estimate, const History &history, unsigned n, int acc) {
  int count = 0;
  int64_t sum = 0;
  for (int j = 0; j < acc; j++) {
    int s = int((n - unsigned(j)) % kSlots);
    if (!history.valid[s]) continue;
    count++;
    sum += sd(history.slot[s] - estimate);
  }
  if (count == 0) return estimate;
  return wrap16(estimate + shift_down(sum * q_of(count) + (1 << 15), 16));
}

Decision decide(const train_ref::Table &table, int work, int left, int right,
                int hyst) {
  Decision d;
  int p = ph(table, work);
  int width = wrap16(right - left);
  int center = wrap16(left + (width >> 1));
  d.center = sd(center - p);
  d.direction = d.center >= 0 ? 1 : -1;
  // the first entry of another raw code more than HYST beyond P
  int raw = table.code[mod128(work)];
  d.neighbour = mod128(work + 4 * d.direction);
  for (int j = 1; j <= 4; j++) {
    int k = mod128(work + j * d.direction);
    if (table.code[k] != raw && d.direction * sd(ph(table, k) - p) > hyst) {
      d.neighbour = k;
      break;
    }
  }
  d.distance = sd(ph(table, d.neighbour) - p);
  d.move = std::abs(d.center - d.distance) + hyst < std::abs(d.center);
  d.target = d.move ? mod128(work + d.direction) : mod128(work);
  return d;
}

bool persist(bool wanted, int direction, int k, int &wanted_direction,
             int &count) {
  if (!wanted) {
    count = 0;
    return false;
  }
  count = wanted_direction == direction ? count + 1 : 1;
  wanted_direction = direction;
  if (count < k) return false;
  count = 0;
  return true;
}

int edge_field(int estimate, int work) {
  int64_t value = shift_down(sd(estimate - 512 * int64_t(work)) + 64, 7);
  return int(std::min<int64_t>(127, std::max<int64_t>(-128, value)));
}

// WINDOW PROTOCOL
// The rise falls due with the interval and is held until maint_ack has been
// seen low and the preparation has finished. A condition that ends at edge t
// lets the rise come at t, or at t + 1 where the block registers it first.
RiseBounds rise_bounds(const RiseCause &cause) {
  RiseBounds bounds;
  bounds.first = std::max({cause.due, cause.ack_low,
                           cause.prepare_start + 1});
  bounds.last = std::max({cause.due, cause.ack_low + 1,
                          cause.prepare_start + kPrepareCycles});
  return bounds;
}

int setting_in_force(const std::vector<uint64_t> &write_edges,
                     uint64_t prepare_start, bool &close) {
  int chosen = -1;
  close = false;
  for (size_t i = 0; i < write_edges.size(); i++) {
    uint64_t edge = write_edges[i];
    if (edge + 1 >= prepare_start && edge <= prepare_start) close = true;
    if (edge + 1 < prepare_start) chosen = static_cast<int>(i);
  }
  return chosen;
}

int dq_matches(const Command &read, int lane) {
  if (!read.matched[lane]) return 0;
  return 64 - __builtin_popcountll(read.dq[lane] ^ pattern_of(read));
}

bool read_passes(const Command &read, int lane) {
  return read.matched[lane] && read.dq[lane] == pattern_of(read) &&
         read.dqs[lane] == kDqsExpect;
}

// TRACKER STATE
void Tracker::start(const LaneSetup lanes[kLanes], const int work[kPiNum]) {
  for (int l = 0; l < kLanes; l++) {
    setup[l] = lanes[l];
    lane_armed[l] = false;
    fail_row[l] = 0;
    for (int e = 0; e < kEdgeNum; e++) history[l][e].clear();
  }
  for (int pi = 0; pi < kPiNum; pi++) {
    work_index[pi] = good_index[pi] = mod128(work[pi]);
    open_save[pi] = false;
    wanted_direction[pi] = wanted_count[pi] = 0;
    fresh[pi] = false;
  }
  window_n = 0;
  restore_next = false;
  center_known = true;
  center_fails = 0;
  faulty_lanes = 0;
  mpr_open = wl_open = false;
}

void Tracker::follow(int lane, bool on) {
  follow_lane[lane] = on;
  if (!on) {
    lane_armed[lane] = false;
    edge_valid[lane] = false;
  }
}

void Tracker::rejoin(int lane, const LaneSetup &results, const int work[3]) {
  follow_lane[lane] = true;
  setup[lane] = results;
  lane_armed[lane] = false;
  fail_row[lane] = 0;
  faulty_lanes &= ~(1u << lane);
  for (int k = 0; k < 3; k++) {
    work_index[3 * lane + k] = good_index[3 * lane + k] = mod128(work[k]);
    open_save[3 * lane + k] = false;
    wanted_direction[3 * lane + k] = wanted_count[3 * lane + k] = 0;
    fresh[3 * lane + k] = false;
  }
}

void Tracker::settle_save(int pi, int index) {
  if (!open_save[pi]) return;
  work_index[pi] = good_index[pi] = mod128(index);
  open_save[pi] = false;
}

int Tracker::code_of(int pi, int index) const {
  return tables[pi].code[mod128(index)];
}

bool Tracker::lane_tracked(int lane) const {
  return follow_lane[lane] && !(faulty_lanes >> lane & 1u);
}

bool Tracker::owned(int pi) const {
  if (pi >= 3 * kLanes) return false;
  int l = pi / 3;
  if (!lane_tracked(l)) return false;
  if (pi == pi_rdqs(l)) return setup[l].rd_ok;
  if (pi == pi_wdq(l)) return setup[l].wr_ok;
  return false;
}

// PREPARATION
Plan Tracker::prepare() {
  Plan p;
  p.n = window_n;
  p.pattern = int(window_n % 4);
  p.write = write_window(window_n);
  int span = settings.span_used(false);
  int reads = p.write ? settings.write_reads_used() : settings.reads_used();
  p.per_point = reads;

  for (int l = 0; l < kLanes; l++) {
    bool tracked = lane_tracked(l);
    if (!tracked) {
      lane_armed[l] = false;
    } else if (!lane_armed[l]) {
      const LaneSetup &s = setup[l];
      estimates[l][RD_LEFT] = wrap16(512 * int64_t(s.rd_left) - 256);
      estimates[l][RD_RIGHT] = wrap16(512 * int64_t(s.rd_right) + 256);
      estimates[l][WR_LEFT] = wrap16(512 * int64_t(s.wr_left) - 256);
      estimates[l][WR_RIGHT] = wrap16(512 * int64_t(s.wr_right) + 256);
      // a tracked interpolator centers its edges on its working phase
      if (s.rd_ok) {
        int p = ph(tables[pi_rdqs(l)], work_index[pi_rdqs(l)]);
        int half = 256 * mod128(s.rd_right - s.rd_left);
        estimates[l][RD_LEFT] = wrap16(int64_t(p) - half - 256);
        estimates[l][RD_RIGHT] = wrap16(int64_t(p) + half + 256);
      }
      if (s.wr_ok) {
        int p = ph(tables[pi_wdq(l)], work_index[pi_wdq(l)]);
        int half = 256 * mod128(s.wr_right - s.wr_left);
        estimates[l][WR_LEFT] = wrap16(int64_t(p) - half - 256);
        estimates[l][WR_RIGHT] = wrap16(int64_t(p) + half + 256);
      }
      for (int e = 0; e < kEdgeNum; e++) history[l][e].clear();
      for (int k = 0; k < 3; k++) {
        wanted_direction[3 * l + k] = wanted_count[3 * l + k] = 0;
        fresh[3 * l + k] = false;
      }
      lane_armed[l] = true;
      edge_valid[l] = true;
    }
    p.rd_tracked[l] = tracked && setup[l].rd_ok;
    p.wr_tracked[l] = tracked && setup[l].wr_ok;
  }

  // decisions
  for (int pi = 0; pi < kPiNum; pi++) {
    p.work[pi] = work_index[pi];
    p.moved[pi] = work_index[pi];
  }
  for (int l = 0; l < kLanes; l++)
    for (int read = 0; read < 2; read++) {
      bool tracked = read ? p.rd_tracked[l] : p.wr_tracked[l];
      int pi = read ? pi_rdqs(l) : pi_wdq(l);
      if (!tracked) {
        wanted_count[pi] = 0;
        fresh[pi] = false;
        continue;
      }
      int left = estimates[l][read ? RD_LEFT : WR_LEFT];
      int right = estimates[l][read ? RD_RIGHT : WR_RIGHT];
      p.decision[pi] = decide(tables[pi], work_index[pi], left, right,
                              int(settings.hyst));
      p.decided[pi] = true;
      Decision &d = p.decision[pi];

      // decided only after a new valid slot of one of its edges
      if (!fresh[pi]) {
        d.move = false;
        d.target = mod128(work_index[pi]);
        p.moved[pi] = d.target;
        continue;
      }
      fresh[pi] = false;

      p.wanted[pi] = d.move;
      if (!persist(d.move, d.direction, settings.persist_used(),
                   wanted_direction[pi], wanted_count[pi])) {
        d.move = false;
        d.target = mod128(work_index[pi]);
      }
      p.moved[pi] = d.target;
      if (std::abs(d.distance) <= int(settings.hyst) && std::abs(d.center) > 512)
        stats.held++;
    }

  // probe points
  for (int l = 0; l < kLanes; l++)
    for (int e = 0; e < kEdgeNum; e++) {
      bool tracked = is_read_edge(e) ? p.rd_tracked[l] : p.wr_tracked[l];
      if (!tracked || !rotation_names(window_n, e) ||
          !(settings.edge_set >> e & 1u))
        continue;
      p.probed[l][e] = true;
      p.count[l][e] =
          probe_points(estimates[l][e], span, is_left_edge(e), p.points[l][e]);
      int &steps = is_read_edge(e) ? p.read_steps : p.write_steps;
      steps = std::max(steps, p.count[l][e]);
    }

  // commands
  uint8_t c = uint8_t(p.pattern);
  p.commands.push_back(uint8_t(kOpPatWrite | c << 4));
  p.commands.push_back(uint8_t(kOpPatRead | c << 4));
  for (int k = 0; k < p.read_steps; k++)
    for (int r = 0; r < reads; r++)
      p.commands.push_back(uint8_t(kOpPatRead | c << 4));
  for (int k = 0; k < p.write_steps; k++)
    for (int j = 0; j < reads; j++)
      p.commands.push_back(uint8_t(kOpPrbWrite | (k * reads + j) << 4));
  for (int k = 0; k < p.write_steps; k++)
    for (int j = 0; j < reads; j++)
      p.commands.push_back(uint8_t(kOpPrbRead | (k * reads + j) << 4));
  return p;
}

Plan Tracker::preview() const {
  Tracker copy = *this;
  return copy.prepare();
}

void Tracker::expected_codes(const Plan &p, const bool passed[kLanes],
                             size_t index, int codes[kPiNum]) const {
  size_t per = size_t(p.per_point);
  int steps = p.write ? p.write_steps : p.read_steps;
  size_t probe_end = 2 + size_t(steps) * per;
  size_t back_end = probe_end + (p.write ? size_t(steps) * per : 0);
  enum { CENTER, PROBE, HOME } step;
  int k = 0;
  if (index < 2) {
    step = CENTER;
  } else if (index < probe_end) {
    step = PROBE;
    k = int((index - 2) / per);
  } else {
    step = HOME;  // read-back of a write window, then the slot
  }
  (void)back_end;

  for (int pi = 0; pi < kPiNum; pi++) {
    int l = pi / 3;
    if (pi < 3 * kLanes && !follow_lane[l]) {
      codes[pi] = -1;
      continue;
    }
    if (!p.decided[pi]) {
      codes[pi] = -2;  // unchanged from the open of the window
      continue;
    }
    bool read = pi == pi_rdqs(l);
    int moved = code_of(pi, p.moved[pi]);
    int work = code_of(pi, passed[l] ? p.moved[pi] : p.work[pi]);
    int e = -1;
    for (int edge = 0; edge < kEdgeNum; edge++)
      if (is_read_edge(edge) == read && p.probed[l][edge]) e = edge;
    switch (step) {
      case CENTER:
        codes[pi] = moved;
        break;
      case PROBE:
        if (e < 0) {
          codes[pi] = moved;
        } else {
          int m = p.count[l][e];
          codes[pi] = code_of(pi, p.points[l][e][m - 1 - std::min(k, m - 1)]);
        }
        break;
      case HOME:
        codes[pi] = work;
        break;
    }
  }
}

void Tracker::targets(const Plan &p, const bool passed[kLanes], int pi,
                      std::vector<int> &list) const {
  list.clear();
  if (!p.decided[pi]) return;
  int l = pi / 3;
  bool read = pi == pi_rdqs(l);
  list.push_back(code_of(pi, p.moved[pi]));
  for (int e = 0; e < kEdgeNum; e++) {
    if (is_read_edge(e) != read || !p.probed[l][e]) continue;
    int m = p.count[l][e];
    for (int k = 0; k < m; k++)
      list.push_back(code_of(pi, p.points[l][e][m - 1 - k]));
  }
  list.push_back(code_of(pi, passed[l] ? p.moved[pi] : p.work[pi]));
}

// Every code change of an interpolator must be the next code on the walk
// toward its current target, and a complete window leaves it on the last.
void Tracker::check_walks(const WindowLog &log, const Plan *plan,
                          const bool passed[kLanes], bool complete,
                          std::vector<std::string> &problems) {
  for (int pi = 0; pi < kPiNum; pi++) {
    int l = pi / 3;
    int late = late_goal[pi];
    late_goal[pi] = -1;
    if (pi < 3 * kLanes && !follow_lane[l]) continue;
    std::vector<int> list[2];
    int choices = 1;
    if (plan) {
      targets(*plan, passed, pi, list[0]);
    } else if (owned(pi)) {
      list[0].push_back(code_of(pi, work_index[pi]));
      if (open_save[pi]) {
        list[1].push_back(code_of(pi, open_new[pi]));
        choices = 2;
      }
    }

    bool any_ok = false;
    std::string first_problem;
    for (int choice = 0; choice < choices && !any_ok; choice++) {
      const std::vector<int> &goal = list[choice];
      int current = log.code_open[pi];
      size_t j = 0;
      bool late_landed = false;
      std::string problem;
      for (const CodeChange &change : log.changes) {
        if (change.pi != pi) continue;

        // end of a step launched before the drop, not a move of this window
        if (late >= 0 && !late_landed &&
            change.cycle <= log.open + late_cycles &&
            change.code == walk_step(current, late)) {
          late_landed = true;
          current = change.code;
          continue;
        }

        while (j < goal.size() && current == goal[j]) j++;
        if (j == goal.size()) {
          problem = format("pi %d moved %d -> %d at cycle %llu with no move "
                           "of its own due",
                           pi, current, change.code,
                           (unsigned long long)change.cycle);
          break;
        }
        int next = walk_step(current, goal[j]);
        if (change.code != next) {
          problem = format("pi %d moved %d -> %d at cycle %llu, its walk to "
                           "raw code %d goes to %d",
                           pi, current, change.code,
                           (unsigned long long)change.cycle, goal[j], next);
          break;
        }
        current = change.code;
      }
      while (problem.empty() && j < goal.size() && current == goal[j]) j++;
      if (problem.empty() && complete && j < goal.size())
        problem = format("pi %d stopped on raw code %d, next target %d (%zu "
                         "of %zu)",
                         pi, current, goal[j], j, goal.size());
      if (problem.empty() && log.code_close[pi] != current)
        problem = format("pi %d closed on raw code %d, its changes end on %d",
                         pi, log.code_close[pi], current);
      if (problem.empty()) {
        any_ok = true;
        if (log.early() && j < goal.size() && current != goal[j])
          late_goal[pi] = goal[j];
      } else if (first_problem.empty())
        first_problem = problem;
    }
    if (!any_ok) problems.push_back(first_problem);
  }
}

void Tracker::modes(const WindowLog &log) {
  for (const Command &c : log.commands) {
    if (c.opcode() == kOpMprEnter) mpr_open = true;
    if (c.opcode() == kOpMprExit) mpr_open = false;
    if (c.opcode() == kOpWlEnter) wl_open = true;
    if (c.opcode() == kOpWlExit) wl_open = false;
  }
}

// RESTORE WINDOW
void Tracker::restore(const WindowLog &log, std::vector<std::string> &problems) {
  bool mpr_exit = false, wl_exit = false;
  for (const Command &c : log.commands) {
    bool allowed = (c.opcode() == kOpMprExit && mpr_open && !mpr_exit) ||
                   (c.opcode() == kOpWlExit && wl_open && !wl_exit);
    mpr_exit = mpr_exit || c.opcode() == kOpMprExit;
    wl_exit = wl_exit || c.opcode() == kOpWlExit;
    if (!allowed)
      problems.push_back(format("restore window sent 0x%02x at cycle %llu",
                                c.cmd, (unsigned long long)c.cycle));
  }
  if (!log.early()) {
    if (mpr_open && !mpr_exit)
      problems.push_back("restore window ended without MPR_EXIT after an "
                         "MPR_ENTER");
    if (wl_open && !wl_exit)
      problems.push_back("restore window ended without WL_EXIT after a "
                         "WL_ENTER");
  }
  bool none[kLanes] = {};
  check_walks(log, nullptr, none, !log.early(), problems);

  // a save left open by the drop is settled by the code it returned to
  if (log.early()) return;
  for (int pi = 0; pi < kPiNum; pi++) {
    if (!open_save[pi]) continue;
    int old_code = code_of(pi, work_index[pi]);
    int new_code = code_of(pi, open_new[pi]);
    if (old_code == new_code) continue;
    if (log.code_close[pi] == new_code) {
      work_index[pi] = good_index[pi] = open_new[pi];
      open_save[pi] = false;
    } else if (log.code_close[pi] == old_code) {
      open_save[pi] = false;
    }
  }
}

// TRACKING WINDOW
void Tracker::window(const WindowLog &log, std::vector<std::string> &problems) {
  size_t first_problem = problems.size();
  if (restore_next) {
    restore(log, problems);
    restore_next = log.early();
    stats.restores++;
    modes(log);
    if (problems.size() > first_problem + kProblemLimit)
      problems.resize(first_problem + kProblemLimit);
    return;
  }
  for (int pi = 0; pi < kPiNum; pi++)
    if (open_save[pi])
      problems.push_back(format("pi %d working index open between %d and %d "
                                "at the next tracking window",
                                pi, work_index[pi], open_new[pi]));

  Plan p = prepare();
  last_plan = p;

  // COMMANDS
  size_t own = p.commands.size();
  size_t seen = log.commands.size();
  size_t compared = std::min(seen, own);
  bool in_order = true;
  for (size_t i = 0; i < compared && in_order; i++)
    if (log.commands[i].cmd != p.commands[i]) {
      problems.push_back(format("window %u command %zu is 0x%02x at cycle "
                                "%llu, expected 0x%02x",
                                p.n, i, log.commands[i].cmd,
                                (unsigned long long)log.commands[i].cycle,
                                p.commands[i]));
      in_order = false;
    }
  if (!log.early() && seen < own)
    problems.push_back(format("window %u sent %zu commands, expected %zu", p.n,
                              seen, own));
  if (seen > own) {
    if (!slots)
      problems.push_back(format("window %u sent %zu commands, expected %zu",
                                p.n, seen, own));
    stats.slot_commands += unsigned(seen - own);
  }

  // CENTER CHECK
  bool have_center = in_order && seen >= 2;
  bool passed[kLanes] = {};
  for (int l = 0; l < kLanes; l++)
    passed[l] = have_center && read_passes(log.commands[1], l);
  enum { SAVED, NOT_SAVED, OPEN } save = have_center ? SAVED : NOT_SAVED;
  if (log.early() && have_center) {
    uint64_t retired = log.commands[1].retired;
    if (retired == 0 || retired >= log.drop)
      save = NOT_SAVED;
    else if (retired + drop_margin > log.drop)
      save = OPEN;
  }
  bool effective[kLanes];
  for (int l = 0; l < kLanes; l++) effective[l] = passed[l] && save != NOT_SAVED;

  // codes at every command
  unsigned code_problems = 0;
  for (size_t i = 0; i < seen && in_order; i++) {
    if (i >= own && !slots) break;
    int want[kPiNum];
    expected_codes(p, effective, i, want);
    for (int pi = 0; pi < kPiNum; pi++) {
      int expect = want[pi] == -2 ? log.code_open[pi] : want[pi];
      if (expect < 0 || log.commands[i].codes[pi] == expect) continue;
      if (code_problems++ < 4)
        problems.push_back(format("window %u command %zu (0x%02x) at cycle "
                                  "%llu: pi %d on raw code %d, expected %d",
                                  p.n, i, log.commands[i].cmd,
                                  (unsigned long long)log.commands[i].cycle,
                                  pi, log.commands[i].codes[pi], expect));
    }
  }
  for (int pi = 0; pi < kPiNum; pi++)
    if (p.decided[pi] && log.code_open[pi] != code_of(pi, p.work[pi]))
      problems.push_back(format("window %u opened with pi %d on raw code %d, "
                                "working index %d holds %d",
                                p.n, pi, log.code_open[pi], p.work[pi],
                                code_of(pi, p.work[pi])));

  // SAVES
  for (int pi = 0; pi < kPiNum; pi++) {
    int l = pi / 3;
    if (!p.decided[pi] || !passed[l] || p.moved[pi] == p.work[pi]) continue;
    if (save == SAVED) {
      work_index[pi] = good_index[pi] = p.moved[pi];
      stats.moves++;
    } else if (save == OPEN) {
      open_save[pi] = true;
      open_new[pi] = p.moved[pi];
    }
  }

  // verdicts and the fault rule
  if (save == SAVED) {
    center_known = true;
    center_fails = 0;
    for (int l = 0; l < kLanes; l++) {
      if (!passed[l]) center_fails |= 1u << l;
      if (!follow_lane[l] || (faulty_lanes >> l & 1u)) continue;
      fail_row[l] = passed[l] ? 0 : fail_row[l] + 1;
      if (!passed[l]) stats.center_fails++;
      if (fail_row[l] >= 2) faulty_lanes |= 1u << l;
    }
  } else if (save == OPEN) {
    center_known = false;
  }

  if (log.early()) {
    stats.dropped++;
    restore_next = true;
    check_walks(log, &p, effective, false, problems);
    modes(log);
    if (problems.size() > first_problem + kProblemLimit)
      problems.resize(first_problem + kProblemLimit);
    return;
  }

  // ESTIMATES
  unsigned slot = window_n % kSlots;
  int per = p.per_point;
  size_t back_start = 2 + size_t(p.write_steps) * per;
  for (int l = 0; l < kLanes; l++)
    for (int e = 0; e < kEdgeNum; e++) {
      bool tracked = is_read_edge(e) ? p.rd_tracked[l] : p.wr_tracked[l];
      if (!tracked) continue;
      History &h = history[l][e];
      h.valid[slot] = false;
      if (p.probed[l][e] && in_order && seen >= own) {
        int m = p.count[l][e];
        int phases[kMaxPoints], matches[kMaxPoints], arrived[kMaxPoints];
        bool lost = false;  // a point with every read expired
        for (int i = 0; i < m; i++) {
          int k = m - 1 - i;
          phases[i] = ph(tables[edge_pi(l, e)], p.points[l][e][i]);
          matches[i] = 0;
          arrived[i] = 0;
          for (int r = 0; r < per; r++) {
            size_t at = is_read_edge(e) ? 2 + size_t(k) * per + r
                                        : back_start + size_t(k) * per + r;
            matches[i] += dq_matches(log.commands[at], l);
            arrived[i] += log.commands[at].matched[l];
          }
          lost = lost || arrived[i] == 0;
        }
        h.slot[slot] = window_estimate(phases, matches, m, per,
                                       is_left_edge(e), arrived,
                                       p.points[l][e],
                                       is_read_edge(e) ? 512 : 1024);
        h.valid[slot] = !lost;
        if (!lost) fresh[edge_pi(l, e)] = true;
        stats.probes[e]++;
      }
      estimates[l][e] =
          accumulate(estimates[l][e], h, window_n, settings.acc_used());
    }

  // edge register
  for (int l = 0; l < kLanes; l++) {
    if (!lane_armed[l]) continue;
    uint32_t value = 0;
    for (int e = 0; e < kEdgeNum; e++) {
      int field = edge_field(estimates[l][e], work_index[edge_pi(l, e)]);
      value |= uint32_t(field & 0xFF) << (8 * e);
    }
    edge_register[l] = value;
    edge_valid[l] = true;
  }

  check_walks(log, &p, passed, true, problems);
  modes(log);
  stats.tracking++;
  window_n++;
  if (problems.size() > first_problem + kProblemLimit)
    problems.resize(first_problem + kProblemLimit);
}

}  // namespace track_ref
