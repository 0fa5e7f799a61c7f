// Unit testbench of the drift tracker's lookups, edge estimates, history and move decisions.

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <random>
#include <vector>

#include "Vtracker_tb_top.h"
#include "coverage_file.h"
#include "verilated.h"

// SIZES
static const int kLanes = 4;
static const int kPiNum = 13;
static const int kCodes = 128;
static const int kEdges = 4;  // read left, read right, write left, write right
static const int kSlots = 8;
static const int kPointsMax = 8;
static const uint64_t kWaitLimit = 5000;

static int sd16(int x) {
  x &= 0xFFFF;
  return x >= 0x8000 ? x - 0x10000 : x;
}

static int wrap128(int k) { return ((k % kCodes) + kCodes) % kCodes; }

// arithmetic shift right, rounding toward minus infinity
static int64_t asr(int64_t x, int s) { return x >= 0 ? x >> s : -((-x + (int64_t(1) << s) - 1) >> s); }

struct Rng {
  std::mt19937_64 gen;
  explicit Rng(uint64_t seed) : gen(seed) {}
  int range(int lo, int hi) { return lo + int(gen() % uint64_t(hi - lo + 1)); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(gen) < p; }
};

// TABLE, as the lookups see it
struct Table {
  int code[kPiNum][kCodes];
  int res[kPiNum][kCodes];
  bool perr[kPiNum][kCodes];

  int phase(int pi, int k) const { return (512 * wrap128(k) + 16 * res[pi][wrap128(k)]) & 0xFFFF; }
};

// Identity tables, tables with runs of repeated codes and backward codes,
// and random residues.
static void make_table(Rng &rng, Table &t, double perr_rate) {
  for (int pi = 0; pi < kPiNum; pi++) {
    int kind = rng.range(0, 3);
    int offset = rng.range(0, 127);
    int code = offset;
    for (int k = 0; k < kCodes; k++) {
      if (kind == 0) {
        t.code[pi][k] = k;
        t.res[pi][k] = 0;
      } else {
        int step = 1;
        if (kind >= 2 && rng.chance(0.25)) step = 0;   // repeated code
        if (kind == 3 && rng.chance(0.08)) step = -1;  // backward code
        if (rng.chance(0.1)) step = 2;
        if (k > 0) code += step;
        t.code[pi][k] = wrap128(code);
        t.res[pi][k] = rng.chance(0.05) ? rng.range(-128, 127) : rng.range(-20, 20);
      }
      t.perr[pi][k] = rng.chance(perr_rate);
    }
  }
}

// REFERENCE MODEL OF ONE LANE, from the interface note
struct LaneModel {
  bool armed = false;
  bool fresh = false;            // armed in this window's preparation
  int eye[2][2] = {{0, 0}, {0, 0}};  // read and write eye edges, left and right
  int est[kEdges] = {0, 0, 0, 0};
  bool hist_ok[kEdges][kSlots] = {};
  int hist[kEdges][kSlots] = {};
  int field[kEdges] = {0, 0, 0, 0};

  // plan of the window
  int span = 1;
  int count[2] = {0, 0};  // decisions in a row that wanted the same move
  bool fresh_slot[2] = {false, false};  // a valid slot since the last decision
  int dir[2] = {0, 0};
  int work[2] = {0, 0};  // read, write
  bool right[2] = {false, false};
  int base[2] = {0, 0};
  bool probe[2] = {false, false};
  bool tracked[2] = {false, false};
  bool move[2] = {false, false};
  int target[2] = {0, 0};
  int point_index[2][kPointsMax];
  int msum[2][kPointsMax];
  int arrived[2][kPointsMax];  // reads of the point whose burst came
  bool est_ok[2] = {false, false};
  int est_new[2] = {0, 0};

  int points() const { return 2 * span; }
  int visit_index(int side, int v) const {
    return right[side] ? wrap128(base[side] - span + 1 + v) : wrap128(base[side] + span - v);
  }
};

static const int kRecip[9] = {0, 65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192};

struct Lookup {
  int pi;
  int index;
};

// Decision of one interpolator, and the lookups it makes.
static void model_decide(LaneModel &m, int side, int pi, const Table &t, int hyst, int persist,
                         std::vector<Lookup> &phase_b, bool &err, unsigned &skipped) {
  int w = m.work[side];
  int p = t.phase(pi, w);
  int left = m.est[2 * side];
  int right = m.est[2 * side + 1];
  int center_abs = (left + (((right - left) & 0xFFFF) >> 1)) & 0xFFFF;
  int c = sd16(center_abs - p);
  int s = c >= 0 ? 1 : -1;
  err = t.perr[pi][w];
  int v = wrap128(w + 4 * s);
  bool found = false;
  for (int j = 1; j <= 4; j++) {
    int k = wrap128(w + s * j);
    phase_b.push_back({pi, k});
    err = err || t.perr[pi][k];
    bool other = t.code[pi][k] != t.code[pi][w];
    bool beyond = s * sd16(t.phase(pi, k) - p) > hyst;
    if (!found && other && !beyond) skipped++;
    if (!found && other && beyond) {
      found = true;
      v = k;
    }
  }
  int d = sd16(t.phase(pi, v) - p);
  int64_t lhs = int64_t(std::abs(c - d)) + hyst;
  bool fresh = m.fresh_slot[side];
  bool want = m.tracked[side] && fresh && lhs < int64_t(std::abs(c));
  int next = !want ? 0 : (m.count[side] != 0 && m.dir[side] == s) ? m.count[side] + 1 : 1;
  bool reach = want && next >= persist;
  if (fresh) {
    m.count[side] = reach ? 0 : next;
    m.dir[side] = s;
  }
  m.move[side] = reach && !err;
  m.target[side] = wrap128(w + s);
}

static int model_estimate(const LaneModel &m, int side, const Table &t, int pi, int reads) {
  int n = m.points();
  int log2r = reads == 4 ? 2 : reads == 2 ? 1 : 0;
  int d = m.right[side] ? -1 : 1;
  // outside to inside: point i is visit n - 1 - i
  std::vector<int> x(n), g(n);
  for (int i = 0; i < n; i++) {
    int v = n - 1 - i;
    int arrived = m.arrived[side][v];
    x[i] = t.phase(pi, m.visit_index(side, v));
    int corrected = std::max(0, 2 * m.msum[side][v] - 64 * arrived);
    int scale = arrived ? int((4096.0 * reads / arrived) + 0.5) : 0;
    g[i] = int((int64_t(corrected) * scale + 2048) >> 12);
  }
  int64_t area = 0;
  for (int i = 0; i + 1 < n; i++) area += int64_t(g[i] + g[i + 1]) * d * sd16(x[i + 1] - x[i]);
  int s = 7 + log2r;
  int64_t q = asr(area + (int64_t(1) << (s - 1)), s);
  int end = 8 * (64 * reads - g[0] - g[n - 1]) / reads;
  int we = int((x[n - 1] - d * q + d * end) & 0xFFFF);
  // end points held against their grid points
  int hold = side == 0 ? 512 : 1024;
  int inner = (512 * m.visit_index(side, 0) + d * hold) & 0xFFFF;
  int outer = (512 * m.visit_index(side, n - 1) - d * hold) & 0xFFFF;
  if (g[n - 1] < 8 * reads) {
    if (d * sd16(we - inner) < 0) we = inner;
  } else if (g[0] > 56 * reads) {
    if (d * sd16(we - outer) > 0) we = outer;
  }
  return we;
}

