// Unit testbench of the table builder and the table behind it.

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "Vbuilder_tb_top.h"
#include "Vbuilder_tb_top_RM_IHPSG13_1P_1024x32_c2_bm_bist.h"
#include "Vbuilder_tb_top___024root.h"
#include "Vbuilder_tb_top_builder_tb_top.h"
#include "Vbuilder_tb_top_pmr_table.h"
#include "Vbuilder_tb_top_pmr_table_ram.h"
#include "coverage_file.h"
#include "verilated.h"

// SIZES
static const int kPiNum = 13;
static const int kCodeNum = 128;
static const int kLookupNum = 14;
static const int kStep = 512;
static const int kPeriod = 65536;
static const int kGapLimit = 1536;
static const int kSpanLimit = 1024;
static const uint64_t kBuildTimeout = 200000;

// REFERENCE MODEL
struct Entry {
  int code;      // 0 to 128
  int residue;   // -128 to 127
  int64_t phase;
};

struct RefTable {
  int64_t phase[kCodeNum + 1];
  Entry entry[kCodeNum];
  bool mono_fail;
  bool gap_fail;
  bool span_fail;
  bool pass() const { return !mono_fail && !gap_fail && !span_fail; }
};

// The builder takes up to 2^15 samples, the count of a widened retry. The
// register limit of 14 is applied before the builder.
static const int kLog2Min = 4;
static const int kLog2Wide = 15;

static int clamp_log2(int log2) {
  if (log2 < kLog2Min) return kLog2Min;
  if (log2 > kLog2Wide) return kLog2Wide;
  return log2;
}

static int measured_phase(uint32_t x, uint32_t e, int log2) {
  int l = clamp_log2(log2);
  uint32_t f = (x << (15 - l)) & 0xFFFFu;
  uint32_t n = 1u << l;
  if (e > n / 2) return (int)f;
  return (int)((65536u - f) % 65536u);
}

static int64_t arith_shift(int64_t v, int s) {
  // floor division by 2^s, as >>> does on a signed value
  return (v >= 0) ? (v >> s) : -(((-v) + ((int64_t)1 << s) - 1) >> s);
}

// Phase of a code, table build and table checks, taken over all codes.
static RefTable reference(const uint32_t *xor_count, const uint32_t *early_count, int log2,
                          int mono_tol) {
  RefTable t;
  int m_prev = 0;
  for (int c = 0; c < kCodeNum; c++) {
    int m = measured_phase(xor_count[c], early_count[c], log2);
    if (c == 0) {
      t.phase[0] = 0;
    } else {
      int d = (int16_t)(uint16_t)((m - m_prev) & 0xFFFF);
      t.phase[c] = t.phase[c - 1] + d;
    }
    m_prev = m;
  }
  t.phase[kCodeNum] = kPeriod;

  for (int k = 0; k < kCodeNum; k++) {
    int64_t g = (int64_t)kStep * k;
    int best = 0;
    int64_t best_dist = std::llabs(t.phase[0] - g);
    for (int c = 1; c <= kCodeNum; c++) {
      int64_t dist = std::llabs(t.phase[c] - g);
      if (dist < best_dist) {
        best = c;
        best_dist = dist;
      }
    }
    int64_t r = arith_shift(t.phase[best] - g + 8, 4);
    if (r > 127) r = 127;
    if (r < -128) r = -128;
    t.entry[k].code = best;
    t.entry[k].residue = (int)r;
    t.entry[k].phase = t.phase[best];
  }

  int64_t tol = (int64_t)mono_tol * 16;
  int64_t high = t.phase[0];
  t.mono_fail = false;
  for (int c = 1; c < kCodeNum; c++) {
    if (t.phase[c] < high - tol) t.mono_fail = true;
    if (t.phase[c] > high) high = t.phase[c];
  }

  t.gap_fail = false;
  for (int k = 0; k + 1 < kCodeNum; k++) {
    if (t.entry[k].code != t.entry[k + 1].code &&
        std::llabs(t.entry[k + 1].phase - t.entry[k].phase) > kGapLimit)
      t.gap_fail = true;
  }
  if (t.entry[kCodeNum - 1].phase < kPeriod - kGapLimit) t.gap_fail = true;

  t.span_fail = std::llabs(t.phase[kCodeNum - 1] + kStep - kPeriod) > kSpanLimit;
  return t;
}

// STIMULUS
enum CurveKind {
  CURVE_SMOOTH,
  CURVE_DENSE_SPARSE,
  CURVE_WRAP_BACK,
  CURVE_END_PAST,
  CURVE_EDGE,
  CURVE_MONO_FAIL,
  CURVE_GAP_FAIL,
  CURVE_SPAN_FAIL,
  CURVE_RANDOM,
  CURVE_KIND_NUM
};

