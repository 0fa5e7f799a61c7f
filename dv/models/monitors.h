#pragma once

#include <cstdint>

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

  void result(int pi, int code, int xor_value, int early_value);

 private:
  Bench &bench;
  const PiBank *bank;
  bool armed = false;
  int results = 0;
  int taken_code[kPiNum][kCodeNum];
  double worst = 0.0;
};
