#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "../models/ctrl_model.h"
#include "../models/drift.h"
#include "../models/dram_model.h"
#include "../models/monitors.h"
#include "../models/pi_model.h"
#include "../ref/cal_ref.h"
#include "../ref/track_ref.h"
#include "../ref/train_ref.h"
#include "bench.h"

// DRIFT BUDGET
// Allowance in steps above the half-gap floor, term by term as the design
// note, section Drift tracking, gives it at reset settings. The uneven term
// is the note's figure for raw gaps of up to three steps, so the bound is
// the upper total of the note.
struct DriftBudget {
  double hysteresis = 0.03;
  double lag_read = 0.1;
  double lag_write = 0.25;
  double delay = 0.05;
  double persistence = 0.0;  // 0.05 (K - 1)
  double noise_read = 0.31;
  double noise_write = 0.50;
  double uneven = 0.3;
  double total(bool read) const {
    return hysteresis + (read ? lag_read + noise_read : lag_write + noise_write) +
           delay + persistence + uneven;
  }
  // the terms that follow the settings
  void follow(const track_ref::Settings &settings) {
    hysteresis = 0.03 * settings.hyst / 32.0;
    persistence = 0.05 * (settings.persist_used() - 1);
  }
};

// longest preparation of a tracking window after the fall of maint_req
const uint64_t kPrepareCycles = 420;

// table that the calibration reference builds from noise-free counts
calref::Table noise_free_table(const PiBank &bank, int pi, int log2n);
train_ref::Table to_train_table(const calref::Table &table);

// Random models whose tables pass their checks at 2^log2n samples. With an
// invalid table the tracker works in raw codes and the floor does not
// apply, so a failing model is drawn again. Returns the redraws.
int draw_models(PiBank &bank, double inl_steps, bool near_ideal, int log2n,
                std::mt19937_64 &rng);

// Worst distance of one interpolator from its eye center along a run
struct DriftRecord {
  double worst = 0.0;
  uint64_t cycle = 0;
  double floor = 0.0;
  void take(double distance, uint64_t at);
};

// Records every window, from the rise of maint_req or an early drop to the
// next fall or early drop, with the code changes inside it, as the ports
// show them.
class WindowWatch : public Agent {
 public:
  explicit WindowWatch(Bench &bench);

  std::vector<track_ref::WindowLog> done;  // closed, not yet taken
  uint64_t grants = 0;   // windows granted since init_done rose
  uint64_t ends = 0;     // windows ended by a fall or an early drop, the same
  unsigned longest = 0;  // cycles with maint_req and maint_ack both high
  bool open() const { return is_open; }
  const track_ref::WindowLog &current() const { return log; }
  void clear_counts();

  void clk_after_edge(Bench &bench) override;

 private:
  bool is_open = false;
  bool req_level = false;
  bool ack_level = false;
  bool init_level = false;
  unsigned both_high = 0;
  int codes[track_ref::kPiNum] = {};
  track_ref::WindowLog log;
};

// Share of the channel that maintenance takes from the cycle it is started:
// cycles with maint_req or maint_ack high, in which the controller keeps its
// own traffic away. Also keeps every rise of maint_req.
class ChannelWatch : public Agent {
 public:
  void start(uint64_t cycle);
  uint64_t cycles() const { return total; }
  uint64_t busy_cycles() const { return busy; }
  double share() const { return total ? double(busy) / double(total) : 0.0; }
  std::vector<uint64_t> rises;

  // rises that did not come exactly interval cycles after the one before,
  // as indices into rises
  std::vector<size_t> late_rises(unsigned interval) const;

  void clk_after_edge(Bench &bench) override;

 private:
  bool running = false;
  bool req_level = false;
  uint64_t from = 0;
  uint64_t total = 0;
  uint64_t busy = 0;
};

// Prints the share of the channel that maintenance took and fails every
// rise of maint_req that did not come one interval after the one before.
void report_channel(Bench &bench, const ChannelWatch &channel,
                    unsigned interval);

// Commands of the controller log up to the close of a window, with the
// bursts of its reads. Commands taken before the window opened are passed
// back in outside.
void collect_window(const CtrlModel &ctrl, size_t &cmd_cursor,
                    size_t &read_cursor, track_ref::WindowLog &log,
                    std::vector<const CmdRecord *> &outside);