static const char *kCurveName[CURVE_KIND_NUM] = {"smooth",   "dense-sparse", "wrap-back", "end-past", "edge",
                                                 "mono-fail", "gap-fail",     "span-fail", "random"};

struct Rng {
  std::mt19937_64 gen;
  explicit Rng(uint64_t seed) : gen(seed) {}
  int range(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(gen); }
  double real(double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(gen); }
  bool chance(double p) { return real(0.0, 1.0) < p; }
};

// True phase of every code relative to code 0, in phase units.
static std::vector<double> make_curve(Rng &rng, CurveKind kind, int mono_tol) {
  std::vector<double> t(kCodeNum);
  double step[kCodeNum];
  for (int c = 0; c < kCodeNum; c++) step[c] = kStep;

  if (kind == CURVE_DENSE_SPARSE || kind == CURVE_GAP_FAIL || rng.chance(0.3)) {
    int regions = rng.range(1, 3);
    for (int r = 0; r < regions; r++) {
      int width = rng.range(3, 12);
      int start = rng.range(1, kCodeNum - 2 * width - 1);
      double scale = (kind == CURVE_GAP_FAIL && r == 0) ? rng.real(3.2, 5.0) : rng.real(1.2, 2.6);
      // sparse then dense, so the period stays one turn
      for (int c = start; c < start + width; c++) step[c] *= scale;
      double give = (scale - 1.0) * width * kStep / width;
      for (int c = start + width; c < start + 2 * width; c++) step[c] = std::max(40.0, step[c] - give);
    }
  }

  t[0] = 0.0;
  for (int c = 1; c < kCodeNum; c++) t[c] = t[c - 1] + step[c];
  double total = t[kCodeNum - 1] + kStep;
  for (int c = 1; c < kCodeNum; c++) t[c] *= (double)kPeriod / total;

  // INL of low harmonics, up to four steps in all
  int harmonics = rng.range(0, 3);
  double budget = rng.real(0.0, 4.0 * kStep);
  for (int h = 1; h <= harmonics; h++) {
    double amp = budget / harmonics * rng.real(0.2, 1.0);
    double phi = rng.real(0.0, 6.2832);
    for (int c = 0; c < kCodeNum; c++)
      t[c] += amp * (std::sin(6.2832 * h * c / kCodeNum + phi) - std::sin(phi));
  }

  // backward steps at the quadrant boundaries of the interpolator
  if (rng.chance(0.5)) {
    for (int q = 32; q < kCodeNum; q += 32) {
      if (rng.chance(0.7)) t[q] = t[q - 1] - rng.real(0.0, mono_tol * 16.0 * 0.9);
    }
  }

  if (kind == CURVE_WRAP_BACK) {
    t[1] = -rng.real(0.0, mono_tol * 16.0 * 0.9);
    t[kCodeNum - 1] = kPeriod + rng.real(0.0, 500.0);
  }
  // code 127 lands past 65,536 with a wide step before it, so the wrap
  // code can still win index 127 after the codes below have gone past it
  if (kind == CURVE_END_PAST) {
    t[kCodeNum - 1] = kPeriod + rng.real(20.0, 450.0);
    t[kCodeNum - 2] = kPeriod - kStep - rng.real(300.0, 700.0);
    t[kCodeNum - 3] = std::min(t[kCodeNum - 3], t[kCodeNum - 2] - 100.0);
  }
  if (kind == CURVE_MONO_FAIL) {
    int c = rng.range(2, kCodeNum - 2);
    double high = t[0];
    for (int i = 0; i < c; i++) high = std::max(high, t[i]);
    t[c] = high - mono_tol * 16.0 - rng.real(20.0, 3000.0);
  }
  if (kind == CURVE_SPAN_FAIL) {
    double scale = rng.chance(0.5) ? rng.real(1.025, 1.08) : rng.real(0.92, 0.975);
    for (int c = 0; c < kCodeNum; c++) t[c] *= scale;
  }
  return t;
}

static void make_counts(Rng &rng, const std::vector<double> &t, int log2, uint32_t *xor_count,
                        uint32_t *early_count) {
  int l = clamp_log2(log2);
  uint32_t n = 1u << l;
  double offset = rng.real(0.0, kPeriod);
  for (int c = 0; c < kCodeNum; c++) {
    double theta = std::fmod(t[c] + offset + 64.0 * kPeriod, (double)kPeriod);
    double duty = (theta <= kPeriod / 2) ? 2.0 * theta / kPeriod : 2.0 - 2.0 * theta / kPeriod;
    long x = std::lround(duty * n + rng.real(-0.7, 0.7));
    if (x < 0) x = 0;
    if (x > (long)n) x = n;
    xor_count[c] = (uint32_t)x;
    // the early detector is unsure near 0 and half a period
    double edge = std::min(std::min(theta, std::fabs(theta - kPeriod / 2)), kPeriod - theta);
    if (edge < 200.0) {
      early_count[c] = (uint32_t)rng.range(0, n);
    } else {
      early_count[c] = (theta < kPeriod / 2) ? n - rng.range(0, n / 16) : rng.range(0, n / 16);
    }
  }
}

