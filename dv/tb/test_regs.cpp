#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "../../sw/pmr_regs.h"
#include "../models/ctrl_model.h"
#include "../models/dram_model.h"
#include "Vpmr_top.h"
#include "cal_env.h"
#include "mission_env.h"
#include "pmr_fields.h"
#include "track_ref.h"

namespace {

// SETTINGS
const double kToneMhz = 77.3;
const unsigned kSampleLog2 = 6;
const unsigned kQmaxLong = 16;
const uint32_t kBootBits = 0x01FFu;     // STICKY bits of the boot path
const uint32_t kMissionBits = 0xFE00u;  // STICKY bits of tracking and recovery
const uint32_t kAllEnables =
    PMR_CTRL_WL_EN | PMR_CTRL_RDEYE_EN | PMR_CTRL_WREYE_EN;
const uint64_t kQuickBoot = 100000;
const uint64_t kTrainBoot = 1500000;
const uint64_t kCalBoot = 700000;
const uint32_t kStateRecheck = 10;  // STATUS.STATE of RECHECK
const uint32_t kNoRetries = 0x00048900;  // RETRY_CFG at reset with RETRY_MAX 0

// REGISTER MAP OF THE INTERFACE NOTE
enum Access { kRo, kRw, kW1c };

struct RegSpec {
  std::string name;
  uint32_t addr;
  Access access;
  uint32_t mask;          // bits that exist
  uint32_t reset;         // after por_n
  uint32_t mission_bits;  // bits added with tracking and recovery
  uint32_t open_bits;     // bits whose reset value the note leaves open
};

std::vector<RegSpec> register_map() {
  const uint32_t all = 0xFFFFFFFFu;
  std::vector<RegSpec> map = {
      {"ID", PMR_ID, kRo, all, 0x504D5201u, 0, 0},
      {"CTRL", PMR_CTRL, kRw, 0x700, 0x700, 0, 0},
      {"STATUS", PMR_STATUS, kRo, 0x0F1F, 0, 0, 0},
      {"STICKY", PMR_STICKY, kW1c, 0xFFFF, 0, kMissionBits, 0},
      {"IRQ_EN", PMR_IRQ_EN, kRw, 0xFFFF, 0, kMissionBits, 0},
      {"SETTLE", PMR_SETTLE, kRw, 0xFF, 2, 0, 0},
      {"CAL_CFG", PMR_CAL_CFG, kRw, 0x7F0F, 0x400E, 0, 0},
      {"BAND_MIN", PMR_BAND_MIN, kRw, 0x1FFFF, 62415, 0, 0},
      {"BAND_MAX", PMR_BAND_MAX, kRw, 0x1FFFF, 74898, 0, 0},
      {"RATIO_QMAX", PMR_RATIO_QMAX, kRw, 0x01FF01FF, 0x00080100, 0, 0},
      {"RATIO_LIMIT", PMR_RATIO_LIMIT, kRw, 0xFFFF, 655, 0, 0},
      {"LOST_LIMIT", PMR_LOST_LIMIT, kRw, 0xFFFF, 64, 0, 0},
      {"TONE_SHORT", PMR_TONE_SHORT, kRo, 0x1FFFF, 0, 0, 0},
      {"TONE_LONG", PMR_TONE_LONG, kRo, 0xFFFFFF, 0, 0, 0},
      {"TABLE_VALID", PMR_TABLE_VALID, kRo, 0x1FFF, 0, 0, 0},
      {"FAIL_MONO", PMR_FAIL_MONO, kRo, 0x1FFF, 0, 0, 0},
      {"FAIL_GAP", PMR_FAIL_GAP, kRo, 0x1FFF, 0, 0, 0},
      {"FAIL_SPAN", PMR_FAIL_SPAN, kRo, 0x1FFF, 0, 0, 0},
      {"START_CODE0", PMR_START_CODE(0), kRw, 0x7F7F7F7F, 0, 0, 0},
      {"START_CODE1", PMR_START_CODE(4), kRw, 0x7F7F7F7F, 0, 0, 0},
      {"START_CODE2", PMR_START_CODE(8), kRw, 0x7F7F7F7F, 0, 0, 0},
      {"START_CODE3", PMR_START_CODE(12), kRw, 0x7F, 0, 0, 0},
      {"TBL_SEL", PMR_TBL_SEL, kRw, 0xF, 0, 0, 0},
      {"PARITY_PI", PMR_PARITY_PI, kW1c, 0x1FFF, 0, 0, 0},
      {"TRN_CFG", PMR_TRN_CFG, kRw, 0x000F0F0F, 0x00040405, 0, 0},
      {"TRN_LAT", PMR_TRN_LAT, kRw, 0x00FFFFFF, 0x00082004, 0, 0},
      {"SWEEP", PMR_SWEEP, kRw, 0xFF7F, 0x8000, 0, 0},
      {"TRK_CFG", PMR_TRK_CFG, kRw, 0xFFFFFFF3, 0x1420F412, all, 0},
      {"TRK_INTERVAL", PMR_TRK_INTERVAL, kRw, 0xFFFF, 1000, all, 0},
      {"TRK_STATUS", PMR_TRK_STATUS, kRo, all, 0, all, 0},
      {"RETRY_CFG", PMR_RETRY_CFG, kRw, 0x000FFF03, 0x00048903, all, 0},
      {"WDOG_STATUS", PMR_WDOG_STATUS, kW1c, 0x7F, 0, all, 0},
      {"LANE_FAIL", PMR_LANE_FAIL, kW1c, all, 0, 0, 0},
      {"LANE_STATE", PMR_LANE_STATE, kRo, 0xFFFF, 0, all, 0},
      {"LANE_FALLBACK", PMR_LANE_FALLBACK, kW1c, 0xF, 0, all, 0},
      {"PI_FALLBACK", PMR_PI_FALLBACK, kW1c, 0x1FFF, 0, all, 0},
      {"RECOV_STATUS", PMR_RECOV_STATUS, kRo, 0x00FF0337, 0, all, 0},
  };
  const uint32_t budgets[7] = {0xFFFFFF, 0x040000, 0x100000, 0x100000,
                               0x001000, 0x000400, 0x004200};
  for (int n = 0; n < 7; n++)
    map.push_back({"WDOG" + std::to_string(n), PMR_WDOG(n), kRw, 0xFFFFFF,
                   budgets[n], all, 0});
  for (int l = 0; l < 4; l++) {
    map.push_back({"LANE_RD" + std::to_string(l), PMR_LANE_RD(l), kRo,
                   0x7F7F7F7F, 0, 0, 0});
    map.push_back({"LANE_WR" + std::to_string(l), PMR_LANE_WR(l), kRo,
                   0x077F7F7F, 0, 0, 0});
    map.push_back({"TRK_EDGE" + std::to_string(l), PMR_TRK_EDGE(l), kRo, all,
                   0, all, 0});
  }
  // after por_n every code is 0, index 0 of an invalid table
  for (int pi = 0; pi < 13; pi++) {
    map.push_back({"CODE" + std::to_string(pi), PMR_CODE(pi), kRo, 0x03FF7F7F,
                   0, 0, PMR_CODE_SETTLED});
    map.push_back({"WORK" + std::to_string(pi), PMR_WORK(pi), kRo, 0x7F7F, 0,
                   0, 0});
  }
  return map;
}

const uint32_t kEntryMask = 0x0003FF7Fu;

bool mapped(uint32_t addr) {
  uint32_t word = addr & 0xFFCu;
  if (word >= 0x800 && word <= 0x9FC) return true;
  for (const RegSpec &reg : register_map())
    if (reg.addr == word) return true;
  return false;
}

// Bits of a register that one group of tests checks. The boot group covers
// the registers that the boot path uses, the mission group the fields added
// for drift tracking and recovery.
uint32_t group_bits(const RegSpec &reg, bool mission) {
  return reg.mask & (mission ? reg.mission_bits : ~reg.mission_bits);
}

bool in_group(const RegSpec &reg, bool mission) {
  return group_bits(reg, mission) != 0;
}

// unlisted bits belong to the group that owns the whole register
bool owns_register(const RegSpec &reg, bool mission) {
  bool mission_only = (reg.mission_bits & reg.mask) == reg.mask;
  return mission == mission_only;
}

// APB AND IRQ OBSERVER
// Samples the bus and irq before every rising clk edge, so that a value can
// be tied to the edge that takes it.
struct ApbWatch : public Agent {
  bool access = false;  // an access phase ends at this edge
  bool ready = false;
  bool pready_level = false;
  bool error = false;
  uint32_t data = 0;
  bool irq_at_setup = false;
  bool irq_at_access = false;
  bool irq_seen = false;
  uint64_t irq_first = 0;  // first edge after which irq was high

  void clk_before_edge(Bench &bench) override {
    Vpmr_top *top = bench.top;
    access = top->psel && top->penable;
    ready = access && top->pready;
    pready_level = top->pready;
    error = top->pslverr;
    data = top->prdata;
    if (top->psel && !top->penable) irq_at_setup = top->irq;
    if (ready) irq_at_access = top->irq;
  }
  // The interface note leaves open whether a read returns its register as
  // it stood at the end of the setup phase or of the access phase, so irq
  // may match either.
  bool irq_matches(bool expect) const {
    return irq_at_setup == expect || irq_at_access == expect;
  }
  void clk_after_edge(Bench &bench) override {
    if (bench.top->irq && !irq_seen) {
      irq_seen = true;
      irq_first = bench.clk_cycles;
    }
  }
  void rearm() { irq_seen = false; }
};

// STROBES OF INTERPOLATOR 0 AND WINDOWS
// Edges at which the block raises or drops maint_req, edges at which it
// first sees maint_ack low after a window, and per window the edges at
// which it sees maint_req and maint_ack both high.
struct EdgeLog : public Agent {
  std::vector<uint64_t> strobes;
  std::vector<uint64_t> requests;
  std::vector<uint64_t> ends;       // falls of maint_req after a grant
  std::vector<uint64_t> ack_lows;   // maint_ack low again after a window
  std::vector<unsigned> both_high;  // per window
  std::vector<uint64_t> falls;      // every fall of maint_req
  std::vector<uint64_t> init_falls;
  bool request_at_init_fall = false;
  bool granted_at_init_fall = false;
  bool record_changes = false;
  std::vector<std::pair<uint64_t, int>> changes;  // edge and interpolator
  unsigned last_codes[13] = {};
  bool last_strobe = false;
  bool last_request = false;
  bool last_init = false;
  bool granted = false;
  bool ack_was_high = false;

  void clk_before_edge(Bench &bench) override {
    Vpmr_top *top = bench.top;
    bool ack = top->maint_ack;
    if (top->maint_req && ack) {
      if (!granted) both_high.push_back(0);
      granted = true;
      both_high.back()++;
    }
    if (ack_was_high && !ack) ack_lows.push_back(bench.clk_cycles + 1);
    ack_was_high = ack;
  }
  void clk_after_edge(Bench &bench) override {
    bool strobe = bench.top->pi_update & 1u;
    bool request = bench.top->maint_req;
    if (strobe && !last_strobe) strobes.push_back(bench.clk_cycles);
    for (int pi = 0; pi < 13; pi++) {
      unsigned code = pi_code_field(bench.top->pi_code, pi);
      if (record_changes && code != last_codes[pi])
        changes.push_back({bench.clk_cycles, pi});
      last_codes[pi] = code;
    }
    bool init = bench.top->init_done;
    if (!init && last_init) {
      init_falls.push_back(bench.clk_cycles);
      request_at_init_fall = last_request;
      granted_at_init_fall = granted;
    }
    if (request && !last_request) requests.push_back(bench.clk_cycles);
    if (!request && last_request) falls.push_back(bench.clk_cycles);
    if (!request && last_request && granted) {
      ends.push_back(bench.clk_cycles);
      granted = false;
    }
    last_strobe = strobe;
    last_request = request;
    last_init = init;
  }
};

// BENCH WITH EVERY MODEL
class RegEnv {
 public:
  RegEnv(uint64_t seed, double tone_mhz)
      : cal(bench_config(seed, tone_mhz), seed * 3 + 1, false),
        bench(cal.bench),
        dram(cal.bench, cal.bank, seed * 5 + 2),
        ctrl(cal.bench, dram, CtrlConfig(), seed * 7 + 3) {
    bench.add_agent(&dram);
    bench.add_agent(&ctrl);
    bench.add_agent(&watch);
    bench.add_agent(&log);
    dram.randomize(16, 40, 16, 40);
    cal.ref.sample_log2 = kSampleLog2;
    cal.ref.qmax = kQmaxLong;
  }

  CalEnv cal;
  Bench &bench;
  DramModel dram;
  CtrlModel ctrl;
  ApbWatch watch;
  EdgeLog log;

  void reset_all();
  void hold_tone_reset();
  void boot(uint32_t enables);
  bool wait_done(uint64_t max_cycles);
  uint32_t sticky() { return bench.apb_read(PMR_STICKY); }

 private:
  static BenchConfig bench_config(uint64_t seed, double tone_mhz) {
    BenchConfig config;
    config.seed = seed;
    config.tone_mhz = tone_mhz;
    return config;
  }
};

void RegEnv::reset_all() { bench.power_on_tone_first(); }

// every boot then goes straight from TONE to START
void RegEnv::hold_tone_reset() {
  bench.set_tone_rst_n(false);
  bench.run_clk(8);
}

// BOOT_DONE is cleared first, because a boot without calibration can end
// before the first STATUS poll sees BUSY.
void RegEnv::boot(uint32_t enables) {
  ctrl.clear_log();
  cal.probe.clear();
  bench.apb_write(PMR_STICKY, PMR_STK_BOOT_DONE);
  bench.apb_write(PMR_CTRL, enables | PMR_CTRL_BOOT);
}

bool RegEnv::wait_done(uint64_t max_cycles) {
  uint64_t limit = bench.clk_cycles + max_cycles;
  bool running = false;
  while (bench.clk_cycles < limit) {
    uint32_t status = bench.apb_read(PMR_STATUS);
    if (status & PMR_STATUS_BUSY) running = true;
    if (PMR_STATUS_STATE(status) == PMR_BOOT_DONE &&
        (running || (sticky() & PMR_STK_BOOT_DONE)))
      return true;
    bench.run_clk(64);
  }
  bench.error("boot did not reach DONE in %llu cycles",
              static_cast<unsigned long long>(max_cycles));
  return false;
}

// mission after a boot without training, with windows every 300 cycles
void start_mission(RegEnv &env) {
  env.reset_all();
  env.hold_tone_reset();
  env.bench.apb_write(PMR_TRK_INTERVAL, 300);
  env.boot(kAllEnables);
  env.wait_done(kTrainBoot);
}

// COMMON SETUP
// Every test starts from a power-on of all three domains with its own
// watchdog. The boot tests add the calibration settings, most of them
// without retries, and the mission tests boot without training first.
enum class Setup { kPowerOn, kConfigured, kNoRetries, kMission };

void start(RegEnv &env, uint64_t watchdog_cycles, Setup setup) {
  pmr_set_watchdog(watchdog_cycles);
  if (setup == Setup::kMission) {
    start_mission(env);
    return;
  }
  env.reset_all();
  if (setup == Setup::kPowerOn) return;
  env.cal.configure();
  if (setup == Setup::kNoRetries) env.bench.apb_write(PMR_RETRY_CFG, kNoRetries);
}

void checked_write(Bench &bench, uint32_t addr, uint32_t value,
                   const std::string &name) {
  bool slverr = false;
  bench.apb_write(addr, value, &slverr);
  if (slverr) bench.error("%s: pslverr on a write", name.c_str());
  if (bench.apb_cycles != 1)
    bench.error("%s: write took %u access cycles", name.c_str(),
                bench.apb_cycles);
}

uint32_t checked_read(Bench &bench, uint32_t addr, const std::string &name) {
  bool slverr = false;
  uint32_t value = bench.apb_read(addr, &slverr);
  if (slverr) bench.error("%s: pslverr on a read", name.c_str());
  if (bench.apb_cycles != 1)
    bench.error("%s: read took %u access cycles", name.c_str(),
                bench.apb_cycles);
  return value;
}

// RESET VALUES
void check_reset_values(RegEnv &env, bool mission, const char *after,
                        bool codes) {
  Bench &bench = env.bench;
  for (const RegSpec &reg : register_map()) {
    if (!in_group(reg, mission)) continue;
    bool code_reg = reg.name.compare(0, 4, "CODE") == 0 ||
                    reg.name.compare(0, 4, "WORK") == 0;
    if (code_reg && !codes) continue;
    uint32_t value = checked_read(bench, reg.addr, reg.name);
    uint32_t bits = group_bits(reg, mission) & ~reg.open_bits;
    if ((value & bits) != (reg.reset & bits))
      bench.error("after %s: %s reads 0x%08x, reset value 0x%08x (bits "
                  "0x%08x)",
                  after, reg.name.c_str(), value, reg.reset, bits);
    if (owns_register(reg, mission) && (value & ~reg.mask))
      bench.error("after %s: %s sets unlisted bits, 0x%08x", after,
                  reg.name.c_str(), value);
  }
  if (mission) {
    if (env.bench.top->maint_req) bench.error("after %s: maint_req high", after);
    return;
  }
  Vpmr_top *top = bench.top;
  if (top->init_done) bench.error("after %s: init_done high", after);
  if (top->irq) bench.error("after %s: irq high", after);
  if (top->trn_req) bench.error("after %s: trn_req high", after);
}

// Non-reset values in every read-write field of the group.
void write_other_values(RegEnv &env, bool mission) {
  std::mt19937_64 rng(99);
  for (const RegSpec &reg : register_map()) {
    if (reg.access != kRw || !in_group(reg, mission)) continue;
    uint32_t bits = group_bits(reg, mission);
    uint32_t value = (reg.reset ^ static_cast<uint32_t>(rng())) & bits;
    if (value == (reg.reset & bits)) value = ~reg.reset & bits;
    if (reg.addr == PMR_CTRL) value &= ~(PMR_CTRL_BOOT | PMR_CTRL_RETRAIN);
    // a short lost limit would flag the running tone
    if (reg.addr == PMR_LOST_LIMIT) value |= 0x100;
    checked_write(env.bench, reg.addr, value, reg.name);
  }
}

int reset_test(const TestArgs &args, bool mission) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  start(env, 200000, Setup::kPowerOn);
  check_reset_values(env, mission, "power-on", true);
  Vpmr_top *top = bench.top;
  for (int pi = 0; pi < 13; pi++)
    if (pi_code_field(top->pi_code, pi) != 0)
      bench.error("pi %d: code not 0 after power-on", pi);

