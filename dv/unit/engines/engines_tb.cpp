#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vpmr_engines_tb.h"
#include "coverage_file.h"
#include "verilated.h"

#include "unit_runner.h"

namespace {

// LANES AND INTERPOLATORS
const int kLanes = 4;
const int kPiNum = 13;
const int kLanePis = 12;
const int kPiMask = (1 << kPiNum) - 1;
const int kCodeNum = 128;

int pi_wdqs(int lane) { return 3 * lane; }
int pi_wdq(int lane) { return 3 * lane + 1; }
int pi_rdqs(int lane) { return 3 * lane + 2; }
int mod128(int value) { return ((value % kCodeNum) + kCodeNum) % kCodeNum; }
int circular_distance(int a, int b) {
  int d = mod128(a - b);
  return d > 64 ? kCodeNum - d : d;
}

// MOVES AND COMMANDS
const int kMvRaw = 0;
const int kMvLin = 1;
const int kMvWork = 2;
const int kMvGood = 3;
const int kOpWlEnter = 1;
const int kOpWlPulse = 2;
const int kOpWlExit = 3;
const int kOpMprEnter = 4;
const int kOpMprRead = 5;
const int kOpMprExit = 6;
const int kOpPatWrite = 7;
const int kOpPatRead = 8;
const char *const kOpNames[] = {"0",        "WL_ENTER", "WL_PULSE",  "WL_EXIT", "MPR_ENTER",
                                "MPR_READ", "MPR_EXIT", "PAT_WRITE", "PAT_READ"};
const uint64_t kPatMpr = 0xFF00FF00FF00FF00ull;
const uint64_t kPatterns[4] = {0xAA55AA5555AA55AAull, 0x0F0FF0F0C3C33C3Cull, 0xFE01FD02FB04F708ull,
                               0x01FE02FD04FB08F7ull};
const int kDqsExpect = 0x55;

// PORT TIMING, as set on the testbench inputs
const int kLatMin = 4;
const int kLatMax = 24;
const int kWrLat = 8;

const int kMaxPrinted = 20;
const int kRunLimit = 400000;  // cycles of one run before it counts as hung
const int kAbortLimit = 2000;  // cycles from an abort to the done pulse

const char *op_name(int op) { return op >= 0 && op <= 8 ? kOpNames[op] : "?"; }

// ERROR REPORT
class Report {
 public:
  uint64_t now = 0;
  int errors = 0;