// Counts that give exactly the even phases asked for, when the sample
// count resolves them, at a random offset unless one is given.
static void make_exact_counts(Rng &rng, const std::vector<int64_t> &p, int log2, uint32_t *xor_count,
                              uint32_t *early_count, int64_t offset = -1) {
  int l = clamp_log2(log2);
  uint32_t n = 1u << l;
  int shift = 15 - l;
  if (offset < 0) offset = (int64_t)rng.range(0, (kPeriod >> shift) - 1) << shift;
  for (int c = 0; c < kCodeNum; c++) {
    int64_t m = ((p[c] + offset) % kPeriod + kPeriod) % kPeriod;
    if (m <= kPeriod / 2) {
      xor_count[c] = (uint32_t)(m >> shift);
      early_count[c] = n;
    } else {
      xor_count[c] = (uint32_t)((kPeriod - m) >> shift);
      early_count[c] = 0;
    }
  }
}

// An ideal curve with one rule taken to its limit, one grain either side.
static std::vector<int64_t> make_edge_curve(Rng &rng, int log2, int mono_tol) {
  int64_t grain = (int64_t)1 << (15 - clamp_log2(log2));
  int64_t delta = grain * rng.range(-1, 1);
  std::vector<int64_t> p(kCodeNum);
  for (int c = 0; c < kCodeNum; c++) p[c] = (int64_t)kStep * c;
  int rule = rng.range(0, 3);
  if (rule == 0) {
    // a backward code right at the monotonic tolerance
    int c0 = rng.range(2, kCodeNum - 2);
    p[c0] = p[c0 - 1] - (int64_t)mono_tol * 16 + delta;
  } else if (rule == 1) {
    // a wide step of three steps, the gap limit, made up by dense codes
    int c0 = rng.range(1, kCodeNum - 12);
    int64_t jump = 3 * kStep + delta;
    for (int c = c0 + 1; c < kCodeNum; c++) p[c] = p[c0] + jump + (int64_t)kStep * (c - c0 - 1);
    int64_t extra = jump - kStep;
    for (int c = c0 + 2; c < kCodeNum; c++) {
      int64_t pull = std::min<int64_t>(extra, (int64_t)256 * (c - c0 - 1));
      p[c] -= pull;
    }
  } else if (rule == 2) {
    // code 127 one span limit away from one period less a step
    p[kCodeNum - 1] = kPeriod - kStep + (rng.chance(0.5) ? -kSpanLimit : kSpanLimit) + delta;
  } else {
    // code 127 runs far enough past 65,536 that index 127 looks settled on
    // code 126, although the wrap code is nearer
    int64_t below = grain * rng.range(1, 300 / (int)grain);
    int64_t past = below + grain * rng.range(1, 400 / (int)grain);
    p[kCodeNum - 2] = kPeriod - 2 * kStep - below;
    p[kCodeNum - 1] = kPeriod + (int64_t)mono_tol * 16 + past;
  }
  return p;
}

// Codes 30 to 34 at 30.0, 32.9, 31.0, 32.0 and 33.0 steps: the codes that
// run backwards after code 31 are the nearest ones for indices 31 to 33.
static std::vector<int64_t> backward_quadrant_curve() {
  std::vector<int64_t> p(kCodeNum);
  for (int c = 0; c < kCodeNum; c++) p[c] = (int64_t)kStep * c;
  const double steps[5] = {30.0, 32.9, 31.0, 32.0, 33.0};
  for (int i = 0; i < 5; i++) p[30 + i] = 2 * std::llround(steps[i] * kStep / 2.0);
  return p;
}

static std::vector<int64_t> ideal_curve() {
  std::vector<int64_t> p(kCodeNum);
  for (int c = 0; c < kCodeNum; c++) p[c] = (int64_t)kStep * c;
  return p;
}

static void make_random_counts(Rng &rng, int log2, uint32_t *xor_count, uint32_t *early_count) {
  uint32_t n = 1u << clamp_log2(log2);
  for (int c = 0; c < kCodeNum; c++) {
    xor_count[c] = rng.range(0, n);
    early_count[c] = rng.range(0, n);
  }
}

// BENCH
struct Bench {
  VerilatedContext *ctx;
  Vbuilder_tb_top *top;
  uint64_t cycle = 0;
  unsigned passed = 0;
  unsigned failed = 0;
  unsigned reported = 0;

  Bench(int argc, char **argv) {
    ctx = new VerilatedContext;
    ctx->commandArgs(argc, argv);
    ctx->randReset(2);
    ctx->fatalOnError(false);
    top = new Vbuilder_tb_top{ctx};
  }
  ~Bench() {
    top->final();
    pmr_write_coverage(ctx);
    delete top;
    delete ctx;
  }