static void model_accumulate(LaneModel &m, int slot, int depth) {
  for (int e = 0; e < kEdges; e++) {
    int side = e / 2;
    if (m.tracked[side]) {
      bool mine = m.est_ok[side] && (m.right[side] == (e % 2 == 1));
      m.hist_ok[e][slot] = mine;
      if (mine) m.fresh_slot[side] = true;
      if (mine) m.hist[e][slot] = m.est_new[side];
      int64_t sum = 0;
      int cnt = 0;
      for (int j = 0; j < depth; j++) {
        int sl = (slot - j + kSlots) % kSlots;
        if (!m.hist_ok[e][sl]) continue;
        sum += sd16(m.hist[e][sl] - m.est[e]);
        cnt++;
      }
      if (cnt > 0) m.est[e] = int((m.est[e] + asr(sum * kRecip[cnt] + 32768, 16)) & 0xFFFF);
    }
    if (m.armed) {
      int diff = sd16(m.est[e] - 512 * m.work[side]);
      int64_t f = asr(diff + 64, 7);
      if (f > 127) f = 127;
      if (f < -128) f = -128;
      m.field[e] = int(f);
    }
  }
}

// BENCH
struct Bench {
  VerilatedContext *ctx;
  Vtracker_tb_top *top;
  uint64_t cycle = 0;
  unsigned passed = 0;
  unsigned failed = 0;
  unsigned reported = 0;

  // lookup agent
  const Table *table = nullptr;
  bool in_flight = false;
  int countdown = 0;
  int flight_pi = 0;
  int flight_index = 0;
  Rng *rng = nullptr;
  std::vector<Lookup> seen;
  unsigned fail_pulses = 0;
  unsigned parity_pulses = 0;
  unsigned fail_lane_bits[kLanes] = {};
  std::function<void()> agent;  // plays the window's neighbours before each edge

  Bench(int argc, char **argv) {
    ctx = new VerilatedContext;
    ctx->commandArgs(argc, argv);
    ctx->randReset(2);
    ctx->fatalOnError(false);
    top = new Vtracker_tb_top{ctx};
  }
  ~Bench() {
    top->final();
    pmr_write_coverage(ctx);
    delete top;
    delete ctx;
  }

  void check(bool ok, const char *what, int lane = -1, int value = 0, int expect = 0) {
    if (ok) {
      passed++;
      return;
    }
    failed++;
    if (reported++ < 40)
      printf("FAIL cycle %llu: %s (lane %d, got %d, expected %d)\n", (unsigned long long)cycle, what, lane,
             value, expect);
  }

  // One clock cycle: inputs set by the caller stay for this cycle, the
  // lookup agent answers, then the rising edge.
  void step() {
    top->lk_ack = 0;
    if (in_flight && countdown == 0) {
      top->lk_ack = 1;
      top->lk_code = table->code[flight_pi][flight_index];
      top->lk_residue = uint8_t(table->res[flight_pi][flight_index]);
      top->lk_perr = table->perr[flight_pi][flight_index];
      in_flight = false;
    }
    top->clk = 0;
    top->eval();
    if (!in_flight && top->lk_req && !top->lk_ack) {
      in_flight = true;
      countdown = 2 + (rng ? rng->range(0, 3) : 0);
      flight_pi = top->lk_pi;
      flight_index = top->lk_index;
      seen.push_back({flight_pi, flight_index});
    } else if (in_flight) {
      countdown--;
    }
    if (top->fail) {
      fail_pulses++;
      for (int l = 0; l < kLanes; l++) fail_lane_bits[l] += (top->fail_lanes >> l) & 1;
    }
    parity_pulses += __builtin_popcount(top->parity_pi);
    if (agent) {
      agent();
      top->eval();
    }
    top->clk = 1;
    top->eval();
    cycle++;
    ctx->timeInc(1);
    top->clk = 0;
    top->eval();
  }

  void clear_pulses() {
    top->arm = 0;
    top->disarm = 0;
    top->plan_start = 0;
    top->fetch_start = 0;
    top->point_clear = 0;
    top->tp_res_valid = 0;
    top->probe_begin = 0;
    top->point_done = 0;
    top->probe_end = 0;
    top->acc_start = 0;
  }

  void pulse_step() {
    step();
    clear_pulses();
  }

  template <typename F>
  bool wait(F done) {
    for (uint64_t n = 0; n < kWaitLimit; n++) {
      if (done()) return true;
      step();
    }
    return false;
  }
};

static void set_field(uint32_t &word, int lane, int width, int value) {
  uint32_t mask = ((1u << width) - 1) << (lane * width);
  word = (word & ~mask) | ((uint32_t(value) << (lane * width)) & mask);
}

static int get_field(uint64_t word, int lane, int width) { return int((word >> (lane * width)) & ((1ull << width) - 1)); }

static int wide_field(const VlWide<8> &w, int lsb, int width) {
  int v = 0;
  for (int b = 0; b < width; b++) v |= int((w[(lsb + b) / 32] >> ((lsb + b) % 32)) & 1) << b;
  return v;
}

static int wide_field4(const VlWide<4> &w, int lsb, int width) {
  int v = 0;
  for (int b = 0; b < width; b++) v |= int((w[(lsb + b) / 32] >> ((lsb + b) % 32)) & 1) << b;
  return v;
}

// ONE WINDOW
struct Stats {
  unsigned windows = 0;
  unsigned moves = 0;
  unsigned repeats_crossed = 0;
  unsigned probes = 0;
  unsigned parity = 0;
  unsigned dropped = 0;
  unsigned skipped = 0;  // neighbours of another code within HYST or behind
  unsigned expired = 0;  // reads with no burst
  unsigned seeded = 0;   // edges centered on the working phase at arming
  unsigned lost = 0;     // probes with a point whose reads all expired
};

