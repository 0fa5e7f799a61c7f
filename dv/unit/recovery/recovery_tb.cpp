#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vpmr_recovery.h"
#include "coverage_file.h"
#include "verilated.h"

#include "unit_runner.h"

namespace {

// CONSTANTS OF THE INTERFACE NOTE
const int kLanes = 4;
const int kPis = 13;
const int kPisPerLane = 3;
const int kSlicePoints = 8;
const int kFullCircle = 128;
const int kStateDone = 9;
const int kOwnSup = 0;
const int kOwnEye = 3;
const int kOwnTrk = 4;
const int kTpSelEye = 1;
const int kTpSelTrk = 2;
const int kRecovIdle = 0;
const int kWdogEye = 3;
const int kWdogWin = 4;

// BENCH TIMING, in cycles
const int kInterval = 400;      // window to window
const int kCenterAt = 12;       // center report after the window opens
const int kSlotAt = 30;         // slot offered after the window opens
const int kSliceCycles = 40;    // one slice of the eye model
const int kAbortCycles = 5;     // eye model, abort to done
const int kMoveCycles = 6;      // stepper model, taken move to done
const int kRestoreCycles = 12;  // restore window, grant to fall of maint_req
const int kMaxPrinted = 20;
const int kRefreshMargin = 8;  // refresh points beyond each edge, attempt 0

int lane_of(int pi) { return pi < 12 ? pi / kPisPerLane : -1; }
int rdqs_pi(int lane) { return lane * kPisPerLane + 2; }
int wdq_pi(int lane) { return lane * kPisPerLane + 1; }

int ceil_div(int a, int b) { return (a + b - 1) / b; }
int mod128(int value) { return ((value % kFullCircle) + kFullCircle) % kFullCircle; }

// Eye edges that the eye model reports for a lane, one of them across the
// code wrap
int edge_left(int lane, bool write) { return mod128(write ? 60 + 29 * lane : 126 + 37 * lane); }
int edge_right(int lane, bool write) { return mod128(edge_left(lane, write) + (write ? 18 : 26) + 2 * lane); }
// The margin of a refresh doubles at every retry.
int refresh_margin(int attempt) { return kRefreshMargin << attempt; }
int refresh_points(int lane, bool write, int attempt = 0) {
  int width = mod128(edge_right(lane, write) - edge_left(lane, write));
  return std::min(kFullCircle, width + 2 * refresh_margin(attempt) + 1);
}

// ERROR REPORT
class Report {
 public:
  uint64_t now = 0;
  int errors = 0;

  void error(const char *fmt, ...) {
    errors++;
    if (errors > kMaxPrinted) return;
    va_list args;
    va_start(args, fmt);
    std::fprintf(stdout, "  ERROR cycle %llu: ", static_cast<unsigned long long>(now));
    std::vfprintf(stdout, fmt, args);
    std::fprintf(stdout, "\n");
    va_end(args);
  }
};

// BENCH
// Models of the tracker's window side, the eye trainer, the steppers and the
// registers that the error supervisor talks to. Expected outcomes are
// counted from the rules of the interface note, not read from the design.
class Bench {
 public:
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vpmr_recovery> dut;
  Report report;
  uint64_t cycle = 0;

  // CONFIGURATION
  int retry_max = 3;
  int sweep_points = kFullCircle;  // points of a first attempt
  bool recover_en = true;

  // FAULTS
  bool center_bad[kLanes] = {false, false, false, false};
  bool retrain_center_bad = false;  // the lane in retrain fails its checks
  bool rd_eye_bad[kLanes] = {false, false, false, false};
  bool wr_eye_bad[kLanes] = {false, false, false, false};
  bool refresh_bad[kLanes] = {false, false, false, false};  // read refresh and its retries
  int refresh_open_ends = 0;  // read refresh attempts whose eye reaches the first point
  int trk_fail_lane = -1;        // fails its tracking step in every window
  bool drop_next_slot = false;
  bool stall_next_slice = false;  // the eye model never ends the slice
  bool drop_with_slot = false;    // the next slot is offered in the cycle of a drop pulse
  int drop_after_pause = -1;      // cycles from the next pause to a drop, -1 for none
  bool boot_at_pause = false;     // the pause ends in a boot instead of a drop
  bool drop_at_done = false;      // count the drop from the end of the run, not from a pause
  bool restore_next = false;      // a restore window opens in the cycle after the drop pulse
  int pause_countdown = -1;

  // REGISTER MODEL
  int lane_fallback = 0;

  // WINDOW MODEL
  bool window_enable = true;
  int win_phase = -1;  // cycles since the window opened, -1 when closed
  int win_count = 0;
  bool slot_active = false;
  int slots = 0;
  int slot_done_count = 0;
  int slot_drops = 0;
  int slot_cancels = 0;
  int late_slot_dones = 0;  // handed back after the window dropped
  int restore_left = -1;    // cycles of the restore window still to run, -1 for none
  int restores = 0;
  int unslotted_moves = 0;  // supervisor moves taken in mission with no slot

  // SLOT LOG
  struct SlotRecord {
    int eye_runs = 0;   // starts and resumes
    int moves = 0;      // supervisor moves taken
    bool dropped = false;
  };
  std::vector<SlotRecord> slot_log;

  // EYE MODEL
  bool eye_running = false;
  bool eye_paused = false;
  int eye_lanes = 0;
  bool eye_wide = false;
  bool eye_wr = false;
  bool eye_narrow = false;
  bool in_refresh = false;  // the read runs since the narrow start of this retrain
  int refresh_attempt = 0;
  int refresh_first = 0;
  int last_start = -1;      // kind of the last start: 0 read, 1 write, 2 and 3 their refreshes
  int eye_total = 0;
  int eye_pos = 0;
  int eye_timer = 0;
  bool eye_aborting = false;
  bool eye_stalled = false;
  int rd_ok = 0;
  int wr_ok = 0;

  // STEPPER MODEL
  int move_timer[kPis] = {};
  int moves_taken = 0;

  // EVENT COUNTS
  int lane_faults = 0;
  int retries = 0;
  int fallbacks = 0;
  int retrain_oks = 0;
  int pi_fallback = 0;
  int lane_fallback_events = 0;
  int eye_starts = 0;
  int narrow_starts = 0;
  int eye_resumes = 0;
  int eye_aborts = 0;
  int trk_aborts = 0;
  int saves[kPis] = {};
  int fault_window[kLanes] = {-1, -1, -1, -1};
  int retrain_ok_window = -1;

  Bench() : context(new VerilatedContext), dut(new Vpmr_recovery(context.get())) {}
  ~Bench() {
    dut->final();
    pmr_write_coverage(context.get());
  }

  void reset() {
    dut->rst_n = 0;
    drive_idle();
    for (int i = 0; i < 4; i++) tick();
    dut->rst_n = 1;
    tick();
  }

