#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <vector>

#include "../models/ctrl_model.h"
#include "../../sw/pmr_regs.h"
#include "Vpmr_top.h"
#include "bench.h"
#include "mission_env.h"
#include "pmr_fields.h"

namespace {

const int kPiNum = PiBank::kPiNum;
const unsigned kLaunchToCode = 4;  // a step launched in cycle L shows its code in L + 4
const unsigned kLastLanding = 3;   // latest landing after the drop edge of a step launched before it

int circular(int from, int to) {
  int d = ((to - from) % 128 + 128) % 128;
  return std::min(d, 128 - d);
}

int direction(int from, int to) { return ((to - from) % 128 + 128) % 128 == 1 ? 1 : -1; }

bool tracker_pi(int pi) { return pi < dram::kPiCkca && pi % 3 != 0; }

// PORT CHECKS AROUND EACH DROP
// Follows maint_req, maint_ack, the command port and the code buses, and
// checks from every early drop to the end of its restore window what the
// block may do then.
class DropPortCheck : public Agent {
 public:
  explicit DropPortCheck(MissionEnv &env) : env(env) {}

  struct Drop {
    uint64_t grant = 0;    // grant of the dropped window
    uint64_t edge = 0;     // first edge with maint_ack low
    uint64_t restore = 0;  // restore grant, 0 while closed
    unsigned landings = 0;        // steps launched before the drop landing after it
    unsigned after_grant = 0;     // of those, landing after the restore grant
    uint64_t first_change = 0;    // first code change of the dropped window
    uint64_t last_change = 0;     // its last code change up to the drop edge
    unsigned problems = 0;        // port checks failed from the drop to the restore end
    unsigned stray = 0;           // of those, changes neither landing nor restore move
    unsigned stray_first = 0, stray_last = 0;  // their edges after the drop
  };
  std::vector<Drop> drops;

  void clk_after_edge(Bench &bench) override {
    Vpmr_top *top = bench.top;
    uint64_t now = bench.clk_cycles;
    bool running = top->rst_n && top->por_n && top->init_done;
    bool req = top->maint_req;
    bool ack = top->maint_ack;
    int code[kPiNum];
    for (int pi = 0; pi < kPiNum; pi++) code[pi] = gray_to_binary(pi_code_field(top->pi_code, pi));
    if (!running) {
      phase = IDLE;
      store(top, code, req, ack);
      return;
    }
    bool taken = cmd_level && top->trn_gnt;
    int op = cmd_value & 0xF;
    bool needed = (op == ctrl::kMprExit && mpr_open) || (op == ctrl::kWlExit && wl_open);

    // modes left open by the commands taken
    if (taken) {
      if (op == ctrl::kMprEnter) mpr_open = true;
      if (op == ctrl::kWlEnter) wl_open = true;
      if (op == ctrl::kMprExit) mpr_open = false;
      if (op == ctrl::kWlExit) wl_open = false;
    }

    bool drop = !ack && ack_level && req_level;
    bool grant = ack && !ack_level && req_level;

    // changes at the drop edge still belong to the dropped window
    bool changed[kPiNum] = {};
    for (int pi = 0; pi < kPiNum; pi++) {
      if (code[pi] == codes[pi]) continue;
      changed[pi] = true;
      if (phase == OPEN) {
        if (!window_changes++) first_change = now;
        last_change = now;
        dir[pi] = direction(codes[pi], code[pi]);
        pending[pi] = true;
      } else if (phase == CLOSED || phase == RESTORE) {
        change(pi, codes[pi], code[pi], now);
      }
    }

    if (drop) {
      if (phase == RESTORE) finish_restore();
      Drop d;
      d.grant = phase == OPEN ? window_grant : 0;
      d.edge = now;
      d.first_change = first_change;
      d.last_change = last_change;
      drops.push_back(d);
      phase = CLOSED;
      for (bool &l : landed) l = false;
    } else if (grant) {
      if (phase == CLOSED) {
        phase = RESTORE;
        drops.back().restore = now;
        for (int pi = 0; pi < kPiNum; pi++) strobe_due[pi] = pending[pi] && !changed[pi];
      } else {
        phase = OPEN;
        window_grant = now;
        window_changes = 0;
        first_change = last_change = 0;
        for (int &d : dir) d = 0;
      }
    }

    // strobes
    for (int pi = 0; pi < kPiNum; pi++) {
      bool strobe = top->pi_update >> pi & 1u;
      if (phase == CLOSED && strobe)
        fail("pi %d strobed at cycle %llu, %llu cycles after the drop at %llu and before the restore "
             "grant",
             pi, (unsigned long long)now, (unsigned long long)(now - drops.back().edge),
             (unsigned long long)drops.back().edge);
      if (phase == RESTORE && strobe_due[pi] && !strobe)
        fail("pi %d with its strobe pending at the restore grant not strobed at the grant (cycle %llu)", pi,
             (unsigned long long)now);
      strobe_due[pi] = false;
      if (strobe) pending[pi] = false;
    }

    // command port and maint_req from the drop to the end of the restore window
    if (phase == CLOSED || phase == RESTORE) {
      const Drop &d = drops.back();
      int offered = top->trn_cmd & 0xF;
      bool exit = (offered == ctrl::kMprExit && mpr_open) || (offered == ctrl::kWlExit && wl_open);
      if (top->trn_req && (phase == CLOSED || !exit))
        fail("trn_req high with 0x%02x at cycle %llu, %llu cycles after the drop at %llu (restore grant "
             "%llu)",
             top->trn_cmd, (unsigned long long)now, (unsigned long long)(now - d.edge),
             (unsigned long long)d.edge, (unsigned long long)d.restore);
      if (taken && now >= d.edge) {
        if (phase == CLOSED || !needed)
          fail("command 0x%02x taken at cycle %llu after the drop at %llu (restore grant %llu)", cmd_value,
               (unsigned long long)now, (unsigned long long)d.edge, (unsigned long long)d.restore);
      }
      if (!req) {
        if (phase == CLOSED)
          fail("maint_req fell at cycle %llu between the drop at %llu and its restore grant",
               (unsigned long long)now, (unsigned long long)d.edge);
        else
          finish_restore();
        phase = IDLE;
      }
    }
    if (phase == OPEN && !req) phase = IDLE;
    store(top, code, req, ack);
  }