static void run_window(Bench &b, Rng &rng, Table &t, LaneModel lanes[kLanes], int &number, Stats &st,
                       bool reconfigure) {
  Vtracker_tb_top *top = b.top;

  // SETTINGS
  static int span[kLanes] = {2, 2, 2, 2};
  static int reads_log = 0;
  static int persist = 1;
  static int depth = 4;
  static int hyst = 32;
  static double expire_rate = 0.0;
  if (reconfigure) {
    expire_rate = rng.chance(0.5) ? 0.0 : 0.15;
    for (int l = 0; l < kLanes; l++) span[l] = rng.chance(0.5) ? 2 : rng.range(1, 4);
    reads_log = rng.range(0, 2);
    persist = rng.chance(0.5) ? 1 : rng.range(1, 8);
    depth = rng.chance(0.5) ? 4 : rng.range(1, 8);
    hyst = rng.chance(0.6) ? 32 : rng.range(0, 255);
  }
  uint32_t span_word = 0;
  for (int l = 0; l < kLanes; l++) set_field(span_word, l, 3, span[l]);
  top->cfg_span = span_word;
  top->cfg_reads_log = reads_log;
  top->cfg_persist = persist;
  int read_reads = 1 << reads_log;
  int write_reads = std::min(read_reads, 2);
  top->cfg_acc = depth;
  top->cfg_hyst = hyst;

  // ARMING, eye results and working indices
  uint32_t rdl = 0, rdr = 0, wrl = 0, wrr = 0, wkr = top->work_rd, wkw = top->work_wr;
  int arm_mask = 0, disarm_mask = 0;
  int rd_ok = 0, wr_ok = 0;
  for (int l = 0; l < kLanes; l++) {
    LaneModel &m = lanes[l];
    bool track = rng.chance(0.9);
    int center = rng.range(0, 127);
    int half = rng.range(3, 25);
    set_field(rdl, l, 7, wrap128(center - half));
    set_field(rdr, l, 7, wrap128(center + half));
    int wcenter = rng.range(0, 127);
    set_field(wrl, l, 7, wrap128(wcenter - half));
    set_field(wrr, l, 7, wrap128(wcenter + half));
    m.eye[0][0] = wrap128(center - half);
    m.eye[0][1] = wrap128(center + half);
    m.eye[1][0] = wrap128(wcenter - half);
    m.eye[1][1] = wrap128(wcenter + half);
    m.fresh = false;
    if (!m.armed && track) {
      m.fresh = true;
      arm_mask |= 1 << l;
      m.armed = true;
      m.est[0] = (512 * wrap128(center - half) - 256) & 0xFFFF;
      m.est[1] = (512 * wrap128(center + half) + 256) & 0xFFFF;
      m.est[2] = (512 * wrap128(wcenter - half) - 256) & 0xFFFF;
      m.est[3] = (512 * wrap128(wcenter + half) + 256) & 0xFFFF;
      memset(m.hist_ok, 0, sizeof m.hist_ok);
      m.count[0] = m.count[1] = 0;
      m.dir[0] = m.dir[1] = 0;
      m.fresh_slot[0] = m.fresh_slot[1] = false;
      set_field(wkr, l, 7, center);
      set_field(wkw, l, 7, wcenter);
    } else if (m.armed && !track) {
      disarm_mask |= 1 << l;
      m.armed = false;
    }
    bool rok = rng.chance(0.92), wok = rng.chance(0.92);
    rd_ok |= rok << l;
    wr_ok |= wok << l;
    m.tracked[0] = m.armed && rok;
    m.tracked[1] = m.armed && wok;
    m.work[0] = get_field(wkr, l, 7);
    m.work[1] = get_field(wkw, l, 7);
    m.span = span[l];
  }
  top->eye_rd_left = rdl;
  top->eye_rd_right = rdr;
  top->eye_wr_left = wrl;
  top->eye_wr_right = wrr;
  top->work_rd = wkr;
  top->work_wr = wkw;
  top->arm = arm_mask;
  top->disarm = disarm_mask;
  b.pulse_step();
  top->rd_ok = rd_ok;
  top->wr_ok = wr_ok;

  // PLAN
  int phase = number & 7;
  bool write_window = (phase & 3) == 3;
  bool rd_right = phase == 1 || phase == 4 || phase == 6;
  bool wr_right = phase == 7;
  int edge_set = rng.chance(0.85) ? 0xF : rng.range(0, 15);
  bool rd_want = !write_window && ((edge_set >> (rd_right ? 1 : 0)) & 1);
  bool wr_want = write_window && ((edge_set >> (wr_right ? 3 : 2)) & 1);
  top->plan_rd_right = rd_right;
  top->plan_wr_right = wr_right;
  top->plan_rd_want = rd_want;
  top->plan_wr_want = wr_want;
  top->plan_start = 1;
  top->fetch_start = 1;
  b.seen.clear();
  b.fail_pulses = 0;
  b.parity_pulses = 0;
  for (auto &n : b.fail_lane_bits) n = 0;
  b.pulse_step();

  // MODEL OF THE FETCH AND THE DECISIONS
  std::vector<Lookup> expect;
  std::vector<Lookup> phase_b;
  unsigned expect_parity = 0;
  for (int l = 0; l < kLanes; l++) {
    LaneModel &m = lanes[l];
    for (int side = 0; side < 2; side++) {
      // a fresh lane centers its edges on the working phase
      int pi = 3 * l + (side == 0 ? 2 : 1);
      if (m.fresh && m.tracked[side] && !t.perr[pi][m.work[side]]) {
        int p = t.phase(pi, m.work[side]);
        int half = 256 * wrap128(m.eye[side][1] - m.eye[side][0]);
        m.est[2 * side] = (p - half - 256) & 0xFFFF;
        m.est[2 * side + 1] = (p + half + 256) & 0xFFFF;
        st.seeded++;
      }
      m.right[side] = side == 0 ? rd_right : wr_right;
      int e = 2 * side + (m.right[side] ? 1 : 0);
      m.base[side] = (m.est[e] >> 9) & 0x7F;
      m.probe[side] = m.tracked[side] && (side == 0 ? rd_want : wr_want);
      m.est_ok[side] = false;
    }
    if (m.tracked[0]) expect.push_back({3 * l + 2, m.work[0]});
    if (m.tracked[1]) expect.push_back({3 * l + 1, m.work[1]});
  }
  for (int l = 0; l < kLanes; l++) {
    LaneModel &m = lanes[l];
    bool err[2] = {false, false};
    std::vector<Lookup> lane_b[4];
    for (int side = 0; side < 2; side++) {
      int pi = 3 * l + (side == 0 ? 2 : 1);
      m.move[side] = false;
      if (!m.tracked[side]) m.count[side] = 0;
      if (m.tracked[side]) {
        model_decide(m, side, pi, t, hyst, persist, lane_b[side], err[side], st.skipped);
        if (t.perr[pi][m.work[side]]) expect_parity++;
        for (auto &lk : lane_b[side]) expect_parity += t.perr[lk.pi][lk.index];
      }
      m.fresh_slot[side] = false;
      if (err[side]) m.probe[side] = false;
      if (m.probe[side]) {
        for (int v = 0; v < m.points(); v++) {
          int k = m.visit_index(side, v);
          lane_b[2 + side].push_back({pi, k});
          if (t.perr[pi][k]) {
            expect_parity++;
            m.probe[side] = false;
            err[side] = true;
            break;
          }
        }
      }
    }
    // any error in the preparation holds both interpolators of the lane
    if (err[0] || err[1]) m.move[0] = m.move[1] = false;
    for (int n = 0; n < 4; n++)
      for (auto &lk : lane_b[n]) phase_b.push_back(lk);
  }
  for (auto &lk : phase_b) expect.push_back(lk);

  b.check(b.wait([&] { return !top->fetch_busy; }), "fetch ends");
  for (int n = 0; n < 3; n++) b.step();
  st.parity += expect_parity;

  // LOOKUPS AND DECISIONS
  b.check(b.seen.size() == expect.size(), "lookup count", -1, int(b.seen.size()), int(expect.size()));
  for (size_t n = 0; n < b.seen.size() && n < expect.size(); n++) {
    b.check(b.seen[n].pi == expect[n].pi && b.seen[n].index == expect[n].index, "lookup order and index",
            b.seen[n].pi, b.seen[n].index, expect[n].index);
  }
  b.check(b.parity_pulses == expect_parity, "parity pulses", -1, int(b.parity_pulses), int(expect_parity));
  b.check(b.fail_pulses == expect_parity, "trk_fail pulses", -1, int(b.fail_pulses), int(expect_parity));
  int max_points[2] = {0, 0};
  for (int l = 0; l < kLanes; l++) {
    LaneModel &m = lanes[l];
    b.check(((top->rd_tracked >> l) & 1) == m.tracked[0], "read tracked", l);
    b.check(((top->wr_tracked >> l) & 1) == m.tracked[1], "write tracked", l);
    b.check(((top->rd_probe >> l) & 1) == m.probe[0], "read probe", l, (top->rd_probe >> l) & 1, m.probe[0]);
    b.check(((top->wr_probe >> l) & 1) == m.probe[1], "write probe", l, (top->wr_probe >> l) & 1, m.probe[1]);
    b.check(((top->rd_move >> l) & 1) == m.move[0], "read move", l, (top->rd_move >> l) & 1, m.move[0]);
    b.check(((top->wr_move >> l) & 1) == m.move[1], "write move", l, (top->wr_move >> l) & 1, m.move[1]);
    if (m.move[0]) b.check(get_field(top->rd_target, l, 7) == m.target[0], "read target", l);
    if (m.move[1]) b.check(get_field(top->wr_target, l, 7) == m.target[1], "write target", l);
    b.check(get_field(top->rd_points, l, 4) == m.points(), "point count", l);
    for (int side = 0; side < 2; side++) {
      if (m.move[side]) {
        st.moves++;
        int pi = 3 * l + (side == 0 ? 2 : 1);
        if (t.code[pi][m.target[side]] == t.code[pi][m.work[side]]) st.repeats_crossed++;
      }
      if (m.probe[side] && m.points() > max_points[side]) max_points[side] = m.points();
    }
  }
  for (int v = 0; v < kPointsMax; v++) {
    top->visit = v;
    top->eval();
    for (int l = 0; l < kLanes; l++) {
      LaneModel &m = lanes[l];
      for (int side = 0; side < 2; side++) {
        if (!m.probe[side] || v >= m.points()) continue;
        int pi = 3 * l + (side == 0 ? 2 : 1);
        int code = get_field(side == 0 ? top->rd_point_code : top->wr_point_code, l, 7);
        int k = m.visit_index(side, v);
        b.check(code == t.code[pi][k], "probe point code", l, code, t.code[pi][k]);
      }
    }
  }

  // CENTER CHECK
  top->point_clear = 1;
  b.pulse_step();
  top->collect = 1;
  int pass_mask = 0;
  uint32_t match_word = 0;
  for (int l = 0; l < kLanes; l++) {
    bool pass = rng.chance(0.8);
    pass_mask |= pass << l;
    set_field(match_word, l, 7, pass ? 64 : rng.range(0, 63));
  }
  top->tp_res_valid = 0xF;
  top->tp_res_pass = pass_mask;
  top->tp_res_match = match_word;
  top->tp_res_expired = 0;
  b.pulse_step();
  top->collect = 0;
  b.step();
  b.check(int(top->point_pass) == pass_mask, "center check verdicts", -1, top->point_pass, pass_mask);

  // PROBES, read edge then write edge
  for (int side = 0; side < 2; side++) {
    if (max_points[side] == 0) continue;
    top->probe_begin = 1;
    top->probe_wr = side;
    b.pulse_step();
    for (int v = 0; v < max_points[side]; v++) {
      top->visit = v;
      top->point_clear = 1;
      b.pulse_step();
      top->collect = 1;
      int reads = side == 0 ? read_reads : write_reads;
      for (int l = 0; l < kLanes; l++) lanes[l].msum[side][v] = lanes[l].arrived[side][v] = 0;
      for (int r = 0; r < reads; r++) {
        // lanes answer in a random order over a few cycles
        int left = 0xF;
        while (left) {
          int mask = left & rng.range(1, 15);
          uint32_t word = 0;
          int expired = 0;
          for (int l = 0; l < kLanes; l++) {
            if (!((mask >> l) & 1)) continue;
            int match = rng.chance(0.3) ? 64 : rng.chance(0.3) ? rng.range(0, 20) : rng.range(0, 64);
            set_field(word, l, 7, match);
            // an expired read carries a count that must be ignored
            if (rng.chance(expire_rate)) {
              expired |= 1 << l;
              st.expired++;
              continue;
            }
            lanes[l].msum[side][v] += match;
            lanes[l].arrived[side][v]++;
          }
          top->tp_res_valid = mask;
          top->tp_res_match = word;
          top->tp_res_expired = expired;
          top->tp_res_pass = 0;
          b.pulse_step();
          left &= ~mask;
          if (rng.chance(0.3)) b.step();
        }
      }
      top->collect = 0;
      b.step();
      top->point_done = 1;
      b.pulse_step();
      for (int n = rng.range(0, 3); n > 0; n--) b.step();
    }
    top->probe_end = 1;
    b.pulse_step();
    for (int n = 0; n < 4; n++) b.step();
    for (int l = 0; l < kLanes; l++) {
      LaneModel &m = lanes[l];
      if (!m.probe[side]) continue;
      int pi = 3 * l + (side == 0 ? 2 : 1);
      bool lost = false;
      for (int v = 0; v < m.points(); v++) lost = lost || m.arrived[side][v] == 0;
      m.est_ok[side] = !lost;
      m.est_new[side] = model_estimate(m, side, t, pi, side == 0 ? read_reads : write_reads);
      st.probes++;
      st.lost += lost;
    }
  }

  // ACCUMULATION, or a dropped window that leaves everything as it was
  if (rng.chance(0.08)) {
    st.dropped++;
  } else {
    top->acc_start = 1;
    top->acc_slot = number & 7;
    b.pulse_step();
    b.check(b.wait([&] { return top->acc_busy == 0; }), "accumulation ends");
    b.step();
    for (int l = 0; l < kLanes; l++) {
      LaneModel &m = lanes[l];
      if (m.armed) model_accumulate(m, number & 7, depth);
    }
    number++;
    st.windows++;
  }

  // ESTIMATES AND EDGE FIELDS
  for (int l = 0; l < kLanes; l++) {
    LaneModel &m = lanes[l];
    b.check(((top->armed >> l) & 1) == m.armed, "armed", l);
    if (!m.armed) continue;
    for (int e = 0; e < kEdges; e++) {
      int got = wide_field(top->estimates, (l * kEdges + e) * 16, 16);
      b.check(got == m.est[e], "edge estimate", l * kEdges + e, got, m.est[e]);
      int field = int(int8_t(wide_field4(top->trk_edge, (l * kEdges + e) * 8, 8)));
      b.check(field == m.field[e], "TRK_EDGE field", l * kEdges + e, field, m.field[e]);
    }
  }

  // The bench plays the stepper: a move that the window made is saved.
  uint32_t saved_rd = top->work_rd, saved_wr = top->work_wr;
  for (int l = 0; l < kLanes; l++) {
    if (lanes[l].move[0] && rng.chance(0.8)) set_field(saved_rd, l, 7, lanes[l].target[0]);
    if (lanes[l].move[1] && rng.chance(0.8)) set_field(saved_wr, l, 7, lanes[l].target[1]);
    if (rng.chance(0.05)) set_field(saved_rd, l, 7, rng.range(0, 127));
  }
  top->work_rd = saved_rd;
  top->work_wr = saved_wr;
}

