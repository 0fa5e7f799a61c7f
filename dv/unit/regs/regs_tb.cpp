#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vpmr_apb_regs.h"
#include "pmr_fields.h"
#include "pmr_regs.h"
#include "coverage_file.h"
#include "verilated.h"
#include "unit_report.h"

namespace {

// SIZES
const int kPi = static_cast<int>(PMR_PI_NUM);
const int kLanes = static_cast<int>(PMR_LANE_NUM);
const int kWdogs = static_cast<int>(PMR_WDOG_NUM);
const int kCodeBits = static_cast<int>(PMR_CODE_BITS);
const int kStartPerWord = 4;
const int kEntries = 128;
const int kMaxPrinted = 30;

// RUN LENGTH AND PACE
const uint64_t kCycles = 200000;
const int kResetEvery = 20000;      // mean cycles between controller resets
const int kEventOdds = 8;           // one cycle in this many carries events
const int kBusyToggleOdds = 60;
const int kInputChangeOdds = 8;
const int kMaxAckDelay = 6;

// Least counts of the cases the run must reach
const int kMinRaces = 50;
const int kMinHeldWrites = 50;
const int kMinTableReads = 100;
const int kMinErrors = 100;
const int kMinIrqFalls = 20;

uint32_t mask_of(int width) { return width >= 32 ? 0xFFFFFFFFu : (1u << width) - 1u; }

// bits [lsb+width-1:lsb] of a wide Verilator port
template <typename Words>
void set_field(Words &words, int lsb, int width, uint32_t value) {
  for (int bit = 0; bit < width; bit++) {
    uint32_t &word = words[(lsb + bit) / 32];
    uint32_t one = 1u << ((lsb + bit) % 32);
    word = ((value >> bit) & 1u) ? (word | one) : (word & ~one);
  }
}

// READ-WRITE REGISTERS, as the interface note gives them
struct RwSpec {
  uint32_t addr;
  uint32_t mask;  // bits that read back
  uint32_t reset;
};

std::vector<RwSpec> rw_specs() {
  std::vector<RwSpec> specs = {
      {PMR_CTRL, 0x00000700u, PMR_CTRL_RESET},
      {PMR_IRQ_EN, 0x0000FFFFu, PMR_IRQ_EN_RESET},
      {PMR_SETTLE, 0x000000FFu, PMR_SETTLE_RESET},
      {PMR_CAL_CFG, 0x00007F0Fu, PMR_CAL_CFG_RESET},
      {PMR_BAND_MIN, 0x0001FFFFu, PMR_BAND_MIN_RESET},
      {PMR_BAND_MAX, 0x0001FFFFu, PMR_BAND_MAX_RESET},
      {PMR_RATIO_QMAX, 0x01FF01FFu, PMR_RATIO_QMAX_RESET},
      {PMR_RATIO_LIMIT, 0x0000FFFFu, PMR_RATIO_LIMIT_RESET},
      {PMR_LOST_LIMIT, 0x0000FFFFu, PMR_LOST_LIMIT_RESET},
      {PMR_START_CODE(0), 0x7F7F7F7Fu, PMR_START_CODE_RESET},
      {PMR_START_CODE(4), 0x7F7F7F7Fu, PMR_START_CODE_RESET},
      {PMR_START_CODE(8), 0x7F7F7F7Fu, PMR_START_CODE_RESET},
      {PMR_START_CODE(12), 0x0000007Fu, PMR_START_CODE_RESET},
      {PMR_TBL_SEL, 0x0000000Fu, PMR_TBL_SEL_RESET},
      {PMR_TRN_CFG, 0x000F0F0Fu, PMR_TRN_CFG_RESET},
      {PMR_TRN_LAT, 0x00FFFFFFu, PMR_TRN_LAT_RESET},
      {PMR_SWEEP, 0x0000FF7Fu, PMR_SWEEP_RESET},
      {PMR_TRK_CFG, 0xFFFFFFF3u, PMR_TRK_CFG_RESET},
      {PMR_TRK_INTERVAL, PMR_TRK_INTERVAL_MASK, PMR_TRK_INTERVAL_RESET},
      {PMR_RETRY_CFG, 0x000FFF03u, PMR_RETRY_CFG_RESET},
  };
  for (int dog = 0; dog < kWdogs; dog++)
    specs.push_back({PMR_WDOG(dog), PMR_WDOG_BUDGET_MASK,
                     static_cast<uint32_t>(PMR_WDOG_RESET(static_cast<unsigned>(dog)))});
  return specs;
}

// W1C REGISTERS
enum W1c { kSticky, kParityPi, kLaneFail, kWdogStatus, kLaneFallback, kPiFallback, kW1cNum };

const uint32_t kW1cAddr[kW1cNum] = {PMR_STICKY,      PMR_PARITY_PI,     PMR_LANE_FAIL,
                                    PMR_WDOG_STATUS, PMR_LANE_FALLBACK, PMR_PI_FALLBACK};
const uint32_t kW1cMask[kW1cNum] = {PMR_STK_ALL, PMR_PI_MASK, 0xFFFFFFFFu, PMR_WDOG_STATUS_MASK,
                                    PMR_LANE_FALLBACK_MASK, PMR_PI_MASK};

// INPUTS FROM THE UNITS
struct Status {
  uint32_t state, busy_bit, tone_ok, init_done, tm_lost, short_count, long_count;
  uint32_t valid, fail_mono, fail_gap, fail_span;
  uint32_t raw[PMR_PI_NUM], index[PMR_PI_NUM], residue[PMR_PI_NUM];
  uint32_t st_busy, st_settled;
  uint32_t work[PMR_PI_NUM], good[PMR_PI_NUM];
  uint32_t wl_edge[PMR_LANE_NUM], rd_left[PMR_LANE_NUM], rd_right[PMR_LANE_NUM];
  uint32_t rd_center[PMR_LANE_NUM], wr_left[PMR_LANE_NUM], wr_right[PMR_LANE_NUM];
  uint32_t wr_center[PMR_LANE_NUM];
  uint32_t wl_ok, rd_ok, wr_ok;
  uint32_t tracked, faulty, retraining, center_fail;
  uint32_t recov_state, recov_lane, recov_attempt, recov_detect;
  uint32_t windows, win_len;
  uint32_t trk_edge[PMR_LANE_NUM];
};

// Events of one cycle
struct Events {
  uint32_t sticky = 0;  // ev_* of STICKY bits that have their own input
  uint32_t parity = 0;
  uint32_t wdog = 0;
  uint32_t lane_fallback = 0;
  uint32_t pi_fallback = 0;
  uint32_t res_valid = 0;
  uint32_t res_bits = 0;
};

// Sticky bits with an input of their own, as opposed to summaries
const uint32_t kOwnStickyBits =
    PMR_STK_BOOT_DONE | PMR_STK_TONE_BAND | PMR_STK_TONE_RATIO | PMR_STK_TONE_LOST |
    PMR_STK_TABLE_FAIL | PMR_STK_PROTO | PMR_STK_WL_FAIL | PMR_STK_EYE_FAIL | PMR_STK_RETRY |
    PMR_STK_FALLBACK | PMR_STK_LANE_FAULT | PMR_STK_WIN_DROP | PMR_STK_RETRAIN_OK |
    PMR_STK_RECAL_REFUSED;

// REFERENCE MODEL
class Model {
 public:
  std::map<uint32_t, uint32_t> rw;
  std::map<uint32_t, uint32_t> held;  // boot fields as a boot sees them
  uint32_t w1c[kW1cNum] = {};
  bool boot_pulse = false;
  bool retrain_pulse = false;
  uint32_t retrain_lanes = 0;

