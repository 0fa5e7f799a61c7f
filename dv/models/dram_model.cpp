#include "dram_model.h"

#include <cmath>

#include "Vpmr_top.h"

double dram::wrap(double steps) {
  double w = std::fmod(steps, double(kSteps));
  return w < 0 ? w + kSteps : w;
}

double dram::diff(double a, double b) {
  double d = wrap(a - b);
  return d >= kSteps / 2 ? d - kSteps : d;
}

DramModel::DramModel(Bench &bench, PiBank &bank, uint64_t seed)
    : bench(bench), bank(bank), rng(seed ^ 0x6472616dull) {
  for (int l = 0; l < dram::kLanes; l++) {
    train_word[l] = 0;
    for (int w = 0; w < dram::kProbeWords; w++) probe_word[l][w] = 0;
    train_select[l] = 0;
    read_fail_bits[l] = 0;
    app[l].resize(dram::kAppWords);
    for (auto &w : app[l]) w = rng();
    app_copy[l] = app[l];
  }
}

// Boundaries of every eye are kept at least 0.3 step away from the grid so
// that jitter of a few ps rarely moves a sweep decision.
void DramModel::randomize(double rd_width_min, double rd_width_max,
                          double wr_width_min, double wr_width_max) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  for (int l = 0; l < dram::kLanes; l++) {
    DramLane &d = lane[l];
    d.skew = std::floor(unit(rng) * dram::kSteps) + 0.4 + 0.2 * unit(rng);

    double left = std::floor(unit(rng) * dram::kSteps) + 0.35 + 0.3 * unit(rng);
    double span =
        std::floor(rd_width_min + unit(rng) * (rd_width_max - rd_width_min));
    double right = std::floor(left + span) + 0.35 + 0.3 * unit(rng);
    d.rd_center = dram::wrap((left + right) / 2);
    d.rd_width = right - left;

    double half = std::floor(
        (wr_width_min + unit(rng) * (wr_width_max - wr_width_min)) / 2);
    d.wr_width = 2 * half + 0.4 * (unit(rng) - 0.5);
  }
}

// DECISIONS
bool DramModel::wl_level(int l, double wdqs_phase, double ck_phase) const {
  const DramLane &d = lane[l];
  if (d.feedback_stuck >= 0) return d.feedback_stuck;
  if (d.dq_stuck_bit == 0) return d.dq_stuck_value;
  return dram::wrap(wdqs_phase + d.skew - ck_phase) < dram::kSteps / 2;
}

bool DramModel::in_read_eye(int l, double rdqs_phase) const {
  return !lane[l].rd_vanished &&
         std::fabs(dram::diff(rdqs_phase, rd_center_at(l, bench.clk_cycles))) <
             lane[l].rd_width / 2;
}

bool DramModel::rd_inside(int l, double rdqs_phase) const {
  return lane[l].dq_stuck_bit < 0 && in_read_eye(l, rdqs_phase);
}

double DramModel::ideal_wdqs(int l, double ck_phase) const {
  return dram::wrap(ck_phase - lane[l].skew);
}

double DramModel::wr_center(int l, double ck_phase) const {
  return dram::wrap(ideal_wdqs(l, ck_phase) + dram::kSteps / 4);
}

bool DramModel::wr_inside(int l, double wdq_phase, double ck_phase) const {
  double drift = lane[l].wr_drift.at(bench.clk_cycles);
  double center = dram::wrap(wr_center(l, ck_phase) + drift);
  return !lane[l].wr_vanished &&
         std::fabs(dram::diff(wdq_phase, center)) < lane[l].wr_width / 2;
}

// EXACT CENTERS
double DramModel::rd_center_at(int l, uint64_t at) const {
  return dram::wrap(lane[l].rd_center + lane[l].rd_drift.at(at));
}

double DramModel::wr_center_at(int l, uint64_t at) const {
  double ck = bank.phase_steps(dram::kPiCkca);
  return dram::wrap(wr_center(l, ck) + lane[l].wr_drift.at(at));
}

void DramModel::start_drift(uint64_t at) {
  for (auto &d : lane) {
    d.rd_drift.origin = at;
    d.wr_drift.origin = at;
  }
}

// TRANSFERS
Transfer DramModel::begin(int l) const {
  Transfer t;
  t.lane = l;
  for (int pi = 0; pi < PiBank::kPiNum; pi++) t.strobes[pi] = bank.strobes(pi);
  return t;
}