 private:
  enum Phase { IDLE, OPEN, CLOSED, RESTORE };
  MissionEnv &env;
  Phase phase = IDLE;
  bool req_level = false;
  bool ack_level = false;
  bool cmd_level = false;
  uint8_t cmd_value = 0;
  bool mpr_open = false;
  bool wl_open = false;
  int codes[kPiNum] = {};
  bool pending[kPiNum] = {};
  bool strobe_due[kPiNum] = {};
  int dir[kPiNum] = {};
  bool landed[kPiNum] = {};
  std::vector<std::pair<int, int>> restore_steps[kPiNum];  // from, to
  uint64_t window_grant = 0;
  unsigned window_changes = 0;
  uint64_t first_change = 0;
  uint64_t last_change = 0;

  void store(Vpmr_top *top, const int *code, bool req, bool ack) {
    std::copy(code, code + kPiNum, codes);
    req_level = req;
    ack_level = ack;
    cmd_level = top->trn_req;
    cmd_value = top->trn_cmd;
  }

  void fail(const char *fmt, ...) __attribute__((format(printf, 2, 3))) {
    char text[400];
    va_list args;
    va_start(args, fmt);
    std::vsnprintf(text, sizeof text, fmt, args);
    va_end(args);
    if (!drops.empty()) drops.back().problems++;
    env.fail_as("drop", "%s", text);
  }