  explicit Model(const std::vector<RwSpec> &specs) : specs_(specs) { reset(); }

  void reset() {
    rw.clear();
    for (const RwSpec &spec : specs_) rw[spec.addr] = spec.reset;
    held = boot_fields();
    for (uint32_t &value : w1c) value = 0;
    boot_pulse = false;
    retrain_pulse = false;
    retrain_lanes = 0;
  }

  bool is_rw(uint32_t addr) const { return rw.count(addr) != 0; }

  // Registers a boot holds, by the interface note section Configuration changes
  static bool boot_held(uint32_t addr) {
    return addr == PMR_CTRL || addr == PMR_CAL_CFG || addr == PMR_BAND_MIN ||
           addr == PMR_BAND_MAX || addr == PMR_RATIO_QMAX || addr == PMR_RATIO_LIMIT ||
           (addr >= PMR_START_CODE(0) && addr <= PMR_START_CODE(12)) || addr == PMR_TRN_CFG ||
           addr == PMR_TRN_LAT || addr == PMR_SWEEP;
  }

  std::map<uint32_t, uint32_t> boot_fields() const {
    std::map<uint32_t, uint32_t> fields;
    for (const auto &entry : rw)
      if (boot_held(entry.first)) fields[entry.first] = entry.second;
    return fields;
  }

  // value of a boot register as the engines see it
  uint32_t engine_view(uint32_t addr, bool busy) const {
    if (busy && boot_held(addr)) return held.at(addr);
    return rw.at(addr);
  }

  bool irq() const { return (w1c[kSticky] & rw.at(PMR_IRQ_EN)) != 0; }

  // one clock edge: a completed write of this cycle, then the events
  void edge(bool write_done, uint32_t addr, uint32_t data, const Events &ev, bool busy) {
    if (!busy) held = boot_fields();
    boot_pulse = false;
    retrain_pulse = false;

    if (write_done) {
      for (const RwSpec &spec : specs_)
        if (spec.addr == addr) rw[addr] = data & spec.mask;
      if (addr == PMR_CTRL) {
        boot_pulse = (data & PMR_CTRL_BOOT) != 0;
        retrain_pulse = (data & PMR_CTRL_RETRAIN) != 0;
        if (retrain_pulse) retrain_lanes = (data >> PMR_CTRL_RETRAIN_LANES_SHIFT) & 0xFu;
      }
      for (int reg = 0; reg < kW1cNum; reg++)
        if (addr == kW1cAddr[reg]) w1c[reg] &= ~(data & kW1cMask[reg]);
    }

    uint32_t sticky_set = ev.sticky;
    if (ev.parity) sticky_set |= PMR_STK_PARITY;
    if (ev.wdog) sticky_set |= PMR_STK_WDOG;
    if (ev.lane_fallback || ev.pi_fallback) sticky_set |= PMR_STK_FALLBACK;
    uint32_t fail_set = 0;
    for (int lane = 0; lane < kLanes; lane++)
      if ((ev.res_valid >> lane) & 1u) fail_set |= ev.res_bits & (0xFFu << (8 * lane));
    w1c[kSticky] |= sticky_set;
    w1c[kParityPi] |= ev.parity;
    w1c[kLaneFail] |= fail_set;
    w1c[kWdogStatus] |= ev.wdog;
    w1c[kLaneFallback] |= ev.lane_fallback;
    w1c[kPiFallback] |= ev.pi_fallback;
  }

