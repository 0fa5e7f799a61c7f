#pragma once

#include <bitset>
#include <cstdint>
#include <vector>

#include "bench.h"
#include "pi_model.h"

// Checks the interpolator interface rules on every clk edge
class PiMonitor : public Agent {
 public:
  static const int kPiNum = 13;

  explicit PiMonitor(Bench &bench);

  bool pending(int pi) const { return pend[pi]; }
  bool any_pending() const;
  uint64_t changes(int pi) const { return change_count[pi]; }
  uint64_t strobes(int pi) const { return strobe_count[pi]; }

  void clk_after_edge(Bench &bench) override;
  void on_por(Bench &bench) override;

 private:
  bool armed = false;           // checking, from the first por_n release
  bool in_por = false;
  int last_gray[kPiNum];
  int last_strobed[kPiNum];     // binary code of the last strobe
  bool pend[kPiNum];
  uint64_t change_count[kPiNum];
  uint64_t strobe_count[kPiNum];
  uint32_t last_update = 0;
  bool last_init_done = false;
  bool last_maint_req = false;

  void sample(Bench &bench);
  void release(Bench &bench);
};

// Follows every maintenance window, from the rise to the fall of maint_req,
// and checks that it leaves each interpolator on a raw code at most one
// linear step from its working index before the window. Working indices are
// followed as the set of indices that the codes seen at window ends allow,
// so a repeated raw code widens the set until a later code narrows it.
class StepMonitor : public Agent {
 public:
  static const int kPiNum = 13;
  static const int kIndexNum = 128;
  typedef std::bitset<kIndexNum> IndexSet;

  struct Window {
    uint64_t open = 0;   // rise of maint_req
    uint64_t grant = 0;  // first edge with maint_ack high, 0 for none
    uint64_t close = 0;  // fall of maint_req, 0 while open
    bool cut = false;    // maint_ack fell first, or a reset came
    int code_open[kPiNum] = {};
    int code_close[kPiNum] = {};
    uint32_t touched = 0;  // interpolators whose code changed in it
    uint32_t moved = 0;    // interpolators that end on another code
  };

  explicit StepMonitor(Bench &bench);

  std::vector<Window> windows;
  unsigned step_errors = 0;
  // interpolators left out of the check, such as those of a lane in a
  // retrain; each window end forgets their index
  uint32_t unchecked = 0;

  // raw code of every index; without a table an index maps to its own code
  void set_table(int pi, const int *codes);
  void clear_table(int pi);
  // the working index is known, from WORK after a boot for example
  void set_index(int pi, int index);
  const IndexSet &candidates(int pi) const { return possible[pi]; }
  // interpolators that moved in windows from..to-1 of the list
  uint32_t moved_between(size_t from, size_t to) const;

  void clk_after_edge(Bench &bench) override;
  void on_por(Bench &bench) override;

 private:
  int table[kPiNum][kIndexNum];
  IndexSet possible[kPiNum];
  bool req_level = false;
  bool ack_level = false;
  bool init_level = false;
  int last_code[kPiNum] = {};

  void forget();
  void close(Bench &bench, Window &w);
};

// Collects the result stream of the sweep through the bound probe, checks
// its order and, on request, the counts against the interpolator model
class CalProbe {
 public:
  static const int kPiNum = 13;
  static const int kCodeNum = 128;

  CalProbe(Bench &bench, const PiBank *bank);
  ~CalProbe();

  // starts collecting; results before the first call are ignored, because
  // a random initial state can show a transfer before the resets act
  void clear();
  bool complete() const { return results == kPiNum * kCodeNum; }
  int result_count() const { return results; }
  // checks every count of a completed sweep against the model, n = 2^log2n
  void check_counts(int log2n);
  double worst_sigma() const { return worst; }

  uint32_t xor_count[kPiNum][kCodeNum];
  uint32_t early_count[kPiNum][kCodeNum];

  // With follow_retries set, a sweep that starts again after a complete one
  // (a calibration retry) is collected anew, and the counts of the first
  // sweep are kept in first_xor and first_early.
  bool follow_retries = false;
  int sweeps() const { return sweep_count; }
  uint32_t first_xor[kPiNum][kCodeNum];
  uint32_t first_early[kPiNum][kCodeNum];

  void result(int pi, int code, int xor_value, int early_value);
  // end of one count of the sweep: the codes it was taken at
  void count_end();

 private:
  Bench &bench;
  const PiBank *bank;
  bool armed = false;
  int results = 0;
  int counts = 0;
  int sweep_count = 0;
  int taken_code[kPiNum][kCodeNum];
  double worst = 0.0;
};

// Follows the handshake to the tone side through the bound probe: the
// request as clk samples it, and the request and both frequency gates as
// the tone side samples them. Every field holds the edge at which the probe
// saw the new level, so a gate changed at tone edge e shows at e + 1, and a
// request changed at clk edge c shows at c + 1.
class ToneProbe {
 public:
  static const int kCmdShort = 1;
  static const int kCmdLong = 2;

  explicit ToneProbe(Bench &bench);
  ~ToneProbe();

  // clk side
  bool req = false;
  int req_cmd = 0;
  uint64_t req_rise = 0;        // clk edges, 0 until seen
  uint64_t req_fall = 0;

  // tone side
  bool tone_req = false;
  int tone_cmd = 0;
  bool gate_short = false;
  bool gate_long = false;
  uint64_t tone_req_rise = 0;   // tone edges, 0 until seen
  uint64_t tone_req_fall = 0;
  uint64_t short_req_rise = 0;  // the last rise with a SHORT command
  uint64_t long_req_rise = 0;   // the last rise with a LONG command
  uint64_t short_rise = 0;
  uint64_t short_fall = 0;
  uint64_t long_rise = 0;
  uint64_t long_fall = 0;
  double long_rise_ps = 0.0;    // time of the edge that showed it
  double long_fall_ps = 0.0;

  void forget();
  void request(int level, int cmd);
  void tone_side(int req_level, int cmd, int short_level, int long_level);

 private:
  Bench &bench;
};