  // rst_n alone
  write_other_values(env, mission);
  bench.run_clk(3);
  bench.set_rst_n(false);
  bench.run_clk(5);
  bench.set_rst_n(true);
  bench.run_clk(8);
  check_reset_values(env, mission, "rst_n", false);

  // por_n alone
  write_other_values(env, mission);
  bench.run_clk(3);
  bench.set_por_n(false);
  bench.run_clk(5);
  bench.set_por_n(true);
  bench.run_clk(8);
  // The tone domain leaves por_n with the controller, so a lost tone may
  // show for a few cycles after it.
  uint32_t lost = bench.apb_read(PMR_STICKY) & PMR_STK_TONE_LOST;
  if (lost) {
    bench.info("STICKY.TONE_LOST set after por_n, cleared for the check");
    bench.apb_write(PMR_STICKY, PMR_STK_TONE_LOST);
  }
  check_reset_values(env, mission, "por_n", true);

  // tone_rst_n alone keeps every controller register
  write_other_values(env, mission);
  std::vector<uint32_t> before;
  std::vector<RegSpec> map = register_map();
  for (const RegSpec &reg : map) before.push_back(bench.apb_read(reg.addr));
  bench.set_tone_rst_n(false);
  bench.run_clk(5);
  bench.set_tone_rst_n(true);
  bench.run_clk(40);
  for (size_t i = 0; i < map.size(); i++) {
    const RegSpec &reg = map[i];
    if (reg.access != kRw || !in_group(reg, mission)) continue;
    uint32_t bits = group_bits(reg, mission);
    uint32_t value = bench.apb_read(reg.addr);
    if ((value & bits) != (before[i] & bits))
      bench.error("tone_rst_n: %s 0x%08x, was 0x%08x", reg.name.c_str(), value,
                  before[i]);
  }
  if (!mission && !(bench.apb_read(PMR_STICKY) & PMR_STK_TONE_LOST))
    bench.error("tone_rst_n: STICKY.TONE_LOST clear");
  return static_cast<int>(bench.errors());
}

// MASKS
// Every read-write field takes all ones, all zeros and random values, and
// no write disturbs another register.
void check_rw_masks(RegEnv &env, bool mission, std::mt19937_64 &rng) {
  Bench &bench = env.bench;
  std::vector<RegSpec> map = register_map();
  std::vector<uint32_t> model(map.size(), 0);
  for (size_t i = 0; i < map.size(); i++) model[i] = map[i].reset;

  auto check_all = [&](const char *when) {
    for (size_t i = 0; i < map.size(); i++) {
      const RegSpec &reg = map[i];
      if (reg.access != kRw || !in_group(reg, mission)) continue;
      uint32_t bits = group_bits(reg, mission);
      uint32_t value = bench.apb_read(reg.addr);
      if ((value & bits) != (model[i] & bits))
        bench.error("%s: %s 0x%08x, last written 0x%08x", when,
                    reg.name.c_str(), value, model[i]);
    }
  };

  for (size_t i = 0; i < map.size(); i++) {
    const RegSpec &reg = map[i];
    if (reg.access != kRw || !in_group(reg, mission)) continue;
    uint32_t bits = group_bits(reg, mission);
    std::vector<uint32_t> values = {0xFFFFFFFFu, 0u, 0xAAAAAAAAu, 0x55555555u};
    for (int k = 0; k < 8; k++) values.push_back(static_cast<uint32_t>(rng()));
    for (uint32_t value : values) {
      if (reg.addr == PMR_CTRL) value &= ~(PMR_CTRL_BOOT | PMR_CTRL_RETRAIN);
      if (reg.addr == PMR_LOST_LIMIT) value |= 0x100;
      checked_write(bench, reg.addr, value, reg.name);
      model[i] = value & reg.mask;
      uint32_t read = checked_read(bench, reg.addr, reg.name);
      if ((read & bits) != (value & bits))
        bench.error("%s: wrote 0x%08x, reads 0x%08x (field bits 0x%08x)",
                    reg.name.c_str(), value, read, bits);
      if (owns_register(reg, mission) && (read & ~reg.mask))
        bench.error("%s: unlisted bits read back, 0x%08x", reg.name.c_str(),
                    read);
      // bits 1:0 of paddr are ignored
      uint32_t offset = 1 + static_cast<uint32_t>(rng() % 3);
      uint32_t aliased = bench.apb_read(reg.addr | offset);
      if (aliased != read)
        bench.error("%s: byte address 0x%03x reads 0x%08x, word 0x%08x",
                    reg.name.c_str(), reg.addr | offset, aliased, read);
    }
    check_all(reg.name.c_str());
  }

  // back to reset values
  for (size_t i = 0; i < map.size(); i++) {
    const RegSpec &reg = map[i];
    if (reg.access != kRw || !in_group(reg, mission)) continue;
    bench.apb_write(reg.addr, reg.reset);
    model[i] = reg.reset;
  }
  check_all("reset values restored");
}

// Read-only registers keep their value and raise no error on a write.
void check_ro_writes(RegEnv &env, bool mission, std::mt19937_64 &rng,
                     const char *when) {
  Bench &bench = env.bench;
  std::vector<RegSpec> map = register_map();
  std::vector<uint32_t> rw_before;
  for (const RegSpec &reg : map)
    rw_before.push_back(reg.access == kRw ? bench.apb_read(reg.addr) : 0);

  for (const RegSpec &reg : map) {
    if (reg.access != kRo || !in_group(reg, mission)) continue;
    uint32_t bits = group_bits(reg, mission);
    uint32_t value = checked_read(bench, reg.addr, reg.name);
    if (owns_register(reg, mission) && (value & ~reg.mask))
      bench.error("%s: %s sets unlisted bits, 0x%08x", when, reg.name.c_str(),
                  value);
    uint32_t writes[3] = {0xFFFFFFFFu, 0u, static_cast<uint32_t>(rng())};
    for (uint32_t data : writes) {
      checked_write(bench, reg.addr, data, reg.name);
      uint32_t after = bench.apb_read(reg.addr);
      if ((after & bits) != (value & bits))
        bench.error("%s: %s changed from 0x%08x to 0x%08x by a write of "
                    "0x%08x",
                    when, reg.name.c_str(), value, after, data);
    }
  }
  for (size_t i = 0; i < map.size(); i++) {
    if (map[i].access != kRw) continue;
    uint32_t value = bench.apb_read(map[i].addr);
    if (value != rw_before[i])
      bench.error("%s: %s changed from 0x%08x to 0x%08x by writes to "
                  "read-only registers",
                  when, map[i].name.c_str(), rw_before[i], value);
  }
}

// W1C registers: zeros change nothing, ones clear exactly their bits.
void check_w1c(RegEnv &env, bool mission, const char *when) {
  Bench &bench = env.bench;
  for (const RegSpec &reg : register_map()) {
    if (reg.access != kW1c || !in_group(reg, mission)) continue;
    uint32_t bits = group_bits(reg, mission);
    uint32_t value = checked_read(bench, reg.addr, reg.name) & bits;
    bench.info("%s: %s holds 0x%08x", when, reg.name.c_str(), value);
    checked_write(bench, reg.addr, 0, reg.name);
    checked_write(bench, reg.addr, ~value & bits, reg.name);
    uint32_t after = bench.apb_read(reg.addr) & bits;
    if (after != value)
      bench.error("%s: %s 0x%08x after writing zeros over its set bits, was "
                  "0x%08x",
                  when, reg.name.c_str(), after, value);
    uint32_t lowest = value & (~value + 1);
    if (lowest) {
      checked_write(bench, reg.addr, lowest, reg.name);
      after = bench.apb_read(reg.addr) & bits;
      if (after != (value & ~lowest))
        bench.error("%s: %s 0x%08x after clearing 0x%08x from 0x%08x", when,
                    reg.name.c_str(), after, lowest, value);
    }
    checked_write(bench, reg.addr, 0xFFFFFFFFu, reg.name);
    after = bench.apb_read(reg.addr);
    if (after & bits)
      bench.error("%s: %s 0x%08x after writing all ones", when,
                  reg.name.c_str(), after);
  }
}

// Debug reads of every entry: no unlisted bits, the parity error bit is the
// even-parity check of the stored bit, and writes change nothing.
void check_entries(RegEnv &env, std::mt19937_64 &rng, const char *when) {
  Bench &bench = env.bench;
  for (uint32_t sel = 0; sel < 16; sel++) {
    bench.apb_write(PMR_TBL_SEL, sel);
    for (int k = 0; k < 128; k++) {
      bool slverr = false;
      uint32_t entry = bench.apb_read(PMR_TBL_ENTRY(k), &slverr);
      if (sel > 12) {
        if (!slverr)
          bench.error("%s: TBL_ENTRY%d with TBL_SEL %u without pslverr", when,
                      k, sel);
        if (k > 2) break;
        continue;
      }
      if (slverr) bench.error("%s: TBL_ENTRY%d pslverr", when, k);
      if (entry & ~kEntryMask)
        bench.error("%s: pi %u entry %d sets unlisted bits, 0x%08x", when, sel,
                    k, entry);
      int code = PMR_TBL_CODE(entry);
      int residue = PMR_TBL_RESIDUE(entry);
      bool stored = entry & PMR_TBL_PARITY_BIT;
      bool flagged = entry & PMR_TBL_PARITY_ERR;
      bool wrong = stored != (calref::entry_parity(code, residue) != 0);
      if (flagged != wrong)
        bench.error("%s: pi %u entry %d 0x%08x, parity error bit %d", when, sel,
                    k, entry, flagged);
    }
  }
  // writes to entries are ignored
  bench.apb_write(PMR_TBL_SEL, 0);
  for (int trial = 0; trial < 8; trial++) {
    int k = static_cast<int>(rng() % 128);
    uint32_t entry = bench.apb_read(PMR_TBL_ENTRY(k));
    checked_write(bench, PMR_TBL_ENTRY(k), static_cast<uint32_t>(rng()),
                  "TBL_ENTRY");
    uint32_t after = bench.apb_read(PMR_TBL_ENTRY(k));
    if (after != entry)
      bench.error("%s: entry %d 0x%08x changed to 0x%08x by a write", when, k,
                  entry, after);
  }
}

int mask_test(const TestArgs &args, bool mission) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  std::mt19937_64 rng(args.seed);
  start(env, 4000000, Setup::kPowerOn);

  check_rw_masks(env, mission, rng);
  check_ro_writes(env, mission, rng, "idle");

  // a boot fills the result registers, and a stuck sampler bit LANE_FAIL
  int lane = static_cast<int>(rng() % 4);
  env.dram.lane[lane].dq_stuck_bit = 1 + static_cast<int>(rng() % 7);
  env.dram.lane[lane].dq_stuck_value = 1;
  env.cal.configure();
  env.boot(kAllEnables);
  env.wait_done(kTrainBoot);
  check_ro_writes(env, mission, rng, "after a boot");
  if (!mission) {
    check_entries(env, rng, "after a boot");
    // LANE_FAIL has no path to irq
    uint32_t lane_fail = bench.apb_read(PMR_LANE_FAIL);
    bench.apb_write(PMR_STICKY, PMR_STK_ALL);
    bench.apb_write(PMR_IRQ_EN, kBootBits);
    if (lane_fail == 0) bench.error("LANE_FAIL clear after a stuck DQ bit");
    if (bench.top->irq)
      bench.error("irq high with STICKY cleared and LANE_FAIL 0x%08x",
                  lane_fail);
    bench.apb_write(PMR_IRQ_EN, 0);
  }
  check_w1c(env, mission, "after a boot");
  return static_cast<int>(bench.errors());
}

// UNMAPPED ADDRESSES
int unmapped_test(const TestArgs &args) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  std::mt19937_64 rng(args.seed);
  start(env, 3000000, Setup::kPowerOn);

  std::vector<RegSpec> map = register_map();
  // a short lost limit would flag the running tone
  for (const RegSpec &reg : map)
    if (reg.access == kRw && reg.addr != PMR_CTRL)
      bench.apb_write(reg.addr, (static_cast<uint32_t>(rng()) & reg.mask) |
                                    (reg.addr == PMR_LOST_LIMIT ? 0x100 : 0));
  auto snapshot = [&]() {
    std::vector<uint32_t> values;
    for (const RegSpec &reg : map)
      if (reg.addr != PMR_STATUS) values.push_back(bench.apb_read(reg.addr));
    return values;
  };
  std::vector<uint32_t> before = snapshot();

  unsigned words = 0;
  for (uint32_t word = 0; word < 0x1000; word += 4) {
    if (mapped(word)) continue;
    words++;
    uint32_t addr = word | static_cast<uint32_t>(rng() % 4);
    bool slverr = false;
    uint32_t value = bench.apb_read(addr, &slverr);
    if (!slverr || value != 0 || bench.apb_cycles != 1)
      bench.error("read of 0x%03x: 0x%08x, pslverr %d, %u access cycles", addr,
                  value, slverr, bench.apb_cycles);
    slverr = false;
    bench.apb_write(addr, static_cast<uint32_t>(rng()), &slverr);
    if (!slverr || bench.apb_cycles != 1)
      bench.error("write of 0x%03x: pslverr %d, %u access cycles", addr, slverr,
                  bench.apb_cycles);
    // the full compare every 16 words and at the edges of the ranges
    bool edge = mapped(word - 4) || mapped(word + 4);
    if (edge || words % 16 == 0) {
      std::vector<uint32_t> after = snapshot();
      if (after != before) {
        bench.error("a write of unmapped 0x%03x changed a register", addr);
        before = after;
      }
    }
  }
  bench.info("%u unmapped word addresses read and written", words);
  if (snapshot() != before) bench.error("registers changed at the end");
  return static_cast<int>(bench.errors());
}

// EVENTS THAT SET A STICKY BIT
struct EventCase {
  const char *name;
  uint32_t bit;
  uint32_t side_bits;  // other bits the scenario may raise
  uint64_t budget;     // clk cycles from the trigger to the event
  bool once;           // the event does not repeat, so a later clear holds
  double tone_mhz;
  std::function<void(RegEnv &)> prepare;
  std::function<void(RegEnv &)> trigger;
  uint32_t w1c_addr = PMR_STICKY;  // register cleared by the same-cycle test
  uint32_t w1c_bit = 0;            // its bit, 0 for the STICKY bit
  uint32_t target_bit() const { return w1c_bit ? w1c_bit : bit; }
};

// The same event seen in a detail register, which is set in the cycle of
// its STICKY bit.
EventCase in_detail(EventCase c, const char *name, uint32_t addr,
                    uint32_t bit) {
  c.name = name;
  c.w1c_addr = addr;
  c.w1c_bit = bit;
  return c;
}

EventCase boot_done_case() {
  EventCase c{"BOOT_DONE", PMR_STK_BOOT_DONE, PMR_STK_TONE_LOST, kQuickBoot,
              true, kToneMhz, nullptr, nullptr};
  c.prepare = [](RegEnv &env) {
    env.reset_all();
    env.hold_tone_reset();
  };
  c.trigger = [](RegEnv &env) { env.boot(0); };
  return c;
}

EventCase tone_band_case() {
  EventCase c{"TONE_BAND", PMR_STK_TONE_BAND,
              PMR_STK_TONE_RATIO | PMR_STK_BOOT_DONE, 2 * kQuickBoot, true,
              kToneMhz, nullptr, nullptr};
  c.prepare = [](RegEnv &env) {
    env.reset_all();
    env.bench.apb_write(PMR_BAND_MAX, 1000);
  };
  c.trigger = [](RegEnv &env) { env.boot(0); };
  return c;
}

// RATIO_LIMIT at its top rejects every tone at order 1
EventCase tone_ratio_case() {
  EventCase c{"TONE_RATIO", PMR_STK_TONE_RATIO, PMR_STK_BOOT_DONE,
              2 * kQuickBoot, true, kToneMhz, nullptr, nullptr};
  c.prepare = [](RegEnv &env) {
    env.reset_all();
    env.bench.apb_write(PMR_RATIO_LIMIT, 0xFFFF);
  };
  c.trigger = [](RegEnv &env) { env.boot(0); };
  return c;
}

EventCase tone_lost_case() {
  EventCase c{"TONE_LOST", PMR_STK_TONE_LOST, 0, 20000, false, kToneMhz,
              nullptr, nullptr};
  c.prepare = [](RegEnv &env) { env.reset_all(); };
  c.trigger = [](RegEnv &env) { env.cal.bank.set_tone_running(false); };
  return c;
}

// interpolator 0 steps back six steps at every quadrant
EventCase table_fail_case() {
  EventCase c{"TABLE_FAIL", PMR_STK_TABLE_FAIL,
              PMR_STK_BOOT_DONE | PMR_STK_TONE_RATIO, kCalBoot, true, 0.0,
              nullptr, nullptr};
  c.prepare = [](RegEnv &env) {
    env.reset_all();
    env.cal.bank.make_backstep(0, 0.5, 6.0);
    env.cal.configure();
  };
  c.trigger = [](RegEnv &env) { env.boot(0); };
  return c;
}

// a flipped code bit in the entry of a start index
EventCase parity_case() {
  EventCase c{"PARITY", PMR_STK_PARITY, PMR_STK_BOOT_DONE, kCalBoot, true, 0.0,
              nullptr, nullptr};
  c.prepare = [](RegEnv &env) {
    env.reset_all();
    env.cal.ref.sample_log2 = 10;
    std::mt19937_64 rng(env.bench.cfg.seed);
    random_models(env.cal.bank, 1.0, rng);
    env.cal.start_index[5] = 40;
    env.cal.configure();
  };
  c.trigger = [](RegEnv &env) {
    env.boot(0);
    int results = 13 * (40 + 24);
    if (!env.bench.run_until(
            [&]() { return env.cal.probe.result_count() >= results; },
            kCalBoot))
      env.bench.error("sweep did not pass code 64");
    if (!sram_flip(env.bench, 5 * 64 + 20, 0))
      env.bench.error("table SRAM model memory not found");
  };
  return c;
}

