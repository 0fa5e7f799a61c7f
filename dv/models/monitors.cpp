#include "monitors.h"

#include <cmath>

#include "Vpmr_top.h"
#include "Vpmr_top__Dpi.h"
#include "pmr_fields.h"

namespace {

// the DPI call arrives on the thread that evaluates the model
thread_local CalProbe *active_probe = nullptr;
thread_local ToneProbe *active_tone_probe = nullptr;

// COUNT BOUND
// A count of n samples must lie within 6 binomial sigmas of n times the
// jitter-averaged expectation, plus 4 sigmas of the output jitter (taken as
// a phase spread on the slope of 2 per period) and 2 counts of quantization.
const double kSigmas = 6.0;
const double kJitterSigmas = 4.0;
const double kQuantCounts = 2.0;

int step_distance(int from, int to) {
  int delta = (to - from) & 0x7F;
  return delta > 64 ? 128 - delta : delta;
}

}  // namespace

// DPI TARGET OF THE BOUND PROBE
void pmr_probe_result(int pi, int code, int xcount, int ecount) {
  if (active_probe) active_probe->result(pi, code, xcount, ecount);
}

void pmr_probe_count_end() {
  if (active_probe) active_probe->count_end();
}

void pmr_probe_request(int level, int cmd) {
  if (active_tone_probe) active_tone_probe->request(level, cmd);
}

void pmr_probe_tone_side(int req, int cmd, int gate_short, int gate_long) {
  if (active_tone_probe)
    active_tone_probe->tone_side(req, cmd, gate_short, gate_long);
}

// INTERPOLATOR PORT MONITOR
PiMonitor::PiMonitor(Bench &bench) {
  for (int pi = 0; pi < kPiNum; pi++) {
    last_gray[pi] = 0;
    last_strobed[pi] = 0;
    pend[pi] = false;
    change_count[pi] = 0;
    strobe_count[pi] = 0;
  }
  sample(bench);
}

bool PiMonitor::any_pending() const {
  for (int pi = 0; pi < kPiNum; pi++)
    if (pend[pi]) return true;
  return false;
}

void PiMonitor::sample(Bench &bench) {
  for (int pi = 0; pi < kPiNum; pi++)
    last_gray[pi] = pi_code_field(bench.top->pi_code, pi);
  last_update = bench.top->pi_update;
  last_init_done = bench.top->init_done;
  last_maint_req = bench.top->maint_req;
}

void PiMonitor::on_por(Bench &bench) {
  in_por = true;
  armed = false;
  sample(bench);
}

// With a random initial state the reset synchronizer may already hold its
// asserted level, so the output stage clears at the first clk edge rather
// than at the por_n edge. Checking therefore starts at the release.
void PiMonitor::release(Bench &bench) {
  in_por = false;
  armed = true;
  sample(bench);
  for (int pi = 0; pi < kPiNum; pi++) {
    pend[pi] = false;
    last_strobed[pi] = 0;
    if (last_gray[pi] != 0)
      bench.error("pi %d: code 0x%02x at the por_n release, expected 0", pi,
                  last_gray[pi]);
  }
  if (last_update != 0)
    bench.error("pi_update 0x%04x at the por_n release", last_update);
  if (last_init_done) bench.error("init_done high at the por_n release");
}