  void check(bool ok, const char *what, int pi = -1, int index = -1) {
    if (ok) {
      passed++;
      return;
    }
    failed++;
    if (reported++ < 40) printf("FAIL cycle %llu: %s (pi %d, index %d)\n", (unsigned long long)cycle, what, pi, index);
  }

  // drive inputs, evaluate, then call tick() for the rising edge
  void settle() {
    top->clk = 0;
    top->eval();
  }
  void tick() {
    top->clk = 1;
    top->eval();
    cycle++;
    ctx->timeInc(1);
    top->clk = 0;
    top->eval();
    ctx->timeInc(1);
  }
};

static void set_field(VlWide<4> &bus, int lsb, int width, uint32_t value) {
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1u)
      bus[bit / 32] |= mask;
    else
      bus[bit / 32] &= ~mask;
  }
}

static uint16_t entry_word(int code, int residue) {
  uint16_t body = (uint16_t)((code & 0x7F) | ((residue & 0xFF) << 7));
  uint16_t parity = (uint16_t)(__builtin_popcount(body) & 1);
  return (uint16_t)(body | (parity << 15));
}

// TABLE ACCESS
static uint32_t &sram_word(Vbuilder_tb_top *top, int word) {
  return top->rootp->builder_tb_top->u_table->u_ram->u_macro->mem[word];
}

static bool odd_parity(uint16_t v) { return __builtin_popcount(v) & 1; }

// Stored entries as the SRAM should hold them, with the cycle of the last
// write so that a read granted before it sees the old value.
struct TableModel {
  bool known[kPiNum][kCodeNum] = {};
  uint16_t word[kPiNum][kCodeNum];
  uint16_t old_word[kPiNum][kCodeNum];
  bool old_known[kPiNum][kCodeNum] = {};
  uint64_t write_cycle[kPiNum][kCodeNum] = {};
  uint32_t valid_mask = 0;
  uint32_t old_valid_mask = 0;
  uint64_t valid_cycle = 0;  // first cycle with valid_mask

  void write(int pi, int index, uint16_t value, uint64_t cycle) {
    old_known[pi][index] = known[pi][index];
    old_word[pi][index] = word[pi][index];
    known[pi][index] = true;
    word[pi][index] = value;
    write_cycle[pi][index] = cycle;
  }
  // entry seen by an access granted in cycle grant
  bool read(int pi, int index, uint64_t grant, uint16_t &value) const {
    if (known[pi][index] && write_cycle[pi][index] < grant) {
      value = word[pi][index];
      return true;
    }
    value = old_word[pi][index];
    return old_known[pi][index];
  }
  bool valid(int pi, uint64_t grant) const {
    uint32_t mask = (grant >= valid_cycle) ? valid_mask : old_valid_mask;
    return (mask >> pi) & 1;
  }
  void set_valid(uint32_t mask, uint64_t cycle) {
    old_valid_mask = valid_mask;
    valid_mask = mask;
    valid_cycle = cycle;
  }
};

struct Requester {
  bool busy = false;
  int pi = 0;
  int index = 0;
  uint64_t since = 0;
};

// Lookup requesters and the debug reader, driven before each edge and
// checked against the table model after it settles.
struct PortAgent {
  Requester req[kLookupNum];
  bool dbg_busy = false;
  int dbg_pi = 0;
  int dbg_index = 0;
  uint64_t dbg_since = 0;
  double load = 0.0;
  double dbg_load = 0.0;
  uint32_t active = 0;
  int focus_pi = -1;
  int focus_index = -1;
  unsigned acks = 0;
  unsigned dbg_acks = 0;
  unsigned issued = 0;
  bool kick = false;  // the next drive issues one request whatever the load
  unsigned starve_limit = 400;

  void pick_load(Rng &rng) {
    // light loads too, so a requester can find the port idle right after
    // its own acknowledge
    load = std::pow(10.0, rng.real(-2.5, 0.0));
    dbg_load = rng.chance(0.3) ? 0.0 : rng.real(0.0, 0.3);
    active = (uint32_t)rng.range(1, (1 << kLookupNum) - 1);
    if (rng.chance(0.3)) active = 1u << rng.range(0, kLookupNum - 1);
    kick = true;
  }

