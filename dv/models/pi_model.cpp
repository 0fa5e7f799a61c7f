#include "pi_model.h"

#include <algorithm>
#include <cmath>

#include "Vpmr_top.h"
#include "pmr_fields.h"

namespace {

const int kHarmonics = 3;
const double kDnlNoise = 0.15;   // uniform, steps
const int kJitterPoints = 401;   // quadrature of the jitter average
const double kJitterSpan = 4.0;  // sigmas covered by the quadrature

const double kNever = -1.0e30;  // strobe time before any strobe, ps

// REPEATED CODES
// The clump sits a quarter step off the shared grid points, so that phase
// errors of a short calibration rarely reorder it against them.
const double kClumpSpread = 0.02;
const double kClumpMargin = 0.25;

double frac(double x) { return x - std::floor(x); }

double triangle(double theta) {
  double f = frac(theta);
  return f <= 0.5 ? 2.0 * f : 2.0 - 2.0 * f;
}

bool early_of(double theta) {
  double f = frac(theta);
  return f > 0.0 && f < 0.5;
}

// Gaussian average of fn over theta + sigma * u
template <typename Fn>
double jitter_average(Fn fn, double theta, double sigma) {
  if (sigma <= 0.0) return fn(theta);
  double sum = 0.0, weights = 0.0;
  for (int i = 0; i < kJitterPoints; i++) {
    double u = -kJitterSpan + 2.0 * kJitterSpan * i / (kJitterPoints - 1);
    double w = std::exp(-0.5 * u * u);
    sum += w * fn(theta + sigma * u);
    weights += w;
  }
  return sum / weights;
}

}  // namespace

PiBank::PiBank(Bench &bench_ref, uint64_t seed)
    : bench(bench_ref),
      rng(seed),
      phase(kPiNum),
      settle_rng(seed ^ 0x736574746c65ull) {
  for (int pi = 0; pi < kPiNum; pi++) {
    make_ideal(pi);
    offsets[pi] = 0.0;
    taken[pi] = 0;
    previous[pi] = 0;
    strobe_ps[pi] = kNever;
    strobe_count[pi] = 0;
  }
}

void PiBank::hold(int pi, int raw) {
  taken[pi] = raw & (kCodeNum - 1);
  previous[pi] = taken[pi];
  strobe_ps[pi] = kNever;
}

// CURVES
void PiBank::harmonics(std::vector<double> &curve, double inl_steps,
                       double reach_min) {
  std::uniform_real_distribution<double> unit(-1.0, 1.0);
  std::uniform_real_distribution<double> angle(0.0, 2.0 * M_PI);
  std::uniform_real_distribution<double> reach(reach_min, 1.0);
  std::vector<double> error(kCodeNum, 0.0);
  for (int h = 1; h <= kHarmonics; h++) {
    double amplitude = unit(rng) / h;
    double start = angle(rng);
    for (int c = 0; c < kCodeNum; c++)
      error[c] += amplitude * std::sin(2.0 * M_PI * h * c / kCodeNum + start);
  }
  for (int c = 1; c < kCodeNum; c++) error[c] += kDnlNoise * unit(rng);

  double base = error[0];
  double peak = 0.0;
  for (int c = 0; c < kCodeNum; c++) {
    error[c] -= base;
    peak = std::max(peak, std::fabs(error[c]));
  }
  double scale = peak > 0.0 ? inl_steps * reach(rng) / peak : 0.0;
  for (int c = 0; c < kCodeNum; c++) curve[c] += scale * error[c];
}

void PiBank::make_ideal(int pi) {
  phase[pi].assign(kCodeNum, 0.0);
  for (int c = 0; c < kCodeNum; c++) phase[pi][c] = c;
}

void PiBank::make_random(int pi, double inl_steps) {
  make_ideal(pi);
  harmonics(phase[pi], inl_steps);
}

void PiBank::make_near_ideal(int pi, double inl_steps) {
  make_ideal(pi);
  harmonics(phase[pi], inl_steps, 1.0);
}

// Codes below the clump run evenly from code 0 at 0 up to its lowest code,
// and codes above it evenly up to code 0 again at 128.
void PiBank::make_repeated(int pi, double at_phase, int clump, double gap,
                           bool gap_below) {
  const int k = kRepeatIndex;
  clump = std::max(2, std::min(clump, 8));
  double spread = kClumpSpread * (clump - 1);
  int low_code, high_code;
  double low_phase, high_phase;
  if (gap_below) {
    low_code = k + 1;
    low_phase = k + 1 + kClumpMargin;
  } else {
    low_code = k - clump + 1;
    low_phase = k - kClumpMargin - spread;
  }
  high_code = low_code + clump - 1;
  high_phase = low_phase + spread;

  std::vector<double> curve(kCodeNum + 1, 0.0);
  for (int c = low_code; c <= high_code; c++)
    curve[c] = low_phase + kClumpSpread * (c - low_code);
  int below_end = low_code, above_start = high_code;
  if (gap_below) {
    below_end = low_code - 1;
    curve[below_end] = low_phase - gap;
  } else {
    above_start = high_code + 1;
    curve[above_start] = high_phase + gap;
  }
  curve[kCodeNum] = kCodeNum;
  for (int c = 1; c < below_end; c++)
    curve[c] = curve[below_end] * c / below_end;
  for (int c = above_start + 1; c < kCodeNum; c++)
    curve[c] = curve[above_start] + (kCodeNum - curve[above_start]) *
                                        (c - above_start) /
                                        (kCodeNum - above_start);
  curve.resize(kCodeNum);
  phase[pi] = curve;
  offsets[pi] = at_phase - k;
}