  void drive_idle() {
    dut->ctrl_boot = 0;
    dut->ctrl_retrain = 0;
    dut->ctrl_retrain_lanes = 0;
    dut->sv_state = kStateDone;
    dut->init_done = 1;
    dut->bs_mission = 1;
    dut->bs_boot_start = 0;
    dut->bs_own_sel = 0;
    dut->bs_tp_sel = 0;
    dut->bs_mv_valid = 0;
    dut->bs_mv_kind = 0;
    for (int word = 0; word < 3; word++) dut->bs_mv_target[word] = 0;
    dut->bs_save = 0;
    dut->bs_eye_start = 0;
    dut->bs_eye_mode_wr = 0;
    dut->bs_eye_lanes = 0;
    dut->bs_eye_wide = 0;
    dut->bs_eye_abort = 0;
    dut->bs_ev_retry = 0;
    dut->bs_ev_fallback = 0;
    dut->bs_ev_pi_fallback = 0;
    dut->bs_ev_lane_fallback = 0;
    dut->bs_attempt = 0;
    dut->bs_recov_state = 0;
    dut->bs_failed_lanes = 0;
    dut->bs_wd_run = 0;
    dut->maint_req = 0;
    dut->win_open = 0;
    dut->win_drop = 0;
    dut->win_slot_go = 0;
    dut->trk_center_valid = 0;
    dut->trk_center_pass = 0xF;
    dut->trk_fail = 0;
    dut->trk_fail_lanes = 0;
    dut->sup_mv_ready = 0;
    dut->mv_done = 0;
    dut->st_settled = (1 << kPis) - 1;
    dut->eye_done = 0;
    dut->eye_pause = 0;
    dut->rd_ok = 0;
    dut->wr_ok = 0;
    dut->rd_left = 0;
    dut->rd_right = 0;
    dut->wr_left = 0;
    dut->wr_right = 0;
    dut->tp_idle = 1;
    dut->wd_expire = 0;
    dut->wd_step_expire = 0;
  }

  int owner(int pi) const {
    return static_cast<int>((dut->own_sel >> (3 * pi)) & 7);
  }

  // One cycle: inputs are set from the models, then the clock rises.
  void tick() {
    dut->clk = 0;
    dut->eval();
    dut->cfg_retry_max = retry_max;
    dut->cfg_recover_en = recover_en;
    dut->lane_fallback = lane_fallback;
    dut->slot_hold = dut->init_done && !dut->win_open;
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    cycle++;
    report.now = cycle;
  }

  // Models react to the outputs of the last edge and drive the next one.
  void step(bool wdog_eye = false, bool wdog_win = false) {
    // pulses low by default
    dut->win_drop = 0;
    dut->win_slot_go = 0;
    dut->trk_center_valid = 0;
    dut->trk_fail = 0;
    dut->mv_done = 0;
    dut->eye_done = 0;
    dut->eye_pause = 0;
    dut->wd_expire = 0;
    dut->bs_boot_start = 0;
    dut->ctrl_retrain = 0;

    observe();
    window_model();
    eye_model();
    pause_drop_model();
    stepper_model();
    if (wdog_eye) dut->wd_expire |= 1 << kWdogEye;
    if (wdog_win) dut->wd_expire |= 1 << kWdogWin;
    tick();
  }

  void observe() {
    if (dut->ev_lane_fault) {
      lane_faults++;
      for (int l = 0; l < kLanes; l++)
        if ((dut->lane_faulty >> l & 1) && fault_window[l] < 0) fault_window[l] = win_count;
    }
    if (dut->ev_retry) retries++;
    if (dut->ev_fallback) fallbacks++;
    if (dut->ev_retrain_ok) {
      retrain_oks++;
      retrain_ok_window = win_count;
    }
    pi_fallback |= dut->ev_pi_fallback;
    if (dut->ev_lane_fallback) {
      lane_fallback_events++;
      lane_fallback |= dut->ev_lane_fallback;
    }
    if (dut->rc_trk_abort) trk_aborts++;
    if (dut->win_slot_done && !slot_active) {
      late_slot_dones++;
      report.error("win_slot_done with no slot in progress");
    }
    for (int pi = 0; pi < kPis; pi++)
      if (dut->sup_save >> pi & 1) saves[pi]++;

    // ISOLATION
    // Only the lane in recovery may leave the tracker, CK/CA stays with
    // the supervisor, and the port follows the eye trainer's ownership.
    int lane = dut->recov_lane;
    bool eye_owned = false;
    for (int pi = 0; pi < kPis; pi++) {
      int own = owner(pi);
      if (pi == 12) {
        if (own != kOwnSup) report.error("CK/CA owner %d", own);
      } else if (lane_of(pi) != lane && own != kOwnTrk) {
        report.error("interpolator %d of lane %d owned by %d during recovery of lane %d", pi,
                     lane_of(pi), own, lane);
      }
      if (own == kOwnEye) eye_owned = true;
      if ((dut->sup_mv_valid >> pi & 1) && lane_of(pi) != lane)
        report.error("supervisor move of interpolator %d outside lane %d", pi, lane);
    }
    int want_tp = eye_owned ? kTpSelEye : kTpSelTrk;
    if (dut->tp_sel != want_tp) report.error("tp_sel %d, expected %d", dut->tp_sel, want_tp);
    if (dut->rc_track_lanes & dut->lane_faulty)
      report.error("faulty lanes 0x%x tracked (0x%x)", dut->lane_faulty, dut->rc_track_lanes);
  }

  void window_model() {
    // a boot ends the window at once, slot and all
    if (!dut->init_done) {
      if (slot_active) slot_cancels++;
      slot_active = false;
      restore_left = -1;
      if (win_phase >= 0) close_window();
      return;
    }
    if (restore_left == kRestoreCycles) {
      dut->maint_req = 1;
      dut->win_open = 1;
    }
    // A restore window gives no slot and reports no center check.
    if (restore_left == 0) {
      restore_left = -1;
      close_window();
      return;
    }
    if (restore_left > 0) {
      restore_left--;
      return;
    }
    if (win_phase < 0) {
      if (window_enable && cycle % kInterval == 0) {
        win_phase = 0;
        win_count++;
        dut->maint_req = 1;
        dut->win_open = 1;
      }
      return;
    }
    win_phase++;
    if (win_phase == kCenterAt) {
      dut->trk_center_valid = 1;
      int pass = 0;
      for (int l = 0; l < kLanes; l++)
        if (!center_bad[l] && !(retrain_center_bad && (dut->lane_retraining >> l & 1))) pass |= 1 << l;
      dut->trk_center_pass = pass;
      if (trk_fail_lane >= 0 && (dut->rc_track_lanes >> trk_fail_lane & 1)) {
        dut->trk_fail = 1;
        dut->trk_fail_lanes = 1 << trk_fail_lane;
      }
    }
    if (win_phase == kSlotAt && drop_with_slot && dut->win_slot_req) {
      // The slot and the drop pulse meet, so the window has closed before
      // the slot could start.
      drop_with_slot = false;
      dut->win_slot_go = 1;
      dut->win_drop = 1;
      slot_drops++;
      close_window();
      return;
    }
    if (win_phase == kSlotAt) {
      if (dut->win_slot_req) {
        dut->win_slot_go = 1;
        slot_active = true;
        slots++;
        slot_log.push_back(SlotRecord());
      } else {
        close_window();
        return;
      }
    }
    if (slot_active && dut->win_slot_done) {
      slot_done_count++;
      slot_active = false;
      close_window();
      return;
    }
    if (slot_active && drop_next_slot && win_phase == kSlotAt + 10) {
      drop_next_slot = false;
      dut->win_drop = 1;
      slot_drops++;
      slot_log.back().dropped = true;
      slot_active = false;
      close_window();
    }
  }