  void drive(Bench &b, Rng &rng) {
    Vbuilder_tb_top *top = b.top;
    for (int r = 0; r < kLookupNum; r++) {
      if (!req[r].busy && ((active >> r) & 1) && (kick || rng.chance(load))) {
        kick = false;
        issued++;
        req[r].busy = true;
        bool focus = focus_pi >= 0 && rng.chance(0.2);
        req[r].pi = focus ? focus_pi : rng.range(0, kPiNum - 1);
        req[r].index = focus ? focus_index : rng.range(0, kCodeNum - 1);
        req[r].since = b.cycle;
      }
    }
    if (!dbg_busy && rng.chance(dbg_load)) {
      dbg_busy = true;
      bool focus = focus_pi >= 0 && rng.chance(0.2);
      dbg_pi = focus ? focus_pi : rng.range(0, kPiNum - 1);
      dbg_index = focus ? focus_index : rng.range(0, kCodeNum - 1);
      dbg_since = b.cycle;
    }
    uint32_t lk_req = 0;
    uint64_t lk_pi = 0;
    for (int r = 0; r < kLookupNum; r++) {
      if (req[r].busy) lk_req |= 1u << r;
      set_field(top->lk_index, r * 7, 7, req[r].index);
      lk_pi |= (uint64_t)req[r].pi << (4 * r);
    }
    top->lk_req = lk_req;
    top->lk_pi = lk_pi;
    top->dbg_req = dbg_busy;
    top->dbg_pi = dbg_pi;
    top->dbg_index = dbg_index;
  }

  void observe(Bench &b, const TableModel &model) {
    Vbuilder_tb_top *top = b.top;
    uint64_t grant = b.cycle - 2;
    uint32_t ack = top->lk_ack;
    b.check(__builtin_popcount(ack) <= 1, "one lookup acknowledge per cycle");
    for (int r = 0; r < kLookupNum; r++) {
      if (!((ack >> r) & 1)) continue;
      acks++;
      if (!req[r].busy) {
        b.check(false, "acknowledge without a request", r);
        continue;
      }
      int pi = req[r].pi;
      int index = req[r].index;
      int got_res = top->lk_residue;
      got_res = (got_res >= 128) ? got_res - 256 : got_res;
      uint16_t raw;
      if (!model.valid(pi, grant)) {
        b.check(top->lk_perr == 0 && top->lk_code == index && got_res == 0, "identity lookup", pi, index);
      } else if (model.read(pi, index, grant, raw)) {
        bool perr = odd_parity(raw);
        int code = raw & 0x7F;
        int residue = (int8_t)((raw >> 7) & 0xFF);
        bool ok = perr ? (top->lk_perr == 1) : (top->lk_perr == 0 && top->lk_code == code && got_res == residue);
        b.check(ok, "lookup response", pi, index);
      }
      req[r].busy = false;
    }
    for (int r = 0; r < kLookupNum; r++) {
      if (req[r].busy && b.cycle - req[r].since > starve_limit) {
        b.check(false, "lookup starved", r);
        req[r].busy = false;
      }
    }
    if (top->dbg_ack) {
      dbg_acks++;
      if (!dbg_busy) {
        b.check(false, "debug acknowledge without a request");
      } else {
        uint16_t raw;
        uint16_t got = top->dbg_entry;
        b.check(top->dbg_perr == odd_parity(got), "debug parity flag", dbg_pi, dbg_index);
        if (model.read(dbg_pi, dbg_index, grant, raw)) {
          b.check(got == raw, "debug read", dbg_pi, dbg_index);
          if (got != raw && b.reported < 40)
            printf("  got 0x%04x want 0x%04x, written in cycle %llu, granted in cycle %llu\n", got, raw,
                   (unsigned long long)model.write_cycle[dbg_pi][dbg_index], (unsigned long long)grant);
        }
        dbg_busy = false;
      }
    }
    if (dbg_busy && b.cycle - dbg_since > starve_limit) {
      b.check(false, "debug read starved", dbg_pi, dbg_index);
      dbg_busy = false;
    }
  }

  bool any_busy() const {
    for (int r = 0; r < kLookupNum; r++)
      if (req[r].busy) return true;
    return dbg_busy;
  }

  // no new requests, every open one runs to its acknowledge
  void drain(Bench &b, Rng &rng, const TableModel &model) {
    load = 0.0;
    dbg_load = 0.0;
    for (unsigned n = 0; n < starve_limit + 8 && any_busy(); n++) {
      drive(b, rng);
      b.settle();
      observe(b, model);
      b.tick();
    }
    b.check(!any_busy(), "requests drained");
    b.top->lk_req = 0;
    b.top->dbg_req = 0;
    b.settle();
  }
};

struct Written {
  int count = 0;
  int code[kCodeNum];
  int residue[kCodeNum];
};

struct BuildStats {
  unsigned tables = 0;
  unsigned pass = 0;
  unsigned mono = 0;
  unsigned gap = 0;
  unsigned span = 0;
  unsigned by_kind[CURVE_KIND_NUM] = {};
  unsigned stall_cycles = 0;
};