  // A change after the drop edge is either the landing of a step launched
  // before it, once per interpolator and on the way of its walk, or a move of
  // the restore window, launched at the restore grant or later.
  void change(int pi, int from, int to, uint64_t now) {
    Drop &d = drops.back();
    uint64_t after = now - d.edge;
    bool launched_before = after <= kLastLanding;
    bool restore_move = d.restore && now >= d.restore + kLaunchToCode;
    if (!tracker_pi(pi)) {
      fail("pi %d, which the tracker does not own, moved %d -> %d at cycle %llu after the drop at %llu", pi,
           from, to, (unsigned long long)now, (unsigned long long)d.edge);
      return;
    }
    if (launched_before && !landed[pi] && (dir[pi] == 0 || dir[pi] == direction(from, to))) {
      landed[pi] = true;
      pending[pi] = true;
      d.landings++;
      if (d.restore && now > d.restore) d.after_grant++;
      return;
    }
    pending[pi] = true;
    if (restore_move) {
      restore_steps[pi].push_back({from, to});
      return;
    }
    d.stray_first = d.stray ? std::min(d.stray_first, unsigned(after)) : unsigned(after);
    d.stray_last = std::max(d.stray_last, unsigned(after));
    d.stray++;
    fail("pi %d moved %d -> %d at cycle %llu, %llu cycles after the drop at %llu, restore grant %s%llu: "
         "neither a step launched before the drop nor a move of the restore window",
         pi, from, to, (unsigned long long)now, (unsigned long long)after, (unsigned long long)d.edge,
         d.restore ? "" : "not yet, ", (unsigned long long)d.restore);
  }

  // The moves of the restore window go one way, to the code it ends on. The
  // tracking reference checks that code against the working code.
  void finish_restore() {
    const Drop &d = drops.back();
    for (int pi = 0; pi < kPiNum; pi++) {
      std::vector<std::pair<int, int>> &steps = restore_steps[pi];
      if (steps.empty()) continue;
      int close = steps.back().second;
      for (const auto &s : steps)
        if (circular(s.second, close) >= circular(s.first, close)) {
          fail("restore window after the drop at %llu: pi %d stepped %d -> %d, away from the code %d it "
               "ended on",
               (unsigned long long)d.edge, pi, s.first, s.second, close);
          break;
        }
      steps.clear();
    }
  }
};

// DROP PLANS AROUND A LAUNCH
// Each entry drops one tracking window, either a number of edges after its
// grant in a window whose step 1 moves a code (the moves start a fixed time
// after the grant), or after the center-check read retired, ahead of the
// raw move of step 4. The restore grant follows the drop by 1, 2 or 3 edges.
struct Entry {
  bool move = false;  // step 1, else step 4
  unsigned delay = 0;
  unsigned restore = 0;
  size_t plan = 0;
  bool armed = false;
  unsigned kinds = 0;  // step 1 moves planned: 1 read DQS, 2 write DQ
};

// Span of the edges from an anchor to the first code of a move
struct Span {
  unsigned first = 0, last = 0, count = 0;
  void take(unsigned offset) {
    first = count ? std::min(first, offset) : offset;
    last = count ? std::max(last, offset) : offset;
    count++;
  }
};

class LaunchSweep : public Agent {
 public:
  LaunchSweep(MissionEnv &env, std::vector<Entry> &entries) : env(env), entries(entries) {}

  unsigned gap = 2;    // tracking windows between a restore window and the next drop
  unsigned quiet = 4;  // tracking windows before the first drop
  Span move;           // grant to the first code of step 1
  Span out;            // retire edge of the center-check read to the first code of step 4

  bool done() const {
    for (const Entry &e : entries)
      if (!e.armed || !env.ctrl.drops[e.plan].fired) return false;
    return true;
  }

  void clk_after_edge(Bench &bench) override {
    const CtrlModel &ctrl = env.ctrl;
    uint64_t now = bench.clk_cycles;
    int code[kPiNum];
    for (int pi = 0; pi < kPiNum; pi++) code[pi] = gray_to_binary(pi_code_field(bench.top->pi_code, pi));
    bool changed = false;
    for (int pi = 0; pi < kPiNum; pi++) changed = changed || (tracker_pi(pi) && code[pi] != last[pi]);
    std::copy(code, code + kPiNum, last);

    if (ctrl.windows.size() != grants) {
      grants = ctrl.windows.size();
      const WindowRecord &w = ctrl.windows.back();
      stage = NONE;
      if (w.mission && !w.restore) {
        window_commands = ctrl.cmds.size();
        stage = STEP_ONE;
        if (quiet == 0 && !waiting()) arm();
        if (quiet > 0) quiet--;
      }
      if (w.restore) quiet = gap;
      return;
    }
    if (stage == NONE) return;
    const WindowRecord &w = ctrl.windows.back();
    if (w.early) {
      stage = NONE;
      return;
    }

    // step 1 moves before the first command of the window
    if (stage == STEP_ONE) {
      if (ctrl.cmds.size() != window_commands)
        stage = CENTER_READ;
      else if (changed) {
        move.take(unsigned(now - w.ack_rise));
        stage = CENTER_READ;
      }
    }

    // the center-check read is the second command, and step 4 follows its retirement
    if (stage == CENTER_READ && ctrl.cmds.size() >= window_commands + 2) {
      uint64_t taken = ctrl.cmds[window_commands + 1].cycle;
      const ReadRecord *read = nullptr;
      for (size_t i = ctrl.reads.size(); i-- > 0 && !read;)
        if (ctrl.reads[i].taken == taken) read = &ctrl.reads[i];
      if (!read) {
        stage = NONE;
        return;
      }
      bool all = true;
      uint64_t at = 0;
      for (int l = 0; l < dram::kLanes; l++) {
        all = all && read->retired[l] && read->matched[l];
        at = std::max(at, read->retired_at[l]);
      }
      if (all) {
        retired = at;
        stage = STEP_FOUR;
      }
    } else if (stage == STEP_FOUR && changed) {
      out.take(unsigned(now - retired));
      stage = NONE;
    }
  }

