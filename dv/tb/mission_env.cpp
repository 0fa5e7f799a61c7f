#include "mission_env.h"

#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>

#include "../../sw/pmr_regs.h"
#include "Vpmr_top.h"
#include "cal_env.h"
#include "pmr_fields.h"

namespace {

const uint64_t kPollCycles = 256;
const uint64_t kBootTimeout = 4000000;
// The note gives no latency for the registers that a window updates, so
// they are read this many cycles after the fall of maint_req. The design
// note puts the accumulation at about 50 cycles.
const uint64_t kReadDelay = 100;
const unsigned kCodeCheckEvery = 8;  // windows between CODE reads
const unsigned kMessageLimit = 40;
const unsigned kKindLimit = 4;  // mismatches printed of each kind

int code_of(Vpmr_top *top, int pi) {
  return gray_to_binary(pi_code_field(top->pi_code, pi));
}

}  // namespace

// MODELS
calref::Table noise_free_table(const PiBank &bank, int pi, int log2n) {
  uint32_t xor_counts[128], early_counts[128];
  double n = std::ldexp(1.0, log2n);
  for (int c = 0; c < 128; c++) {
    xor_counts[c] = uint32_t(std::lround(n * bank.xor_duty(pi, c)));
    early_counts[c] = uint32_t(std::lround(n * bank.early_prob(pi, c)));
  }
  calref::Table table;
  calref::build_table(xor_counts, early_counts, log2n, 64, table);
  return table;
}

train_ref::Table to_train_table(const calref::Table &t) {
  train_ref::Table out;
  out.valid = t.checks_ok();
  for (int k = 0; k < 128 && out.valid; k++) {
    out.code[k] = t.code[k];
    out.residue[k] = t.residue[k];
  }
  return out;
}

int draw_models(PiBank &bank, double inl_steps, bool near_ideal, int log2n,
                std::mt19937_64 &rng) {
  const int kAttempts = 50;
  std::uniform_real_distribution<double> where(0.0, 128.0);
  int redraws = 0;
  for (int pi = 0; pi < PiBank::kPiNum; pi++)
    for (int attempt = 0; attempt < kAttempts; attempt++) {
      if (near_ideal)
        bank.make_near_ideal(pi, inl_steps);
      else
        bank.make_random(pi, inl_steps);
      bank.set_offset(pi, where(rng));
      if (noise_free_table(bank, pi, log2n).checks_ok()) break;
      redraws++;
    }
  return redraws;
}

void DriftRecord::take(double distance, uint64_t at) {
  if (distance <= worst) return;
  worst = distance;
  cycle = at;
}

// WINDOW WATCH
WindowWatch::WindowWatch(Bench &bench) {
  for (int pi = 0; pi < track_ref::kPiNum; pi++)
    codes[pi] = code_of(bench.top, pi);
}

void WindowWatch::clear_counts() {
  grants = ends = 0;
  longest = 0;
}

void WindowWatch::clk_after_edge(Bench &bench) {
  Vpmr_top *top = bench.top;
  uint64_t now = bench.clk_cycles;
  int code[track_ref::kPiNum];
  for (int pi = 0; pi < track_ref::kPiNum; pi++) code[pi] = code_of(top, pi);
  bool running = top->rst_n && top->por_n;
  bool req = running && top->maint_req;
  bool ack = running && top->maint_ack;
  bool init = running && top->init_done;

  // a reset or a new boot cuts the window
  if (is_open && (!running || (init_level && !init))) is_open = false;
  if (init && !init_level) clear_counts();

  if (req && !req_level) {
    is_open = true;
    log = track_ref::WindowLog();
    log.open = now;
    for (int pi = 0; pi < track_ref::kPiNum; pi++) log.code_open[pi] = codes[pi];
    both_high = 0;
  }
  if (is_open) {
    if (req_level && ack) both_high++;
    if (ack && !ack_level && !log.grant) {
      log.grant = now;
      if (init) grants++;
    }
    for (int pi = 0; pi < track_ref::kPiNum; pi++)
      if (code[pi] != codes[pi]) log.changes.push_back({now, pi, code[pi]});

    // A window ends at a fall of maint_req or at an early drop. After a
    // drop maint_req stays up and the restore window starts there.
    bool drop = !ack && ack_level && req_level;
    if (drop || !req) {
      log.close = now;
      if (drop) log.drop = now;
      for (int pi = 0; pi < track_ref::kPiNum; pi++)
        log.code_close[pi] = code[pi];
      if (log.grant && init) {
        ends++;
        longest = std::min(65535u, std::max(longest, both_high));
      }
      done.push_back(log);
      is_open = false;
    }
    if (drop && req) {
      is_open = true;
      log = track_ref::WindowLog();
      log.open = now;
      for (int pi = 0; pi < track_ref::kPiNum; pi++) log.code_open[pi] = code[pi];
      both_high = 0;
    }
  }

  for (int pi = 0; pi < track_ref::kPiNum; pi++) codes[pi] = code[pi];
  req_level = req;
  ack_level = ack;
  init_level = init;
}

// CHANNEL WATCH
void ChannelWatch::start(uint64_t cycle) {
  running = true;
  from = cycle;
  total = busy = 0;
  rises.clear();
}