EventCase training_case(const char *name, uint32_t bit, uint32_t enables,
                        std::function<void(RegEnv &)> fault) {
  EventCase c{name, bit, PMR_STK_TONE_LOST | PMR_STK_BOOT_DONE, kTrainBoot,
              true, kToneMhz, nullptr, nullptr};
  c.prepare = [fault](RegEnv &env) {
    env.reset_all();
    env.hold_tone_reset();
    fault(env);
  };
  c.trigger = [enables](RegEnv &env) { env.boot(enables); };
  return c;
}

EventCase proto_case() {
  return training_case("PROTO", PMR_STK_PROTO, PMR_CTRL_WL_EN, [](RegEnv &env) {
    env.ctrl.faults.push_back({FAULT_DROP, ctrl::kWlPulse, 3, 0, 0});
  });
}

EventCase wl_fail_case() {
  return training_case("WL_FAIL", PMR_STK_WL_FAIL, PMR_CTRL_WL_EN,
                       [](RegEnv &env) { env.dram.lane[0].feedback_stuck = 0; });
}

EventCase eye_fail_case() {
  return training_case("EYE_FAIL", PMR_STK_EYE_FAIL, PMR_CTRL_RDEYE_EN,
                       [](RegEnv &env) { env.dram.lane[0].rd_width = 0; });
}

// the tone check watchdog with a budget of one cycle
EventCase wdog_case() {
  EventCase c{"WDOG", PMR_STK_WDOG, kBootBits, 2 * kQuickBoot, true, kToneMhz,
              nullptr, nullptr};
  c.prepare = [](RegEnv &env) {
    env.reset_all();
    env.cal.configure();
    env.bench.apb_write(PMR_WDOG(PMR_WDOG_TONE), 1);
  };
  c.trigger = [](RegEnv &env) { env.boot(0); };
  return c;
}

// one expiry only, because a retry of the tone check would expire again
EventCase wdog_once_case() {
  EventCase c = wdog_case();
  c.prepare = [](RegEnv &env) {
    env.reset_all();
    env.cal.configure();
    env.bench.apb_write(PMR_RETRY_CFG, kNoRetries);
    env.bench.apb_write(PMR_WDOG(PMR_WDOG_TONE), 1);
  };
  return c;
}

EventCase win_drop_case() {
  EventCase c{"WIN_DROP", PMR_STK_WIN_DROP, kBootBits, 20000, true, kToneMhz,
              nullptr, nullptr};
  c.prepare = [](RegEnv &env) {
    start_mission(env);
    // maint_ack falls six cycles into the first window of the mission
    DropPlan drop;
    drop.event = DROP_CYCLE;
    drop.delay = 6;
    env.ctrl.drops.push_back(drop);
  };
  c.trigger = [](RegEnv &env) {
    env.bench.apb_write(PMR_TRK_CFG, PMR_TRK_CFG_RESET | PMR_TRK_TRACK_EN);
  };
  return c;
}

// the read eye of lane 0 vanishes in mission, recovery off
EventCase lane_fault_case() {
  EventCase c{"LANE_FAULT", PMR_STK_LANE_FAULT, kBootBits, 40000, true,
              kToneMhz, nullptr, nullptr};
  c.prepare = [](RegEnv &env) {
    start_mission(env);
    env.bench.apb_write(PMR_TRK_CFG,
                        (PMR_TRK_CFG_RESET & ~PMR_TRK_RECOVER_EN) |
                            PMR_TRK_TRACK_EN);
    env.bench.run_clk(2000);
  };
  c.trigger = [](RegEnv &env) { env.dram.lane[0].rd_width = 0; };
  return c;
}

// stuck leveling feedback on lane 0 fails attempt 0, so a retry follows
EventCase retry_case() {
  EventCase c = training_case("RETRY", PMR_STK_RETRY, PMR_CTRL_WL_EN,
                              [](RegEnv &env) {
                                env.dram.lane[0].feedback_stuck = 0;
                              });
  c.side_bits = kBootBits;
  return c;
}

// the same without retries falls back at once
EventCase fallback_case() {
  EventCase c = training_case("FALLBACK", PMR_STK_FALLBACK, PMR_CTRL_WL_EN,
                              [](RegEnv &env) {
                                env.bench.apb_write(PMR_RETRY_CFG, kNoRetries);
                                env.dram.lane[0].feedback_stuck = 0;
                              });
  c.side_bits = kBootBits;
  return c;
}

// a BOOT write in DONE while the tone is lost
EventCase recal_refused_case() {
  EventCase c{"RECAL_REFUSED", PMR_STK_RECAL_REFUSED, kBootBits, 2000, true,
              kToneMhz, nullptr, nullptr};
  c.prepare = [](RegEnv &env) {
    env.reset_all();
    env.hold_tone_reset();
    env.boot(0);
    env.wait_done(kQuickBoot);
  };
  c.trigger = [](RegEnv &env) { env.boot(0); };
  return c;
}

// a retrain of lane 1 in mission, asked for by CTRL.RETRAIN
EventCase retrain_ok_case() {
  EventCase c{"RETRAIN_OK", PMR_STK_RETRAIN_OK, kBootBits, 400000, true,
              kToneMhz, nullptr, nullptr};
  c.prepare = [](RegEnv &env) {
    start_mission(env);
    env.bench.apb_write(PMR_TRK_CFG, PMR_TRK_CFG_RESET | PMR_TRK_TRACK_EN);
  };
  c.trigger = [](RegEnv &env) {
    env.bench.apb_write(PMR_CTRL,
                        PMR_CTRL_RETRAIN | PMR_CTRL_RETRAIN_LANES(1u << 1));
  };
  return c;
}

double case_tone(const EventCase &c, uint64_t seed) {
  if (c.tone_mhz > 0.0) return c.tone_mhz;
  calref::Config ref;
  ref.sample_log2 = c.bit == PMR_STK_PARITY ? 10 : static_cast<int>(kSampleLog2);
  ref.qmax = kQmaxLong;
  std::mt19937_64 rng(seed);
  return pick_tone(ref, 80.0, rng);
}

// SAME-CYCLE CLEAR
// Each run rebuilds the bench from the seed, so the event lands on the same
// edge every time. The first run finds that edge from irq, the others read
// or clear STICKY with their access phase ending on an edge around it. No
// read ends one edge after the event, because the note does not say which
// phase of a read samples the register.
struct EdgeRun {
  bool write = false;
  int offset = 0;  // access edge against the event edge
};

bool run_event(const TestArgs &args, const EventCase &c, const EdgeRun *run,
               uint64_t &event_edge, bool &bit_after) {
  RegEnv env(args.seed, case_tone(c, args.seed));
  Bench &bench = env.bench;
  c.prepare(env);
  bench.apb_write(PMR_IRQ_EN, c.bit);
  bench.apb_write(PMR_STICKY, 0xFFFF);
  env.watch.rearm();
  c.trigger(env);

  if (!run) {
    if (!bench.run_until([&]() { return env.watch.irq_seen; }, c.budget)) {
      bench.error("%s: irq never rose", c.name);
      return false;
    }
    event_edge = env.watch.irq_first;
    if (!(env.sticky() & c.bit))
      bench.error("%s: irq rose without the STICKY bit", c.name);
    if (!(bench.apb_read(c.w1c_addr) & c.target_bit()))
      bench.error("%s: bit 0x%x of register 0x%03x clear after the event",
                  c.name, c.target_bit(), c.w1c_addr);
    return bench.errors() == 0;
  }

  uint64_t access = event_edge + run->offset;
  if (bench.clk_cycles + 2 > access) {
    bench.error("%s: the trigger ran past the access edge", c.name);
    return false;
  }
  bench.run_clk(access - 2 - bench.clk_cycles);
  uint32_t value = 0;
  if (run->write)
    bench.apb_write(c.w1c_addr, c.target_bit());
  else
    value = bench.apb_read(c.w1c_addr);
  if (bench.clk_cycles != access || bench.apb_cycles != 1)
    bench.error("%s: access ended on edge %llu, meant for %llu", c.name,
                static_cast<unsigned long long>(bench.clk_cycles),
                static_cast<unsigned long long>(access));
  if (run->write) {
    bench.run_clk(4);
    value = bench.apb_read(c.w1c_addr);
  }
  bit_after = value & c.target_bit();
  if (env.watch.irq_first != event_edge)
    bench.error("%s: irq first rose on edge %llu, in the first run on %llu",
                c.name, static_cast<unsigned long long>(env.watch.irq_first),
                static_cast<unsigned long long>(event_edge));
  return bench.errors() == 0;
}

int same_cycle_test(const TestArgs &args, const EventCase &c) {
  pmr_set_watchdog(12 * (c.budget + 400000));
  uint64_t edge = 0;
  bool bit = false;
  if (!run_event(args, c, nullptr, edge, bit))
    return static_cast<int>(pmr_total_errors()) + 1;

  struct Expect {
    EdgeRun run;
    bool set;
    const char *what;
  };
  std::vector<Expect> expects = {
      {{false, 0}, false, "read ending on the event edge"},
      {{false, 2}, true, "read ending two edges later"},
      {{true, -1}, true, "clear one edge before the event"},
      {{true, 0}, true, "clear on the event edge"},
  };
  if (c.once) expects.push_back({{true, 1}, false, "clear one edge later"});
  int failures = 0;
  for (const Expect &e : expects) {
    bool after = false;
    if (!run_event(args, c, &e.run, edge, after)) failures++;
    std::printf("INFO  %s: %s leaves the bit %s\n", c.name, e.what,
                after ? "set" : "clear");
    if (after != e.set) {
      std::printf("ERROR %s: %s, bit %s, expected %s\n", c.name, e.what,
                  after ? "set" : "clear", e.set ? "set" : "clear");
      failures++;
    }
  }
  return static_cast<int>(pmr_total_errors()) + failures;
}

// IRQ PER BIT AND PER ENABLE
// Every STICKY read checks irq against the bits read and the enables
// written.
void poll_event(RegEnv &env, const EventCase &c, uint32_t enables,
                uint32_t &seen) {
  Bench &bench = env.bench;
  uint64_t limit = bench.clk_cycles + c.budget;
  seen = 0;
  while (bench.clk_cycles < limit) {
    seen = env.sticky();
    bool expect = (seen & enables) != 0;
    if (!env.watch.irq_matches(expect)) {
      bench.error("%s: irq %d with STICKY 0x%04x and IRQ_EN 0x%04x", c.name,
                  env.watch.irq_at_access, seen, enables);
      return;
    }
    if (seen & c.bit) return;
  }
  bench.error("%s: STICKY bit not set in %llu cycles", c.name,
              static_cast<unsigned long long>(c.budget));
}

void check_irq_now(Bench &bench, const EventCase &c, bool expect,
                   const char *when) {
  if (bool(bench.top->irq) != expect)
    bench.error("%s: irq %d %s, expected %d", c.name, bench.top->irq, when,
                expect);
}

int irq_test(const TestArgs &args, const EventCase &c, uint32_t universe) {
  pmr_set_watchdog(3 * (c.budget + kTrainBoot));

  // enable on
  {
    RegEnv env(args.seed, case_tone(c, args.seed));
    Bench &bench = env.bench;
    c.prepare(env);
    bench.apb_write(PMR_STICKY, 0xFFFF);
    bench.apb_write(PMR_IRQ_EN, c.bit);
    check_irq_now(bench, c, false, "before the event");
    c.trigger(env);
    uint32_t seen = 0;
    poll_event(env, c, c.bit, seen);
    if (seen & c.bit) {
      check_irq_now(bench, c, true, "with the bit set");
      bench.apb_write(PMR_IRQ_EN, 0);
      check_irq_now(bench, c, false, "right after IRQ_EN went to 0");
      bench.apb_write(PMR_IRQ_EN, c.bit);
      check_irq_now(bench, c, true, "right after IRQ_EN enabled the bit");
      bench.apb_write(PMR_STICKY, c.bit);
      bool left = env.sticky() & c.bit;
      if (c.once && left) bench.error("%s: bit not cleared", c.name);
      check_irq_now(bench, c, left, "after the clear");
    }
  }

  // enable off, every other bit on
  {
    RegEnv env(args.seed + 1000, case_tone(c, args.seed + 1000));
    Bench &bench = env.bench;
    uint32_t enables = universe & ~c.bit & ~c.side_bits;
    c.prepare(env);
    bench.apb_write(PMR_STICKY, 0xFFFF);
    bench.apb_write(PMR_IRQ_EN, enables);
    c.trigger(env);
    uint32_t seen = 0;
    poll_event(env, c, enables, seen);
    bool exercised = false;
    for (int attempt = 0; attempt < 4 && (seen & c.bit) && !exercised;
         attempt++) {
      bench.apb_write(PMR_STICKY, universe & ~c.bit);
      seen = env.sticky();
      bool expect = (seen & enables) != 0;
      if (!env.watch.irq_matches(expect))
        bench.error("%s: irq %d with STICKY 0x%04x and IRQ_EN 0x%04x", c.name,
                    env.watch.irq_at_access, seen, enables);
      exercised = (seen & c.bit) && !(seen & enables);
    }
    if (!exercised)
      bench.error("%s: never read the bit alone with its enable off", c.name);
  }
  return static_cast<int>(pmr_total_errors());
}

// Detail registers and their STICKY bits clear apart.
void check_detail_pair(RegEnv &env, uint32_t detail_addr, uint32_t detail_bits,
                       uint32_t sticky_bit, const char *name) {
  Bench &bench = env.bench;
  uint32_t detail = bench.apb_read(detail_addr) & detail_bits;
  if (!detail || !(env.sticky() & sticky_bit)) {
    bench.error("%s: detail 0x%08x or its STICKY bit not set", name, detail);
    return;
  }
  bench.apb_write(detail_addr, detail);
  if (!(env.sticky() & sticky_bit))
    bench.error("%s: clearing the detail bits cleared STICKY", name);
  bench.apb_write(PMR_STICKY, sticky_bit);
  if (env.sticky() & sticky_bit) bench.error("%s: STICKY bit stuck", name);
}

}  // namespace

// RESET VALUES AND MASKS
PMR_TEST(regs_reset) { return reset_test(args, false); }
PMR_TEST(regs_reset_mission) { return reset_test(args, true); }
PMR_TEST(regs_masks) { return mask_test(args, false); }
PMR_TEST(regs_masks_mission) { return mask_test(args, true); }
PMR_TEST(regs_unmapped) { return unmapped_test(args); }

// HARDWARE SET AGAINST A CLEARING WRITE
PMR_TEST(regs_w1c_boot_done) { return same_cycle_test(args, boot_done_case()); }
PMR_TEST(regs_w1c_tone_lost) { return same_cycle_test(args, tone_lost_case()); }
PMR_TEST(regs_w1c_wl_fail) { return same_cycle_test(args, wl_fail_case()); }
PMR_TEST(regs_w1c_win_drop) { return same_cycle_test(args, win_drop_case()); }
PMR_TEST(regs_w1c_wdog_status) {
  return same_cycle_test(args, in_detail(wdog_once_case(), "WDOG_STATUS",
                                         PMR_WDOG_STATUS,
                                         PMR_WDOG_BIT(PMR_WDOG_TONE)));
}
PMR_TEST(regs_w1c_fallback) {
  int errors = same_cycle_test(
      args, in_detail(fallback_case(), "LANE_FALLBACK", PMR_LANE_FALLBACK, 1));
  errors += same_cycle_test(
      args, in_detail(fallback_case(), "PI_FALLBACK", PMR_PI_FALLBACK,
                      1u << dram::pi_wdqs(0)));
  return errors;
}

// IRQ
PMR_TEST(regs_irq_boot_done) {
  return irq_test(args, boot_done_case(), kBootBits);
}
PMR_TEST(regs_irq_tone_band) {
  return irq_test(args, tone_band_case(), kBootBits);
}
PMR_TEST(regs_irq_tone_ratio) {
  return irq_test(args, tone_ratio_case(), kBootBits);
}
PMR_TEST(regs_irq_tone_lost) {
  return irq_test(args, tone_lost_case(), kBootBits);
}
PMR_TEST(regs_irq_table_fail) {
  return irq_test(args, table_fail_case(), kBootBits);
}
PMR_TEST(regs_irq_parity) {
  int errors = irq_test(args, parity_case(), kBootBits);
  RegEnv env(args.seed, case_tone(parity_case(), args.seed));
  EventCase c = parity_case();
  c.prepare(env);
  c.trigger(env);
  env.wait_done(kCalBoot);
  uint32_t parity = env.bench.apb_read(PMR_PARITY_PI);
  if (parity != 1u << 5)
    env.bench.error("PARITY_PI 0x%04x, expected interpolator 5", parity);
  check_detail_pair(env, PMR_PARITY_PI, PMR_PI_MASK, PMR_STK_PARITY, "PARITY");
  return errors + static_cast<int>(env.bench.errors());
}
PMR_TEST(regs_irq_proto) { return irq_test(args, proto_case(), kBootBits); }
PMR_TEST(regs_irq_wl_fail) { return irq_test(args, wl_fail_case(), kBootBits); }
PMR_TEST(regs_irq_eye_fail) {
  return irq_test(args, eye_fail_case(), kBootBits);
}

