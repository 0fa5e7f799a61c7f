#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "../../sw/pmr_regs.h"
#include "../models/ctrl_model.h"
#include "bench.h"
#include "drop_bench.h"
#include "mission_env.h"

using namespace drop_bench;

namespace {

// DROP BOUNDS AT THE ENDS OF A SLOT
// Offsets in edges from the reference edge of each case. A drop at or
// before early_last has the early outcome, a drop at or after late_first the
// late one, and a drop in between may have either.
struct DropBound {
  const char *name;
  const char *reference;  // name of the reference edge in the table
  unsigned first;         // first offset of the sweep
  unsigned early_last;
  unsigned late_first;
  bool early_cut;  // early outcome is a cut slot, late a slice kept
};

// reference d: the last read of the slice's last point retired, or three
// edges after the point's write burst left when that is later
const DropBound kWritePause = {"write-eye pause", "d", 1, 5, 6, true};
// reference g: the slice's closing MPR_EXIT taken
const DropBound kReadPause = {"read-eye pause", "g", 1, 2, 3, true};
// reference t: the last burst of the tracker's last read sampled, or SETTLE
// + 1 edges after the last rise of pi_update, whichever is later. The slot
// starts at t + 3 and later in the windows of start_delay(), and offsets
// are counted as if it started at t + 3.
const DropBound kSlotStart = {"slot start", "t", 0, 3, 4, false};

const unsigned kMinDecided = 4;   // decidable drops that a run must judge
const unsigned kSlicePoints = 8;  // s, points of a mission slice

const unsigned kOffsetLast = 10;
const unsigned kNever = 1u << 30;
const unsigned kTries = 4;  // windows in which a planned drop may not come
const unsigned kRedo = 4;   // plans again of an offset whose drops were not decided

enum Outcome { OUT_SLICE, OUT_CUT, OUT_OTHER, kOutcomes };

// What the ports tell of the slice at a drop. Only a decided drop is held
// to the bounds.
enum Kind { KIND_DECIDED, KIND_RUN_END, KIND_UNDECIDED, KIND_RUNNING, kKinds };

const char *kind_name(Kind k) {
  static const char *names[] = {"decidable", "run end", "undecidable",
                                "running"};
  return names[k];
}

// drops of one case, by offset
struct Tally {
  const DropBound *bound = nullptr;
  std::vector<unsigned> pending;  // offsets still to plan
  unsigned tries[kOffsetLast + 2] = {};
  unsigned early[kOffsetLast + 2] = {};  // delay taken down after an overshoot
  unsigned seen[kOffsetLast + 2][kOutcomes] = {};
  unsigned closed[kOffsetLast + 2] = {};  // window closed before the drop
  unsigned either = 0;  // drops between the bounds
  unsigned kinds[kKinds] = {};
  unsigned redone[kOffsetLast + 2] = {};  // planned again after a drop not decided
  unsigned starts[10] = {};  // slot start drops by edges from t to the start
  unsigned anchor_late[4] = {};  // planned anchor after t by 0, 1, 2, more

  void init(const DropBound &b, unsigned rounds) {
    bound = &b;
    for (unsigned r = 0; r < rounds; r++)
      for (unsigned k = b.first; k <= kOffsetLast; k++) pending.push_back(k);
    // nearest the turn first, because a step has few attempts to cut
    std::stable_sort(pending.begin(), pending.end(), [&](unsigned x, unsigned y) {
      auto distance = [&](unsigned k) {
        if (k <= b.early_last) return b.early_last - k;
        return k >= b.late_first ? k - b.late_first : 0u;
      };
      return distance(x) < distance(y);
    });
  }
  bool cuts(unsigned offset) const {
    return bound->early_cut ? offset < bound->late_first
                            : offset > bound->early_last;
  }
  void take(unsigned offset) {
    auto found = std::find(pending.begin(), pending.end(), offset);
    if (found != pending.end()) pending.erase(found);
  }
};

const char *outcome_name(Outcome o) {
  return o == OUT_SLICE ? "slice" : o == OUT_CUT ? "cut" : "other";
}

// SETTINGS
// Settings that may move the turn points, each with its reset value.
struct BoundSettings {
  unsigned settle = PMR_SETTLE_RESET;
  unsigned reads = 4;        // TRN_CFG.READS
  unsigned retry_reads = 8;  // RETRY_CFG.READS
  unsigned track_reads = 4;  // TRK_CFG.READS
  unsigned lat_min = 4;
  unsigned lat_max = 32;
  double grant = 0.7;