// One build of all 13 tables, checked against the reference.
static void run_build(Bench &b, Rng &rng, int build, BuildStats &stats, Written *written, RefTable *ref,
                      TableModel &model, PortAgent &agent) {
  Vbuilder_tb_top *top = b.top;
  int log2 = rng.chance(0.1) ? rng.range(0, 15) : rng.range(4, 14);
  int mono_tol = rng.chance(0.2) ? rng.range(0, 127) : (rng.chance(0.5) ? 64 : rng.range(16, 100));
  if (rng.chance(0.1)) mono_tol = rng.range(0, 8);
  if (build == 0) {
    log2 = 14;
    mono_tol = 64;
  }
  // a widened retry: 2^15 samples, so code 64 of an ideal curve at offset
  // 0 counts every sample high
  if (build == 1) {
    log2 = kLog2Wide;
    mono_tol = 64;
  }
  double gap_chance = rng.real(0.0, 0.6);
  double stall_chance = rng.chance(0.3) ? rng.real(0.0, 0.7) : 0.0;

  static uint32_t xor_count[kPiNum][kCodeNum];
  static uint32_t early_count[kPiNum][kCodeNum];
  CurveKind kind[kPiNum];
  for (int pi = 0; pi < kPiNum; pi++) {
    kind[pi] = (CurveKind)(rng.chance(0.45) ? CURVE_SMOOTH : rng.range(0, CURVE_KIND_NUM - 1));
    if (rng.chance(0.15)) kind[pi] = CURVE_EDGE;
    if (kind[pi] == CURVE_EDGE && clamp_log2(log2) < 11) kind[pi] = CURVE_SMOOTH;
    if (build == 0 && pi == 0) {
      make_exact_counts(rng, backward_quadrant_curve(), log2, xor_count[pi], early_count[pi]);
    } else if (build == 1 && pi == 0) {
      make_exact_counts(rng, ideal_curve(), log2, xor_count[pi], early_count[pi], 0);
    } else if (build == 1 && pi == 1) {
      make_exact_counts(rng, backward_quadrant_curve(), log2, xor_count[pi], early_count[pi]);
    } else if (kind[pi] == CURVE_RANDOM) {
      make_random_counts(rng, log2, xor_count[pi], early_count[pi]);
    } else if (kind[pi] == CURVE_EDGE) {
      make_exact_counts(rng, make_edge_curve(rng, log2, mono_tol), log2, xor_count[pi], early_count[pi]);
    } else {
      std::vector<double> t = make_curve(rng, kind[pi], mono_tol);
      make_counts(rng, t, log2, xor_count[pi], early_count[pi]);
    }
    ref[pi] = reference(xor_count[pi], early_count[pi], log2, mono_tol);
    written[pi].count = 0;
    stats.by_kind[kind[pi]]++;
  }

  top->cfg_log2 = log2 & 0xF;
  top->cfg_mono_tol = mono_tol;

  // an abandoned build first: lb_start in the middle of the stream must
  // leave at most the one write already presented
  if (rng.chance(0.1)) {
    top->lb_start = 1;
    b.settle();
    b.tick();
    top->lb_start = 0;
    int stop = rng.range(1, kPiNum * kCodeNum - 1);
    for (int n = 0; n < stop;) {
      top->res_valid = 1;
      top->res_pi = n % kPiNum;
      top->res_code = n / kPiNum;
      top->res_xor = rng.range(0, 1 << clamp_log2(log2));
      top->res_early = rng.range(0, 1 << clamp_log2(log2));
      top->res_last = 0;
      top->tw_stall = rng.chance(stall_chance);
      b.settle();
      if (top->res_ready) n++;
      if (top->tw_valid && top->tw_ready)
        model.write(top->tw_pi, top->tw_index, entry_word(top->tw_code, top->tw_residue), b.cycle);
      b.tick();
    }
    top->res_valid = 0;
    top->lb_start = 1;
    b.settle();
    int late = 0;
    if (top->tw_valid && top->tw_ready) {
      late++;
      model.write(top->tw_pi, top->tw_index, entry_word(top->tw_code, top->tw_residue), b.cycle);
    }
    b.tick();
    top->lb_start = 0;
    for (int n = 0; n < 40; n++) {
      top->tw_stall = (n < 3) ? rng.chance(stall_chance) : 0;
      b.settle();
      if (top->tw_valid && top->tw_ready) {
        late++;
        model.write(top->tw_pi, top->tw_index, entry_word(top->tw_code, top->tw_residue), b.cycle);
      }
      if (top->lb_done) b.check(false, "lb_done after an abandoned build");
      b.tick();
    }
    b.check(late <= 1, "abandoned build stops writing");
    b.settle();
    b.check(!top->tw_valid, "abandoned build leaves no write");
  }

  top->lb_start = 1;
  top->tv_clear = 1;
  top->res_valid = 0;
  b.settle();
  b.check(!(top->tw_valid && top->tw_ready), "no write left from the last build");
  b.tick();
  model.set_valid(0, b.cycle);
  top->lb_start = 0;
  top->tv_clear = 0;
  b.settle();
  b.check(top->lb_pass == 0 && top->lb_fail_mono == 0 && top->lb_fail_gap == 0 && top->lb_fail_span == 0,
          "outcome cleared by lb_start");
  agent.pick_load(rng);
  // writes hold the port, so lookups may wait for a whole burst
  agent.starve_limit = 4000;

  int seq = 0;  // next result, code major
  int done_count = 0;
  bool order_ok = true;
  uint64_t start = b.cycle;
  uint64_t done_cycle = 0;
  bool held = false;
  uint32_t held_write = 0;
  while (b.cycle - start < kBuildTimeout) {
    // results with random gaps, held until taken
    if (!top->res_valid && seq < kPiNum * kCodeNum && !rng.chance(gap_chance)) {
      int code = seq / kPiNum;
      int pi = seq % kPiNum;
      top->res_valid = 1;
      top->res_pi = pi;
      top->res_code = code;
      top->res_xor = xor_count[pi][code];
      top->res_early = early_count[pi][code];
      top->res_last = (seq == kPiNum * kCodeNum - 1);
    }
    top->tw_stall = rng.chance(stall_chance);
    agent.drive(b, rng);
    b.settle();
    agent.observe(b, model);

    bool res_fire = top->res_valid && top->res_ready;
    uint32_t tw_now = ((uint32_t)top->tw_pi << 24) | ((uint32_t)top->tw_index << 16) |
                      ((uint32_t)top->tw_code << 8) | top->tw_residue;
    if (held) b.check(top->tw_valid && tw_now == held_write, "stalled write held until taken");
    held = top->tw_valid && !top->tw_ready;
    held_write = tw_now;
    if (held) stats.stall_cycles++;
    if (top->tw_valid && top->tw_ready) {
      int pi = top->tw_pi;
      if (pi >= kPiNum) {
        b.check(false, "write to an interpolator above 12", pi, top->tw_index);
      } else {
        Written &w = written[pi];
        if (w.count >= kCodeNum || top->tw_index != w.count) {
          order_ok = false;
          b.check(false, "write out of index order", pi, top->tw_index);
        } else {
          w.code[w.count] = top->tw_code;
          int r = top->tw_residue;
          w.residue[w.count] = (r >= 128) ? r - 256 : r;
          w.count++;
          model.write(pi, top->tw_index, entry_word(top->tw_code, top->tw_residue), b.cycle);
        }
      }
      if (done_count) b.check(false, "write after lb_done", pi, top->tw_index);
    }
    if (top->lb_done) {
      done_count++;
      if (done_count == 1) done_cycle = b.cycle;
    }
    b.tick();
    if (res_fire) {
      seq++;
      top->res_valid = 0;
      top->res_last = 0;
    }
    if (done_count && b.cycle > done_cycle + 20) break;
  }
  top->res_valid = 0;
  top->tw_stall = 0;
  agent.drain(b, rng, model);
  agent.starve_limit = 400;
  b.settle();

  b.check(done_count == 1, "lb_done pulses once per build");
  b.check(seq == kPiNum * kCodeNum, "every result taken");
  if (!done_count) {
    // the cycle watchdog of a build ends the run
    printf("FAIL build %d did not finish within %llu cycles\n", build,
           (unsigned long long)kBuildTimeout);
    printf("%u passed, %u failed\n", b.passed, b.failed);
    exit(1);
  }

  uint32_t pass = top->lb_pass;
  uint32_t mono = top->lb_fail_mono;
  uint32_t gap = top->lb_fail_gap;
  uint32_t span = top->lb_fail_span;
  for (int pi = 0; pi < kPiNum; pi++) {
    const RefTable &t = ref[pi];
    stats.tables++;
    stats.pass += t.pass();
    stats.mono += t.mono_fail;
    stats.gap += t.gap_fail;
    stats.span += t.span_fail;
    b.check(written[pi].count == kCodeNum, "128 entries written", pi, written[pi].count);
    b.check(((pass >> pi) & 1) == t.pass(), "lb_pass", pi);
    b.check(((mono >> pi) & 1) == t.mono_fail, "lb_fail_mono", pi);
    b.check(((span >> pi) & 1) == t.span_fail, "lb_fail_span", pi);
    // the gap flag of a table that runs backwards depends on the window
    if (!t.mono_fail) b.check(((gap >> pi) & 1) == t.gap_fail, "lb_fail_gap", pi);
    if (!t.mono_fail && !t.gap_fail && written[pi].count == kCodeNum) {
      bool same = true;
      int first_bad = -1;
      for (int k = 0; k < kCodeNum; k++) {
        if (written[pi].code[k] != (t.entry[k].code & 0x7F) || written[pi].residue[k] != t.entry[k].residue) {
          if (first_bad < 0) first_bad = k;
          same = false;
        }
      }
      b.check(same, "entries equal the reference", pi, first_bad);
      if (!same && b.reported < 40) {
        int k = first_bad;
        printf("  build %d kind %s log2 %d tol %d: index %d got code %d res %d, want code %d res %d\n", build,
               kCurveName[kind[pi]], log2, mono_tol, k, written[pi].code[k], written[pi].residue[k],
               t.entry[k].code, t.entry[k].residue);
      }
    }
  }
  (void)order_ok;
}

