#include "cal_env.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <stdexcept>
#include <string>

#include "Vpmr_top.h"
#include "../../sw/pmr_regs.h"
#include "ctrl_model.h"
#include "verilated.h"
#include "verilated_syms.h"

namespace {

const uint64_t kPollCycles = 256;     // STATUS poll period away from FINE
const int kBootStartPolls = 8;
const uint64_t kRecheckCycles = 400000;  // short window of a tone at 20 MHz
const double kMeasureSteps = 0.25;
const double kSpanSteps = 2.0;
const int kFreqCountSlack = 2;

bool bit(uint32_t word, int n) { return word >> n & 1u; }

std::string command_list(const std::vector<uint8_t> &cmds) {
  if (cmds.empty()) return "nothing";
  std::string text;
  for (uint8_t cmd : cmds) {
    if (!text.empty()) text += " ";
    text += ctrl::op_name(cmd & 0xF);
    if (cmd >> 4) text += "/" + std::to_string(cmd >> 4);
  }
  return text;
}

}  // namespace

// TRAINING COMMAND PORT
CalPort::CalPort(uint64_t seed, bool drive) : drive(drive), rng(seed) {}

void CalPort::restart() {
  current = BootStream();
  current.mpr_owed = mpr_owed;
  current.wl_owed = wl_owed;
}

void CalPort::clk_before_edge(Bench &b) {
  Vpmr_top *top = b.top;
  bool live = top->rst_n && top->por_n;
  bool gnt = false;
  if (live && req_seen && !top->init_done) {
    gnt = waited >= delay;
    waited++;
  }
  if (drive) top->trn_gnt = gnt;
}

// The grant is read back from the port, so that the log holds what was
// taken whichever model drove trn_gnt.
void CalPort::clk_after_edge(Bench &b) {
  Vpmr_top *top = b.top;
  if (!top->rst_n || !top->por_n) {
    mpr_owed = wl_owed = true;
    restart();
    req_seen = false;
    init_seen = top->init_done;
    return;
  }

  bool taken = req_seen && top->trn_gnt;
  if (taken) {
    current.taken.push_back({b.clk_cycles, cmd_seen});
    int op = cmd_seen & 0xF;
    if (op == ctrl::kMprEnter) mpr_owed = true;
    if (op == ctrl::kMprExit) mpr_owed = false;
    if (op == ctrl::kWlEnter) wl_owed = true;
    if (op == ctrl::kWlExit) wl_owed = false;
  }
  if (top->trn_req && (!req_seen || taken || top->trn_cmd != cmd_seen)) {
    waited = 0;
    delay = static_cast<unsigned>(rng() % (max_delay + 1));
  }
  req_seen = top->trn_req;
  cmd_seen = top->trn_cmd;

  if (top->init_done && !init_seen) {
    current.rise = b.clk_cycles;
    streams.push_back(current);
    restart();
  }
  init_seen = top->init_done;
}

CalEnv::CalEnv(const BenchConfig &config, uint64_t model_seed, bool grant_port)
    : bench(config),
      bank(bench, model_seed),
      monitor(bench),
      probe(bench, &bank),
      port(config.seed * 7919u + 17u, grant_port) {
  bench.add_agent(&bank);
  bench.add_agent(&monitor);
  bench.add_agent(&port);
  for (int pi = 0; pi < calref::kPiNum; pi++) start_index[pi] = 0;
  trace = std::getenv("PMR_TRACE") != nullptr;
}

// REGISTER SETUP
void CalEnv::configure(int settle) {
  // the tone domain leaves reset after the controller, which shows as a
  // lost tone in STICKY right after power-on
  bench.apb_write(PMR_STICKY, 0x1FF);
  bench.apb_write(PMR_SETTLE, static_cast<uint32_t>(settle));
  bench.apb_write(PMR_CAL_CFG, PMR_CAL_SAMPLE_LOG2(ref.sample_log2) |
                                   PMR_CAL_MONO_TOL(ref.mono_tol));
  bench.apb_write(PMR_BAND_MIN, ref.band_min);
  bench.apb_write(PMR_BAND_MAX, ref.band_max);
  bench.apb_write(PMR_RATIO_QMAX, PMR_RATIO_QMAX_F(ref.qmax) |
                                      PMR_RATIO_QMAX_SHORT_F(ref.qmax_short));
  bench.apb_write(PMR_RATIO_LIMIT, ref.ratio_limit);
  // the reference models one calibration attempt; retries have tests of their own
  bench.apb_write(PMR_RETRY_CFG, PMR_RETRY_CFG_RESET & ~PMR_RETRY_MAX_MASK);
  write_start_codes();
}