  explicit BoundSettings(const TestArgs &args) {
    settle = unsigned(args.number("settle", settle));
    reads = unsigned(args.number("reads", reads));
    retry_reads = unsigned(args.number("retry_reads", retry_reads));
    track_reads = unsigned(args.number("track_reads", track_reads));
    lat_min = unsigned(args.number("lat_min", lat_min));
    lat_max = unsigned(args.number("lat_max", lat_max));
    grant = args.number("grant", grant);
  }
  MissionConfig mission() const {
    MissionConfig c;
    c.settle = settle;
    c.settings.reads = track_reads;
    return c;
  }
  std::string text() const {
    char s[160];
    std::snprintf(s, sizeof s,
                  "SETTLE %u, READS %u, RETRY_CFG.READS %u, TRK_CFG.READS %u, "
                  "LAT_MIN %u, LAT_MAX %u, grant %.2f",
                  settle, reads, retry_reads, track_reads, lat_min, lat_max,
                  grant);
    return s;
  }
};

// Port edges kept for a few windows: rises of pi_update, code changes of
// each interpolator and edges with trn_req high
class MoveWatch : public Agent {
 public:
  struct Change {
    uint64_t edge;
    uint32_t mask;  // interpolators whose code changed
  };
  struct Request {
    uint64_t edge;
    uint8_t cmd;
  };
  std::vector<uint64_t> rises;
  std::vector<Change> changes;
  std::vector<Request> requests;

  // last edge of a list before the given edge, 0 for none
  static uint64_t before(const std::vector<uint64_t> &edges, uint64_t edge) {
    auto found = std::lower_bound(edges.begin(), edges.end(), edge);
    return found == edges.begin() ? 0 : *(found - 1);
  }
  // code changes of the interpolators in mask at edges first to last
  bool changed(uint32_t mask, uint64_t first, uint64_t last) const {
    for (const Change &c : changes)
      if (c.edge >= first && c.edge <= last && (c.mask & mask)) return true;
    return false;
  }
  uint64_t last_change(uint64_t edge) const {
    uint64_t last = 0;
    for (const Change &c : changes)
      if (c.edge < edge) last = c.edge;
    return last;
  }

  void clk_after_edge(Bench &b) override {
    uint64_t now = b.clk_cycles;
    uint32_t update = b.top->pi_update;
    if (update & ~strobe) rises.push_back(now);
    strobe = update;
    uint32_t mask = 0;
    for (int pi = 0; pi < PiBank::kPiNum; pi++) {
      int value = port_code(b, pi);
      if (known && value != code[pi]) mask |= 1u << pi;
      code[pi] = value;
    }
    if (mask) changes.push_back({now, mask});
    if (b.top->trn_req) requests.push_back({now, uint8_t(b.top->trn_cmd)});
    known = true;
    trim(rises, now, [](uint64_t e) { return e; });
    trim(changes, now, [](const Change &c) { return c.edge; });
    trim(requests, now, [](const Request &r) { return r.edge; });
  }

 private:
  bool known = false;
  uint32_t strobe = 0;
  int code[PiBank::kPiNum] = {};
  // edges of the last 16,384 cycles, enough for a drop and the windows
  // that judge it
  template <typename T, typename Edge>
  static void trim(std::vector<T> &list, uint64_t now, Edge edge) {
    if (list.size() < 8192 || now < 16384) return;
    auto old = std::find_if(list.begin(), list.end(),
                            [&](const T &x) { return edge(x) >= now - 16384; });
    list.erase(list.begin(), old);
  }
};

class BoundSweep {
 public:
  explicit BoundSweep(const TestArgs &args)
      : settings(args), t(args.seed, settings.mission()), env(t.env) {
    env.train.reads = settings.reads;
    env.train.reads_wide = settings.retry_reads;
    env.ctrl.cfg.lat_min = settings.lat_min;
    env.ctrl.cfg.lat_max = settings.lat_max;
    env.ctrl.cfg.ack_min = 3;
    env.ctrl.cfg.ack_max = 8;
    env.ctrl.cfg.ack_long_prob = 0.0;
    retry_max = PMR_RETRY_CFG_RESET & PMR_RETRY_MAX_MASK;
  }