// WINDOW PROTOCOL AND STEP SEQUENCE
static const int kOpWlExit = 3;
static const int kOpMprExit = 6;
static const int kOpPatWrite = 7;
static const int kPiPerLane = 3;
static const int kOfsWdq = 1;
static const int kOfsRdqs = 2;
static const int kOwnEye = 3;
static const int kOwnTrk = 4;
static const uint32_t kLanePis = (1u << (kLanes * kPiPerLane)) - 1;

// own_sel with every interpolator the tracker's but those of one lane
static uint64_t own_sel_with(int lane, int owner) {
  uint64_t sel = 0;
  for (int pi = 0; pi < kPiNum; pi++) {
    int own = (pi / kPiPerLane == lane) ? owner : kOwnTrk;
    sel |= uint64_t(own) << (3 * pi);
  }
  return sel;
}

struct Window {
  uint64_t rise = 0;
  int center = -1;  // pattern of the center check's write
  bool rd_right = false;
  bool wr_right = false;
};

struct Fail {
  uint64_t cycle;
  int lanes;
  bool in_window;
};

// The controller grants a few cycles after each request and drops its grant
// once the request falls. The fetch stays busy for a while after each start.
struct Protocol {
  Bench &b;
  Rng &rng;
  std::vector<Window> windows;
  std::vector<Fail> fails;
  std::vector<int> acc_slots;
  std::vector<uint32_t> saves;
  int grant_wait = 0;
  int fetch_left = 0;
  bool plan_rd_right = false;
  bool plan_wr_right = false;
  bool req_seen = false;
  int inject_lanes = 0;    // pulsed as a failed preparation during the fetch
  int hold_settled = 0;    // cycles of step 1 with the steppers busy
  bool abort_in_step1 = false;

