#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "pi_model.h"

// Piecewise linear offset of an eye center, in steps, against the clk cycle
// count of the bench. The offset is 0 up to origin and holds its last value
// after the last segment.
class DriftPath {
 public:
  uint64_t origin = 0;

  void clear() { segments.clear(); }
  // a segment of the given length at a rate in steps per cycle
  void add(uint64_t cycles, double rate);
  // segments of alternating direction up to horizon cycles past origin, each
  // run between min_run and max_run cycles at a rate between min_fraction
  // and 1 of max_rate
  void randomize(std::mt19937_64 &rng, uint64_t horizon, double max_rate,
                 uint64_t min_run, uint64_t max_run,
                 double min_fraction = 0.25);

  double at(uint64_t cycle) const;
  // lowest and highest offset over [from, to], not folded
  void range(uint64_t from, uint64_t to, double &low, double &high) const;
  // largest magnitude of the rate over the path, steps per cycle
  double peak_rate() const;
  uint64_t end() const;  // cycle of the end of the last segment

 private:
  struct Segment {
    uint64_t start;  // cycles past origin
    uint64_t length;
    double value;  // offset at start
    double rate;
  };
  std::vector<Segment> segments;
};

// HALF-GAP FLOOR
// Distance in steps from a phase to the nearest raw code phase of one
// interpolator model, offset included.
double code_distance(const PiBank &bank, int pi, double phase);
// Largest such distance over every phase of the arc from low up to high (not
// folded), which no choice of raw code can beat.
double half_gap_floor(const PiBank &bank, int pi, double low, double high);
// the same along a drift path of an eye center, from cycle from to cycle to
double path_floor(const PiBank &bank, int pi, double center,
                  const DriftPath &path, uint64_t from, uint64_t to);