PMR_TEST(regs_irq_wdog) {
  int errors = irq_test(args, wdog_case(), 0xFFFF);
  RegEnv env(args.seed, kToneMhz);
  EventCase c = wdog_case();
  c.prepare(env);
  c.trigger(env);
  env.wait_done(kTrainBoot);
  uint32_t status = env.bench.apb_read(PMR_WDOG_STATUS);
  if (status != PMR_WDOG_BIT(PMR_WDOG_TONE))
    env.bench.error("WDOG_STATUS 0x%02x, expected the tone check only", status);
  check_detail_pair(env, PMR_WDOG_STATUS, 0x7F, PMR_STK_WDOG, "WDOG");
  return errors + static_cast<int>(env.bench.errors());
}
PMR_TEST(regs_irq_retry) { return irq_test(args, retry_case(), 0xFFFF); }
PMR_TEST(regs_irq_fallback) {
  int errors = irq_test(args, fallback_case(), 0xFFFF);
  RegEnv env(args.seed, kToneMhz);
  EventCase c = fallback_case();
  c.prepare(env);
  c.trigger(env);
  env.wait_done(kTrainBoot);
  uint32_t lanes = env.bench.apb_read(PMR_LANE_FALLBACK);
  uint32_t pis = env.bench.apb_read(PMR_PI_FALLBACK);
  uint32_t write_pis = (1u << dram::pi_wdqs(0)) | (1u << dram::pi_wdq(0));
  if (lanes != 1u || pis != write_pis)
    env.bench.error("LANE_FALLBACK 0x%x PI_FALLBACK 0x%04x, expected 0x1 "
                    "0x%04x",
                    lanes, pis, write_pis);
  check_detail_pair(env, PMR_LANE_FALLBACK, PMR_LANE_FALLBACK_MASK,
                    PMR_STK_FALLBACK, "LANE_FALLBACK");
  env.bench.apb_write(PMR_STICKY, PMR_STK_ALL);
  if (env.sticky() & PMR_STK_FALLBACK)
    env.bench.error("FALLBACK came back after the clear");
  if ((env.bench.apb_read(PMR_PI_FALLBACK) & PMR_PI_FALLBACK_MASK) != write_pis)
    env.bench.error("clearing STICKY.FALLBACK changed PI_FALLBACK");
  return errors + static_cast<int>(env.bench.errors());
}
PMR_TEST(regs_irq_recal_refused) {
  return irq_test(args, recal_refused_case(), 0xFFFF);
}
PMR_TEST(regs_irq_retrain_ok) {
  return irq_test(args, retrain_ok_case(), 0xFFFF);
}
PMR_TEST(regs_irq_win_drop) {
  return irq_test(args, win_drop_case(), 0xFFFF);
}
PMR_TEST(regs_irq_lane_fault) {
  return irq_test(args, lane_fault_case(), 0xFFFF);
}

// CTRL.BOOT DURING A BOOT
// A BOOT write in every state that the polls catch is ignored, so the boot
// runs once through its states with one sweep and one training pass.
PMR_TEST(regs_boot_in_boot) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  start(env, 3 * kTrainBoot, Setup::kNoRetries);
  env.boot(kAllEnables);

  bool written[PMR_BOOT_DONE + 1] = {};
  uint32_t last = PMR_BOOT_IDLE;
  uint64_t limit = bench.clk_cycles + kTrainBoot;
  while (bench.clk_cycles < limit) {
    uint32_t status = bench.apb_read(PMR_STATUS);
    uint32_t state = PMR_STATUS_STATE(status);
    if (state == PMR_BOOT_DONE) break;
    if (state > PMR_BOOT_DONE) {
      bench.error("STATUS 0x%08x names no state", status);
      break;
    }
    if (state < last)
      bench.error("STATE went back from %u to %u", last, state);
    if (state != PMR_BOOT_IDLE && !(status & PMR_STATUS_BUSY))
      bench.error("STATUS 0x%08x, BUSY low in a running boot", status);
    last = state;
    // a write in FINISH could land in DONE, where it means a recalibration
    if (state != PMR_BOOT_IDLE && state < PMR_BOOT_FINISH && !written[state]) {
      written[state] = true;
      bench.apb_write(PMR_CTRL, kAllEnables | PMR_CTRL_BOOT);
    }
  }
  if (PMR_STATUS_STATE(bench.apb_read(PMR_STATUS)) != PMR_BOOT_DONE)
    bench.error("boot did not reach DONE");
  const uint32_t needed[] = {PMR_BOOT_TONE, PMR_BOOT_CAL, PMR_BOOT_START,
                             PMR_BOOT_WL, PMR_BOOT_RDEYE, PMR_BOOT_WREYE};
  for (uint32_t state : needed)
    if (!written[state])
      bench.error("no BOOT write landed in state %u", state);
  std::string states;
  for (uint32_t state = 0; state < PMR_BOOT_FINISH; state++)
    if (written[state]) states += " " + std::to_string(state);
  bench.info("BOOT written in states%s", states.c_str());

  // one sweep and one training pass
  if (env.cal.probe.result_count() != 13 * 128)
    bench.error("%d sweep results", env.cal.probe.result_count());
  int enters[16] = {};
  for (const CmdRecord &cmd : env.ctrl.cmds) enters[cmd.cmd & 0xF]++;
  if (enters[ctrl::kWlEnter] != 1 || enters[ctrl::kMprEnter] != 1 ||
      enters[ctrl::kPatWrite] != 128)
    bench.error("WL_ENTER %d, MPR_ENTER %d, PAT_WRITE %d for one boot",
                enters[ctrl::kWlEnter], enters[ctrl::kMprEnter],
                enters[ctrl::kPatWrite]);
  if (!(env.sticky() & PMR_STK_BOOT_DONE)) bench.error("BOOT_DONE clear");
  return static_cast<int>(bench.errors());
}

// CONFIGURATION WRITTEN DURING A BOOT
// Fields written in WL read back at once, and the boot goes on with the
// values it started with. The recalibration that follows uses the new ones.
// Retries are off, so every leveling and eye run happens once.
PMR_TEST(regs_cfg_in_boot) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  start(env, 4 * kTrainBoot, Setup::kNoRetries);
  const uint32_t start_a = 10, start_b = 20;
  const uint32_t trn_b =
      PMR_TRN_WL_VOTES(3) | PMR_TRN_WL_CONFIRM(2) | PMR_TRN_READS(2);
  const uint32_t sweep_b = PMR_SWEEP_FIRST(32) | PMR_SWEEP_COUNT(64);
  bench.apb_write(PMR_START_CODE(12), start_a);
  env.boot(kAllEnables);

  bool changed = false;
  uint64_t limit = bench.clk_cycles + kTrainBoot;
  while (bench.clk_cycles < limit && !changed) {
    if (PMR_STATUS_STATE(bench.apb_read(PMR_STATUS)) != PMR_BOOT_WL) continue;
    std::pair<uint32_t, uint32_t> writes[] = {{PMR_TRN_CFG, trn_b},
                                              {PMR_SWEEP, sweep_b},
                                              {PMR_START_CODE(12), start_b},
                                              {PMR_CTRL, PMR_CTRL_WL_EN}};
    for (auto &w : writes) {
      bench.apb_write(w.first, w.second);
      uint32_t value = bench.apb_read(w.first);
      if (value != w.second)
        bench.error("0x%03x reads 0x%08x right after a write of 0x%08x",
                    w.first, value, w.second);
    }
    changed = true;
  }
  if (!changed) bench.error("WL never seen");
  env.wait_done(kTrainBoot);

  // counts per boot against the fields each one started with
  auto check_boot = [&](const char *which, unsigned votes, unsigned points,
                        unsigned reads, bool eyes, uint32_t start) {
    size_t pulses = env.ctrl.reads_of(ctrl::kWlPulse).size();
    size_t mpr = env.ctrl.reads_of(ctrl::kMprRead).size();
    size_t pat = env.ctrl.reads_of(ctrl::kPatRead).size();
    if (pulses != votes * points)
      bench.error("%s: %zu WL_PULSE, expected %u", which, pulses,
                  votes * points);
    size_t eye_reads = eyes ? reads * points : 0;
    if (mpr != eye_reads || pat != eye_reads)
      bench.error("%s: %zu MPR_READ and %zu PAT_READ, expected %zu", which, mpr,
                  pat, eye_reads);
    uint32_t code = bench.apb_read(PMR_CODE(12));
    if (PMR_CODE_INDEX(code) != start)
      bench.error("%s: CK/CA index %u, start index %u", which,
                  PMR_CODE_INDEX(code), start);
  };
  check_boot("first boot", 5, 128, 4, true, start_a);
  env.boot(PMR_CTRL_WL_EN);
  env.wait_done(kTrainBoot);
  check_boot("recalibration", 3, 64, 2, false, start_b);
  return static_cast<int>(bench.errors());
}

// CTRL REQUESTS AGAINST THE BOOT STATE
// RETRAIN outside DONE and alongside BOOT is ignored, BOOT in DONE is
// refused while the tone is lost and otherwise runs RECHECK, and RETRAIN in
// DONE queues its lanes. Tracking stays off, so queued lanes stay queued.
PMR_TEST(regs_ctrl_requests) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  Vpmr_top *top = bench.top;
  start(env, 6 * kTrainBoot, Setup::kNoRetries);
  const uint32_t retrain_all = PMR_CTRL_RETRAIN | PMR_CTRL_RETRAIN_LANES(0xF);
  auto recovery = [&](const char *when, uint32_t state, uint32_t tracked) {
    uint32_t recov = bench.apb_read(PMR_RECOV_STATUS);
    uint32_t lanes = bench.apb_read(PMR_LANE_STATE);
    if (PMR_RECOV_STATE(recov) != state || (lanes & 0xF) != tracked ||
        (lanes & 0xF00) != 0)
      bench.error("%s: RECOV_STATUS 0x%08x LANE_STATE 0x%04x, expected "
                  "RECOV_STATE %u and TRACKED 0x%x",
                  when, recov, lanes, state, tracked);
  };

  // RETRAIN in IDLE
  bench.apb_write(PMR_CTRL, kAllEnables | retrain_all);
  bench.run_clk(50);
  uint32_t status = bench.apb_read(PMR_STATUS);
  if (status & PMR_STATUS_BUSY) bench.error("RETRAIN in IDLE started a boot");
  recovery("RETRAIN in IDLE", 0, 0);

  // BOOT with RETRAIN, and RETRAIN in CAL and in WL
  env.boot(kAllEnables | retrain_all);
  bool in_cal = false, in_wl = false;
  uint64_t limit = bench.clk_cycles + kTrainBoot;
  while (bench.clk_cycles < limit) {
    uint32_t state = PMR_STATUS_STATE(bench.apb_read(PMR_STATUS));
    if (state == PMR_BOOT_DONE) break;
    bool hit = (state == PMR_BOOT_CAL && !in_cal) ||
               (state == PMR_BOOT_WL && !in_wl);
    if (!hit) continue;
    in_cal = in_cal || state == PMR_BOOT_CAL;
    in_wl = in_wl || state == PMR_BOOT_WL;
    bench.apb_write(PMR_CTRL, kAllEnables | retrain_all);
    uint32_t recov = bench.apb_read(PMR_RECOV_STATUS);
    if (PMR_RECOV_STATE(recov) != 0)
      bench.error("RETRAIN in state %u: RECOV_STATUS 0x%08x", state, recov);
  }
  if (!in_cal || !in_wl) bench.error("CAL or WL never seen");
  if (PMR_STATUS_STATE(bench.apb_read(PMR_STATUS)) != PMR_BOOT_DONE)
    bench.error("boot did not reach DONE");
  recovery("DONE after the ignored RETRAIN writes", 0, 0xF);

  // RETRAIN in DONE queues lanes 1 and 2
  const uint32_t retrain_12 = PMR_CTRL_RETRAIN | PMR_CTRL_RETRAIN_LANES(0x6);
  bench.apb_write(PMR_CTRL, kAllEnables | retrain_12);
  bench.run_clk(20);
  recovery("RETRAIN of lanes 1 and 2 in DONE", 1, 0x9);
  bench.apb_write(PMR_CTRL, kAllEnables | retrain_12);
  bench.run_clk(20);
  recovery("RETRAIN of queued lanes", 1, 0x9);

  // BOOT with RETRAIN in DONE while the tone is lost
  std::vector<uint32_t> kept;
  const uint32_t watched[] = {PMR_TABLE_VALID, PMR_CODE(0), PMR_CODE(5),
                              PMR_WORK(7), PMR_LANE_RD(2), PMR_TONE_SHORT};
  for (uint32_t addr : watched) kept.push_back(bench.apb_read(addr));
  env.cal.bank.set_tone_running(false);
  bench.run_until(
      [&]() { return bench.apb_read(PMR_STATUS) & PMR_STATUS_TONE_LOST; },
      5000);
  bench.apb_write(PMR_STICKY, PMR_STK_ALL);
  bench.apb_write(PMR_CTRL, kAllEnables | PMR_CTRL_BOOT |
                                PMR_CTRL_RETRAIN | PMR_CTRL_RETRAIN_LANES(1));
  bench.run_clk(20);
  status = bench.apb_read(PMR_STATUS);
  if (PMR_STATUS_STATE(status) != PMR_BOOT_DONE || !top->init_done)
    bench.error("refused recalibration left STATUS 0x%08x, init_done %d",
                status, top->init_done);
  if (!(env.sticky() & PMR_STK_RECAL_REFUSED))
    bench.error("RECAL_REFUSED clear after a BOOT write with the tone lost");
  for (size_t i = 0; i < kept.size(); i++)
    if (bench.apb_read(watched[i]) != kept[i])
      bench.error("refused recalibration changed register 0x%03x",
                  watched[i]);
  recovery("BOOT and RETRAIN of lane 0 with the tone lost", 1, 0x9);

  // BOOT in DONE with the tone back runs RECHECK, then the boot from CAL
  env.cal.bank.set_tone_running(true);
  bench.run_until(
      [&]() { return !(bench.apb_read(PMR_STATUS) & PMR_STATUS_TONE_LOST); },
      5000);
  env.boot(kAllEnables);
  bool recheck = false, passed = false;
  limit = bench.clk_cycles + kTrainBoot;
  while (bench.clk_cycles < limit) {
    // init_done is taken before the read, so a check that passes during
    // the read cannot show as init_done low with TONE_OK clear
    bool done_before = top->init_done;
    status = bench.apb_read(PMR_STATUS);
    uint32_t state = PMR_STATUS_STATE(status);
    if (state == kStateRecheck) {
      recheck = true;
      if (!(status & PMR_STATUS_BUSY))
        bench.error("RECHECK with BUSY low (STATUS 0x%08x)", status);
      if (!(status & PMR_STATUS_TONE_OK) && !done_before)
        bench.error("init_done low in RECHECK before the check passed");
    } else if (recheck) {
      passed = true;
      if (state != PMR_BOOT_CAL)
        bench.error("state %u after RECHECK, expected CAL", state);
      if (top->init_done) bench.error("init_done high after RECHECK passed");
      if (bench.apb_read(PMR_TABLE_VALID) != 0)
        bench.error("tables valid after RECHECK passed");
      break;
    } else if (state != PMR_BOOT_DONE) {
      bench.error("state %u after a BOOT write in DONE, expected RECHECK",
                  state);
      break;
    }
  }
  if (!passed) bench.error("RECHECK not seen or not left");
  env.wait_done(kTrainBoot);
  recovery("DONE after the recalibration", 0, 0xF);
  return static_cast<int>(bench.errors());
}

// CALIBRATION FIELDS WRITTEN DURING A BOOT
// RATIO_LIMIT at its top rejects every tone at order 1. Written in CAL it
// reads back at once, the long check in FINE still uses the value held from
// the BOOT write, and the recalibration that follows takes it in RECHECK.
// SAMPLE_LOG2 and the start codes written with it, and band limits written
// in TONE, leave that boot alone.
PMR_TEST(regs_cal_cfg_in_boot) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  start(env, 4 * kCalBoot, Setup::kConfigured);
  auto start_words = [&](int offset) {
    for (int word = 0; word < 4; word++) {
      uint32_t value = 0;
      for (int n = 0; n < 4 && 4 * word + n < 13; n++)
        value |= static_cast<uint32_t>((5 * (4 * word + n) + offset) % 128)
                 << (8 * n);
      bench.apb_write(PMR_START_CODE(4 * word), value);
    }
  };
  start_words(3);
  bench.apb_write(PMR_STICKY, PMR_STK_ALL);
  env.boot(0);

  // band limits that fail every tone, written in TONE
  bool in_tone = false;
  uint64_t limit = bench.clk_cycles + kCalBoot;
  while (bench.clk_cycles < limit && !in_tone) {
    uint32_t state = PMR_STATUS_STATE(bench.apb_read(PMR_STATUS));
    if (state > PMR_BOOT_TONE) break;
    if (state != PMR_BOOT_TONE) continue;
    bench.apb_write(PMR_BAND_MIN, 0x1FFFF);
    bench.apb_write(PMR_BAND_MAX, 1000);
    in_tone = PMR_STATUS_STATE(bench.apb_read(PMR_STATUS)) == PMR_BOOT_TONE;
  }
  if (!in_tone) bench.error("TONE not seen, or left before the band writes");

  bool written = false;
  while (bench.clk_cycles < limit && !written) {
    if (PMR_STATUS_STATE(bench.apb_read(PMR_STATUS)) != PMR_BOOT_CAL) continue;
    start_words(70);
    uint32_t cal_cfg = bench.apb_read(PMR_CAL_CFG);
    bench.apb_write(PMR_CAL_CFG, (cal_cfg & ~0xFu) | PMR_CAL_SAMPLE_LOG2(8));
    bench.apb_write(PMR_RATIO_LIMIT, 0xFFFF);
    uint32_t value = bench.apb_read(PMR_RATIO_LIMIT);
    if (value != 0xFFFF)
      bench.error("RATIO_LIMIT reads 0x%x right after a write of 0xffff",
                  value);
    written = true;
  }
  if (!written) {
    bench.error("CAL never seen");
    return static_cast<int>(bench.errors());
  }
  env.wait_done(kCalBoot);
  uint32_t sticky = env.sticky();
  uint32_t status = bench.apb_read(PMR_STATUS);
  uint32_t valid = bench.apb_read(PMR_TABLE_VALID);
  bench.info("boot with RATIO_LIMIT written in CAL: STICKY 0x%04x, "
             "TABLE_VALID 0x%04x",
             sticky, valid);
  if ((sticky & PMR_STK_TONE_RATIO) || !(status & PMR_STATUS_TONE_OK))
    bench.error("the long check took the RATIO_LIMIT written in CAL (STICKY "
                "0x%04x, STATUS 0x%08x)",
                sticky, status);
  if (sticky & PMR_STK_TONE_BAND)
    bench.error("the short check took the band written in TONE (STICKY "
                "0x%04x)",
                sticky);
  for (int pi = 0; pi < 13; pi++) {
    uint32_t work = bench.apb_read(PMR_WORK(pi));
    int held = (5 * pi + 3) % 128;
    if (static_cast<int>(PMR_WORK_INDEX(work)) != held)
      bench.error("pi %d: working index %u, start index %d held from the "
                  "BOOT write",
                  pi, PMR_WORK_INDEX(work), held);
  }

  // the long window spans 128 times the sample count held at the BOOT write
  double held = 128.0 * (1u << kSampleLog2) * 80.0 / kToneMhz;
  uint32_t long_count = bench.apb_read(PMR_TONE_LONG);
  if (std::abs(long_count - held) > 0.01 * held)
    bench.error("TONE_LONG %u, expected about %.0f from SAMPLE_LOG2 %u held "
                "through the CAL_CFG write",
                long_count, held, kSampleLog2);

  // the recalibration starts with the new ratio limit and the reset band
  bench.apb_write(PMR_BAND_MIN, PMR_BAND_MIN_RESET);
  bench.apb_write(PMR_BAND_MAX, PMR_BAND_MAX_RESET);
  bench.apb_write(PMR_STICKY, PMR_STK_ALL);
  env.boot(0);
  if (!bench.run_until([&]() { return env.sticky() & PMR_STK_RECAL_REFUSED; },
                       kQuickBoot))
    bench.error("no RECAL_REFUSED with RATIO_LIMIT 0xffff in RECHECK");
  sticky = env.sticky();
  if (!(sticky & PMR_STK_TONE_RATIO))
    bench.error("RECHECK refused without TONE_RATIO, STICKY 0x%04x", sticky);
  if (bench.apb_read(PMR_TABLE_VALID) != valid)
    bench.error("a refused recalibration changed TABLE_VALID");
  return static_cast<int>(bench.errors());
}