void CalEnv::write_start_codes() {
  for (int word = 0; word < 4; word++) {
    uint32_t value = 0;
    for (int pi = word * 4; pi < word * 4 + 4 && pi < calref::kPiNum; pi++)
      value |= static_cast<uint32_t>(start_index[pi] & 0x7F)
               << PMR_START_CODE_SHIFT(pi);
    bench.apb_write(PMR_START_CODE(word * 4), value);
  }
}

void CalEnv::start_boot(uint32_t ctrl_enables) {
  const uint32_t training =
      PMR_CTRL_WL_EN | PMR_CTRL_RDEYE_EN | PMR_CTRL_WREYE_EN;
  if (ctrl_enables & training)
    bench.error("CTRL enables 0x%03x: the calibration bench has no DRAM to "
                "train", ctrl_enables & training);
  probe.clear();
  cal_end_seen = false;
  bool was_done = bench.top->init_done;
  bench.apb_write(PMR_CTRL, ctrl_enables | PMR_CTRL_BOOT);
  boot_tone_start = bench.tone_cycles;
  bench.run_clk(1);
  if (was_done) {
    // a recalibration runs its tone check in RECHECK with init_done high,
    // and drops init_done in the cycle after the check has passed
    uint32_t state = PMR_STATUS_STATE(bench.apb_read(PMR_STATUS));
    if (state != PMR_BOOT_RECHECK || !bench.top->init_done)
      bench.error("state %u init_done %d after a BOOT write in DONE, expected RECHECK",
                  state, bench.top->init_done);
    uint64_t limit = bench.clk_cycles + kRecheckCycles;
    while (bench.top->init_done && bench.clk_cycles < limit) bench.run_clk(1);
    if (bench.top->init_done) bench.error("init_done still high after RECHECK");
  }

  // wait for BUSY, so that a poll never sees the DONE of the last boot
  for (int poll = 0; poll < kBootStartPolls; poll++)
    if (bench.apb_read(PMR_STATUS) & PMR_STATUS_BUSY) return;
  bench.error("STATUS.BUSY not set after the BOOT write");
}

uint32_t CalEnv::state() {
  uint32_t status = bench.apb_read(PMR_STATUS);
  if (trace && status != last_status) {
    bench.info("STATUS 0x%08x tone %llu results %d", status,
               static_cast<unsigned long long>(bench.tone_cycles),
               probe.result_count());
    last_status = status;
  }
  return PMR_STATUS_STATE(status);
}

bool CalEnv::wait_done(uint64_t max_clk_cycles) {
  uint64_t limit = bench.clk_cycles + max_clk_cycles;
  while (bench.clk_cycles < limit) {
    uint32_t now = state();
    if (!cal_end_seen && now > PMR_BOOT_FINE && now != PMR_BOOT_RECHECK) {
      cal_end_seen = true;
      cal_end_tone = bench.tone_cycles;
    }
    if (now == PMR_BOOT_DONE) {
      check_finish();
      return true;
    }
    // poll back to back once the sweep is out, to catch the end of FINE
    bool closing = now == PMR_BOOT_FINE ||
                   (now == PMR_BOOT_CAL && probe.complete());
    if (!closing) bench.run_clk(kPollCycles);
  }
  bench.error("boot did not reach DONE in %llu cycles",
              static_cast<unsigned long long>(max_clk_cycles));
  return false;
}