std::vector<size_t> ChannelWatch::late_rises(unsigned interval) const {
  std::vector<size_t> late;
  for (size_t i = 1; i < rises.size(); i++)
    if (rises[i] != rises[i - 1] + std::max(1u, interval)) late.push_back(i);
  return late;
}

void report_channel(Bench &bench, const ChannelWatch &channel,
                    unsigned interval) {
  std::vector<size_t> late = channel.late_rises(interval);
  bench.info("maintenance took %.2f %% of the channel (%llu of %llu cycles "
             "with maint_req or maint_ack high); %zu of %zu rises of "
             "maint_req came one interval (%u cycles) after the one before",
             100.0 * channel.share(),
             (unsigned long long)channel.busy_cycles(),
             (unsigned long long)channel.cycles(),
             channel.rises.size() - 1 - late.size(),
             channel.rises.empty() ? 0 : channel.rises.size() - 1, interval);
  if (channel.rises.size() < 2)
    bench.error("%zu rises of maint_req seen", channel.rises.size());
  unsigned shown = 0;
  for (size_t i : late)
    if (shown++ < 5)
      bench.error("maint_req rose at cycle %llu, %llu cycles after the rise "
                  "before, interval %u",
                  (unsigned long long)channel.rises[i],
                  (unsigned long long)(channel.rises[i] - channel.rises[i - 1]),
                  interval);
  if (late.size() > shown)
    bench.error("%zu more rises off the interval", late.size() - shown);
}

void ChannelWatch::clk_after_edge(Bench &bench) {
  bool req = bench.top->maint_req;
  bool ack = bench.top->maint_ack;
  uint64_t now = bench.clk_cycles;
  if (running && now >= from) {
    total++;
    if (req || ack) busy++;
    if (req && !req_level) rises.push_back(now);
  }
  req_level = req;
}

// ENVIRONMENT
BenchConfig MissionEnv::bench_config(uint64_t seed,
                                     const MissionConfig &config) {
  BenchConfig b;
  b.seed = seed;
  calref::Config c;
  c.sample_log2 = config.sample_log2;
  c.qmax = config.qmax;
  std::mt19937_64 tone_rng(seed * 17 + 3);
  b.tone_mhz = config.tone_mhz > 0 ? config.tone_mhz
                                   : pick_tone(c, b.clk_mhz, tone_rng);
  return b;
}

MissionEnv::MissionEnv(uint64_t seed, const MissionConfig &config)
    : cfg(config),
      rng(seed * 29 + 11),
      bench(bench_config(seed, config)),
      bank(bench, seed * 3 + 1),
      monitor(bench),
      steps(bench),
      dram(bench, bank, seed * 5 + 2),
      ctrl(bench, dram, CtrlConfig(), seed * 7 + 3),
      watch(bench),
      probe(bench, &bank) {
  probe.follow_retries = true;
  cal.sample_log2 = cfg.sample_log2;
  cal.qmax = cfg.qmax;
  // the training reference follows RETRY_CFG at its reset values and the
  // exits that open every run
  train.exit_commands = true;
  train.retry_max = 3;
  ctrl.cfg.settle = cfg.settle;
  ctrl.cfg.app_rate = cfg.app_rate;
  dram.fail_random = true;
  dram.randomize(cfg.rd_width_min, cfg.rd_width_max, cfg.wr_width_min,
                 cfg.wr_width_max);
  bench.add_agent(&bank);
  bench.add_agent(&monitor);
  bench.add_agent(&steps);
  bench.add_agent(&dram);
  bench.add_agent(&ctrl);
  bench.add_agent(&watch);
  // PMR_TRACE prints the plan, commands and code changes of the first
  // windows
  trace = std::getenv("PMR_TRACE") != nullptr;
  ref.settings = cfg.settings;
  budget.follow(cfg.settings);
  pmr_set_watchdog(cfg.watchdog);
}

void MissionEnv::fail(const char *fmt, ...) {
  char text[400];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  bench.error("%s", text);
  if (messages.size() < kMessageLimit) messages.push_back(text);
}

// The first few mismatches of a kind are printed, the rest counted
void MissionEnv::fail_as(const char *kind, const char *fmt, ...) {
  unsigned &count = kinds[kind];
  if (count++ >= kKindLimit) return;
  char text[400];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  fail("%s", text);
}

int MissionEnv::finish() {
  check_interval();
  for (const auto &kind : kinds)
    if (kind.second > kKindLimit)
      fail("%u more %s mismatches", kind.second - kKindLimit,
           kind.first.c_str());
  if (windows > 0 && (ctrl.app_reads == 0 || ctrl.app_writes == 0))
    fail("no application traffic in %u windows", windows);
  if (ctrl.app_checks + 1 < watch.grants)
    fail("application region compared after %llu of %llu windows",
         (unsigned long long)ctrl.app_checks,
         (unsigned long long)watch.grants);
  for (auto &text : ctrl.messages) bench.info("check: %s", text.c_str());
  for (auto &text : messages) bench.info("check: %s", text.c_str());
  const track_ref::Tracker::Stats &s = ref.stats;
  bench.info("%u windows: %u tracking, %u dropped, %u restore; %u moves, "
             "probes %u %u %u %u; %u register checks (%u skipped); %llu "
             "application reads, %llu writes, %llu region checks",
             windows, s.tracking, s.dropped, s.restores, s.moves, s.probes[0],
             s.probes[1], s.probes[2], s.probes[3], register_checks,
             register_skips, (unsigned long long)ctrl.app_reads,
             (unsigned long long)ctrl.app_writes,
             (unsigned long long)ctrl.app_checks);
  if (s.held)
    bench.info("%u decisions held by a neighbour within HYST of the working "
               "phase",
               s.held);
  return int(bench.errors());
}

