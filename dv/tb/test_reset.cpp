#include <cstdio>
#include <random>

#include "../../sw/pmr_regs.h"
#include "Vpmr_top.h"
#include "cal_env.h"

namespace {

const int kWalkSettle = 8;        // about 13 cycles from strobe to strobe
const int kCutOffsets = 16;
const uint64_t kShortBoot = 400000;
const uint64_t kWalkBoot = 40000;

// reset values of the read-write registers
struct RegReset {
  uint32_t addr;
  uint32_t value;
  uint32_t other;  // a legal non-reset value
};

const RegReset kRwRegs[] = {
    {PMR_CTRL, 0x700, 0x100},
    {PMR_IRQ_EN, 0x000, 0x1FF},
    {PMR_SETTLE, 2, 9},
    {PMR_CAL_CFG, 0x400E, 0x3206},
    {PMR_BAND_MIN, 62415, 62000},
    {PMR_BAND_MAX, 74898, 75500},
    {PMR_RATIO_QMAX, 0x80100, 0x40008},
    {PMR_RATIO_LIMIT, 655, 600},
    {PMR_LOST_LIMIT, 64, 100},
    {PMR_START_CODE(0), 0, 0x01020304},
    {PMR_START_CODE(4), 0, 0x05060708},
    {PMR_START_CODE(8), 0, 0x090A0B0C},
    {PMR_START_CODE(12), 0, 0x0D},
    {PMR_TBL_SEL, 0, 5},
    {PMR_TRN_CFG, 0x40405, 0x30303},
    {PMR_TRN_LAT, 0x082004, 0x061805},
    {PMR_SWEEP, 0x8000, 0x4010},
};

void check_reset_values(Bench &bench, const char *after) {
  for (const RegReset &reg : kRwRegs) {
    uint32_t value = bench.apb_read(reg.addr);
    if (value != reg.value)
      bench.error("after %s: register 0x%03x reads 0x%08x, reset value 0x%08x",
                  after, reg.addr, value, reg.value);
  }
  if (bench.apb_read(PMR_ID) != PMR_ID_VALUE)
    bench.error("after %s: ID wrong", after);
  uint32_t status = bench.apb_read(PMR_STATUS);
  if (PMR_STATUS_STATE(status) != PMR_BOOT_IDLE ||
      (status & (PMR_STATUS_BUSY | PMR_STATUS_INIT_DONE)))
    bench.error("after %s: STATUS 0x%08x, expected IDLE", after, status);
  uint32_t checks[] = {PMR_TABLE_VALID, PMR_PARITY_PI};
  for (uint32_t addr : checks)
    if (bench.apb_read(addr) != 0)
      bench.error("after %s: register 0x%03x not 0", after, addr);
  if (bench.top->init_done) bench.error("after %s: init_done high", after);
  if (bench.top->irq) bench.error("after %s: irq high", after);
}

void write_other_values(Bench &bench) {
  for (const RegReset &reg : kRwRegs)
    if (reg.addr != PMR_CTRL) bench.apb_write(reg.addr, reg.other);
}

}  // namespace