  // A drop pulse a set number of cycles after the slice pauses, 0 for the
  // cycle of eye_pause itself.
  void pause_drop_model() {
    if (!slot_active) pause_countdown = -1;
    if (drop_after_pause < 0 || !slot_active) return;
    if (pause_countdown < 0) {
      if (!(drop_at_done ? dut->eye_done : dut->eye_pause)) return;
      pause_countdown = drop_after_pause;
    }
    if (pause_countdown-- > 0) return;
    drop_after_pause = -1;
    pause_countdown = -1;
    if (boot_at_pause) {
      boot_at_pause = false;
      dut->init_done = 0;
      dut->bs_boot_start = 1;
      return;
    }
    dut->win_drop = 1;
    slot_drops++;
    slot_log.back().dropped = true;
    slot_active = false;
    close_window();
    if (restore_next) {
      restore_next = false;
      open_restore();
    }
  }

  // The controller grants the restore window at the edge after the drop
  // edge, so the window is open again in the cycle after the drop pulse.
  void open_restore() {
    restores++;
    restore_left = kRestoreCycles;
  }

  void close_window() {
    win_phase = -1;
    dut->maint_req = 0;
    dut->win_open = 0;
  }

  void eye_model() {
    if (dut->eye_abort && (eye_running || eye_paused)) {
      eye_aborts++;
      eye_aborting = true;
      eye_stalled = false;
      eye_running = true;
      eye_paused = false;
      eye_timer = kAbortCycles;
    }
    if ((dut->eye_start || dut->eye_resume) && slot_active) slot_log.back().eye_runs++;
    if (dut->eye_start) {
      eye_starts++;
      if (eye_running || eye_paused) report.error("eye_start while a run is open");
      eye_running = true;
      eye_paused = false;
      eye_aborting = false;
      eye_lanes = dut->eye_lanes;
      eye_wide = dut->eye_wide;
      eye_wr = dut->eye_mode_wr;
      eye_narrow = dut->eye_narrow;
      eye_pos = 0;
      eye_total = eye_wide ? kFullCircle : sweep_points;
      // The write refresh follows a passed write eye and the read refresh a
      // passed write refresh. Each sweeps from the edges that the eye of its
      // kind left earlier in the same retrain.
      int lane = lane_of_mask(eye_lanes);
      bool after_write = (last_start == 1 || last_start == 2) && (wr_ok >> lane & 1);
      int kind = eye_wr ? (eye_narrow ? 2 : 1) : (eye_narrow ? 3 : 0);
      if (eye_narrow) {
        narrow_starts++;
        refresh_attempt = eye_wide ? refresh_attempt + 1 : 0;
        if (!eye_wide && (eye_wr != (last_start == 1) || !after_write))
          report.error("%s refresh on lanes 0x%x after a start of kind %d", eye_wr ? "write" : "read",
                       eye_lanes, last_start);
        int first = mod128(edge_left(lane, eye_wr) - refresh_margin(refresh_attempt));
        int count = dut->eye_sweep_count >= kFullCircle ? kFullCircle : dut->eye_sweep_count;
        int want = refresh_points(lane, eye_wr, refresh_attempt);
        if (dut->eye_sweep_first != first || count != want)
          report.error("refresh attempt %d sweep %d points from %d, expected %d from %d", refresh_attempt, count,
                       dut->eye_sweep_first, want, first);
        eye_total = count;
        refresh_first = first;
      } else if (!eye_wide && after_write && last_start != (eye_wr ? 1 : 2)) {
        report.error("%s eye after a passed write eye is not narrow", eye_wr ? "write" : "read");
      }
      if (eye_narrow && !eye_wr) in_refresh = true;
      if (!eye_narrow && !eye_wide) in_refresh = false;
      if (!eye_wide) last_start = kind;
      eye_timer = kSliceCycles;
      eye_stalled = stall_next_slice;
      stall_next_slice = false;
      if (dut->eye_slice != kSlicePoints) report.error("eye_slice %d", dut->eye_slice);
    }
    if (dut->eye_resume) {
      eye_resumes++;
      if (!eye_paused) report.error("eye_resume with no paused run");
      eye_running = true;
      eye_paused = false;
      eye_timer = kSliceCycles;
      eye_stalled = stall_next_slice;
      stall_next_slice = false;
    }
    if (!eye_running || eye_stalled) return;
    if (--eye_timer > 0) return;
    if (eye_aborting) {
      eye_running = false;
      eye_aborting = false;
      dut->eye_done = 1;
      return;
    }
    eye_pos += kSlicePoints;
    if (eye_pos < eye_total) {
      eye_running = false;
      eye_paused = true;
      dut->eye_pause = 1;
      return;
    }
    eye_running = false;
    for (int l = 0; l < kLanes; l++) {
      if (!(eye_lanes >> l & 1)) continue;
      bool bad = eye_wr ? wr_eye_bad[l] : (in_refresh ? refresh_bad[l] : rd_eye_bad[l]);
      int &ok = eye_wr ? wr_ok : rd_ok;
      ok = bad ? (ok & ~(1 << l)) : (ok | 1 << l);
      auto &left = eye_wr ? dut->wr_left : dut->rd_left;
      auto &right = eye_wr ? dut->wr_right : dut->rd_right;
      // an eye cut by the first point of the refresh sweep
      bool open_end = eye_narrow && !eye_wr && !bad && refresh_open_ends > 0;
      if (open_end) refresh_open_ends--;
      set_field(left, l, bad ? 0 : open_end ? refresh_first : edge_left(l, eye_wr));
      set_field(right, l, bad ? 0 : edge_right(l, eye_wr));
    }
    dut->rd_ok = rd_ok;
    dut->wr_ok = wr_ok;
    dut->eye_done = 1;
  }

  static int lane_of_mask(int lanes) {
    for (int l = 0; l < kLanes; l++)
      if (lanes == (1 << l)) return l;
    return 0;
  }

  template <typename T>
  static void set_field(T &vector, int lane, int value) {
    vector = (vector & ~(T(0x7F) << (7 * lane))) | (T(value) << (7 * lane));
  }