void MissionEnv::power_on() { bench.power_on(); }

void MissionEnv::configure() {
  Bench &b = bench;
  b.apb_write(PMR_STICKY, PMR_STK_ALL);
  b.apb_write(PMR_SETTLE, cfg.settle);
  b.apb_write(PMR_CAL_CFG,
              PMR_CAL_SAMPLE_LOG2(cfg.sample_log2) | PMR_CAL_MONO_TOL(64));
  b.apb_write(PMR_RATIO_QMAX,
              PMR_RATIO_QMAX_F(cfg.qmax) | PMR_RATIO_QMAX_SHORT_F(8));
  b.apb_write(PMR_TRN_CFG, PMR_TRN_WL_VOTES(train.wl_votes) |
                               PMR_TRN_WL_CONFIRM(train.wl_confirm) |
                               PMR_TRN_READS(train.reads));
  b.apb_write(PMR_TRN_LAT, PMR_LAT_MIN(ctrl.cfg.lat_min) |
                               PMR_LAT_MAX(ctrl.cfg.lat_max) |
                               PMR_WR_LAT(ctrl.cfg.wr_lat));
  b.apb_write(PMR_SWEEP, PMR_SWEEP_FIRST(train.sweep.first) |
                             PMR_SWEEP_COUNT(train.sweep.count));
  for (int word = 0; word < 4; word++) {
    uint32_t value = 0;
    for (int n = 4 * word; n < 4 * word + 4 && n < PiBank::kPiNum; n++)
      value |= uint32_t(train.start[n]) << PMR_START_CODE_SHIFT(n);
    b.apb_write(PMR_START_CODE(4 * word), value);
  }
}

// BOOT
bool MissionEnv::boot() {
  begin_boot();
  bench.apb_write(PMR_CTRL, PMR_CTRL_BOOT | PMR_CTRL_WL_EN |
                                PMR_CTRL_RDEYE_EN | PMR_CTRL_WREYE_EN);
  return await_boot();
}

void MissionEnv::begin_boot() {
  Bench &b = bench;
  check_interval();
  tracking = false;
  measuring = false;
  ctrl.clear_log();
  cmd_cursor = read_cursor = 0;
  b.apb_write(PMR_STICKY, PMR_STK_ALL);
  sticky_seen = 0;
  check_due = false;
  probe.clear();
}

bool MissionEnv::await_boot() {
  Bench &b = bench;
  uint64_t limit = b.clk_cycles + kBootTimeout;
  bool running = false;
  while (b.clk_cycles < limit) {
    uint32_t status = b.apb_read(PMR_STATUS);
    uint32_t state = PMR_STATUS_STATE(status);
    if (status & PMR_STATUS_BUSY) running = true;
    if (running && state == PMR_BOOT_DONE) break;
    b.run_clk(kPollCycles);
  }
  if (!b.top->init_done) {
    fail("boot did not reach DONE in %llu cycles",
         (unsigned long long)kBootTimeout);
    return false;
  }
  watch.done.clear();
  if (!probe.complete())
    fail("the sweep gave %d of %d results", probe.result_count(),
         CalProbe::kPiNum * CalProbe::kCodeNum);
  read_tables();
  check_boot();
  return true;
}