  BoundSettings settings;
  DropBench t;
  MissionEnv &env;
  unsigned retry_max;
  int lane = 0;
  std::vector<Tally *> cases;
  MoveWatch moves;

  bool start() {
    env.bench.add_agent(&moves);
    if (!t.start()) return false;
    Bench &b = env.bench;
    b.apb_write(PMR_RETRY_CFG, (PMR_RETRY_CFG_RESET & ~PMR_RETRY_READS_MASK) |
                                   PMR_RETRY_READS(settings.retry_reads));
    env.ctrl.cfg.gnt_prob = settings.grant;
    b.info("settings: %s", settings.text().c_str());

    lane = int(env.rng() % dram::kLanes);
    env.follow(lane, false);
    b.apb_write(PMR_CTRL, PMR_CTRL_RETRAIN | PMR_CTRL_RETRAIN_LANES(1u << lane));
    if (!t.wait_retraining(lane)) {
      if (t.limit.hung) t.report_hang("before the first drop");
      env.fail("lane %d never in RETRAINING", lane);
      return false;
    }
    b.info("lane %d in retrain", lane);
    next_window();
    return true;
  }

  // runs until one more window has closed and been polled
  bool next_window() {
    size_t count = t.polls.size();
    t.run_polled(4 * uint64_t(t.cfg.interval),
                 [&] { return t.polls.size() > count; });
    return !t.limit.hung && t.polls.size() > count;
  }

  // Plans drops until every offset of every case has come or the cycles
  // run out. pick() gives the case of the next window, or none.
  void sweep(uint64_t cycles, const std::function<Tally *()> &pick) {
    Bench &b = env.bench;
    uint64_t end = b.clk_cycles + cycles;
    while (b.clk_cycles < end && !t.limit.hung) {
      bool left = false;
      for (Tally *c : cases) left = left || !c->pending.empty();
      if (!left) return;
      const StatusPoll &p = t.polls.back();
      if (!PMR_LANE_RETRAINING(p.lane_state, lane)) {
        t.requeue(lane);
        if (!next_window()) break;
        continue;
      }
      Tally *c = pick();
      int offset = c ? choose(*c, PMR_RECOV_ATTEMPT(p.recov)) : -1;
      if (offset < 0) {
        if (!next_window()) break;
        continue;
      }
      drop(*c, unsigned(offset));
    }
    if (t.limit.hung) t.report_hang("a window around a planned drop never ended");
  }

  // The last attempt of a step gets only drops that the rule keeps from
  // cutting the slot, so that the lane does not fall back.
  int choose(const Tally &c, unsigned attempt) const {
    for (unsigned k : c.pending)
      if (attempt < retry_max || !c.cuts(k)) return int(k);
    return -1;
  }

  DropPlan plan_of(const Tally &c, unsigned offset) const {
    DropPlan plan;
    plan.window = env.ctrl.mission_grants;
    plan.restore_delay = 3 + unsigned(env.bench.clk_cycles % 6);
    if (c.bound == &kWritePause) {
      plan.event = DROP_PAUSE;
      plan.skip = kSliceBudget + 4;
      plan.strobed = true;
      plan.delay = offset - 1;
    } else if (c.bound == &kReadPause) {
      plan.event = DROP_EXIT;
      plan.delay = offset - 1;
    } else {
      plan.event = DROP_PART_END;
      plan.skip = env.ref.restore_due()
                      ? 0
                      : unsigned(env.ref.preview().commands.size());
      // the settled edge lies up to one edge after the anchor
      plan.delay = offset - std::min(offset, c.early[offset]);
    }
    return plan;
  }

  // EXACT REFERENCE EDGES
  // edge that samples the last burst of a read, or the last edge of its
  // arrival window when it expired
  static uint64_t sampled(const ReadRecord &r) {
    uint64_t last = 0;
    for (int l = 0; l < dram::kLanes; l++) last = std::max(last, r.retired_at[l]);
    return last;
  }

  uint64_t last_sample(uint64_t from, uint64_t to) const {
    uint64_t last = 0;
    for (const ReadRecord &r : env.ctrl.reads)
      if (r.taken >= from && r.taken < to) last = std::max(last, sampled(r));
    return last;
  }

