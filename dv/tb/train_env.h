#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "../models/ctrl_model.h"
#include "../models/dram_model.h"
#include "../models/monitors.h"
#include "../models/pi_model.h"
#include "../ref/train_ref.h"
#include "bench.h"

// SETTINGS
const double kToneMhz = 77.3;
const double kLowToneMhz = 42.0;     // short count above the reset band
const unsigned kSampleLog2 = 6;
// The long check at 64 samples widens its limit by q*q*2^14, which rejects
// every tone past q = 24, so the long check stops at 16 orders.
const unsigned kQmaxLong = 16;
const uint64_t kTrainLimit = 300000;  // WL start to WREYE end, cycles
const uint64_t kBootTimeout = 3000000;

BenchConfig bench_config(uint64_t seed);

struct BootFigures {
  bool done = false;
  uint64_t train_cycles = 0;
  uint64_t cal_tone_cycles = 0;
  uint64_t done_cycle = 0;  // STATUS first read DONE
};

// BENCH WITH THE TRAINING MODELS
class TrainEnv {
 public:
  TrainEnv(uint64_t seed, const CtrlConfig &ctrl_config)
      : bench(bench_config(seed)),
        bank(bench, seed * 3 + 1),
        monitor(bench),
        dram(bench, bank, seed * 5 + 2),
        ctrl(bench, dram, ctrl_config, seed * 7 + 3) {
    for (int pi = 0; pi < PiBank::kPiNum; pi++) bank.make_ideal(pi);
    // The noise band of the boot checks assumes sharp eye edges.
    dram.edge_jitter = 0.0;
    bench.add_agent(&bank);
    bench.add_agent(&monitor);
    bench.add_agent(&dram);
    bench.add_agent(&ctrl);
    pmr_set_watchdog(12000000);
  }

  Bench bench;
  PiBank bank;
  PiMonitor monitor;
  DramModel dram;
  CtrlModel ctrl;
  train_ref::TrainConfig cfg;
  std::vector<train_ref::Table> tables;
  bool enforce_time = true;
  unsigned qmax_long = kQmaxLong;
  unsigned sample_log2 = kSampleLog2;
  unsigned retry_span = 4;  // RETRY_CFG.SPAN, which training does not use
  bool states_seen = true;  // wait_done must see WL and the end of WREYE
  unsigned ideal_skip = 0;  // lanes left out of the noise-free comparison
  train_ref::LaneResult seen[dram::kLanes];  // results of the last boot
  std::vector<std::string> messages;
  std::function<void(uint32_t)> on_state;  // called with every STATUS.STATE

  void fail(const char *fmt, ...);
  int finish();

  void configure();
  void start_boot();
  BootFigures wait_done();
  void read_tables();
  void check(const BootFigures &figures);
  void power_on_and_boot();

 private:
  void compare(int lane, const train_ref::LaneResult &got,
               const train_ref::LaneResult &want, bool exact);
};

CtrlConfig default_ctrl();

// FAILURE PATH CHECKS
struct CodeSnapshot {
  uint32_t code = 0;
  uint32_t work = 0;
  int taken = -1;  // raw code the interpolator model holds
};

CodeSnapshot snapshot(TrainEnv &env, int pi);
// An interpolator parked on an index holds it as working and last-good
// index, on the table's raw code, and the interpolator has taken that code.
void check_parked(TrainEnv &env, const char *when, int pi,
                  const CodeSnapshot &s, int index);
void clear_lane_fail(TrainEnv &env);
// LANE_FAIL against the DQ bits that the DRAM model returned wrong
void check_lane_fail(TrainEnv &env);
// result fields of a failed stage read 0
void check_failed_fields(TrainEnv &env);
void expect_sticky(TrainEnv &env, uint32_t bit, const char *name);
void random_starts(TrainEnv &env);
void clear_faults(TrainEnv &env);