void PiBank::make_backstep(int pi, double inl_steps, double back_steps) {
  const int quadrant = kCodeNum / 4;
  double half = (1.0 + back_steps) / 2.0;
  phase[pi].assign(kCodeNum, 0.0);
  for (int c = 0; c < kCodeNum; c++) {
    int q = c / quadrant;
    int i = c % quadrant;
    double first = q > 0 ? -half : 0.0;
    double last = half;
    phase[pi][c] = c + first + (last - first) * i / (quadrant - 1);
  }
  harmonics(phase[pi], inl_steps);
}

void PiBank::set_phase_table(int pi, const std::vector<double> &steps128) {
  phase[pi] = steps128;
  phase[pi].resize(kCodeNum, 0.0);
}

void PiBank::set_offset(int pi, double steps) { offsets[pi] = steps; }

double PiBank::code_phase(int pi, int raw) const {
  return phase[pi][raw & (kCodeNum - 1)];
}

double PiBank::phase_steps(int pi) const {
  return phase[pi][taken[pi]] + offsets[pi];
}

// SETTLING
bool PiBank::settling(int pi, double at_ps) const {
  return at_ps < strobe_ps[pi] + settle_ns * 1000.0;
}

// The draw goes the short way between the two phases, as the output does
// across the wrap.
double PiBank::output_steps(int pi, double at_ps) {
  double settled = phase_steps(pi);
  if (!settling(pi, at_ps)) return settled;
  double old = phase[pi][previous[pi]] + offsets[pi];
  double step = settled - old;
  step -= kCodeNum * std::floor(step / kCodeNum + 0.5);
  return old + settle_mix(settle_rng) * step;
}

// EXPECTED DETECTOR OUTPUTS
double PiBank::jitter_steps() const {
  double dram_period_ps = 1.0e6 / (4.0 * bench.cfg.clk_mhz);
  return jitter_ps / dram_period_ps * kCodeNum;
}

double PiBank::xor_duty(int pi, int raw) const {
  double theta = (code_phase(pi, raw) + offsets[pi]) / kCodeNum;
  return jitter_average(triangle, theta, jitter_steps() / kCodeNum);
}

// probability that theta plus jitter falls in (0, 1/2) of some period
double PiBank::early_prob(int pi, int raw) const {
  double theta = (code_phase(pi, raw) + offsets[pi]) / kCodeNum;
  double sigma = jitter_steps() / kCodeNum;
  double f = frac(theta);
  if (sigma <= 0.0) return early_of(f) ? 1.0 : 0.0;
  double sum = 0.0;
  for (int period = -1; period <= 1; period++) {
    double low = (period - f) / sigma;
    double high = (period + 0.5 - f) / sigma;
    sum += 0.5 * (std::erfc(-high / M_SQRT2) - std::erfc(-low / M_SQRT2));
  }
  return sum;
}

void PiBank::set_tone_running(bool running) { bench.tone_running = running; }

// AGENT
void PiBank::clk_after_edge(Bench &b) {
  uint32_t update = b.top->pi_update;
  uint32_t rising = update & ~last_update;
  last_update = update;
  if (!rising) return;
  for (int pi = 0; pi < kPiNum; pi++) {
    if (!(rising >> pi & 1u)) continue;
    previous[pi] = taken[pi];
    taken[pi] = gray_to_binary(pi_code_field(b.top->pi_code, pi));
    strobe_ps[pi] = b.now_ps;
    strobe_count[pi]++;
    blind_until[pi] = b.tone_cycles + pd_blind_cycles[pi];
  }
}

void PiBank::tone_before_edge(Bench &b) {
  double dram_period_ps = 1.0e6 / (4.0 * b.cfg.clk_mhz);
  double cycles = b.now_ps / dram_period_ps;
  bool reference = frac(cycles) < 0.5;
  double sigma = jitter_steps() / kCodeNum;
  uint32_t xor_bits = 0, early_bits = 0;
  for (int pi = 0; pi < kPiNum; pi++) {
    double theta = output_steps(pi, b.now_ps) / kCodeNum;
    if (sigma > 0.0) theta += sigma * gauss(rng);
    if (b.tone_cycles < blind_until[pi]) {
      if (reference) xor_bits |= 1u << pi;
      continue;
    }
    bool output = frac(cycles - theta) < 0.5;
    if (reference != output) xor_bits |= 1u << pi;
    if (early_of(theta)) early_bits |= 1u << pi;
  }
  b.top->pd_xor = xor_bits;
  b.top->pd_early = early_bits;
}

void PiBank::on_por(Bench &) {
  for (int pi = 0; pi < kPiNum; pi++) {
    taken[pi] = 0;
    previous[pi] = 0;
    strobe_ps[pi] = kNever;
    blind_until[pi] = 0;
  }
  last_update = 0;
}