  void error(const char *fmt, ...) {
    errors++;
    if (errors > kMaxPrinted) return;
    va_list args;
    va_start(args, fmt);
    std::fprintf(stdout, "  ERROR cycle %llu: ", static_cast<unsigned long long>(now));
    std::vfprintf(stdout, fmt, args);
    std::fprintf(stdout, "\n");
    va_end(args);
  }
};

// DECISION RULES
// Written from the interface note, sections Write leveling and Eye training,
// and kept apart from the RTL.
int rule_wl_edge(const std::vector<int> &votes, int confirm, bool full) {
  int n = static_cast<int>(votes.size());
  int best = -1;
  int best_run = 0;
  for (int i = 0; i < n; i++) {
    if (votes[i] != 1) continue;
    if (i == 0 && !full) continue;
    if (votes[(i + n - 1) % n] != 0) continue;
    int run = 0;
    while (run < n && (full || i + run < n) && votes[(i + run) % n] == 1) run++;
    if (run >= confirm && run > best_run) {
      best = i;
      best_run = run;
    }
  }
  return best;
}

struct Eye {
  bool found = false;
  int left = 0;
  int right = 0;
};

Eye rule_eye(const std::vector<bool> &pass, bool full) {
  int n = static_cast<int>(pass.size());
  Eye eye;
  int passing = 0;
  for (bool point : pass) passing += point ? 1 : 0;
  if (passing == n) {
    eye.found = true;
    eye.left = 0;
    eye.right = n - 1;
    return eye;
  }
  int best_run = 0;
  for (int i = 0; i < n; i++) {
    if (!pass[i]) continue;
    bool starts = i == 0 ? (!full || !pass[n - 1]) : !pass[i - 1];
    if (!starts) continue;
    int run = 0;
    while (run < n && (full || i + run < n) && pass[(i + run) % n]) run++;
    if (run > best_run) {
      best_run = run;
      eye.found = true;
      eye.left = i;
      eye.right = (i + run - 1) % n;
    }
  }
  return eye;
}

int rule_center(int left, int right, int res_left, int res_right) {
  int right_unwrapped = right >= left ? right : right + kCodeNum;
  int sum = 512 * left + 16 * res_left + 512 * right_unwrapped + 16 * res_right;
  int c = sum >> 1;
  return mod128((c + 256) >> 9);
}

// RUN DESCRIPTION
enum RunKind { RUN_WL, RUN_READ, RUN_WRITE };

struct RunSpec {
  RunKind kind = RUN_WL;
  int lanes = 0xF;
  bool wide = false;
  int first = 0;
  int count = 128;  // SWEEP_COUNT as written
  int votes = 5;
  int confirm = 4;
  int reads = 4;
  int retry_votes = 9;
  int retry_reads = 8;
  std::vector<int> slices;  // slice length at the start and at each resume
  int slice_cycles = 0;     // 1 ends every slice on time after one point
  bool narrow = false;      // sweep from the eye_sweep inputs, widened or not
  int abort_at = -1;        // cycles after the start pulse, -1 for none
  int abort_after_op = -1;  // abort once a command of this op is taken, -1 for none
  int resume_delay_max = 30;
};

bool in_lanes(const RunSpec &spec, int lane) { return (spec.lanes >> lane) & 1; }

int points_of(const RunSpec &spec) {
  if (spec.wide && !spec.narrow) return kCodeNum;
  if (spec.count == 0) return 1;
  return std::min(spec.count, kCodeNum);
}

int first_of(const RunSpec &spec) { return spec.first; }

int per_point(const RunSpec &spec) {
  if (spec.kind == RUN_WL) return spec.wide ? spec.retry_votes : spec.votes;
  int reads = spec.wide ? spec.retry_reads : spec.reads;
  return reads == 0 ? 1 : reads;
}

int swept_pi(RunKind kind, int lane) {
  if (kind == RUN_WL) return pi_wdqs(lane);
  return kind == RUN_READ ? pi_rdqs(lane) : pi_wdq(lane);
}

struct ExpectedCmd {
  int op;
  int pat;
  int position;  // sweep position of a read or pulse, else -1
};

int slice_at(const RunSpec &spec, size_t index) {
  if (spec.slices.empty()) return 0;
  return spec.slices[std::min(index, spec.slices.size() - 1)];
}

// Points a slice measures, with the time budget of one cycle taken as
// already spent when the first point ends
int points_in_slice(const RunSpec &spec, size_t index) {
  return spec.slice_cycles == 1 ? 1 : slice_at(spec, index);
}

// Command stream of a whole run, with the slices it would be cut into.
std::vector<ExpectedCmd> expected_stream(const RunSpec &spec) {
  std::vector<ExpectedCmd> out;
  int n = points_of(spec);
  int k = per_point(spec);
  out.push_back({kOpMprExit, 0, -1});
  out.push_back({kOpWlExit, 0, -1});
  if (spec.kind == RUN_WL) out.push_back({kOpWlEnter, 0, -1});
  if (spec.kind == RUN_READ) out.push_back({kOpMprEnter, 0, -1});
  size_t slice_index = 0;
  int in_slice = 0;
  for (int i = 0; i < n; i++) {
    if (spec.kind == RUN_WRITE) out.push_back({kOpPatWrite, i % 4, i});
    for (int r = 0; r < k; r++) {
      if (spec.kind == RUN_WL) out.push_back({kOpWlPulse, 0, i});
      if (spec.kind == RUN_READ) out.push_back({kOpMprRead, 0, i});
      if (spec.kind == RUN_WRITE) out.push_back({kOpPatRead, i % 4, i});
    }
    in_slice++;
    int slice = points_in_slice(spec, slice_index);
    if (slice != 0 && in_slice == slice && i < n - 1) {
      if (spec.kind == RUN_READ) out.push_back({kOpMprExit, 0, -1});
      out.push_back({kOpMprExit, 0, -1});
      out.push_back({kOpWlExit, 0, -1});
      if (spec.kind == RUN_READ) out.push_back({kOpMprEnter, 0, -1});
      slice_index++;
      in_slice = 0;
    }
  }
  if (spec.kind == RUN_WL) out.push_back({kOpWlExit, 0, -1});
  if (spec.kind == RUN_READ) out.push_back({kOpMprExit, 0, -1});
  return out;
}

int pause_count(const RunSpec &spec) {
  int n = points_of(spec);
  size_t slice_index = 0;
  int in_slice = 0;
  int pauses = 0;
  for (int i = 0; i < n; i++) {
    in_slice++;
    int slice = points_in_slice(spec, slice_index);
    if (slice != 0 && in_slice == slice && i < n - 1) {
      pauses++;
      slice_index++;
      in_slice = 0;
    }
  }
  return pauses;
}

// INPUTS OF ONE CYCLE
struct Inputs {
  bool rst_n = false;
  int votes = 5;
  int confirm = 4;
  int reads = 4;
  int retry_votes = 9;
  int retry_reads = 8;
  int sweep_first = 0;
  int sweep_count = 128;
  bool sel_eye = false;
  bool wl_start = false;
  int wl_lanes = 0xF;
  bool wl_wide = false;
  bool wl_abort = false;
  bool eye_start = false;
  bool eye_mode_wr = false;
  int eye_lanes = 0xF;
  bool eye_wide = false;
  bool eye_narrow = false;
  int eye_sweep_first = 0;
  int eye_sweep_count = 0;
  int eye_slice = 0;
  int eye_slice_cycles = 0;
  bool eye_resume = false;
  bool eye_abort = false;
  bool tp_close = false;
};

// OUTPUTS OF ONE CYCLE, sampled before the rising edge
struct Sample {
  bool wl_done = false;
  bool wl_fail = false;
  bool eye_done = false;
  bool eye_fail = false;
  bool eye_pause = false;
  int mv_valid = 0;
  int mv_kind[kPiNum] = {};
  int mv_target[kPiNum] = {};
  int mv_abort = 0;
  bool lk_req = false;
  int lk_pi = 0;
  int lk_index = 0;
  bool trn_req = false;
  int trn_cmd = 0;
  bool tp_take = false;
  bool tp_idle = false;
  bool mpr_open = false;
  bool wl_open = false;
};

// RESULTS AS THE OUTPUTS SHOW THEM
struct Results {
  int wl_ok = 0;
  int wl_edge[kLanes] = {};
  int rd_ok = 0;
  int rd_left[kLanes] = {};
  int rd_right[kLanes] = {};
  int rd_center[kLanes] = {};
  int wr_ok = 0;
  int wr_left[kLanes] = {};
  int wr_right[kLanes] = {};
  int wr_center[kLanes] = {};
};

// STEPPER MODEL
// A move takes a few cycles and lands on its index at the end. An aborted
// move lands on either end and may leave a strobe pending for a while.
struct Stepper {
  bool busy = false;
  bool aborting = false;
  bool fail_lookup = false;
  int remaining = 0;
  int dest = 0;
  int index = 0;
  int work = 0;
  int good = 0;
  int last_kind = -1;
  int pending = 0;
  bool done_pulse = false;
  bool err_pulse = false;
  bool ready() const { return !busy; }
  bool settled() const { return !busy && pending == 0; }
};

// LOOKUP MODEL
struct Lookup {
  bool waiting = false;
  int countdown = 0;
  bool ack = false;
  int residue = 0;
};

// DRAM AND CONTROLLER MODEL
struct LaneDram {
  int wl_edge = 0;  // feedback is 1 on [edge, edge+64)
  bool wl_dead = false;
  int rd_center = 0;
  int rd_half = 10;  // -1 never passes, 64 always passes
  int wr_center = 0;
  int wr_half = 10;
};

struct TakenCmd {
  uint64_t cycle = 0;
  int op = 0;
  int pat = 0;
  int index[kPiNum] = {};
  bool pass[kLanes] = {};
  bool feedback[kLanes] = {};
};

struct Burst {
  uint64_t cycle;
  uint64_t dq;
  int dqs;
};

enum Mode { MODE_NONE, MODE_WL, MODE_MPR };

// BENCH
class Bench {
 public:
  Report report;
  std::mt19937_64 rng;
  Inputs in;
  Sample last;
  uint64_t cycles = 1;
  Stepper stepper[kPiNum];
  Lookup lookup;
  int residue_table[kPiNum][kCodeNum] = {};
  LaneDram lane[kLanes];
  std::vector<TakenCmd> taken;
  Mode mode = MODE_NONE;
  bool may_mpr = true;  // the port's flags as the interface note defines them
  bool may_wl = true;
  bool req_waiting = false;  // a request seen at the last edge without its grant
  int req_cmd = 0;
  bool stored_ok[kLanes] = {};
  int stored_select = 0;
  std::vector<Burst> bursts[kLanes];
  uint64_t last_burst[kLanes] = {};
  double gnt_prob = 0.7;
  uint64_t accepts = 0;
  uint64_t abort_pulses = 0;
  int move_allowed = 0;           // interpolators a run may move
  uint64_t last_take_cycle = 0;   // last command handed to the port
  uint64_t last_move_cycle = 0;   // last move request seen
  int abort_mask_seen = 0;        // move aborts of the current run
  int busy_mask = 0;              // steppers moving in this cycle
  int ended_mask = 0;             // steppers giving mv_done or mv_err in this cycle