  // read value and error of an access, from the state of its setup cycle
  bool read(uint32_t addr, const Status &st, uint32_t *value) const {
    *value = 0;
    if (is_rw(addr)) {
      *value = rw.at(addr);
      return true;
    }
    for (int reg = 0; reg < kW1cNum; reg++)
      if (addr == kW1cAddr[reg]) {
        *value = w1c[reg];
        return true;
      }
    if (addr == PMR_ID) {
      *value = PMR_ID_VALUE;
    } else if (addr == PMR_STATUS) {
      *value = st.state | st.busy_bit << 8 | st.init_done << 9 | st.tm_lost << 10 |
               st.tone_ok << 11;
    } else if (addr == PMR_TONE_SHORT) {
      *value = st.short_count;
    } else if (addr == PMR_TONE_LONG) {
      *value = st.long_count;
    } else if (addr == PMR_TABLE_VALID) {
      *value = st.valid;
    } else if (addr == PMR_FAIL_MONO) {
      *value = st.fail_mono;
    } else if (addr == PMR_FAIL_GAP) {
      *value = st.fail_gap;
    } else if (addr == PMR_FAIL_SPAN) {
      *value = st.fail_span;
    } else if (addr == PMR_TRK_STATUS) {
      *value = st.windows | st.win_len << 16;
    } else if (addr == PMR_LANE_STATE) {
      *value = st.tracked | st.faulty << 4 | st.retraining << 8 | st.center_fail << 12;
    } else if (addr == PMR_RECOV_STATUS) {
      *value = st.recov_state | st.recov_lane << 4 | st.recov_attempt << 8 | st.recov_detect << 16;
    } else {
      for (int lane = 0; lane < kLanes; lane++) {
        if (addr == PMR_LANE_RD(lane)) {
          *value = st.wl_edge[lane] | st.rd_left[lane] << 8 | st.rd_right[lane] << 16 |
                   st.rd_center[lane] << 24;
          return true;
        }
        if (addr == PMR_LANE_WR(lane)) {
          *value = st.wr_left[lane] | st.wr_right[lane] << 8 | st.wr_center[lane] << 16 |
                   ((st.wl_ok >> lane) & 1u) << 24 | ((st.rd_ok >> lane) & 1u) << 25 |
                   ((st.wr_ok >> lane) & 1u) << 26;
          return true;
        }
        if (addr == PMR_TRK_EDGE(lane)) {
          *value = st.trk_edge[lane];
          return true;
        }
      }
      for (int pi = 0; pi < kPi; pi++) {
        if (addr == PMR_CODE(pi)) {
          *value = st.raw[pi] | st.index[pi] << 8 | st.residue[pi] << 16 |
                   ((st.st_busy >> pi) & 1u) << 24 | ((st.st_settled >> pi) & 1u) << 25;
          return true;
        }
        if (addr == PMR_WORK(pi)) {
          *value = st.work[pi] | st.good[pi] << 8;
          return true;
        }
      }
      return false;
    }
    return true;
  }

 private:
  std::vector<RwSpec> specs_;
};

// ADDRESSES TO ACCESS
std::vector<uint32_t> mapped_addresses(const std::vector<RwSpec> &specs) {
  std::vector<uint32_t> addrs = {PMR_ID,          PMR_STATUS,       PMR_TONE_SHORT,
                                 PMR_TONE_LONG,   PMR_TABLE_VALID,  PMR_FAIL_MONO,
                                 PMR_FAIL_GAP,    PMR_FAIL_SPAN,    PMR_TRK_STATUS,
                                 PMR_LANE_STATE,  PMR_RECOV_STATUS};
  for (const RwSpec &spec : specs) addrs.push_back(spec.addr);
  for (uint32_t addr : kW1cAddr) addrs.push_back(addr);
  for (int lane = 0; lane < kLanes; lane++) {
    addrs.push_back(PMR_LANE_RD(lane));
    addrs.push_back(PMR_LANE_WR(lane));
    addrs.push_back(PMR_TRK_EDGE(lane));
  }
  for (int pi = 0; pi < kPi; pi++) {
    addrs.push_back(PMR_CODE(pi));
    addrs.push_back(PMR_WORK(pi));
  }
  return addrs;
}

// BENCH
class Bench {
 public:
  Report report;
  std::mt19937_64 rng;
  std::vector<RwSpec> specs;
  std::vector<uint32_t> mapped;
  Model model;
  Status st{};
  bool busy = false;