// A burst handed over at an edge was captured over the clk cycle before it,
// so it is disturbed when the interpolator was still settling at the start
// of that cycle, or when it was strobed after the command was taken.
double DramModel::capture_ps() const {
  return bench.now_ps - 1.0e6 / bench.cfg.clk_mhz;
}

bool DramModel::disturbed(const Transfer &t, int pi) const {
  return bank.strobes(pi) != t.strobes[pi] || bank.settling(pi, capture_ps());
}

double DramModel::jittered(int pi) {
  return bank.output_steps(pi, capture_ps()) + gauss(rng) * bank.jitter_steps();
}

uint64_t DramModel::corrupt(uint64_t word) {
  if (fail_random) return rng();
  uint64_t mask = 0;
  int flips = 1 + int(rng() % 3);
  for (int i = 0; i < flips; i++) mask |= 1ull << (rng() % 64);
  return word ^ mask;
}

// EDGE JITTER
// A burst far enough from both edges needs no draws. Past seven sigmas a
// draw crosses an edge less than once in 10^11, so the shortcut changes no
// result that a run could see.
uint64_t DramModel::eye_errors(double phase, double center, double width) {
  const double kReach = 7.0;
  double half = width / 2;
  double distance = std::fabs(dram::diff(phase, center));
  if (edge_jitter <= 0.0 || distance < half - kReach * edge_jitter)
    return distance < half ? 0 : ~0ull;
  if (distance > half + kReach * edge_jitter) return ~0ull;

  int draws = grain == dram::GRAIN_BIT ? 64 : grain == dram::GRAIN_BEAT ? 8 : 1;
  int bits = 64 / draws;
  uint64_t group = bits == 64 ? ~0ull : (1ull << bits) - 1;
  uint64_t errors = 0;
  for (int i = 0; i < draws; i++) {
    double sampled = phase + edge_jitter * gauss(rng);
    if (std::fabs(dram::diff(sampled, center)) >= half)
      errors |= group << (i * bits);
  }
  return errors;
}

uint64_t DramModel::read_errors(int l) {
  double phase = jittered(dram::pi_rdqs(l));
  if (lane[l].rd_vanished) return ~0ull;
  return eye_errors(phase, rd_center_at(l, bench.clk_cycles), lane[l].rd_width);
}

// stuck sampler bit, on every beat
void DramModel::sample(int l, Burst &b) const {
  const DramLane &d = lane[l];
  if (d.dq_stuck_bit < 0) return;
  uint64_t mask = 0;
  for (int beat = 0; beat < 8; beat++)
    mask |= 1ull << (8 * beat + d.dq_stuck_bit);
  b.dq = d.dq_stuck_value ? b.dq | mask : b.dq & ~mask;
}

void DramModel::record_read(int l, const Burst &b, uint64_t expect) {
  uint64_t mismatch = b.dq ^ expect;
  for (int beat = 0; beat < 8; beat++)
    read_fail_bits[l] |= uint8_t(mismatch >> (8 * beat));
}

void DramModel::clear_fail_bits() {
  for (int l = 0; l < dram::kLanes; l++) read_fail_bits[l] = 0;
}

Burst DramModel::wl_burst(const Transfer &t) {
  int l = t.lane;
  std::uniform_real_distribution<double> noise(-wl_chatter, wl_chatter);
  bool level = wl_level(l, jittered(dram::pi_wdqs(l)) + noise(rng),
                        bank.output_steps(dram::kPiCkca, capture_ps()));
  if (disturbed(t, dram::pi_wdqs(l)) || disturbed(t, dram::kPiCkca))
    level = rng() & 1;
  if (lane[l].feedback_stuck >= 0) level = lane[l].feedback_stuck;

  // only DQ0 of beat 0 carries the feedback
  Burst b;
  b.dq = (rng() & ~1ull) | (level ? 1 : 0);
  b.dqs = dram::kDqsExpect;
  sample(l, b);
  return b;
}

// A bit sampled outside the eye takes a random value, as the data of a
// neighbouring bit time would, so it matches by chance half the time. A
// burst that misses the eye entirely also loses its DQS pattern now and
// then.
Burst DramModel::mpr_burst(const Transfer &t) {
  int l = t.lane;
  uint64_t errors = read_errors(l);
  bool moved = disturbed(t, dram::pi_rdqs(l));
  Burst b;
  b.dq = moved ? corrupt(dram::kPatMpr) : dram::kPatMpr ^ (errors & rng());
  b.dqs = dram::kDqsExpect;
  if (moved || errors == ~0ull) b.dqs ^= uint8_t(rng() & 0x3);
  sample(l, b);
  record_read(l, b, dram::kPatMpr);
  return b;
}