  explicit Bench(uint64_t seed) : rng(seed) {
    context_.reset(new VerilatedContext);
    std::string seed_arg = "+verilator+seed+" + std::to_string(seed % 1000000 + 1);
    const char *args[] = {"engines", "+verilator+rand+reset+2", seed_arg.c_str()};
    context_->commandArgs(3, args);
    context_->fatalOnError(false);
    top_.reset(new Vpmr_engines_tb(context_.get()));
    top_->rst_n = 1;
    top_->clk = 0;
    top_->eval();
    for (int pi = 0; pi < kPiNum; pi++) {
      for (int k = 0; k < kCodeNum; k++) residue_table[pi][k] = static_cast<int>(rng() % 33) - 16;
    }
  }

  ~Bench() {
    top_->final();
    pmr_write_coverage(context_.get());
  }

  int result() {
    std::printf("  %llu cycles, %llu moves, %zu commands in the last run, %llu move aborts\n",
                static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(accepts),
                taken.size(), static_cast<unsigned long long>(abort_pulses));
    unsigned failures = context_->errorCount();
    if (failures != 0) std::printf("  ERROR %u bound assertion failures\n", failures);
    return report.errors + static_cast<int>(failures);
  }

  bool ok() const { return report.errors < 100; }

  int random(int below) { return static_cast<int>(rng() % static_cast<uint64_t>(below)); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }

  // CYCLE
  void tick() {
    report.now = cycles;
    apply();
    top_->clk = 0;
    top_->eval();
    Sample s = capture();
    observe(s);
    last = s;
    top_->clk = 1;
    top_->eval();
    cycles++;
    in.wl_start = false;
    in.eye_start = false;
    in.wl_abort = false;
    in.eye_abort = false;
    in.eye_resume = false;
  }

  void run(int count) {
    for (int k = 0; k < count && ok(); k++) tick();
  }

  void power_on() {
    in.rst_n = false;
    run(3);
    in.rst_n = true;
    run(3);
  }