  void stepper_model() {
    dut->slot_hold = dut->init_done && !dut->win_open;
    dut->eval();
    int ready = 0;
    int settled = (1 << kPis) - 1;
    for (int pi = 0; pi < kPis; pi++) {
      if (move_timer[pi] > 0) {
        if (--move_timer[pi] == 0) dut->mv_done |= 1 << pi;
        settled &= ~(1 << pi);
      } else if (dut->sup_mv_valid >> pi & 1) {
        ready |= 1 << pi;
      }
    }
    // a move is taken in the cycle its ready is seen
    for (int pi = 0; pi < kPis; pi++) {
      if (!(ready >> pi & 1)) continue;
      move_timer[pi] = kMoveCycles;
      moves_taken++;
      if (slot_active) slot_log.back().moves++;
      else if (dut->init_done) unslotted_moves++;
    }
    dut->sup_mv_ready = ready;
    dut->st_settled = settled;
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) step();
  }

  bool run_until(const std::function<bool()> &done, int limit) {
    for (int i = 0; i < limit; i++) {
      if (done()) return true;
      step();
    }
    return done();
  }
};

// TESTS

// slots of a retrain that passes at attempt 0: read eye, write eye and the
// two refreshes
int retrain_slots(const Bench &b, int lane) {
  return 2 * ceil_div(b.sweep_points, kSlicePoints) + ceil_div(refresh_points(lane, true), kSlicePoints) +
         ceil_div(refresh_points(lane, false), kSlicePoints);
}

// runs until two retrains have passed, within the slots of both and eight
// windows more
void expect_two_retrains(Bench &b, int first, int second) {
  int expect_slots = retrain_slots(b, first) + retrain_slots(b, second);
  b.run_until([&] { return b.retrain_oks == 2; }, (expect_slots + 8) * kInterval);
  if (b.retrain_oks != 2) b.report.error("%d retrains passed, expected 2", b.retrain_oks);
}

// every lane tracked once the last retrain has handed back
void expect_tracked_at_end(Bench &b) {
  b.run(20);
  if (b.dut->rc_track_lanes != 0xF) b.report.error("tracked 0x%x at the end", b.dut->rc_track_lanes);
}

// reset and the first window, with a random lane for the test
int start_with_lane(Bench &b, std::mt19937_64 &rng) {
  b.reset();
  int lane = static_cast<int>(rng() % kLanes);
  b.run(kInterval + 50);
  return lane;
}

// CTRL.RETRAIN for a mask of lanes
void request_retrain(Bench &b, int lanes) {
  b.dut->ctrl_retrain_lanes = lanes;
  b.dut->ctrl_retrain = 1;
  b.tick();
  b.dut->ctrl_retrain = 0;
}

// the center checks of a lane fail until LANE_FAULT
void fault_lane(Bench &b, int lane) {
  b.center_bad[lane] = true;
  b.run_until([&] { return b.lane_faults > 0; }, 4 * kInterval);
  b.center_bad[lane] = false;
}

// the center checks of a lane fail until its retrain has had more than
// `slots` slots
void fault_lane_until_slots(Bench &b, int lane, int slots, int windows) {
  b.center_bad[lane] = true;
  b.run_until([&] { return b.slots > slots; }, windows * kInterval);
  b.center_bad[lane] = false;
}

// DROPPED SLOTS
// runs until a slot is dropped; false when none was within the windows
bool run_to_drop(Bench &b, int windows) {
  int drops = b.slot_drops;
  b.run_until([&] { return b.slot_drops > drops; }, windows * kInterval);
  return b.slot_drops > drops;
}

// Runs until the two slots after the one just dropped have ended, and
// gives the index of the dropped one. False when they did not come.
bool run_two_slots(Bench &b, size_t &dropped) {
  dropped = b.slot_log.size() - 1;
  b.run_until([&] { return b.slot_log.size() >= dropped + 3 && !b.slot_active; }, 5 * kInterval);
  return b.slot_log.size() >= dropped + 3;
}

// the slot after a drop that failed the attempt walks the lane back and
// runs no slice
void expect_walk_slot(Bench &b, const Bench::SlotRecord &slot, int delay) {
  if (slot.eye_runs != 0 || slot.moves != kPisPerLane)
    b.report.error("delay %d: slot after the drop has %d eye runs and %d moves, expected 0 and %d", delay,
                   slot.eye_runs, slot.moves, kPisPerLane);
}

// A lane whose eye vanishes is flagged in the second window, retrained in
// slices and tracked again; the other lanes stay tracked throughout.
int test_detect_retrain(uint64_t seed) {
  Bench b;
  std::mt19937_64 rng(seed);
  int lane = start_with_lane(b, rng);
  if (b.dut->rc_track_lanes != 0xF) b.report.error("tracked 0x%x before any fault", b.dut->rc_track_lanes);

  int fault_from = b.win_count + 1;
  b.center_bad[lane] = true;
  if (!b.run_until([&] { return b.lane_faults > 0; }, 4 * kInterval))
    b.report.error("no LANE_FAULT within two windows");
  if (b.fault_window[lane] != fault_from + 1)
    b.report.error("fault in window %d, expected %d", b.fault_window[lane], fault_from + 1);
  if (b.dut->recov_detect != 1) b.report.error("DETECT %d, expected 1", b.dut->recov_detect);
  if (b.dut->rc_track_lanes != (0xF & ~(1 << lane)))
    b.report.error("tracked 0x%x after the fault of lane %d", b.dut->rc_track_lanes, lane);

  // the retrain repairs the eye
  b.center_bad[lane] = false;
  int slots_before = b.slots;
  int expect_slots = retrain_slots(b, lane);
  if (!b.run_until([&] { return b.retrain_oks > 0; }, (expect_slots + 4) * kInterval))
    b.report.error("no RETRAIN_OK");
  b.run(20);
  int used = b.slots - slots_before;
  if (used != expect_slots) b.report.error("retrain took %d slots, expected %d", used, expect_slots);
  if (b.eye_starts != 4) b.report.error("%d eye runs, expected 4", b.eye_starts);
  if (b.narrow_starts != 2) b.report.error("%d narrow runs, expected 2", b.narrow_starts);
  if (b.eye_resumes != expect_slots - 4)
    b.report.error("%d resumes, expected %d", b.eye_resumes, expect_slots - 4);
  if (b.dut->lane_faulty != 0) b.report.error("FAULTY 0x%x after the retrain", b.dut->lane_faulty);
  if (b.dut->rc_track_lanes != 0xF) b.report.error("tracked 0x%x after the retrain", b.dut->rc_track_lanes);
  if (b.slot_done_count != b.slots) b.report.error("%d slots, %d handed back", b.slots, b.slot_done_count);
  for (int pi = 0; pi < kPis; pi++) {
    int want = (pi == rdqs_pi(lane) || pi == wdq_pi(lane)) ? 2 : 0;
    if (b.saves[pi] != want) b.report.error("interpolator %d saved %d times", pi, b.saves[pi]);
  }
  if (b.retries != 0 || b.fallbacks != 0) b.report.error("RETRY %d FALLBACK %d", b.retries, b.fallbacks);
  if (b.dut->recov_state != kRecovIdle) b.report.error("RECOV_STATE %d at the end", b.dut->recov_state);
  return b.report.errors;
}