void PiMonitor::clk_after_edge(Bench &bench) {
  if (in_por && bench.top->por_n) release(bench);
  if (!armed) {
    sample(bench);
    return;
  }

  uint32_t update = bench.top->pi_update;
  bool init_done = bench.top->init_done;
  bool maint_req = bench.top->maint_req;
  bool window = !last_init_done || (last_maint_req && bench.top->maint_ack);

  for (int pi = 0; pi < kPiNum; pi++) {
    int gray = pi_code_field(bench.top->pi_code, pi);
    bool now_high = update >> pi & 1u;
    bool was_high = last_update >> pi & 1u;
    bool changed = gray != last_gray[pi];

    // code change
    if (changed) {
      change_count[pi]++;
      int bits = __builtin_popcount(gray ^ last_gray[pi]);
      int from = gray_to_binary(last_gray[pi]);
      int to = gray_to_binary(gray);
      if (bits != 1)
        bench.error("pi %d: %d-bit code change %d -> %d", pi, bits, from, to);
      else if (step_distance(from, to) != 1)
        bench.error("pi %d: code skipped, %d -> %d", pi, from, to);
      if (pend[pi])
        bench.error("pi %d: code changed to %d before the strobe of %d", pi,
                    to, from);
      if (was_high)
        bench.error("pi %d: code changed as its strobe fell", pi);
      pend[pi] = true;
    }

    // strobe
    if (now_high && was_high)
      bench.error("pi %d: pi_update high for more than one cycle", pi);
    if (now_high && !was_high) {
      strobe_count[pi]++;
      int code = gray_to_binary(gray);
      if (changed)
        bench.error("pi %d: strobe rose with the code change", pi);
      else if (!pend[pi])
        bench.error("pi %d: strobe without a code change (code %d)", pi,
                    code);
      if (!window)
        bench.error("pi %d: strobe outside the window (init_done %d "
                    "maint_req %d maint_ack %d)",
                    pi, last_init_done, last_maint_req,
                    static_cast<int>(bench.top->maint_ack));
      if (step_distance(last_strobed[pi], code) != 1)
        bench.error("pi %d: interpolator took %d after %d", pi, code,
                    last_strobed[pi]);
      last_strobed[pi] = code;
      pend[pi] = false;
    }
    last_gray[pi] = gray;
  }

  if (init_done && !last_init_done && any_pending())
    bench.error("init_done rose with a strobe pending");

  last_update = update;
  last_init_done = init_done;
  last_maint_req = maint_req;
}

// WINDOW STEP MONITOR
StepMonitor::StepMonitor(Bench &bench) {
  for (int pi = 0; pi < kPiNum; pi++) {
    clear_table(pi);
    last_code[pi] = gray_to_binary(pi_code_field(bench.top->pi_code, pi));
  }
  forget();
}

void StepMonitor::forget() {
  for (auto &set : possible) set.set();
}

void StepMonitor::set_table(int pi, const int *codes) {
  for (int k = 0; k < kIndexNum; k++) table[pi][k] = codes[k] & 0x7F;
}

void StepMonitor::clear_table(int pi) {
  for (int k = 0; k < kIndexNum; k++) table[pi][k] = k;
}

void StepMonitor::set_index(int pi, int index) {
  possible[pi].reset();
  possible[pi].set(index & 0x7F);
}

uint32_t StepMonitor::moved_between(size_t from, size_t to) const {
  uint32_t mask = 0;
  for (size_t i = from; i < to && i < windows.size(); i++)
    mask |= windows[i].moved;
  return mask;
}

void StepMonitor::on_por(Bench &) {
  forget();
  req_level = ack_level = init_level = false;
  if (!windows.empty() && windows.back().close == 0) windows.back().cut = true;
}

// A window cut short may have moved its interpolators a step before the cut
// and leaves them anywhere, so it widens every set by one step instead.
void StepMonitor::close(Bench &bench, Window &w) {
  for (int pi = 0; pi < kPiNum; pi++) {
    const IndexSet &before = possible[pi];
    IndexSet reach = before | (before << 1) | (before >> 1);
    if (before[0]) reach.set(kIndexNum - 1);
    if (before[kIndexNum - 1]) reach.set(0);
    if (unchecked >> pi & 1u) {
      possible[pi].set();
      continue;
    }
    if (w.cut) {
      possible[pi] = reach;
      continue;
    }

    IndexSet after;
    for (int k = 0; k < kIndexNum; k++)
      if (reach[k] && table[pi][k] == w.code_close[pi]) after.set(k);
    if (after.none()) {
      int first = -1;
      for (int k = 0; k < kIndexNum && first < 0; k++)
        if (before[k]) first = k;
      if (step_errors++ < 20)
        bench.error("pi %d: window closing at cycle %llu left raw code %d, "
                    "more than one step from index %d (%zu candidates)",
                    pi, static_cast<unsigned long long>(w.close),
                    w.code_close[pi], first, before.count());
      for (int k = 0; k < kIndexNum; k++)
        if (table[pi][k] == w.code_close[pi]) after.set(k);
      if (after.none()) after.set();
    }
    possible[pi] = after;
  }
}