  // slots and early drops
  bool slot_req = false;
  int slot_left = 0;       // cycles until the slot is handed back
  uint64_t granted_at = 0;
  int drop_at = -1;        // cycles after the grant edge of the next window
  int restore_wait = 0;    // cycles from the drop to the restore grant
  bool dropped = false;    // the window dropped and maint_req has not fallen
  bool ack_at_edge = false;
  int slot_offset = -1;    // grant edge to win_slot_go of the last slot
  int slot_gos = 0;
  int bad_slot_gos = 0;
  int lifted = 0;          // cycles with the withdrawal down after a drop
  int drops_made = 0;
  int drop_aborts = 0;     // drop edges at which the moves were aborted
  bool drop_now = false;

  // a lane that the eye trainer keeps after a drop
  int own_hold = -1;       // cycles after the restore grant until it is handed back, -1 for none
  int own_left = -1;
  bool own_held = false;
  int early_returns = 0;   // restore returns with the lane not yet handed back
  int lane_returns = 0;    // restore returns that took the lane with them
  int abort_at = -1;       // cycles after the grant edge of the next window
  uint64_t abort_edge = 0;
  bool aborted = false;    // a tracker abort came in this window
  int cut_slots = 0;       // windows that closed with a slot in progress

  // command port and the modes that a slice leaves open
  bool port_on = false;    // readiness and busy cycles played in the exit phases
  int slot_modes = 0;      // open at the end of each slot, bit 0 MPR, bit 1 leveling
  int first_hold = 0;      // readiness withheld from the first exit after a slot
  int hold_left = 0;
  int busy_left = 0;
  bool mpr_open = false;
  bool wl_open = false;
  int exit_phase = 0;      // 1 from win_slot_done, 2 from a drop, 0 once maint_req falls
  int drop_wait = -1;      // cycles an exit waits before the grant drops, -1 for none
  size_t drop_after = 0;   // exits taken after the slot before that drop
  int waited = 0;
  int withdrawn = 0;       // modes open at the drop
  int slots_done = 0;
  std::vector<int> slot_cmds;     // commands taken from win_slot_done to the drop or close
  std::vector<int> restore_cmds;  // commands taken in the restore window
  uint64_t last_taken = 0;
  uint64_t closed_at = 0;
  int slot_moves = 0;      // move batches after the slot, before any drop
  bool open_at_close = false;

  Protocol(Bench &bench, Rng &r) : b(bench), rng(r) {}

  void edge() {
    Vtracker_tb_top *top = b.top;
    top->seq_prep_fail_lanes = 0;
    top->seq_trk_abort = 0;
    if (top->seq_fetch_start) {
      fetch_left = rng.range(5, 40);
      plan_rd_right = top->seq_plan_rd_right;
      plan_wr_right = top->seq_plan_wr_right;
    }
    top->seq_fetch_busy = fetch_left > 0;
    if (fetch_left > 0) {
      if (fetch_left == 2 && inject_lanes) {
        top->seq_prep_fail_lanes = inject_lanes;
        inject_lanes = 0;
      }
      fetch_left--;
    }
    if (top->seq_maint_req && !req_seen) {
      Window w;
      w.rise = b.cycle;
      w.rd_right = plan_rd_right;
      w.wr_right = plan_wr_right;
      windows.push_back(w);
      grant_wait = rng.range(1, 8);
    }
    req_seen = top->seq_maint_req;

    // a slot is given only while the grant was high at its edge, and never
    // in a window that has dropped
    top->seq_slot_done = 0;
    if (top->seq_slot_go) {
      slot_gos++;
      slot_offset = int(b.cycle - granted_at);
      if (!ack_at_edge || dropped) bad_slot_gos++;
      b.check(ack_at_edge && !dropped, "win_slot_go for a dropped window", -1, slot_offset);
      b.check(!aborted || b.cycle < abort_edge, "win_slot_go at or after a tracker abort", -1, slot_offset);
      slot_left = 12;
      mpr_open = mpr_open || (slot_modes & 1);
      wl_open = wl_open || (slot_modes & 2);
    }
    if (slot_left > 0 && --slot_left == 0 && !dropped) {
      top->seq_slot_done = 1;
      slots_done++;
      exit_phase = 1;
      slot_cmds.clear();
      restore_cmds.clear();
      slot_moves = 0;
      waited = 0;
      hold_left = first_hold;
    }
    if (!top->seq_maint_req) {
      if (slot_left > 0 && !dropped) cut_slots++;
      slot_left = 0;
      dropped = false;
      aborted = false;
    }
    if (abort_at >= 0 && top->seq_maint_req && top->seq_maint_ack &&
        int(b.cycle + 1 - granted_at) == abort_at) {
      top->seq_trk_abort = 1;
      aborted = true;
      abort_edge = b.cycle + 1;
      abort_at = -1;
    }

    if (own_held && own_left > 0 && --own_left == 0) {
      own_held = false;
      top->seq_own_sel = own_sel_with(-1, kOwnTrk);
    }
    if (top->seq_maint_req && !top->seq_maint_ack) {
      if (grant_wait-- <= 0) {
        top->seq_maint_ack = 1;
        granted_at = b.cycle + 1;
        if (own_held) own_left = own_hold + 1;
      }
    } else if (!top->seq_maint_req) {
      top->seq_maint_ack = 0;
    } else if (drop_at >= 0 && !dropped && int(b.cycle + 1 - granted_at) == drop_at) {
      top->seq_maint_ack = 0;
      grant_wait = restore_wait;
      dropped = true;
      drop_now = true;
      if (own_hold >= 0) {
        own_held = true;
        own_left = -1;
        top->seq_own_sel = own_sel_with(1, kOwnEye);
      }
      drop_at = -1;
      slot_left = 0;
    }
    ack_at_edge = top->seq_maint_ack;
    top->seq_slot_req = slot_req;

    // from the drop until the restore window ends no command may wait,
    // and this window has no mode left open to exit
    if (dropped) {
      top->eval();
      if (!top->seq_withdraw) lifted++;
      // the moves in progress are aborted in the drop cycle itself
      if (drop_now) {
        drops_made++;
        if (top->seq_moves_abort) drop_aborts++;
        drop_now = false;
      }
      if (top->seq_batch_start) {
        if (own_held) early_returns++;
        else if ((top->seq_batch_mask & kLanePis) == kLanePis) lane_returns++;
      }
    }

    // the steppers of step 1 stay busy when asked, and an abort may cut it
    bool open = top->seq_maint_req && top->seq_maint_ack;
    top->seq_settled = 1;
    if (open && hold_settled > 0) {
      top->seq_settled = 0;
      if (--hold_settled == 3 && abort_in_step1) {
        top->seq_trk_abort = 1;
        abort_in_step1 = false;
      }
    }

    if (top->seq_cmd_valid && top->seq_cmd_op == kOpPatWrite && !windows.empty() &&
        windows.back().center < 0)
      windows.back().center = top->seq_cmd_pat;
    if (top->seq_move_fail) fails.push_back({b.cycle, int(top->seq_move_fail_lanes), open});
    if (top->seq_acc_start) acc_slots.push_back(top->seq_acc_slot);
    if (top->seq_save_work) saves.push_back(top->seq_save_work);

    port();
  }