bool CalEnv::wait_state(uint32_t boot_state, uint64_t max_clk_cycles) {
  uint64_t limit = bench.clk_cycles + max_clk_cycles;
  while (bench.clk_cycles < limit)
    if (state() == boot_state) return true;
  return false;
}

// FINISH STREAM
// No boot of this bench runs a training state, so every command it takes is
// an exit sent in FINISH: MPR_EXIT when MPR mode may be open as the boot
// starts, then WL_EXIT when leveling mode may be, and nothing else.
void CalEnv::check_finish() {
  for (; streams_checked < port.streams.size(); streams_checked++) {
    const BootStream &stream = port.streams[streams_checked];
    std::vector<uint8_t> want, seen;
    if (stream.mpr_owed) want.push_back(ctrl::kMprExit);
    if (stream.wl_owed) want.push_back(ctrl::kWlExit);
    for (const PortTake &take : stream.taken) seen.push_back(take.cmd);
    const char *owed = stream.mpr_owed && stream.wl_owed ? "MPR and leveling mode"
                       : stream.mpr_owed                 ? "MPR mode"
                       : stream.wl_owed                  ? "leveling mode"
                                                         : "no mode";
    if (seen != want)
      bench.error("boot ending at edge %llu took %s, expected %s with %s "
                  "that may be open",
                  static_cast<unsigned long long>(stream.rise),
                  command_list(seen).c_str(), command_list(want).c_str(), owed);
    else
      bench.info("boot ending at edge %llu took %s with %s that may be open",
                 static_cast<unsigned long long>(stream.rise),
                 command_list(seen).c_str(), owed);
    if (!stream.taken.empty() && stream.taken.back().edge >= stream.rise)
      bench.error("init_done rose at edge %llu, the last exit was taken at %llu",
                  static_cast<unsigned long long>(stream.rise),
                  static_cast<unsigned long long>(stream.taken.back().edge));
  }
}

double CalEnv::measure_error(int pi, const calref::Table &table) const {
  double worst = 0.0;
  for (int c = 1; c < calref::kCodeNum; c++) {
    double measured = static_cast<double>(table.phase[c]) / calref::kStep;
    double error = measured - (true_phase(pi, c) - true_phase(pi, 0));
    error -= calref::kCodeNum * std::round(error / calref::kCodeNum);
    worst = std::max(worst, std::fabs(error));
  }
  return worst;
}

double CalEnv::true_phase(int pi, int candidate) const {
  if (candidate >= calref::kCodeNum) return calref::kCodeNum;
  return bank.code_phase(pi, candidate);
}

// BOOT CHECK
void CalEnv::check_boot(const BootExpect &expect, BootOutcome &out) {
  uint32_t status = bench.apb_read(PMR_STATUS);
  uint32_t sticky = bench.apb_read(PMR_STICKY);
  uint32_t valid = bench.apb_read(PMR_TABLE_VALID);
  out.short_count = bench.apb_read(PMR_TONE_SHORT);
  out.long_count = bench.apb_read(PMR_TONE_LONG);
  out.valid = valid;
  out.cal_tone_cycles = cal_end_seen ? cal_end_tone - boot_tone_start : 0;

  // end of boot
  if (PMR_STATUS_STATE(status) != PMR_BOOT_DONE)
    bench.error("STATUS.STATE %u, expected DONE", PMR_STATUS_STATE(status));
  if (!(status & PMR_STATUS_INIT_DONE) || !bench.top->init_done)
    bench.error("init_done low after the boot (STATUS 0x%08x)", status);
  if (status & PMR_STATUS_BUSY) bench.error("STATUS.BUSY set in DONE");
  if (!(sticky & PMR_STK_BOOT_DONE)) bench.error("STICKY.BOOT_DONE clear");
  if (monitor.any_pending()) bench.error("a strobe is pending in DONE");

  // short window
  double ratio = bench.cfg.clk_mhz / bench.cfg.tone_mhz;
  double short_ideal = std::ldexp(ratio, calref::kShortLog2);
  out.short_ok = calref::band_ok(out.short_count, ref) &&
                 calref::short_ratio_ok(out.short_count, ref);
  if (expect.check_frequency && !expect.tone_lost &&
      std::fabs(out.short_count - short_ideal) > kFreqCountSlack)
    bench.error("TONE_SHORT %u, ideal %.2f", out.short_count, short_ideal);

  if (expect.tone_lost) {
    if (!(sticky & PMR_STK_TONE_LOST)) bench.error("STICKY.TONE_LOST clear");
    if (valid != 0) bench.error("TABLE_VALID 0x%04x after a lost tone", valid);
    out.calibrated = false;
  } else if (sticky & PMR_STK_TONE_LOST) {
    bench.error("STICKY.TONE_LOST set");
  }
  if (!expect.tone_lost) check_verdicts(expect, out, status, sticky);
  check_starts(expect, out);
}

