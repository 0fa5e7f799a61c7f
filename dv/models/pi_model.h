#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "bench.h"

class PiBank : public Agent {
 public:
  static const int kPiNum = 13;
  static const int kCodeNum = 128;

  PiBank(Bench &bench, uint64_t seed);

  // STATIC PHASE CURVES, in steps, code 0 at 0 and code 0 + period at 128
  void make_random(int pi, double inl_steps);
  void make_ideal(int pi);
  // low-harmonic INL of exactly inl_steps at its peak
  void make_near_ideal(int pi, double inl_steps = 0.1);
  // Repeated raw code: indices kRepeatIndex and kRepeatIndex + 1 both map
  // to one raw code, and the grid point of kRepeatIndex lands on phase
  // (offset included). That code and clump - 1 more sit within a few
  // hundredths of a step of each other, and the next code lies gap steps
  // away, above the clump or below it when gap_below. The other codes share
  // the rest of the period evenly. Sets the offset.
  static const int kRepeatIndex = 64;
  void make_repeated(int pi, double phase, int clump = 2, double gap = 2.8,
                     bool gap_below = false);
  // linear quadrants, each code 32q placed back_steps below code 32q - 1,
  // with random low-harmonic INL up to inl_steps on top
  void make_backstep(int pi, double inl_steps, double back_steps);
  void set_phase_table(int pi, const std::vector<double> &steps128);
  void set_offset(int pi, double steps);
  // the interpolator takes a code without a strobe, for runs of the models
  // without the design
  void hold(int pi, int raw);

  double code_phase(int pi, int raw) const;  // static phase, no offset
  double offset(int pi) const { return offsets[pi]; }
  int taken_code(int pi) const { return taken[pi]; }
  double phase_steps(int pi) const;          // settled, with offset, no jitter
  uint64_t strobes(int pi) const { return strobe_count[pi]; }

  // expected pd_xor duty and pd_early probability of a raw code, jitter
  // averaged, as seen by a uniformly spread sample phase
  double xor_duty(int pi, int raw) const;
  double early_prob(int pi, int raw) const;
  double jitter_steps() const;

  // lost tone: stops tone_clk through the bench
  void set_tone_running(bool running);

  double jitter_ps = 3.0;  // rms phase jitter of every output

  // SETTLING
  // For settle_ns after the rise of pi_update the output has not reached
  // the phase of the new code. Each look at it in that time finds a phase
  // drawn between the old and the new one, so anything sampled with it is
  // off by up to the whole step.
  double settle_ns = 20.0;
  bool settling(int pi, double at_ps) const;
  double output_steps(int pi, double at_ps);  // with offset, no jitter
  // Blind phase detector: for this many tone cycles after each strobe the
  // detector of the interpolator sees no output edge, so pd_xor follows the
  // reference alone and pd_early stays low. The bias of a count falls with
  // the sample count.
  unsigned pd_blind_cycles[kPiNum] = {};

  void clk_after_edge(Bench &bench) override;
  void tone_before_edge(Bench &bench) override;
  void on_por(Bench &bench) override;

 private:
  Bench &bench;
  std::mt19937_64 rng;
  std::normal_distribution<double> gauss{0.0, 1.0};
  std::vector<std::vector<double>> phase;  // [pi][code]
  double offsets[kPiNum];
  int taken[kPiNum];
  int previous[kPiNum];     // code taken before the last strobe
  double strobe_ps[kPiNum];  // time of the last strobe
  std::mt19937_64 settle_rng;
  std::uniform_real_distribution<double> settle_mix{0.0, 1.0};
  uint64_t strobe_count[kPiNum];
  uint32_t last_update = 0;
  uint64_t blind_until[kPiNum] = {};  // tone cycle

  void harmonics(std::vector<double> &curve, double inl_steps,
                 double reach_min = 0.25);
};