  // The port takes a command only inside a granted window with no
  // withdrawal. Its mode flags follow the commands taken, and in the exit
  // phases it may hold its readiness back and stays busy after each command.
  void port() {
    Vtracker_tb_top *top = b.top;
    if (exit_phase && !top->seq_maint_req) {
      closed_at = b.cycle;
      open_at_close = mpr_open || wl_open;
      exit_phase = 0;
      drop_wait = -1;
    }
    if (exit_phase == 1 && dropped) {
      exit_phase = 2;
      withdrawn = (mpr_open ? 1 : 0) | (wl_open ? 2 : 0);
      hold_left = rng.range(0, 3);
    }
    top->seq_tp_mpr_open = mpr_open;
    top->seq_tp_wl_open = wl_open;
    top->seq_tp_idle = !port_on || busy_left == 0;
    if (busy_left > 0) busy_left--;
    top->eval();
    if (exit_phase == 1 && top->seq_batch_start) slot_moves++;

    bool granted = top->seq_maint_req && top->seq_maint_ack && !top->seq_withdraw;
    bool offered = top->seq_cmd_valid;
    bool held = port_on && exit_phase && hold_left > 0;
    if (exit_phase == 1 && drop_wait >= 0 && slot_cmds.size() == drop_after) {
      held = true;
      if (offered && waited++ == drop_wait) drop_at = int(b.cycle + 2 - granted_at);
    }
    bool ready = port_on ? granted && !held : true;
    top->seq_tp_cmd_ready = ready;
    if (!offered || !ready) {
      if (offered && held && hold_left > 0) hold_left--;
      return;
    }

    int op = top->seq_cmd_op;
    if (op == kOpMprExit) mpr_open = false;
    if (op == kOpWlExit) wl_open = false;
    if (exit_phase == 1) slot_cmds.push_back(op);
    if (exit_phase == 2) restore_cmds.push_back(op);
    if (exit_phase) last_taken = b.cycle;
    if (port_on) {
      busy_left = rng.range(1, 4);
      hold_left = rng.range(0, 4);
    }
  }

  bool run_windows(size_t count) {
    size_t want = windows.size() + count;
    for (int n = 0; n < 40000; n++) {
      if (windows.size() >= want && !b.top->seq_maint_req) {
        for (int k = 0; k < 4; k++) b.step();  // the accumulation starts after the fall
        return true;
      }
      b.step();
    }
    return false;
  }
};

static int rise_pattern(const Window &w) { return w.center; }

// TRK_INTERVAL is taken at each rise for the time to the next one, so a
// write between two rises shows only after the next rise.
static void check_interval(Bench &b, Protocol &p) {
  Vtracker_tb_top *top = b.top;
  const int first = 400, second = 650;
  top->seq_interval = first;
  top->seq_track_en = 1;
  b.check(p.run_windows(3), "windows at the first interval");
  size_t before = p.windows.size();
  for (int n = b.rng->range(5, 60); n > 0; n--) b.step();
  top->seq_interval = second;
  b.check(p.run_windows(3), "windows at the second interval");
  for (size_t i = 1; i < p.windows.size(); i++) {
    int gap = int(p.windows[i].rise - p.windows[i - 1].rise);
    int want = i <= before ? first : second;
    b.check(gap == want, "interval between two rises", int(i), gap, want);
  }

  // a write in the cycle after a rise also waits for the next rise
  b.check(p.run_windows(0), "window ends");
  while (!top->seq_maint_req) b.step();
  top->seq_interval = first;
  b.step();
  size_t rise = p.windows.size() - 1;
  b.check(p.run_windows(2), "windows after a write at a rise");
  b.check(int(p.windows[rise + 1].rise - p.windows[rise].rise) == second, "gap after a write at a rise", -1,
          int(p.windows[rise + 1].rise - p.windows[rise].rise), second);
  b.check(int(p.windows[rise + 2].rise - p.windows[rise + 1].rise) == first, "gap after the next rise", -1,
          int(p.windows[rise + 2].rise - p.windows[rise + 1].rise), first);
}

// Clearing TRACK_EN and setting it again starts the window count at 0, so
// the first window checks with pattern 0 and probes the left edges.
static void check_reenable(Bench &b, Protocol &p) {
  Vtracker_tb_top *top = b.top;
  top->seq_interval = 300;
  for (int round = 0; round < 12; round++) {
    int phase = round % 4;  // between windows, in a window, in the fetch, for one cycle
    b.check(p.run_windows(2 + round % 3), "windows before TRACK_EN is cleared");
    if (phase == 1) {
      while (!(top->seq_maint_req && top->seq_maint_ack)) b.step();
    } else if (phase == 2) {
      while (!top->seq_fetch_busy) b.step();
    } else {
      for (int n = b.rng->range(1, 100); n > 0; n--) b.step();
    }
    top->seq_track_en = 0;
    b.step();
    if (phase != 3) {
      for (int n = 0; n < 20000 && (top->seq_maint_req || top->seq_maint_ack); n++) b.step();
      for (int n = b.rng->range(1, 400); n > 0; n--) b.step();
    }
    size_t first = p.windows.size();
    top->seq_track_en = 1;
    b.check(p.run_windows(3), "windows after TRACK_EN is set again");
    for (size_t i = first; i < first + 3 && i < p.windows.size(); i++) {
      int n = int(i - first);
      b.check(rise_pattern(p.windows[i]) == n % 4, "center pattern after TRACK_EN is set again", round,
              rise_pattern(p.windows[i]), n % 4);
      b.check(p.windows[i].rd_right == bool(n & 1), "read edge after TRACK_EN is set again", round);
    }
  }
}