  Results results() const {
    Results r;
    r.wl_ok = top_->wl_ok;
    r.rd_ok = top_->rd_ok;
    r.wr_ok = top_->wr_ok;
    for (int l = 0; l < kLanes; l++) {
      r.wl_edge[l] = (top_->wl_edge >> (7 * l)) & 127;
      r.rd_left[l] = (top_->rd_left >> (7 * l)) & 127;
      r.rd_right[l] = (top_->rd_right >> (7 * l)) & 127;
      r.rd_center[l] = (top_->rd_center >> (7 * l)) & 127;
      r.wr_left[l] = (top_->wr_left >> (7 * l)) & 127;
      r.wr_right[l] = (top_->wr_right >> (7 * l)) & 127;
      r.wr_center[l] = (top_->wr_center >> (7 * l)) & 127;
    }
    return r;
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vpmr_engines_tb> top_;

  static int bits(const uint32_t *words, int lsb, int width) {
    uint64_t value = words[lsb / 32];
    if (lsb % 32 + width > 32) value |= static_cast<uint64_t>(words[lsb / 32 + 1]) << 32;
    return static_cast<int>((value >> (lsb % 32)) & ((1ull << width) - 1));
  }

  void apply() {
    Vpmr_engines_tb *t = top_.get();
    t->rst_n = in.rst_n;
    t->cfg_votes = in.votes;
    t->cfg_confirm = in.confirm;
    t->cfg_reads = in.reads;
    t->cfg_retry_votes = in.retry_votes;
    t->cfg_retry_reads = in.retry_reads;
    t->cfg_sweep_first = in.sweep_first;
    t->cfg_sweep_count = in.sweep_count;
    t->cfg_lat_min = kLatMin;
    t->cfg_lat_max = kLatMax;
    t->cfg_wr_lat = kWrLat;
    t->sel_eye = in.sel_eye;
    t->wl_start = in.wl_start;
    t->wl_lanes = in.wl_lanes;
    t->wl_wide = in.wl_wide;
    t->wl_abort = in.wl_abort;
    t->eye_start = in.eye_start;
    t->eye_mode_wr = in.eye_mode_wr;
    t->eye_lanes = in.eye_lanes;
    t->eye_wide = in.eye_wide;
    t->eye_narrow = in.eye_narrow;
    t->eye_sweep_first = in.eye_sweep_first;
    t->eye_sweep_count = in.eye_sweep_count;
    t->eye_slice = in.eye_slice;
    t->eye_slice_cycles = in.eye_slice_cycles;
    t->eye_resume = in.eye_resume;
    t->eye_abort = in.eye_abort;
    t->tp_close = in.tp_close;

    int ready = 0, done = 0, err = 0, settled = 0;
    for (int pi = 0; pi < kPiNum; pi++) {
      const Stepper &st = stepper[pi];
      ready |= st.ready() << pi;
      done |= st.done_pulse << pi;
      err |= st.err_pulse << pi;
      settled |= st.settled() << pi;
    }
    busy_mask = kPiMask & ~ready;
    ended_mask = done | err;
    t->mv_ready = ready;
    t->mv_done = done;
    t->mv_err = err;
    t->st_settled = settled;
    t->lk_ack = lookup.ack;
    t->lk_residue = lookup.residue & 0xFF;

    t->trn_gnt = in.rst_n && chance(gnt_prob);
    int valid = 0;
    for (int w = 0; w < 8; w++) t->dq_smp[w] = 0;
    t->dqs_smp = 0;
    for (int l = 0; l < kLanes; l++) {
      auto &queue = bursts[l];
      if (!queue.empty() && queue.front().cycle == cycles) {
        const Burst &b = queue.front();
        valid |= 1 << l;
        t->dq_smp[2 * l] = static_cast<uint32_t>(b.dq);
        t->dq_smp[2 * l + 1] = static_cast<uint32_t>(b.dq >> 32);
        t->dqs_smp |= static_cast<uint32_t>(b.dqs) << (8 * l);
        queue.erase(queue.begin());
      }
    }
    t->smp_valid = valid;
  }

  Sample capture() const {
    const Vpmr_engines_tb *t = top_.get();
    Sample s;
    s.wl_done = t->wl_done;
    s.wl_fail = t->ev_wl_fail;
    s.eye_done = t->eye_done;
    s.eye_fail = t->ev_eye_fail;
    s.eye_pause = t->eye_pause;
    s.mv_valid = t->mv_valid;
    s.mv_abort = t->mv_abort;
    for (int pi = 0; pi < kPiNum; pi++) {
      s.mv_kind[pi] = (t->mv_kind >> (2 * pi)) & 3;
      s.mv_target[pi] = bits(t->mv_target.data(), 7 * pi, 7);
    }
    s.lk_req = t->lk_req;
    s.lk_pi = t->lk_pi;
    s.lk_index = t->lk_index;
    s.trn_req = t->trn_req;
    s.trn_cmd = t->trn_cmd;
    s.tp_take = t->tp_take;
    s.tp_idle = t->tp_idle;
    s.mpr_open = t->tp_mpr_open;
    s.wl_open = t->tp_wl_open;
    return s;
  }

  // MODELS AT THE EDGE
  void observe(const Sample &s) {
    if (!in.rst_n) {
      may_mpr = true;
      may_wl = true;
      req_waiting = false;
      if (!s.mpr_open || !s.wl_open) report.error("mode flags %d %d in reset, expected 1 1", s.mpr_open, s.wl_open);
      return;
    }
    if (s.mpr_open != may_mpr || s.wl_open != may_wl)
      report.error("mode flags MPR %d WL %d, expected %d %d", s.mpr_open, s.wl_open, may_mpr, may_wl);
    if (req_waiting && (!s.trn_req || s.trn_cmd != req_cmd))
      report.error("request 0x%02x changed before its grant (trn_req %d, trn_cmd 0x%02x)", req_cmd, s.trn_req,
                   s.trn_cmd);
    req_waiting = s.trn_req && !top_->trn_gnt;
    req_cmd = s.trn_cmd;
    if (s.tp_take) last_take_cycle = cycles;
    if (s.mv_valid != 0) last_move_cycle = cycles;
    if (s.mv_abort != 0) abort_mask_seen |= s.mv_abort;
    observe_steppers(s);
    observe_lookup(s);
    if (s.trn_req && top_->trn_gnt) take_command(s.trn_cmd);
  }

  void observe_steppers(const Sample &s) {
    for (int pi = 0; pi < kPiNum; pi++) {
      Stepper &st = stepper[pi];
      bool valid = (s.mv_valid >> pi) & 1;
      bool abort = (s.mv_abort >> pi) & 1;
      st.done_pulse = false;
      st.err_pulse = false;
      if (st.pending > 0) st.pending--;
      if (abort) abort_pulses++;
      if (st.busy) {
        if (abort && !st.aborting) {
          st.aborting = true;
          st.remaining = std::min(st.remaining, random(4));
        }
        if (st.remaining > 0) {
          st.remaining--;
        } else {
          st.busy = false;
          if (st.aborting) {
            if (chance(0.5)) st.index = st.dest;
            if (chance(0.3)) st.pending = 1 + random(20);
          } else if (st.fail_lookup) {
            st.err_pulse = true;
          } else {
            st.index = st.dest;
            st.done_pulse = true;
          }
        }
      } else if (valid) {
        accepts++;
        if (!((move_allowed >> pi) & 1)) report.error("move of interpolator %d outside the run", pi);
        if (!s.tp_idle) report.error("move of interpolator %d taken with the port busy", pi);
        st.busy = true;
        st.aborting = false;
        st.fail_lookup = false;
        st.last_kind = s.mv_kind[pi];
        st.remaining = 1 + random(8);
        switch (s.mv_kind[pi]) {
          case kMvLin:
            st.dest = s.mv_target[pi];
            break;
          case kMvGood:
            st.dest = st.good;
            break;
          case kMvWork:
            st.dest = st.work;
            break;
          default:
            st.dest = s.mv_target[pi];
            break;
        }
      }
    }
  }

  void observe_lookup(const Sample &s) {
    if (lookup.ack) {
      lookup.ack = false;
      return;
    }
    if (lookup.waiting) {
      if (lookup.countdown > 0) {
        lookup.countdown--;
      } else {
        lookup.waiting = false;
        lookup.ack = true;
        if (!s.lk_req) report.error("lookup request dropped before its acknowledge");
        if (s.lk_pi >= kLanePis || s.lk_pi % 3 == 0)
          report.error("residue lookup of interpolator %d", s.lk_pi);
        lookup.residue = residue_table[s.lk_pi % kPiNum][s.lk_index];
      }
    } else if (s.lk_req) {
      lookup.waiting = true;
      lookup.countdown = random(3);
    }
  }

  // DRAM DECISIONS
  bool wl_feedback(int l, int index) {
    const LaneDram &d = lane[l];
    if (d.wl_dead) return false;
    int rel = mod128(index - d.wl_edge);
    if (circular_distance(index, d.wl_edge) <= 1 || circular_distance(index, d.wl_edge + 64) <= 1)
      return chance(0.5);
    return rel < 64;
  }

  bool inside(int center, int half, int index) {
    if (half < 0) return false;
    int d = circular_distance(index, center);
    if (d == half) return chance(0.7);
    return d < half;
  }

  void schedule(int l, uint64_t dq, int dqs) {
    uint64_t t = cycles + kLatMin + static_cast<uint64_t>(random(kLatMax - kLatMin + 1));
    t = std::max(t, last_burst[l] + 1);
    last_burst[l] = t;
    bursts[l].push_back({t, dq, dqs});
  }

  uint64_t corrupt(uint64_t value) {
    uint64_t mask = 0;
    while (mask == 0) mask = rng() & rng();
    return value ^ mask;
  }

  void take_command(int cmd) {
    TakenCmd c;
    c.cycle = cycles;
    c.op = cmd & 15;
    c.pat = cmd >> 4;
    for (int pi = 0; pi < kPiNum; pi++) c.index[pi] = stepper[pi].index;
    if (c.op == kOpMprEnter) may_mpr = true;
    if (c.op == kOpMprExit) may_mpr = false;
    if (c.op == kOpWlEnter) may_wl = true;
    if (c.op == kOpWlExit) may_wl = false;
    switch (c.op) {
      case kOpWlEnter:
        if (mode == MODE_MPR) report.error("WL_ENTER in MPR mode");
        mode = MODE_WL;
        break;
      case kOpWlExit:
        if (mode == MODE_WL) mode = MODE_NONE;
        break;
      case kOpMprEnter:
        if (mode == MODE_WL) report.error("MPR_ENTER in leveling mode");
        mode = MODE_MPR;
        break;
      case kOpMprExit:
        if (mode == MODE_MPR) mode = MODE_NONE;
        break;
      case kOpWlPulse:
        if (mode != MODE_WL) report.error("WL_PULSE outside leveling mode");
        for (int l = 0; l < kLanes; l++) {
          c.feedback[l] = wl_feedback(l, c.index[pi_wdqs(l)]);
          c.pass[l] = true;
          schedule(l, c.feedback[l] ? 1 : 0, kDqsExpect);
        }
        break;
      case kOpMprRead:
        if (mode != MODE_MPR) report.error("MPR_READ outside MPR mode");
        for (int l = 0; l < kLanes; l++) {
          c.pass[l] = inside(lane[l].rd_center, lane[l].rd_half, c.index[pi_rdqs(l)]);
          schedule(l, c.pass[l] ? kPatMpr : corrupt(kPatMpr), kDqsExpect);
        }
        break;
      case kOpPatWrite:
        if (mode != MODE_NONE) report.error("PAT_WRITE in a DRAM mode");
        stored_select = c.pat & 3;
        for (int l = 0; l < kLanes; l++)
          stored_ok[l] = inside(lane[l].wr_center, lane[l].wr_half, c.index[pi_wdq(l)]);
        break;
      case kOpPatRead:
        if (mode != MODE_NONE) report.error("PAT_READ in a DRAM mode");
        for (int l = 0; l < kLanes; l++) {
          bool read_ok = inside(lane[l].rd_center, lane[l].rd_half, c.index[pi_rdqs(l)]);
          uint64_t data = stored_ok[l] ? kPatterns[stored_select] : corrupt(kPatterns[stored_select]);
          if (!read_ok) data = corrupt(data);
          c.pass[l] = data == kPatterns[c.pat & 3];
          schedule(l, data, kDqsExpect);
        }
        break;
      default:
        report.error("unknown command 0x%02x", cmd);
        break;
    }
    taken.push_back(c);
  }
};

// ONE RUN
struct RunOutcome {
  bool done = false;
  bool aborted = false;  // the abort was taken before the run ended
  int fails = 0;
  int pauses = 0;
};

class Runner {
 public:
  explicit Runner(Bench &bench) : b(bench) {}