void CalEnv::check_verdicts(const BootExpect &expect, BootOutcome &out,
                            uint32_t status, uint32_t sticky) {
  const calref::Config &cfg = ref;
  int log2n = calref::effective_log2(cfg.sample_log2);
  double ratio = bench.cfg.clk_mhz / bench.cfg.tone_mhz;
  double long_ideal = std::ldexp(ratio, log2n + calref::kLongExtraLog2);
  uint32_t valid = out.valid;
  uint32_t fail_mono = bench.apb_read(PMR_FAIL_MONO);
  uint32_t fail_gap = bench.apb_read(PMR_FAIL_GAP);
  uint32_t fail_span = bench.apb_read(PMR_FAIL_SPAN);
  bool band = calref::band_ok(out.short_count, cfg);
  if (bit(sticky, 1) != !band)
    bench.error("STICKY.TONE_BAND %d, N_S %u gives band %s", bit(sticky, 1),
            out.short_count, band ? "ok" : "fail");

  if (!out.short_ok) {
    // a band failure leaves the ratio verdict open, read either way
    if (band && !(sticky & PMR_STK_TONE_RATIO))
      bench.error("STICKY.TONE_RATIO clear, N_S %u fails order %d",
              out.short_count,
              calref::ratio_reject_order(out.short_count, calref::kShortLog2,
                                         cfg.qmax_short, cfg.ratio_limit));
    if (probe.result_count() != 0)
      bench.error("%d sweep results after a failed short check",
              probe.result_count());
    if (valid != 0)
      bench.error("TABLE_VALID 0x%04x after a failed tone", valid);
    if (status & PMR_STATUS_TONE_OK) bench.error("STATUS.TONE_OK set");
    out.calibrated = false;
  } else {
    // long window and tables
    out.calibrated = probe.complete();
    if (!out.calibrated)
      bench.error("sweep delivered %d of %d results", probe.result_count(),
              calref::kPiNum * calref::kCodeNum);
    out.long_ok = calref::long_ratio_ok(out.long_count, cfg);
    if (expect.check_frequency &&
        std::fabs(out.long_count - long_ideal) > kFreqCountSlack)
      bench.error("TONE_LONG %u, ideal %.2f", out.long_count, long_ideal);
    if (bit(sticky, 2) != !out.long_ok)
      bench.error("STICKY.TONE_RATIO %d, N_L %u gives %s", bit(sticky, 2),
              out.long_count, out.long_ok ? "pass" : "reject");
    if (bit(status, 11) != out.long_ok)
      bench.error("STATUS.TONE_OK %d, long check %s", bit(status, 11),
              out.long_ok ? "passes" : "rejects");
  }

  if (out.calibrated) {
    if (expect.check_counts && out.long_ok) probe.check_counts(log2n);
    uint32_t want_mono = 0, want_gap = 0, want_span = 0, want_valid = 0;
    for (int pi = 0; pi < calref::kPiNum; pi++) {
      calref::Table &t = out.table[pi];
      calref::build_table(probe.xor_count[pi], probe.early_count[pi], log2n,
                          cfg.mono_tol, t);
      want_mono |= static_cast<uint32_t>(t.fail_mono) << pi;
      want_gap |= static_cast<uint32_t>(t.fail_gap) << pi;
      want_span |= static_cast<uint32_t>(t.fail_span) << pi;
      want_valid |= static_cast<uint32_t>(t.checks_ok() && out.long_ok) << pi;
    }
    // the gap flag of a table that fails the monotonic check depends on the
    // builder's pending window, so it is compared on the other tables only
    uint32_t gap_mask = ~want_mono;
    bool gap_differs = (fail_gap & gap_mask) != (want_gap & gap_mask);
    if (fail_mono != want_mono || gap_differs || fail_span != want_span)
      bench.error("FAIL_MONO/GAP/SPAN 0x%04x/0x%04x/0x%04x, reference "
              "0x%04x/0x%04x/0x%04x",
              fail_mono, fail_gap, fail_span, want_mono, want_gap, want_span);
    bool any_fail = (want_mono | (want_gap & gap_mask) | want_span) != 0;
    if (bit(sticky, 4) != any_fail)
      bench.error("STICKY.TABLE_FAIL %d, reference %d", bit(sticky, 4),
                  any_fail);
    if (valid != want_valid)
      bench.error("TABLE_VALID 0x%04x, reference 0x%04x", valid, want_valid);

    // every entry of every table that passes its checks
    for (int pi = 0; pi < calref::kPiNum; pi++) {
      const calref::Table &t = out.table[pi];
      if (!t.checks_ok() || (expect.skip_entries >> pi & 1u)) continue;
      bench.apb_write(PMR_TBL_SEL, static_cast<uint32_t>(pi));
      int mismatches = 0;
      for (int k = 0; k < calref::kCodeNum; k++) {
        uint32_t entry = bench.apb_read(PMR_TBL_ENTRY(k));
        int code = PMR_TBL_CODE(entry);
        int residue = PMR_TBL_RESIDUE(entry);
        int parity = (entry & PMR_TBL_PARITY_BIT) ? 1 : 0;
        bool parity_error = entry & PMR_TBL_PARITY_ERR;
        if (code != t.code[k] || residue != t.residue[k] ||
            parity != t.parity[k] || parity_error) {
          if (mismatches++ < 4)
            bench.error("pi %d index %d: entry code %d res %d par %d err %d, "
                    "reference code %d res %d par %d",
                    pi, k, code, residue, parity, parity_error, t.code[k],
                    t.residue[k], t.parity[k]);
        }
      }
      if (mismatches > 4)
        bench.error("pi %d: %d entries differ from the reference", pi,
                mismatches);
    }

    // True-phase shape of every valid table. An entry may sit off the true
    // order by the measurement error of its code, so the tolerance is twice
    // the worst error of the table's measured phases, which the count check
    // bounds, plus a jitter allowance.
    for (int pi = 0; pi < calref::kPiNum; pi++) {
      if (!(valid >> pi & 1u)) continue;
      const calref::Table &t = out.table[pi];
      double tolerance = kMeasureSteps + 2.0 * measure_error(pi, t);
      for (int k = 0; k + 1 < calref::kCodeNum; k++) {
        double low = true_phase(pi, t.candidate[k]);
        double high = true_phase(pi, t.candidate[k + 1]);
        if (high < low - tolerance) {
          bench.error("pi %d: valid table runs back at index %d (%.2f -> %.2f)",
                  pi, k, low, high);
          break;
        }
      }
      double span = true_phase(pi, t.candidate[calref::kCodeNum - 1]) -
                    true_phase(pi, t.candidate[0]);
      if (std::fabs(span - (calref::kCodeNum - 1)) > kSpanSteps + tolerance)
        bench.error("pi %d: valid table spans %.2f steps", pi, span);
    }
  } else {
    if (valid != 0) bench.error("TABLE_VALID 0x%04x without a sweep", valid);
  }

}