// Lookups and debug reads on the stored tables, optionally with one SRAM
// bit flipped so that its entry must show a parity error.
static void run_table(Bench &b, Rng &rng, TableModel &model, PortAgent &agent, unsigned cycles, bool flip) {
  Vbuilder_tb_top *top = b.top;
  uint32_t valid_mask = top->lb_pass;
  top->tv_set = valid_mask;
  b.settle();
  b.tick();
  model.set_valid(valid_mask, b.cycle);
  top->tv_set = 0;
  b.settle();
  b.check(top->tv_valid == valid_mask, "valid flags follow tv_set");

  agent.focus_pi = -1;
  if (flip) {
    int pi = rng.range(0, kPiNum - 1);
    int index = rng.range(0, kCodeNum - 1);
    int bit = rng.range(0, 15);
    uint32_t &mem = sram_word(top, pi * 64 + index / 2);
    mem ^= 1u << (bit + ((index & 1) ? 16 : 0));
    model.write(pi, index, model.word[pi][index] ^ (1u << bit), 0);
    agent.focus_pi = pi;
    agent.focus_index = index;
  }

  agent.pick_load(rng);
  unsigned acks = agent.acks;
  unsigned issued = agent.issued;
  for (unsigned n = 0; n < cycles; n++) {
    agent.drive(b, rng);
    b.settle();
    agent.observe(b, model);
    b.tick();
  }
  agent.drain(b, rng, model);
  b.check(agent.acks > acks && agent.acks - acks == agent.issued - issued, "every lookup answered");
  agent.focus_pi = -1;
}