// QMAX WRITTEN DURING A BOOT
// At 64 samples the long count of this tone passes the ratio check up to
// order 16 and fails it at order 25 or below 64, whatever its last count.
// QMAX 256 written in CAL leaves the long check of that boot at 16, and the
// recalibration after it rejects the tone in FINE.
PMR_TEST(regs_qmax_in_boot) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  start(env, 4 * kCalBoot, Setup::kConfigured);
  uint32_t qmax = bench.apb_read(PMR_RATIO_QMAX);
  const uint32_t qmax_wide = (qmax & ~0x1FFu) | 256u;
  bench.apb_write(PMR_STICKY, PMR_STK_ALL);
  env.boot(0);

  bool written = false;
  uint64_t limit = bench.clk_cycles + kCalBoot;
  while (bench.clk_cycles < limit && !written) {
    if (PMR_STATUS_STATE(bench.apb_read(PMR_STATUS)) != PMR_BOOT_CAL) continue;
    bench.apb_write(PMR_RATIO_QMAX, qmax_wide);
    written = true;
  }
  if (!written) {
    bench.error("CAL never seen");
    return static_cast<int>(bench.errors());
  }
  env.wait_done(kCalBoot);
  uint32_t sticky = env.sticky();
  uint32_t valid = bench.apb_read(PMR_TABLE_VALID);
  bench.info("boot with QMAX 256 written in CAL: STICKY 0x%04x, TABLE_VALID "
             "0x%04x, TONE_LONG %u",
             sticky, valid, bench.apb_read(PMR_TONE_LONG));
  if ((sticky & PMR_STK_TONE_RATIO) || valid != 0x1FFF)
    bench.error("the long check took the QMAX written in CAL");

  // the recalibration checks its long count up to order 256
  bench.apb_write(PMR_STICKY, PMR_STK_ALL);
  env.boot(0);
  env.wait_done(kCalBoot);
  sticky = env.sticky();
  valid = bench.apb_read(PMR_TABLE_VALID);
  bench.info("recalibration at QMAX 256: STICKY 0x%04x, TABLE_VALID 0x%04x, "
             "TONE_LONG %u",
             sticky, valid, bench.apb_read(PMR_TONE_LONG));
  if (!(sticky & PMR_STK_TONE_RATIO) || valid != 0)
    bench.error("the recalibration passed its long check at QMAX 256");
  return static_cast<int>(bench.errors());
}

// RETRY_CFG WRITTEN IN A FIRST ATTEMPT
// A RETRY_CFG field written while attempt 0 of a failing step runs is taken
// by the retry that follows, because the field is sampled at the start of
// each retry. Both attempts sweep 128 points, so the step sends 128 times
// the per-point count of attempt 0 and then 128 times that of the retry.
namespace {

struct RetryCase {
  const char *step;
  uint32_t enable;    // CTRL enable of the step
  uint32_t state;     // STATUS.STATE of the step
  int opcode;         // command counted per point
  unsigned first;     // per point in attempt 0
  uint32_t initial;   // RETRY_CFG at the BOOT write
  uint32_t written;   // RETRY_CFG written in attempt 0
  unsigned retry;     // per point in the retry
  std::function<void(RegEnv &)> fault;
};

int retry_cfg_case(const TestArgs &args, const RetryCase &c) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  env.reset_all();
  env.hold_tone_reset();
  c.fault(env);
  bench.apb_write(PMR_RETRY_CFG, c.initial);
  env.boot(c.enable);

  auto commands = [&]() {
    unsigned count = 0;
    for (const CmdRecord &cmd : env.ctrl.cmds)
      if ((cmd.cmd & 0xF) == c.opcode) count++;
    return count;
  };
  if (!bench.run_until([&]() { return commands() >= 2 * c.first; },
                       kTrainBoot)) {
    bench.error("%s: no commands in attempt 0", c.step);
    return static_cast<int>(bench.errors());
  }
  uint32_t recov = bench.apb_read(PMR_RECOV_STATUS);
  bench.apb_write(PMR_RETRY_CFG, c.written);
  uint32_t status = bench.apb_read(PMR_STATUS);
  if (PMR_STATUS_STATE(status) != c.state || PMR_RECOV_ATTEMPT(recov) != 0)
    bench.error("%s: RETRY_CFG written outside attempt 0 (STATUS 0x%08x, "
                "RECOV_STATUS 0x%08x)",
                c.step, status, recov);
  env.wait_done(kTrainBoot);

  unsigned count = commands();
  bench.info("%s with one retry: %u commands of opcode %d", c.step, count,
             c.opcode);
  if (count != 128 * (c.first + c.retry))
    bench.error("%s: %u commands of opcode %d, expected %u in attempt 0 and "
                "%u in the retry",
                c.step, count, c.opcode, 128 * c.first, 128 * c.retry);
  uint32_t sticky = env.sticky();
  if (!(sticky & PMR_STK_RETRY) || !(sticky & PMR_STK_FALLBACK))
    bench.error("%s: STICKY 0x%04x, expected RETRY and FALLBACK", c.step,
                sticky);
  return static_cast<int>(bench.errors());
}

}  // namespace

PMR_TEST(regs_retry_cfg_in_boot) {
  pmr_set_watchdog(4 * kTrainBoot);
  const uint32_t one_retry = (kNoRetries & ~PMR_RETRY_MAX_MASK) | 1u;
  const uint32_t two_reads =
      (one_retry & ~PMR_RETRY_READS_MASK) | PMR_RETRY_READS(2);
  auto no_read_eye = [](RegEnv &env) { env.dram.lane[0].rd_width = 0; };
  RetryCase eye{"read eye", PMR_CTRL_RDEYE_EN, PMR_BOOT_RDEYE,
                ctrl::kMprRead, 4, one_retry, two_reads, 2, no_read_eye};
  RetryCase leveling{
      "leveling", PMR_CTRL_WL_EN, PMR_BOOT_WL, ctrl::kWlPulse, 5, one_retry,
      (one_retry & ~PMR_RETRY_WL_VOTES_MASK) | PMR_RETRY_WL_VOTES(3), 3,
      [](RegEnv &env) { env.dram.lane[0].feedback_stuck = 0; }};
  // RETRY_MAX cut from 3 to 1 in attempt 0 leaves one retry
  RetryCase fewer{"read eye, RETRY_MAX 3 then 1", PMR_CTRL_RDEYE_EN,
                  PMR_BOOT_RDEYE, ctrl::kMprRead, 4,
                  (one_retry & ~PMR_RETRY_MAX_MASK) | 3u, two_reads, 2,
                  no_read_eye};
  return retry_cfg_case(args, eye) + retry_cfg_case(args, leveling) +
         retry_cfg_case(args, fewer);
}

// TRAINING FIELDS WRITTEN IN A RETRAIN
// TRN_CFG and SWEEP written while the read eye of a retrain runs leave that
// run alone and are sampled by the next eye run. Without retries the read
// eye of a retrain sends SWEEP_COUNT times READS MPR reads, and tracking
// sends none.
PMR_TEST(regs_trn_cfg_in_mission) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  start(env, 4 * kTrainBoot, Setup::kMission);
  bench.apb_write(PMR_RETRY_CFG, kNoRetries);
  bench.apb_write(PMR_TRK_INTERVAL, 1000);
  bench.apb_write(PMR_TRK_CFG, PMR_TRK_CFG_RESET | PMR_TRK_TRACK_EN);
  const uint32_t trn_b =
      PMR_TRN_WL_VOTES(5) | PMR_TRN_WL_CONFIRM(4) | PMR_TRN_READS(2);
  const uint32_t sweep_b = PMR_SWEEP_FIRST(48) | PMR_SWEEP_COUNT(32);
  auto recov_state = [&]() {
    return PMR_RECOV_STATE(bench.apb_read(PMR_RECOV_STATUS));
  };
  auto mpr_reads = [&](uint64_t from, uint64_t to) {
    unsigned count = 0;
    for (const CmdRecord &cmd : env.ctrl.cmds)
      if ((cmd.cmd & 0xF) == ctrl::kMprRead && cmd.cycle >= from &&
          cmd.cycle <= to)
        count++;
    return count;
  };
  // one retrain of a lane, from the RETRAIN write to RECOV_STATE IDLE
  auto retrain = [&](unsigned lane, bool write_in_read_eye, uint64_t &start,
                     uint64_t &read_eye_end) {
    start = bench.clk_cycles;
    bench.apb_write(PMR_CTRL, kAllEnables | PMR_CTRL_RETRAIN |
                                  PMR_CTRL_RETRAIN_LANES(1u << lane));
    if (!bench.run_until([&]() { return recov_state() == PMR_RECOV_RDEYE; },
                         100000)) {
      bench.error("lane %u: no read eye", lane);
      return false;
    }
    if (write_in_read_eye) {
      if (!bench.run_until([&]() { return mpr_reads(start, UINT64_MAX) > 0; },
                           100000))
        bench.error("lane %u: no MPR read in the read eye", lane);
      bench.apb_write(PMR_TRN_CFG, trn_b);
      bench.apb_write(PMR_SWEEP, sweep_b);
      if (recov_state() != PMR_RECOV_RDEYE)
        bench.error("lane %u: the read eye ended before the writes", lane);
    }
    if (!bench.run_until([&]() { return recov_state() != PMR_RECOV_RDEYE; },
                         400000)) {
      bench.error("lane %u: the read eye did not end", lane);
      return false;
    }
    read_eye_end = bench.clk_cycles;
    if (!bench.run_until([&]() { return recov_state() == PMR_RECOV_IDLE; },
                         400000)) {
      bench.error("lane %u: the retrain did not end", lane);
      return false;
    }
    return true;
  };

  uint64_t start = 0, read_eye_end = 0;
  if (!retrain(1, true, start, read_eye_end))
    return static_cast<int>(bench.errors());
  unsigned first = mpr_reads(start, read_eye_end);
  bench.info("read eye of lane 1 with the writes inside it: %u MPR reads",
             first);
  if (first != 128 * 4)
    bench.error("read eye of lane 1: %u MPR reads, expected 128 points of 4 "
                "reads as at its start",
                first);

  if (!retrain(2, false, start, read_eye_end))
    return static_cast<int>(bench.errors());
  unsigned second = mpr_reads(start, read_eye_end);
  bench.info("read eye of lane 2 after the writes: %u MPR reads", second);
  if (second != 32 * 2)
    bench.error("read eye of lane 2: %u MPR reads, expected 32 points of 2 "
                "reads",
                second);
  if (env.sticky() & PMR_STK_RETRY)
    bench.error("a retry ran with RETRY_MAX 0");
  return static_cast<int>(bench.errors());
}

// RECOVER_EN
// A faulty lane is not queued while RECOVER_EN is clear, and is queued in
// the cycles after RECOVER_EN is set, because the rule is checked all the
// time.
PMR_TEST(regs_recover_en) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  pmr_set_watchdog(3 * kTrainBoot);
  EventCase c = lane_fault_case();
  c.prepare(env);
  bench.apb_write(PMR_STICKY, PMR_STK_ALL);
  c.trigger(env);
  if (!bench.run_until([&]() { return env.sticky() & PMR_STK_LANE_FAULT; },
                       c.budget)) {
    bench.error("no LANE_FAULT");
    return static_cast<int>(bench.errors());
  }
  bench.run_clk(3000);
  uint32_t lanes = bench.apb_read(PMR_LANE_STATE);
  uint32_t recov = bench.apb_read(PMR_RECOV_STATUS);
  if (!PMR_LANE_FAULTY(lanes, 0) || PMR_LANE_TRACKED(lanes, 0) ||
      PMR_RECOV_STATE(recov) != PMR_RECOV_IDLE)
    bench.error("faulty lane 0 with RECOVER_EN clear: LANE_STATE 0x%04x "
                "RECOV_STATUS 0x%08x, expected faulty, untracked and not "
                "queued",
                lanes, recov);
  bench.apb_write(PMR_TRK_CFG, PMR_TRK_CFG_RESET | PMR_TRK_TRACK_EN);
  bench.run_clk(4);
  recov = bench.apb_read(PMR_RECOV_STATUS);
  if (PMR_RECOV_STATE(recov) == PMR_RECOV_IDLE)
    bench.error("RECOVER_EN set with lane 0 faulty: RECOV_STATUS 0x%08x, "
                "lane 0 not queued",
                recov);
  return static_cast<int>(bench.errors());
}

// LOST_LIMIT
// With the tone stopped and a limit of 2,000 cycles no loss shows for 600
// cycles. A limit of 100 written then acts in the next cycle, so the tone
// shows as lost within 24 cycles more.
PMR_TEST(regs_lost_limit) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  start(env, 100000, Setup::kPowerOn);
  bench.apb_write(PMR_LOST_LIMIT, 2000);
  bench.apb_write(PMR_STICKY, PMR_STK_ALL);
  auto lost = [&]() {
    return (bench.apb_read(PMR_STATUS) & PMR_STATUS_TONE_LOST) != 0;
  };
  env.cal.bank.set_tone_running(false);
  uint64_t stopped = bench.clk_cycles;
  while (bench.clk_cycles < stopped + 600)
    if (lost()) {
      bench.error("tone lost %llu cycles after it stopped, LOST_LIMIT 2000",
                  static_cast<unsigned long long>(bench.clk_cycles - stopped));
      break;
    }
  bench.apb_write(PMR_LOST_LIMIT, 100);
  uint64_t written = bench.clk_cycles;
  if (!bench.run_until(lost, 40)) {
    bench.error("tone not lost 40 cycles after LOST_LIMIT 100 was written "
                "with the tone stopped for 600");
  } else {
    bench.info("tone lost %llu cycles after LOST_LIMIT 100 was written",
               static_cast<unsigned long long>(bench.clk_cycles - written));
    if (bench.clk_cycles > written + 24 + 2)
      bench.error("tone lost %llu cycles after the write, more than 24",
                  static_cast<unsigned long long>(bench.clk_cycles - written));
  }
  if (!(env.sticky() & PMR_STK_TONE_LOST)) bench.error("STICKY.TONE_LOST clear");

  env.cal.bank.set_tone_running(true);
  if (!bench.run_until([&]() { return !lost(); }, 2000))
    bench.error("tone still lost 2,000 cycles after it came back");
  return static_cast<int>(bench.errors());
}

// TRN_LAT IN MISSION
// TRN_LAT acts at once in mission, so it is written with TRACK_EN clear.
// The controller then returns every burst 40 cycles after its read, past
// the reset LAT_MAX of 32, and the windows that follow must take the new
// arrival window of 36 to 44 cycles: no PROTO and no failed center check.
// LANE_FAIL is not checked, because probe reads outside the eye set it.
PMR_TEST(regs_trn_lat_in_mission) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  Vpmr_top *top = bench.top;
  start(env, 3 * kTrainBoot, Setup::kMission);
  bench.apb_write(PMR_TRK_INTERVAL, 1000);
  const uint32_t tracking = PMR_TRK_CFG_RESET | PMR_TRK_TRACK_EN;
  const std::vector<WindowRecord> &windows = env.ctrl.windows;
  auto run_windows = [&](size_t count) {
    size_t target = windows.size() + count;
    bool reached = bench.run_until(
        [&]() {
          return windows.size() >= target && windows[target - 1].ack_fall;
        },
        count * 6000);
    if (!reached) bench.error("fewer than %zu windows ended", count);
  };

  bench.apb_write(PMR_TRK_CFG, tracking);
  run_windows(2);
  bench.apb_write(PMR_TRK_CFG, PMR_TRK_CFG_RESET);
  bench.run_until([&]() { return !top->maint_req && !top->maint_ack; },
                  10000);
  uint32_t sticky = env.sticky();
  if (sticky & PMR_STK_PROTO)
    bench.error("PROTO at the reset latency, STICKY 0x%04x", sticky);

  env.ctrl.cfg.lat_min = 36;
  env.ctrl.cfg.lat_max = 44;
  env.ctrl.cfg.lat_fixed = true;
  env.ctrl.cfg.lat_value = 40;
  bench.apb_write(PMR_TRN_LAT, 36u | 44u << 8 | 8u << 16);
  bench.apb_write(PMR_STICKY, PMR_STK_ALL);
  bench.apb_write(PMR_TRK_CFG, tracking);
  run_windows(4);

  sticky = env.sticky();
  uint32_t lanes = bench.apb_read(PMR_LANE_STATE);
  bench.info("bursts at 40 cycles with LAT_MAX 44: STICKY 0x%04x, "
             "LANE_STATE 0x%04x",
             sticky, lanes);
  if ((sticky & (PMR_STK_PROTO | PMR_STK_LANE_FAULT)) || (lanes & 0xF000))
    bench.error("the windows after the TRN_LAT write did not take its "
                "arrival window");
  return static_cast<int>(bench.errors());
}