  RunOutcome run(const RunSpec &spec) {
    Bench &bench = b;
    bool eye = spec.kind != RUN_WL;
    Results before = bench.results();
    int index_before[kPiNum];
    for (int pi = 0; pi < kPiNum; pi++) index_before[pi] = bench.stepper[pi].index;

    bench.in.votes = spec.votes;
    bench.in.confirm = spec.confirm;
    bench.in.reads = spec.reads;
    bench.in.retry_votes = spec.retry_votes;
    bench.in.retry_reads = spec.retry_reads;
    bench.in.sweep_first = spec.first;
    bench.in.sweep_count = spec.count;
    bench.in.eye_narrow = spec.narrow;
    bench.in.eye_sweep_first = bench.random(kCodeNum);
    bench.in.eye_sweep_count = bench.random(256);
    // A narrow run takes its sweep from the eye_sweep inputs and any other
    // run from SWEEP, so the inputs it must ignore get other values.
    if (spec.narrow) {
      bench.in.eye_sweep_first = spec.first;
      bench.in.eye_sweep_count = spec.count;
      bench.in.sweep_first = bench.random(kCodeNum);
      bench.in.sweep_count = bench.random(256);
    }
    bench.in.sel_eye = eye;
    bench.in.wl_lanes = spec.lanes;
    bench.in.eye_lanes = spec.lanes;
    bench.in.wl_wide = spec.wide;
    bench.in.eye_wide = spec.wide;
    bench.in.eye_mode_wr = spec.kind == RUN_WRITE;
    bench.in.eye_slice = slice_at(spec, 0);
    bench.in.eye_slice_cycles = spec.slice_cycles;
    bench.move_allowed = 0;
    for (int l = 0; l < kLanes; l++) {
      if (!in_lanes(spec, l)) continue;
      bench.move_allowed |= 1 << swept_pi(spec.kind, l);
      if (spec.kind == RUN_WL) bench.move_allowed |= 1 << pi_wdq(l);
    }
    bench.run(1 + bench.random(3));
    bench.taken.clear();
    bench.abort_mask_seen = 0;

    // start, then run to the done pulse
    RunOutcome out;
    if (eye) {
      bench.in.eye_start = true;
    } else {
      bench.in.wl_start = true;
    }
    uint64_t start = bench.cycles;
    uint64_t abort_cycle = 0;
    uint64_t done_cycle = 0;
    size_t resumes = 0;
    bool paused = false;
    int resume_wait = 0;
    for (int k = 0; k < kRunLimit && bench.ok(); k++) {
      bool op_seen = false;
      if (spec.abort_after_op >= 0 && abort_cycle == 0) {
        for (const TakenCmd &c : bench.taken) op_seen = op_seen || c.op == spec.abort_after_op;
      }
      if (op_seen || (spec.abort_at >= 0 && bench.cycles == start + static_cast<uint64_t>(spec.abort_at))) {
        abort_cycle = bench.cycles;
        if (eye) {
          bench.in.eye_abort = true;
        } else {
          bench.in.wl_abort = true;
        }
      }
      if (paused && resume_wait == 0) {
        paused = false;
        resumes++;
        bench.in.eye_slice = slice_at(spec, resumes);
        bench.in.eye_resume = true;
      } else if (paused) {
        resume_wait--;
      }
      bench.tick();
      const Sample &s = bench.last;
      bool done = eye ? s.eye_done : s.wl_done;
      out.fails += (eye ? s.eye_fail : s.wl_fail) ? 1 : 0;
      if (abort_cycle != 0 && bench.cycles - 1 == abort_cycle + 1) {
        abort_busy_ = bench.busy_mask;
        abort_ended_ = bench.ended_mask;
        abort_pulse_ = s.mv_abort;
      }
      if (paused && (s.mv_valid != 0 || s.tp_take)) bench.report.error("move or command while paused");
      if (s.eye_pause) {
        out.pauses++;
        check_pause(spec);
        paused = true;
        resume_wait = bench.random(spec.resume_delay_max + 1);
      }
      if (done) {
        out.done = true;
        done_cycle = bench.cycles - 1;
        break;
      }
      if (abort_cycle != 0 && bench.cycles - abort_cycle > kAbortLimit) break;
    }
    if (!out.done) {
      bench.report.error("run gave no done pulse");
      return out;
    }

    // An abort is taken between the start pulse and the done pulse.
    out.aborted = abort_cycle > start && done_cycle > abort_cycle;
    if (out.aborted && done_cycle - abort_cycle > kAbortLimit)
      bench.report.error("abort took %llu cycles", static_cast<unsigned long long>(done_cycle - abort_cycle));
    if (!out.aborted && bench.abort_mask_seen != 0) bench.report.error("move abort in a run that was not aborted");

    // no further pulse after the done pulse
    for (int k = 0; k < 3; k++) {
      bench.tick();
      const Sample &s = bench.last;
      if (s.wl_done || s.eye_done || s.wl_fail || s.eye_fail || s.eye_pause)
        bench.report.error("pulse after the done pulse");
    }

    if (out.aborted) {
      check_aborted(spec, abort_cycle, before);
    } else {
      check_complete(spec, before, index_before, out);
    }
    return out;
  }