  // the last PAT_WRITE of the slot before the drop, 0 for none
  uint64_t last_write(const WindowRecord &w, uint64_t drop) const {
    uint64_t last = 0;
    for (const CmdRecord &r : env.ctrl.cmds)
      if ((r.cmd & 0xF) == ctrl::kPatWrite && r.cycle >= w.slot_start &&
          r.cycle < drop)
        last = r.cycle;
    return last;
  }

  uint64_t exact_anchor(const Tally &c, const DropPlan &p,
                        const WindowRecord &w) const {
    if (c.bound == &kReadPause) return p.anchor;
    if (c.bound == &kWritePause) {
      uint64_t write = last_write(w, p.cycle);
      uint64_t out = write ? write + env.ctrl.cfg.wr_lat + 3 : 0;
      return std::max(last_sample(write, p.cycle), out);
    }
    uint64_t rise = MoveWatch::before(moves.rises, p.cycle);
    uint64_t settled = rise >= w.ack_rise ? rise + settings.settle + 1 : 0;
    return std::max(last_sample(w.ack_rise, p.cycle), settled);
  }

  // Edges from t to the slot start. A window whose t is set by its last
  // read starts later after probe reads (returns that change no code) and
  // after a lone center check, and a window that tracks no lane later too.
  unsigned start_delay(const WindowRecord &w, uint64_t drop,
                       const StatusPoll &before, std::string &why) const {
    bool tracked = false;
    for (int l = 0; l < dram::kLanes; l++)
      tracked = tracked || PMR_LANE_TRACKED(before.lane_state, l);
    if (!tracked) {
      why = "no lane tracked";
      return 6;
    }
    uint64_t rise = MoveWatch::before(moves.rises, drop);
    bool by_read = rise < w.ack_rise || last_sample(w.ack_rise, drop) >=
                                             rise + settings.settle + 1;
    unsigned pattern_reads = 0, others = 0;
    for (const CmdRecord &r : env.ctrl.cmds) {
      if (r.cycle < w.ack_rise || r.cycle >= drop) continue;
      int op = r.cmd & 0xF;
      if (op == ctrl::kPatRead)
        pattern_reads++;
      else if (op != ctrl::kPatWrite)
        others++;
    }
    if (by_read && pattern_reads > 1 && !others) {
      why = "probe reads, returns with no code change";
      return 7;
    }
    if (by_read && pattern_reads == 1 && !others) {
      why = "center check, no edge probed";
      return 9;
    }
    why = by_read ? "read-back last" : "settle after the last strobe";
    return 3;
  }