// WATCHDOG BUDGET WRITTEN IN A WINDOW
// Watchdog 4 loads its budget at the rise of maint_ack. A budget of 1
// written in an open window leaves that window alone and expires in the
// next one; the reset budget written back after it holds in later windows.
PMR_TEST(regs_wdog_in_window) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  const uint32_t bit = PMR_WDOG_BIT(PMR_WDOG_WIN);
  start(env, 3 * kTrainBoot, Setup::kMission);
  bench.apb_write(PMR_TRK_INTERVAL, 1000);
  bench.apb_write(PMR_TRK_CFG, PMR_TRK_CFG_RESET | PMR_TRK_TRACK_EN);
  const std::vector<WindowRecord> &windows = env.ctrl.windows;
  size_t first = windows.size();
  auto wait_for = [&](size_t index, bool end) {
    bool reached = bench.run_until(
        [&]() {
          return windows.size() > index &&
                 (end ? windows[index].ack_fall : windows[index].ack_rise) != 0;
        },
        20000);
    if (!reached)
      bench.error("window %zu did not %s", index - first,
                  end ? "end" : "open");
    return reached;
  };

  if (!wait_for(first + 1, false)) return static_cast<int>(bench.errors());
  bench.apb_write(PMR_WDOG(PMR_WDOG_WIN), 1);
  if (!wait_for(first + 1, true)) return static_cast<int>(bench.errors());
  uint32_t status = bench.apb_read(PMR_WDOG_STATUS);
  if (status & bit)
    bench.error("the window open at the WDOG4 write expired (WDOG_STATUS "
                "0x%02x, %llu cycles granted)",
                status,
                static_cast<unsigned long long>(windows[first + 1].length()));

  if (!wait_for(first + 2, true)) return static_cast<int>(bench.errors());
  status = bench.apb_read(PMR_WDOG_STATUS);
  if (!(status & bit))
    bench.error("the window after the WDOG4 write did not expire "
                "(WDOG_STATUS 0x%02x)",
                status);
  bench.apb_write(PMR_WDOG(PMR_WDOG_WIN), PMR_WDOG_RESET(PMR_WDOG_WIN));
  bench.apb_write(PMR_WDOG_STATUS, PMR_WDOG_STATUS_MASK);
  if (!wait_for(first + 5, true)) return static_cast<int>(bench.errors());
  status = bench.apb_read(PMR_WDOG_STATUS);
  if (status & bit)
    bench.error("a window expired after the reset budget was written back "
                "(WDOG_STATUS 0x%02x)",
                status);
  return static_cast<int>(bench.errors());
}

// CTRL REQUESTS IN MISSION
// RETRAIN of a lane under retrain and of another lane, then BOOT together
// with RETRAIN while the second retrain runs and a window is open. The lane
// under retrain is not queued again, so the next retrain is of the other
// lane. The BOOT write passes RECHECK, shows CAL as init_done falls, starts
// the sweep only after the window has ended, empties the queue, ignores the
// RETRAIN, and tracking resumes after DONE.
// With hold_grants the controller grants no window from 60,000 cycles into
// RECHECK until init_done falls, so that the fall meets a request that is
// not granted. The short check of RECHECK spans 2^16 tone cycles, about
// 67,800 cycles at this tone.
static int ctrl_in_mission(const TestArgs &args, bool hold_grants) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  Vpmr_top *top = bench.top;
  start(env, 4 * kTrainBoot, Setup::kConfigured);
  env.boot(kAllEnables);
  if (!env.wait_done(kTrainBoot)) return static_cast<int>(bench.errors());
  bench.apb_write(PMR_TRK_INTERVAL, 1000);
  bench.apb_write(PMR_TRK_CFG, PMR_TRK_CFG_RESET | PMR_TRK_TRACK_EN);
  auto retraining = [&]() {
    return (bench.apb_read(PMR_LANE_STATE) >> 8) & 0xFu;
  };
  auto wait_open = [&](const std::function<bool()> &also, uint64_t cycles) {
    return bench.run_until([&]() { return top->maint_ack && also(); },
                           cycles);
  };

  // RETRAIN of lane 1 in an open window
  if (!wait_open([]() { return true; }, 5000)) {
    bench.error("no window opened");
    return static_cast<int>(bench.errors());
  }
  bench.apb_write(PMR_CTRL, kAllEnables | PMR_CTRL_RETRAIN |
                                PMR_CTRL_RETRAIN_LANES(0x2));
  bench.info("RETRAIN of lane 1 written at edge %llu",
             static_cast<unsigned long long>(bench.clk_cycles));
  bench.run_clk(20);
  uint32_t lanes = bench.apb_read(PMR_LANE_STATE);
  uint32_t recov = bench.apb_read(PMR_RECOV_STATUS);
  if (PMR_LANE_TRACKED(lanes, 1) || PMR_RECOV_STATE(recov) == PMR_RECOV_IDLE)
    bench.error("RETRAIN of lane 1 in a window: LANE_STATE 0x%04x "
                "RECOV_STATUS 0x%08x, lane 1 not queued",
                lanes, recov);

  // RETRAIN of lanes 1 and 3 while lane 1 is retrained
  if (!wait_open([&]() { return retraining() == 0x2; }, 200000)) {
    bench.error("lane 1 never under retrain in an open window");
    return static_cast<int>(bench.errors());
  }
  bench.apb_write(PMR_CTRL, kAllEnables | PMR_CTRL_RETRAIN |
                                PMR_CTRL_RETRAIN_LANES(0xA));
  bench.run_clk(20);
  lanes = bench.apb_read(PMR_LANE_STATE);
  if (PMR_LANE_TRACKED(lanes, 3) || !PMR_LANE_RETRAINING(lanes, 1))
    bench.error("RETRAIN of lanes 1 and 3 during the retrain of lane 1: "
                "LANE_STATE 0x%04x",
                lanes);
  uint32_t next = 0;
  bench.run_until(
      [&]() {
        uint32_t now = retraining();
        if (now != 0 && now != 0x2) next = now;
        return next != 0;
      },
      600000);
  if (next != 0x8)
    bench.error("after the retrain of lane 1 RETRAINING is 0x%x, expected "
                "lane 3 alone",
                next);
  bench.info("retrain of lane 3 seen at edge %llu",
             static_cast<unsigned long long>(bench.clk_cycles));
  if (!(env.sticky() & PMR_STK_RETRAIN_OK))
    bench.info("no RETRAIN_OK from the retrain of lane 1");

  // BOOT with RETRAIN of lane 0 while lane 3 is retrained in a window
  if (!wait_open([&]() { return retraining() == 0x8; }, 200000)) {
    bench.error("lane 3 never under retrain in an open window");
    return static_cast<int>(bench.errors());
  }
  env.cal.probe.clear();
  env.log.record_changes = true;
  bench.apb_write(PMR_CTRL, kAllEnables | PMR_CTRL_BOOT | PMR_CTRL_RETRAIN |
                                PMR_CTRL_RETRAIN_LANES(0x1));
  uint64_t boot_written = bench.clk_cycles;
  bench.info("BOOT written at edge %llu with a window open",
             static_cast<unsigned long long>(boot_written));
  bool recheck = false, cal = false, init_low = false;
  uint64_t recheck_start = 0, cal_seen = 0;
  uint64_t limit = bench.clk_cycles + kTrainBoot;
  while (bench.clk_cycles < limit) {
    uint32_t status = bench.apb_read(PMR_STATUS);
    uint32_t state = PMR_STATUS_STATE(status);
    if (state == PMR_BOOT_RECHECK && !recheck) {
      recheck = true;
      recheck_start = bench.clk_cycles;
    }
    if (!top->init_done) init_low = true;
    if (hold_grants && recheck) {
      bool hold = !init_low && bench.clk_cycles >= recheck_start + 60000;
      if (hold && !env.ctrl.cfg.withhold)
        bench.info("grants held from edge %llu",
                   static_cast<unsigned long long>(bench.clk_cycles));
      env.ctrl.cfg.withhold = hold;
    }
    if (state == PMR_BOOT_CAL && !cal) {
      cal = true;
      cal_seen = bench.clk_cycles;
    }
    if (state == PMR_BOOT_DONE && cal) break;
  }
  if (!recheck || !cal)
    bench.error("the BOOT write in a window ran RECHECK %d and CAL %d",
                recheck, cal);
  uint64_t done = bench.clk_cycles;
  bench.info("recalibration in DONE at edge %llu",
             static_cast<unsigned long long>(done));

  // the request or window that init_done met when it fell
  const EdgeLog &log = env.log;
  if (log.init_falls.empty() || log.init_falls.back() < boot_written) {
    bench.error("init_done never fell after the BOOT write");
    return static_cast<int>(bench.errors());
  }
  uint64_t fell = log.init_falls.back();
  uint64_t request_fall = 0;
  for (uint64_t edge : log.falls)
    if (edge >= fell && request_fall == 0) request_fall = edge;
  const char *met = !log.request_at_init_fall   ? "no request"
                    : log.granted_at_init_fall ? "a granted window"
                                               : "a request not granted";
  bench.info("init_done fell at edge %llu with %s; maint_req fell at %llu",
             static_cast<unsigned long long>(fell), met,
             static_cast<unsigned long long>(request_fall));
  if (log.request_at_init_fall && !log.granted_at_init_fall &&
      (request_fall == 0 || request_fall > fell + 1))
    bench.error("a request not granted fell at edge %llu, init_done at %llu",
                static_cast<unsigned long long>(request_fall),
                static_cast<unsigned long long>(fell));
  if (log.request_at_init_fall && request_fall == 0)
    bench.error("the window open at the fall of init_done never ended");
  if (cal_seen > fell + 8)
    bench.error("STATUS first read CAL at edge %llu, init_done fell at %llu",
                static_cast<unsigned long long>(cal_seen),
                static_cast<unsigned long long>(fell));

  // The sweep waits for the window. Neither the tracker nor a retrain of
  // lane 3 moves CK/CA or the write DQS of lanes 0 to 2, so a change of
  // one of them before the window has ended is a sweep move.
  uint64_t first_sweep = 0;
  for (const auto &change : log.changes) {
    int pi = change.second;
    bool sweep_only = pi == 12 || (pi % 3 == 0 && pi / 3 != 3);
    if (sweep_only && change.first > fell) {
      first_sweep = change.first;
      break;
    }
  }
  bench.info("first sweep move at edge %llu",
             static_cast<unsigned long long>(first_sweep));
  if (first_sweep == 0)
    bench.error("no sweep move of CK/CA or a write DQS after init_done fell");
  else if (log.request_at_init_fall && first_sweep < request_fall)
    bench.error("a sweep move at edge %llu, before the window met by the "
                "fall of init_done ended at %llu",
                static_cast<unsigned long long>(first_sweep),
                static_cast<unsigned long long>(request_fall));
  if (hold_grants &&
      (!log.request_at_init_fall || log.granted_at_init_fall))
    bench.error("init_done fell with %s, the test meant a request not "
                "granted",
                met);
  for (uint64_t rise : log.requests)
    if (rise > fell && rise <= done)
      bench.error("maint_req rose at edge %llu with init_done low",
                  static_cast<unsigned long long>(rise));
  if (!env.wait_done(kTrainBoot)) return static_cast<int>(bench.errors());
  lanes = bench.apb_read(PMR_LANE_STATE);
  recov = bench.apb_read(PMR_RECOV_STATUS);
  if ((lanes & 0xFFF) != 0xF || PMR_RECOV_STATE(recov) != PMR_RECOV_IDLE)
    bench.error("after the recalibration LANE_STATE 0x%04x RECOV_STATUS "
                "0x%08x, expected every lane tracked and no retrain",
                lanes, recov);
  size_t rises = env.ctrl.req_rises.size();
  if (!bench.run_until([&]() { return env.ctrl.req_rises.size() > rises; },
                       1000 + track_ref::kPrepareCycles + 10))
    bench.error("no window requested after the recalibration");
  return static_cast<int>(bench.errors());
}

PMR_TEST(regs_ctrl_in_mission) { return ctrl_in_mission(args, false); }
PMR_TEST(regs_ctrl_recal_pending) { return ctrl_in_mission(args, true); }

// RECALIBRATION REFUSED IN RECHECK
// A recalibration in DONE whose short window fails the band, and one whose
// tone stops during that window, are refused with RECAL_REFUSED and the bit
// of their cause. The block stays in DONE with init_done high and every code
// where it was.
PMR_TEST(regs_recheck_refused) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  Vpmr_top *top = bench.top;
  start(env, 4 * kTrainBoot, Setup::kMission);
  bench.set_tone_rst_n(true);
  bench.run_clk(2000);
  if (bench.apb_read(PMR_STATUS) & PMR_STATUS_TONE_LOST) {
    bench.error("tone still lost after tone_rst_n was released");
    return static_cast<int>(bench.errors());
  }

  auto recheck = [&](const char *name, uint32_t cause, const std::function<void()> &during) {
    int codes[13];
    for (int pi = 0; pi < 13; pi++) codes[pi] = pi_code_field(top->pi_code, pi);
    bench.apb_write(PMR_STICKY, PMR_STK_ALL);
    bench.apb_write(PMR_CTRL, PMR_CTRL_BOOT);
    bool seen = false;
    bool init_fell = false;
    uint32_t state = 0;
    uint64_t limit = bench.clk_cycles + 200000;
    while (bench.clk_cycles < limit) {
      state = PMR_STATUS_STATE(bench.apb_read(PMR_STATUS));
      if (!top->init_done) init_fell = true;
      if (state == PMR_BOOT_RECHECK && !seen) {
        seen = true;
        during();
      }
      if (seen && state != PMR_BOOT_RECHECK) break;
      bench.run_clk(16);
    }
    uint32_t sticky = bench.apb_read(PMR_STICKY);
    if (!seen) bench.error("%s: RECHECK never read", name);
    if (state != PMR_BOOT_DONE) bench.error("%s: STATUS.STATE %u after RECHECK, expected DONE", name, state);
    if ((sticky & (PMR_STK_RECAL_REFUSED | cause)) != (PMR_STK_RECAL_REFUSED | cause))
      bench.error("%s: STICKY 0x%04x, expected RECAL_REFUSED and 0x%04x", name, sticky, cause);
    if (init_fell) bench.error("%s: init_done fell", name);
    for (int pi = 0; pi < 13; pi++)
      if (pi_code_field(top->pi_code, pi) != codes[pi])
        bench.error("%s: pi %d code moved", name, pi);
  };

  // a band that excludes the tone
  bench.apb_write(PMR_BAND_MIN, 1);
  bench.apb_write(PMR_BAND_MAX, 2);
  recheck("band", PMR_STK_TONE_BAND, [] {});
  bench.apb_write(PMR_BAND_MIN, PMR_BAND_MIN_RESET);
  bench.apb_write(PMR_BAND_MAX, PMR_BAND_MAX_RESET);

  // the tone stops once the short window has begun
  bench.apb_write(PMR_LOST_LIMIT, 100);
  recheck("lost", PMR_STK_TONE_LOST, [&] {
    bench.run_clk(300);
    env.cal.bank.set_tone_running(false);
  });
  env.cal.bank.set_tone_running(true);
  return static_cast<int>(bench.errors());
}

// SETTLE WRITTEN IN A WALK
// Every code change and strobe of every interpolator, per edge.
struct WalkLog : public Agent {
  std::vector<uint64_t> changes[13];
  std::vector<int> codes[13];  // binary code after each change
  std::vector<uint64_t> strobes[13];
  int last_code[13] = {};
  unsigned last_strobe = 0;

  void clk_after_edge(Bench &bench) override {
    Vpmr_top *top = bench.top;
    unsigned strobe = top->pi_update;
    for (int pi = 0; pi < 13; pi++) {
      int code = gray_to_binary(pi_code_field(top->pi_code, pi));
      if (code != last_code[pi]) {
        changes[pi].push_back(bench.clk_cycles);
        codes[pi].push_back(code);
      }
      last_code[pi] = code;
      if ((strobe >> pi & 1u) && !(last_strobe >> pi & 1u))
        strobes[pi].push_back(bench.clk_cycles);
    }
    last_strobe = strobe;
  }
  void restart(Bench &bench) {
    for (int pi = 0; pi < 13; pi++) {
      changes[pi].clear();
      codes[pi].clear();
      strobes[pi].clear();
      last_code[pi] = gray_to_binary(pi_code_field(bench.top->pi_code, pi));
    }
    last_strobe = bench.top->pi_update;
  }
};

struct WalkCase {
  uint32_t settle;          // at the BOOT write
  uint32_t settle_written;  // after the tenth strobe of interpolator 0
  int target[13];           // start indices, raw codes of invalid tables
};