void MissionEnv::read_tables() {
  tables.assign(PiBank::kPiNum, train_ref::Table());
  uint32_t valid = bench.apb_read(PMR_TABLE_VALID);
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    if (!(valid >> pi & 1u)) continue;
    train_ref::Table &t = tables[pi];
    t.valid = true;
    bench.apb_write(PMR_TBL_SEL, uint32_t(pi));
    for (int k = 0; k < 128; k++) {
      uint32_t entry = bench.apb_read(PMR_TBL_ENTRY(k));
      t.code[k] = int(PMR_TBL_CODE(entry));
      t.residue[k] = PMR_TBL_RESIDUE(entry);
    }
  }
  bench.info("tables valid 0x%04x (FAIL mono 0x%04x gap 0x%04x span 0x%04x, "
             "TONE_SHORT %u TONE_LONG %u)",
             valid, bench.apb_read(PMR_FAIL_MONO), bench.apb_read(PMR_FAIL_GAP),
             bench.apb_read(PMR_FAIL_SPAN), bench.apb_read(PMR_TONE_SHORT),
             bench.apb_read(PMR_TONE_LONG));

  // Short calibrations can fail a table on the noise of their counts, so
  // the verdict and every entry come from the calibration reference on the
  // counts that the probe saw. The tone is chosen to pass its checks.
  table_fail = false;
  calibration_retried = probe.sweeps() > 1;
  if (!probe.complete()) return;
  int log2n = calref::effective_log2(cfg.sample_log2);
  // A retry sweeps every interpolator at SAMPLE_LOG2 + 1 and writes only
  // the tables that failed, so a table that passed the first sweep is
  // checked on its counts. The others are checked on the last sweep when
  // there was one retry, and skipped after more, whose middle sweeps the
  // probe does not keep.
  int wide = calref::effective_log2(std::min(cfg.sample_log2 + 1, 15));
  if (calibration_retried)
    bench.info("calibration retried: %d sweeps", probe.sweeps());
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    calref::Table want;
    if (calibration_retried) {
      calref::build_table(probe.first_xor[pi], probe.first_early[pi], log2n,
                          64, want);
      if (!want.checks_ok()) {
        table_fail = true;
        if (probe.sweeps() > 2) {
          bench.info("pi %d table not checked: failed the first sweep, and "
                     "%d sweeps ran",
                     pi, probe.sweeps());
          continue;
        }
        calref::build_table(probe.xor_count[pi], probe.early_count[pi], wide,
                            64, want);
      }
    } else {
      calref::build_table(probe.xor_count[pi], probe.early_count[pi], log2n,
                          64, want);
    }
    bool ok = want.checks_ok();
    table_fail = table_fail || !ok;
    if (ok != tables[pi].valid) {
      fail("pi %d table valid %d, calibration reference %d (mono %d gap %d "
           "span %d)",
           pi, tables[pi].valid, ok, want.fail_mono, want.fail_gap,
           want.fail_span);
      continue;
    }
    for (int k = 0; k < 128 && ok; k++)
      if (tables[pi].code[k] != want.code[k] ||
          tables[pi].residue[k] != want.residue[k]) {
        fail("pi %d entry %d: raw %d residue %d, calibration reference %d "
             "%d",
             pi, k, tables[pi].code[k], tables[pi].residue[k], want.code[k],
             want.residue[k]);
        break;
      }
  }
}

// The trained codes come from the training reference on the boot's own
// commands and bursts, and the registers must agree with it.
void MissionEnv::check_boot() {
  Bench &b = bench;
  std::vector<std::string> problems;
  train_ref::Prediction p =
      train_ref::predict_from_log(train, tables, ctrl, problems);
  for (auto &text : problems) fail("boot log: %s", text.c_str());

  track_ref::LaneSetup lanes[dram::kLanes];
  int work[PiBank::kPiNum];
  for (int pi = 0; pi < PiBank::kPiNum; pi++) work[pi] = train.start[pi];
  for (int l = 0; l < dram::kLanes; l++) {
    const train_ref::LaneResult &r = p.lane[l];
    uint32_t rd = b.apb_read(PMR_LANE_RD(l));
    uint32_t wr = b.apb_read(PMR_LANE_WR(l));
    bool rd_ok = wr & PMR_LANE_RD_OK;
    bool wr_ok = wr & PMR_LANE_WR_OK;
    bool wl_ok = wr & PMR_LANE_WL_OK;
    if (rd_ok != r.rd_ok || wr_ok != r.wr_ok || wl_ok != r.wl_ok)
      fail("lane %d OK bits 0x%08x, reference WL %d RD %d WR %d", l, wr,
           r.wl_ok, r.rd_ok, r.wr_ok);
    if (r.rd_ok && (int(PMR_LANE_RD_LEFT(rd)) != r.rd_left ||
                    int(PMR_LANE_RD_RIGHT(rd)) != r.rd_right))
      fail("lane %d read eye %d..%d, reference %d..%d", l,
           PMR_LANE_RD_LEFT(rd), PMR_LANE_RD_RIGHT(rd), r.rd_left, r.rd_right);
    if (r.wr_ok && (int(PMR_LANE_WR_LEFT(wr)) != r.wr_left ||
                    int(PMR_LANE_WR_RIGHT(wr)) != r.wr_right))
      fail("lane %d write eye %d..%d, reference %d..%d", l,
           PMR_LANE_WR_LEFT(wr), PMR_LANE_WR_RIGHT(wr), r.wr_left,
           r.wr_right);
    lanes[l] = {r.rd_ok, r.wr_ok, r.rd_left, r.rd_right, r.wr_left,
                r.wr_right};
    for (int k = 0; k < 3; k++) work[3 * l + k] = r.final_index[k];
    b.info("lane %d read %d..%d write %d..%d, work %d %d %d", l, r.rd_left,
           r.rd_right, r.wr_left, r.wr_right, work[3 * l], work[3 * l + 1],
           work[3 * l + 2]);
  }
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    uint32_t value = b.apb_read(PMR_WORK(pi));
    if (int(PMR_WORK_INDEX(value)) != work[pi] ||
        int(PMR_GOOD_INDEX(value)) != work[pi])
      fail("WORK%d 0x%08x after the boot, reference index %d", pi, value,
           work[pi]);
    steps.set_table(pi, tables[pi].code);
    steps.set_index(pi, work[pi]);
    if (bank.taken_code(pi) != tables[pi].code[work[pi]])
      fail("pi %d holds raw code %d after the boot, index %d is %d", pi,
           bank.taken_code(pi), work[pi], tables[pi].code[work[pi]]);
  }

  track_ref::Settings settings = ref.settings;
  ref = track_ref::Tracker();
  ref.settings = settings;
  ref.tables = tables;
  ref.start(lanes, work);
  steps.unchecked = 0;
  cmd_cursor = ctrl.cmds.size();
  read_cursor = ctrl.reads.size();
}

