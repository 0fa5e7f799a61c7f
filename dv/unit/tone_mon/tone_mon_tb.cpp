#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <initializer_list>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vpmr_tone_mon.h"
#include "cal_ref.h"
#include "coverage_file.h"
#include "verilated.h"

#include "unit_runner.h"
#include "unit_report.h"

namespace {

// FIGURES OF THE NOTES
const int kShortLog2 = calref::kShortLog2;
const int kLongExtraLog2 = calref::kLongExtraLog2;
// One order a cycle, and 256 orders in under 300 cycles
const int kCheckOverhead = 300 - 256;
const uint32_t kLostLimitReset = 64;
const int kActivityDivide = 8;  // tone cycles per edge of the toggle

// BENCH
// tm_lost may trail a change of its condition by this many cycles. The note
// gives the condition, not the cycle in which the output follows it.
const int kLostSlack = 3;
const int kGiveUpErrors = 200;

// SIGNALS OF ONE CYCLE
struct Inputs {
  bool rst_n = false;
  bool gate_short = false;
  bool gate_long = false;
  bool activity = false;
  bool tone_run = true;  // tone_rst_n_sync
  int log2 = 4;
  uint32_t band_min = calref::Config().band_min;
  uint32_t band_max = calref::Config().band_max;
  int qmax = calref::Config().qmax;
  int qmax_short = calref::Config().qmax_short;
  uint32_t limit = calref::Config().ratio_limit;
  uint32_t lost_limit = kLostLimitReset;
};

struct Sample {
  uint64_t index = 0;
  Inputs in;
  bool short_done = false;
  bool long_done = false;
  bool band_ok = false;
  bool ratio_ok = false;
  bool lost = false;
  bool short_idle = false;
  bool tick = false;
  uint32_t short_count = 0;
  uint32_t long_count = 0;
};

// Two flops, cleared by the controller reset
struct SyncBit {
  bool meta = false;
  bool out = false;

  void edge(bool input) {
    out = meta;
    meta = input;
  }
};

// VERDICT MODEL
struct Verdict {
  bool is_long = false;
  uint64_t index = 0;
  uint32_t count = 0;
  bool band_ok = false;
  bool ratio_ok = false;
};

struct Closed {
  bool is_long = false;
  uint64_t fall = 0;
  uint64_t deadline = 0;
  uint32_t count = 0;
  int orders = 0;
  bool band_ok = false;
  bool ratio_ok = false;
};

bool short_band(uint32_t count, const Inputs &in) {
  calref::Config config;
  config.band_min = in.band_min;
  config.band_max = in.band_max;
  return calref::band_ok(count, config);
}

bool ratio_passes(uint32_t count, int k_log2, int qmax, uint32_t limit) {
  return calref::ratio_reject_order(count, k_log2, qmax, limit) == 0;
}

bool short_ratio(uint32_t count, const Inputs &in) {
  return ratio_passes(count, kShortLog2, in.qmax_short, in.limit);
}

bool long_ratio(uint32_t count, const Inputs &in) {
  return ratio_passes(count, in.log2 + kLongExtraLog2, in.qmax, in.limit);
}

// DELAYS OF tm_lost
struct Delay {
  const char *name;
  int low = 1 << 30;
  int high = -1;
  int seen = 0;

  explicit Delay(const char *label) : name(label) {}

  void add(int cycles) {
    low = std::min(low, cycles);
    high = std::max(high, cycles);
    seen++;
  }

  void print() const {
    if (seen == 0) {
      std::printf("  %s: none\n", name);
    } else {
      std::printf("  %s: %d to %d cycles over %d changes\n", name, low, high, seen);
    }
  }
};

enum Level { kLow, kHigh, kOpen };
enum LostChange { kQuietRise, kToneRise, kTickFall, kToneFall, kNoChange };

// CHECKER
// Follows the monitor as the design note describes it, from the inputs
// alone, and compares every output in every cycle.
class Checker {
 public:
  std::vector<Verdict> verdicts;
  uint64_t ticks = 0;
  uint64_t rising_ticks = 0;
  uint64_t falling_ticks = 0;
  uint64_t long_only_cycles = 0;  // only a long check outstanding, no short gate
  uint64_t long_only_idle = 0;
  int idle_at_verdict_high = 0;
  int idle_at_verdict_low = 0;
  int overtaken = 0;  // verdicts due when a later window had closed
  uint64_t lost_open_high = 0;  // cycles in which the notes leave tm_lost open
  uint64_t lost_open_low = 0;
  Delay quiet_rise{"rise after a quiet toggle"};
  Delay tone_rise{"rise on the tone-domain reset"};
  Delay tick_fall{"fall after an edge of the toggle"};
  Delay tone_fall{"fall at the end of the tone-domain reset"};

  explicit Checker(Report &report) : report_(report) {}

  bool busy() const { return !closed_.empty(); }
  bool short_due() const {
    for (const Closed &window : closed_)
      if (!window.is_long) return true;
    return false;
  }