int main(int argc, char **argv) {
  uint64_t seed = 1;
  int builds = 200;
  for (int i = 1; i < argc; i++) {
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 0);
    if (!strncmp(argv[i], "+builds=", 8)) builds = atoi(argv[i] + 8);
  }
  Bench b(argc, argv);
  Rng rng(seed);
  Vbuilder_tb_top *top = b.top;

  // RESET
  top->rst_n = 0;
  top->lb_start = 0;
  top->res_valid = 0;
  top->tw_stall = 0;
  top->tv_clear = 0;
  top->tv_set = 0;
  top->lk_req = 0;
  top->dbg_req = 0;
  b.settle();
  for (int n = 0; n < 3; n++) b.tick();
  top->rst_n = 1;
  b.settle();
  b.tick();
  b.check(top->tv_valid == 0, "no table valid after reset");

  BuildStats stats;
  static Written written[kPiNum];
  static RefTable ref[kPiNum];
  static TableModel model;
  PortAgent agent;
  for (int build = 0; build < builds; build++) {
    run_build(b, rng, build, stats, written, ref, model, agent);
    if (build == 0) {
      b.check(written[0].count == kCodeNum && written[0].code[30] == 30 && written[0].code[31] == 32 &&
                  written[0].code[32] == 33 && written[0].code[33] == 34,
              "backward codes at a quadrant boundary give indices 31 to 33");
    }
    if (build == 1) {
      bool identity = written[0].count == kCodeNum;
      for (int k = 0; identity && k < kCodeNum; k++)
        identity = written[0].code[k] == k && written[0].residue[k] == 0;
      b.check(identity && ((top->lb_pass >> 0) & 1), "ideal curve at 2^15 samples maps every index to itself");
      b.check(written[1].count == kCodeNum && written[1].code[31] == 32 && written[1].code[32] == 33 &&
                  written[1].code[33] == 34,
              "backward codes at 2^15 samples give indices 31 to 33");
    }
    bool ready = true;
    for (int pi = 0; pi < kPiNum; pi++) ready = ready && written[pi].count == kCodeNum;
    if (ready && (build % 2 == 0)) run_table(b, rng, model, agent, 600, build % 4 == 0);
  }
  b.check(agent.dbg_acks > 0, "debug reads answered");

  printf("seed %llu, %d builds, %u tables: %u pass, %u monotonic, %u gap, %u span fails in the reference\n",
         (unsigned long long)seed, builds, stats.tables, stats.pass, stats.mono, stats.gap, stats.span);
  printf("curves:");
  for (int k = 0; k < CURVE_KIND_NUM; k++) printf(" %s %u", kCurveName[k], stats.by_kind[k]);
  printf(", %u stalled write cycles, %u lookups, %u debug reads\n", stats.stall_cycles, agent.acks, agent.dbg_acks);
  if (b.ctx->gotError()) {
    b.failed++;
    printf("FAIL assertion or simulation error\n");
  }
  printf("%u passed, %u failed\n", b.passed, b.failed);
  return b.failed ? 1 : 0;
}