  // PAUSE CLASSIFICATION
  // running: a further slice command was offered after the reference edge;
  // run end: the slice had measured the sweep's last point, as a move of
  // the lane up to the late-step edges of the drop, a changed step or
  // last-good code, or an ended retrain shows; undecidable: in the write
  // eye, the last point made no strobe of its own, so its P is unknown
  Kind pause_kind(const Tally &c, const DropPlan &p, uint64_t anchor,
                  const StatusPoll &before, const StatusPoll &restored,
                  const StatusPoll &walked, const StatusPoll &retried,
                  const WindowRecord &w, std::string &why) const {
    for (const MoveWatch::Request &r : moves.requests) {
      if (r.edge < anchor || r.edge >= p.cycle) continue;
      bool closing = c.bound == &kReadPause && r.edge == anchor &&
                     (r.cmd & 0xF) == ctrl::kMprExit;
      if (!closing) {
        why = "command 0x" + std::to_string(r.cmd) + " offered at +" +
              std::to_string(r.edge - anchor);
        return KIND_RUNNING;
      }
    }

    uint32_t mask = 7u << (3 * lane);
    if (moves.changed(mask, anchor + 1, p.cycle + 3)) {
      why = "lane moved after the reference edge";
      return KIND_RUN_END;
    }
    unsigned state = PMR_RECOV_STATE(before.recov);
    unsigned attempt = PMR_RECOV_ATTEMPT(before.recov);
    for (const StatusPoll *q : {&restored, &walked, &retried}) {
      bool on = PMR_LANE_RETRAINING(q->lane_state, lane) != 0;
      bool fell = q->lane_fallback >> lane & 1u;
      if (!on && !fell) {
        why = "retrain ended";
        return KIND_RUN_END;
      }
      if (!on) break;
      if (PMR_RECOV_STATE(q->recov) != state) {
        why = "step changed";
        return KIND_RUN_END;
      }
      if (attempt && !PMR_RECOV_ATTEMPT(q->recov)) {
        why = "attempt back to 0";
        return KIND_RUN_END;
      }
    }
    for (int k = 0; k < 3; k++) {
      int pi = 3 * lane + k;
      if (before.good[pi] >= 0 && restored.good[pi] >= 0 &&
          before.good[pi] != restored.good[pi]) {
        why = "last-good code changed";
        return KIND_RUN_END;
      }
    }

    // A read-eye slice pauses after s points or once T + P has reached the
    // bound. T counts from just ahead of the slot's first MPR_EXIT and P
    // is at most T, so an exit before either was the end of the run.
    if (c.bound == &kReadPause) {
      unsigned reads = 0;
      for (const CmdRecord &r : env.ctrl.cmds)
        if ((r.cmd & 0xF) == ctrl::kMprRead && r.cycle >= w.slot_start &&
            r.cycle < anchor)
          reads++;
      unsigned per_point = std::max(1u, attempt ? settings.retry_reads : settings.reads);
      uint64_t most = 2 * (anchor - w.slot_start + 2);
      if (reads < kSlicePoints * per_point && most < kSliceBudget) {
        why = std::to_string(reads) + " reads in " +
              std::to_string(anchor - w.slot_start) +
              " edges, too few and too soon for a pause";
        return KIND_RUN_END;
      }
    }

    if (c.bound == &kWritePause) {
      uint64_t write = last_write(w, p.cycle);
      uint64_t previous = w.slot_start;
      for (const CmdRecord &r : env.ctrl.cmds)
        if ((r.cmd & 0xF) == ctrl::kPatWrite && r.cycle >= w.slot_start &&
            r.cycle < write)
          previous = r.cycle;
      if (MoveWatch::before(moves.rises, write) <= previous) {
        why = "last point not strobed";
        return KIND_UNDECIDED;
      }
      why = "last point strobed";
    }
    return KIND_DECIDED;
  }

