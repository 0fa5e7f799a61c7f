#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vpmr_stepper_tb.h"
#include "verilated.h"

#include "unit_runner.h"

namespace {

// CODES AND MOVES
const int kCodeNum = 128;
const int kCodeMask = 127;
const int kHalfTurn = 64;
const int kResidueMask = 255;
const int kMvRaw = 0;
const int kMvLin = 1;
const int kMvWork = 2;
const int kMvGood = 3;

// A step request cut by rst_n can still change the code this many samples
// after the first sample with rst_n low.
const uint64_t kLateStepSamples = 3;

// WALK TIMING OF THE DESIGN NOTE
// SETTLE counts from strobe to strobe, and the code never changes as a
// strobe falls, so a walk advances one code every SETTLE + 1 cycles and
// every 3 cycles at SETTLE 0 to 2.
const int kSinceMax = 255;
const int kShortestPeriod = 3;

int step_period(int settle) { return settle + 1 < kShortestPeriod ? kShortestPeriod : settle + 1; }

// acceptance to mv_done for a walk of codes that starts settled
uint64_t walk_cycles(int codes, int settle) {
  return static_cast<uint64_t>((codes - 1) * step_period(settle) + settle + 8);
}

const int kMaxPrinted = 20;
const int kGiveUpErrors = 200;  // a broken design ends its test early

int gray_to_binary(int gray) {
  int binary = 0;
  for (int shifted = gray; shifted != 0; shifted >>= 1) binary ^= shifted;
  return binary & kCodeMask;
}

int distance_up(int from, int to) { return (to - from) & kCodeMask; }

bool shorter_way_up(int from, int to) { return distance_up(from, to) <= kHalfTurn; }

int walk_length(int from, int to) {
  int up = distance_up(from, to);
  return up <= kHalfTurn ? up : kCodeNum - up;
}

// ERROR REPORT
class Report {
 public:
  uint64_t now = 0;
  int errors = 0;
  bool quiet = false;  // errors that a test provokes on purpose

  void error(const char *fmt, ...) {
    errors++;
    if (quiet || errors > kMaxPrinted) return;
    va_list args;
    va_start(args, fmt);
    std::fprintf(stdout, "  ERROR cycle %llu: ", static_cast<unsigned long long>(now));
    std::vfprintf(stdout, fmt, args);
    std::fprintf(stdout, "\n");
    va_end(args);
  }
};

// SIGNALS OF ONE CYCLE
struct Inputs {
  bool rst_n = false;
  bool por_n = false;
  int cfg_settle = 4;
  bool mv_valid = false;
  int mv_kind = 0;
  int mv_target = 0;
  bool save_work = false;
  bool save_good = false;
  bool init_done = false;
  bool maint_req = false;
  bool maint_ack = false;
  bool force_step = false;
  bool mv_abort = false;
  bool lk_ack = false;
  int lk_code = 0;
  int lk_residue = 0;
  bool lk_perr = false;
};

struct Sample {
  uint64_t index = 0;
  Inputs in;
  bool mv_ready = false;
  bool mv_done = false;
  bool mv_err = false;
  bool lk_req = false;
  int lk_index = 0;
  bool step_req = false;
  bool step_dir = false;
  int pi_code = 0;
  bool pi_update = false;
  bool out_pending = false;
  int st_raw = 0;
  int st_index = 0;
  int st_residue = 0;
  bool st_busy = false;
  bool st_settled = false;
  int st_work_index = 0;
  int st_good_index = 0;
  bool launch = false;  // the stepper's internal launch, for reset tests
};

// TABLE LOOKUP PORT MODEL
struct TableEntry {
  int code = 0;
  int residue = 0;
  bool perr = false;
};

// Grants a held request after a random delay and acknowledges exactly two
// cycles after the grant, as the table pipeline does.
class LookupModel {
 public:
  TableEntry table[kCodeNum];
  double grant_probability = 0.5;
  uint64_t grants = 0;

  explicit LookupModel(Report &report) : report_(report) {
    for (int index = 0; index < kCodeNum; index++) table[index].code = index;
  }

  void randomize(std::mt19937_64 &rng, double perr_probability) {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    for (int index = 0; index < kCodeNum; index++) {
      table[index].code = static_cast<int>(rng() & kCodeMask);
      table[index].residue = static_cast<int>(rng() & kResidueMask);
      table[index].perr = unit(rng) < perr_probability;
    }
  }

  void drive(uint64_t index, Inputs &in, std::mt19937_64 &rng) {
    in.lk_ack = granted_ && index == ack_index_;
    if (in.lk_ack) {
      in.lk_code = table[latched_index_].code;
      in.lk_residue = table[latched_index_].residue;
      in.lk_perr = table[latched_index_].perr;
    } else {
      in.lk_code = static_cast<int>(rng() & kCodeMask);
      in.lk_residue = static_cast<int>(rng() & kResidueMask);
      in.lk_perr = (rng() & 1) != 0;
    }
  }

  void observe(const Sample &cur, std::mt19937_64 &rng) {
    if (!cur.in.rst_n || !cur.in.por_n) {
      granted_ = false;
      have_last_ = false;
      return;
    }

    // REQUESTER CONTRACT
    if (have_last_) {
      bool after_ack = last_.in.lk_ack;
      if (after_ack && cur.lk_req) report_.error("lk_req still high the cycle after its acknowledge");
      if (last_.lk_req && !cur.lk_req && !after_ack) report_.error("lk_req dropped before its acknowledge");
      if (last_.lk_req && cur.lk_req && !after_ack && last_.lk_index != cur.lk_index)
        report_.error("lk_index changed during a lookup (%d to %d)", last_.lk_index, cur.lk_index);
    }

    // ARBITRATION
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    if (granted_) {
      if (cur.index == ack_index_) granted_ = false;
    } else if (cur.lk_req && !cur.in.lk_ack && unit(rng) < grant_probability) {
      granted_ = true;
      ack_index_ = cur.index + 2;
      latched_index_ = cur.lk_index;
      grants++;
    }

    last_ = cur;
    have_last_ = true;
  }

 private:
  Report &report_;
  bool granted_ = false;
  uint64_t ack_index_ = 0;
  int latched_index_ = 0;
  Sample last_;
  bool have_last_ = false;
};

// OUTPUT STAGE MODEL
// The stage as the interface and design notes describe it: the request
// passes two flops, a request is dropped while a strobe is pending or going
// out and in the cycle after a strobe that waited for the window, and a
// pending strobe goes out in the first cycle with the window open.
struct StageModel {
  int code = 0;  // binary
  bool pending = false;
  bool update = false;
  bool held = false;
  bool late = false;
  bool meta = false;
  bool sync = false;
  bool dropped = false;  // a synchronized request was dropped at the last edge

  void reset() { *this = StageModel(); }

  void edge(bool request, bool dir, bool open) {
    bool take = sync && !pending && !update && !late;
    dropped = sync && !take;
    late = update && held;
    held = pending && (held || !open);
    update = pending && open;
    pending = take || (pending && !open);
    if (take) code = (code + (dir ? 1 : -1)) & kCodeMask;
    sync = meta;
    meta = request;
  }
};

// PROTOCOL AND MOVE CHECKER
struct Saved {
  int raw = 0;
  int index = 0;
  int residue = 0;
};

struct Move {
  int kind = 0;
  int target = 0;
  int start = 0;
  int end = 0;
  int index = 0;
  int residue = 0;
  int settle = 0;
  bool perr = false;
  bool up = true;
  int steps = 0;
  uint64_t accepted = 0;
  uint64_t walk_from = 0;  // first sample in which the walk may run
  bool walking = false;
  bool done_due = false;
  uint64_t done_at = 0;  // sample of the expected mv_done
  bool aborting = false;
  bool exit_due = false;
  uint64_t exit_at = 0;  // last busy sample of an aborted move
};

class Checker {
 public:
  // The raw window is checked as well when the test changes init_done and
  // maint_req only while nothing is in flight.
  bool strict_window = true;