// A read eye that never comes back is retried RETRY_MAX times, widened, and
// the lane falls back; it is then neither tracked nor retrained again.
int test_retrain_fallback(uint64_t seed) {
  Bench b;
  std::mt19937_64 rng(seed);
  b.sweep_points = 24 + 8 * static_cast<int>(rng() % 4);
  int lane = start_with_lane(b, rng);
  b.center_bad[lane] = true;
  b.rd_eye_bad[lane] = true;
  int bound = ceil_div(b.sweep_points, kSlicePoints) + b.retry_max * (kFullCircle / kSlicePoints);
  if (!b.run_until([&] { return b.fallbacks > 0; }, (bound + 6) * kInterval))
    b.report.error("no FALLBACK");
  b.run(3 * kInterval);
  if (b.retries != b.retry_max) b.report.error("%d retries, expected %d", b.retries, b.retry_max);
  if (b.slots > bound) b.report.error("%d slots, bound %d", b.slots, bound);
  if (b.slots != bound) b.report.error("%d slots, expected exactly %d", b.slots, bound);
  if (b.pi_fallback != (1 << rdqs_pi(lane)))
    b.report.error("PI_FALLBACK 0x%x, expected 0x%x", b.pi_fallback, 1 << rdqs_pi(lane));
  if (b.lane_fallback != (1 << lane)) b.report.error("LANE_FALLBACK 0x%x", b.lane_fallback);
  if (b.dut->rc_track_lanes & (1 << lane)) b.report.error("fallen-back lane tracked");
  if (b.retrain_oks != 0) b.report.error("RETRAIN_OK on a failed retrain");
  if (b.eye_starts != 1 + b.retry_max) b.report.error("%d eye runs", b.eye_starts);
  int slots_after = b.slots;
  b.run(4 * kInterval);
  if (b.slots != slots_after) b.report.error("a fallen-back lane was retrained again");

  // clearing LANE_FALLBACK lets the faulty lane retrain, and a good eye ends it
  b.rd_eye_bad[lane] = false;
  b.center_bad[lane] = false;
  b.lane_fallback = 0;
  if (!b.run_until([&] { return b.retrain_oks > 0; }, 40 * kInterval))
    b.report.error("no retrain after LANE_FALLBACK was cleared");
  expect_tracked_at_end(b);
  return b.report.errors;
}

// A second lane found faulty during a retrain is flagged within two windows
// and retrained after the first.
int test_second_fault(uint64_t seed) {
  Bench b;
  std::mt19937_64 rng(seed);
  b.reset();
  int first = static_cast<int>(rng() % kLanes);
  int second = (first + 1 + static_cast<int>(rng() % (kLanes - 1))) % kLanes;
  b.run(kInterval + 50);
  fault_lane(b, first);
  b.run(3 * kInterval);
  int from = b.win_count + 1;
  b.center_bad[second] = true;
  if (!b.run_until([&] { return b.fault_window[second] >= 0; }, 4 * kInterval))
    b.report.error("second fault not flagged");
  if (b.fault_window[second] > from + 1)
    b.report.error("second fault in window %d, expected by %d", b.fault_window[second], from + 1);
  if (b.dut->recov_lane != first) b.report.error("RECOV_LANE %d during the first retrain", b.dut->recov_lane);
  b.center_bad[second] = false;
  expect_two_retrains(b, first, second);
  expect_tracked_at_end(b);
  return b.report.errors;
}

// A read refresh that never passes is retried widened, and read DQS falls
// back after both write steps have passed.
int test_refresh_fallback(uint64_t seed) {
  Bench b;
  std::mt19937_64 rng(seed);
  b.sweep_points = 16 + 8 * static_cast<int>(rng() % 4);
  int lane = start_with_lane(b, rng);
  fault_lane(b, lane);
  b.refresh_bad[lane] = true;
  int bound = retrain_slots(b, lane);
  for (int attempt = 1; attempt <= b.retry_max; attempt++)
    bound += ceil_div(refresh_points(lane, false, attempt), kSlicePoints);
  if (!b.run_until([&] { return b.fallbacks > 0; }, (bound + 8) * kInterval))
    b.report.error("no FALLBACK");
  b.run(3 * kInterval);
  if (b.retries != b.retry_max) b.report.error("%d retries, expected %d", b.retries, b.retry_max);
  if (b.slots != bound) b.report.error("%d slots, expected exactly %d", b.slots, bound);
  if (b.narrow_starts != 2 + b.retry_max) b.report.error("%d narrow runs, expected %d", b.narrow_starts,
                                                         2 + b.retry_max);
  if (b.eye_starts != 4 + b.retry_max) b.report.error("%d eye runs", b.eye_starts);
  if (b.pi_fallback != (1 << rdqs_pi(lane)))
    b.report.error("PI_FALLBACK 0x%x, expected 0x%x", b.pi_fallback, 1 << rdqs_pi(lane));
  if (b.lane_fallback != (1 << lane)) b.report.error("LANE_FALLBACK 0x%x", b.lane_fallback);
  if (b.retrain_oks != 0) b.report.error("RETRAIN_OK on a failed refresh");
  if (b.saves[wdq_pi(lane)] != 2 || b.saves[rdqs_pi(lane)] != 1)
    b.report.error("saves: read DQS %d, write DQ %d, expected 1 and 2", b.saves[rdqs_pi(lane)],
                   b.saves[wdq_pi(lane)]);
  if (b.dut->rc_track_lanes & (1 << lane)) b.report.error("fallen-back lane tracked");
  return b.report.errors;
}

// A read refresh whose eye reaches its first point is retried with twice
// the margin, and the retry that finds both edges ends the retrain.
int test_refresh_unbracketed(uint64_t seed) {
  Bench b;
  std::mt19937_64 rng(seed);
  b.sweep_points = 16;
  int lane = start_with_lane(b, rng);
  fault_lane(b, lane);
  b.refresh_open_ends = 1;
  int expect_slots = retrain_slots(b, lane) + ceil_div(refresh_points(lane, false, 1), kSlicePoints);
  int slots_before = b.slots;
  if (!b.run_until([&] { return b.retrain_oks > 0; }, (expect_slots + 6) * kInterval))
    b.report.error("no RETRAIN_OK");
  b.run(20);
  if (b.slots - slots_before != expect_slots)
    b.report.error("retrain took %d slots, expected %d", b.slots - slots_before, expect_slots);
  if (b.retries != 1 || b.fallbacks != 0) b.report.error("RETRY %d FALLBACK %d", b.retries, b.fallbacks);
  if (b.narrow_starts != 3) b.report.error("%d narrow runs, expected 3", b.narrow_starts);
  if (b.saves[rdqs_pi(lane)] != 2) b.report.error("read DQS saved %d times", b.saves[rdqs_pi(lane)]);
  if (b.dut->lane_faulty != 0) b.report.error("FAULTY 0x%x after the retrain", b.dut->lane_faulty);
  return b.report.errors;
}