  void drop(Tally &c, unsigned target) {
    Bench &b = env.bench;
    const StatusPoll before = t.polls.back();
    env.ctrl.drops.push_back(plan_of(c, target));
    size_t index = env.ctrl.drops.size() - 1;
    if (!next_window()) return;
    DropPlan &p = env.ctrl.drops[index];
    if (!p.fired) {
      p.window = kNever;
      // The event came, but maint_req fell before the drop was due. A
      // window that stayed open past it missed the event some other way.
      const WindowRecord &w = env.ctrl.windows[t.polls.back().windows - 1];
      bool came = p.event != DROP_PART_END && p.anchor > w.ack_rise &&
                  w.req_fall > p.anchor &&
                  w.req_fall <= p.anchor + 1 + p.delay &&
                  (p.event != DROP_PAUSE || p.slice_time >= p.skip);
      if (came) {
        c.closed[target]++;
        c.take(target);
        b.info("%s +%u: maint_req fell at %s+%llu, before the drop",
               c.bound->name, target, c.bound->reference,
               (unsigned long long)(w.req_fall - p.anchor));
      } else if (++c.tries[target] >= kTries) {
        c.take(target);
      }
      return;
    }

    const WindowRecord dropped = env.ctrl.windows[window_of(p)];
    uint64_t anchor = exact_anchor(c, p, dropped);
    unsigned planned = p.cycle > p.anchor ? unsigned(p.cycle - p.anchor) : 0;
    if (p.event == DROP_PART_END)
      planned = p.cycle > p.settled ? unsigned(p.cycle - p.settled) : 0;
    unsigned offset = std::min(
        p.cycle > anchor ? unsigned(p.cycle - anchor) : 0u, kOffsetLast + 1);
    c.take(std::min(planned, kOffsetLast + 1));
    if (planned != target) {
      if (planned > target) c.early[target]++;
      if (++c.tries[target] >= kTries) c.take(target);
    }
    if (p.event == DROP_PART_END) {
      uint64_t model = p.settled;
      unsigned late = model > anchor ? unsigned(std::min<uint64_t>(model - anchor, 3)) : 0;
      if (model < anchor) b.info("slot start: planned anchor %llu edges before t",
                                 (unsigned long long)(anchor - model));
      c.anchor_late[late]++;
    }

    DropBench::Follow f;
    t.run_polled((kFollowWindows + 2) * uint64_t(t.cfg.interval), [&] {
      f = t.follow_of(p);
      return t.poll_after(f.second) != nullptr;
    });
    const StatusPoll *restored = t.poll_after(f.restore);
    const StatusPoll *walked = t.poll_after(f.first);
    const StatusPoll *retried = t.poll_after(f.second);
    if (t.limit.hung) return;
    if (!restored || !walked || !retried) {
      env.fail("%s drop at cycle %llu: the restore window and two tracking "
               "windows did not follow, or closed with no poll between",
               c.bound->name, (unsigned long long)p.cycle);
      return;
    }
    std::string why;
    Outcome o = classify(before, *restored, *walked, *retried, f, why);

    // kind of drop and the offset the bounds apply to
    std::string reason;
    Kind kind = KIND_DECIDED;
    unsigned judged = offset;
    if (p.event == DROP_PART_END) {
      unsigned delay = start_delay(dropped, p.cycle, before, reason);
      c.starts[delay]++;
      judged = std::min(offset + 3 >= delay ? offset + 3 - delay : 0u,
                        kOffsetLast + 1);
      reason = "starts at t+" + std::to_string(delay) + ", " + reason;
    } else {
      kind = pause_kind(c, p, anchor, before, *restored, *walked, *retried,
                        dropped, reason);
      if (p.event == DROP_PAUSE) reason += "; T + P " + std::to_string(p.slice_time);
    }
    c.kinds[kind]++;
    if (kind == KIND_DECIDED) c.seen[judged][o]++;
    // an offset whose drop could not be decided is planned again
    unsigned slot = std::min(planned, kOffsetLast + 1);
    if (kind != KIND_DECIDED && slot <= kOffsetLast && c.redone[slot]++ < kRedo)
      c.pending.insert(c.pending.begin(), slot);

    uint64_t strobe = MoveWatch::before(moves.rises, p.cycle);
    uint64_t change = moves.last_change(p.cycle);
    why += "; " + reason + "; " + std::to_string(dropped.slot_commands) +
           " slot commands before the drop, slot from " +
           std::to_string(int64_t(dropped.slot_start) - int64_t(anchor));
    why += "; last strobe " + std::to_string(int64_t(strobe) - int64_t(anchor)) +
           ", last code change " +
           std::to_string(int64_t(change) - int64_t(anchor));
    b.info("%s drop at cycle %llu, %s+%u (judged as +%u): %s, %s (%s)",
           c.bound->name, (unsigned long long)p.cycle, c.bound->reference,
           offset, judged, kind_name(kind), outcome_name(o), why.c_str());

    // the rule, for decidable drops. A run end may leave the retrain or
    // the step, so only the other kinds must show a slice or a cut.
    if (kind == KIND_RUN_END) return;
    Outcome early = c.bound->early_cut ? OUT_CUT : OUT_SLICE;
    Outcome late = c.bound->early_cut ? OUT_SLICE : OUT_CUT;
    bool sure_early = kind == KIND_DECIDED && judged <= c.bound->early_last;
    bool sure_late = kind == KIND_DECIDED && judged >= c.bound->late_first;
    if (kind == KIND_DECIDED && !sure_early && !sure_late) c.either++;
    if (o == OUT_OTHER || (sure_early && o != early) || (sure_late && o != late))
      env.fail("%s drop at cycle %llu, %s+%u (judged as +%u, %s, restore "
               "granted %u edges later): %s, where the rule gives %s (%s)",
               c.bound->name, (unsigned long long)p.cycle,
               c.bound->reference, offset, judged, kind_name(kind),
               p.restore_delay, outcome_name(o),
               sure_early ? outcome_name(early)
               : sure_late ? outcome_name(late)
                           : "either",
               why.c_str());
  }

  // the window in which a plan fired
  size_t window_of(const DropPlan &p) const {
    const std::vector<WindowRecord> &w = env.ctrl.windows;
    for (size_t i = w.size(); i-- > 0;)
      if (w[i].ack_rise < p.cycle && w[i].early && w[i].ack_fall == p.cycle) return i;
    return w.size() - 1;
  }