// RST_N AT EVERY CYCLE OF AN UPDATE
PMR_TEST(reset_walk_cut) {
  std::mt19937_64 rng(args.seed);
  BenchConfig cfg;
  cfg.seed = args.seed;
  CalEnv env(cfg, rng());
  Bench &bench = env.bench;
  int offsets = args.quick ? 4 : kCutOffsets;
  pmr_set_watchdog(offsets * (2 * kWalkBoot + 1000) + 10000);
  random_models(env.bank, 1.0, rng);

  // with the tone domain held in reset every boot goes straight to START
  bench.power_on();
  bench.set_tone_rst_n(false);
  for (int offset = 0; offset < offsets; offset++) {
    // a recalibration is refused while the tone is lost, so every walk to
    // be cut starts from a boot out of reset
    if (bench.top->init_done) {
      bench.set_rst_n(false);
      bench.run_clk(3);
      bench.set_rst_n(true);
      bench.run_clk(6);
    }
    for (int pi = 0; pi < PiBank::kPiNum; pi++)
      env.start_index[pi] = offset % 2 ? 28 : 100;
    env.configure(kWalkSettle);
    env.start_boot(0);
    uint64_t first = env.bank.strobes(0);
    if (!bench.run_until([&]() { return env.bank.strobes(0) >= first + 3; },
                         kWalkBoot)) {
      bench.error("offset %d: walk did not start", offset);
      break;
    }
    bench.run_clk(offset);
    if (offset % 3 == 2) bench.step();  // off the clk edge
    bench.set_rst_n(false);
    int cut_code = env.bank.taken_code(0);
    bench.run_clk(3);
    bench.set_rst_n(true);
    bench.run_clk(6);
    if (env.state() != PMR_BOOT_IDLE)
      bench.error("offset %d: state not IDLE after rst_n", offset);

    // a new boot walks every interpolator back to index 0
    for (int pi = 0; pi < PiBank::kPiNum; pi++) env.start_index[pi] = 0;
    env.start_boot(0);
    env.wait_done(kWalkBoot);
    BootExpect expect;
    expect.tone_lost = true;
    BootOutcome out;
    env.check_boot(expect, out);
    bench.info("offset %d: cut at pi 0 code %d, %llu strobes", offset,
               cut_code,
               static_cast<unsigned long long>(env.bank.strobes(0) - first));
  }
  return static_cast<int>(bench.errors());
}

// TONE RESET AND LOST TONE IN CALIBRATION
PMR_TEST(tone_reset_in_cal) {
  std::mt19937_64 rng(args.seed);
  calref::Config ref;
  ref.sample_log2 = 6;
  ref.qmax = 8;
  BenchConfig cfg;
  cfg.seed = args.seed;
  cfg.tone_mhz = pick_tone(ref, cfg.clk_mhz, rng);
  CalEnv env(cfg, rng());
  env.ref = ref;
  Bench &bench = env.bench;
  pmr_set_watchdog(3 * kShortBoot);
  random_models(env.bank, 1.0, rng);
  bench.power_on();

  // tone_rst_n alone, then a stopped tone, each in the sweep
  for (int round = 0; round < 2; round++) {
    env.configure();
    env.start_boot(0);
    if (!env.wait_state(PMR_BOOT_CAL, kShortBoot)) {
      bench.error("round %d: CAL not reached", round);
      break;
    }
    bench.run_clk(2000 + rng() % 2000);
    int results = env.probe.result_count();
    if (round == 0) {
      bench.set_tone_rst_n(false);
      bench.run_clk(20);
      bench.set_tone_rst_n(true);
    } else {
      env.bank.set_tone_running(false);
      bench.run_clk(400);
      env.bank.set_tone_running(true);
    }
    bench.info("round %d: tone taken away after %d results", round, results);
    env.wait_done(kShortBoot);
    BootExpect expect;
    expect.tone_lost = true;
    BootOutcome out;
    env.check_boot(expect, out);
    if (bench.apb_read(PMR_STATUS) & PMR_STATUS_TONE_LOST)
      bench.error("round %d: STATUS.TONE_LOST live at the end", round);
    bench.apb_write(PMR_STICKY, 0x1FF);
  }

  // the tone back, a clean boot
  env.configure();
  env.start_boot(0);
  env.wait_done(kShortBoot);
  BootExpect expect;
  BootOutcome out;
  env.check_boot(expect, out);
  return static_cast<int>(bench.errors());
}