 private:
  enum Stage { NONE, STEP_ONE, CENTER_READ, STEP_FOUR };
  MissionEnv &env;
  std::vector<Entry> &entries;
  size_t grants = 0;
  Stage stage = NONE;
  size_t window_commands = 0;
  uint64_t retired = 0;
  int last[kPiNum] = {};

  bool waiting() const {
    for (const Entry &e : entries)
      if (e.armed && !env.ctrl.drops[e.plan].fired) return true;
    return false;
  }

  // step 1 moves of a raw code in the plan that the reference prepares, a
  // bit for read DQS and one for write DQ
  unsigned moves() const {
    track_ref::Plan p = env.ref.preview();
    unsigned kinds = 0;
    for (int pi = 0; pi < kPiNum; pi++)
      if (tracker_pi(pi) && env.ref.owned(pi) && p.decided[pi] &&
          env.ref.tables[pi].code[p.moved[pi]] != env.ref.tables[pi].code[p.work[pi]])
        kinds |= pi % 3 == 2 ? 1u : 2u;
    return kinds;
  }

  void arm() {
    unsigned kinds = moves();
    bool step_one = kinds != 0;
    for (Entry &e : entries) {
      if (e.armed || e.move != step_one) continue;
      e.kinds = kinds;
      DropPlan plan;
      plan.window = env.ctrl.mission_grants - 1;
      plan.event = step_one ? DROP_CYCLE : DROP_RETIRED;
      plan.delay = e.delay;
      plan.restore_delay = e.restore;
      e.plan = env.ctrl.drops.size();
      e.armed = true;
      env.ctrl.drops.push_back(plan);
      return;
    }
  }
};

}  // namespace