void MissionEnv::start_tracking() {
  Bench &b = bench;
  b.apb_write(PMR_TRK_INTERVAL, cfg.interval);
  b.apb_write(PMR_TRK_CFG, cfg.settings.trk_cfg(true, cfg.recover));
  enabled_at = b.clk_cycles + 1;
  dram.start_drift(enabled_at);
  tracking = true;
  measuring = true;
  last_close = 0;
}

bool MissionEnv::boot_and_track() {
  power_on();
  configure();
  if (!boot()) return false;
  start_tracking();
  return true;
}

void MissionEnv::drift_read_eyes(double rate, uint64_t cycles) {
  for (int l = 0; l < dram::kLanes; l++) {
    DramLane &d = dram.lane[l];
    d.rd_drift.clear();
    d.rd_drift.add(cycles, l % 2 ? rate : -rate);
  }
}

void MissionEnv::follow(int lane, bool on) {
  ref.follow(lane, on);
  ref.slots = false;
  for (int l = 0; l < dram::kLanes; l++) ref.slots = ref.slots || !ref.followed(l);
  uint32_t mask = 7u << (3 * lane);
  steps.unchecked = on ? steps.unchecked & ~mask : steps.unchecked | mask;
}

void MissionEnv::rejoin(int lane) {
  Bench &b = bench;
  uint32_t rd = b.apb_read(PMR_LANE_RD(lane));
  uint32_t wr = b.apb_read(PMR_LANE_WR(lane));
  track_ref::LaneSetup s;
  s.rd_ok = wr & PMR_LANE_RD_OK;
  s.wr_ok = wr & PMR_LANE_WR_OK;
  s.rd_left = int(PMR_LANE_RD_LEFT(rd));
  s.rd_right = int(PMR_LANE_RD_RIGHT(rd));
  s.wr_left = int(PMR_LANE_WR_LEFT(wr));
  s.wr_right = int(PMR_LANE_WR_RIGHT(wr));
  int work[3];
  for (int k = 0; k < 3; k++) {
    int pi = 3 * lane + k;
    work[k] = int(PMR_WORK_INDEX(b.apb_read(PMR_WORK(pi))));
    steps.set_index(pi, work[k]);
  }
  b.info("lane %d back from its retrain: read %d..%d write %d..%d, work %d "
         "%d %d",
         lane, s.rd_left, s.rd_right, s.wr_left, s.wr_right, work[0], work[1],
         work[2]);
  ref.rejoin(lane, s, work);
  follow(lane, true);
}

// RUN
void MissionEnv::run(uint64_t cycles, const std::function<bool()> &until) {
  Bench &b = bench;
  uint64_t end = b.clk_cycles + cycles;
  while (b.clk_cycles < end) {
    uint64_t stop = end;
    if (check_due) stop = std::min(stop, last_close + kReadDelay);
    if (b.clk_cycles < stop)
      b.run_until([&] { return !watch.done.empty() || b.clk_cycles >= stop; },
                  stop - b.clk_cycles);
    while (!watch.done.empty()) {
      track_ref::WindowLog log = watch.done.front();
      watch.done.erase(watch.done.begin());
      process(log);
    }
    if (check_due && b.clk_cycles >= last_close + kReadDelay) {
      check_due = false;
      check_registers();
    }
    if (until && !watch.open() && until()) return;
  }
}

void MissionEnv::run_past(uint64_t cycles, const std::function<bool()> &done) {
  uint64_t done_at = 0;
  run(cycles, [&] {
    if (!done_at && done()) done_at = bench.clk_cycles;
    return done_at && bench.clk_cycles > done_at + 4 * cfg.interval;
  });
}

void collect_window(const CtrlModel &ctrl, size_t &cmd_cursor,
                    size_t &read_cursor, track_ref::WindowLog &log,
                    std::vector<const CmdRecord *> &outside) {
  while (cmd_cursor < ctrl.cmds.size() &&
         ctrl.cmds[cmd_cursor].cycle <= log.close) {
    const CmdRecord &c = ctrl.cmds[cmd_cursor++];
    if (c.cycle < log.open) {
      outside.push_back(&c);
      continue;
    }
    track_ref::Command out;
    out.cycle = c.cycle;
    out.cmd = c.cmd;
    for (int pi = 0; pi < PiBank::kPiNum; pi++) out.codes[pi] = c.codes[pi];
    while (read_cursor < ctrl.reads.size() &&
           ctrl.reads[read_cursor].taken < c.cycle)
      read_cursor++;
    if (read_cursor < ctrl.reads.size() &&
        ctrl.reads[read_cursor].taken == c.cycle) {
      const ReadRecord &r = ctrl.reads[read_cursor++];
      out.read = true;
      bool all = true;
      for (int l = 0; l < dram::kLanes; l++) {
        out.matched[l] = r.matched[l];
        out.dq[l] = r.dq[l];
        out.dqs[l] = r.dqs[l];
        all = all && r.retired[l];
        out.retired = std::max(out.retired, r.retired_at[l]);
      }
      if (!all) out.retired = 0;
    }
    log.commands.push_back(out);
  }
}