  // OUTCOME OF ONE DROP
  // A slice in the first tracking slot after the restore window with
  // ATTEMPT kept (0 for a step that started there), or a cut: that slot
  // only walks the lane to its last-good codes, ATTEMPT rises by one (1 for
  // a step that started in the dropped window) and the next slot runs the
  // retry, or after the last attempt the lane falls back.
  Outcome classify(const StatusPoll &before, const StatusPoll &restored,
                   const StatusPoll &walked, const StatusPoll &retried,
                   const DropBench::Follow &f, std::string &why) {
    const WindowRecord &w1 = env.ctrl.windows[f.first];
    const WindowRecord &w2 = env.ctrl.windows[f.second];
    unsigned previous = PMR_RECOV_ATTEMPT(before.recov);
    unsigned shown = PMR_RECOV_ATTEMPT(restored.recov);
    char text[200];
    std::snprintf(text, sizeof text,
                  "RECOV_STATUS 0x%08x, 0x%08x, 0x%08x, 0x%08x; slot commands "
                  "%u, %u; LANE_STATE 0x%04x",
                  before.recov, restored.recov, walked.recov, retried.recov,
                  w1.slot_commands, w2.slot_commands, walked.lane_state);
    why = text;
    bool retraining = PMR_LANE_RETRAINING(restored.lane_state, lane) != 0;
    if (!retraining) return OUT_OTHER;
    if (w1.slot_commands)
      return shown == previous || shown == 0 ? OUT_SLICE : OUT_OTHER;
    bool fell = !PMR_LANE_RETRAINING(walked.lane_state, lane) &&
                (walked.lane_fallback >> lane & 1u);
    if (!t.lane_on(lane, walked, true)) {
      why += "; lane off its last-good codes after the walk";
      return OUT_OTHER;
    }
    if (fell) return previous >= retry_max ? OUT_CUT : OUT_OTHER;
    bool retry = shown >= 1 && (shown == previous + 1 || shown == 1);
    if (!retry || PMR_RECOV_ATTEMPT(walked.recov) != shown) return OUT_OTHER;
    if (!w2.slot_commands || PMR_RECOV_ATTEMPT(retried.recov) != shown)
      return OUT_OTHER;
    return OUT_CUT;
  }

  // TURN POINTS
  // Prints one row per offset and the turn of each case, and fails a case
  // whose two bounds were never reached.
  void report(const Tally &c) {
    Bench &b = env.bench;
    const DropBound &d = *c.bound;
    b.info("%s, %s: offset, rule, slice, cut, other, closed first",
           d.name, settings.text().c_str());
    int last_early = -1, first_late = -1;
    Outcome early = d.early_cut ? OUT_CUT : OUT_SLICE;
    Outcome late = d.early_cut ? OUT_SLICE : OUT_CUT;
    for (unsigned k = d.first; k <= kOffsetLast + 1; k++) {
      const unsigned *s = c.seen[k];
      if (!s[0] && !s[1] && !s[2] && !c.closed[k]) continue;
      const char *rule = k <= d.early_last  ? outcome_name(early)
                         : k >= d.late_first ? outcome_name(late)
                                             : "either";
      b.info("  %s+%-2u %-6s %3u %3u %3u %3u", d.reference, k, rule,
             s[OUT_SLICE], s[OUT_CUT], s[OUT_OTHER], c.closed[k]);
      if (s[early]) last_early = int(k);
      if (s[late] && first_late < 0)
        first_late = int(k);
    }
    auto edge = [&](int k) {
      return k < 0 ? std::string("none") : d.reference + ("+" + std::to_string(k));
    };
    b.info("%s turn: %s last at %s, %s first at %s, %u drops in between",
           d.name, outcome_name(early), edge(last_early).c_str(),
           outcome_name(late), edge(first_late).c_str(), c.either);
    unsigned below = 0, above = 0;
    for (unsigned k = d.first; k <= kOffsetLast + 1; k++) {
      unsigned judged = c.seen[k][OUT_SLICE] + c.seen[k][OUT_CUT];
      if (k <= d.early_last) below += judged;
      if (k >= d.late_first) above += judged + c.closed[k];
    }
    unsigned decided = 0;
    for (unsigned k = 0; k <= kOffsetLast + 1; k++)
      decided += c.seen[k][OUT_SLICE] + c.seen[k][OUT_CUT] + c.seen[k][OUT_OTHER];
    b.info("%s drops: %u decidable, %u run end, %u undecidable, %u running",
           d.name, c.kinds[KIND_DECIDED], c.kinds[KIND_RUN_END],
           c.kinds[KIND_UNDECIDED], c.kinds[KIND_RUNNING]);
    if (&d == &kSlotStart) {
      b.info("slot start drops by start edge: t+3 %u, t+6 %u, t+7 %u, t+9 %u",
             c.starts[3], c.starts[6], c.starts[7], c.starts[9]);
      b.info("slot start planned anchor after t: 0 edges %u, 1 edge %u, 2 "
             "edges %u, more %u",
             c.anchor_late[0], c.anchor_late[1], c.anchor_late[2],
             c.anchor_late[3]);
    }
    if (t.limit.hung) return;
    if (decided < kMinDecided)
      env.fail("%s: %u decidable drops judged, fewer than %u", d.name,
               decided, kMinDecided);
    if (!below || !above)
      env.fail("%s: %u decidable drops judged at or before %s+%u and %u at "
               "or after %s+%u, so the rule was not tried on both sides",
               d.name, below, d.reference, d.early_last, above, d.reference,
               d.late_first);
  }
};

}  // namespace