struct MissionConfig {
  double tone_mhz = 77.3;  // 0 picks one that passes the tone checks
  int sample_log2 = 6;
  int qmax = 16;
  unsigned interval = 1000;
  unsigned settle = PMR_SETTLE_RESET;
  bool recover = true;
  track_ref::Settings settings;
  double app_rate = 0.02;
  double rd_width_min = 16, rd_width_max = 40;
  double wr_width_min = 16, wr_width_max = 40;
  uint64_t watchdog = 60000000;
};

class MissionEnv {
 public:
  MissionEnv(uint64_t seed, const MissionConfig &config);

  MissionConfig cfg;
  std::mt19937_64 rng;
  Bench bench;
  PiBank bank;
  PiMonitor monitor;
  StepMonitor steps;
  DramModel dram;
  CtrlModel ctrl;
  WindowWatch watch;
  CalProbe probe;  // sweep counts, each against the code the model holds
  calref::Config cal;
  train_ref::TrainConfig train;
  std::vector<train_ref::Table> tables;
  track_ref::Tracker ref;
  DriftBudget budget;

  // STICKY bits that the test expects, beyond BOOT_DONE and WIN_DROP
  uint32_t sticky_allowed = 0;
  // windows seen, tracking windows checked, register checks made
  unsigned windows = 0;
  unsigned register_checks = 0;
  unsigned register_skips = 0;
  uint64_t enabled_at = 0;  // first cycle with tracking enabled
  bool tracking = false;

  // called after the reference has checked each window
  std::function<void(const track_ref::WindowLog &)> on_window;

  // distances from the eye centers, read DQS and write DQ of each lane,
  // from the first window on and once the tracker has had settle_windows
  // windows to move off its trained codes
  bool measuring = false;
  unsigned settle_windows = 32;
  DriftRecord first[dram::kLanes][2];
  DriftRecord drift[dram::kLanes][2];

  void power_on();
  // writes the calibration, training and start registers
  void configure();
  // CTRL.BOOT, DONE, tables and trained codes read back and checked, and
  // the reference started on them
  bool boot();
  // the two halves of boot(), around the CTRL.BOOT write
  void begin_boot();
  bool await_boot();
  // TRK_INTERVAL and TRK_CFG with TRACK_EN, and drift paths from this cycle
  void start_tracking();
  // power_on, configure, boot and start_tracking; false when the boot failed
  bool boot_and_track();
  // every read eye drifts at rate steps per cycle for the given cycles, up on
  // odd lanes and down on even ones
  void drift_read_eyes(double rate, uint64_t cycles);
  // runs with every window checked as it closes; stops early when until()
  // turns true between windows
  void run(uint64_t cycles, const std::function<bool()> &until = nullptr);
  // runs until done() turns true and four intervals past it, so that the
  // windows after the last event are checked too
  void run_past(uint64_t cycles, const std::function<bool()> &done);
  // hands a lane to a retrain, or takes it back, for the reference and the
  // step monitor
  void follow(int lane, bool on);
  // a lane back from a retrain: its new results and working indices are
  // read back and the reference arms it in the next window
  void rejoin(int lane);
  // floors of the drift paths over the measured span
  void drift_floors(uint64_t from, uint64_t to);
  int finish();

  void fail(const char *fmt, ...);
  void fail_as(const char *kind, const char *fmt, ...);

 private:
  size_t cmd_cursor = 0;
  size_t read_cursor = 0;
  uint64_t last_close = 0;
  bool check_due = false;
  uint32_t sticky_seen = 0;
  bool table_fail = false;  // the calibration reference fails a table
  bool calibration_retried = false;
  std::map<std::string, unsigned> kinds;
  std::vector<std::string> messages;

  static BenchConfig bench_config(uint64_t seed, const MissionConfig &config);
  void read_tables();
  void check_boot();
  void collect(track_ref::WindowLog &log);
  void process(track_ref::WindowLog &log);
  void measure(const track_ref::WindowLog &log, bool at_open);
  unsigned plans_shown = 0;
  bool trace = false;
  void show_plan(const track_ref::WindowLog &log, const track_ref::Plan &p,
                 const int estimates[][track_ref::kEdgeNum]);
  void check_registers();
  void check_interval();
};
