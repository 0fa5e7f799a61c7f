#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "../tb/bench.h"
#include "drift.h"
#include "pi_model.h"

// DRAM CONSTANTS
namespace dram {
const int kLanes = 4;
const int kSteps = 128;
const uint64_t kPatMpr = 0xFF00FF00FF00FF00ull;
const uint64_t kPatterns[4] = {0xAA55AA5555AA55AAull, 0x0F0FF0F0C3C33C3Cull,
                               0xFE01FD02FB04F708ull, 0x01FE02FD04FB08F7ull};
const uint8_t kDqsExpect = 0x55;
const int kAppWords = 64;
const int kProbeWords = 16;  // probe words beside the training location

inline int pi_wdqs(int lane) { return 3 * lane; }
inline int pi_wdq(int lane) { return 3 * lane + 1; }
inline int pi_rdqs(int lane) { return 3 * lane + 2; }
const int kPiCkca = 12;

// phase in steps folded into [0, 128)
double wrap(double steps);
// signed distance a - b folded into [-64, 64)
double diff(double a, double b);

enum Mode { MODE_NONE, MODE_WL, MODE_MPR };
const char *mode_name(Mode mode);
// one draw of the eye-edge jitter per bit, per beat or per burst
enum Grain { GRAIN_BIT, GRAIN_BEAT, GRAIN_BURST };
}  // namespace dram

struct DramLane {
  double skew = 0.0;      // write DQS flight time against CK, steps
  double rd_center = 64;  // read eye on the read DQS phase, steps
  double rd_width = 24;
  double wr_width = 24;  // write eye, centred a quarter period after DQS

  // CENTER DRIFT of the read and the write eye, from the path origin on
  DriftPath rd_drift;
  DriftPath wr_drift;

  // FAULTS, -1 for none
  int feedback_stuck = -1;  // leveling feedback held at 0 or 1
  int dq_stuck_bit = -1;    // sampler bit held in every burst of the lane
  int dq_stuck_value = 0;
  bool rd_vanished = false;  // every bit of every read is random
  bool wr_vanished = false;  // every bit of every pattern write is random
};

struct Burst {
  uint64_t dq = 0;
  uint8_t dqs = 0;
};

// Snapshot of the strobe counts of one transfer, taken when the command is
// accepted, so that data sampled after a code move can be corrupted.
struct Transfer {
  int lane = 0;
  uint64_t strobes[PiBank::kPiNum] = {};
};

class DramModel : public Agent {
 public:
  DramModel(Bench &bench, PiBank &bank, uint64_t seed);

  DramLane lane[dram::kLanes];
  double wl_chatter = 0.6;   // half width of the feedback noise, steps
  double edge_jitter = 1.0;  // rms of the eye edges, steps
  dram::Grain grain = dram::GRAIN_BIT;
  // Set by the controller's commands and kept through rst_n and por_n,
  // because the DRAM has no reset from the block.
  dram::Mode mode = dram::MODE_NONE;
  // A failing burst carries random data, so each bit matches by chance,
  // instead of the pattern with one to three bits flipped.
  bool fail_random = false;

  // random lane skews and eye widths
  void randomize(double rd_width_min, double rd_width_max, double wr_width_min,
                 double wr_width_max);

  // NOISE-FREE DECISIONS, phases in steps
  // A stuck sampler bit fails every read of its lane, because every pattern
  // drives each DQ bit both ways over the burst.
  bool wl_level(int l, double wdqs_phase, double ck_phase) const;
  bool rd_inside(int l, double rdqs_phase) const;
  bool wr_inside(int l, double wdq_phase, double ck_phase) const;
  double ideal_wdqs(int l, double ck_phase) const;
  double wr_center(int l, double ck_phase) const;

  // EXACT EYE CENTERS at a clk cycle of the bench, drift included, on the
  // read DQS and the write DQ phase; the write eye with CK/CA where it is now
  double rd_center_at(int l, uint64_t cycle) const;
  double wr_center_at(int l, uint64_t cycle) const;
  // both drift paths of every lane start at cycle
  void start_drift(uint64_t cycle);
  // bits sampled outside an eye, each draw with its own edge jitter
  uint64_t eye_errors(double phase, double center, double width);

  // TRANSFERS
  Transfer begin(int l) const;
  Burst wl_burst(const Transfer &t);
  Burst mpr_burst(const Transfer &t);
  void pat_write(const Transfer &t, int select);
  Burst pat_read(const Transfer &t);
  // probe words, word j holding pattern j mod 4
  void prb_write(const Transfer &t, int word);
  Burst prb_read(const Transfer &t, int word);

  // DQ bits that differ from the expected pattern in the read bursts of a
  // lane since the last clear, as LANE_FAIL should show them
  uint8_t fail_bits(int l) const { return read_fail_bits[l]; }
  void clear_fail_bits();

  // APPLICATION REGION
  uint64_t stored(int l) const { return train_word[l]; }
  // a write that no mode allows lands on an undefined address
  void stray_write(int l, uint64_t data);
  // application traffic, which bypasses the eyes; in MPR mode a read
  // returns the MPR pattern, and in either mode a write is lost
  void app_write(int l, int word, uint64_t data);
  uint64_t app_read(int l, int word) const;
  uint64_t app_word(int l, int word) const { return app[l][word]; }
  // no word of the region changed except by application writes
  bool app_intact() const;

  // MODE AT THE PORTS
  // The DRAM is handed to traffic when init_done rises and when maint_req
  // falls with init_done high, and must then be in neither mode. The fall of
  // maint_req that follows the fall of init_done is exempt, and an early drop
  // leaves maint_req high. Only the first reports of each kind are printed.
  unsigned rise_errors = 0;  // init_done rose with a mode open
  unsigned fall_errors = 0;  // maint_req fell with a mode open
  void clk_after_edge(Bench &bench) override;

 private:
  Bench &bench;
  PiBank &bank;
  std::mt19937_64 rng;
  std::normal_distribution<double> gauss{0.0, 1.0};
  uint64_t train_word[dram::kLanes];
  uint64_t probe_word[dram::kLanes][dram::kProbeWords];
  int train_select[dram::kLanes];
  uint8_t read_fail_bits[dram::kLanes];
  std::vector<uint64_t> app[dram::kLanes];
  std::vector<uint64_t> app_copy[dram::kLanes];
  bool ports_armed = false;  // from the first edge inside a reset
  bool last_init_done = false;
  bool last_maint_req = false;
  double capture_ps() const;
  bool disturbed(const Transfer &t, int pi) const;
  bool in_read_eye(int l, double rdqs_phase) const;
  uint64_t read_errors(int l);
  void sample(int l, Burst &b) const;
  void record_read(int l, const Burst &b, uint64_t expect);
  double jittered(int pi);
  uint64_t corrupt(uint64_t word);
};