// A passing retrain starts the row of its lane again: the lane fails its
// checks while it sits on sweep points, and one failed check after the
// retrain is not a fault.
int test_row_after_retrain(uint64_t seed) {
  Bench b;
  std::mt19937_64 rng(seed);
  b.sweep_points = 16;
  b.retrain_center_bad = true;
  int lane = start_with_lane(b, rng);
  fault_lane(b, lane);
  if (!b.run_until([&] { return b.retrain_oks > 0; }, (retrain_slots(b, lane) + 6) * kInterval))
    b.report.error("no RETRAIN_OK");
  b.center_bad[lane] = true;
  int window = b.win_count;
  b.run_until([&] { return b.win_count > window + 1; }, 3 * kInterval);
  b.center_bad[lane] = false;
  b.run(3 * kInterval);
  if (b.lane_faults != 1) b.report.error("%d LANE_FAULT events, expected 1", b.lane_faults);
  if (b.dut->lane_faulty != 0) b.report.error("FAULTY 0x%x after one failed check", b.dut->lane_faulty);
  if (b.dut->rc_track_lanes != 0xF) b.report.error("tracked 0x%x at the end", b.dut->rc_track_lanes);
  return b.report.errors;
}

// A tracking step that fails in every window is widened, then falls back
// with a walk of read DQS and write DQ in one slot.
int test_tracking_fallback(uint64_t seed) {
  Bench b;
  std::mt19937_64 rng(seed);
  int lane = start_with_lane(b, rng);
  b.trk_fail_lane = lane;
  bool widened = false;
  for (int w = 0; w < b.retry_max + 3 && b.fallbacks == 0; w++) {
    b.run(kInterval);
    if (b.dut->rc_wide_lanes == (1 << lane)) widened = true;
    if (b.dut->rc_wide_lanes & ~(1 << lane)) b.report.error("wide lanes 0x%x", b.dut->rc_wide_lanes);
  }
  b.run(2 * kInterval);
  if (!widened) b.report.error("lane %d never widened", lane);
  if (b.retries != b.retry_max) b.report.error("%d retries, expected %d", b.retries, b.retry_max);
  if (b.fallbacks != 1) b.report.error("%d fallbacks", b.fallbacks);
  int want = (1 << rdqs_pi(lane)) | (1 << wdq_pi(lane));
  if (b.pi_fallback != want) b.report.error("PI_FALLBACK 0x%x, expected 0x%x", b.pi_fallback, want);
  if (b.slots != 1) b.report.error("%d slots for the walk", b.slots);
  if (b.eye_starts != 0) b.report.error("eye run on a tracking fallback");
  if (b.dut->rc_track_lanes & (1 << lane)) b.report.error("fallen-back lane tracked");
  return b.report.errors;
}

// A dropped window during a slot fails the attempt with no slot_done; an
// eye watchdog expiry aborts the slice and fails the attempt too.
int test_drop_and_expiry(uint64_t seed) {
  Bench b;
  std::mt19937_64 rng(seed);
  int lane = start_with_lane(b, rng);
  fault_lane_until_slots(b, lane, 0, 6);
  b.drop_next_slot = true;
  b.run(2 * kInterval + kSlotAt + kSliceCycles);
  if (b.retries != 1) b.report.error("%d retries after a dropped slot", b.retries);
  if (b.eye_aborts != 1) b.report.error("%d aborts after a dropped slot", b.eye_aborts);
  if (b.slot_drops != 1 || b.slot_done_count + b.slot_drops + (b.slot_active ? 1 : 0) != b.slots)
    b.report.error("%d slots, %d handed back, %d dropped", b.slots, b.slot_done_count, b.slot_drops);
  // the slot after the dropped one walks the lane back and runs no slice
  size_t drop_at = 0;
  while (drop_at < b.slot_log.size() && !b.slot_log[drop_at].dropped) drop_at++;
  if (drop_at + 2 >= b.slot_log.size()) {
    b.report.error("no two slots after the dropped one");
  } else {
    if (std::getenv("RECOV_TB_DEBUG"))
      for (size_t i = 0; i < b.slot_log.size(); i++)
        std::printf("slot %zu: eye %d moves %d dropped %d\n", i, b.slot_log[i].eye_runs,
                    b.slot_log[i].moves, int(b.slot_log[i].dropped));
    const Bench::SlotRecord &park = b.slot_log[drop_at + 1];
    const Bench::SlotRecord &retry = b.slot_log[drop_at + 2];
    if (park.eye_runs != 0 || park.moves != kPisPerLane)
      b.report.error("slot after the drop: %d eye runs, %d moves, expected 0 and %d", park.eye_runs,
                     park.moves, kPisPerLane);
    if (retry.eye_runs != 1 || retry.moves != 0)
      b.report.error("retry slot: %d eye runs, %d moves, expected 1 and 0", retry.eye_runs,
                     retry.moves);
  }

  b.stall_next_slice = true;
  b.run_until([&] { return b.eye_stalled && b.eye_running; }, 4 * kInterval);
  b.step(true, false);
  b.run(kInterval);
  if (b.retries != 2) b.report.error("%d retries after an eye expiry", b.retries);
  if (b.eye_aborts != 2) b.report.error("%d aborts after an eye expiry", b.eye_aborts);
  b.run_until([&] { return b.retrain_oks > 0; }, 60 * kInterval);
  if (b.retrain_oks != 1) b.report.error("no RETRAIN_OK after the retries");

  // window watchdog
  b.run_until([&] { return b.win_phase == 2; }, 2 * kInterval);
  b.step(false, true);
  b.run(kInterval / 2);
  if (b.trk_aborts != 1) b.report.error("%d tracker aborts after a window expiry", b.trk_aborts);
  return b.report.errors;
}

// Drops that meet the ends of a slot. A slot offered in the cycle of the
// drop pulse is not taken. A drop with the pause of a slice, or in the
// cycle in which the supervisor judges it, fails the attempt and aborts the
// paused run, the next slot only walks the lane and the retry starts in the
// slot after it. A drop as the slot is handed back keeps the slice, and the
// next slot resumes it. No slot is handed back after its window dropped.
int test_drop_races(uint64_t seed) {
  Bench b;
  std::mt19937_64 rng(seed);
  int lane = start_with_lane(b, rng);
  fault_lane_until_slots(b, lane, 1, 8);

  // slot and drop in the same cycle
  b.drop_with_slot = true;
  if (!run_to_drop(b, 2)) b.report.error("no slot offered with a drop");
  int runs = b.eye_starts + b.eye_resumes;
  int moves = b.moves_taken;
  int retries = b.retries;
  b.run(kInterval / 2);
  if (b.eye_starts + b.eye_resumes != runs || b.moves_taken != moves || b.retries != retries)
    b.report.error("slot taken with the drop: %d eye runs, %d moves, %d retries", b.eye_starts + b.eye_resumes - runs,
                   b.moves_taken - moves, b.retries - retries);

  for (int delay = 0; delay <= 2; delay++) {
    retries = b.retries;
    int starts = b.eye_starts;
    b.drop_after_pause = delay;
    if (!run_to_drop(b, 6)) {
      b.report.error("no pause to drop at, delay %d", delay);
      continue;
    }
    size_t dropped;
    if (!run_two_slots(b, dropped)) {
      b.report.error("no two slots after the drop at delay %d", delay);
      continue;
    }
    const Bench::SlotRecord &next = b.slot_log[dropped + 1];
    const Bench::SlotRecord &after = b.slot_log[dropped + 2];
    if (delay < 2) {
      if (b.retries != retries + 1) b.report.error("delay %d: %d retries, expected 1", delay, b.retries - retries);
      expect_walk_slot(b, next, delay);
      if (after.eye_runs != 1 || b.eye_starts != starts + 1)
        b.report.error("delay %d: retry slot has %d eye runs, %d starts", delay, after.eye_runs,
                       b.eye_starts - starts);
    } else {
      if (b.retries != retries) b.report.error("delay %d: %d retries, expected 0", delay, b.retries - retries);
      if (next.eye_runs != 1 || next.moves != 0 || b.eye_starts != starts)
        b.report.error("delay %d: slot after the drop has %d eye runs, %d moves, %d starts, expected a resume",
                       delay, next.eye_runs, next.moves, b.eye_starts - starts);
    }
  }

  b.run_until([&] { return b.retrain_oks > 0; }, 80 * kInterval);
  if (b.retrain_oks != 1) b.report.error("no RETRAIN_OK after the drops");
  if (b.late_slot_dones != 0) b.report.error("%d slots handed back after their window dropped", b.late_slot_dones);
  return b.report.errors;
}