  void observe(const Sample &cur) {
    report_.now = cur.index;
    if (!cur.in.rst_n) {
      in_reset(cur);
      return;
    }
    if (!released_) {
      released_ = true;
      release_index_ = cur.index;
    }

    bool short_now = gate_short_.out;
    bool long_now = gate_long_.out;
    if (short_now) short_run_ = short_before_ ? short_run_ + 1 : 1;
    if (long_now) long_run_ = long_before_ ? long_run_ + 1 : 1;

    bool short_verdict = check_verdicts(cur);
    if (!short_now && short_before_) close_window(false, short_run_, cur.in);
    if (!long_now && long_before_) close_window(true, long_run_, cur.in);
    check_idle(cur, short_now, short_verdict);
    check_tick(cur);
    check_lost(cur);

    short_before_ = short_now;
    long_before_ = long_now;
    activity_before_ = activity_.out;
    gate_short_.edge(cur.in.gate_short);
    gate_long_.edge(cur.in.gate_long);
    activity_.edge(cur.in.activity);
    tone_run_.edge(cur.in.tone_run);
  }

  int finish() {
    if (lost_open_high != 0 || lost_open_low != 0)
      std::printf("  tm_lost where the notes leave it open: high in %llu cycles, low in %llu\n",
                  static_cast<unsigned long long>(lost_open_high), static_cast<unsigned long long>(lost_open_low));
    quiet_rise.print();
    tone_rise.print();
    tick_fall.print();
    tone_fall.print();
    // The count alone decides these two, so each must come at a fixed delay.
    for (const Delay *delay : {&quiet_rise, &tick_fall})
      if (delay->seen != 0 && delay->low != delay->high)
        report_.error("tm_lost %s varies from %d to %d cycles", delay->name, delay->low, delay->high);
    if (idle_at_verdict_high != 0 || idle_at_verdict_low != 0)
      std::printf("  tm_short_idle in the cycle of a short verdict: high %d times, low %d times\n",
                  idle_at_verdict_high, idle_at_verdict_low);
    if (idle_at_verdict_high != 0 && idle_at_verdict_low != 0)
      report_.error("tm_short_idle differs between cycles of a short verdict");
    return report_.errors;
  }

 private:
  Report &report_;
  SyncBit gate_short_;
  SyncBit gate_long_;
  SyncBit activity_;
  SyncBit tone_run_;
  bool short_before_ = false;
  bool long_before_ = false;
  bool activity_before_ = false;
  uint32_t short_run_ = 0;
  uint32_t long_run_ = 0;
  std::vector<Closed> closed_;
  bool released_ = false;
  uint64_t release_index_ = 0;
  uint64_t tone_release_index_ = 0;  // synchronized end of the tone-domain reset
  bool have_tick_ = false;
  uint64_t last_tick_ = 0;
  Level levels_[kLostSlack + 1] = {kHigh, kHigh, kHigh, kHigh};
  bool watching_ = false;
  LostChange watch_kind_ = kNoChange;
  uint64_t watch_from_ = 0;
  bool tone_run_before_ = false;

  void in_reset(const Sample &cur) {
    if (cur.short_done || cur.long_done) report_.error("verdict pulse during rst_n");
    if (cur.tick) report_.error("tm_tick during rst_n");
    if (!cur.lost) report_.error("tm_lost low during rst_n");
    if (!cur.short_idle) report_.error("tm_short_idle low during rst_n");
    gate_short_ = SyncBit();
    gate_long_ = SyncBit();
    activity_ = SyncBit();
    tone_run_ = SyncBit();
    short_before_ = long_before_ = activity_before_ = false;
    short_run_ = long_run_ = 0;
    closed_.clear();
    released_ = false;
    have_tick_ = false;
    for (Level &level : levels_) level = kHigh;
    watching_ = false;
    tone_run_before_ = false;
  }

  // VERDICTS
  bool check_verdicts(const Sample &cur) {
    if (cur.short_done && cur.long_done)
      report_.error("short and long verdicts in one cycle, which share tm_band_ok and tm_ratio_ok");
    bool short_verdict = false;
    for (int kind = 0; kind < 2; kind++) {
      bool is_long = kind == 1;
      bool done = is_long ? cur.long_done : cur.short_done;
      if (!done) continue;
      const char *name = is_long ? "long" : "short";
      uint32_t count = is_long ? cur.long_count : cur.short_count;
      verdicts.push_back({is_long, cur.index, count, cur.band_ok, cur.ratio_ok});
      auto window = std::find_if(closed_.begin(), closed_.end(),
                                 [is_long](const Closed &closed) { return closed.is_long == is_long; });
      if (window == closed_.end()) {
        report_.error("tm_%s_done with no %s window closed", name, name);
        continue;
      }
      // The notes do not say what the verdict of a window shows once a later
      // window of the same kind has closed before it, so only its presence
      // is checked then.
      auto newest = std::find_if(closed_.rbegin(), closed_.rend(),
                                 [is_long](const Closed &closed) { return closed.is_long == is_long; });
      if (&*newest != &*window) {
        overtaken++;
        std::printf("  %s verdict of a window of %u cycles after a later one of %u closed: count %u, band %d, "
                    "ratio %d\n",
                    name, window->count, newest->count, count, cur.band_ok, cur.ratio_ok);
      } else {
        if (count != window->count)
          report_.error("%s count %u, the synchronized gate was high for %u cycles", name, count, window->count);
        if (cur.band_ok != window->band_ok)
          report_.error("%s verdict: tm_band_ok %d for count %u, expected %d", name, cur.band_ok, window->count,
                        window->band_ok);
        if (cur.ratio_ok != window->ratio_ok)
          report_.error("%s verdict: tm_ratio_ok %d for count %u at %d orders, expected %d", name, cur.ratio_ok,
                        window->count, window->orders, window->ratio_ok);
      }
      if (!is_long) short_verdict = true;
      closed_.erase(window);
    }

    for (auto window = closed_.begin(); window != closed_.end();) {
      if (cur.index > window->deadline) {
        report_.error("no verdict for the %s window of %u cycles closed at cycle %llu",
                      window->is_long ? "long" : "short", window->count,
                      static_cast<unsigned long long>(window->fall));
        window = closed_.erase(window);
      } else {
        ++window;
      }
    }
    return short_verdict;
  }