// RST_N ALONE IN CALIBRATION
PMR_TEST(rst_in_cal) {
  std::mt19937_64 rng(args.seed);
  calref::Config ref;
  ref.sample_log2 = 6;
  ref.qmax = 8;
  BenchConfig cfg;
  cfg.seed = args.seed;
  cfg.tone_mhz = pick_tone(ref, cfg.clk_mhz, rng);
  CalEnv env(cfg, rng());
  env.ref = ref;
  Bench &bench = env.bench;
  pmr_set_watchdog(3 * kShortBoot);
  random_models(env.bank, 1.0, rng);
  bench.power_on();

  env.configure();
  write_other_values(bench);
  env.start_boot(0);
  if (!env.wait_state(PMR_BOOT_CAL, kShortBoot))
    bench.error("CAL not reached");
  bench.run_clk(1000 + rng() % 3000);
  bench.set_rst_n(false);
  bench.run_clk(4);
  bench.set_rst_n(true);
  bench.run_clk(8);
  check_reset_values(bench, "rst_n in CAL");
  uint32_t sticky = bench.apb_read(PMR_STICKY);
  if (sticky != 0) bench.error("STICKY 0x%03x after rst_n, expected 0", sticky);

  // a new boot from the codes left by the cut sweep
  env.configure();
  env.start_boot(0);
  env.wait_done(kShortBoot);
  BootExpect expect;
  BootOutcome out;
  env.check_boot(expect, out);
  return static_cast<int>(bench.errors());
}

// APB IN THE FIRST CYCLE AFTER EACH RESET
PMR_TEST(apb_after_reset) {
  BenchConfig cfg;
  cfg.seed = args.seed;
  CalEnv env(cfg, args.seed);
  Bench &bench = env.bench;
  pmr_set_watchdog(20000);
  bench.power_on();
  const char *names[] = {"rst_n", "por_n", "tone_rst_n"};

  for (int kind = 0; kind < 3; kind++) {
    for (int access = 0; access < 2; access++) {
      bench.apb_write(PMR_SETTLE, 9);
      bench.run_clk(5);
      bool controller = kind != 2;
      if (kind == 0) bench.set_rst_n(false);
      if (kind == 1) bench.set_por_n(false);
      if (kind == 2) bench.set_tone_rst_n(false);
      bench.run_clk(4);
      if (kind == 0) bench.set_rst_n(true);
      if (kind == 1) bench.set_por_n(true);
      if (kind == 2) bench.set_tone_rst_n(true);

      // the setup cycle is the first cycle after the release
      bool slverr = false;
      uint32_t expect_settle = controller ? 2 : 9;
      uint32_t value = 0;
      if (access == 0) {
        value = bench.apb_read(PMR_SETTLE, &slverr);
      } else {
        bench.apb_write(PMR_SETTLE, 7, &slverr);
        expect_settle = 7;
      }
      unsigned cycles = bench.apb_cycles;
      bench.info("%s: %s in the first cycle after release took %u access "
                 "cycles",
                 names[kind], access ? "write" : "read", cycles);
      if (slverr) bench.error("%s: pslverr on SETTLE", names[kind]);
      if (controller && (cycles < 2 || cycles > 6))
        bench.error("%s: %u access cycles, pready must stay low over the "
                    "release",
                    names[kind], cycles);
      if (!controller && cycles != 1)
        bench.error("%s: %u access cycles, expected 1", names[kind], cycles);
      if (access == 0 && value != expect_settle)
        bench.error("%s: SETTLE 0x%x, expected 0x%x", names[kind], value,
                    expect_settle);
      if (access == 1) {
        value = bench.apb_read(PMR_SETTLE);
        if (value != expect_settle)
          bench.error("%s: SETTLE 0x%x after the write, expected 0x%x",
                      names[kind], value, expect_settle);
      }
      if (bench.apb_read(PMR_ID) != PMR_ID_VALUE)
        bench.error("%s: ID wrong", names[kind]);
      if (bench.apb_cycles != 1)
        bench.error("%s: ID read took %u access cycles", names[kind],
                    bench.apb_cycles);
      bench.run_clk(8);
    }
  }

  // a CTRL write without BOOT changes the enables and starts nothing
  bench.apb_write(PMR_CTRL, PMR_CTRL_RDEYE_EN);
  bench.run_clk(10);
  uint32_t status = bench.apb_read(PMR_STATUS);
  if (PMR_STATUS_STATE(status) != PMR_BOOT_IDLE || (status & PMR_STATUS_BUSY))
    bench.error("CTRL write without BOOT left STATUS 0x%08x", status);
  if (bench.apb_read(PMR_CTRL) != PMR_CTRL_RDEYE_EN)
    bench.error("CTRL does not read back its enables");
  return static_cast<int>(bench.errors());
}