  uint64_t strobes = 0;
  uint64_t code_changes = 0;
  uint64_t moves_done = 0;
  uint64_t moves_failed = 0;
  uint64_t moves_accepted = 0;
  uint64_t moves_aborted = 0;
  uint64_t aborts_pending = 0;  // aborts that ended with a strobe still pending
  uint64_t window_holds = 0;    // cycles with a strobe pending and the window closed
  uint64_t late_steps = 0;      // code changes after rst_n from a cut request
  uint64_t dropped = 0;         // step requests the stage dropped
  uint64_t periods = 0;         // strobe to strobe intervals measured inside walks
  uint64_t period_errors = 0;
  uint64_t last_accept = 0;
  uint64_t last_done = 0;

  Checker(Report &report, const LookupModel &lookup) : report_(report), lookup_(lookup) {}

  bool move_active() const { return active_; }
  bool recovering() const { return recovering_; }
  int move_steps() const { return move_.steps; }

  void observe(const Sample &cur) {
    report_.now = cur.index;

    if (!cur.in.por_n) {
      por_reset(cur);
      return;
    }
    if (!have_last_) {
      finish(cur);
      return;
    }

    check_stage(cur);
    if (!cur.in.rst_n) {
      ctrl_reset(cur);
      finish(cur);
      return;
    }
    check_outcomes(cur);
    check_status(cur);
    check_move(cur);
    if (cur.in.mv_abort) abort(cur);
    if (cur.in.mv_valid && cur.mv_ready) accept(cur);
    take_inputs(cur);
    finish(cur);
  }

 private:
  Report &report_;
  const LookupModel &lookup_;
  Sample last_;
  bool have_last_ = false;

  // stage view of init_done and maint_req after its synchronizers
  bool init_sync_[2] = {false, false};
  bool maint_sync_[2] = {false, false};
  bool last_stage_open_ = true;
  StageModel stage_;

  // interpolator and strobe bookkeeping
  int taken_code_ = 0;
  bool strobe_owed_ = false;
  bool have_strobe_ = false;
  bool held_since_strobe_ = false;
  bool last_strobe_held_ = false;
  int drops_since_change_ = 0;
  uint64_t strobe_index_ = 0;
  int step_settle_ = 0;  // settle of the change awaiting its strobe

  // controller side model
  bool recovering_ = true;
  bool rearm_ = true;          // settle not yet restarted after rst_n
  uint64_t since_base_ = 0;    // last strobe, or the end of the rearm
  bool step_hist_[2] = {false, false};  // step_req one and two samples back
  uint64_t reset_index_ = 0;
  bool cut_walk_ = false;
  bool cut_walk_up_ = false;
  int cut_settle_ = 0;
  bool active_ = false;
  Move move_;
  int model_index_ = 0;
  int model_residue_ = 0;
  Saved work_;
  Saved good_;

  bool stage_open(const Sample &sample) const {
    return !init_sync_[1] || (maint_sync_[1] && sample.in.maint_ack);
  }

  static bool raw_open(const Sample &sample) {
    return !sample.in.init_done || (sample.in.maint_req && sample.in.maint_ack);
  }

  // STEPPER TIMING RULES
  bool in_flight(const Sample &cur) const { return cur.step_req || step_hist_[0] || step_hist_[1]; }

  bool strobe_now(const Sample &cur) const { return last_.out_pending && !cur.out_pending; }

  uint64_t since(const Sample &cur) const {
    uint64_t cycles = cur.index - since_base_ - 1;
    return cycles > static_cast<uint64_t>(kSinceMax) ? kSinceMax : cycles;
  }

  // settled as the design note defines it, for a settle value
  bool settled(const Sample &cur, int settle) const {
    return !in_flight(cur) && !cur.out_pending && !strobe_now(cur) && !rearm_ &&
           since(cur) >= static_cast<uint64_t>(settle);
  }

  void por_reset(const Sample &cur) {
    if (cur.pi_code != 0 || cur.pi_update || cur.out_pending)
      report_.error("por_n low but code %d, update %d, pending %d", cur.pi_code, cur.pi_update,
                    cur.out_pending);
    taken_code_ = 0;
    strobe_owed_ = false;
    have_strobe_ = false;
    init_sync_[0] = init_sync_[1] = false;
    maint_sync_[0] = maint_sync_[1] = false;
    stage_.reset();
    ctrl_reset(cur);
    last_ = cur;
    have_last_ = true;
    last_stage_open_ = true;
  }

  void ctrl_reset(const Sample &cur) {
    if (cur.step_req || cur.mv_done || cur.mv_err || cur.lk_req || cur.mv_ready)
      report_.error("controller outputs active in reset");
    if (last_.in.rst_n) {
      reset_index_ = cur.index;
      cut_walk_ = active_;
      cut_walk_up_ = move_.up;
      cut_settle_ = move_.settle;
    }
    recovering_ = true;
    rearm_ = true;
    step_hist_[0] = step_hist_[1] = false;
    active_ = false;
    work_ = Saved();
    good_ = Saved();
  }