void MissionEnv::collect(track_ref::WindowLog &log) {
  std::vector<const CmdRecord *> outside;
  collect_window(ctrl, cmd_cursor, read_cursor, log, outside);
  for (const CmdRecord *c : outside)
    fail("command 0x%02x taken at cycle %llu outside every window", c->cmd,
         (unsigned long long)c->cycle);
}

void MissionEnv::process(track_ref::WindowLog &log) {
  collect(log);
  windows++;
  if (!log.grant) {
    fail("maint_req rose at cycle %llu and fell at %llu without a grant",
         (unsigned long long)log.open, (unsigned long long)log.close);
    return;
  }
  bool restore = ref.restore_due();
  if (measuring && !restore) measure(log, true);

  std::vector<std::string> problems;
  track_ref::Plan before = ref.preview();
  int estimates[dram::kLanes][track_ref::kEdgeNum];
  for (int l = 0; l < dram::kLanes; l++)
    for (int e = 0; e < track_ref::kEdgeNum; e++)
      estimates[l][e] = ref.estimate(l, e);
  ref.window(log, problems);
  for (auto &text : problems)
    fail_as("window", "window at cycle %llu: %s", (unsigned long long)log.open,
            text.c_str());
  if ((!problems.empty() || trace) && !restore && plans_shown++ < 3)
    show_plan(log, before, estimates);
  if (measuring && !log.early()) measure(log, false);
  if (on_window) on_window(log);
  if (!log.early()) {
    last_close = log.close;
    check_due = true;
  }
}

// The reference's plan of a window that disagreed with the design, for the
// report of the case
void MissionEnv::show_plan(const track_ref::WindowLog &log,
                           const track_ref::Plan &p,
                           const int estimates[][track_ref::kEdgeNum]) {
  bench.info("plan of window %u (grant at cycle %llu), pattern %d, %d read "
             "and %d write probe steps:",
             p.n, (unsigned long long)log.grant, p.pattern, p.read_steps,
             p.write_steps);
  for (int l = 0; l < dram::kLanes; l++) {
    if (!ref.followed(l)) continue;
    char text[400];
    int n = std::snprintf(text, sizeof text, "  lane %d: estimates", l);
    for (int e = 0; e < track_ref::kEdgeNum; e++)
      n += std::snprintf(text + n, sizeof text - n, " %d", estimates[l][e]);
    for (int k = 0; k < 2; k++) {
      int pi = k ? dram::pi_wdq(l) : dram::pi_rdqs(l);
      if (!p.decided[pi]) continue;
      const track_ref::Decision &d = p.decision[pi];
      n += std::snprintf(text + n, sizeof text - n,
                         "; pi %d W %d (raw %d) C %d D %d V %d -> %d", pi,
                         p.work[pi], tables[pi].code[p.work[pi]], d.center,
                         d.distance, d.neighbour, p.moved[pi]);
    }
    for (int e = 0; e < track_ref::kEdgeNum; e++) {
      if (!p.probed[l][e]) continue;
      int pi = track_ref::edge_pi(l, e);
      n += std::snprintf(text + n, sizeof text - n, "; edge %d points", e);
      for (int i = 0; i < p.count[l][e]; i++)
        n += std::snprintf(text + n, sizeof text - n, " %d(raw %d)",
                           p.points[l][e][i],
                           tables[pi].code[p.points[l][e][i]]);
    }
    bench.info("%s", text);
  }
  if (trace) {
    for (const track_ref::Command &c : log.commands)
      bench.info("  command 0x%02x taken at cycle %llu, retired at %llu",
                 c.cmd, (unsigned long long)c.cycle,
                 (unsigned long long)c.retired);
    for (const track_ref::CodeChange &c : log.changes)
      bench.info("  pi %d to raw code %d at cycle %llu", c.pi, c.code,
                 (unsigned long long)c.cycle);
  }
  for (int l = 0; l < dram::kLanes; l++) {
    if (!ref.followed(l)) continue;
    for (int k = 0; k < 2; k++) {
      int pi = k ? dram::pi_wdq(l) : dram::pi_rdqs(l);
      char text[600];
      int n = std::snprintf(text, sizeof text, "  pi %d raw codes at the %zu "
                            "commands:", pi, log.commands.size());
      for (const track_ref::Command &c : log.commands)
        if (n < int(sizeof text) - 8)
          n += std::snprintf(text + n, sizeof text - n, " %d", c.codes[pi]);
      bench.info("%s", text);
    }
  }
}