  // counts of the cases reached
  int races = 0;
  int held_writes = 0;
  int table_reads = 0;
  int slave_errors = 0;
  int reads_checked = 0;
  int irq_cycles = 0;
  int irq_falls = 0;
  int resets = 0;
  bool irq_last = false;

  explicit Bench(uint64_t seed)
      : rng(seed), specs(rw_specs()), mapped(mapped_addresses(specs)), model(specs) {
    context_.reset(new VerilatedContext);
    std::string seed_arg = "+verilator+seed+" + std::to_string(seed % 1000000 + 1);
    const char *args[] = {"regs", "+verilator+rand+reset+2", seed_arg.c_str()};
    context_->commandArgs(3, args);
    context_->fatalOnError(false);
    top_.reset(new Vpmr_apb_regs(context_.get()));
    top_->clk = 0;
    top_->rst_n = 1;
    quiet_inputs();
    top_->eval();
  }

  ~Bench() {
    top_->final();
    pmr_write_coverage(context_.get());
  }

  int run();

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vpmr_apb_regs> top_;

  uint32_t random_bits(int width) { return static_cast<uint32_t>(rng()) & mask_of(width); }
  bool chance(int odds) { return rng() % static_cast<uint64_t>(odds) == 0; }

  void quiet_inputs();
  void randomize_status();
  void drive_status();
  Events random_events(int race_reg, uint32_t race_bits);
  void drive_events(const Events &ev);
  void check_outputs();
  void edge(bool write_done, uint32_t addr, uint32_t data, const Events &ev);
  void controller_reset();
  uint32_t pick_address();
  uint32_t pick_data(uint32_t addr);
};

void Bench::quiet_inputs() {
  top_->psel = 0;
  top_->penable = 0;
  top_->pwrite = 0;
  top_->paddr = 0;
  top_->pwdata = 0;
  top_->sv_busy = 0;
  top_->dbg_ack = 0;
  top_->dbg_entry = 0;
  top_->dbg_perr = 0;
  drive_events(Events());
  randomize_status();
}

void Bench::randomize_status() {
  st.state = random_bits(5);
  st.busy_bit = busy ? 1u : 0u;
  st.tone_ok = random_bits(1);
  st.init_done = random_bits(1);
  st.tm_lost = random_bits(1);
  st.short_count = random_bits(17);
  st.long_count = random_bits(24);
  st.valid = random_bits(kPi);
  st.fail_mono = random_bits(kPi);
  st.fail_gap = random_bits(kPi);
  st.fail_span = random_bits(kPi);
  for (int pi = 0; pi < kPi; pi++) {
    st.raw[pi] = random_bits(kCodeBits);
    st.index[pi] = random_bits(kCodeBits);
    st.residue[pi] = random_bits(8);
    st.work[pi] = random_bits(kCodeBits);
    st.good[pi] = random_bits(kCodeBits);
  }
  st.st_busy = random_bits(kPi);
  st.st_settled = random_bits(kPi);
  for (int lane = 0; lane < kLanes; lane++) {
    st.wl_edge[lane] = random_bits(kCodeBits);
    st.rd_left[lane] = random_bits(kCodeBits);
    st.rd_right[lane] = random_bits(kCodeBits);
    st.rd_center[lane] = random_bits(kCodeBits);
    st.wr_left[lane] = random_bits(kCodeBits);
    st.wr_right[lane] = random_bits(kCodeBits);
    st.wr_center[lane] = random_bits(kCodeBits);
    st.trk_edge[lane] = random_bits(32);
  }
  st.wl_ok = random_bits(kLanes);
  st.rd_ok = random_bits(kLanes);
  st.wr_ok = random_bits(kLanes);
  st.tracked = random_bits(kLanes);
  st.faulty = random_bits(kLanes);
  st.retraining = random_bits(kLanes);
  st.center_fail = random_bits(kLanes);
  st.recov_state = random_bits(3);
  st.recov_lane = random_bits(2);
  st.recov_attempt = random_bits(2);
  st.recov_detect = random_bits(8);
  st.windows = random_bits(16);
  st.win_len = random_bits(16);
  drive_status();
}

void Bench::drive_status() {
  top_->sv_state = st.state;
  top_->sv_tone_ok = st.tone_ok;
  top_->init_done = st.init_done;
  top_->tm_lost = st.tm_lost;
  top_->tm_short_count = st.short_count;
  top_->tm_long_count = st.long_count;
  top_->tv_valid = st.valid;
  top_->lb_fail_mono = st.fail_mono;
  top_->lb_fail_gap = st.fail_gap;
  top_->lb_fail_span = st.fail_span;
  for (int pi = 0; pi < kPi; pi++) {
    set_field(top_->st_raw, pi * kCodeBits, kCodeBits, st.raw[pi]);
    set_field(top_->st_index, pi * kCodeBits, kCodeBits, st.index[pi]);
    set_field(top_->st_residue, pi * 8, 8, st.residue[pi]);
    set_field(top_->st_work_index, pi * kCodeBits, kCodeBits, st.work[pi]);
    set_field(top_->st_good_index, pi * kCodeBits, kCodeBits, st.good[pi]);
  }
  top_->st_busy = st.st_busy;
  top_->st_settled = st.st_settled;
  uint32_t wl_edge = 0, rd_left = 0, rd_right = 0, rd_center = 0;
  uint32_t wr_left = 0, wr_right = 0, wr_center = 0;
  for (int lane = 0; lane < kLanes; lane++) {
    wl_edge |= st.wl_edge[lane] << (lane * kCodeBits);
    rd_left |= st.rd_left[lane] << (lane * kCodeBits);
    rd_right |= st.rd_right[lane] << (lane * kCodeBits);
    rd_center |= st.rd_center[lane] << (lane * kCodeBits);
    wr_left |= st.wr_left[lane] << (lane * kCodeBits);
    wr_right |= st.wr_right[lane] << (lane * kCodeBits);
    wr_center |= st.wr_center[lane] << (lane * kCodeBits);
    set_field(top_->trk_edge, lane * 32, 32, st.trk_edge[lane]);
  }
  top_->wl_edge = wl_edge;
  top_->rd_left = rd_left;
  top_->rd_right = rd_right;
  top_->rd_center = rd_center;
  top_->wr_left = wr_left;
  top_->wr_right = wr_right;
  top_->wr_center = wr_center;
  top_->wl_ok = st.wl_ok;
  top_->rd_ok = st.rd_ok;
  top_->wr_ok = st.wr_ok;
  top_->lane_tracked = st.tracked;
  top_->lane_faulty = st.faulty;
  top_->lane_retraining = st.retraining;
  top_->lane_center_fail = st.center_fail;
  top_->recov_state = st.recov_state;
  top_->recov_lane = st.recov_lane;
  top_->recov_attempt = st.recov_attempt;
  top_->recov_detect = st.recov_detect;
  top_->trk_windows = st.windows;
  top_->trk_win_len_max = st.win_len;
}

// Random events; a race sets bits that a write of this cycle clears
Events Bench::random_events(int race_reg, uint32_t race_bits) {
  Events ev;
  // one source at a time keeps the registers from filling up
  if (chance(kEventOdds)) {
    switch (rng() % 7) {
      case 0: ev.sticky = random_bits(16) & random_bits(16) & kOwnStickyBits; break;
      case 1: ev.parity = random_bits(kPi) & random_bits(kPi); break;
      case 2: ev.wdog = random_bits(kWdogs) & random_bits(kWdogs); break;
      case 3: ev.lane_fallback = random_bits(kLanes); break;
      case 4: ev.pi_fallback = random_bits(kPi) & random_bits(kPi); break;
      default:
        ev.res_valid = random_bits(kLanes);
        ev.res_bits = random_bits(32) & random_bits(32);
        break;
    }
  }
  if (race_reg >= 0 && race_bits != 0) {
    uint32_t bits = race_bits & random_bits(32);
    if (bits == 0) bits = race_bits & (~race_bits + 1u);
    switch (race_reg) {
      case kSticky:
        ev.sticky |= bits & kOwnStickyBits;
        if (bits & PMR_STK_PARITY) ev.parity |= 1u;
        if (bits & PMR_STK_WDOG) ev.wdog |= 1u;
        break;
      case kParityPi: ev.parity |= bits; break;
      case kLaneFail:
        for (int lane = 0; lane < kLanes; lane++)
          if ((bits >> (8 * lane)) & 0xFFu) {
            if (!((ev.res_valid >> lane) & 1u)) ev.res_bits &= ~(0xFFu << (8 * lane));
            ev.res_valid |= 1u << lane;
          }
        ev.res_bits |= bits;
        break;
      case kWdogStatus: ev.wdog |= bits; break;
      case kLaneFallback: ev.lane_fallback |= bits; break;
      case kPiFallback: ev.pi_fallback |= bits; break;
      default: break;
    }
    races++;
  }
  return ev;
}

void Bench::drive_events(const Events &ev) {
  top_->ev_boot_done = (ev.sticky & PMR_STK_BOOT_DONE) != 0;
  top_->ev_tone_band = (ev.sticky & PMR_STK_TONE_BAND) != 0;
  top_->ev_tone_ratio = (ev.sticky & PMR_STK_TONE_RATIO) != 0;
  top_->ev_tone_lost = (ev.sticky & PMR_STK_TONE_LOST) != 0;
  top_->ev_table_fail = (ev.sticky & PMR_STK_TABLE_FAIL) != 0;
  top_->ev_proto = (ev.sticky & PMR_STK_PROTO) != 0;
  top_->ev_wl_fail = (ev.sticky & PMR_STK_WL_FAIL) != 0;
  top_->ev_eye_fail = (ev.sticky & PMR_STK_EYE_FAIL) != 0;
  top_->ev_retry = (ev.sticky & PMR_STK_RETRY) != 0;
  top_->ev_fallback = (ev.sticky & PMR_STK_FALLBACK) != 0;
  top_->ev_lane_fault = (ev.sticky & PMR_STK_LANE_FAULT) != 0;
  top_->ev_win_drop = (ev.sticky & PMR_STK_WIN_DROP) != 0;
  top_->ev_retrain_ok = (ev.sticky & PMR_STK_RETRAIN_OK) != 0;
  top_->ev_recal_refused = (ev.sticky & PMR_STK_RECAL_REFUSED) != 0;
  top_->ev_parity = ev.parity;
  top_->ev_wdog = ev.wdog;
  top_->ev_lane_fallback = ev.lane_fallback;
  top_->ev_pi_fallback = ev.pi_fallback;
  top_->tp_res_valid = ev.res_valid;
  top_->tp_res_bits = ev.res_bits;
}

// OUTPUTS AGAINST THE MODEL
void Bench::check_outputs() {
  auto expect = [&](const char *name, uint32_t seen, uint32_t want) {
    if (seen != want) report.error("%s is 0x%x, expected 0x%x", name, seen, want);
  };
  auto view = [&](uint32_t addr) { return model.engine_view(addr, busy); };

  expect("irq", top_->irq, model.irq() ? 1u : 0u);
  if (top_->irq) irq_cycles++;
  if (irq_last && !top_->irq) irq_falls++;
  irq_last = top_->irq != 0;
  expect("ctrl_boot", top_->ctrl_boot, model.boot_pulse ? 1u : 0u);
  expect("ctrl_retrain", top_->ctrl_retrain, model.retrain_pulse ? 1u : 0u);
  expect("ctrl_retrain_lanes", top_->ctrl_retrain_lanes, model.retrain_lanes);
  expect("lane_fallback", top_->lane_fallback, model.w1c[kLaneFallback]);

  // boot configuration, as held during a boot
  uint32_t ctrl = view(PMR_CTRL);
  expect("ctrl_wl_en", top_->ctrl_wl_en, (ctrl >> 8) & 1u);
  expect("ctrl_rdeye_en", top_->ctrl_rdeye_en, (ctrl >> 9) & 1u);
  expect("ctrl_wreye_en", top_->ctrl_wreye_en, (ctrl >> 10) & 1u);
  uint32_t cal = view(PMR_CAL_CFG);
  uint32_t log2 = cal & 0xFu;
  expect("cfg_log2", top_->cfg_log2, log2 < 4 ? 4 : log2 > 14 ? 14 : log2);
  expect("cfg_mono_tol", top_->cfg_mono_tol, (cal >> 8) & 0x7Fu);
  expect("cfg_band_min", top_->cfg_band_min, view(PMR_BAND_MIN));
  expect("cfg_band_max", top_->cfg_band_max, view(PMR_BAND_MAX));
  uint32_t qmax = view(PMR_RATIO_QMAX);
  expect("cfg_qmax", top_->cfg_qmax, qmax & 0x1FFu);
  expect("cfg_qmax_short", top_->cfg_qmax_short, (qmax >> 16) & 0x1FFu);
  expect("cfg_limit", top_->cfg_limit, view(PMR_RATIO_LIMIT));
  for (int pi = 0; pi < kPi; pi++) {
    uint32_t word = view(PMR_START_CODE(static_cast<unsigned>(pi)));
    uint32_t want = (word >> PMR_START_CODE_SHIFT(static_cast<unsigned>(pi))) & PMR_CODE_MASK;
    if (wide_field(top_->cfg_start_code, pi * kCodeBits, kCodeBits) != want)
      report.error("cfg_start_code of interpolator %d is %u, expected %u", pi,
                   wide_field(top_->cfg_start_code, pi * kCodeBits, kCodeBits), want);
  }
  uint32_t trn = view(PMR_TRN_CFG);
  expect("cfg_wl_votes", top_->cfg_wl_votes, trn & 0xFu);
  expect("cfg_wl_confirm", top_->cfg_wl_confirm, (trn >> 8) & 0xFu);
  expect("cfg_reads", top_->cfg_reads, (trn >> 16) & 0xFu);
  uint32_t lat = view(PMR_TRN_LAT);
  expect("cfg_lat_min", top_->cfg_lat_min, lat & 0xFFu);
  expect("cfg_lat_max", top_->cfg_lat_max, (lat >> 8) & 0xFFu);
  expect("cfg_wr_lat", top_->cfg_wr_lat, (lat >> 16) & 0xFFu);
  uint32_t sweep = view(PMR_SWEEP);
  expect("cfg_sweep_first", top_->cfg_sweep_first, sweep & 0x7Fu);
  expect("cfg_sweep_count", top_->cfg_sweep_count, (sweep >> 8) & 0xFFu);

  // configuration that is never held
  expect("cfg_settle", top_->cfg_settle, model.rw.at(PMR_SETTLE));
  expect("cfg_lost_limit", top_->cfg_lost_limit, model.rw.at(PMR_LOST_LIMIT));
  uint32_t trk = model.rw.at(PMR_TRK_CFG);
  uint32_t trk_reads = (trk & PMR_TRK_READS_MASK) >> PMR_TRK_READS_SHIFT;
  expect("cfg_track_en", top_->cfg_track_en, trk & PMR_TRK_TRACK_EN ? 1u : 0u);
  expect("cfg_recover_en", top_->cfg_recover_en, trk & PMR_TRK_RECOVER_EN ? 1u : 0u);
  expect("cfg_span", top_->cfg_span, (trk & PMR_TRK_SPAN_MASK) >> PMR_TRK_SPAN_SHIFT);
  expect("cfg_trk_reads", top_->cfg_trk_reads, trk_reads == 0 ? 1u : trk_reads);
  expect("cfg_edge_set", top_->cfg_edge_set,
         (trk & PMR_TRK_EDGE_SET_MASK) >> PMR_TRK_EDGE_SET_SHIFT);
  expect("cfg_hyst", top_->cfg_hyst, (trk & PMR_TRK_HYST_MASK) >> PMR_TRK_HYST_SHIFT);
  expect("cfg_acc", top_->cfg_acc, (trk & PMR_TRK_ACC_MASK) >> PMR_TRK_ACC_SHIFT);
  expect("cfg_persist", top_->cfg_persist, (trk & PMR_TRK_PERSIST_MASK) >> PMR_TRK_PERSIST_SHIFT);
  expect("cfg_interval", top_->cfg_interval, model.rw.at(PMR_TRK_INTERVAL));
  uint32_t retry = model.rw.at(PMR_RETRY_CFG);
  uint32_t retry_reads = (retry & PMR_RETRY_READS_MASK) >> PMR_RETRY_READS_SHIFT;
  expect("cfg_retry_max", top_->cfg_retry_max, retry & PMR_RETRY_MAX_MASK);
  expect("cfg_retry_votes", top_->cfg_retry_votes,
         (retry & PMR_RETRY_WL_VOTES_MASK) >> PMR_RETRY_WL_VOTES_SHIFT);
  expect("cfg_retry_reads", top_->cfg_retry_reads, retry_reads == 0 ? 1u : retry_reads);
  expect("cfg_retry_span", top_->cfg_retry_span,
         (retry & PMR_RETRY_SPAN_MASK) >> PMR_RETRY_SPAN_SHIFT);
  for (int dog = 0; dog < kWdogs; dog++) {
    uint32_t seen = wide_field(top_->cfg_wdog, dog * 24, 24);
    uint32_t want = model.rw.at(PMR_WDOG(dog));
    if (seen != want)
      report.error("cfg_wdog of watchdog %d is 0x%06x, expected 0x%06x", dog, seen, want);
  }
}

// One cycle: inputs are driven, outputs checked, then the clock rises
void Bench::edge(bool write_done, uint32_t addr, uint32_t data, const Events &ev) {
  model.edge(write_done, addr, data, ev, busy);
  top_->clk = 1;
  top_->eval();
  top_->clk = 0;
  report.now++;
}

void Bench::controller_reset() {
  top_->rst_n = 0;
  top_->eval();
  model.reset();
  for (int cycle = 0; cycle < 3; cycle++) {
    if (top_->pready) report.error("pready high in reset");
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    report.now++;
  }
  top_->rst_n = 1;
  top_->eval();
  resets++;
}

uint32_t Bench::pick_address() {
  switch (rng() % 8) {
    case 0: return 0x800u + 4u * static_cast<uint32_t>(rng() % kEntries);  // TBL_ENTRY
    case 1: return static_cast<uint32_t>(rng() % 0x1000u);  // anywhere, byte bits too
    case 2: return kW1cAddr[rng() % kW1cNum];
    default: return mapped[rng() % mapped.size()] | static_cast<uint32_t>(rng() % 4);
  }
}

uint32_t Bench::pick_data(uint32_t addr) {
  uint32_t word = addr & ~3u;
  uint32_t data = random_bits(32);
  if (word == PMR_TBL_SEL) return static_cast<uint32_t>(rng() % 16);
  if (word == PMR_STICKY && chance(2)) return PMR_STK_ALL;
  if (word == PMR_TRK_CFG && chance(4)) return data & ~PMR_TRK_READS_MASK;
  if (word == PMR_RETRY_CFG && chance(4)) return data & ~PMR_RETRY_READS_MASK;
  if (word == PMR_CAL_CFG && chance(2)) return (data & ~0xFu) | static_cast<uint32_t>(rng() % 16);
  return data;
}

int Bench::run() {
  controller_reset();
  resets = 0;

  // every read-write register at its reset value
  for (const RwSpec &spec : specs) {
    Events none;
    top_->psel = 1;
    top_->penable = 0;
    top_->pwrite = 0;
    top_->paddr = spec.addr;
    top_->eval();
    edge(false, 0, 0, none);
    top_->penable = 1;
    top_->eval();
    if (!top_->pready || top_->pslverr || top_->prdata != spec.reset)
      report.error("register 0x%03x reads 0x%08x after reset, expected 0x%08x", spec.addr,
                   top_->prdata, spec.reset);
    edge(false, 0, 0, none);
    top_->psel = 0;
    top_->penable = 0;
  }

  // RANDOM TRAFFIC
  enum Phase { kIdle, kSetup, kAccess } phase = kIdle;
  uint32_t addr = 0, data = 0, want = 0;
  bool write = false, want_ok = true, table_read = false;
  int gap = 0, ack_delay = 0, access_cycles = 0;
  uint32_t entry = 0, perr = 0;

  while (report.now < kCycles && report.errors < kMaxPrinted) {
    if (phase == kIdle && gap == 0 && chance(kResetEvery)) controller_reset();
    if (chance(kBusyToggleOdds)) busy = !busy;
    top_->sv_busy = busy ? 1 : 0;
    st.busy_bit = busy ? 1u : 0u;
    if (chance(kInputChangeOdds)) randomize_status();

    bool write_done = false;
    int race_reg = -1;
    uint32_t race_bits = 0;
    top_->dbg_ack = 0;

    if (phase == kIdle) {
      top_->psel = 0;
      top_->penable = 0;
      if (gap > 0) {
        gap--;
      } else {
        phase = kSetup;
      }
    }
    if (phase == kSetup) {
      addr = pick_address();
      write = chance(2);
      data = write ? pick_data(addr) : 0;
      uint32_t word = addr & ~3u;
      table_read = !write && word >= 0x800u && word < 0xA00u;
      uint32_t sel = model.rw.at(PMR_TBL_SEL);
      if (word >= 0x800u && word < 0xA00u) {
        want_ok = write || sel < static_cast<uint32_t>(kPi);
        table_read = table_read && want_ok;
        want = 0;
      } else {
        want_ok = model.read(word, st, &want);
      }
      if (write) want = 0;
      if (write && Model::boot_held(word) && busy) held_writes++;
      ack_delay = static_cast<int>(rng() % (kMaxAckDelay + 1));
      access_cycles = 0;
      top_->psel = 1;
      top_->penable = 0;
      top_->pwrite = write ? 1 : 0;
      top_->paddr = addr;
      top_->pwdata = data;
    } else if (phase == kAccess) {
      top_->penable = 1;
      access_cycles++;
      uint32_t word = addr & ~3u;
      if (write)
        for (int reg = 0; reg < kW1cNum; reg++)
          if (word == kW1cAddr[reg] && chance(2)) {
            race_reg = reg;
            race_bits = data & kW1cMask[reg];
          }
    }

    Events ev = random_events(race_reg, race_bits);
    drive_events(ev);

    // table answer
    if (phase == kAccess && table_read && top_->dbg_req) {
      if (ack_delay == 0) {
        entry = random_bits(16);
        perr = random_bits(1);
        top_->dbg_ack = 1;
        top_->dbg_entry = entry;
        top_->dbg_perr = perr;
        want = (entry & 0x7Fu) | ((entry >> 7) & 0xFFu) << 8 | ((entry >> 15) & 1u) << 16 |
               perr << 17;
        ack_delay = -1;
      } else if (ack_delay > 0) {
        ack_delay--;
      }
    }

    top_->eval();
    check_outputs();

    if (phase == kAccess) {
      if (top_->pready) {
        if (!table_read && access_cycles != 1)
          report.error("access to 0x%03x took %d access cycles", addr, access_cycles);
        if ((top_->pslverr != 0) != !want_ok)
          report.error("access to 0x%03x: pslverr %u", addr, top_->pslverr);
        if (!write && top_->prdata != want)
          report.error("read of 0x%03x gave 0x%08x, expected 0x%08x", addr, top_->prdata, want);
        if (!write) reads_checked++;
        if (!want_ok) slave_errors++;
        if (table_read) table_reads++;
        if (table_read && ack_delay != -1) report.error("table read completed without an ack");
        write_done = write;
        phase = kIdle;
        gap = static_cast<int>(rng() % 4);
      } else if (!table_read) {
        report.error("access to 0x%03x without pready in its first access cycle", addr);
        phase = kIdle;
      } else if (access_cycles > kMaxAckDelay + 4) {
        report.error("table read of 0x%03x never completed", addr);
        phase = kIdle;
      }
    } else if (phase == kSetup) {
      if (top_->pready) report.error("pready in a setup cycle");
      phase = kAccess;
    }

    edge(write_done, addr & ~3u, data, ev);
  }

  std::printf("  %d reads checked, %d table reads, %d slave errors, %d races, %d held writes, "
              "%d irq cycles, %d irq falls, %d resets\n",
              reads_checked, table_reads, slave_errors, races, held_writes, irq_cycles, irq_falls,
              resets);
  if (races < kMinRaces) report.error("only %d clearing writes met their event", races);
  if (held_writes < kMinHeldWrites) report.error("only %d writes during a boot", held_writes);
  if (table_reads < kMinTableReads) report.error("only %d table reads", table_reads);
  if (slave_errors < kMinErrors) report.error("only %d slave errors", slave_errors);
  if (irq_falls < kMinIrqFalls) report.error("irq fell only %d times", irq_falls);
  unsigned failures = context_->errorCount();
  if (failures != 0) std::printf("  ERROR %u bound assertion failures\n", failures);
  return report.errors + static_cast<int>(failures);
}

}  // namespace

int main(int argc, char **argv) {
  uint64_t base_seed = 1;
  for (int arg = 1; arg < argc; arg++) {
    std::string text = argv[arg];
    if (text.rfind("--seed=", 0) == 0) base_seed = std::strtoull(text.c_str() + 7, nullptr, 0);
  }
  int passed = 0;
  int failed = 0;
  const int kRuns = 3;
  for (int run = 0; run < kRuns; run++) {
    uint64_t seed = base_seed * 1000 + static_cast<uint64_t>(run) + 1;
    std::printf("regs_random (seed %llu)\n", static_cast<unsigned long long>(seed));
    Bench bench(seed);
    int errors = bench.run();
    std::printf("%s regs_random\n", errors == 0 ? "PASS" : "FAIL");
    if (errors == 0) {
      passed++;
    } else {
      failed++;
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
