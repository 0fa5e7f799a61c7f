#include "drift.h"

#include <algorithm>
#include <cmath>

namespace {

const double kPeriodSteps = 128.0;

double fold(double steps) {
  double w = std::fmod(steps, kPeriodSteps);
  return w < 0 ? w + kPeriodSteps : w;
}

}  // namespace

// PATH
uint64_t DriftPath::end() const {
  if (segments.empty()) return origin;
  const Segment &last = segments.back();
  return origin + last.start + last.length;
}

void DriftPath::add(uint64_t cycles, double rate) {
  Segment s;
  s.start = end() - origin;
  s.length = cycles;
  s.value = segments.empty() ? 0.0
                             : segments.back().value +
                                   segments.back().rate *
                                       double(segments.back().length);
  s.rate = rate;
  segments.push_back(s);
}

void DriftPath::randomize(std::mt19937_64 &rng, uint64_t horizon,
                          double max_rate, uint64_t min_run, uint64_t max_run,
                          double min_fraction) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::uniform_int_distribution<uint64_t> run(min_run,
                                              std::max(min_run, max_run));
  clear();
  double sign = unit(rng) < 0.5 ? -1.0 : 1.0;
  while (end() - origin < horizon) {
    double magnitude = min_fraction + (1.0 - min_fraction) * unit(rng);
    add(run(rng), sign * magnitude * max_rate);
    sign = -sign;
  }
}

double DriftPath::at(uint64_t cycle) const {
  if (cycle <= origin || segments.empty()) return 0.0;
  uint64_t t = cycle - origin;
  auto after = std::upper_bound(
      segments.begin(), segments.end(), t,
      [](uint64_t value, const Segment &s) { return value < s.start; });
  const Segment &s = *(after - 1);
  uint64_t into = std::min(t - s.start, s.length);
  return s.value + s.rate * double(into);
}

// The offset is linear between segment ends, so its extremes over an
// interval lie at the interval ends or at segment ends inside it.
void DriftPath::range(uint64_t from, uint64_t to, double &low,
                      double &high) const {
  low = high = at(from);
  auto take = [&](uint64_t cycle) {
    double value = at(cycle);
    low = std::min(low, value);
    high = std::max(high, value);
  };
  take(to);
  for (const Segment &s : segments) {
    uint64_t cycle = origin + s.start;
    if (cycle > from && cycle < to) take(cycle);
  }
}

double DriftPath::peak_rate() const {
  double peak = 0.0;
  for (const Segment &s : segments) peak = std::max(peak, std::fabs(s.rate));
  return peak;
}

// FLOOR
double code_distance(const PiBank &bank, int pi, double phase) {
  double best = kPeriodSteps;
  for (int c = 0; c < PiBank::kCodeNum; c++) {
    double d = fold(phase - bank.code_phase(pi, c) - bank.offset(pi));
    best = std::min(best, std::min(d, kPeriodSteps - d));
  }
  return best;
}

// The distance to the nearest code peaks at the middle of each gap between
// neighbouring code phases, so the floor over an arc is the largest of its
// two ends and of the gap middles inside it.
double half_gap_floor(const PiBank &bank, int pi, double low, double high) {
  std::vector<double> phases(PiBank::kCodeNum);
  for (int c = 0; c < PiBank::kCodeNum; c++)
    phases[c] = fold(bank.code_phase(pi, c) + bank.offset(pi));
  std::sort(phases.begin(), phases.end());

  double worst = std::max(code_distance(bank, pi, low),
                          code_distance(bank, pi, high));
  double span = high - low;
  for (int i = 0; i < PiBank::kCodeNum; i++) {
    double here = phases[i];
    double next = i + 1 < PiBank::kCodeNum ? phases[i + 1]
                                            : phases[0] + kPeriodSteps;
    double middle = (here + next) / 2.0;
    bool inside = span >= kPeriodSteps || fold(middle - low) <= span;
    if (inside) worst = std::max(worst, (next - here) / 2.0);
  }
  return worst;
}

double path_floor(const PiBank &bank, int pi, double center,
                  const DriftPath &path, uint64_t from, uint64_t to) {
  double low = 0.0, high = 0.0;
  path.range(from, to, low, high);
  return half_gap_floor(bank, pi, center + low, center + high);
}