  // OUTPUT STAGE AND INTERPOLATOR
  void check_stage(const Sample &cur) {
    bool changed = cur.pi_code != last_.pi_code;
    bool rose = cur.pi_update && !last_.pi_update;

    // stage model
    int model_gray = stage_.code ^ (stage_.code >> 1);
    if (cur.pi_code != model_gray || cur.pi_update != stage_.update || cur.out_pending != stage_.pending)
      report_.error("stage shows gray %02x update %d pending %d, model gray %02x update %d pending %d",
                    cur.pi_code, cur.pi_update, cur.out_pending, model_gray, stage_.update, stage_.pending);
    // The stepper sends at most one request that the stage must drop after
    // each code change, the one it sent before it could see the strobe held.
    if (stage_.dropped) {
      dropped++;
      if (++drops_since_change_ > 1) report_.error("a second step request dropped after one code change");
    }

    if (last_.pi_update && cur.pi_update) report_.error("pi_update high for two cycles");
    if (last_.out_pending && !last_stage_open_) {
      window_holds++;
      held_since_strobe_ = true;
    }

    // strobe rules
    if (cur.pi_update) {
      if (!last_.out_pending) report_.error("pi_update without a pending strobe");
      if (!last_stage_open_) report_.error("pi_update after a cycle with the stage window closed");
      if (strict_window && !raw_open(last_)) report_.error("pi_update after a cycle with the window closed");
    }
    if (last_.out_pending && last_stage_open_ && !cur.pi_update)
      report_.error("pending strobe held in an open window");

    // code changes
    if (changed) {
      code_changes++;
      int from = gray_to_binary(last_.pi_code);
      int to = gray_to_binary(cur.pi_code);
      if (__builtin_popcount(static_cast<unsigned>(cur.pi_code ^ last_.pi_code)) != 1)
        report_.error("pi_code changed by more than one bit (gray %02x to %02x)", last_.pi_code, cur.pi_code);
      if (walk_length(from, to) != 1) report_.error("pi_code jumped from raw %d to %d", from, to);
      if (strobe_owed_) report_.error("pi_code changed again before its strobe");
      if (cur.pi_update || last_.pi_update) report_.error("pi_code changed next to a strobe");
      if (last_.out_pending) report_.error("pi_code changed while a strobe was pending");
      bool late = !active_ && reset_index_ != 0 && cur.index - reset_index_ <= kLateStepSamples;
      int settle = active_ ? move_.settle : late ? cut_settle_ : cur.in.cfg_settle;
      // the strobe of this change follows a cycle later at the earliest
      if (have_strobe_ && cur.index - strobe_index_ < static_cast<uint64_t>(settle))
        report_.error("change %llu cycles after the strobe, settle %d",
                      static_cast<unsigned long long>(cur.index - strobe_index_), settle);
      step_settle_ = settle;
      strobe_owed_ = true;
      drops_since_change_ = 0;
      check_walk_step(cur, from, to);
    }

    if (rose) {
      strobes++;
      if (!strobe_owed_) report_.error("strobe without a code change");
      if (have_strobe_ && cur.index - strobe_index_ - 1 < static_cast<uint64_t>(step_settle_))
        report_.error("only %llu cycles between two strobes, settle %d",
                      static_cast<unsigned long long>(cur.index - strobe_index_ - 1), step_settle_);
      strobe_owed_ = false;
      if (__builtin_popcount(static_cast<unsigned>(cur.pi_code ^ taken_code_)) != 1)
        report_.error("interpolator saw gray %02x after %02x", cur.pi_code, taken_code_);
      if (walk_length(gray_to_binary(taken_code_), gray_to_binary(cur.pi_code)) != 1)
        report_.error("interpolator skipped codes");
      // a strobe that waited for the window delays the next step as well
      if (active_ && !move_.aborting && move_.steps >= 2 && !held_since_strobe_ && !last_strobe_held_) {
        periods++;
        if (cur.index - strobe_index_ != static_cast<uint64_t>(step_period(move_.settle))) {
          period_errors++;
          report_.error("strobe %llu cycles after the last one in a walk, settle %d",
                        static_cast<unsigned long long>(cur.index - strobe_index_), move_.settle);
        }
      }
      last_strobe_held_ = held_since_strobe_;
      held_since_strobe_ = false;
      taken_code_ = cur.pi_code;
      have_strobe_ = true;
      strobe_index_ = cur.index;
    }
  }

  void check_walk_step(const Sample &cur, int from, int to) {
    bool up = distance_up(from, to) == 1;
    if (active_) {
      move_.steps++;
      if (up != move_.up) report_.error("walk from %d to %d goes the longer way", move_.start, move_.end);
      if (move_.steps > walk_length(move_.start, move_.end))
        report_.error("walk from %d to %d overshoots", move_.start, move_.end);
      return;
    }
    if (cur.index - reset_index_ <= kLateStepSamples && reset_index_ != 0) {
      late_steps++;
      if (!cut_walk_ || up != cut_walk_up_) report_.error("step after rst_n not in the direction of the cut walk");
      cut_walk_ = false;
      return;
    }
    report_.error("pi_code changed with no move (%d to %d)", from, to);
  }

  // MOVE PORT
  void check_outcomes(const Sample &cur) {
    if (cur.mv_ready && cur.st_busy) report_.error("mv_ready while busy");
    if (cur.mv_done && cur.mv_err) report_.error("mv_done and mv_err together");

    if (cur.mv_done) {
      if (!active_ || move_.perr || move_.aborting) {
        report_.error("mv_done with no move that can complete");
      } else {
        check_done(cur);
      }
      active_ = false;
    } else if (cur.mv_err) {
      if (!active_ || !move_.perr || move_.aborting) {
        report_.error("mv_err with no lookup parity error");
      } else {
        moves_failed++;
        if (move_.steps != 0) report_.error("code moved on a failed lookup");
        if (cur.st_index != model_index_ || cur.st_residue != model_residue_)
          report_.error("failed lookup changed index or residue");
      }
      active_ = false;
    } else if (active_ && move_.aborting && !cur.st_busy) {
      end_abort(cur);
    }

    if (cur.mv_ready && recovering_) {
      recovering_ = false;
      model_index_ = gray_to_binary(cur.pi_code);
      model_residue_ = 0;
    }
  }

  void check_done(const Sample &cur) {
    moves_done++;
    last_done = cur.index;
    int raw = gray_to_binary(cur.pi_code);
    if (raw != move_.end) report_.error("move ended on %d, expected %d", raw, move_.end);
    if (cur.st_raw != move_.end) report_.error("st_raw %d at mv_done, expected %d", cur.st_raw, move_.end);
    if (cur.st_index != move_.index) report_.error("st_index %d, expected %d", cur.st_index, move_.index);
    if (cur.st_residue != move_.residue)
      report_.error("st_residue %d, expected %d", cur.st_residue, move_.residue);
    if (move_.steps != walk_length(move_.start, move_.end))
      report_.error("walk %d to %d took %d steps", move_.start, move_.end, move_.steps);
    if (cur.st_busy) report_.error("mv_done with st_busy");
    if (last_.st_settled) report_.error("st_settled already high before mv_done");
    if (strobe_owed_) report_.error("mv_done before the last strobe");
    if (!move_.done_due || cur.index != move_.done_at)
      report_.error("mv_done in sample %llu, expected %s %llu", static_cast<unsigned long long>(cur.index),
                    move_.done_due ? "in" : "none before", static_cast<unsigned long long>(move_.done_at));
    model_index_ = move_.index;
    model_residue_ = move_.residue;
  }

  // Ends an aborted move when st_busy falls.
  void end_abort(const Sample &cur) {
    moves_aborted++;
    if (!move_.exit_due || cur.index != move_.exit_at + 1)
      report_.error("abort ended in sample %llu, expected %s %llu", static_cast<unsigned long long>(cur.index),
                    move_.exit_due ? "in" : "none before",
                    static_cast<unsigned long long>(move_.exit_at + 1));
    if (cur.out_pending) aborts_pending++;
    if (in_flight(cur)) report_.error("abort ended with a step in flight");
    if (!cur.mv_ready) report_.error("no mv_ready after an abort");
    model_index_ = gray_to_binary(cur.pi_code);
    model_residue_ = 0;
    active_ = false;
  }

  // Expected end of the running move, from the rules of the design note.
  void check_move(const Sample &cur) {
    if (!active_) return;
    int raw = gray_to_binary(cur.pi_code);
    if (move_.aborting) {
      if (cur.step_req) report_.error("step request after mv_abort");
      if (move_.exit_due) {
        if (cur.index > move_.exit_at) report_.error("aborted move still busy");
        return;
      }
      bool held = cur.out_pending && last_.out_pending;
      if (!cur.lk_req && !in_flight(cur) && (settled(cur, move_.settle) || held)) {
        move_.exit_due = true;
        move_.exit_at = cur.index;
      }
      return;
    }
    if (move_.done_due) {
      if (cur.index >= move_.done_at) report_.error("no mv_done for a finished walk");
      return;
    }
    if (move_.kind == kMvLin && !move_.walking && cur.lk_req && cur.in.lk_ack) {
      move_.walking = !move_.perr;
      move_.walk_from = cur.index + 1;
      return;
    }
    if (move_.walking && cur.index >= move_.walk_from && raw == move_.end && settled(cur, move_.settle)) {
      move_.done_due = true;
      move_.done_at = cur.index + 1;
    }
  }

  void abort(const Sample &cur) {
    if (!active_ || move_.aborting) return;
    move_.aborting = true;
    move_.done_due = false;
  }