 private:
  Bench &b;

  int abort_busy_ = 0;   // steppers moving in the cycle after the abort
  int abort_ended_ = 0;  // steppers giving mv_done or mv_err in that cycle
  int abort_pulse_ = 0;  // move aborts in that cycle

  void check_pause(const RunSpec &spec) {
    const Sample &s = b.last;
    if (!s.tp_idle) b.report.error("pause with the port busy");
    if (b.mode != MODE_NONE) b.report.error("pause with the DRAM in mode %d", b.mode);
    // the swept interpolators stay on the point measured last
    int reads = 0;
    for (const TakenCmd &c : b.taken) reads += (c.op == kOpMprRead || c.op == kOpPatRead) ? 1 : 0;
    int point = mod128(first_of(spec) + reads / per_point(spec) - 1);
    for (int l = 0; l < kLanes; l++) {
      if (!in_lanes(spec, l)) continue;
      int pi = swept_pi(spec.kind, l);
      const Stepper &st = b.stepper[pi];
      if (!st.settled() || st.index != point || st.last_kind != kMvLin)
        b.report.error("pause with interpolator %d at index %d, point %d, last move kind %d", pi, st.index,
                       point, st.last_kind);
    }
  }

  void check_aborted(const RunSpec &spec, uint64_t abort_cycle, const Results &before) {
    Results now = b.results();
    if (!same_results(before, now, 0xF)) b.report.error("results changed by an aborted run");
    if (b.last_take_cycle > abort_cycle) b.report.error("command handed to the port after the abort");
    if (b.last_move_cycle > abort_cycle) b.report.error("move requested after the abort");
    int allowed = 0;
    for (int l = 0; l < kLanes; l++) {
      if (!in_lanes(spec, l)) continue;
      allowed |= 1 << swept_pi(spec.kind, l);
      if (spec.kind == RUN_WL) allowed |= 1 << pi_wdq(l);
    }
    if (b.abort_mask_seen & ~allowed) b.report.error("move abort outside the lanes of the run");
    if (abort_busy_ & ~abort_pulse_) b.report.error("moves 0x%04x not aborted (aborts 0x%04x)", abort_busy_, abort_pulse_);
    if (abort_pulse_ & ~(abort_busy_ | abort_ended_))
      b.report.error("move aborts 0x%04x to idle steppers (moving 0x%04x)", abort_pulse_, abort_busy_);
    if (b.abort_mask_seen != abort_pulse_) b.report.error("move aborts outside the cycle after the abort");
    for (int pi = 0; pi < kPiNum; pi++) {
      if (b.stepper[pi].busy) b.report.error("interpolator %d still moving after the abort", pi);
    }
    if (!b.last.tp_idle) b.report.error("port busy after the abort");
  }

  static bool same_results(const Results &a, const Results &c, int lanes) {
    for (int l = 0; l < kLanes; l++) {
      if (!((lanes >> l) & 1)) continue;
      int bit = 1 << l;
      if ((a.wl_ok & bit) != (c.wl_ok & bit) || a.wl_edge[l] != c.wl_edge[l]) return false;
      if ((a.rd_ok & bit) != (c.rd_ok & bit) || a.rd_left[l] != c.rd_left[l] || a.rd_right[l] != c.rd_right[l] ||
          a.rd_center[l] != c.rd_center[l])
        return false;
      if ((a.wr_ok & bit) != (c.wr_ok & bit) || a.wr_left[l] != c.wr_left[l] || a.wr_right[l] != c.wr_right[l] ||
          a.wr_center[l] != c.wr_center[l])
        return false;
    }
    return true;
  }

  void check_complete(const RunSpec &spec, const Results &before, const int index_before[kPiNum],
                      const RunOutcome &out) {
    std::vector<ExpectedCmd> want = expected_stream(spec);
    const std::vector<TakenCmd> &got = b.taken;
    size_t n = std::min(want.size(), got.size());
    for (size_t i = 0; i < n; i++) {
      bool pat_op = want[i].op == kOpPatWrite || want[i].op == kOpPatRead;
      int want_pat = pat_op ? want[i].pat : 0;
      if (got[i].op != want[i].op || got[i].pat != want_pat) {
        b.report.error("command %zu is %s pattern %d, expected %s pattern %d", i, op_name(got[i].op), got[i].pat,
                       op_name(want[i].op), want_pat);
        return;
      }
    }
    if (got.size() != want.size()) {
      b.report.error("%zu commands, expected %zu", got.size(), want.size());
      return;
    }
    if (out.pauses != pause_count(spec)) b.report.error("%d pauses, expected %d", out.pauses, pause_count(spec));

    // point results by sweep position
    int points = points_of(spec);
    int first = first_of(spec);
    int k = per_point(spec);
    std::vector<int> ones[kLanes];
    std::vector<bool> pass[kLanes];
    for (int l = 0; l < kLanes; l++) {
      ones[l].assign(points, 0);
      pass[l].assign(points, true);
    }
    for (size_t i = 0; i < want.size(); i++) {
      int position = want[i].position;
      if (position < 0 || want[i].op == kOpPatWrite) continue;
      const TakenCmd &c = got[i];
      for (int l = 0; l < kLanes; l++) {
        if (!in_lanes(spec, l)) continue;
        int pi = swept_pi(spec.kind, l);
        int at = mod128(first + position);
        if (c.index[pi] != at)
          b.report.error("%s of position %d with interpolator %d at index %d, expected %d", op_name(c.op), position,
                         pi, c.index[pi], at);
        if (spec.kind == RUN_WRITE && c.index[pi_rdqs(l)] != index_before[pi_rdqs(l)])
          b.report.error("read DQS of lane %d moved by the write eye", l);
        ones[l][position] += c.feedback[l] ? 1 : 0;
        pass[l][position] = pass[l][position] && c.pass[l];
      }
    }

    // expected results and final indices
    Results now = b.results();
    Results want_results = before;
    bool any_fail = false;
    bool full = points == kCodeNum;
    for (int l = 0; l < kLanes; l++) {
      if (!in_lanes(spec, l)) continue;
      int bit = 1 << l;
      if (spec.kind == RUN_WL) {
        std::vector<int> votes(points);
        for (int i = 0; i < points; i++) votes[i] = 2 * ones[l][i] > k ? 1 : 0;
        int position = rule_wl_edge(votes, spec.confirm, full);
        bool found = position >= 0;
        int edge = found ? mod128(first + position) : 0;
        want_results.wl_ok = (want_results.wl_ok & ~bit) | (found ? bit : 0);
        want_results.wl_edge[l] = edge;
        any_fail = any_fail || !found;
        expect_index(pi_wdqs(l), found ? edge : b.stepper[pi_wdqs(l)].good);
        expect_index(pi_wdq(l), found ? mod128(edge + 32) : b.stepper[pi_wdq(l)].good);
      } else {
        Eye eye = rule_eye(pass[l], full);
        int pi = swept_pi(spec.kind, l);
        int left = eye.found ? mod128(first + eye.left) : 0;
        int right = eye.found ? mod128(first + eye.right) : 0;
        int center =
            eye.found ? rule_center(left, right, b.residue_table[pi][left], b.residue_table[pi][right]) : 0;
        any_fail = any_fail || !eye.found;
        if (spec.kind == RUN_READ) {
          want_results.rd_ok = (want_results.rd_ok & ~bit) | (eye.found ? bit : 0);
          want_results.rd_left[l] = left;
          want_results.rd_right[l] = right;
          want_results.rd_center[l] = center;
        } else {
          want_results.wr_ok = (want_results.wr_ok & ~bit) | (eye.found ? bit : 0);
          want_results.wr_left[l] = left;
          want_results.wr_right[l] = right;
          want_results.wr_center[l] = center;
        }
        expect_index(pi, eye.found ? center : b.stepper[pi].good);
      }
    }
    if (!same_results(want_results, now, 0xF)) {
      for (int l = 0; l < kLanes; l++) {
        b.report.error("lane %d: got wl %d/%d rd %d/%d..%d c%d wr %d/%d..%d c%d, expected wl %d/%d rd %d/%d..%d c%d "
                       "wr %d/%d..%d c%d",
                       l, (now.wl_ok >> l) & 1, now.wl_edge[l], (now.rd_ok >> l) & 1, now.rd_left[l],
                       now.rd_right[l], now.rd_center[l], (now.wr_ok >> l) & 1, now.wr_left[l], now.wr_right[l],
                       now.wr_center[l], (want_results.wl_ok >> l) & 1, want_results.wl_edge[l],
                       (want_results.rd_ok >> l) & 1, want_results.rd_left[l], want_results.rd_right[l],
                       want_results.rd_center[l], (want_results.wr_ok >> l) & 1, want_results.wr_left[l],
                       want_results.wr_right[l], want_results.wr_center[l]);
      }
    }
    if (out.fails != (any_fail ? 1 : 0))
      b.report.error("%d failure pulses, expected %d", out.fails, any_fail ? 1 : 0);
    for (int pi = 0; pi < kPiNum; pi++) {
      if (!((b.move_allowed >> pi) & 1) && b.stepper[pi].index != index_before[pi])
        b.report.error("interpolator %d outside the run moved", pi);
    }
  }