void StepMonitor::clk_after_edge(Bench &bench) {
  Vpmr_top *top = bench.top;
  int code[kPiNum];
  for (int pi = 0; pi < kPiNum; pi++)
    code[pi] = gray_to_binary(pi_code_field(top->pi_code, pi));
  if (!top->rst_n || !top->por_n) {
    if (req_level && !windows.empty()) windows.back().cut = true;
    req_level = ack_level = false;
    for (int pi = 0; pi < kPiNum; pi++) last_code[pi] = code[pi];
    return;
  }
  bool req = top->maint_req;
  bool ack = top->maint_ack;
  bool init = top->init_done;

  // a new boot ends a window at once and sets new working codes
  if (init_level && !init) {
    if (req_level) windows.back().cut = true;
    forget();
  }

  if (req && !req_level) {
    Window w;
    w.open = bench.clk_cycles;
    for (int pi = 0; pi < kPiNum; pi++) w.code_open[pi] = last_code[pi];
    windows.push_back(w);
  }
  if (req_level) {
    Window &w = windows.back();
    if (ack && !w.grant) w.grant = bench.clk_cycles;
    if (ack_level && !ack) w.cut = true;
    for (int pi = 0; pi < kPiNum; pi++)
      if (code[pi] != last_code[pi]) w.touched |= 1u << pi;
    if (!req) {
      w.close = bench.clk_cycles;
      for (int pi = 0; pi < kPiNum; pi++) {
        w.code_close[pi] = code[pi];
        if (code[pi] != w.code_open[pi]) w.moved |= 1u << pi;
      }
      close(bench, w);
    }
  }

  for (int pi = 0; pi < kPiNum; pi++) last_code[pi] = code[pi];
  req_level = req;
  ack_level = ack;
  init_level = init;
}

// CALIBRATION RESULT PROBE
CalProbe::CalProbe(Bench &bench_ref, const PiBank *bank_ref)
    : bench(bench_ref), bank(bank_ref) {
  clear();
  armed = false;
  active_probe = this;
}

CalProbe::~CalProbe() {
  if (active_probe == this) active_probe = nullptr;
}

void CalProbe::clear() {
  armed = true;
  results = 0;
  counts = 0;
  sweep_count = 1;
  worst = 0.0;
  for (int pi = 0; pi < kPiNum; pi++)
    for (int c = 0; c < kCodeNum; c++) {
      xor_count[pi][c] = 0;
      early_count[pi][c] = 0;
      taken_code[pi][c] = -1;
    }
}

void CalProbe::result(int pi, int code, int xor_value, int early_value) {
  if (!armed) return;
  int expect_pi = results % kPiNum;
  int expect_code = results / kPiNum;
  if (results >= kPiNum * kCodeNum) {
    bench.error("probe: result pi %d code %d after the end of the sweep", pi,
                code);
    return;
  }
  if (pi != expect_pi || code != expect_code) {
    bench.error("probe: result pi %d code %d, expected pi %d code %d", pi,
                code, expect_pi, expect_code);
    return;
  }
  xor_count[pi][code] = static_cast<uint32_t>(xor_value);
  early_count[pi][code] = static_cast<uint32_t>(early_value);
  if (bank) {
    if (code >= counts)
      bench.error("probe: result pi %d code %d before the end of its count",
                  pi, code);
    else if (taken_code[pi][code] != code)
      bench.error("probe: pi %d counted at code %d, interpolator held %d",
                  pi, code, taken_code[pi][code]);
  }
  results++;
}

