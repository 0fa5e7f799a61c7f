#pragma once

#include <cmath>
#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <vector>

#include "../../sw/pmr_regs.h"
#include "bench.h"
#include "cal_ref.h"
#include "monitors.h"
#include "pi_model.h"

// TRAINING COMMAND PORT
struct PortTake {
  uint64_t edge = 0;
  uint8_t cmd = 0;
};

// Commands taken from a reset or a rise of init_done to the next rise
struct BootStream {
  uint64_t rise = 0;      // edge at which init_done rose
  bool mpr_owed = true;   // MPR mode may be open at the start
  bool wl_owed = true;    // leveling mode may be open at the start
  std::vector<PortTake> taken;
};

// Controller side of the training port. It grants a request 0 to max_delay
// cycles after it is seen while init_done is low, and never with init_done
// high, because the bench grants no maintenance window. The modes that may
// be open count as open after a reset of rst_n or por_n and otherwise follow
// the commands taken.
class CalPort : public Agent {
 public:
  CalPort(uint64_t seed, bool drive);

  bool drive;               // cleared where another controller model grants
  unsigned max_delay = 3;
  bool mpr_owed = true;
  bool wl_owed = true;
  BootStream current;
  std::vector<BootStream> streams;  // one per rise of init_done

  void clk_before_edge(Bench &bench) override;
  void clk_after_edge(Bench &bench) override;

 private:
  std::mt19937_64 rng;
  bool req_seen = false;
  uint8_t cmd_seen = 0;
  unsigned waited = 0;
  unsigned delay = 0;
  bool init_seen = false;

  void restart();
};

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
  // grant_port is cleared by a bench that adds its own controller model
  CalEnv(const BenchConfig &config, uint64_t model_seed,
         bool grant_port = true);

  Bench bench;
  PiBank bank;
  PiMonitor monitor;
  CalProbe probe;
  CalPort port;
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
  // checks the commands of every boot that has raised init_done since the
  // last call; wait_done calls it on DONE
  void check_finish();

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
  size_t streams_checked = 0;
};

// a tone in MHz, from low_mhz to high_mhz, whose ideal window counts, give
// or take two, pass the band and both ratio checks of cfg
double pick_tone(const calref::Config &cfg, double clk_mhz,
                 std::mt19937_64 &rng, double low_mhz = 72.0,
                 double high_mhz = 82.0);
// random INL up to inl_steps and a random offset on every interpolator
void random_models(PiBank &bank, double inl_steps, std::mt19937_64 &rng);

// flips one bit of a word of the table SRAM model; false when the model's
// memory cannot be found
bool sram_flip(Bench &bench, int word, int bit);

// clk cycles in a short window of the bench's tone
inline double short_ideal(const Bench &b) {
  return std::ldexp(b.cfg.clk_mhz / b.cfg.tone_mhz, calref::kShortLog2);
}