// Distances at the open of a window, before its moves, and at its close,
// after its returns. Codes are still between those points.
void MissionEnv::measure(const track_ref::WindowLog &log, bool at_open) {
  uint64_t at = at_open ? log.open : log.close;
  const int *codes = at_open ? log.code_open : log.code_close;
  for (int l = 0; l < dram::kLanes; l++) {
    if (!ref.followed(l)) continue;
    for (int k = 0; k < 2; k++) {
      int pi = k == 0 ? dram::pi_rdqs(l) : dram::pi_wdq(l);
      if (!ref.owned(pi)) continue;
      double phase = bank.code_phase(pi, codes[pi]) + bank.offset(pi);
      double center =
          k == 0 ? dram.rd_center_at(l, at) : dram.wr_center_at(l, at);
      double distance = std::fabs(dram::diff(phase, center));
      first[l][k].take(distance, at);
      if (ref.n() >= settle_windows) drift[l][k].take(distance, at);
    }
  }
}

void MissionEnv::drift_floors(uint64_t from, uint64_t to) {
  double ck = bank.phase_steps(dram::kPiCkca);
  for (int l = 0; l < dram::kLanes; l++) {
    const DramLane &d = dram.lane[l];
    drift[l][0].floor =
        path_floor(bank, dram::pi_rdqs(l), d.rd_center, d.rd_drift, from, to);
    drift[l][1].floor = path_floor(bank, dram::pi_wdq(l), dram.wr_center(l, ck),
                                   d.wr_drift, from, to);
    first[l][0].floor = drift[l][0].floor;
    first[l][1].floor = drift[l][1].floor;
  }
}

// REGISTERS BETWEEN WINDOWS
void MissionEnv::check_registers() {
  Bench &b = bench;
  uint64_t ends_before = watch.ends;
  uint32_t work[PiBank::kPiNum] = {};
  for (int pi = 0; pi < PiBank::kPiNum; pi++)
    if (ref.owned(pi)) work[pi] = b.apb_read(PMR_WORK(pi));
  uint32_t edges[dram::kLanes];
  for (int l = 0; l < dram::kLanes; l++) edges[l] = b.apb_read(PMR_TRK_EDGE(l));
  uint32_t lane_state = b.apb_read(PMR_LANE_STATE);
  uint32_t trk_status = b.apb_read(PMR_TRK_STATUS);
  uint64_t ends_after = watch.ends;
  unsigned longest = watch.longest;
  uint32_t sticky = b.apb_read(PMR_STICKY);
  bool codes_now = register_checks % kCodeCheckEvery == 0;
  uint32_t code[PiBank::kPiNum] = {};
  for (int pi = 0; pi < PiBank::kPiNum && codes_now; pi++)
    if (ref.owned(pi)) code[pi] = b.apb_read(PMR_CODE(pi));
  // A window that has taken its center-check read by now may have saved
  // new working codes during the reads, so its values are left unchecked.
  size_t taken = 0;
  if (watch.open())
    for (size_t i = ctrl.cmds.size();
         i-- > 0 && ctrl.cmds[i].cycle >= watch.current().open;)
      taken++;
  if (taken >= 2) {
    register_skips++;
    return;
  }
  if (!watch.done.empty()) {
    register_skips++;
    return;
  }
  register_checks++;

  // working and last-good indices
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    if (!ref.owned(pi)) continue;
    int index = int(PMR_WORK_INDEX(work[pi]));
    int good = int(PMR_GOOD_INDEX(work[pi]));
    if (ref.save_open(pi)) {
      if ((index == ref.save_choice(pi, 0) || index == ref.save_choice(pi, 1)) &&
          good == index) {
        ref.settle_save(pi, index);
      } else {
        fail_as("WORK", "WORK%d 0x%08x after a drop, reference index %d or %d", pi,
             work[pi], ref.save_choice(pi, 0), ref.save_choice(pi, 1));
        ref.settle_save(pi, ref.save_choice(pi, 0));
      }
      continue;
    }
    if (index != ref.work(pi) || good != ref.good(pi))
      fail_as("WORK", "WORK%d 0x%08x, reference working %d last-good %d", pi, work[pi],
           ref.work(pi), ref.good(pi));
    if (codes_now) {
      const train_ref::Table &t = tables[pi];
      int want_residue = t.valid ? t.residue[ref.work(pi)] : 0;
      if (int(PMR_CODE_INDEX(code[pi])) != ref.work(pi) ||
          int(PMR_CODE_RAW(code[pi])) != t.code[ref.work(pi)] ||
          PMR_CODE_RESIDUE(code[pi]) != want_residue)
        fail_as("CODE", "CODE%d 0x%08x between windows, reference index %d raw %d "
             "residue %d",
             pi, code[pi], ref.work(pi), t.code[ref.work(pi)], want_residue);
    }
  }

  // edge estimates
  for (int l = 0; l < dram::kLanes; l++) {
    if (!ref.followed(l) || !ref.edge_known(l)) continue;
    if (edges[l] != ref.trk_edge(l)) {
      int want[4], got[4];
      for (int e = 0; e < 4; e++) {
        want[e] = int8_t(ref.trk_edge(l) >> (8 * e));
        got[e] = PMR_TRK_EDGE_EST(edges[l], e);
      }
      fail_as("TRK_EDGE", "TRK_EDGE%d %d %d %d %d, reference %d %d %d %d (window %u)", l,
           got[0], got[1], got[2], got[3], want[0], want[1], want[2], want[3],
           ref.n());
    }
  }

  // lane state
  for (int l = 0; l < dram::kLanes; l++) {
    if (!ref.followed(l)) continue;
    bool tracked = !(ref.faulty() >> l & 1u);
    if (PMR_LANE_TRACKED(lane_state, l) != tracked ||
        PMR_LANE_FAULTY(lane_state, l) != (ref.faulty() >> l & 1u))
      fail_as("LANE_STATE", "LANE_STATE 0x%04x, lane %d tracked %d faulty %d expected",
           lane_state, l, tracked, ref.faulty() >> l & 1u);
  }
  if (ref.verdicts_known() &&
      ((lane_state >> 12) & 0xFu) != ref.center_fail())
    fail_as("CENTER_FAIL", "LANE_STATE.CENTER_FAIL 0x%x, reference 0x%x", (lane_state >> 12) & 0xF,
         ref.center_fail());

  // window status
  unsigned count = PMR_TRK_WINDOWS(trk_status);
  if (count != (ends_before & 0xFFFF) && count != (ends_after & 0xFFFF))
    fail_as("WINDOWS", "TRK_STATUS.WINDOWS %u, %llu windows ended since init_done", count,
         (unsigned long long)ends_after);
  // the register table counts from the rise of maint_ack to the fall of
  // maint_req, the section Window status counts cycles with both high
  unsigned length = PMR_TRK_WIN_LEN_MAX(trk_status);
  if (length != longest && length + 1 != longest)
    fail_as("WIN_LEN_MAX", "TRK_STATUS.WIN_LEN_MAX %u, longest window %u cycles with maint_req "
         "and maint_ack high",
         length, longest);

  // sticky bits
  uint32_t allowed = PMR_STK_BOOT_DONE | sticky_allowed;
  if (table_fail) allowed |= PMR_STK_TABLE_FAIL;
  if (calibration_retried) allowed |= PMR_STK_RETRY;
  if (ref.stats.dropped || ref.stats.restores) allowed |= PMR_STK_WIN_DROP;
  if (sticky & ~allowed & ~sticky_seen)
    fail_as("STICKY", "STICKY 0x%04x, expected bits 0x%04x only", sticky, allowed);
  if (ref.stats.dropped && !(sticky & PMR_STK_WIN_DROP))
    fail_as("STICKY", "STICKY.WIN_DROP clear after %u early drops", ref.stats.dropped);
  sticky_seen |= sticky;
}