  // The bound allows for every check still due, in any order.
  void close_window(bool is_long, uint32_t count, const Inputs &in) {
    Closed window;
    window.is_long = is_long;
    window.fall = report_.now;
    window.count = count;
    window.orders = is_long ? in.qmax : in.qmax_short;
    window.band_ok = is_long || short_band(count, in);
    window.ratio_ok = is_long ? long_ratio(count, in) : short_ratio(count, in);
    uint64_t work = static_cast<uint64_t>(window.orders + kCheckOverhead);
    for (const Closed &other : closed_) work += static_cast<uint64_t>(other.orders + kCheckOverhead);
    window.deadline = window.fall + work;
    closed_.push_back(window);
  }

  // SHORT IDLE
  // The note leaves open whether the check still counts as running in the
  // cycle of its verdict, so that cycle may show either level.
  void check_idle(const Sample &cur, bool short_now, bool short_verdict) {
    bool gate_quiet = !short_now && !short_before_;
    bool expected = gate_quiet && !short_due();
    if (expected && short_verdict) {
      if (cur.short_idle) {
        idle_at_verdict_high++;
      } else {
        idle_at_verdict_low++;
      }
      return;
    }
    if (cur.short_idle != expected)
      report_.error("tm_short_idle %d, expected %d (synchronized gate %d, the cycle before %d, short check due %d)",
                    cur.short_idle, expected, short_now, short_before_, short_due());
    if (expected && busy()) {
      long_only_cycles++;
      if (cur.short_idle) long_only_idle++;
    }
  }

  // TICK
  void check_tick(const Sample &cur) {
    bool edge = activity_.out != activity_before_;
    if (cur.tick != edge)
      report_.error("tm_tick %d, the synchronized toggle went from %d to %d", cur.tick, activity_before_,
                    activity_.out);
    if (!edge) return;
    ticks++;
    if (activity_.out) {
      rising_ticks++;
    } else {
      falling_ticks++;
    }
    have_tick_ = true;
    last_tick_ = cur.index;
  }

  // LOST
  // The notes do not say where the count starts after rst_n, so until the
  // first edge the level is left open until LOST_LIMIT + 1 cycles have
  // passed. The reset term and the count term may each trail by up to
  // kLostSlack cycles, so a count that has passed the limit as the
  // tone-domain reset ends is left open for that long.
  Level lost_level(const Sample &cur) const {
    uint64_t limit = cur.in.lost_limit;
    if (!tone_run_.out) return kHigh;
    Level level = kOpen;
    if (have_tick_) {
      level = cur.index - last_tick_ > limit ? kHigh : kLow;
    } else if (cur.index - release_index_ > limit + 1) {
      level = kHigh;
    }
    if (level == kHigh && cur.index - tone_release_index_ < kLostSlack) return kOpen;
    return level;
  }

  void check_lost(const Sample &cur) {
    bool tone_changed = tone_run_.out != tone_run_before_;
    tone_run_before_ = tone_run_.out;
    if (tone_changed && tone_run_.out) tone_release_index_ = cur.index;
    Level level = lost_level(cur);
    Level before = levels_[0];
    bool was_settled = true;
    for (Level older : levels_) was_settled = was_settled && older == before;
    for (int slot = kLostSlack; slot > 0; slot--) levels_[slot] = levels_[slot - 1];
    levels_[0] = level;

    if (level == kOpen) {
      if (cur.lost) {
        lost_open_high++;
      } else {
        lost_open_low++;
      }
    }

    bool settled = true;
    for (Level older : levels_) settled = settled && older == level;
    if (settled && level != kOpen && cur.lost != (level == kHigh))
      report_.error("tm_lost %d, its condition has been %d for %d cycles (limit %u, tone reset %d)", cur.lost,
                    level == kHigh, kLostSlack + 1, cur.in.lost_limit, !tone_run_.out);

    // Delays are taken only from a level that tm_lost had time to follow.
    if (level != before) {
      watching_ = false;
      if (was_settled && before == kLow && level == kHigh) {
        watching_ = true;
        watch_kind_ = tone_changed ? kToneRise : kQuietRise;
      } else if (was_settled && before == kHigh && level == kLow) {
        watching_ = true;
        watch_kind_ = tone_changed ? kToneFall : kTickFall;
      }
      watch_from_ = cur.index;
    }
    if (!watching_) return;
    bool target = watch_kind_ == kQuietRise || watch_kind_ == kToneRise;
    if (cur.lost != target) return;
    int delay = static_cast<int>(cur.index - watch_from_);
    if (watch_kind_ == kQuietRise) quiet_rise.add(delay);
    if (watch_kind_ == kToneRise) tone_rise.add(delay);
    if (watch_kind_ == kTickFall) tick_fall.add(delay);
    if (watch_kind_ == kToneFall) tone_fall.add(delay);
    watching_ = false;
  }
};

// BENCH
class Bench {
 public:
  Report report;
  std::mt19937_64 rng;
  Inputs in;
  Checker checker;
  Sample last;
  uint64_t cycles = 1;