// A failed preparation is reported inside the window it was for, at the end
// of step 1, and never twice. An abort in step 1 drops it.
static void check_parity_report(Bench &b, Protocol &p) {
  Vtracker_tb_top *top = b.top;
  top->seq_interval = 300;
  for (int round = 0; round < 8; round++) {
    int lanes = b.rng->range(1, 15);
    bool abort = round % 2 == 1;
    b.check(p.run_windows(1), "window before the failed preparation");
    size_t fails = p.fails.size();
    size_t accs = p.acc_slots.size();
    size_t first = p.windows.size();
    p.inject_lanes = lanes;
    if (abort) {
      p.hold_settled = 12;
      p.abort_in_step1 = true;
    }
    b.check(p.run_windows(1), "window of the failed preparation");
    b.check(p.inject_lanes == 0, "failed preparation injected");
    if (abort) {
      b.check(p.fails.size() == fails, "no report from an aborted window", round, int(p.fails.size() - fails), 0);
      b.check(p.acc_slots.size() == accs, "no accumulation after an abort", round);
      b.check(p.run_windows(1), "window after the abort");
      int expect = (p.windows[first - 1].center + 1) % 4;
      b.check(p.windows[first].center < 0, "no center check in a window aborted in step 1", round);
      b.check(p.windows[first + 1].center == expect, "the abort repeats the window number", round,
              p.windows[first + 1].center, expect);
      b.check(p.fails.size() == fails, "report dropped by the abort", round, int(p.fails.size() - fails), 0);
    } else {
      b.check(p.fails.size() == fails + 1, "one report of a failed preparation", round,
              int(p.fails.size() - fails), 1);
      if (p.fails.size() == fails + 1) {
        b.check(p.fails[fails].lanes == lanes, "lanes of the report", round, p.fails[fails].lanes, lanes);
        b.check(p.fails[fails].in_window, "report inside its window", round);
      }
      b.check(p.run_windows(1), "window after the report");
      b.check(p.fails.size() == fails + 1, "report made once", round, int(p.fails.size() - fails), 1);
    }
  }
}

// A lane whose move failed on its lookup saves neither interpolator, and
// its failure is reported with step 1.
static void check_failed_move(Bench &b, Protocol &p) {
  Vtracker_tb_top *top = b.top;
  for (int round = 0; round < 8; round++) {
    int err_lane = b.rng->range(0, 3);
    uint32_t done = 0, err = 0;
    for (int l = 0; l < kLanes; l++) {
      done |= 1u << (kPiPerLane * l + kOfsRdqs);
      if (l == err_lane)
        err |= 1u << (kPiPerLane * l + kOfsWdq);
      else
        done |= 1u << (kPiPerLane * l + kOfsWdq);
    }
    top->seq_rd_move = 0xF;
    top->seq_done_mask = done;
    top->seq_err_mask = err;
    size_t saves = p.saves.size();
    size_t fails = p.fails.size();
    b.check(p.run_windows(1), "window with a failed move");
    uint32_t lane_bits = (1u << (kPiPerLane * err_lane + kOfsRdqs)) | (1u << (kPiPerLane * err_lane + kOfsWdq));
    b.check(p.saves.size() == saves + 1, "one save batch", round);
    if (p.saves.size() == saves + 1) {
      b.check((p.saves[saves] & lane_bits) == 0, "no save in the lane of the failed move", err_lane,
              int(p.saves[saves]), 0);
      b.check(p.saves[saves] == (done & ~lane_bits), "saves of the other lanes", round, int(p.saves[saves]),
              int(done & ~lane_bits));
    }
    b.check(p.fails.size() == fails + 1 && p.fails[fails].lanes == (1 << err_lane) && p.fails[fails].in_window,
            "report of the failed move", err_lane);
  }
  top->seq_rd_move = 0;
  top->seq_done_mask = 0;
  top->seq_err_mask = 0;
}

// Early drops around the edge at which the tracker hands its window to a
// slot. No slot is given at the drop edge or after it, the withdrawal holds
// until the restore window ends, and the windows go on.
static void check_drop_at_slot(Bench &b, Protocol &p) {
  Vtracker_tb_top *top = b.top;
  top->seq_interval = 300;
  p.slot_req = true;
  b.check(p.run_windows(2), "windows with a slot");
  int offset = p.slot_offset;
  b.check(offset > 0, "slot given in a window", -1, offset);
  for (int round = 0; round < 24 && offset > 0; round++) {
    p.drop_at = offset - 3 + round % 6;
    p.restore_wait = round / 6;
    int lifted = p.lifted;
    b.check(p.run_windows(1), "dropped window and its restore window", round);
    b.check(p.drop_at < 0, "drop made", round);
    b.check(p.lifted == lifted, "withdrawal lifted after a drop", round, p.lifted - lifted, 0);
    b.check(p.run_windows(1), "window after the restore window", round);
  }
  b.check(p.bad_slot_gos == 0, "slots given for dropped windows", -1, p.bad_slot_gos, 0);

  // drops over the steps of the window, where the tracker's moves run
  for (int round = 0; round < 12 && offset > 0; round++) {
    p.drop_at = 1 + round * offset / 12;
    p.restore_wait = round % 3;
    b.check(p.run_windows(1), "window dropped in its steps", round);
    b.check(p.drop_at < 0, "drop made", round);
    b.check(p.run_windows(1), "window after the restore window", round);
  }
  b.check(p.drops_made > 0 && p.drop_aborts == p.drops_made, "drop edges that aborted the moves", -1,
          p.drop_aborts, p.drops_made);

  // a drop in the slot leaves the lane with the eye trainer for a while
  // after the restore grant; the return waits for it and takes it along
  int lane_returns = p.lane_returns;
  for (int round = 0; round < 9 && offset > 0; round++) {
    p.drop_at = offset + 2;
    p.restore_wait = round % 3;
    p.own_hold = round / 3 * 6;
    b.check(p.run_windows(1), "window dropped in its slot", round);
    b.check(p.drop_at < 0 && !p.own_held, "drop made and lane handed back", round);
    b.check(p.run_windows(1), "window after the restore window", round);
  }
  p.own_hold = -1;
  b.check(p.early_returns == 0, "restore returns before the lane was handed back", -1, p.early_returns, 0);
  b.check(p.lane_returns - lane_returns == 9, "restore returns that took the lane along", -1,
          p.lane_returns - lane_returns, 9);

  // a tracker abort around the same edge gives no slot, and a slot given
  // before it runs to its end
  for (int round = 0; round < 6 && offset > 0; round++) {
    p.abort_at = offset - 3 + round;
    b.check(p.run_windows(1), "window with a tracker abort", round);
    b.check(p.abort_at < 0, "abort made", round);
    b.check(p.run_windows(1), "window after the abort", round);
  }
  b.check(p.cut_slots == 0, "windows closed with a slot in progress", -1, p.cut_slots, 0);
  p.slot_req = false;
  b.check(p.run_windows(1), "window without a slot");
}

// init_done falls in the cycle of a drop pulse, or in a granted window that
// then drops. The request ends with no restore window, and once init_done
// is back the tracker prepares and requests windows again.
static void check_boot_at_drop(Bench &b, Protocol &p) {
  Vtracker_tb_top *top = b.top;
  top->seq_interval = 300;
  b.check(p.run_windows(1), "window before the boots");
  for (int round = 0; round < 8; round++) {
    bool in_abort = round >= 4;
    int wait = 0;
    while (!(top->seq_maint_req && top->seq_maint_ack) && wait++ < 5000) b.step();
    for (int n = 0; n < 3 + round % 4; n++) b.step();
    if (in_abort) {
      top->seq_init_done = 0;
      for (int n = 0; n < 1 + round % 3; n++) b.step();
    }
    p.restore_wait = 40;
    p.drop_at = int(b.cycle + 1 - p.granted_at);
    wait = 0;
    while (!p.dropped && wait++ < 10) b.step();
    b.check(p.dropped, "drop made", round);
    top->seq_init_done = 0;
    b.step();
    wait = 0;
    while (top->seq_maint_req && wait++ < 20) b.step();
    b.check(!top->seq_maint_req, "request ended with init_done low", round);
    for (int n = 0; n < 30; n++) b.step();
    top->seq_init_done = 1;
    b.check(p.run_windows(1), "window after init_done rose again", round);
  }
}