// WINDOW INTERVAL
// Every rise comes WINDOW_INTERVAL cycles after the one before. A rise due
// earlier waits for the last window, its restore window included, to close,
// for its grant to be seen low, and for the next window to be prepared,
// which takes at most kPrepareCycles after the fall of maint_req. The first
// rise is due WINDOW_INTERVAL edges after the edge that took the TRK_CFG
// write, and only a preparation still running then may hold it.
void MissionEnv::check_interval() {
  if (!tracking) return;
  std::vector<const WindowRecord *> grants;
  for (const WindowRecord &w : ctrl.windows)
    if (w.req_rise >= enabled_at) grants.push_back(&w);
  std::vector<uint64_t> rises;
  for (uint64_t r : ctrl.req_rises)
    if (r >= enabled_at) rises.push_back(r);
  if (rises.empty()) {
    fail("no window requested in %llu cycles of tracking",
         (unsigned long long)(bench.clk_cycles - enabled_at));
    return;
  }
  uint64_t interval = std::max(1u, cfg.interval);
  uint64_t write_edge = enabled_at - 1;
  uint64_t first_due = write_edge + interval;
  uint64_t first_latest = std::max(first_due, enabled_at + kPrepareCycles);
  if (rises[0] < first_due || rises[0] > first_latest)
    fail("first maint_req at edge %llu, due at %llu (TRK_CFG write taken at "
         "%llu, interval %llu), allowed up to %llu",
         (unsigned long long)rises[0], (unsigned long long)first_due,
         (unsigned long long)write_edge, (unsigned long long)interval,
         (unsigned long long)first_latest);
  unsigned late = 0;
  for (size_t i = 1; i < rises.size(); i++) {
    uint64_t due = rises[i - 1] + interval;
    if (rises[i] == due) continue;
    // the windows since the last rise, a restore window included
    uint64_t free_at = 0;
    uint64_t prepared_by = 0;
    for (const WindowRecord *w : grants)
      if (w->req_rise >= rises[i - 1] && w->req_rise < rises[i]) {
        free_at = std::max(free_at, std::max(w->req_fall, w->ack_fall));
        if (w->req_fall)
          prepared_by = std::max(prepared_by, w->req_fall + kPrepareCycles);
      }
    uint64_t latest = std::max(due, std::max(free_at + 2, prepared_by));
    if (rises[i] < due || rises[i] > latest) {
      if (late++ < 5)
        fail("maint_req rose at cycle %llu, due at %llu after the rise at "
             "%llu (last window free at %llu, prepared by %llu)",
             (unsigned long long)rises[i], (unsigned long long)due,
             (unsigned long long)rises[i - 1], (unsigned long long)free_at,
             (unsigned long long)prepared_by);
    }
  }
}