  // tone activity: a toggle every gap_min to gap_max cycles while running
  bool activity_on = false;
  int gap_min = 7;
  int gap_max = 10;
  uint64_t toggles = 0;
  uint64_t dut_ticks = 0;
  uint64_t lost_rises = 0;

  explicit Bench(uint64_t seed) : rng(seed), checker(report) {
    context_.reset(new VerilatedContext);
    std::string seed_arg = "+verilator+seed+" + std::to_string(seed % 1000000 + 1);
    const char *args[] = {"tone_mon", "+verilator+rand+reset+2", seed_arg.c_str()};
    context_->commandArgs(3, args);
    context_->fatalOnError(false);
    top_.reset(new Vpmr_tone_mon(context_.get()));
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
  }

  ~Bench() {
    top_->final();
    pmr_write_coverage(context_.get());
  }

  bool ok() const { return report.errors < kGiveUpErrors; }

  int result() {
    std::printf("  %llu cycles, %zu verdicts, %llu ticks (%llu rising), %llu toggles driven, %llu cycles with only a "
                "long check due\n",
                static_cast<unsigned long long>(cycles), checker.verdicts.size(),
                static_cast<unsigned long long>(checker.ticks), static_cast<unsigned long long>(checker.rising_ticks),
                static_cast<unsigned long long>(toggles), static_cast<unsigned long long>(checker.long_only_cycles));
    unsigned failures = context_->errorCount();
    if (failures != 0) std::printf("  ERROR %u bound assertion failures\n", failures);
    return checker.finish() + static_cast<int>(failures);
  }

  // Inputs change half a period away from the rising edge of clk.
  void tick() {
    drive_activity();
    apply();
    top_->clk = 0;
    top_->eval();
    Sample sample = capture();
    checker.observe(sample);
    if (sample.tick) dut_ticks++;
    if (sample.lost && !last.lost && sample.in.rst_n) lost_rises++;
    last = sample;
    top_->clk = 1;
    top_->eval();
    cycles++;
  }

  void run(uint64_t count) {
    for (uint64_t cycle = 0; cycle < count && ok(); cycle++) tick();
  }

  bool run_until(const std::function<bool()> &condition, uint64_t max_cycles) {
    for (uint64_t cycle = 0; cycle < max_cycles && ok(); cycle++) {
      tick();
      if (condition()) return true;
    }
    return false;
  }

  void power_on() {
    in.rst_n = false;
    run(4);
    in.rst_n = true;
    run(4);
  }

  // The first gap counts from the last toggle as well.
  void start_activity(int low, int high) {
    gap_min = low;
    gap_max = high;
    activity_on = true;
    until_toggle_ = std::max(1, pick(low, high) - since_toggle_);
  }

  int pick(int low, int high) { return low + static_cast<int>(rng() % static_cast<uint64_t>(high - low + 1)); }

  // A gate high for exactly `length` cycles
  void short_window(uint32_t length) {
    in.gate_short = true;
    run(length);
    in.gate_short = false;
  }

  void long_window(uint32_t length) {
    in.gate_long = true;
    run(length);
    in.gate_long = false;
  }

  // Runs until every closed window has had its verdict, and a little on.
  void settle() {
    run(3);
    if (!run_until([this] { return !checker.busy(); }, 4000)) report.error("verdicts still due");
    run(4);
  }

  // cycles a toggle takes through the synchronizer and its edge detector
  void flush_activity() { run(4); }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vpmr_tone_mon> top_;
  int until_toggle_ = 0;
  int since_toggle_ = 0;

  void drive_activity() {
    since_toggle_++;
    if (!activity_on || !in.tone_run) return;
    if (--until_toggle_ > 0) return;
    in.activity = !in.activity;
    toggles++;
    since_toggle_ = 0;
    until_toggle_ = pick(gap_min, gap_max);
  }

  void apply() {
    top_->rst_n = in.rst_n;
    top_->cc_gate_short = in.gate_short;
    top_->cc_gate_long = in.gate_long;
    top_->cc_activity = in.activity;
    top_->tone_rst_n_sync = in.tone_run;
    top_->cfg_log2 = static_cast<uint8_t>(in.log2);
    top_->cfg_band_min = in.band_min;
    top_->cfg_band_max = in.band_max;
    top_->cfg_qmax = static_cast<uint16_t>(in.qmax);
    top_->cfg_qmax_short = static_cast<uint16_t>(in.qmax_short);
    top_->cfg_limit = static_cast<uint16_t>(in.limit);
    top_->cfg_lost_limit = static_cast<uint16_t>(in.lost_limit);
  }