  void expect_index(int pi, int index) {
    const Stepper &st = b.stepper[pi];
    if (st.busy || st.index != index)
      b.report.error("interpolator %d ends at index %d (busy %d), expected %d", pi, st.index, st.busy, index);
  }
};

// SCENARIOS
void random_dram(Bench &b, bool allow_dead) {
  for (int l = 0; l < kLanes; l++) {
    LaneDram &d = b.lane[l];
    d.wl_edge = b.random(kCodeNum);
    d.wl_dead = allow_dead && b.chance(0.1);
    d.rd_center = b.random(kCodeNum);
    d.wr_center = b.random(kCodeNum);
    d.rd_half = 4 + b.random(24);
    d.wr_half = 4 + b.random(24);
    if (allow_dead && b.chance(0.08)) d.rd_half = -1;
    if (allow_dead && b.chance(0.08)) d.wr_half = -1;
    if (b.chance(0.05)) d.rd_half = 64;
    if (b.chance(0.05)) d.wr_half = 64;
  }
}

void random_codes(Bench &b) {
  for (int pi = 0; pi < kPiNum; pi++) {
    b.stepper[pi].good = b.random(kCodeNum);
    b.stepper[pi].work = b.random(kCodeNum);
  }
}

RunSpec random_spec(Bench &b, RunKind kind) {
  RunSpec spec;
  spec.kind = kind;
  spec.lanes = b.chance(0.3) ? 0xF : b.random(16);
  spec.wide = b.chance(0.15);
  spec.first = b.random(kCodeNum);
  spec.count = b.chance(0.2) ? 128 : 1 + b.random(40);
  if (b.chance(0.05)) spec.count = b.chance(0.5) ? 0 : 200;
  spec.votes = 1 + 2 * b.random(3);
  spec.confirm = 1 + b.random(5);
  spec.reads = b.random(4);
  spec.retry_votes = 1 + 2 * b.random(4);
  spec.retry_reads = b.random(5);
  return spec;
}

// TESTS
int test_wl_runs(uint64_t seed) {
  Bench b(seed);
  b.power_on();
  for (int run = 0; run < 40 && b.ok(); run++) {
    random_dram(b, true);
    random_codes(b);
    Runner(b).run(random_spec(b, RUN_WL));
  }
  return b.result();
}

int test_eye_runs(uint64_t seed) {
  Bench b(seed);
  b.power_on();
  for (int run = 0; run < 60 && b.ok(); run++) {
    random_dram(b, true);
    random_codes(b);
    Runner(b).run(random_spec(b, run % 2 ? RUN_WRITE : RUN_READ));
  }
  return b.result();
}

int test_eye_slices(uint64_t seed) {
  Bench b(seed);
  b.power_on();
  for (int run = 0; run < 60 && b.ok(); run++) {
    random_dram(b, true);
    random_codes(b);
    RunSpec spec = random_spec(b, run % 2 ? RUN_WRITE : RUN_READ);
    int slices = 1 + b.random(6);
    for (int k = 0; k < slices; k++) spec.slices.push_back(b.chance(0.1) ? 0 : 1 + b.random(12));
    Runner(b).run(spec);
  }
  return b.result();
}

// Narrow runs, the sweeps of the refreshes, sliced and widened at random
int test_eye_narrow(uint64_t seed) {
  Bench b(seed);
  b.power_on();
  for (int run = 0; run < 40 && b.ok(); run++) {
    random_dram(b, true);
    random_codes(b);
    RunSpec spec = random_spec(b, run % 4 == 3 ? RUN_WRITE : RUN_READ);
    spec.narrow = true;
    spec.wide = b.chance(0.4);
    int slices = b.random(4);
    for (int k = 0; k < slices; k++) spec.slices.push_back(1 + b.random(8));
    Runner(b).run(spec);
  }
  return b.result();
}

// A budget of one cycle pauses after every point, whatever the point limit.
int test_eye_slice_time(uint64_t seed) {
  Bench b(seed);
  b.power_on();
  for (int run = 0; run < 20 && b.ok(); run++) {
    random_dram(b, true);
    random_codes(b);
    RunSpec spec = random_spec(b, run % 2 ? RUN_WRITE : RUN_READ);
    spec.wide = false;
    spec.count = 1 + b.random(10);
    spec.slices = {b.chance(0.2) ? 0 : 1 + b.random(12)};
    spec.slice_cycles = 1;
    RunOutcome out = Runner(b).run(spec);
    if (out.pauses != points_of(spec) - 1)
      b.report.error("%d pauses in a run of %d points with a one-cycle budget", out.pauses,
                     points_of(spec));
  }
  return b.result();
}

// An abort at every cycle offset of a short run, each followed by a plain
// run that must clear the DRAM mode and train as usual.
int abort_sweep(uint64_t seed, RunKind kind, bool sliced) {
  Bench b(seed);
  b.power_on();
  random_dram(b, false);
  random_codes(b);
  RunSpec spec;
  spec.kind = kind;
  spec.first = 120;
  spec.count = 6;
  spec.votes = 3;
  spec.reads = 2;
  spec.confirm = 2;
  if (sliced) spec.slices = {2};
  spec.resume_delay_max = 6;
  uint64_t begin = b.cycles;
  Runner(b).run(spec);
  int length = static_cast<int>(b.cycles - begin) + 8;

  int aborted = 0;
  for (int offset = 1; offset < length && b.ok(); offset++) {
    RunSpec cut = spec;
    cut.abort_at = offset;
    cut.lanes = 1 + b.random(15);
    RunOutcome out = Runner(b).run(cut);
    aborted += out.aborted ? 1 : 0;
    Runner(b).run(spec);
  }
  std::printf("  %d offsets, %d runs ended by the abort\n", length - 1, aborted);
  if (aborted < length / 2) b.report.error("only %d of %d offsets aborted a run", aborted, length - 1);
  return b.result();
}

int test_wl_abort(uint64_t seed) { return abort_sweep(seed, RUN_WL, false); }
int test_read_abort(uint64_t seed) { return abort_sweep(seed, RUN_READ, true); }
int test_write_abort(uint64_t seed) { return abort_sweep(seed, RUN_WRITE, true); }

// CLOSING EXITS
// With tp_close high the port sends MPR_EXIT when MPR mode may be open and
// then WL_EXIT when leveling mode may be, each once, pattern field 0, and
// each held until granted. Grants are held off for the first stall cycles.
void drive_close(Bench &b, bool mpr, bool wl, int stall, double gnt_prob) {
  std::vector<int> want;
  if (mpr) want.push_back(kOpMprExit);
  if (wl) want.push_back(kOpWlExit);
  if (b.may_mpr != mpr || b.may_wl != wl)
    b.report.error("close starts with modes MPR %d WL %d, expected %d %d", b.may_mpr, b.may_wl, mpr, wl);

  b.taken.clear();
  double saved = b.gnt_prob;
  b.gnt_prob = 0.0;
  b.in.tp_close = true;
  int length = stall + 60;
  for (int k = 0; k < length && b.ok(); k++) {
    if (k == stall) b.gnt_prob = gnt_prob;
    b.tick();
    const Sample &s = b.last;
    if (k >= 1 && k < stall) {
      bool want_req = !want.empty();
      int want_cmd = want_req ? want[0] : 0;
      if (s.trn_req != want_req || (want_req && s.trn_cmd != want_cmd))
        b.report.error("close waiting for a grant: trn_req %d trn_cmd 0x%02x, expected %d 0x%02x", s.trn_req,
                       s.trn_cmd, want_req, want_cmd);
    }
    if (s.tp_take) b.report.error("owner command taken with tp_close high");
  }
  b.in.tp_close = false;
  b.gnt_prob = saved;
  b.run(2);

  const std::vector<TakenCmd> &got = b.taken;
  bool same = got.size() == want.size();
  for (size_t i = 0; same && i < want.size(); i++) same = got[i].op == want[i] && got[i].pat == 0;
  if (!same) {
    std::string text;
    for (const TakenCmd &c : got) text += std::string(" ") + op_name(c.op) + "/" + std::to_string(c.pat);
    b.report.error("close with modes MPR %d WL %d sent%s", mpr, wl, text.empty() ? " nothing" : text.c_str());
  }
  if (b.last.mpr_open || b.last.wl_open)
    b.report.error("mode flags %d %d after the close", b.last.mpr_open, b.last.wl_open);
  if (b.last.trn_req || !b.last.tp_idle) b.report.error("port busy after the close");
}

// A run aborted once the opening command of its mode has been taken
void open_by_abort(Bench &b, RunKind kind) {
  RunSpec spec;
  spec.kind = kind;
  spec.first = b.random(kCodeNum);
  spec.count = 6;
  spec.votes = 3;
  spec.reads = 2;
  spec.abort_after_op = kind == RUN_WL ? kOpWlEnter : kOpMprEnter;
  RunOutcome out = Runner(b).run(spec);
  if (!out.aborted) b.report.error("run meant to leave its mode open was not aborted");
}

// Each set of open modes in turn: both after a reset, MPR mode after an
// aborted read eye, leveling mode after an aborted leveling run, and none
// after a complete run. Every set meets every grant rate, with and without
// a stall before the first grant.
int test_close_exits(uint64_t seed) {
  Bench b(seed);
  b.power_on();
  if (!b.last.mpr_open || !b.last.wl_open)
    b.report.error("mode flags %d %d after reset, expected 1 1", b.last.mpr_open, b.last.wl_open);
  if (!b.taken.empty()) b.report.error("command taken after reset");
  random_dram(b, false);
  random_codes(b);
  const double probs[] = {1.0, 0.5, 0.3};
  for (int round = 0; round < 36 && b.ok(); round++) {
    int combo = round % 4;
    if (combo == 0) b.power_on();
    if (combo == 1) open_by_abort(b, RUN_READ);
    if (combo == 2) open_by_abort(b, RUN_WL);
    if (combo == 3) {
      RunSpec spec = random_spec(b, static_cast<RunKind>(b.random(3)));
      spec.count = 1 + b.random(8);
      spec.wide = false;
      Runner(b).run(spec);
    }
    int stall = round / 12 == 1 ? 0 : 2 + b.random(10);
    drive_close(b, combo <= 1, combo == 0 || combo == 2, stall, probs[(round / 4) % 3]);
  }
  return b.result();
}

struct TestCase {
  const char *name;
  int (*run)(uint64_t);
};

const TestCase kTests[] = {
    {"wl_runs", test_wl_runs},       {"eye_runs", test_eye_runs},       {"eye_slices", test_eye_slices},
    {"eye_slice_time", test_eye_slice_time}, {"eye_narrow", test_eye_narrow},
    {"wl_abort", test_wl_abort},     {"read_abort", test_read_abort},   {"write_abort", test_write_abort},
    {"close_exits", test_close_exits},
};

}  // namespace

int main(int argc, char **argv) {
  return run_unit_cases(argc, argv, kTests);
}