  void accept(const Sample &cur) {
    if (active_) report_.error("move accepted during a move");
    moves_accepted++;
    last_accept = cur.index;
    Move move;
    move.kind = cur.in.mv_kind;
    move.target = cur.in.mv_target;
    move.start = gray_to_binary(cur.pi_code);
    move.accepted = cur.index;
    move.settle = cur.in.cfg_settle;
    move.walking = move.kind != kMvLin;
    move.walk_from = cur.index + 1;
    switch (move.kind) {
      case kMvRaw:
        move.end = move.target;
        move.index = move.target;
        move.residue = 0;
        break;
      case kMvLin: {
        const TableEntry &entry = lookup_.table[move.target];
        move.perr = entry.perr;
        move.end = entry.perr ? move.start : entry.code;
        move.index = move.target;
        move.residue = entry.residue;
        break;
      }
      case kMvWork:
        move.end = work_.raw;
        move.index = work_.index;
        move.residue = work_.residue;
        break;
      default:
        move.end = good_.raw;
        move.index = good_.index;
        move.residue = good_.residue;
        break;
    }
    move.up = shorter_way_up(move.start, move.end);
    move_ = move;
    active_ = true;
  }

  // STATUS
  void check_status(const Sample &cur) {
    int raw = gray_to_binary(cur.pi_code);
    if (cur.st_raw != raw) report_.error("st_raw %d but the stage holds %d", cur.st_raw, raw);
    if (cur.st_work_index != work_.index) report_.error("st_work_index %d, expected %d", cur.st_work_index, work_.index);
    if (cur.st_good_index != good_.index) report_.error("st_good_index %d, expected %d", cur.st_good_index, good_.index);
    if (recovering_ && cur.st_settled) report_.error("st_settled before the stepper recovered from rst_n");
    if (!active_ && !recovering_) {
      if (cur.st_busy) report_.error("st_busy with no move");
      if (cur.step_req) report_.error("step request with no move");
      if (cur.st_index != model_index_ || cur.st_residue != model_residue_)
        report_.error("idle index %d residue %d, expected %d and %d", cur.st_index, cur.st_residue,
                      model_index_, model_residue_);
      bool expect_settled = settled(cur, cur.in.cfg_settle);
      if (cur.st_settled != expect_settled)
        report_.error("st_settled %d, expected %d (since %llu, settle %d, pending %d)", cur.st_settled,
                      expect_settled, static_cast<unsigned long long>(since(cur)), cur.in.cfg_settle,
                      cur.out_pending);
    }
    if (cur.st_settled) {
      if (cur.out_pending || strobe_owed_) report_.error("st_settled with a strobe to come");
      if (cur.st_busy || active_) report_.error("st_settled during a move");
      if (have_strobe_ && cur.index - strobe_index_ - 1 < static_cast<uint64_t>(cur.in.cfg_settle))
        report_.error("st_settled before the settle time expired");
    }
  }

  void take_inputs(const Sample &cur) {
    if (cur.in.save_work || cur.in.save_good) {
      if (active_ || recovering_) report_.error("testbench saved during a move");
      Saved current;
      current.raw = gray_to_binary(cur.pi_code);
      current.index = model_index_;
      current.residue = model_residue_;
      if (cur.in.save_good) good_ = cur.in.save_work ? current : work_;
      if (cur.in.save_work) work_ = current;
    }
  }

  void finish(const Sample &cur) {
    bool open = stage_open(cur);
    // stepper timing state, as the design note gives it
    if (cur.in.rst_n && have_last_) {
      bool rearm_done = rearm_ && !recovering_ && !cur.out_pending;
      if (strobe_now(cur) || rearm_done) since_base_ = cur.index;
      if (rearm_done) rearm_ = false;
    }
    step_hist_[1] = step_hist_[0];
    step_hist_[0] = cur.step_req;
    stage_.edge(cur.step_req || cur.in.force_step, cur.step_dir, open);
    last_stage_open_ = open;
    init_sync_[1] = init_sync_[0];
    init_sync_[0] = cur.in.init_done;
    maint_sync_[1] = maint_sync_[0];
    maint_sync_[0] = cur.in.maint_req;
    last_ = cur;
    have_last_ = true;
  }
};

// BENCH
class Bench {
 public:
  Report report;
  std::mt19937_64 rng;
  Inputs in;
  LookupModel lookup;
  Checker checker;
  Sample last;
  uint64_t cycles = 1;
  uint64_t runts = 0;  // cut step requests taken by the stage

  explicit Bench(uint64_t seed) : rng(seed), lookup(report), checker(report, lookup) {
    context_.reset(new VerilatedContext);
    std::string seed_arg = "+verilator+seed+" + std::to_string(seed % 1000000 + 1);
    const char *args[] = {"stepper", "+verilator+rand+reset+2", seed_arg.c_str()};
    context_->commandArgs(3, args);
    context_->fatalOnError(false);
    top_.reset(new Vpmr_stepper_tb(context_.get()));

    // start with the resets high so that power_on() gives them a falling edge
    top_->por_n = 1;
    top_->rst_n = 1;
    top_->clk = 0;
    top_->eval();
  }

  ~Bench() { top_->final(); }

  unsigned assertion_failures() const { return context_->errorCount(); }

  int result() {
    std::printf("  %llu strobes, %llu moves done, %llu failed, %llu aborted (%llu pending), %llu late steps, "
                "%llu held cycles, %llu dropped requests, %llu periods, %llu grants\n",
                static_cast<unsigned long long>(checker.strobes),
                static_cast<unsigned long long>(checker.moves_done),
                static_cast<unsigned long long>(checker.moves_failed),
                static_cast<unsigned long long>(checker.moves_aborted),
                static_cast<unsigned long long>(checker.aborts_pending),
                static_cast<unsigned long long>(checker.late_steps),
                static_cast<unsigned long long>(checker.window_holds),
                static_cast<unsigned long long>(checker.dropped),
                static_cast<unsigned long long>(checker.periods),
                static_cast<unsigned long long>(lookup.grants));
    unsigned failures = assertion_failures();
    if (failures != 0) std::printf("  ERROR %u bound assertion failures\n", failures);
    return report.errors + static_cast<int>(failures);
  }

  void tick() {
    lookup.drive(cycles, in, rng);
    apply();
    top_->clk = 0;
    top_->eval();
    Sample sample = capture();
    checker.observe(sample);
    lookup.observe(sample, rng);
    last = sample;
    top_->clk = 1;
    top_->eval();
    cycles++;
  }

  void run(int count) {
    for (int cycle = 0; cycle < count && ok(); cycle++) tick();
  }

  bool ok() const { return report.errors < kGiveUpErrors; }

  bool run_until(const std::function<bool()> &condition, int max_cycles) {
    for (int cycle = 0; cycle < max_cycles && ok(); cycle++) {
      tick();
      if (condition()) return true;
    }
    return false;
  }

  void power_on() {
    in.por_n = false;
    in.rst_n = false;
    run(4);
    in.por_n = true;
    run(2);
    in.rst_n = true;
    if (!run_until([this] { return last.mv_ready; }, 20)) report.error("no mv_ready after power-on");
  }

  // Holds a move on the port until it is taken.
  bool issue(int kind, int target, int max_cycles = 5000) {
    in.mv_valid = true;
    in.mv_kind = kind;
    in.mv_target = target & kCodeMask;
    bool taken = run_until([this] { return last.mv_ready; }, max_cycles);
    in.mv_valid = false;
    in.mv_kind = static_cast<int>(rng() & 3);
    in.mv_target = static_cast<int>(rng() & kCodeMask);
    if (!taken) report.error("move kind %d to %d never taken", kind, target);
    return taken;
  }

