#include <cmath>
#include <cstdio>
#include <functional>
#include <random>

#include "../../sw/pmr_regs.h"
#include "Vpmr_top.h"
#include "cal_env.h"
#include "reset_boot.h"
#include "train_env.h"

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

namespace {

const int kShortCalLog2 = 7;
const uint64_t kShortCalBoot = 400000;
const uint32_t kLargeSettle = 255;
const uint64_t kCutFirst = 2000;    // cut of the short window, cycles into TONE
const uint64_t kCutSpread = 8000;
const double kCountSlack = 2.0;

}  // namespace

// BOOT IN THE FIRST ACCESS CYCLE AFTER A RESET
// A clean boot of 128 samples on ideal interpolators comes first. Then
// CTRL.BOOT is written in the first access cycle after rst_n alone, and
// again after a power-on that releases all three resets together. No
// setting that the boot holds from the rise of BUSY can be written before
// it, so both boots calibrate at the reset settings (16,384 samples, QMAX
// 256, start index 0). Even seeds write SETTLE to 255 in the access after
// the BOOT write, which the next move of each interpolator takes. Each boot
// must reach DONE against the calibration reference with BOOT_DONE alone in
// STICKY and all 13 tables valid. The bound checkers watch the hand-over
// of the interpolators to the calibration. Printed: the edges from the
// release to the BOOT write, to the first poll in TONE and to the first
// poll past it. With --quick the power-on boot is left out.
PMR_TEST(boot_first_cycle) {
  std::mt19937_64 rng(args.seed);
  BenchConfig config;
  config.seed = args.seed;
  config.tone_mhz = kToneMhz;
  CalEnv env(config, rng());
  Bench &b = env.bench;
  for (int pi = 0; pi < PiBank::kPiNum; pi++) env.bank.make_ideal(pi);
  uint32_t settle = args.seed % 2 ? 0 : kLargeSettle;
  pmr_set_watchdog(kShortCalBoot + 2 * (kResetCalBoot + kToneCheckCycles));

  // clean earlier boot
  b.power_on();
  env.ref.sample_log2 = kShortCalLog2;
  env.ref.qmax = kQmaxLong;
  for (int pi = 0; pi < PiBank::kPiNum; pi++)
    env.start_index[pi] = int(rng() % 128);
  env.configure();
  env.start_boot(0);
  if (env.wait_done(kShortCalBoot)) {
    BootExpect expect;
    BootOutcome out;
    env.check_boot(expect, out);
    if (out.valid != PMR_PI_MASK)
      b.error("earlier boot: TABLE_VALID 0x%04x", out.valid);
  }
  env.ref = calref::Config();
  for (int pi = 0; pi < PiBank::kPiNum; pi++) env.start_index[pi] = 0;

  // rst_n alone
  b.set_rst_n(false);
  b.run_clk(4);
  FirstBoot times =
      boot_at_release(env, "rst_n", [&]() { b.set_rst_n(true); }, settle);
  check_reset_boot(env, "rst_n", times);
  if (args.quick) return int(b.errors());

  // power-on
  b.set_por_n(false);
  b.set_rst_n(false);
  b.set_tone_rst_n(false);
  b.run_clk(4);
  uint64_t tone_target = b.tone_cycles + 4;
  while (b.tone_cycles < tone_target) b.step();
  times = boot_at_release(env, "por_n",
                  [&]() {
                    b.set_tone_rst_n(true);
                    b.set_rst_n(true);
                    b.set_por_n(true);
                  },
                  settle);
  check_reset_boot(env, "por_n", times);
  return int(b.errors());
}

// SHORT RST_N PULSE IN THE FIRST SHORT WINDOW
// After power-on a boot at the reset settings is written, and its first
// short window is cut 2,000 to 10,000 cycles into TONE by a pulse of rst_n
// of 1, 2 or 3 clk cycles by seed, then after a second power-on by a pulse
// that holds no rising clk edge. Both are shorter than three tone periods.
// CTRL.BOOT is written in the first access cycle after each pulse, so the
// new boot runs at the reset settings. Odd seeds use the 77.3 MHz tone and
// even seeds 42 MHz, whose whole short window fails the reset band, since
// no raised BAND_MAX can reach a boot written that early. The check of TONE
// counts a window of exactly 2^16 tone cycles, so the new boot must judge
// its own window: TONE lasts at least one short window from the BOOT write,
// TONE_SHORT lies within two of the ideal as TONE ends and in DONE, and the
// verdicts, tables and calibration follow that count
// (BOOT_DONE alone and 13 valid tables at 77.3 MHz, BOOT_DONE and
// TONE_BAND and no valid table at 42 MHz). With --quick only the pulse of
// whole cycles is run.
PMR_TEST(boot_after_short_reset) {
  std::mt19937_64 rng(args.seed);
  BenchConfig config;
  config.seed = args.seed;
  config.tone_mhz = args.seed % 2 ? kToneMhz : kLowToneMhz;
  CalEnv env(config, rng());
  Bench &b = env.bench;
  for (int pi = 0; pi < PiBank::kPiNum; pi++) env.bank.make_ideal(pi);
  int pulses = args.quick ? 1 : 2;
  pmr_set_watchdog(uint64_t(pulses) * (kResetCalBoot + 2 * kToneCheckCycles));
  unsigned pulse_cycles = 1 + unsigned((args.seed + 2) % 3);
  const double ideal = short_ideal(b);
  b.info("tone %.1f MHz, ideal short count %.2f", config.tone_mhz, ideal);

  for (int pulse = 0; pulse < pulses; pulse++) {
    char when[64];
    if (pulse == 0)
      std::snprintf(when, sizeof when, "pulse of %u clk cycles", pulse_cycles);
    else
      std::snprintf(when, sizeof when, "pulse within a clk cycle");

    // boot from IDLE with the tone present
    uint64_t cut = kCutFirst + rng() % kCutSpread;
    if (!boot_into_tone(env, when, cut)) break;

    // run_clk stops just after a rising clk edge, so one step ends on a
    // falling clk edge or a tone edge and the pulse holds no rising clk edge
    double fall_ps = b.now_ps;
    b.set_rst_n(false);
    if (pulse == 0)
      b.run_clk(pulse_cycles);
    else
      b.step();
    double width_ns = (b.now_ps - fall_ps) / 1000.0;
    b.info("%s: rst_n low for %.2f ns, %.2f tone periods, %llu cycles into "
           "TONE",
           when, width_ns, width_ns * config.tone_mhz / 1000.0,
           (unsigned long long)cut);

    // new boot
    FirstBoot times = boot_at_release(
        env, when, [&]() { b.set_rst_n(true); }, 0);
    if (times.left &&
        double(times.left - times.write) < ideal - kCountSlack)
      b.error("%s: TONE left %llu cycles after the BOOT write, a short window "
              "takes %.2f",
              when, (unsigned long long)(times.left - times.write), ideal);
    check_reset_boot(env, when, times);
  }
  return int(b.errors());
}