namespace {

// One eye of a retrained lane, swept at the pauses of its slices
int pause_sweep(const TestArgs &args, const DropBound &bound, unsigned state) {
  BoundSweep s(args);
  Tally eye;
  eye.init(bound, args.quick ? 1 : 2);
  s.cases = {&eye};
  if (!s.start()) return s.env.finish();
  s.sweep((args.quick ? 700 : 1400) * uint64_t(s.t.cfg.interval), [&]() -> Tally * {
    return PMR_RECOV_STATE(s.t.polls.back().recov) == state ? &eye : nullptr;
  });
  s.report(eye);
  return s.env.finish();
}

}  // namespace

// DROP OFFSETS AROUND THE PAUSE OF A SLICE
// One lane is retrained on CTRL.RETRAIN. In its read eye maint_ack falls 1
// to 10 edges after a slice's closing MPR_EXIT was taken, and in its write
// eye 1 to 10 edges after the last read of a point retired, once T + P has
// passed the slice budget at a point whose move raised pi_update. Windows
// and the restore window are granted 3 to 8 edges after the request. Every
// drop is judged from the next two slots, a slice kept or a cut slot,
// against the bounds above. When maint_req
// falls before a planned drop, its offset is counted as closed first.
// Settings (--set): settle, reads, retry_reads, track_reads, lat_min,
// lat_max, grant.
PMR_TEST(drop_bound_read_pause) {
  return pause_sweep(args, kReadPause, PMR_RECOV_RDEYE);
}

PMR_TEST(drop_bound_write_pause) {
  return pause_sweep(args, kWritePause, PMR_RECOV_WREYE);
}

// DROP OFFSETS AROUND THE START OF A SLOT
// One lane is retrained on CTRL.RETRAIN. maint_ack falls 0 to 10 edges
// after the tracker's part of a window has ended (its commands taken, reads
// retired and codes settled), before the slot has taken a command, in a
// window whose slot is due to run a slice. Judged and checked as above: no
// slot, so the next slot runs the slice that was due, or a cut slot.
// Settings as above.
PMR_TEST(drop_bound_start) {
  BoundSweep s(args);
  Tally start;
  start.init(kSlotStart, args.quick ? 1 : 2);
  s.cases = {&start};
  // the tracker's commands of the next window, from the reference
  s.env.on_window = [&](const track_ref::WindowLog &) {
    if (s.env.ctrl.drops.empty()) return;
    DropPlan &plan = s.env.ctrl.drops.back();
    if (!plan.fired && plan.event == DROP_PART_END)
      plan.skip = s.env.ref.restore_due()
                      ? 0
                      : unsigned(s.env.ref.preview().commands.size());
  };
  if (!s.start()) return s.env.finish();

  s.sweep((args.quick ? 300 : 600) * uint64_t(s.t.cfg.interval), [&]() -> Tally * {
    // a slot after a walk would walk again, which a drop cannot show
    const WindowRecord &last = s.env.ctrl.windows.back();
    return last.slot_commands && !last.early && !last.restore ? &start : nullptr;
  });
  s.env.on_window = nullptr;
  s.report(start);
  return s.env.finish();
}