  // Returns 1 for mv_done, 2 for mv_err and 0 on timeout.
  int finish_move(int max_cycles = 20000) {
    int outcome = 0;
    run_until(
        [this, &outcome] {
          if (last.mv_done) outcome = 1;
          if (last.mv_err) outcome = 2;
          return outcome != 0;
        },
        max_cycles);
    if (outcome == 0) report.error("move did not finish in %d cycles", max_cycles);
    return outcome;
  }

  int move(int kind, int target, int max_cycles = 20000) {
    if (!issue(kind, target)) return 0;
    return finish_move(max_cycles);
  }

  void idle_gap() { run(static_cast<int>(rng() % 4)); }

  void save(bool work, bool good) {
    in.save_work = work;
    in.save_good = good;
    tick();
    in.save_work = false;
    in.save_good = false;
    tick();
  }

  int raw() const { return gray_to_binary(last.pi_code); }

  // waits for a one-cycle step request on a running walk
  bool wait_step_req(int max_cycles = 2000) {
    return run_until([this] { return last.step_req; }, max_cycles);
  }

  // Asserts rst_n for a number of samples. A launch in the sample before
  // the reset raises step_req just as rst_n clears it. Half of these cut
  // pulses are taken by the stage's first synchronizer flop, as they can be
  // in silicon, which the simulator does not model.
  void controller_reset(int samples) {
    bool runt = last.launch && rng() % 2 == 0;
    in.rst_n = false;
    in.force_step = runt;
    tick();
    in.force_step = false;
    run(samples - 1);
    in.rst_n = true;
    if (runt) runts++;
  }

  void abort_move() {
    in.mv_abort = true;
    tick();
    in.mv_abort = false;
  }

  // Waits until an aborted or finished move has left the stepper idle.
  bool wait_idle(int max_cycles = 2000) {
    if (!last.st_busy) return true;
    bool idle = run_until([this] { return !last.st_busy; }, max_cycles);
    if (!idle) report.error("stepper still busy after %d cycles", max_cycles);
    return idle;
  }