// Drops at the end of a failed run, with the restore window granted at the
// edge after the drop edge. From one cycle before the walk to the last-good
// codes starts to one cycle after, the cut walk hands over no move in the
// restore window, the next slot walks the lane and the one after runs the
// retry.
int test_drop_at_walk(uint64_t seed) {
  Bench b;
  std::mt19937_64 rng(seed);
  b.sweep_points = kSlicePoints;
  int lane = start_with_lane(b, rng);
  b.rd_eye_bad[lane] = true;
  fault_lane_until_slots(b, lane, 0, 6);

  for (int delay = 1; delay <= 3; delay++) {
    int retries = b.retries;
    int restores = b.restores;
    b.drop_at_done = true;
    b.drop_after_pause = delay;
    b.restore_next = true;
    bool dropped_run = run_to_drop(b, 40);
    b.drop_at_done = false;
    if (!dropped_run) {
      b.report.error("no end of a run to drop at, delay %d", delay);
      break;
    }
    size_t dropped;
    bool two_slots = run_two_slots(b, dropped);
    if (b.restores != restores + 1) b.report.error("delay %d: no restore window", delay);
    if (b.unslotted_moves != 0)
      b.report.error("delay %d: %d supervisor moves taken with no slot", delay, b.unslotted_moves);
    if (b.retries != retries + 1) b.report.error("delay %d: %d retries, expected 1", delay, b.retries - retries);
    if (!two_slots) {
      b.report.error("no two slots after the drop at delay %d", delay);
      break;
    }
    const Bench::SlotRecord &next = b.slot_log[dropped + 1];
    const Bench::SlotRecord &after = b.slot_log[dropped + 2];
    expect_walk_slot(b, next, delay);
    if (after.eye_runs != 1)
      b.report.error("delay %d: retry slot has %d eye runs, expected 1", delay, after.eye_runs);
    b.unslotted_moves = 0;
  }
  if (b.late_slot_dones != 0) b.report.error("%d slots handed back after their window dropped", b.late_slot_dones);
  return b.report.errors;
}

// A boot with the pause of a slice, in the cycle in which the supervisor
// judges it, or as the slot is handed back leaves no run open or paused.
int test_boot_at_pause(uint64_t seed) {
  Bench b;
  std::mt19937_64 rng(seed);
  b.reset();
  b.run(kInterval + 50);
  for (int delay = 0; delay <= 2; delay++) {
    int lane = static_cast<int>(rng() % kLanes);
    request_retrain(b, 1 << lane);
    int slots = b.slots;
    b.run_until([&] { return b.slots > slots + 1; }, 4 * kInterval);
    b.drop_after_pause = delay;
    b.boot_at_pause = true;
    if (!b.run_until([&] { return !b.dut->init_done; }, 4 * kInterval)) {
      b.report.error("no pause to boot at, delay %d", delay);
      break;
    }
    b.run(kInterval / 2);
    if (b.eye_running || b.eye_paused)
      b.report.error("delay %d: eye run %s after the boot", delay, b.eye_paused ? "paused" : "running");
    if (b.dut->mission_idle != 1) b.report.error("delay %d: mission not idle after the boot", delay);
    b.dut->init_done = 1;
    b.run(kInterval);
  }
  if (b.fallbacks != 0 || b.retries != 0) b.report.error("FALLBACK %d RETRY %d on boots", b.fallbacks, b.retries);
  return b.report.errors;
}

// A boot cancels a retrain, the queue empties and no walk or fallback follows.
int test_boot_cancel(uint64_t seed) {
  Bench b;
  std::mt19937_64 rng(seed);
  int lane = start_with_lane(b, rng);
  b.dut->ctrl_retrain = 0;
  // software retrain of two lanes
  int lanes = (1 << lane) | (1 << ((lane + 2) % kLanes));
  request_retrain(b, lanes);
  if ((b.dut->rc_track_lanes & lanes) != 0) b.report.error("queued lanes still tracked");
  b.run_until([&] { return b.eye_resumes > 0 && b.eye_running; }, 8 * kInterval);
  b.dut->init_done = 0;
  b.dut->bs_boot_start = 1;
  b.tick();
  b.dut->bs_boot_start = 0;
  b.run(2 * kInterval);
  if (b.eye_aborts != 1) b.report.error("%d aborts on a boot", b.eye_aborts);
  if (b.fallbacks != 0 || b.retries != 0) b.report.error("FALLBACK %d RETRY %d on a boot", b.fallbacks, b.retries);
  if (b.dut->mission_idle != 1) b.report.error("mission not idle after a boot");
  if (b.dut->rc_track_lanes != 0) b.report.error("lanes tracked with init_done low");
  b.dut->init_done = 1;
  b.run(3 * kInterval);
  if (b.slot_cancels != 1 || b.slots != b.slot_done_count + b.slot_cancels)
    b.report.error("slots %d, handed back %d, ended by the boot %d", b.slots, b.slot_done_count,
                   b.slot_cancels);
  if (b.dut->rc_track_lanes != 0xF) b.report.error("tracked 0x%x after the boot", b.dut->rc_track_lanes);
  return b.report.errors;
}