static std::vector<int> exits_of(int modes) {
  std::vector<int> ops;
  if (modes & 1) ops.push_back(kOpMprExit);
  if (modes & 2) ops.push_back(kOpWlExit);
  return ops;
}

static int ops_word(const std::vector<int> &ops) {
  int word = 0;
  for (int op : ops) word = word * 16 + op;
  return word;
}

// A slot that ends with MPR or leveling mode open is followed by MPR_EXIT
// and then WL_EXIT, for the open modes only, with no move, and the window
// closes once the last exit has been taken, however long the port holds
// its readiness back. With no mode open the window closes with no command.
// A drop while an exit waits withdraws it, and the restore window sends
// the exits still owed. The expected command lists are printed as hex
// digits of the operations, first command first.
static void check_slot_exits(Bench &b, Protocol &p) {
  Vtracker_tb_top *top = b.top;
  top->seq_interval = 300;
  p.slot_req = true;
  p.port_on = true;
  b.check(p.run_windows(1), "window before the slot exits");

  // slot ends with each set of open modes
  for (int round = 0; round < 20; round++) {
    int modes = round % 4;
    p.slot_modes = modes;
    p.first_hold = round / 4;
    int slots = p.slots_done;
    b.check(p.run_windows(1), "window with a slot", round);
    b.check(p.slots_done == slots + 1, "one slot in the window", round, p.slots_done - slots, 1);
    std::vector<int> expect = exits_of(modes);
    b.check(p.slot_cmds == expect, "commands after the slot", modes, ops_word(p.slot_cmds), ops_word(expect));
    b.check(p.slot_moves == 0, "moves after the slot", modes, p.slot_moves, 0);
    b.check(!p.open_at_close, "window closed with a mode open", modes);
    if (!p.slot_cmds.empty())
      b.check(p.closed_at >= p.last_taken + 2, "window closed before the last exit was taken", modes,
              int(p.closed_at - p.last_taken), 2);
  }

  // drops while an exit waits, before any exit or after MPR_EXIT
  const int cases[4][2] = {{1, 0}, {2, 0}, {3, 0}, {3, 1}};  // modes, exits taken before the drop
  for (int round = 0; round < 16; round++) {
    int modes = cases[round % 4][0];
    size_t taken = size_t(cases[round % 4][1]);
    p.slot_modes = modes;
    p.first_hold = round / 4 % 2 * 3;
    p.drop_after = taken;
    p.drop_wait = round / 8 * 3;
    p.restore_wait = round / 4 % 2 * 2;
    p.withdrawn = 0;
    b.check(p.run_windows(1), "window dropped with an exit waiting", round);
    std::vector<int> expect = exits_of(modes);
    std::vector<int> before(expect.begin(), expect.begin() + taken);
    std::vector<int> after(expect.begin() + taken, expect.end());
    int owed = modes & ~(taken ? 1 : 0);
    b.check(p.withdrawn == owed, "modes open at the drop", round, p.withdrawn, owed);
    b.check(p.slot_cmds == before, "exits taken before the drop", round, ops_word(p.slot_cmds),
            ops_word(before));
    b.check(p.slot_moves == 0, "moves after the slot", round, p.slot_moves, 0);
    b.check(p.restore_cmds == after, "exits of the restore window", round, ops_word(p.restore_cmds),
            ops_word(after));
    b.check(!p.open_at_close, "restore window closed with a mode open", round);
    b.check(p.run_windows(1), "window after the restore window", round);
  }

  p.drop_wait = -1;
  p.slot_modes = 0;
  p.port_on = false;
  p.slot_req = false;
  b.check(p.run_windows(1), "window without a slot");
}

static void run_protocol(Bench &b, Rng &rng) {
  Vtracker_tb_top *top = b.top;
  Protocol p(b, rng);
  b.agent = [&p] { p.edge(); };
  top->seq_init_done = 1;
  top->seq_point_pass = 0xF;
  check_interval(b, p);
  check_reenable(b, p);
  check_parity_report(b, p);
  check_failed_move(b, p);
  check_drop_at_slot(b, p);
  check_boot_at_drop(b, p);
  check_slot_exits(b, p);
  top->seq_track_en = 0;
  b.agent = nullptr;
  printf("window protocol: %zu windows, %zu failed steps reported\n", p.windows.size(), p.fails.size());
}

int main(int argc, char **argv) {
  uint64_t seed = 1;
  int windows = 2000;
  for (int i = 1; i < argc; i++) {
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 0);
    if (!strncmp(argv[i], "+windows=", 9)) windows = atoi(argv[i] + 9);
  }
  Bench b(argc, argv);
  Rng rng(seed);
  b.rng = &rng;
  Vtracker_tb_top *top = b.top;
  static Table table;
  make_table(rng, table, 0.0);
  b.table = &table;

  // RESET
  top->rst_n = 0;
  b.clear_pulses();
  top->collect = 0;
  top->visit = 0;
  top->rd_ok = 0;
  top->wr_ok = 0;
  top->work_rd = 0;
  top->work_wr = 0;
  top->lk_ack = 0;
  top->seq_init_done = 0;
  top->seq_track_en = 0;
  top->seq_interval = 1000;
  top->seq_maint_ack = 0;
  top->seq_fetch_busy = 0;
  top->seq_settled = 1;
  top->seq_rd_move = 0;
  top->seq_done_mask = 0;
  top->seq_err_mask = 0;
  top->seq_prep_fail_lanes = 0;
  top->seq_trk_abort = 0;
  top->seq_point_pass = 0;
  top->seq_slot_req = 0;
  top->seq_slot_done = 0;
  top->seq_tp_idle = 1;
  top->seq_tp_cmd_ready = 1;
  top->seq_tp_mpr_open = 0;
  top->seq_tp_wl_open = 0;
  top->seq_own_sel = own_sel_with(-1, kOwnTrk);
  for (int n = 0; n < 3; n++) b.step();
  top->rst_n = 1;
  b.step();
  b.check(top->armed == 0 && top->fetch_busy == 0 && top->acc_busy == 0, "idle after reset");

  LaneModel lanes[kLanes];
  int number = 0;
  Stats st;
  for (int w = 0; w < windows; w++) {
    if (w % 50 == 0) make_table(rng, table, w % 100 == 0 ? 0.0 : 0.01);
    run_window(b, rng, table, lanes, number, st, w % 7 == 0);
    if (b.failed > 40) break;
  }

  run_protocol(b, rng);

  printf("seed %llu, %u windows (%u dropped), %u probed edges, %u moves (%u across a repeated code), %u neighbours "
         "skipped, %u parity errors, %u expired reads, %u probes lost to them\n",
         (unsigned long long)seed, st.windows, st.dropped, st.probes, st.moves, st.repeats_crossed, st.skipped,
         st.parity, st.expired, st.lost);
  b.check(st.moves > 0 && st.repeats_crossed > 0 && st.skipped > 0 && st.parity > 0 && st.dropped > 0 &&
              st.expired > 0 && st.lost > 0 && st.seeded > 0,
          "every case was reached");
  if (b.ctx->gotError()) {
    b.failed++;
    printf("FAIL assertion or simulation error\n");
  }
  printf("%u passed, %u failed\n", b.passed, b.failed);
  return b.failed ? 1 : 0;
}