  bool wait_settled(int max_cycles = 5000) {
    bool settled = last.st_settled || run_until([this] { return last.st_settled; }, max_cycles);
    if (!settled) report.error("stepper not settled after %d cycles", max_cycles);
    return settled;
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vpmr_stepper_tb> top_;

  void apply() {
    top_->rst_n = in.rst_n;
    top_->por_n = in.por_n;
    top_->cfg_settle = in.cfg_settle;
    top_->mv_valid = in.mv_valid;
    top_->mv_kind = in.mv_kind;
    top_->mv_target = in.mv_target;
    top_->save_work = in.save_work;
    top_->save_good = in.save_good;
    top_->lk_ack = in.lk_ack;
    top_->lk_code = in.lk_code;
    top_->lk_residue = in.lk_residue;
    top_->lk_perr = in.lk_perr;
    top_->init_done = in.init_done;
    top_->maint_req = in.maint_req;
    top_->maint_ack = in.maint_ack;
    top_->force_step = in.force_step;
    top_->mv_abort = in.mv_abort;
  }

  Sample capture() const {
    Sample sample;
    sample.index = cycles;
    sample.in = in;
    sample.mv_ready = top_->mv_ready;
    sample.mv_done = top_->mv_done;
    sample.mv_err = top_->mv_err;
    sample.lk_req = top_->lk_req;
    sample.lk_index = top_->lk_index;
    sample.step_req = top_->step_req;
    sample.step_dir = top_->step_dir;
    sample.pi_code = top_->pi_code;
    sample.pi_update = top_->pi_update;
    sample.out_pending = top_->out_pending;
    sample.st_raw = top_->st_raw;
    sample.st_index = top_->st_index;
    sample.st_residue = top_->st_residue;
    sample.st_busy = top_->st_busy;
    sample.st_settled = top_->st_settled;
    sample.st_work_index = top_->st_work_index;
    sample.st_good_index = top_->st_good_index;
    sample.launch = top_->launch_probe;
    return sample;
  }
};

void expect(Bench &bench, bool condition, const char *what) {
  if (!condition) bench.report.error("%s", what);
}

// TESTS
// TESTS
int test_power_on(uint64_t seed) {
  Bench bench(seed);
  bench.power_on();
  expect(bench, bench.last.pi_code == 0, "code not 0 after por_n");
  expect(bench, bench.last.st_index == 0 && bench.last.st_residue == 0, "index or residue not 0 after reset");
  expect(bench, bench.last.st_work_index == 0 && bench.last.st_good_index == 0, "saved codes not 0 after reset");
  bench.run(20);
  expect(bench, bench.last.st_settled, "not settled after power-on");
  expect(bench, bench.checker.code_changes == 0 && bench.checker.strobes == 0, "activity after power-on");
  return bench.result();
}

int test_raw_walks(uint64_t seed) {
  Bench bench(seed);
  bench.power_on();
  // wrap both ways, half turn ties, a move to the current code
  const int targets[] = {5, 125, 3, 67, 3, 68, 3, 3, 127, 0, 64, 0, 65, 0, 1, 127, 126};
  for (int target : targets) {
    bench.in.cfg_settle = static_cast<int>(bench.rng() % 6);
    expect(bench, bench.move(kMvRaw, target) == 1, "raw move did not complete");
    bench.idle_gap();
  }
  for (int trial = 0; trial < 60; trial++) {
    bench.in.cfg_settle = static_cast<int>(bench.rng() % 4);
    int target = static_cast<int>(bench.rng() & kCodeMask);
    if (bench.rng() % 2) {
      expect(bench, bench.move(kMvRaw, target) == 1, "raw move did not complete");
    } else {
      // back to back, the next move waits on the port
      bench.issue(kMvRaw, target);
      bench.finish_move();
    }
  }
  expect(bench, bench.checker.moves_done == bench.checker.moves_accepted, "moves lost");
  expect(bench, bench.checker.strobes == bench.checker.code_changes, "strobes and changes differ");
  expect(bench, bench.checker.strobes > 500, "too few steps walked");
  expect(bench, bench.checker.periods > 300 && bench.checker.period_errors == 0,
         "step period differs from the walk rate of the design note");
  return bench.result();
}

int test_linear_moves(uint64_t seed) {
  Bench bench(seed);
  bench.lookup.randomize(bench.rng, 0.15);
  bench.power_on();
  uint64_t failed = 0;
  for (int trial = 0; trial < 120; trial++) {
    bench.lookup.grant_probability = trial % 3 == 0 ? 1.0 : 0.2;
    bench.in.cfg_settle = static_cast<int>(bench.rng() % 5);
    int target = static_cast<int>(bench.rng() & kCodeMask);
    int before_index = bench.last.st_index;
    int before_code = bench.raw();
    int outcome = bench.move(kMvLin, target);
    if (bench.lookup.table[target].perr) {
      failed++;
      expect(bench, outcome == 2, "parity error did not fail the move");
      expect(bench, bench.raw() == before_code && bench.last.st_index == before_index,
             "failed move changed the code");
    } else {
      expect(bench, outcome == 1, "linear move did not complete");
    }
    bench.idle_gap();
  }
  // an entry that holds the current code
  bench.lookup.table[9].code = bench.raw();
  bench.lookup.table[9].perr = false;
  expect(bench, bench.move(kMvLin, 9) == 1, "linear move to the current code did not complete");
  expect(bench, failed > 5 && bench.checker.moves_failed == failed, "parity failures not seen");
  expect(bench, bench.checker.moves_done + failed == bench.checker.moves_accepted, "moves lost");
  return bench.result();
}

int test_work_good(uint64_t seed) {
  Bench bench(seed);
  bench.lookup.randomize(bench.rng, 0.0);
  bench.power_on();
  bench.in.cfg_settle = 1;

  // both start at code 0
  bench.move(kMvRaw, 40);
  expect(bench, bench.move(kMvWork, 0) == 1 && bench.raw() == 0, "working code not 0 after reset");
  bench.move(kMvRaw, 40);
  expect(bench, bench.move(kMvGood, 0) == 1 && bench.raw() == 0, "last-good code not 0 after reset");

  for (int trial = 0; trial < 40; trial++) {
    int kind = bench.rng() % 2 ? kMvLin : kMvRaw;
    bench.move(kind, static_cast<int>(bench.rng() & kCodeMask));
    int choice = static_cast<int>(bench.rng() % 4);
    if (choice == 0) bench.save(true, false);
    if (choice == 1) bench.save(false, true);
    if (choice == 2) bench.save(true, true);
    bench.move(kMvRaw, static_cast<int>(bench.rng() & kCodeMask));
    expect(bench, bench.move(bench.rng() % 2 ? kMvWork : kMvGood, 0) == 1, "restore did not complete");
  }

  // last-good takes the working code written in the same cycle
  bench.move(kMvLin, 17);
  bench.save(true, false);
  bench.move(kMvLin, 90);
  bench.save(true, true);
  expect(bench, bench.last.st_good_index == 90, "last-good missed the working code of the same cycle");
  bench.move(kMvRaw, 5);
  bench.move(kMvGood, 0);
  expect(bench, bench.last.st_index == 90 && bench.last.st_residue == bench.lookup.table[90].residue,
         "last-good restore lost the index or residue");
  return bench.result();
}

int test_settle(uint64_t seed) {
  Bench bench(seed);
  bench.power_on();
  const int settles[] = {0, 1, 2, 7, 0, 31, 255, 3};
  int target = 0;
  for (int settle : settles) {
    bench.in.cfg_settle = settle;
    target = (target + 70 + static_cast<int>(bench.rng() % 9)) & kCodeMask;
    expect(bench, bench.move(kMvRaw, settle == 255 ? bench.raw() + 3 : target, 100000) == 1,
           "move did not complete");
  }
  // settle changed during a walk: the move keeps the value it was accepted with
  bench.issue(kMvRaw, bench.raw() + 40);
  for (int cycle = 0; cycle < 400 && !bench.last.mv_done && bench.ok(); cycle++) {
    if (cycle % 7 == 0) bench.in.cfg_settle = static_cast<int>(bench.rng() % 12);
    bench.tick();
  }
  if (!bench.last.mv_done) bench.finish_move();
  expect(bench, bench.checker.moves_done == bench.checker.moves_accepted, "moves lost");
  return bench.result();
}

// Acceptance to mv_done with the window open, for SETTLE 0 to 8, on walks
// of several lengths both ways and across the wrap both ways. Each walk
// starts settled, so its length is exact.
struct PaceWalk {
  uint64_t cycles = 0;       // acceptance to mv_done
  uint64_t strobe_span = 0;  // first to last strobe
  int strobes = 0;
};

PaceWalk pace_walk(Bench &bench, int target) {
  PaceWalk walk;
  bench.wait_settled();
  if (!bench.issue(kMvRaw, target)) return walk;
  uint64_t accepted = bench.checker.last_accept;
  uint64_t first = 0;
  bool outcome = bench.run_until(
      [&] {
        if (bench.last.pi_update) {
          if (walk.strobes++ == 0) first = bench.last.index;
          walk.strobe_span = bench.last.index - first;
        }
        return bench.last.mv_done;
      },
      20000);
  if (!outcome) bench.report.error("walk to %d did not finish", target);
  walk.cycles = bench.checker.last_done - accepted;
  return walk;
}

void pace_expect(Bench &bench, const PaceWalk &walk, int codes, int settle, const char *what) {
  uint64_t expected = walk_cycles(codes, settle);
  if (walk.strobes != codes)
    bench.report.error("%s: %d strobes for %d codes", what, walk.strobes, codes);
  if (walk.cycles != expected)
    bench.report.error("%s: %d codes at settle %d took %llu cycles, expected %llu", what, codes, settle,
                       static_cast<unsigned long long>(walk.cycles), static_cast<unsigned long long>(expected));
}

int test_pace(uint64_t seed) {
  Bench bench(seed);
  bench.power_on();
  const int lengths[] = {1, 2, 3, 7, 20, 64};
  const int kWrapFrom = 118;
  const int kWrapTo = 10;
  const int kWrapCodes = 20;
  for (int settle = 0; settle <= 8; settle++) {
    bench.in.cfg_settle = settle;
    PaceWalk longest;
    for (int length : lengths) {
      for (int down = 0; down < 2; down++) {
        PaceWalk walk = pace_walk(bench, bench.raw() + (down ? -length : length));
        pace_expect(bench, walk, length, settle, down ? "down" : "up");
        if (length == 64) longest = walk;
      }
    }

    // 127 to 0 upwards, then 0 to 127 downwards
    pace_walk(bench, kWrapFrom);
    PaceWalk wrap_up = pace_walk(bench, kWrapTo);
    pace_expect(bench, wrap_up, kWrapCodes, settle, "wrap up");
    PaceWalk wrap_down = pace_walk(bench, kWrapFrom);
    pace_expect(bench, wrap_down, kWrapCodes, settle, "wrap down");

    std::printf("  settle %d: %.2f cycles per code, 64 codes in %llu cycles, wrap up %.2f and down %.2f "
                "cycles per code\n",
                settle, static_cast<double>(longest.strobe_span) / 63.0,
                static_cast<unsigned long long>(longest.cycles),
                static_cast<double>(wrap_up.strobe_span) / (kWrapCodes - 1),
                static_cast<double>(wrap_down.strobe_span) / (kWrapCodes - 1));
    if (longest.strobe_span != static_cast<uint64_t>(63 * step_period(settle)))
      bench.report.error("settle %d: 64 strobes over %llu cycles, expected %d", settle,
                         static_cast<unsigned long long>(longest.strobe_span), 63 * step_period(settle));
  }
  expect(bench, bench.checker.periods > 1000 && bench.checker.period_errors == 0,
         "step period differs from the walk rate of the design note");
  expect(bench, bench.checker.moves_done == bench.checker.moves_accepted, "moves lost");
  return bench.result();
}

// maint_ack dropped at every cycle of a walk with steps in flight, for one
// cycle, two, three and longer, then raised again.
int test_window_offsets(uint64_t seed) {
  Bench bench(seed);
  bench.in.init_done = true;
  bench.in.maint_req = true;
  bench.in.maint_ack = true;
  bench.power_on();
  const int settles[] = {0, 1, 2, 3, 4, 6};
  for (int settle : settles) {
    bench.in.cfg_settle = settle;
    int offsets = 3 * step_period(settle) + 8;
    for (int offset = 0; offset < offsets && bench.ok(); offset++) {
      for (int closure = 1; closure <= 4; closure++) {
        int cycles = closure < 4 ? closure : 4 + static_cast<int>(bench.rng() % 40);
        bench.wait_settled();
        int length = 8 + static_cast<int>(bench.rng() % 5);
        bench.issue(kMvRaw, bench.raw() + (bench.rng() % 2 ? length : -length));
        bench.run(offset);
        bench.in.maint_ack = false;
        bench.run(cycles);
        bench.in.maint_ack = true;
        if (bench.finish_move() != 1)
          bench.report.error("walk with maint_ack low for %d cycles at offset %d did not complete", cycles, offset);
      }
    }
  }
  expect(bench, bench.checker.window_holds > 500, "the window held too few strobes");
  expect(bench, bench.checker.dropped > 50, "the stage dropped too few requests");
  expect(bench, bench.checker.moves_done == bench.checker.moves_accepted, "moves lost");
  return bench.result();
}

// mv_abort at every cycle of a walk or lookup, with the window open, closed
// before the abort, or closing as it comes; then a new move from the stage's
// code.
int test_abort_offsets(uint64_t seed) {
  Bench bench(seed);
  bench.lookup.randomize(bench.rng, 0.1);
  bench.in.init_done = true;
  bench.in.maint_req = true;
  bench.in.maint_ack = true;
  bench.power_on();
  const int settles[] = {0, 1, 2, 4, 7};
  for (int pass = 0; pass < 3; pass++) {
    for (int settle : settles) {
      bench.in.cfg_settle = settle;
      int offsets = 3 * step_period(settle) + 8;
      for (int offset = 0; offset < offsets && bench.ok(); offset++) {
        bench.in.maint_ack = true;
        bench.wait_settled();
        bool linear = offset % 3 == 1;
        bench.lookup.grant_probability = 0.3;
        if (linear) {
          bench.issue(kMvLin, static_cast<int>(bench.rng() & kCodeMask));
        } else {
          bench.issue(kMvRaw, bench.raw() + (bench.rng() % 2 ? 12 : -12));
        }
        int before = offset - static_cast<int>(bench.rng() % 3);
        if (pass == 1) {
          // closed a little before the abort
          bench.run(before < 0 ? 0 : before);
          bench.in.maint_ack = false;
          bench.run(offset - (before < 0 ? 0 : before));
        } else {
          bench.run(offset);
          if (pass == 2) bench.in.maint_ack = false;
        }
        bench.abort_move();
        bench.wait_idle();
        expect(bench, bench.last.mv_ready, "no mv_ready after an abort");

        // an abort while idle does nothing
        bench.run(3);
        bench.abort_move();
        bench.run(3);
        expect(bench, !bench.last.st_busy, "abort while idle started something");

        // the next move waits for the window and goes on from the stage's code
        int resume = bench.raw() + (bench.rng() % 2 ? 4 : -4);
        bool pending = bench.last.out_pending;
        bench.issue(kMvRaw, resume);
        if (pass > 0) {
          uint64_t changes = bench.checker.code_changes;
          bench.run(40);
          uint64_t allowed = pending ? 0 : 1;
          expect(bench, bench.checker.code_changes - changes == allowed, "walk went on with the window closed");
          bench.in.maint_ack = true;
        }
        expect(bench, bench.finish_move() == 1, "move after an abort did not complete");
      }
    }
  }
  expect(bench, bench.checker.moves_aborted > 100, "too few aborts");
  expect(bench, bench.checker.aborts_pending > 10, "no abort ended with a strobe pending");
  return bench.result();
}

int test_window(uint64_t seed) {
  const int kWalkCycles = 20000;
  Bench bench(seed);
  bench.in.init_done = true;
  bench.in.maint_req = true;
  bench.in.maint_ack = true;
  bench.power_on();
  bench.in.cfg_settle = 1;

  // grant withdrawn during walks
  for (int trial = 0; trial < 30; trial++) {
    bench.issue(kMvRaw, static_cast<int>(bench.rng() & kCodeMask));
    for (int cycle = 0; cycle < kWalkCycles && !bench.last.mv_done && bench.ok(); cycle++) {
      if (bench.rng() % 8 == 0) bench.in.maint_ack = !bench.in.maint_ack;
      bench.tick();
    }
    expect(bench, bench.last.mv_done, "walk with a toggling grant did not complete");
    bench.in.maint_ack = true;
  }

  // long closure: one code change, then nothing until the window opens
  bench.in.maint_ack = false;
  bench.issue(kMvRaw, bench.raw() + 10);
  uint64_t changes = bench.checker.code_changes;
  bench.run(300);
  expect(bench, bench.checker.code_changes == changes + 1, "walk went on with the window closed");
  expect(bench, bench.last.out_pending && !bench.last.st_settled, "no pending strobe while closed");
  bench.in.maint_ack = true;
  bench.tick();
  bench.tick();
  expect(bench, bench.last.pi_update, "pending strobe not first in the reopened window");
  bench.finish_move();

  // window seen through the stage synchronizers, init_done and maint_req toggled during walks
  bench.checker.strict_window = false;
  for (int trial = 0; trial < 30; trial++) {
    bench.issue(kMvRaw, static_cast<int>(bench.rng() & kCodeMask));
    for (int cycle = 0; cycle < kWalkCycles && !bench.last.mv_done && bench.ok(); cycle++) {
      if (bench.rng() % 6 == 0) bench.in.init_done = !bench.in.init_done;
      if (bench.rng() % 6 == 0) bench.in.maint_req = !bench.in.maint_req;
      bench.in.maint_ack = bench.rng() % 4 != 0;
      bench.tick();
    }
    expect(bench, bench.last.mv_done, "walk with a toggling window did not complete");
  }
  expect(bench, bench.checker.window_holds > 50, "window never held a strobe");
  expect(bench, bench.checker.moves_done == bench.checker.moves_accepted, "moves lost");
  return bench.result();
}

// rst_n at every cycle offset from a step request inside a walk, with the
// steps pipelined at settle values of 0 to 3 and at random settle values
int test_reset_offsets(uint64_t seed) {
  const int kFixedSettles = 4;
  Bench bench(seed);
  bench.power_on();
  for (int pass = 0; pass < 2 * (kFixedSettles + 1); pass++) {
    bool closed_after = pass > kFixedSettles;
    int settle_choice = pass % (kFixedSettles + 1);
    bool fixed = settle_choice < kFixedSettles;
    bench.checker.strict_window = !closed_after;
    int offsets = 2 * step_period(fixed ? settle_choice : 5) + 6;
    for (int offset = 0; offset < offsets; offset++) {
      bench.in.cfg_settle = fixed ? settle_choice : static_cast<int>(bench.rng() % 6);
      bench.in.init_done = false;
      bench.in.maint_req = false;
      bench.in.maint_ack = false;
      int distance = 14;
      int start = bench.raw();
      int target = bench.rng() % 2 ? start + distance : start - distance;
      bench.issue(kMvRaw, target);
      for (int step = 0; step < 3; step++) expect(bench, bench.wait_step_req(), "walk stalled");
      bench.run(offset);

      if (closed_after) {
        // window closed before the stage can strobe a step still in flight
        bench.in.init_done = true;
      }
      bench.controller_reset(1 + static_cast<int>(bench.rng() % 3));
      if (!bench.run_until([&bench] { return bench.last.mv_ready; }, 20))
        bench.report.error("no mv_ready after rst_n at offset %d", offset);
      expect(bench, bench.last.st_index == bench.raw() && bench.last.st_residue == 0,
             "index does not follow the stage after rst_n");

      // new walk from wherever the stage was left
      int resume = bench.raw() + (bench.rng() % 2 ? 5 : -5);
      bench.issue(kMvRaw, resume);
      if (closed_after) {
        bench.run(40);
        bench.in.init_done = false;
      }
      expect(bench, bench.finish_move() == 1, "walk after rst_n did not complete");
    }
  }
  std::printf("  %llu cut requests taken by the stage\n", static_cast<unsigned long long>(bench.runts));
  expect(bench, bench.checker.late_steps > 0 && bench.runts > 0, "no cut request ever landed after rst_n");
  return bench.result();
}

int test_por(uint64_t seed) {
  Bench bench(seed);
  bench.power_on();
  bench.in.cfg_settle = 1;
  for (int trial = 0; trial < 10; trial++) {
    bench.move(kMvRaw, 50 + trial);
    bench.save(true, true);
    bench.issue(kMvRaw, 10);
    bench.run(3 + static_cast<int>(bench.rng() % 30));
    bench.in.por_n = false;
    bench.in.rst_n = false;
    bench.run(2);
    expect(bench, bench.last.pi_code == 0 && !bench.last.out_pending, "por_n did not clear the stage");
    bench.in.por_n = true;
    bench.run(1);
    bench.in.rst_n = true;
    bench.run_until([&bench] { return bench.last.mv_ready; }, 20);
    expect(bench, bench.last.st_index == 0 && bench.last.st_good_index == 0, "por_n left controller state");
    expect(bench, bench.move(kMvRaw, 120) == 1, "walk after por_n did not complete");
  }
  return bench.result();
}

int test_random(uint64_t seed) {
  Bench bench(seed);
  bench.lookup.randomize(bench.rng, 0.05);
  bench.power_on();
  bench.in.init_done = true;
  bench.in.maint_req = true;
  bench.in.maint_ack = true;
  for (int trial = 0; trial < 1500; trial++) {
    int roll = static_cast<int>(bench.rng() % 100);
    if (roll < 3) {
      bench.controller_reset(1 + static_cast<int>(bench.rng() % 3));
      bench.run_until([&bench] { return bench.last.mv_ready; }, 20);
      continue;
    }
    if (roll < 10 && bench.last.st_settled) {
      bench.save(bench.rng() % 2, bench.rng() % 2);
      continue;
    }
    if (roll < 12) {
      bench.abort_move();
      continue;
    }
    if (roll < 20) bench.in.cfg_settle = static_cast<int>(bench.rng() % 9);
    bench.lookup.grant_probability = 0.1 + 0.9 * (bench.rng() % 10) / 10.0;
    int kind = static_cast<int>(bench.rng() % 4);
    bench.issue(kind, static_cast<int>(bench.rng() & kCodeMask));
    int ending = static_cast<int>(bench.rng() % 10);  // 0 cut by rst_n, 1 and 2 aborted
    int limit = ending < 3 ? static_cast<int>(bench.rng() % 60) : 100000;
    for (int cycle = 0; cycle < limit && !bench.last.mv_done && !bench.last.mv_err && bench.ok(); cycle++) {
      if (bench.rng() % 16 == 0) bench.in.maint_ack = !bench.in.maint_ack;
      if (bench.rng() % 64 == 0) bench.in.cfg_settle = static_cast<int>(bench.rng() % 9);
      bench.tick();
    }
    if (ending < 3 && !bench.last.mv_done && !bench.last.mv_err) {
      if (ending == 0) {
        bench.in.maint_ack = true;
        bench.controller_reset(1);
        bench.run_until([&bench] { return bench.last.mv_ready; }, 20);
      } else {
        bench.abort_move();
        bench.run(static_cast<int>(bench.rng() % 30));
        bench.in.maint_ack = true;
        bench.wait_idle();
      }
    }
    bench.in.maint_ack = true;
  }
  expect(bench, bench.checker.moves_done > 800, "too few moves completed");
  expect(bench, bench.checker.moves_aborted > 50, "too few moves aborted");
  return bench.result();
}

// Requests forced into the stage while a strobe waits, as the held strobe
// goes out and in the cycle after it are dropped.
int test_stage_guard(uint64_t seed) {
  Bench bench(seed);
  bench.in.init_done = true;
  bench.in.maint_req = true;
  bench.in.maint_ack = false;
  bench.power_on();
  bench.in.cfg_settle = 4;
  bench.issue(kMvRaw, bench.raw() + 30);
  // A request in sample f is judged by the stage in sample f + 2. The held
  // strobe shows in the sample after maint_ack rises.
  for (int lead = 0; lead < 3 && bench.ok(); lead++) {
    if (!bench.run_until([&bench] { return bench.last.out_pending; }, 200))
      bench.report.error("no pending strobe");
    bench.run(5);
    if (lead == 0) {
      // judged while the strobe waits
      bench.in.force_step = true;
      bench.tick();
      bench.in.force_step = false;
      bench.run(4);
      bench.in.maint_ack = true;
      bench.tick();
    } else if (lead == 1) {
      // judged in the cycle of the strobe
      bench.in.force_step = true;
      bench.tick();
      bench.in.force_step = false;
      bench.in.maint_ack = true;
      bench.run(2);
    } else {
      // judged in the cycle after the strobe
      bench.in.maint_ack = true;
      bench.in.force_step = true;
      bench.tick();
      bench.in.force_step = false;
      bench.run(2);
    }
    bench.in.maint_ack = false;
  }
  bench.in.maint_ack = true;
  expect(bench, bench.finish_move() == 1, "walk did not complete");
  uint64_t forced_drops = bench.checker.dropped;  // the walk itself drops none at settle 4
  std::printf("  %llu forced requests dropped\n", static_cast<unsigned long long>(forced_drops));
  expect(bench, forced_drops == 3, "the stage took a request over a strobe");
  return bench.result();
}

// The checkers must catch a step forced into the stage right after a strobe.
int test_checker_catches(uint64_t seed) {
  Bench bench(seed);
  bench.power_on();
  bench.in.cfg_settle = 8;
  bench.issue(kMvRaw, bench.raw() + 20);
  bench.run_until([&bench] { return bench.last.pi_update && bench.checker.move_steps() >= 2; }, 200);
  bench.report.quiet = true;
  bench.in.force_step = true;
  bench.tick();
  bench.in.force_step = false;
  bench.run(10);
  int caught = bench.report.errors;
  unsigned asserted = bench.assertion_failures();
  std::printf("  provoked %d testbench errors and %u assertion failures\n", caught, asserted);
  int errors = 0;
  if (caught == 0) {
    std::printf("  ERROR testbench checker missed a step inside the settle time\n");
    errors++;
  }
  if (asserted == 0) {
    std::printf("  ERROR bound assertions missed a step inside the settle time\n");
    errors++;
  }
  return errors;
}

struct TestCase {
  const char *name;
  int (*run)(uint64_t);
  bool expects_assertions;
};

const TestCase kTests[] = {
    {"power_on", test_power_on, false},
    {"raw_walks", test_raw_walks, false},
    {"linear_moves", test_linear_moves, false},
    {"work_good", test_work_good, false},
    {"settle", test_settle, false},
    {"pace", test_pace, false},
    {"window", test_window, false},
    {"window_offsets", test_window_offsets, false},
    {"abort_offsets", test_abort_offsets, false},
    {"reset_offsets", test_reset_offsets, false},
    {"por", test_por, false},
    {"random", test_random, false},
    {"stage_guard", test_stage_guard, false},
    {"checker_catches", test_checker_catches, true},
};

}  // namespace

int main(int argc, char **argv) {
  return run_unit_cases(argc, argv, kTests);
}