// One START walk with the window open. SETTLE full cycles pass between two
// strobes, a code change comes no earlier than the second cycle after the
// strobe before it, and the walk advances one code every SETTLE + 1 cycles
// (3 for SETTLE 0 to 2), all with the value that SETTLE held when the walk
// started.
void settle_walk(RegEnv &env, WalkLog &log, const WalkCase &walk) {
  Bench &bench = env.bench;
  int from[13];
  for (int pi = 0; pi < 13; pi++)
    from[pi] = gray_to_binary(pi_code_field(bench.top->pi_code, pi));
  for (int word = 0; word < 4; word++) {
    uint32_t value = 0;
    for (int n = 0; n < 4 && 4 * word + n < 13; n++)
      value |= static_cast<uint32_t>(walk.target[4 * word + n]) << (8 * n);
    bench.apb_write(PMR_START_CODE(4 * word), value);
  }
  bench.apb_write(PMR_SETTLE, walk.settle);
  log.restart(bench);
  env.boot(0);
  if (!bench.run_until([&]() { return log.strobes[0].size() >= 10; }, 20000))
    bench.error("SETTLE %u: fewer than ten strobes of interpolator 0",
                walk.settle);
  bench.apb_write(PMR_SETTLE, walk.settle_written);
  uint32_t read = bench.apb_read(PMR_SETTLE);
  if (read != walk.settle_written)
    bench.error("SETTLE reads %u right after a write of %u", read,
                walk.settle_written);
  if (log.strobes[0].size() >= 60)
    bench.error("SETTLE %u: the walk of interpolator 0 ended before the write",
                walk.settle);
  env.wait_done(kQuickBoot);

  const uint64_t settle = walk.settle;
  const uint64_t period = std::max<uint64_t>(settle + 1, 3);
  for (int pi = 0; pi < 13; pi++) {
    const std::vector<uint64_t> &change = log.changes[pi];
    const std::vector<uint64_t> &strobe = log.strobes[pi];
    int distance = (walk.target[pi] - from[pi] + 128) % 128;
    int dir = distance <= 64 ? 1 : -1;
    size_t steps = static_cast<size_t>(dir > 0 ? distance : 128 - distance);
    if (change.size() != steps || strobe.size() != steps) {
      bench.error("SETTLE %u: pi %d from %d to %d, %zu changes and %zu "
                  "strobes for %zu codes",
                  walk.settle, pi, from[pi], walk.target[pi], change.size(),
                  strobe.size(), steps);
      continue;
    }
    int code = from[pi];
    for (size_t i = 0; i < steps; i++) {
      code = (code + dir + 128) % 128;
      if (log.codes[pi][i] != code) {
        bench.error("SETTLE %u: pi %d change %zu to code %d, expected %d",
                    walk.settle, pi, i, log.codes[pi][i], code);
        break;
      }
      if (strobe[i] <= change[i] || (i + 1 < steps && strobe[i] >= change[i + 1]))
        bench.error("SETTLE %u: pi %d strobe %zu at %llu outside its change",
                    walk.settle, pi, i,
                    static_cast<unsigned long long>(strobe[i]));
      if (i + 1 == steps) break;
      uint64_t quiet = strobe[i + 1] - strobe[i] - 1;
      if (quiet < settle)
        bench.error("SETTLE %u: pi %d, %llu cycles between strobes %zu and "
                    "%zu",
                    walk.settle, pi, static_cast<unsigned long long>(quiet),
                    i, i + 1);
      if (change[i + 1] < strobe[i] + 2)
        bench.error("SETTLE %u: pi %d, code change %zu as strobe %zu falls",
                    walk.settle, pi, i + 1, i);
      uint64_t gap = change[i + 1] - change[i];
      if (gap != period)
        bench.error("SETTLE %u: pi %d codes %zu and %zu are %llu cycles "
                    "apart, expected %llu",
                    walk.settle, pi, i, i + 1,
                    static_cast<unsigned long long>(gap),
                    static_cast<unsigned long long>(period));
    }
  }
  if (log.changes[0].size() > 1)
    bench.info("SETTLE %u, %u written in the walk: %zu codes of pi 0 in "
               "%llu cycles",
               walk.settle, walk.settle_written, log.changes[0].size(),
               static_cast<unsigned long long>(log.changes[0].back() -
                                               log.changes[0].front()));
}

// LONGEST MOVE UNDER THE RESET WATCHDOG
// Every interpolator makes a linear START move of 64 codes at SETTLE 255,
// all 13 lookups at once, with WDOG6 at its reset value. By the interface
// note the reset budget covers this move, so no watchdog expires and every
// code ends on its target.
PMR_TEST(regs_wdog_longest_move) {
  const uint32_t kSettleMax = 255;
  const int kFarCode = 64;
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  WalkLog log;
  bench.add_agent(&log);
  pmr_set_watchdog(400000);
  env.reset_all();
  env.hold_tone_reset();

  uint32_t word = 0;
  for (int n = 0; n < 4; n++)
    word |= static_cast<uint32_t>(kFarCode) << PMR_START_CODE_SHIFT(n);
  for (int pi = 0; pi < 13; pi += 4) bench.apb_write(PMR_START_CODE(pi), word);
  if (bench.apb_read(PMR_WDOG(PMR_WDOG_STEP)) != 0x004200)
    bench.error("WDOG6 is not at its reset value");
  bench.apb_write(PMR_SETTLE, kSettleMax);
  log.restart(bench);
  env.boot(0);
  env.wait_done(100000);

  uint32_t sticky = env.sticky();
  uint32_t dogs = bench.apb_read(PMR_WDOG_STATUS);
  if ((sticky & PMR_STK_WDOG) || dogs != 0)
    bench.error("watchdog expired in the longest move: STICKY 0x%04x, "
                "WDOG_STATUS 0x%02x",
                sticky, dogs);
  for (int pi = 0; pi < 13; pi++) {
    uint32_t code = bench.apb_read(PMR_CODE(pi));
    if (PMR_CODE_RAW(code) != static_cast<uint32_t>(kFarCode) ||
        log.strobes[pi].size() != static_cast<size_t>(kFarCode))
      bench.error("pi %d on raw code %u after %zu strobes, expected %d", pi,
                  PMR_CODE_RAW(code), log.strobes[pi].size(), kFarCode);
  }
  if (!log.strobes[0].empty())
    bench.info("64 codes at SETTLE 255 from strobe %llu to %llu",
               static_cast<unsigned long long>(log.strobes[0].front()),
               static_cast<unsigned long long>(log.strobes[0].back()));
  return static_cast<int>(bench.errors());
}

// INTERPOLATOR SETTLING
// The read DQS of lane 0 is watched through a START walk at the reset value
// of SETTLE. Inside the settle time of the interface note every look at its
// output finds a phase between the old and the new code's, never the new
// one, and a burst captured then is corrupted. Between the end of the settle
// time and the next strobe the output has the new code's phase and a burst
// is clean. A burst handed over at an edge was captured over the clk cycle
// before it.
const int kSettlePi = 2;
const int kSettleLane = 0;
const int kSettleTarget = 60;
const int kSettleFirstChecked = 10;  // codes from here on lie well inside the eye
const double kSettlePs = 20000.0;
const double kSettleClkPs = 12500.0;

class SettleProbe : public Agent {
 public:
  SettleProbe(PiBank &bank, DramModel &dram) : bank(bank), dram(dram) {}

  unsigned strobes = 0;
  unsigned looks_inside = 0;
  unsigned looks_after = 0;
  unsigned bursts_inside = 0;
  unsigned bursts_after = 0;

  void clk_after_edge(Bench &b) override {
    bool strobe = (b.top->pi_update >> kSettlePi & 1u) != 0;
    if (strobe && !last_update) {
      strobes++;
      old_code = new_code;
      new_code = bank.taken_code(kSettlePi);
      strobe_ps = b.now_ps;
    }
    last_update = strobe;
  }

  void clk_before_edge(Bench &b) override {
    if (!checked()) return;
    bool inside = b.now_ps - kSettleClkPs < strobe_ps + kSettlePs;
    Burst burst = dram.mpr_burst(dram.begin(kSettleLane));
    bool clean = burst.dq == dram::kPatMpr && burst.dqs == dram::kDqsExpect;
    if (inside) {
      bursts_inside++;
      if (clean)
        b.error("burst %.1f ns after strobe %u clean inside the settle time",
                (b.now_ps - strobe_ps) / 1000.0, strobes);
    } else {
      bursts_after++;
      if (!clean)
        b.error("burst %.1f ns after strobe %u corrupted after the settle "
                "time",
                (b.now_ps - strobe_ps) / 1000.0, strobes);
    }
  }

  void tone_before_edge(Bench &b) override {
    if (!checked()) return;
    double got = bank.output_steps(kSettlePi, b.now_ps);
    double old_phase = bank.code_phase(kSettlePi, old_code);
    double new_phase = bank.code_phase(kSettlePi, new_code);
    if (b.now_ps < strobe_ps + kSettlePs) {
      looks_inside++;
      if (got == new_phase || got < std::min(old_phase, new_phase) ||
          got > std::max(old_phase, new_phase))
        b.error("phase %.4f inside the settle time after code %d to %d", got,
                old_code, new_code);
    } else {
      looks_after++;
      if (got != new_phase)
        b.error("phase %.4f after the settle time of code %d, expected %.4f",
                got, new_code, new_phase);
    }
  }

 private:
  PiBank &bank;
  DramModel &dram;
  bool last_update = false;
  int old_code = 0;
  int new_code = 0;
  double strobe_ps = 0.0;

  bool checked() const {
    return strobes > 0 && old_code >= kSettleFirstChecked &&
           new_code >= kSettleFirstChecked;
  }
};

PMR_TEST(pi_settle_model) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  PiBank &bank = env.cal.bank;
  bank.make_ideal(kSettlePi);
  bank.set_offset(kSettlePi, 0.0);
  DramLane &lane = env.dram.lane[kSettleLane];
  lane.rd_center = 64;
  lane.rd_width = 120;
  env.dram.edge_jitter = 0.0;
  SettleProbe probe(bank, env.dram);
  bench.add_agent(&probe);
  pmr_set_watchdog(200000);
  env.reset_all();
  env.hold_tone_reset();

  bench.apb_write(PMR_START_CODE(0), static_cast<uint32_t>(kSettleTarget)
                                         << PMR_START_CODE_SHIFT(kSettlePi));
  for (int word = 1; word < 4; word++)
    bench.apb_write(PMR_START_CODE(4 * word), 0);
  if (bench.apb_read(PMR_SETTLE) != PMR_SETTLE_RESET)
    bench.error("SETTLE is not at its reset value");
  env.boot(0);
  env.wait_done(kQuickBoot);

  bench.info("%u strobes, %u looks and %u bursts inside the settle time, %u "
             "looks and %u bursts after it",
             probe.strobes, probe.looks_inside, probe.bursts_inside,
             probe.looks_after, probe.bursts_after);
  if (probe.strobes != kSettleTarget)
    bench.error("%u strobes for a walk of %d codes", probe.strobes,
                kSettleTarget);
  if (probe.looks_inside < 20 || probe.looks_after < 20 ||
      probe.bursts_inside < 20 || probe.bursts_after < 20)
    bench.error("too few samples on either side of the settle time");
  return static_cast<int>(bench.errors());
}

// Each walk starts from IDLE after rst_n, which keeps the codes, with the
// tone held in reset so that the boot goes straight to START. Interpolator 0
// walks 64 codes, 5 walks 28 and 12 one.
PMR_TEST(regs_settle_in_walk) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  WalkLog log;
  bench.add_agent(&log);
  start(env, 400000, Setup::kPowerOn);
  env.hold_tone_reset();

  int up[13] = {64, 0, 0, 0, 0, 100, 0, 0, 0, 0, 0, 0, 1};
  int back[13] = {};
  int wrap[13] = {64, 0, 0, 0, 0, 100, 0, 0, 0, 0, 0, 0, 127};
  std::vector<WalkCase> walks = {{4, 24, {}}, {24, 0, {}}, {0, 8, {}},
                                 {2, 1, {}}};
  const int *targets[] = {up, back, wrap, back};
  for (size_t n = 0; n < walks.size(); n++) {
    std::copy(targets[n], targets[n] + 13, walks[n].target);
    if (n > 0) {
      bench.set_rst_n(false);
      bench.run_clk(4);
      bench.set_rst_n(true);
      bench.run_clk(8);
    }
    settle_walk(env, log, walks[n]);
  }
  return static_cast<int>(bench.errors());
}

// WINDOWS IN MISSION
// No edge is probed, so the windows hold only the center check and stay
// shorter than the intervals.
const uint32_t kNoProbes = PMR_TRK_CFG_RESET & ~PMR_TRK_EDGE_SET_MASK;

// Rises from index first on, where rise first is the first after tracking
// was enabled by a TRK_CFG write taken at edge enabled. interval(i) is the
// WINDOW_INTERVAL that times rise i. The first rise is due at edge
// enabled + interval(first) and comes exactly then unless the preparation,
// which starts in the cycle after the write, is still running.
void check_rises(RegEnv &env, size_t first, uint64_t enabled,
                 const std::function<uint64_t(size_t)> &interval) {
  Bench &bench = env.bench;
  const std::vector<uint64_t> &rises = env.log.requests;
  const std::vector<uint64_t> &ends = env.log.ends;
  const std::vector<uint64_t> &ack_lows = env.log.ack_lows;
  for (size_t i = first; i < rises.size(); i++) {
    track_ref::RiseCause cause;
    if (i == first) {
      cause.due = enabled + interval(i);
      cause.prepare_start = enabled + 1;
    } else {
      cause.due = rises[i - 1] + interval(i);
      // the window of the rise before, ended by its fall
      uint64_t fall = 0;
      for (uint64_t end : ends)
        if (end > rises[i - 1] && end < rises[i]) fall = end;
      if (fall == 0) {
        bench.error("request %zu at edge %llu with no window ended since the "
                    "one before",
                    i, static_cast<unsigned long long>(rises[i]));
        continue;
      }
      for (uint64_t low : ack_lows)
        if (low > fall) {
          cause.ack_low = low;
          break;
        }
      if (cause.ack_low == 0 || cause.ack_low > rises[i]) {
        bench.error("request %zu at edge %llu before maint_ack was seen low",
                    i, static_cast<unsigned long long>(rises[i]));
        continue;
      }
      cause.prepare_start = fall + 1;
    }
    track_ref::RiseBounds bounds = track_ref::rise_bounds(cause);
    if (rises[i] < bounds.first || rises[i] > bounds.last)
      bench.error("request %zu at edge %llu, allowed from %llu to %llu (due "
                  "at %llu, maint_ack low at %llu, preparation from %llu)",
                  i, static_cast<unsigned long long>(rises[i]),
                  static_cast<unsigned long long>(bounds.first),
                  static_cast<unsigned long long>(bounds.last),
                  static_cast<unsigned long long>(cause.due),
                  static_cast<unsigned long long>(cause.ack_low),
                  static_cast<unsigned long long>(cause.prepare_start));
    else
      bench.info("request %zu at edge %llu, %llu after the preparation "
                 "started, allowed from %llu to %llu",
                 i, static_cast<unsigned long long>(rises[i]),
                 static_cast<unsigned long long>(rises[i] -
                                                 cause.prepare_start),
                 static_cast<unsigned long long>(bounds.first),
                 static_cast<unsigned long long>(bounds.last));
  }
}

// Requests at an interval shorter than the preparation allows, then at one
// long enough for every rise to come exactly on time. TRACK_EN is cleared
// in an open window, which ends and is the last, and TRK_STATUS is checked
// against the windows counted at the ports.
PMR_TEST(regs_windows_mission) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  const uint32_t intervals[2] = {300, 900};
  start(env, 3 * kTrainBoot, Setup::kMission);
  std::vector<uint64_t> &rises = env.log.requests;

  for (uint32_t interval : intervals) {
    bench.apb_write(PMR_TRK_INTERVAL, interval);
    size_t first = rises.size();
    bench.apb_write(PMR_TRK_CFG, kNoProbes | PMR_TRK_TRACK_EN);
    uint64_t enabled = bench.clk_cycles;
    if (!bench.run_until([&]() { return rises.size() >= first + 6; },
                         20 * interval))
      bench.error("fewer than six window requests at interval %u", interval);
    check_rises(env, first, enabled, [&](size_t) { return interval; });

    if (!bench.run_until([&]() { return bench.top->maint_ack != 0; }, 2000))
      bench.error("no window opened");
    bench.apb_write(PMR_TRK_CFG, kNoProbes);
    size_t open = rises.size();
    if (!bench.run_until([&]() { return !bench.top->maint_req; }, 5000))
      bench.error("the open window did not end");
    bench.run_clk(3 * interval);
    if (rises.size() != open)
      bench.error("%zu requests after TRACK_EN was cleared",
                  rises.size() - open);
  }

  uint32_t status = bench.apb_read(PMR_TRK_STATUS);
  unsigned longest = 0;
  for (unsigned cycles : env.log.both_high) longest = std::max(longest, cycles);
  size_t windows = env.log.ends.size();
  bench.info("%zu windows, the longest with %u cycles of maint_req and "
             "maint_ack high",
             windows, longest);
  if (PMR_TRK_WINDOWS(status) != (windows & 0xFFFF) ||
      PMR_TRK_WIN_LEN_MAX(status) != std::min(longest, 65535u))
    bench.error("TRK_STATUS 0x%08x, expected WINDOWS %zu and WIN_LEN_MAX %u",
                status, windows, std::min(longest, 65535u));
  return static_cast<int>(bench.errors());
}

// TRK_INTERVAL written between two rises takes effect at the next rise,
// which samples it for the time to the rise after.
PMR_TEST(regs_cfg_in_mission) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  const uint32_t interval_a = 300, interval_b = 700;
  start(env, 3 * kTrainBoot, Setup::kMission);
  bench.apb_write(PMR_TRK_INTERVAL, interval_a);
  std::vector<uint64_t> &rises = env.log.requests;
  size_t first = rises.size();
  bench.apb_write(PMR_TRK_CFG, kNoProbes | PMR_TRK_TRACK_EN);
  uint64_t enabled = bench.clk_cycles;
  if (!bench.run_until([&]() { return rises.size() >= first + 4; }, 20000)) {
    bench.error("fewer than four window requests");
    return static_cast<int>(bench.errors());
  }
  bench.run_clk(interval_a / 2);
  bench.apb_write(PMR_TRK_INTERVAL, interval_b);
  size_t sampled = rises.size();  // the first rise that samples interval_b
  if (!bench.run_until([&]() { return rises.size() >= sampled + 3; }, 20000))
    bench.error("fewer than three requests after the write");
  check_rises(env, first, enabled, [&](size_t rise) {
    return rise <= sampled ? interval_a : interval_b;
  });
  return static_cast<int>(bench.errors());
}

// TRACKING FIELDS AND THE COMMANDS OF A WINDOW
// In tracking window n the command stream is the center check of pattern
// n mod 4, then 2S steps of R reads when a read edge is probed, then 2S
// steps of one write and R reads when a write edge is probed, with S and R
// after their limits.
struct ProbeSetting {
  uint32_t span;
  uint32_t reads;
  uint32_t edge_set;  // bit 0 read left, 1 read right, 2 write left, 3 write right
};