// DROPS AROUND THE LAUNCH OF A MOVE
// maint_ack falls at every edge from before the launch of a step 1 move to
// past the landing of its second step, and likewise around the raw move of
// step 4 that follows the saves, each with the restore window granted 1, 2
// and 3 edges after the drop. The ports are checked from each drop to the
// end of its restore window, and the tracking reference checks every window.
PMR_TEST(drop_launch) {
  MissionConfig cfg;
  MissionEnv env(args.seed, cfg);
  if (!env.boot_and_track()) return env.finish();

  // Read eyes drift both ways, so that step 1 moves come often. Write eyes
  // stay, because a drifting write eye fails center checks here and hands
  // its lane to a retrain, which the reference does not follow.
  const double kRate = 1.0 / 5000;  // steps per cycle
  const uint64_t kHorizon = 3000000;
  env.drift_read_eyes(kRate, kHorizon);

  // Step 1 shows its first code about ten edges after the grant, and step 4
  // about ten after the center-check read retired, so drops 1 to 16 edges
  // after either anchor meet the launch and the first two landings of each.
  const unsigned kLastDelay = 16;
  std::vector<Entry> entries;
  for (unsigned restore = 1; restore <= 3; restore++)
    for (unsigned delay = 0; delay <= kLastDelay; delay += args.quick ? 3 : 1)
      for (int step_one = 0; step_one < 2; step_one++) {
        if (step_one && delay == 0) continue;
        Entry e;
        e.move = step_one;
        e.delay = delay;
        e.restore = restore;
        entries.push_back(e);
      }

  DropPortCheck check(env);
  LaunchSweep sweep(env, entries);
  env.bench.add_agent(&check);
  env.bench.add_agent(&sweep);
  env.run_past(kHorizon, [&] { return sweep.done(); });

  // every plan fired, the ports saw each drop and its restore window
  unsigned fired = 0;
  for (const Entry &e : entries) fired += e.armed && env.ctrl.drops[e.plan].fired;
  env.bench.info("%u of %zu drops fired; first code of step 1 %u to %u edges after the grant (%u windows), "
                 "of step 4 %u to %u edges after the center-check read retired (%u windows)",
                 fired, entries.size(), sweep.move.first, sweep.move.last, sweep.move.count, sweep.out.first,
                 sweep.out.last, sweep.out.count);
  if (fired != entries.size())
    env.fail("%u of %zu drops around a launch fired in %llu cycles", fired, entries.size(),
             (unsigned long long)kHorizon);
  if (check.drops.size() != fired)
    env.fail("%zu early drops at the ports after %u plans fired", check.drops.size(), fired);
  if (env.ref.stats.restores != fired)
    env.fail("%u restore windows after %u drops", env.ref.stats.restores, fired);

  // The drops must reach from two edges before each launch to the landing of
  // the second step. A DROP_CYCLE drop comes delay edges after the grant,
  // and a DROP_RETIRED one delay + 1 edges after the retire edge.
  if (!sweep.move.count || !sweep.out.count)
    env.fail("launch not measured: %u windows with a step 1 move, %u with step 4 after the center check",
             sweep.move.count, sweep.out.count);
  if (sweep.move.count && (sweep.move.first < kLaunchToCode + 3 || sweep.move.last + 3 > kLastDelay))
    env.fail("step 1 showed its first code %u to %u edges after the grant, beyond drops 1 to %u", sweep.move.first,
             sweep.move.last, kLastDelay);
  if (sweep.out.count && (sweep.out.first < kLaunchToCode + 3 || sweep.out.last + 3 > kLastDelay + 1))
    env.fail("step 4 showed its first code %u to %u edges after the retire edge, beyond drops 1 to %u",
             sweep.out.first, sweep.out.last, kLastDelay + 1);

  unsigned landings = 0, after_grant = 0, write_moves = 0;
  for (const Entry &e : entries) {
    write_moves += e.kinds >> 1 & 1u;
    if (!e.armed || !env.ctrl.drops[e.plan].fired) continue;
    const DropPlan &plan = env.ctrl.drops[e.plan];
    const DropPortCheck::Drop *seen = nullptr;
    for (const DropPortCheck::Drop &d : check.drops)
      if (d.edge == plan.cycle) seen = &d;
    if (!seen) {
      env.fail("drop at cycle %llu not seen at the ports", (unsigned long long)plan.cycle);
      continue;
    }
    landings += seen->landings;
    after_grant += seen->after_grant;
    if (seen->restore != seen->edge + e.restore)
      env.fail("drop at cycle %llu: restore grant at %llu, planned %u edges after it",
               (unsigned long long)seen->edge, (unsigned long long)seen->restore, e.restore);
    env.bench.info("step %d delay %2u restore %u: drop at %llu, %llu edges after the grant; window changes "
                   "from %lld to %lld; %u landings after the drop, %u after the restore grant; %u port problems, %u stray moves %u to %u edges after the drop",
                   e.move ? 1 : 4, e.delay, e.restore, (unsigned long long)seen->edge,
                   (unsigned long long)(seen->edge - seen->grant),
                   seen->first_change ? (long long)(seen->first_change - seen->grant) : -1LL,
                   seen->last_change ? (long long)(seen->last_change - seen->grant) : -1LL, seen->landings,
                   seen->after_grant, seen->problems, seen->stray, seen->stray_first, seen->stray_last);
  }
  env.bench.info("%u steps landed after a drop, %u of them after the restore grant; %u drops in windows "
                 "whose step 1 moves a write DQ",
                 landings, after_grant, write_moves);
  if (!landings) env.fail("no step launched before a drop landed after it");
  return env.finish();
}