void CalEnv::check_starts(const BootExpect &expect, const BootOutcome &out) {
  uint32_t valid = out.valid;
  for (int pi = 0; pi < calref::kPiNum; pi++) {
    if (expect.skip_start >> pi & 1u) continue;
    uint32_t code_reg = bench.apb_read(PMR_CODE(pi));
    int index = start_index[pi];
    bool table_used = out.calibrated && (valid >> pi & 1u);
    int raw = table_used ? out.table[pi].code[index] : index;
    int residue = table_used ? out.table[pi].residue[index] : 0;
    if (static_cast<int>(PMR_CODE_INDEX(code_reg)) != index ||
        static_cast<int>(PMR_CODE_RAW(code_reg)) != raw ||
        PMR_CODE_RESIDUE(code_reg) != residue)
      bench.error("pi %d: CODE raw %u index %u res %d, expected %d %d %d", pi,
              PMR_CODE_RAW(code_reg), PMR_CODE_INDEX(code_reg),
              PMR_CODE_RESIDUE(code_reg), raw, index, residue);
    if (!(code_reg & PMR_CODE_SETTLED) || (code_reg & PMR_CODE_BUSY))
      bench.error("pi %d: CODE 0x%08x not settled in DONE", pi, code_reg);
    if (bank.taken_code(pi) != raw)
      bench.error("pi %d: interpolator holds %d, start code is %d", pi,
              bank.taken_code(pi), raw);
    // the start codes become the working and last-good codes
    uint32_t work_reg = bench.apb_read(PMR_WORK(pi));
    if (static_cast<int>(PMR_WORK_INDEX(work_reg)) != index ||
        static_cast<int>(PMR_GOOD_INDEX(work_reg)) != index)
      bench.error("pi %d: WORK working %u last-good %u, expected %d", pi,
              PMR_WORK_INDEX(work_reg), PMR_GOOD_INDEX(work_reg), index);
  }
}