  Sample capture() const {
    Sample sample;
    sample.index = cycles;
    sample.in = in;
    sample.short_done = top_->tm_short_done;
    sample.long_done = top_->tm_long_done;
    sample.band_ok = top_->tm_band_ok;
    sample.ratio_ok = top_->tm_ratio_ok;
    sample.lost = top_->tm_lost;
    sample.short_idle = top_->tm_short_idle;
    sample.tick = top_->tm_tick;
    sample.short_count = top_->tm_short_count;
    sample.long_count = top_->tm_long_count;
    return sample;
  }
};

void expect(Bench &bench, bool condition, const char *what) {
  if (!condition) bench.report.error("%s", what);
}

// COUNTS FOR THE RATIO CHECK
// Lowest order at which the check of a count rejects it, 0 when every order
// up to qmax passes
int reject_order(uint32_t count, int k_log2, int qmax, uint32_t limit) {
  return calref::ratio_reject_order(count, k_log2, qmax, limit);
}

// Scans [low, high] from a random point for a count that meets `wanted`.
bool find_count(Bench &bench, uint32_t low, uint32_t high, const std::function<bool(uint32_t)> &wanted,
                const char *what, uint32_t *count) {
  uint32_t span = high - low + 1;
  uint32_t start = static_cast<uint32_t>(bench.rng() % span);
  for (uint32_t step = 0; step < span; step++) {
    uint32_t candidate = low + (start + step) % span;
    if (wanted(candidate)) {
      *count = candidate;
      return true;
    }
  }
  bench.report.error("no count in %u to %u %s", low, high, what);
  return false;
}

// a count whose check first rejects at `order`, or passes every order up
// to `qmax` when `order` is 0
bool find_order(Bench &bench, uint32_t low, uint32_t high, int k_log2, int qmax, uint32_t limit, int order,
                uint32_t *count) {
  char what[96];
  std::snprintf(what, sizeof what, "first rejected at order %d of %d (K %d, limit %u)", order, qmax, k_log2, limit);
  return find_count(
      bench, low, high, [=](uint32_t candidate) { return reject_order(candidate, k_log2, qmax, limit) == order; },
      what, count);
}

struct Planned {
  bool is_long;
  uint32_t count;
  bool band_ok;
  bool ratio_ok;
};

// Drives each window after a short gap, waits for its verdict and compares
// the verdicts with the plan.
void run_plan(Bench &bench, const Planned &plan, const Inputs &settings) {
  bench.in.log2 = settings.log2;
  bench.in.band_min = settings.band_min;
  bench.in.band_max = settings.band_max;
  bench.in.qmax = settings.qmax;
  bench.in.qmax_short = settings.qmax_short;
  bench.in.limit = settings.limit;
  bench.run(static_cast<uint64_t>(bench.pick(3, 20)));
  size_t before = bench.checker.verdicts.size();
  if (plan.is_long) {
    bench.long_window(plan.count);
  } else {
    bench.short_window(plan.count);
  }
  bench.settle();
  const std::vector<Verdict> &seen = bench.checker.verdicts;
  if (seen.size() != before + 1) {
    bench.report.error("%zu verdicts for one %s window of %u cycles", seen.size() - before,
                       plan.is_long ? "long" : "short", plan.count);
    return;
  }
  const Verdict &verdict = seen.back();
  if (verdict.is_long != plan.is_long || verdict.count != plan.count || verdict.band_ok != plan.band_ok ||
      verdict.ratio_ok != plan.ratio_ok)
    bench.report.error("%s window of %u cycles gave %s count %u band %d ratio %d, planned band %d ratio %d",
                       plan.is_long ? "long" : "short", plan.count, verdict.is_long ? "long" : "short",
                       verdict.count, verdict.band_ok, verdict.ratio_ok, plan.band_ok, plan.ratio_ok);
}

// CASES
// Short windows: the band at both edges, the ratio check at its last order
// and one past it for several QMAX_SHORT, and windows of a tone near the
// clock at the reset settings.
int test_short_count(uint64_t seed) {
  Bench bench(seed);
  bench.power_on();
  bench.start_activity(6, 10);
  int planned = 0;

  Inputs small;
  small.band_min = 300;
  small.band_max = 420;
  small.qmax_short = 0;
  for (uint32_t count : {299u, 300u, 420u, 421u, 1u, 2u, 5000u}) {
    run_plan(bench, {false, count, short_band(count, small), true}, small);
    planned++;
  }

  for (int qmax : {1, 2, 8, 64}) {
    Inputs settings = small;
    settings.qmax_short = qmax;
    uint32_t count = 0;
    if (find_order(bench, 200, 9000, kShortLog2, qmax, settings.limit, qmax, &count)) {
      run_plan(bench, {false, count, short_band(count, settings), false}, settings);
      planned++;
    }
    if (find_order(bench, 200, 9000, kShortLog2, qmax + 1, settings.limit, qmax + 1, &count)) {
      run_plan(bench, {false, count, short_band(count, settings), true}, settings);
      planned++;
    }
  }

  // At K = 16 no count from 200 to 9,000 is first rejected at order 300 or
  // 511 exactly. These take one rejected late, at an order that a check
  // stopped early would not reach, and one that passes every order.
  for (int qmax : {300, 511}) {
    Inputs settings = small;
    settings.qmax_short = qmax;
    settings.limit = 0;
    int least = qmax == 300 ? 150 : 200;
    char what[96];
    std::snprintf(what, sizeof what, "first rejected at order %d or later of %d", least, qmax);
    uint32_t count = 0;
    auto late = [=](uint32_t candidate) {
      return reject_order(candidate, kShortLog2, qmax, settings.limit) >= least;
    };
    if (find_count(bench, 200, 9000, late, what, &count)) {
      run_plan(bench, {false, count, short_band(count, settings), false}, settings);
      planned++;
    }
    if (find_order(bench, 200, 9000, kShortLog2, qmax, settings.limit, 0, &count)) {
      run_plan(bench, {false, count, short_band(count, settings), true}, settings);
      planned++;
    }
  }

  Inputs reset;
  for (int order : {0, 0, 1, 3, 8}) {
    uint32_t count = 0;
    if (find_order(bench, reset.band_min, reset.band_max, kShortLog2, reset.qmax_short, reset.limit, order, &count)) {
      run_plan(bench, {false, count, true, order == 0}, reset);
      planned++;
    }
  }
  for (uint32_t count : {reset.band_min - 1, reset.band_max + 1}) {
    run_plan(bench, {false, count, false, short_ratio(count, reset)}, reset);
    planned++;
  }

  std::printf("  %d short windows\n", planned);
  expect(bench, static_cast<int>(bench.checker.verdicts.size()) == planned, "verdict count differs from windows");
  return bench.result();
}

// Long windows for L of 4 to 15 at several QMAX, with a band that no long
// count meets, so that tm_band_ok must come from the long verdict alone.
int test_long_count(uint64_t seed) {
  Bench bench(seed);
  bench.power_on();
  bench.start_activity(6, 10);
  int planned = 0;

  Inputs settings;
  settings.band_min = 100000;
  settings.band_max = 110000;
  struct Point {
    int log2;
    int qmax;
  };
  const Point points[] = {{4, 1}, {5, 8}, {6, 16}, {8, 64}, {9, 128}, {11, 256}, {12, 511}, {14, 511}, {15, 300}};
  for (const Point &point : points) {
    settings.log2 = point.log2;
    settings.qmax = point.qmax;
    int k_log2 = point.log2 + kLongExtraLog2;
    uint32_t count = 0;
    if (find_order(bench, 2000, 70000, k_log2, point.qmax, settings.limit, point.qmax, &count)) {
      run_plan(bench, {true, count, true, false}, settings);
      planned++;
    }
    if (find_order(bench, 2000, 70000, k_log2, point.qmax + 1, settings.limit, point.qmax + 1, &count)) {
      run_plan(bench, {true, count, true, true}, settings);
      planned++;
    }
    if (find_order(bench, 2000, 70000, k_log2, point.qmax, settings.limit, 1, &count)) {
      run_plan(bench, {true, count, true, false}, settings);
      planned++;
    }
  }

  // QMAX 0 tests no order
  settings.log2 = 4;
  settings.qmax = 0;
  uint32_t count = 0;
  if (find_order(bench, 2000, 6000, 4 + kLongExtraLog2, 1, settings.limit, 1, &count)) {
    run_plan(bench, {true, count, true, true}, settings);
    planned++;
  }

  // a tone near the clock: 2,048 and 32,768 tone cycles
  settings.qmax = 256;
  settings.log2 = 4;
  run_plan(bench, {true, 2131, true, long_ratio(2131, settings)}, settings);
  settings.log2 = 8;
  settings.qmax = 64;
  run_plan(bench, {true, 34079, true, long_ratio(34079, settings)}, settings);
  planned += 2;

  std::printf("  %d long windows\n", planned);
  expect(bench, static_cast<int>(bench.checker.verdicts.size()) == planned, "verdict count differs from windows");
  return bench.result();
}

// tm_short_idle cycle by cycle: a short count that waits behind a long
// check of 511 orders, for long falls 6 cycles before to 6 after the short
// fall, a long check with no short window, back-to-back short windows and a
// short window that opens while the check of the one before runs.
int test_short_idle(uint64_t seed) {
  Bench bench(seed);
  bench.power_on();
  bench.start_activity(6, 10);
  bench.in.qmax = 511;
  bench.in.qmax_short = 8;
  bench.in.log2 = 6;

  int waits = 0;
  for (int lead = -6; lead <= 6 && bench.ok(); lead++) {
    size_t before = bench.checker.verdicts.size();
    bench.in.gate_long = true;
    bench.run(50);
    bench.in.gate_short = true;
    bench.run(400);
    // lead > 0: the long gate falls that many cycles before the short gate
    // the synchronized gate shows a change two cycles after the input
    uint64_t short_fall = 0;
    if (lead > 0) {
      bench.in.gate_long = false;
      bench.run(static_cast<uint64_t>(lead));
      bench.in.gate_short = false;
      short_fall = bench.cycles + 2;
    } else {
      bench.in.gate_short = false;
      short_fall = bench.cycles + 2;
      bench.run(static_cast<uint64_t>(-lead));
      bench.in.gate_long = false;
    }
    bench.settle();
    const std::vector<Verdict> &seen = bench.checker.verdicts;
    if (seen.size() != before + 2) {
      bench.report.error("%zu verdicts for a short and a long window", seen.size() - before);
      continue;
    }
    const Verdict *short_verdict = seen[before].is_long ? &seen[before + 1] : &seen[before];
    const Verdict *long_verdict = seen[before].is_long ? &seen[before] : &seen[before + 1];
    if (short_verdict->is_long || !long_verdict->is_long) {
      bench.report.error("two verdicts of one kind");
      continue;
    }
    if (lead > 0) {
      // One order a cycle: the long check of 511 orders holds the checker
      // for at least 511 cycles after its fall.
      if (short_verdict->index < long_verdict->index)
        bench.report.error("short verdict before the long check that started %d cycles earlier", lead);
      if (short_verdict->index < short_fall + 511 - static_cast<uint64_t>(lead))
        bench.report.error("short verdict %llu cycles after its fall, behind a long check of 511 orders",
                           static_cast<unsigned long long>(short_verdict->index - short_fall));
      waits++;
    }
    bench.run(static_cast<uint64_t>(bench.pick(5, 30)));
  }

  // a long check alone
  uint64_t idle_before = bench.checker.long_only_idle;
  uint64_t only_before = bench.checker.long_only_cycles;
  bench.long_window(3000);
  bench.settle();
  uint64_t only = bench.checker.long_only_cycles - only_before;
  std::printf("  %llu cycles of a long check alone, idle high in %llu\n", static_cast<unsigned long long>(only),
              static_cast<unsigned long long>(bench.checker.long_only_idle - idle_before));
  expect(bench, only >= 511, "the long check alone ran for fewer cycles than its orders");
  expect(bench, bench.checker.long_only_idle - idle_before == only, "tm_short_idle low while only a long check ran");

  // back-to-back short windows, low for 1 to 3 cycles between
  for (int gap = 1; gap <= 3 && bench.ok(); gap++) {
    size_t before = bench.checker.verdicts.size();
    bench.short_window(700);
    bench.run(static_cast<uint64_t>(gap));
    bench.short_window(650);
    bench.settle();
    const std::vector<Verdict> &seen = bench.checker.verdicts;
    if (seen.size() != before + 2 || seen[before].count != 700 || seen[before + 1].count != 650)
      bench.report.error("short windows of 700 and 650 cycles %d cycles apart not counted apart", gap);
  }

  // a window that opens while the check of the last one runs
  bench.in.qmax_short = 511;
  bench.in.limit = 0;
  bench.in.band_min = 400;
  bench.in.band_max = 600;
  size_t before = bench.checker.verdicts.size();
  bench.short_window(500);
  bench.run(20);
  bench.short_window(300);
  bench.settle();
  expect(bench, bench.checker.verdicts.size() == before + 2, "two short windows gave no two verdicts");
  expect(bench, bench.checker.overtaken == 1, "the second window did not close during the first check");

  expect(bench, waits == 6, "not every lead ran");
  return bench.result();
}

// One tm_tick per edge of the toggle, both ways, at gaps of 1 to 12 cycles
int test_tick(uint64_t seed) {
  Bench bench(seed);
  bench.power_on();
  bench.start_activity(1, 12);
  bench.run(5000);
  bench.start_activity(1, 2);
  bench.run(500);
  bench.start_activity(kActivityDivide, kActivityDivide);
  bench.run(500);
  bench.activity_on = false;
  bench.flush_activity();
  bench.run(50);
  std::printf("  %llu toggles driven, %llu tm_tick pulses (%llu rising, %llu falling edges)\n",
              static_cast<unsigned long long>(bench.toggles), static_cast<unsigned long long>(bench.dut_ticks),
              static_cast<unsigned long long>(bench.checker.rising_ticks),
              static_cast<unsigned long long>(bench.checker.falling_ticks));
  expect(bench, bench.dut_ticks == bench.toggles, "tm_tick pulses differ from edges of the toggle");
  expect(bench, bench.checker.rising_ticks > 100 && bench.checker.falling_ticks > 100, "too few edges of each kind");
  return bench.result();
}

// tm_lost against LOST_LIMIT: gaps one short of a loss and just long
// enough, a stopped toggle for several limits up to 65,535, the return of
// the toggle and the tone-domain reset.
int test_lost(uint64_t seed) {
  Bench bench(seed);
  bench.in.lost_limit = 40;
  bench.power_on();

  for (uint32_t limit : {40u, 200u, 1000u, 65535u}) {
    if (!bench.ok()) break;
    bench.in.lost_limit = limit;
    int span = static_cast<int>(std::min<uint32_t>(limit, 12));
    bench.start_activity(1, span);
    bench.run(std::max<uint64_t>(3 * limit, 600));
    expect(bench, !bench.last.lost, "tm_lost high with the toggle running inside the limit");

    // a toggle unchanged for exactly the limit, then for one more cycle
    if (limit <= 1000) {
      uint64_t rises = bench.lost_rises;
      bench.start_activity(static_cast<int>(limit) + 1, static_cast<int>(limit) + 1);
      bench.run(5 * (limit + 1));
      if (bench.lost_rises != rises) bench.report.error("tm_lost rose with edges %u cycles apart, limit %u", limit + 1, limit);
      rises = bench.lost_rises;
      bench.start_activity(static_cast<int>(limit) + 2, static_cast<int>(limit) + 2);
      bench.run(1);
      uint64_t toggles = bench.toggles;
      bench.run(5 * (limit + 2) + 3);
      uint64_t stretches = bench.toggles - toggles - 1;
      bench.run(kLostSlack + 4);
      if (bench.lost_rises - rises < stretches)
        bench.report.error("%llu rises of tm_lost for %llu stretches of %u cycles without an edge, limit %u",
                           static_cast<unsigned long long>(bench.lost_rises - rises),
                           static_cast<unsigned long long>(stretches), limit + 1, limit);
      bench.start_activity(1, span);
      bench.run(100);
    }

    // stopped toggle
    uint64_t rises = bench.lost_rises;
    bench.activity_on = false;
    bench.run(static_cast<uint64_t>(limit) + 30);
    if (bench.lost_rises == rises || !bench.last.lost)
      bench.report.error("tm_lost did not rise with the toggle stopped for %u cycles past a limit of %u", limit + 30,
                         limit);
    bench.start_activity(1, 3);
    if (!bench.run_until([&bench] { return !bench.last.lost; }, 20))
      bench.report.error("tm_lost still high 20 cycles after the toggle resumed, limit %u", limit);
  }

  // tone-domain reset with the toggle running
  bench.in.lost_limit = kLostLimitReset;
  bench.start_activity(kActivityDivide - 1, kActivityDivide + 1);
  bench.run(300);
  // Every input value held for a cycle passes the synchronizer in this
  // bench, so even a reset of one cycle must show.
  for (int length : {1, 2, 5, 60, 200}) {
    uint64_t rises = bench.lost_rises;
    bench.in.tone_run = false;
    bench.in.activity = false;  // the tone-domain reset clears the divider
    bench.run(static_cast<uint64_t>(length));
    bench.in.tone_run = true;
    bench.run(kLostSlack + 2);
    if (bench.lost_rises == rises) bench.report.error("no tm_lost for a tone-domain reset of %d cycles", length);
    if (!bench.run_until([&bench] { return !bench.last.lost; }, 40))
      bench.report.error("tm_lost still high 40 cycles after a tone-domain reset of %d cycles", length);
    bench.run(200);
  }
  bench.in.tone_run = false;
  bench.run(10);
  expect(bench, bench.last.lost, "tm_lost low in a tone-domain reset");
  bench.in.tone_run = true;
  bench.run(100);

  // a toggle that stays still after the tone-domain reset
  bench.activity_on = false;
  bench.in.tone_run = false;
  bench.run(200);
  bench.in.tone_run = true;
  uint64_t rises = bench.lost_rises;
  bench.run(150);
  expect(bench, bench.last.lost && bench.lost_rises == rises, "tm_lost fell after a tone-domain reset with no edge");
  bench.start_activity(kActivityDivide - 1, kActivityDivide + 1);
  if (!bench.run_until([&bench] { return !bench.last.lost; }, 20))
    bench.report.error("tm_lost still high 20 cycles after the toggle resumed");
  bench.run(100);

  // reset value
  bench.in.rst_n = false;
  bench.run(3);
  expect(bench, bench.last.lost, "tm_lost low in rst_n");
  bench.in.rst_n = true;
  bench.run(200);
  return bench.result();
}

// A gate that is high as rst_n is released is counted as a window that
// opens at the release, and a check cut by rst_n gives no verdict.
int test_reset_window(uint64_t seed) {
  Bench bench(seed);
  bench.power_on();
  bench.start_activity(6, 10);
  bench.in.qmax_short = 64;
  bench.in.band_min = 100;
  bench.in.band_max = 200;

  for (int trial = 0; trial < 12 && bench.ok(); trial++) {
    bool long_gate = trial % 3 == 2;
    bool rise_in_reset = trial % 2 == 1;
    uint32_t after = static_cast<uint32_t>(bench.pick(60, 400));
    bool &gate = long_gate ? bench.in.gate_long : bench.in.gate_short;

    if (!rise_in_reset) {
      gate = true;
      bench.run(static_cast<uint64_t>(bench.pick(10, 300)));
    }
    bench.in.rst_n = false;
    bench.run(static_cast<uint64_t>(bench.pick(1, 4)));
    gate = true;
    size_t before = bench.checker.verdicts.size();
    bench.in.rst_n = true;
    uint64_t release = bench.cycles;
    bench.run(after);
    gate = false;
    uint64_t fall = bench.cycles;

    // the first two cycles after the release show the cleared synchronizer
    bench.settle();
    const std::vector<Verdict> &seen = bench.checker.verdicts;
    if (seen.size() != before + 1) {
      bench.report.error("%zu verdicts for a gate high across rst_n", seen.size() - before);
      continue;
    }
    const Verdict &verdict = seen.back();
    if (verdict.is_long != long_gate || verdict.count != fall - release)
      bench.report.error("%s gate high across rst_n: count %u, expected the %llu cycles after the release",
                         long_gate ? "long" : "short", verdict.count,
                         static_cast<unsigned long long>(fall - release));
    bench.run(static_cast<uint64_t>(bench.pick(5, 40)));
  }

  // a check cut by rst_n gives no verdict
  bench.in.qmax_short = 511;
  bench.in.limit = 0;
  for (int offset : {1, 2, 3, 100, 400}) {
    size_t before = bench.checker.verdicts.size();
    bench.short_window(300);
    bench.run(static_cast<uint64_t>(offset));
    bench.in.rst_n = false;
    bench.run(2);
    bench.in.rst_n = true;
    bench.run(700);
    if (bench.checker.verdicts.size() != before)
      bench.report.error("verdict after rst_n cut a check %d cycles after the fall", offset);
  }
  return bench.result();
}

struct TestCase {
  const char *name;
  int (*run)(uint64_t);
};

const TestCase kTests[] = {
    {"short_count", test_short_count}, {"long_count", test_long_count}, {"short_idle", test_short_idle},
    {"tick", test_tick},               {"lost", test_lost},             {"reset_window", test_reset_window},
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  return run_unit_cases(argc, argv, kTests);
}