void CalProbe::count_end() {
  // the first count of a retried sweep
  if (armed && follow_retries && counts >= kCodeNum &&
      results >= kPiNum * kCodeNum) {
    if (sweep_count == 1)
      for (int p = 0; p < kPiNum; p++)
        for (int c = 0; c < kCodeNum; c++) {
          first_xor[p][c] = xor_count[p][c];
          first_early[p][c] = early_count[p][c];
        }
    sweep_count++;
    results = 0;
    counts = 0;
    for (int p = 0; p < kPiNum; p++)
      for (int c = 0; c < kCodeNum; c++) taken_code[p][c] = -1;
  }
  if (!armed || !bank || counts >= kCodeNum) return;
  for (int pi = 0; pi < kPiNum; pi++)
    taken_code[pi][counts] = bank->taken_code(pi);
  counts++;
}

void CalProbe::check_counts(int log2n) {
  if (!bank) return;
  double n = std::ldexp(1.0, log2n);
  double spread = kJitterSigmas * 2.0 * bank->jitter_steps() / kCodeNum;
  for (int pi = 0; pi < kPiNum; pi++)
    for (int c = 0; c < kCodeNum; c++) {
      double duty = bank->xor_duty(pi, c);
      double early = bank->early_prob(pi, c);
      double xor_bound =
          kSigmas * std::sqrt(n * duty * (1.0 - duty)) + n * spread +
          kQuantCounts;
      double early_bound =
          kSigmas * std::sqrt(n * early * (1.0 - early)) + n * spread +
          kQuantCounts;
      double xor_error = std::fabs(xor_count[pi][c] - n * duty);
      double early_error = std::fabs(early_count[pi][c] - n * early);
      double sigma = std::sqrt(n * duty * (1.0 - duty)) + 1.0;
      worst = std::max(worst, xor_error / sigma);
      if (xor_error > xor_bound)
        bench.error("pi %d code %d: X %u, model %.1f, bound %.1f", pi, c,
                    xor_count[pi][c], n * duty, xor_bound);
      if (early_error > early_bound)
        bench.error("pi %d code %d: E %u, model %.1f, bound %.1f", pi, c,
                    early_count[pi][c], n * early, early_bound);
    }
}

// HANDSHAKE PROBE
ToneProbe::ToneProbe(Bench &bench_ref) : bench(bench_ref) {
  active_tone_probe = this;
}

ToneProbe::~ToneProbe() {
  if (active_tone_probe == this) active_tone_probe = nullptr;
}

void ToneProbe::forget() {
  req_rise = req_fall = 0;
  tone_req_rise = tone_req_fall = 0;
  short_req_rise = long_req_rise = 0;
  short_rise = short_fall = long_rise = long_fall = 0;
  long_rise_ps = long_fall_ps = 0.0;
}

// The bench counts an edge once its evaluation is over, so a call made
// during it belongs to the next count.
void ToneProbe::request(int level, int cmd) {
  bool high = level != 0;
  if (high && !req) req_rise = bench.clk_cycles + 1;
  if (!high && req) req_fall = bench.clk_cycles + 1;
  req = high;
  req_cmd = cmd;
}

void ToneProbe::tone_side(int req_level, int cmd, int short_level,
                          int long_level) {
  uint64_t edge = bench.tone_cycles + 1;
  bool high = req_level != 0;
  if (high && !tone_req) {
    tone_req_rise = edge;
    if (cmd == kCmdShort) short_req_rise = edge;
    if (cmd == kCmdLong) long_req_rise = edge;
  }
  if (!high && tone_req) tone_req_fall = edge;
  tone_req = high;
  tone_cmd = cmd;

  high = short_level != 0;
  if (high && !gate_short) short_rise = edge;
  if (!high && gate_short) short_fall = edge;
  gate_short = high;

  high = long_level != 0;
  if (high && !gate_long) {
    long_rise = edge;
    long_rise_ps = bench.now_ps;
  }
  if (!high && gate_long) {
    long_fall = edge;
    long_fall_ps = bench.now_ps;
  }
  gate_long = high;
}