// STIMULUS HELPERS
double pick_tone(const calref::Config &cfg, double clk_mhz,
                 std::mt19937_64 &rng, double low_mhz, double high_mhz) {
  std::uniform_real_distribution<double> band(low_mhz, high_mhz);
  int long_log2 = calref::effective_log2(cfg.sample_log2) +
                  calref::kLongExtraLog2;
  for (int attempt = 0; attempt < 100000; attempt++) {
    double tone = band(rng);
    double ratio = clk_mhz / tone;
    long short_ideal = std::lround(std::ldexp(ratio, calref::kShortLog2));
    long long_ideal = std::lround(std::ldexp(ratio, long_log2));
    bool good = true;
    for (long d = -kFreqCountSlack; d <= kFreqCountSlack && good; d++) {
      good = calref::band_ok(short_ideal + d, cfg) &&
             calref::short_ratio_ok(short_ideal + d, cfg) &&
             calref::long_ratio_ok(long_ideal + d, cfg);
    }
    if (good) return tone;
  }
  char text[96];
  std::snprintf(text, sizeof text,
                "no tone in %.1f to %.1f MHz passes the tone checks", low_mhz,
                high_mhz);
  throw std::runtime_error(text);
}

void random_models(PiBank &bank, double inl_steps, std::mt19937_64 &rng) {
  std::uniform_real_distribution<double> where(0.0, 128.0);
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    bank.make_random(pi, inl_steps);
    bank.set_offset(pi, where(rng));
  }
}

// TABLE SRAM ACCESS
bool sram_flip(Bench &bench, int word, int bit_number) {
  const VerilatedScopeNameMap *scopes =
      Verilated::threadContextp()->scopeNameMap();
  if (!scopes) return false;
  for (const auto &item : *scopes) {
    VerilatedVar *mem = item.second->varFind("mem");
    if (!mem || mem->udims() != 1 || mem->vltype() != VLVT_UINT32)
      continue;
    const VerilatedRange &words = mem->unpackedRanges()[0];
    if (words.elements() != 1024 || word < 0 || word >= words.elements())
      continue;
    uint32_t *data = static_cast<uint32_t *>(mem->datap());
    // element 0 of the array is its left bound
    int slot = words.left() <= words.right() ? word - words.low()
                                             : words.high() - word;
    data[slot] ^= 1u << bit_number;
    bench.info("SRAM word %d bit %d flipped in %s", word, bit_number,
               item.first);
    return true;
  }
  return false;
}
