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

// reference d: the last read of the slice's last point retired
const DropBound kWritePause = {"write-eye pause", "d", 1, 5, 6, true};
// reference x: the slice's closing MPR_EXIT taken
const DropBound kReadPause = {"read-eye pause", "x", 1, 5, 6, true};
// reference t: the tracker's part taken, retired and settled (last strobe
// plus SETTLE + 1)
const DropBound kSlotStart = {"slot start", "t", 0, 2, 4, false};

const unsigned kOffsetLast = 10;
const unsigned kNever = 1u << 30;
const unsigned kTries = 4;  // windows in which a planned drop may not come

enum Outcome { OUT_SLICE, OUT_CUT, OUT_OTHER, kOutcomes };

// drops of one case, by offset
struct Tally {
  const DropBound *bound = nullptr;
  std::vector<unsigned> pending;  // offsets still to plan
  unsigned tries[kOffsetLast + 2] = {};
  unsigned early[kOffsetLast + 2] = {};  // delay taken down after an overshoot
  unsigned seen[kOffsetLast + 2][kOutcomes] = {};
  unsigned closed[kOffsetLast + 2] = {};  // window closed before the drop
  unsigned either = 0;  // drops between the bounds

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

// Edges with a strobe or a code change of any interpolator, as the ports
// show them, kept for a few windows
class MoveWatch : public Agent {
 public:
  std::vector<uint64_t> strobes, changes;

  // last edge of a list before the given edge, 0 for none
  static uint64_t before(const std::vector<uint64_t> &edges, uint64_t edge) {
    auto found = std::lower_bound(edges.begin(), edges.end(), edge);
    return found == edges.begin() ? 0 : *(found - 1);
  }

  void clk_after_edge(Bench &b) override {
    uint64_t now = b.clk_cycles;
    if (b.top->pi_update) strobes.push_back(now);
    bool changed = false;
    for (int word = 0; word < 3; word++) {
      changed = changed || b.top->pi_code[word] != code[word];
      code[word] = b.top->pi_code[word];
    }
    if (changed && known) changes.push_back(now);
    known = true;
    trim(strobes, now);
    trim(changes, now);
  }

 private:
  bool known = false;
  uint32_t code[3] = {};
  // edges of the last 16,384 cycles, enough for a drop and the windows
  // that judge it
  static void trim(std::vector<uint64_t> &edges, uint64_t now) {
    if (edges.size() < 8192 || now < 16384) return;
    auto old = std::lower_bound(edges.begin(), edges.end(), now - 16384);
    edges.erase(edges.begin(), old);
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

  unsigned offset_of(const DropPlan &p) const {
    uint64_t from = p.event == DROP_PART_END ? p.settled : p.anchor;
    return p.cycle > from ? unsigned(p.cycle - from) : 0;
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
    unsigned offset = std::min(offset_of(p), kOffsetLast + 1);
    c.take(offset);
    if (offset != target) {
      if (offset > target) c.early[target]++;
      if (++c.tries[target] >= kTries) c.take(target);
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
    c.seen[offset][o]++;
    if (p.event == DROP_PAUSE) {
      why += "; T + P " + std::to_string(p.slice_time);
      // a point whose interpolators kept the codes of the one before
      uint64_t last = 0, previous = 0;
      for (const CmdRecord &r : env.ctrl.cmds)
        if ((r.cmd & 0xF) == ctrl::kPatWrite && r.cycle < p.anchor) {
          previous = last;
          last = r.cycle;
        }
      previous = std::max(previous, env.ctrl.windows[f.restore - 1].slot_start);
      uint64_t strobe = MoveWatch::before(moves.strobes, last);
      why += strobe > previous ? "; last point strobed" : "; last point not strobed";
    }
    uint64_t from = p.event == DROP_PART_END ? p.settled : p.anchor;
    uint64_t strobe = MoveWatch::before(moves.strobes, p.cycle);
    uint64_t change = MoveWatch::before(moves.changes, p.cycle);
    const WindowRecord &dropped = env.ctrl.windows[f.restore - 1];
    why += "; " + std::to_string(dropped.slot_commands) +
           " slot commands before the drop, slot from " +
           std::to_string(int64_t(dropped.slot_start) - int64_t(from));
    why += "; last strobe " + std::to_string(int64_t(strobe) - int64_t(from)) +
           ", last code change " +
           std::to_string(int64_t(change) - int64_t(from));
    b.info("%s drop at cycle %llu, %s+%u: %s (%s)", c.bound->name,
           (unsigned long long)p.cycle, c.bound->reference, offset,
           outcome_name(o), why.c_str());

    // the rule
    Outcome early = c.bound->early_cut ? OUT_CUT : OUT_SLICE;
    Outcome late = c.bound->early_cut ? OUT_SLICE : OUT_CUT;
    bool sure_early = offset <= c.bound->early_last;
    bool sure_late = offset >= c.bound->late_first;
    if (!sure_early && !sure_late) c.either++;
    if (o == OUT_OTHER || (sure_early && o != early) || (sure_late && o != late))
      env.fail("%s drop at cycle %llu, %s+%u (restore granted %u edges "
               "later): %s, where the rule gives %s (%s)",
               c.bound->name, (unsigned long long)p.cycle,
               c.bound->reference, offset, p.restore_delay, outcome_name(o),
               sure_early ? outcome_name(early)
               : sure_late ? outcome_name(late)
                           : "either",
               why.c_str());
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
    if (!t.limit.hung && (!below || !above))
      env.fail("%s: %u drops judged at or before %s+%u and %u at or after "
               "%s+%u, so the rule was not tried on both sides",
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
// eye 1 to 10 edges after the last read of a point retired once T + P has
// passed the slice budget. Windows and the restore window are granted 3 to
// 8 edges after the request. Every drop is judged from the next two slots,
// a slice kept or a cut slot, against the bounds above. When maint_req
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
