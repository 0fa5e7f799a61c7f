#pragma once

#include <cstdint>
#include <memory>
#include <random>

#include "../../sw/pmr_regs.h"
#include "bench.h"
#include "cal_ref.h"
#include "monitors.h"
#include "pi_model.h"

// What a test expects of a boot beyond the reference rules
struct BootExpect {
  bool tone_lost = false;       // the test took the tone away during the boot
  uint32_t skip_start = 0;      // interpolators whose start move may fail
  uint32_t skip_entries = 0;    // interpolators whose entries are not read
  bool check_counts = true;     // compare sweep counts with the model
  bool check_frequency = true;  // compare window counts with the ideal
};

// What the reference decided about a boot
struct BootOutcome {
  bool calibrated = false;      // the sweep ran and its results arrived
  bool short_ok = false;
  bool long_ok = false;
  uint32_t short_count = 0;
  uint32_t long_count = 0;
  uint32_t valid = 0;           // as read
  calref::Table table[calref::kPiNum];
  uint64_t cal_tone_cycles = 0; // CTRL.BOOT write to the end of FINE
};

class CalEnv {
 public:
  CalEnv(const BenchConfig &config, uint64_t model_seed);

  Bench bench;
  PiBank bank;
  PiMonitor monitor;
  CalProbe probe;
  calref::Config ref;
  int start_index[calref::kPiNum];

  // writes the calibration registers from ref and SETTLE
  void configure(int settle = PMR_SETTLE_RESET);
  void write_start_codes();
  void start_boot(uint32_t ctrl_enables = 0);
  uint32_t state();
  // runs until STATUS shows DONE; records the end of FINE
  bool wait_done(uint64_t max_clk_cycles);
  // runs until STATUS shows the given state; false on timeout
  bool wait_state(uint32_t boot_state, uint64_t max_clk_cycles);

  // compares everything observable after a boot with the reference
  void check_boot(const BootExpect &expect, BootOutcome &outcome);
  void check_verdicts(const BootExpect &expect, BootOutcome &outcome,
                      uint32_t status, uint32_t sticky);
  void check_starts(const BootExpect &expect, const BootOutcome &outcome);
  // true phase in steps of table candidate c (0 to 128)
  double true_phase(int pi, int candidate) const;
  // worst distance in steps between measured and true phase of a table
  double measure_error(int pi, const calref::Table &table) const;

  uint64_t boot_tone_start = 0;
  uint64_t cal_end_tone = 0;
  bool cal_end_seen = false;
  bool trace = false;           // STATUS changes printed, from PMR_TRACE
  uint32_t last_status = ~0u;
};

// a tone in MHz whose ideal window counts, give or take two, pass the band
// and both ratio checks of cfg
double pick_tone(const calref::Config &cfg, double clk_mhz,
                 std::mt19937_64 &rng);
// random INL up to inl_steps and a random offset on every interpolator
void random_models(PiBank &bank, double inl_steps, std::mt19937_64 &rng);

// flips one bit of a word of the table SRAM model; false when the model's
// memory cannot be found
bool sram_flip(Bench &bench, int word, int bit);