// Lanes queued by CTRL.RETRAIN are not watched while they wait, so failed
// center checks of a waiting lane raise no LANE_FAULT. Its row starts
// again once its checks pass.
int test_queued_not_watched(uint64_t seed) {
  Bench b;
  std::mt19937_64 rng(seed);
  b.reset();
  int first = static_cast<int>(rng() % (kLanes - 1));
  int waiting = first + 1 + static_cast<int>(rng() % (kLanes - 1 - first));
  b.run(kInterval + 50);
  request_retrain(b, (1 << first) | (1 << waiting));
  if (!b.run_until([&] { return b.slots > 0; }, 4 * kInterval)) b.report.error("no slot for the retrain");
  if (b.dut->recov_lane != first) b.report.error("RECOV_LANE %d, expected %d", b.dut->recov_lane, first);

  b.center_bad[waiting] = true;
  b.run(4 * kInterval);
  if (b.retrain_oks != 0) b.report.error("the first retrain ended within four windows");
  if (b.dut->rc_track_lanes >> waiting & 1) b.report.error("queued lane %d tracked", waiting);
  if (b.lane_faults != 0 || (b.dut->lane_faulty >> waiting & 1))
    b.report.error("LANE_FAULT %d, FAULTY 0x%x for queued lane %d", b.lane_faults, b.dut->lane_faulty,
                   waiting);

  b.center_bad[waiting] = false;
  expect_two_retrains(b, first, waiting);
  if (b.lane_faults != 0) b.report.error("%d LANE_FAULT events", b.lane_faults);
  expect_tracked_at_end(b);
  return b.report.errors;
}

// RECOV_STATUS.ATTEMPT shows the attempt of the retrain step in progress and
// after it ends that of the last one, from the hand-over of the boot's value
// on. A step starts with its first slice, and a retry shows from its RETRY.
// Tracking retries and walks and the tone check of a recalibration leave it
// alone. The expected value follows those events, with two cycles allowed for
// it to change.
int test_attempt_shown(uint64_t seed) {
  Bench b;
  std::mt19937_64 rng(seed);
  b.sweep_points = 16;
  b.reset();
  int lanes[kLanes] = {0, 1, 2, 3};
  std::shuffle(lanes, lanes + kLanes, rng);
  int refreshed = lanes[0];  // read eye and read refresh each pass on their retry
  int failing = lanes[1];    // write eye fails in every attempt
  int tracked = lanes[2];    // tracking step fails in every window

  int want = 0;
  uint64_t changed = 0;
  int mismatches = 0;
  auto expect_now = [&](const char *where) {
    if (b.dut->recov_attempt == want || b.cycle - changed <= 2) return;
    if (mismatches++ < 5) b.report.error("ATTEMPT %d, expected %d (%s)", b.dut->recov_attempt, want, where);
  };
  auto set_want = [&](int value) {
    if (value != want) changed = b.cycle;
    want = value;
  };
  // one cycle of the bench, with the events of the edge just taken
  auto watch = [&](const char *where) {
    b.step();
    if (b.dut->eye_start && !b.dut->eye_wide) set_want(0);
    if (b.dut->ev_retry && b.dut->lane_retraining != 0) set_want(want + 1);
    expect_now(where);
  };
  auto watch_until = [&](const std::function<bool()> &done, int limit, const char *where) {
    for (int i = 0; i < limit && !done(); i++) watch(where);
    return done();
  };

  // the boot's last step passed at attempt 2
  b.dut->init_done = 0;
  b.dut->bs_mission = 0;
  b.dut->bs_attempt = 2;
  for (int i = 0; i < 20; i++) b.tick();
  set_want(2);
  expect_now("boot");
  b.dut->init_done = 1;
  b.dut->bs_mission = 1;
  b.tick();
  for (int i = 0; i < 3 * kInterval; i++) watch("mission, before any retrain");

  // read eye: attempt 0 fails, the retry passes; read refresh likewise
  b.center_bad[refreshed] = true;
  b.rd_eye_bad[refreshed] = true;
  b.refresh_open_ends = 1;
  if (!watch_until([&] { return b.eye_starts > 0; }, 6 * kInterval, "waiting for the first slice"))
    b.report.error("retrain of lane %d never started", refreshed);
  b.center_bad[refreshed] = false;
  if (!watch_until([&] { return b.retries > 0; }, 6 * kInterval, "read eye, attempt 0"))
    b.report.error("read eye not retried");
  b.rd_eye_bad[refreshed] = false;
  if (!watch_until([&] { return b.retrain_oks > 0; }, 80 * kInterval, "retrain"))
    b.report.error("no RETRAIN_OK");
  if (b.retries != 2) b.report.error("%d retries in the retrain, expected 2", b.retries);
  for (int i = 0; i < 3 * kInterval; i++) watch("after RETRAIN_OK");
  if (b.dut->recov_attempt != 1) b.report.error("ATTEMPT %d after RETRAIN_OK, expected 1", b.dut->recov_attempt);

  // write eye fails in every attempt and falls back
  b.center_bad[failing] = true;
  b.wr_eye_bad[failing] = true;
  if (!watch_until([&] { return b.fallbacks > 0; }, 120 * kInterval, "failing retrain"))
    b.report.error("no FALLBACK");
  b.center_bad[failing] = false;
  for (int i = 0; i < 2 * kInterval; i++) watch("after FALLBACK");
  if (b.dut->recov_attempt != b.retry_max)
    b.report.error("ATTEMPT %d after FALLBACK, expected %d", b.dut->recov_attempt, b.retry_max);

  // tracking retries and a tracking fallback walk
  int retries_before = b.retries;
  b.trk_fail_lane = tracked;
  if (!watch_until([&] { return b.fallbacks > 1; }, (b.retry_max + 4) * kInterval, "tracking fallback"))
    b.report.error("no tracking fallback");
  b.trk_fail_lane = -1;
  for (int i = 0; i < 2 * kInterval; i++) watch("after the tracking walk");
  if (b.retries != retries_before + b.retry_max)
    b.report.error("%d tracking retries, expected %d", b.retries - retries_before, b.retry_max);

  // a recalibration whose tone check retried passes: the mission's value
  // stays until the sweep of CAL starts at attempt 0
  b.dut->bs_attempt = 1;
  b.dut->init_done = 0;
  b.dut->bs_boot_start = 1;
  b.tick();
  b.dut->bs_boot_start = 0;
  for (int i = 0; i < 50; i++) {
    b.tick();
    expect_now("recalibration before the sweep");
  }
  b.dut->bs_attempt = 0;
  b.dut->bs_mission = 0;
  b.tick();
  set_want(0);
  changed = 0;
  expect_now("sweep of CAL");
  return b.report.errors;
}

struct TestCase {
  const char *name;
  int (*run)(uint64_t);
};

const TestCase kTests[] = {
    {"detect_retrain", test_detect_retrain},   {"retrain_fallback", test_retrain_fallback},
    {"second_fault", test_second_fault},       {"tracking_fallback", test_tracking_fallback},
    {"drop_and_expiry", test_drop_and_expiry}, {"boot_cancel", test_boot_cancel},
    {"queued_not_watched", test_queued_not_watched}, {"refresh_fallback", test_refresh_fallback},
    {"row_after_retrain", test_row_after_retrain}, {"refresh_unbracketed", test_refresh_unbracketed},
    {"attempt_shown", test_attempt_shown},
    {"drop_races", test_drop_races},         {"boot_at_pause", test_boot_at_pause},
    {"drop_at_walk", test_drop_at_walk},
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  return run_unit_cases(argc, argv, kTests);
}