std::vector<std::pair<int, int>> window_stream(const ProbeSetting &set,
                                               unsigned n) {
  unsigned span = set.span == 0 ? 1 : std::min(set.span, 4u);
  unsigned reads = set.reads >= 4 ? 4 : set.reads >= 2 ? 2 : 1;
  unsigned words = std::min(reads, 2u);
  unsigned phase = n % 8;
  bool write_window = (phase & 3) == 3;
  bool read_right = phase == 1 || phase == 4 || phase == 6;
  bool write_right = phase == 7;
  bool read_edge = !write_window && (set.edge_set >> (read_right ? 1 : 0) & 1u);
  bool write_edge = write_window && (set.edge_set >> (write_right ? 3 : 2) & 1u);
  int center = static_cast<int>(n % 4);
  std::vector<std::pair<int, int>> stream = {{ctrl::kPatWrite, center},
                                             {ctrl::kPatRead, center}};
  if (read_edge)
    for (unsigned k = 0; k < 2 * span * reads; k++)
      stream.push_back({ctrl::kPatRead, center});
  if (write_edge) {
    for (unsigned w = 0; w < 2 * span * words; w++)
      stream.push_back({ctrl::kPrbWrite, static_cast<int>(w)});
    for (unsigned w = 0; w < 2 * span * words; w++)
      stream.push_back({ctrl::kPrbRead, static_cast<int>(w)});
  }
  return stream;
}

// The commands of every window from the grant to the drop of maint_ack.
std::vector<std::pair<int, int>> window_commands(const CtrlModel &ctrl,
                                                 const WindowRecord &w) {
  std::vector<std::pair<int, int>> seen;
  for (const CmdRecord &cmd : ctrl.cmds)
    if (cmd.cycle >= w.ack_rise && cmd.cycle <= w.ack_fall)
      seen.push_back({cmd.cmd & 0xF, cmd.cmd >> 4});
  return seen;
}

void check_window(Bench &bench, const ProbeSetting &set, unsigned n,
                  const std::vector<std::pair<int, int>> &seen) {
  std::vector<std::pair<int, int>> want = window_stream(set, n);
  if (seen == want) return;
  std::string text;
  for (auto &c : seen)
    text += " " + std::to_string(c.first) + "/" + std::to_string(c.second);
  bench.error("SPAN %u TRK_READS %u EDGE_SET 0x%x, window %u: %zu commands "
              "(opcode/pattern)%s, expected %zu",
              set.span, set.reads, set.edge_set, n, seen.size(), text.c_str(),
              want.size());
}

// Tracking stays enabled. A window uses the setting that was in TRK_CFG when
// its preparation started, at the edge after the fall of maint_req that
// ended the window before. Settings are written alternately while a window
// is open, so the next window takes them, and after a window has ended, when
// its successor is already being prepared and the one after takes them.
PMR_TEST(regs_trk_cfg_probes) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  const unsigned windows_each = 5;
  const uint32_t interval = 2000;
  start(env, 6 * kTrainBoot, Setup::kMission);
  bench.apb_write(PMR_TRK_INTERVAL, interval);
  const uint32_t base = PMR_TRK_CFG_RESET &
                        ~(PMR_TRK_SPAN_MASK | PMR_TRK_READS_MASK |
                          PMR_TRK_EDGE_SET_MASK);
  const std::vector<ProbeSetting> settings = {
      {2, 1, 0xF}, {0, 2, 0xF}, {9, 5, 0x3}, {1, 0, 0xC}, {4, 1, 0x6}};
  auto cfg = [&](const ProbeSetting &set) {
    return base | PMR_TRK_SPAN(set.span) | PMR_TRK_READS(set.reads) |
           PMR_TRK_EDGE_SET(set.edge_set) | PMR_TRK_TRACK_EN;
  };
  const std::vector<WindowRecord> &windows = env.ctrl.windows;
  auto opened = [&](size_t index) {
    return windows.size() > index && windows[index].ack_rise != 0;
  };
  auto ended = [&](size_t index) {
    return windows.size() > index && windows[index].ack_fall != 0;
  };

  // writes, each with the edge that took it
  size_t first = windows.size();
  std::vector<uint64_t> write_edges;
  bench.apb_write(PMR_TRK_CFG, cfg(settings[0]));
  uint64_t enabled = bench.clk_cycles;
  write_edges.push_back(enabled);
  const size_t total = windows_each * settings.size() + 1;
  for (size_t i = 1; i < settings.size(); i++) {
    size_t at = first + windows_each * i - 1;
    bool in_window = i % 2 == 1;
    bool reached = in_window ? bench.run_until([&]() { return opened(at); },
                                               4 * windows_each * interval)
                             : bench.run_until([&]() { return ended(at); },
                                               4 * windows_each * interval);
    if (!reached) {
      bench.error("window %zu did not %s", at - first,
                  in_window ? "open" : "end");
      return static_cast<int>(bench.errors());
    }
    bench.apb_write(PMR_TRK_CFG, cfg(settings[i]));
    write_edges.push_back(bench.clk_cycles);
    if (in_window && ended(at))
      bench.error("window %zu ended before the write inside it",
                  at - first);
  }
  if (!bench.run_until([&]() { return ended(first + total - 1); },
                       4 * windows_each * interval)) {
    bench.error("window %zu did not end", total - 1);
    return static_cast<int>(bench.errors());
  }

  // every window against the setting its preparation saw
  std::vector<unsigned> used(settings.size(), 0);
  for (unsigned n = 0; n < total; n++) {
    const WindowRecord &w = windows[first + n];
    if (w.early) bench.error("window %u dropped early", n);
    // the write that enables tracking also starts the first preparation
    int setting = 0;
    bool close = false;
    if (n > 0) {
      uint64_t prepare_start = 0;
      for (uint64_t end : env.log.ends)
        if (end < w.ack_rise) prepare_start = end + 1;
      setting = track_ref::setting_in_force(write_edges, prepare_start, close);
    }
    if (close || setting < 0) {
      bench.error("window %u: a write at the edge its preparation started, "
                  "the test cannot tell which setting applies",
                  n);
      continue;
    }
    used[setting]++;
    check_window(bench, settings[setting], n, window_commands(env.ctrl, w));
  }
  for (size_t i = 0; i < settings.size(); i++) {
    bench.info("SPAN %u TRK_READS %u EDGE_SET 0x%x in %u windows",
               settings[i].span, settings[i].reads, settings[i].edge_set,
               used[i]);
    if (used[i] < 3)
      bench.error("setting %zu used in %u windows, fewer than three", i,
                  used[i]);
  }
  return static_cast<int>(bench.errors());
}

// TRACK_EN cleared and set again starts the window count n at 0, so the
// first window after it checks with pattern 0 and probes the left edges.
PMR_TEST(regs_track_reenable) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  Vpmr_top *top = bench.top;
  const ProbeSetting set = {2, 1, 0xF};
  const uint32_t off = (PMR_TRK_CFG_RESET &
                        ~(PMR_TRK_SPAN_MASK | PMR_TRK_READS_MASK |
                          PMR_TRK_EDGE_SET_MASK)) |
                       PMR_TRK_SPAN(set.span) | PMR_TRK_READS(set.reads) |
                       PMR_TRK_EDGE_SET(set.edge_set);
  const uint32_t on = off | PMR_TRK_TRACK_EN;
  start(env, 4 * kTrainBoot, Setup::kMission);
  bench.apb_write(PMR_TRK_INTERVAL, 2000);
  for (unsigned round = 0; round < 2; round++) {
    bench.apb_write(PMR_TRK_CFG, off);
    bench.run_until([&]() { return !top->maint_req && !top->maint_ack; },
                    20000);
    bench.run_clk(10);
    size_t first = env.ctrl.windows.size();
    bench.apb_write(PMR_TRK_CFG, on);
    for (unsigned n = 0; n < 3 + round; n++) {
      if (!bench.run_until(
              [&]() {
                return env.ctrl.windows.size() > first + n &&
                       env.ctrl.windows[first + n].ack_fall != 0;
              },
              8000)) {
        bench.error("round %u: window %u did not end", round, n);
        return static_cast<int>(bench.errors());
      }
      check_window(bench, set, n,
                   window_commands(env.ctrl, env.ctrl.windows[first + n]));
    }
  }
  return static_cast<int>(bench.errors());
}

// WIDENED SPAN AFTER A TRACKER ABORT
// Window 2 is cut by watchdog 4 with a budget of 1, so every tracked lane
// fails its step and the next window retries it with RETRY_CFG.SPAN, which
// is written while window 2 is open and sampled at the preparation after
// it. A cut window counts as dropped, so the retry repeats n = 2, and the
// window after it is back at SPAN with n = 3.
PMR_TEST(regs_retry_span) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  const ProbeSetting normal = {1, 4, 0xF};
  const ProbeSetting widened = {2, 4, 0xF};
  start(env, 3 * kTrainBoot, Setup::kMission);
  bench.apb_write(PMR_TRK_INTERVAL, 2000);
  bench.apb_write(PMR_TRK_CFG, PMR_TRK_CFG_RESET | PMR_TRK_TRACK_EN);
  const std::vector<WindowRecord> &windows = env.ctrl.windows;
  size_t first = windows.size();
  auto wait_for = [&](size_t index, bool end) {
    bool reached = bench.run_until(
        [&]() {
          return windows.size() > first + index &&
                 (end ? windows[first + index].ack_fall
                      : windows[first + index].ack_rise) != 0;
        },
        20000);
    if (!reached)
      bench.error("window %zu did not %s", index, end ? "end" : "open");
    return reached;
  };

  if (!wait_for(1, false)) return static_cast<int>(bench.errors());
  bench.apb_write(PMR_WDOG(PMR_WDOG_WIN), 1);
  if (!wait_for(2, false)) return static_cast<int>(bench.errors());
  bench.apb_write(PMR_WDOG(PMR_WDOG_WIN), PMR_WDOG_RESET(PMR_WDOG_WIN));
  bench.apb_write(PMR_RETRY_CFG, (PMR_RETRY_CFG_RESET & ~PMR_RETRY_SPAN_MASK) |
                                     PMR_RETRY_SPAN(widened.span));
  if (!wait_for(4, true)) return static_cast<int>(bench.errors());

  uint32_t status = bench.apb_read(PMR_WDOG_STATUS);
  if (status != PMR_WDOG_BIT(PMR_WDOG_WIN))
    bench.error("WDOG_STATUS 0x%02x, expected watchdog 4 alone", status);
  const ProbeSetting *expect[5] = {&normal, &normal, nullptr, &widened,
                                   &normal};
  const unsigned n[5] = {0, 1, 2, 2, 3};
  for (size_t i = 0; i < 5; i++) {
    if (!expect[i]) continue;
    check_window(bench, *expect[i], n[i],
                 window_commands(env.ctrl, windows[first + i]));
  }
  return static_cast<int>(bench.errors());
}

// ACC WRITTEN IN A WINDOW
// ACC written while tracking window k is open is sampled at the edge after
// its fall, so it already acts on the accumulation of window k. The tracking
// reference takes the new value before it checks window k, and TRK_EDGE,
// the working codes and the probe points of every later window must agree
// with it. The values include 0 and 12, which act as 1 and 8.
PMR_TEST(regs_acc_in_window) {
  MissionConfig cfg;
  MissionEnv env(args.seed, cfg);
  Bench &bench = env.bench;
  draw_models(env.bank, 1.0, false, cfg.sample_log2, env.rng);
  env.power_on();
  env.configure();
  if (!env.boot()) return env.finish();
  env.start_tracking();
  env.run(12 * cfg.interval);

  const unsigned values[] = {1, 8, 0, 12, 2};
  for (unsigned acc : values) {
    // The write goes in at the start of a window, never at the end of one,
    // and every window before it has been checked.
    env.run(1);
    for (unsigned cycle = 0; env.watch.open() && cycle < 4 * cfg.interval;
         cycle++)
      env.run(1);
    for (unsigned cycle = 0; !env.watch.open() && cycle < 4 * cfg.interval;
         cycle++)
      env.run(1);
    if (!env.watch.open()) {
      bench.error("no window opened for ACC %u", acc);
      break;
    }
    env.cfg.settings.acc = acc;
    env.ref.settings.acc = acc;
    bench.apb_write(PMR_TRK_CFG, env.ref.settings.trk_cfg(true, cfg.recover));
    if (!env.watch.open())
      bench.error("the window closed before the ACC %u write", acc);
    uint64_t window = env.windows;
    env.run(8 * cfg.interval);
    bench.info("ACC %u written in window %llu, %u windows checked since",
               acc, static_cast<unsigned long long>(window),
               env.windows - static_cast<unsigned>(window));
  }
  return env.finish();
}

// EARLY DROP IN A RETRAIN SLOT
// maint_ack falls while the read eye of a retrain holds the DRAM in MPR mode.
// WIN_DROP and RETRY are raised, the restore window sends MPR_EXIT and
// nothing else, and the retrain still ends with RETRAIN_OK.
PMR_TEST(regs_drop_in_slot) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  start(env, 3 * kTrainBoot, Setup::kMission);
  bench.apb_write(PMR_TRK_INTERVAL, 1000);
  DropPlan drop;
  drop.event = DROP_MPR;
  drop.delay = 3;
  env.ctrl.drops.push_back(drop);
  bench.apb_write(PMR_TRK_CFG, PMR_TRK_CFG_RESET | PMR_TRK_TRACK_EN);
  bench.apb_write(PMR_STICKY, PMR_STK_ALL);
  bench.apb_write(PMR_CTRL, kAllEnables | PMR_CTRL_RETRAIN |
                                PMR_CTRL_RETRAIN_LANES(1u << 1));
  if (!bench.run_until([&]() { return env.sticky() & PMR_STK_RETRAIN_OK; },
                       600000))
    bench.error("no RETRAIN_OK");
  uint32_t sticky = env.sticky();
  if (!(sticky & PMR_STK_WIN_DROP) || !(sticky & PMR_STK_RETRY))
    bench.error("STICKY 0x%04x, expected WIN_DROP and RETRY", sticky);

  const std::vector<WindowRecord> &windows = env.ctrl.windows;
  size_t dropped = windows.size();
  for (size_t i = 0; i < windows.size(); i++)
    if (windows[i].early) {
      dropped = i;
      break;
    }
  if (dropped + 1 >= windows.size()) {
    bench.error("no window dropped in MPR mode, or no restore window after it");
    return static_cast<int>(bench.errors());
  }
  std::vector<std::pair<int, int>> restore =
      window_commands(env.ctrl, windows[dropped + 1]);
  std::vector<std::pair<int, int>> want = {{ctrl::kMprExit, 0}};
  if (restore != want) {
    std::string text;
    for (auto &c : restore)
      text += " " + std::to_string(c.first) + "/" + std::to_string(c.second);
    bench.error("restore window sent (opcode/pattern)%s, expected MPR_EXIT "
                "alone",
                text.c_str());
  }
  return static_cast<int>(bench.errors());
}

// APB IN THE FIRST CYCLES AFTER EACH RESET
// Edges are counted from the release, edge 1 being the first after it, and
// edges inside the reset count up to 0. After rst_n or por_n pready is low at
// every edge up to and including edge 3, and an access held by the reset
// completes at edge 4. tone_rst_n does not touch the bus.
PMR_TEST(regs_apb_after_reset) {
  RegEnv env(args.seed, kToneMhz);
  Bench &bench = env.bench;
  Vpmr_top *top = bench.top;
  start(env, 40000, Setup::kPowerOn);
  const char *names[] = {"rst_n", "por_n", "tone_rst_n"};
  auto set_reset = [&](int kind, bool level) {
    if (kind == 0) bench.set_rst_n(level);
    if (kind == 1) bench.set_por_n(level);
    if (kind == 2) bench.set_tone_rst_n(level);
  };

  for (int kind = 0; kind < 3; kind++) {
    bool controller = kind != 2;
    for (int variant = 0; variant < 10; variant++) {
      bool write = variant & 1;
      int setup_end = variant / 2;  // 0: setup and first access edge inside
      std::string what = std::string(names[kind]) +
                         (write ? " write" : " read") +
                         (setup_end == 0
                              ? " begun inside the reset"
                              : ", setup ending at edge " +
                                    std::to_string(setup_end));
      int edge = -4;
      auto tick = [&]() {
        bench.run_clk(1);
        edge++;
        if (controller && edge <= 3 && env.watch.pready_level)
          bench.error("%s: pready high at edge %d", what.c_str(), edge);
      };
      auto setup = [&]() {
        top->psel = 1;
        top->penable = 0;
        top->pwrite = write;
        top->paddr = PMR_SETTLE;
        top->pwdata = write ? 7 : 0;
      };

      bench.apb_write(PMR_SETTLE, 9);
      bench.run_clk(5);
      set_reset(kind, false);
      bool ready = false;
      if (setup_end == 0) {
        tick();
        tick();
        setup();
        tick();
        top->penable = 1;
        tick();
        ready = env.watch.ready;
        set_reset(kind, true);
      } else {
        while (edge < 0) tick();
        set_reset(kind, true);
        while (edge < setup_end - 1) tick();
        setup();
        tick();
        top->penable = 1;
      }
      while (!ready && edge < 16) {
        tick();
        ready = env.watch.ready;
      }
      bool error = env.watch.error;
      uint32_t data = env.watch.data;
      top->psel = 0;
      top->penable = 0;
      top->pwrite = 0;
      bench.run_clk(2);

      int expect_edge = setup_end + 1;
      if (controller && expect_edge < 4) expect_edge = 4;
      if (!controller && setup_end == 0) expect_edge = 0;
      bench.info("%s: completed at edge %d", what.c_str(), edge);
      if (!ready)
        bench.error("%s: no pready up to edge 16", what.c_str());
      else if (edge != expect_edge)
        bench.error("%s: completed at edge %d, expected edge %d", what.c_str(),
                    edge, expect_edge);
      if (error) bench.error("%s: pslverr", what.c_str());
      uint32_t expect = write ? 7 : (controller ? 2 : 9);
      if (!write && data != expect)
        bench.error("%s: SETTLE read 0x%x, expected 0x%x", what.c_str(), data,
                    expect);
      uint32_t value = bench.apb_read(PMR_SETTLE);
      if (value != expect)
        bench.error("%s: SETTLE 0x%x afterwards, expected 0x%x", what.c_str(),
                    value, expect);
      bench.run_clk(8);
    }
  }
  return static_cast<int>(bench.errors());
}