void DramModel::pat_write(const Transfer &t, int select) {
  int l = t.lane;
  uint64_t pattern = dram::kPatterns[select & 3];
  double phase = jittered(dram::pi_wdq(l));
  double ck = bank.output_steps(dram::kPiCkca, capture_ps());
  double center =
      dram::wrap(wr_center(l, ck) + lane[l].wr_drift.at(bench.clk_cycles));
  uint64_t errors = lane[l].wr_vanished
                        ? ~0ull
                        : eye_errors(phase, center, lane[l].wr_width);
  bool moved = disturbed(t, dram::pi_wdq(l)) || disturbed(t, dram::pi_wdqs(l));
  train_word[l] = moved ? corrupt(pattern) : pattern ^ (errors & rng());
  train_select[l] = select & 3;
}

Burst DramModel::pat_read(const Transfer &t) {
  int l = t.lane;
  uint64_t errors = read_errors(l);
  bool moved = disturbed(t, dram::pi_rdqs(l));
  Burst b;
  b.dq = moved ? corrupt(train_word[l]) : train_word[l] ^ (errors & rng());
  b.dqs = dram::kDqsExpect;
  if (moved || errors == ~0ull) b.dqs ^= uint8_t(rng() & 0x3);
  sample(l, b);
  record_read(l, b, dram::kPatterns[train_select[l]]);
  return b;
}

void DramModel::prb_write(const Transfer &t, int word) {
  int l = t.lane;
  uint64_t pattern = dram::kPatterns[word & 3];
  double phase = jittered(dram::pi_wdq(l));
  uint64_t errors = lane[l].wr_vanished
                        ? ~0ull
                        : eye_errors(phase, wr_center_at(l, bench.clk_cycles),
                                     lane[l].wr_width);
  bool moved = disturbed(t, dram::pi_wdq(l)) || disturbed(t, dram::pi_wdqs(l));
  probe_word[l][word & (dram::kProbeWords - 1)] =
      moved ? corrupt(pattern) : pattern ^ (errors & rng());
}

Burst DramModel::prb_read(const Transfer &t, int word) {
  int l = t.lane;
  uint64_t errors = read_errors(l);
  bool moved = disturbed(t, dram::pi_rdqs(l));
  uint64_t stored = probe_word[l][word & (dram::kProbeWords - 1)];
  Burst b;
  b.dq = moved ? corrupt(stored) : stored ^ (errors & rng());
  b.dqs = dram::kDqsExpect;
  if (moved || errors == ~0ull) b.dqs ^= uint8_t(rng() & 0x3);
  sample(l, b);
  record_read(l, b, dram::kPatterns[word & 3]);
  return b;
}

// APPLICATION REGION
void DramModel::stray_write(int l, uint64_t data) {
  app[l][rng() % dram::kAppWords] = data;
}

void DramModel::app_write(int l, int word, uint64_t data) {
  if (mode != dram::MODE_NONE) return;
  app[l][word] = data;
  app_copy[l][word] = data;
}

uint64_t DramModel::app_read(int l, int word) const {
  if (mode == dram::MODE_MPR) return dram::kPatMpr;
  if (mode == dram::MODE_WL) return ~app[l][word];
  return app[l][word];
}

bool DramModel::app_intact() const {
  for (int l = 0; l < dram::kLanes; l++)
    if (app[l] != app_copy[l]) return false;
  return true;
}

// MODE AT THE PORTS
namespace {

const unsigned kModeReports = 10;

}  // namespace

void DramModel::clk_after_edge(Bench &b) {
  Vpmr_top *top = b.top;
  bool init_done = top->init_done;
  bool maint_req = top->maint_req;
  if (!top->rst_n || !top->por_n) {
    ports_armed = true;
    last_init_done = last_maint_req = false;
    return;
  }
  if (!ports_armed) return;

  if (init_done && !last_init_done && mode != dram::MODE_NONE &&
      rise_errors++ < kModeReports)
    b.error("dram: init_done rose with the DRAM in %s", dram::mode_name(mode));
  if (!maint_req && last_maint_req && init_done && mode != dram::MODE_NONE &&
      fall_errors++ < kModeReports)
    b.error("dram: maint_req fell with init_done high and the DRAM in %s",
            dram::mode_name(mode));

  last_init_done = init_done;
  last_maint_req = maint_req;
}

const char *dram::mode_name(Mode mode) {
  return mode == MODE_MPR ? "MPR mode" : mode == MODE_WL ? "leveling mode" : "no mode";
}
