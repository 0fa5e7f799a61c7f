#include <cmath>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "../../sw/pmr_regs.h"
#include "../models/ctrl_model.h"
#include "../ref/cal_ref.h"
#include "Vpmr_top.h"
#include "bench.h"
#include "drop_bench.h"
#include "mission_env.h"
#include "pmr_fields.h"
#include "train_env.h"

using namespace drop_bench;

namespace {

const uint32_t kNoState = ~0u;
const uint64_t kPlainBoot = 600000;   // a boot with no training state
const uint64_t kRecheckBound = 400000;
const unsigned kResetHold = 4;
const unsigned kResetLog2 = 8;  // calibration of the boot after the reset
const unsigned kResetQmax = 16;
const unsigned kFinishHold = 200;  // grant of the first FINISH exit
const unsigned kPortBudget = 40;
const uint32_t kWideBudget = PMR_WDOG_BUDGET_MASK;
const unsigned kAfterDone = 1000;  // application traffic after the boot

int opcode(uint8_t cmd) { return cmd & 0xF; }

// COMMANDS AT THE PORTS
// Every command taken and every new request, with two views of the modes.
// The DRAM's own mode follows the commands taken alone, because a reset of
// the block does not reset the DRAM. It is kept beside the DRAM model's
// mode, which must agree with it. The modes that may be open, which FINISH
// must close, also count as open after every reset of rst_n or por_n.
struct PortCommand {
  uint64_t edge = 0;
  uint8_t cmd = 0;
};

struct ModeState {
  bool mpr = false;
  bool wl = false;
  dram::Mode mode() const {
    return mpr ? dram::MODE_MPR : wl ? dram::MODE_WL : dram::MODE_NONE;
  }
  void take(uint8_t cmd) {
    int op = opcode(cmd);
    if (op == ctrl::kMprEnter) mpr = true;
    if (op == ctrl::kWlEnter) wl = true;
    if (op == ctrl::kMprExit) mpr = false;
    if (op == ctrl::kWlExit) wl = false;
  }
};

struct InitRise {
  uint64_t edge = 0;
  dram::Mode mode = dram::MODE_NONE;   // from the commands at the ports
  dram::Mode model = dram::MODE_NONE;  // the DRAM model's own
};

class PortLog : public Agent {
 public:
  explicit PortLog(const DramModel &dram) : dram(dram) {}

  std::vector<PortCommand> taken;
  std::vector<PortCommand> requests;
  std::vector<InitRise> rises;
  std::vector<uint64_t> falls;
  ModeState modes;  // the DRAM's mode
  ModeState owed;   // modes that may be open

  dram::Mode mode() const { return modes.mode(); }

  // the first rise of init_done after an edge, or nullptr
  const InitRise *rise_after(uint64_t edge) const {
    for (const InitRise &r : rises)
      if (r.edge > edge) return &r;
    return nullptr;
  }
  uint64_t fall_after(uint64_t edge) const {
    for (uint64_t f : falls)
      if (f > edge) return f;
    return 0;
  }

  void clk_after_edge(Bench &b) override {
    Vpmr_top *top = b.top;
    bool live = top->rst_n && top->por_n;
    if (!live) owed.mpr = owed.wl = true;
    bool granted = live && req_level && top->trn_gnt;
    if (granted) {
      taken.push_back({b.clk_cycles, cmd_level});
      modes.take(cmd_level);
      owed.take(cmd_level);
    }
    bool req = live && top->trn_req;
    if (req && (!req_level || granted || top->trn_cmd != cmd_level))
      requests.push_back({b.clk_cycles, top->trn_cmd});
    req_level = req;
    cmd_level = top->trn_cmd;

    bool init = top->init_done;
    if (init && !init_level) rises.push_back({b.clk_cycles, modes.mode(), dram.mode});
    if (!init && init_level) falls.push_back(b.clk_cycles);
    init_level = init;
  }

 private:
  const DramModel &dram;
  bool req_level = false;
  uint8_t cmd_level = 0;
  bool init_level = false;
};

// STATUS POLLS
// Each poll keeps the edge at which STATUS was sampled, so a poll shows the
// state that the block held in the cycle before that edge.
struct StatusPoll {
  uint64_t edge = 0;
  uint32_t status = 0;
  uint32_t state() const { return PMR_STATUS_STATE(status); }
};

class StatusTrace {
 public:
  std::vector<StatusPoll> polls;

  uint32_t read(Bench &b) {
    uint32_t status = b.apb_read(PMR_STATUS);
    polls.push_back({b.clk_cycles, status});
    return status;
  }

  // state of the first poll taken after an edge
  uint32_t after(uint64_t edge) const {
    for (const StatusPoll &p : polls)
      if (p.edge > edge) return p.state();
    return kNoState;
  }
  bool seen(uint32_t state, uint64_t from = 0) const {
    for (const StatusPoll &p : polls)
      if (p.edge >= from && p.state() == state) return true;
    return false;
  }
  // the states seen from an edge on, each run of equal states once, with
  // the edge of its first poll when asked
  std::string sequence(uint64_t from = 0, bool edges = false) const {
    std::string text;
    uint32_t last = kNoState;
    for (const StatusPoll &p : polls) {
      if (p.edge < from || p.state() == last) continue;
      last = p.state();
      if (!text.empty()) text += edges ? ", " : " ";
      text += std::to_string(last);
      if (edges) text += " at " + std::to_string(p.edge);
    }
    return text;
  }

  // Polls until STATUS shows DONE after BUSY was seen. each() runs after
  // every poll. False on the limit.
  bool until_done(Bench &b, uint64_t limit, const std::function<void(uint32_t)> &each = nullptr) {
    uint64_t end = b.clk_cycles + limit;
    bool running = false;
    while (b.clk_cycles < end) {
      uint32_t status = read(b);
      if (each) each(status);
      if (status & PMR_STATUS_BUSY) running = true;
      if (running && PMR_STATUS_STATE(status) == PMR_BOOT_DONE) return true;
    }
    return false;
  }
};

// A command in FINISH: the first poll after it shows FINISH, or DONE when it
// was the last of the boot.
bool in_finish(const StatusTrace &trace, const PortCommand &c) {
  uint32_t state = trace.after(c.edge);
  return state == PMR_BOOT_FINISH || state == PMR_BOOT_DONE;
}

std::string command_list(const std::vector<PortCommand> &list) {
  std::string text;
  for (const PortCommand &c : list) {
    char item[48];
    std::snprintf(item, sizeof item, "%s%s (0x%02x) at %llu", text.empty() ? "" : ", ",
                  ctrl::op_name(opcode(c.cmd)), c.cmd, (unsigned long long)c.edge);
    text += item;
  }
  return text.empty() ? "none" : text;
}

// FINISH AND THE RISE OF INIT_DONE
// The commands of a boot written at edge written that FINISH took, against
// the exits it owes for the modes open before it: MPR_EXIT when MPR mode may
// be open, then WL_EXIT when leveling mode may be, and init_done rising
// after both with the DRAM in neither mode. Commands of the boot outside
// FINISH are passed back in others.
struct FinishOutcome {
  std::vector<PortCommand> finish;
  std::vector<PortCommand> others;
  const InitRise *rise = nullptr;
};

FinishOutcome check_finish(Bench &b, const PortLog &ports, const StatusTrace &trace,
                           size_t from, uint64_t written, ModeState before,
                           const char *when) {
  FinishOutcome out;
  out.rise = ports.rise_after(written);
  if (!out.rise) {
    b.error("%s: init_done did not rise", when);
    return out;
  }
  for (size_t i = from; i < ports.taken.size(); i++) {
    const PortCommand &c = ports.taken[i];
    if (c.edge > out.rise->edge) break;
    if (in_finish(trace, c)) {
      out.finish.push_back(c);
    } else {
      out.others.push_back(c);
      before.take(c.cmd);
    }
  }

  std::vector<uint8_t> owed;
  if (before.mpr) owed.push_back(uint8_t(ctrl::kMprExit));
  if (before.wl) owed.push_back(uint8_t(ctrl::kWlExit));
  bool same = owed.size() == out.finish.size();
  for (size_t i = 0; same && i < owed.size(); i++) same = out.finish[i].cmd == owed[i];
  const char *open = before.mpr && before.wl ? "MPR and leveling mode"
                     : before.mpr            ? "MPR mode"
                     : before.wl             ? "leveling mode"
                                             : "no mode";
  const char *want = before.mpr && before.wl ? "MPR_EXIT then WL_EXIT"
                     : before.mpr            ? "MPR_EXIT alone"
                     : before.wl             ? "WL_EXIT alone"
                                             : "no command";
  b.info("%s: %s may be open ahead of FINISH, FINISH took %s, init_done rose at %llu", when,
         open, command_list(out.finish).c_str(), (unsigned long long)out.rise->edge);
  if (!same)
    b.error("%s: FINISH took %s, expected %s with %s that may be open", when,
            command_list(out.finish).c_str(), want, open);
  if (!out.finish.empty() && out.rise->edge <= out.finish.back().edge)
    b.error("%s: init_done rose at %llu, the last FINISH command was taken at %llu", when,
            (unsigned long long)out.rise->edge, (unsigned long long)out.finish.back().edge);
  if (out.rise->mode != dram::MODE_NONE)
    b.error("%s: init_done rose at %llu with the DRAM in %s", when,
            (unsigned long long)out.rise->edge, dram::mode_name(out.rise->mode));
  if (out.rise->model != dram::MODE_NONE)
    b.error("%s: init_done rose at %llu with the DRAM model in %s", when,
            (unsigned long long)out.rise->edge, dram::mode_name(out.rise->model));
  return out;
}

// A boot that ran no training state: STATUS showed none of WL, RDEYE and
// WREYE, and no command was taken outside FINISH.
void check_untrained(Bench &b, const StatusTrace &trace, const FinishOutcome &out,
                     uint64_t written, const char *when) {
  const uint32_t training[] = {PMR_BOOT_WL, PMR_BOOT_RDEYE, PMR_BOOT_WREYE};
  for (uint32_t state : training)
    if (trace.seen(state, written))
      b.error("%s: STATUS showed state %u in a boot with no training enable (states %s)", when,
              state, trace.sequence(written).c_str());
  if (!out.others.empty())
    b.error("%s: commands taken outside FINISH: %s", when, command_list(out.others).c_str());
}

// CALIBRATION AND START
// Every table valid, STICKY as given, and every interpolator on the raw code
// of its start index, settled, with it as working and last-good index.
void check_calibrated(TrainEnv &env, const int *start, uint32_t sticky_want, const char *when) {
  Bench &b = env.bench;
  uint32_t status = b.apb_read(PMR_STATUS);
  uint32_t sticky = b.apb_read(PMR_STICKY);
  uint32_t valid = b.apb_read(PMR_TABLE_VALID);
  b.info("%s: STATUS 0x%08x STICKY 0x%04x TABLE_VALID 0x%04x", when, status, sticky, valid);
  if (PMR_STATUS_STATE(status) != PMR_BOOT_DONE || !(status & PMR_STATUS_INIT_DONE) ||
      !b.top->init_done)
    env.fail("%s: STATUS 0x%08x, init_done %d, expected DONE", when, status, b.top->init_done);
  if (sticky != sticky_want)
    env.fail("%s: STICKY 0x%04x, expected 0x%04x", when, sticky, sticky_want);
  if (valid != PMR_PI_MASK) env.fail("%s: TABLE_VALID 0x%04x, every table passes", when, valid);

  env.read_tables();
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    uint32_t code = b.apb_read(PMR_CODE(pi));
    uint32_t work = b.apb_read(PMR_WORK(pi));
    const train_ref::Table &t = env.tables[pi];
    int raw = t.code[start[pi]];
    if (int(PMR_CODE_INDEX(code)) != start[pi] || int(PMR_CODE_RAW(code)) != raw ||
        PMR_CODE_RESIDUE(code) != t.residue[start[pi]] || !(code & PMR_CODE_SETTLED) ||
        (code & PMR_CODE_BUSY))
      env.fail("%s: CODE%d 0x%08x, start index %d is raw code %d residue %d, settled", when, pi,
               code, start[pi], raw, t.residue[start[pi]]);
    if (int(PMR_WORK_INDEX(work)) != start[pi] || int(PMR_GOOD_INDEX(work)) != start[pi])
      env.fail("%s: WORK%d 0x%08x, start index %d", when, pi, work, start[pi]);
    if (env.bank.taken_code(pi) != raw)
      env.fail("%s: pi %d holds raw code %d, start index %d is %d", when, pi,
               env.bank.taken_code(pi), start[pi], raw);
  }
}

// the tone of the training bench passes the short and the long checks at
// the given calibration, two counts either way
bool tone_passes(const Bench &b, unsigned log2n, unsigned qmax) {
  calref::Config c;
  c.sample_log2 = int(log2n);
  c.qmax = int(qmax);
  double ratio = b.cfg.clk_mhz / b.cfg.tone_mhz;
  long short_ideal = std::lround(std::ldexp(ratio, calref::kShortLog2));
  long long_ideal = std::lround(std::ldexp(ratio, calref::effective_log2(c.sample_log2) +
                                                      calref::kLongExtraLog2));
  for (long d = -2; d <= 2; d++)
    if (!calref::band_ok(uint32_t(short_ideal + d), c) ||
        !calref::short_ratio_ok(uint32_t(short_ideal + d), c) ||
        !calref::long_ratio_ok(uint32_t(long_ideal + d), c))
      return false;
  return true;
}

struct LaneFields {
  uint32_t rd[dram::kLanes] = {};
  uint32_t wr[dram::kLanes] = {};
};

LaneFields read_lanes(Bench &b) {
  LaneFields f;
  for (int l = 0; l < dram::kLanes; l++) {
    f.rd[l] = b.apb_read(PMR_LANE_RD(l));
    f.wr[l] = b.apb_read(PMR_LANE_WR(l));
  }
  return f;
}

void compare_lanes(TrainEnv &env, const LaneFields &before, const LaneFields &after,
                   const char *when) {
  for (int l = 0; l < dram::kLanes; l++)
    if (after.rd[l] != before.rd[l] || after.wr[l] != before.wr[l])
      env.fail("%s: lane %d LANE_RD 0x%08x LANE_WR 0x%08x, 0x%08x 0x%08x before a boot that "
               "skips every training state",
               when, l, after.rd[l], after.wr[l], before.rd[l], before.wr[l]);
}

// Boot with no training enable: CTRL written to 0, then BOOT alone. Runs to
// DONE and checks FINISH, the states and the calibration.
struct PlainBoot {
  uint64_t written = 0;
  FinishOutcome out;
  bool done = false;
};

PlainBoot plain_boot(TrainEnv &env, PortLog &ports, StatusTrace &trace, const char *when,
                     uint32_t sticky_want = PMR_STK_BOOT_DONE) {
  Bench &b = env.bench;
  PlainBoot run;
  env.configure();
  b.apb_write(PMR_CTRL, 0);
  b.apb_write(PMR_STICKY, PMR_STK_ALL);
  LaneFields before = read_lanes(b);
  ModeState owed = ports.owed;
  size_t from = ports.taken.size();
  env.ctrl.clear_log();
  b.apb_write(PMR_CTRL, PMR_CTRL_BOOT);
  run.written = b.clk_cycles;
  run.done = trace.until_done(b, kPlainBoot);
  if (!run.done) {
    env.fail("%s: no DONE %llu cycles after CTRL.BOOT (states %s)", when,
             (unsigned long long)kPlainBoot, trace.sequence(run.written).c_str());
    return run;
  }
  b.info("%s: states %s", when, trace.sequence(run.written).c_str());
  run.out = check_finish(b, ports, trace, from, run.written, owed, when);
  check_untrained(b, trace, run.out, run.written, when);
  check_calibrated(env, env.cfg.start, sticky_want, when);
  compare_lanes(env, before, read_lanes(b), when);
  return run;
}

// A boot with all three training states, checked against the training
// reference, and its FINISH, which owes nothing after runs that all ended.
void trained_boot(TrainEnv &env, PortLog &ports, StatusTrace &trace, const char *when) {
  Bench &b = env.bench;
  env.cfg.wl_en = env.cfg.rd_en = env.cfg.wr_en = true;
  env.configure();
  ModeState owed = ports.owed;
  size_t from = ports.taken.size();
  env.on_state = [&](uint32_t state) { trace.polls.push_back({b.clk_cycles, state}); };
  env.start_boot();
  uint64_t written = b.clk_cycles;
  BootFigures figures = env.wait_done();
  env.on_state = nullptr;
  env.check(figures);
  if (!figures.done) return;
  b.info("%s: states %s", when, trace.sequence(written).c_str());
  check_finish(b, ports, trace, from, written, owed, when);
}

// rst_n once a number of reads or pulses of the run have been taken after
// its enter command
struct CutPoint {
  int enter = ctrl::kMprEnter;
  int read = ctrl::kMprRead;
  unsigned reads = 0;
};

}  // namespace

// RST_N IN A TRAINING MODE, THEN A BOOT WITHOUT TRAINING
// A boot with all three training enables is cut by rst_n alone in the read
// eye, in MPR mode: seed 1 just after MPR_ENTER, seed 2 at a point in the
// middle of the sweep, seed 4 after its last MPR_READ and before its
// MPR_EXIT, other seeds at a random point. Seed 3 cuts leveling after
// WL_ENTER instead. A read of CTRL is set up in the first cycle after the
// release: pready stays low up to edge 3, so it completes at edge 4 or
// later, without pslverr and with the reset value. CTRL is then written to
// 0 and to BOOT, with 256 samples and a long-window QMAX of 16. Calibration
// and START must pass, no training state may run, FINISH must take exactly
// MPR_EXIT and then WL_EXIT, and init_done must rise after both with the
// DRAM, whose mode a reset of the block leaves alone, in neither mode. The
// DRAM model must hold the mode of the cut after the release, so its own
// check at the rise of init_done covers the case too.
PMR_TEST(boot_exit_reset) {
  TrainEnv env(args.seed, default_ctrl());
  Bench &b = env.bench;
  env.dram.randomize(16, 40, 16, 40);
  PortLog ports(env.dram);
  b.add_agent(&ports);
  StatusTrace trace;

  // CUT POINT
  CutPoint cut;
  bool leveling = args.seed % 3 == 0;
  unsigned per_point = leveling ? env.cfg.wl_votes : env.cfg.reads;
  unsigned total = unsigned(env.cfg.sweep.count) * per_point;
  if (leveling) {
    cut.enter = ctrl::kWlEnter;
    cut.read = ctrl::kWlPulse;
  }
  if (args.seed == 1)
    cut.reads = 0;
  else if (args.seed == 2)
    cut.reads = per_point * unsigned(48 + b.rng() % 32) + unsigned(b.rng() % per_point);
  else if (args.seed == 4)
    cut.reads = total;
  else
    cut.reads = unsigned(b.rng() % (total + 1));
  unsigned late = unsigned(b.rng() % 3);
  b.info("cut after %s and %u of the %u %s of the run, %u cycles later",
         ctrl::op_name(cut.enter), cut.reads, total, ctrl::op_name(cut.read), late);

  b.power_on();
  env.configure();
  env.start_boot();
  size_t cursor = ports.taken.size();
  bool entered = false;
  unsigned reads = 0;
  bool reached = b.run_until(
      [&] {
        for (; cursor < ports.taken.size(); cursor++) {
          int op = opcode(ports.taken[cursor].cmd);
          if (op == cut.enter) entered = true;
          if (entered && op == cut.read) reads++;
        }
        return entered && reads >= cut.reads;
      },
      kBootTimeout);
  if (!reached) {
    env.fail("the boot never took %s and %u %s", ctrl::op_name(cut.enter), cut.reads,
             ctrl::op_name(cut.read));
    return env.finish();
  }
  b.run_clk(late);
  dram::Mode open = leveling ? dram::MODE_WL : dram::MODE_MPR;
  if (ports.mode() != open) {
    env.fail("the DRAM in %s at the cut, expected %s", dram::mode_name(ports.mode()),
             dram::mode_name(open));
    return env.finish();
  }
  uint32_t state = trace.read(b);
  b.info("rst_n at cycle %llu in state %u with the DRAM in %s, %u %s taken",
         (unsigned long long)b.clk_cycles, PMR_STATUS_STATE(state), dram::mode_name(ports.mode()),
         reads, ctrl::op_name(cut.read));
  b.set_rst_n(false);
  b.run_clk(kResetHold);
  b.set_rst_n(true);

  // APB IN THE FIRST CYCLE AFTER THE RELEASE
  bool slverr = false;
  uint32_t control = b.apb_read(PMR_CTRL, &slverr);
  unsigned cycles = b.apb_cycles;
  b.info("CTRL read set up in the first cycle after the release: %u access cycles", cycles);
  if (slverr) env.fail("CTRL read after the release completed with pslverr");
  if (control != PMR_CTRL_RESET)
    env.fail("CTRL 0x%08x after the release, reset value 0x%08x", control, PMR_CTRL_RESET);
  if (cycles < 3)
    env.fail("CTRL read after the release completed at edge %u, edge 4 at the earliest",
             cycles + 1);
  if (cycles > 6)
    env.fail("CTRL read after the release took %u access cycles", cycles);
  uint32_t status = b.apb_read(PMR_STATUS);
  if (PMR_STATUS_STATE(status) != PMR_BOOT_IDLE ||
      (status & (PMR_STATUS_BUSY | PMR_STATUS_INIT_DONE)) || b.top->init_done)
    env.fail("STATUS 0x%08x after the release, expected IDLE", status);

  // BOOT WITHOUT TRAINING
  env.sample_log2 = kResetLog2;
  env.qmax_long = kResetQmax;
  if (!tone_passes(b, kResetLog2, kResetQmax))
    env.fail("the tone of %.3f MHz fails the tone checks at %u samples and QMAX %u", b.cfg.tone_mhz,
             1u << kResetLog2, kResetQmax);
  random_starts(env);
  b.info("DRAM in %s after the release, DRAM model in %s", dram::mode_name(ports.mode()),
         dram::mode_name(env.dram.mode));
  if (env.dram.mode != ports.mode())
    env.fail("DRAM model in %s after the release, the commands at the ports left %s",
             dram::mode_name(env.dram.mode), dram::mode_name(ports.mode()));
  plain_boot(env, ports, trace, "boot after rst_n");
  return env.finish();
}

// FINISH OF THE FIRST BOOT AFTER POR_N
// The first boot after por_n runs no training state (CTRL 0, then BOOT) and
// must take MPR_EXIT and then WL_EXIT in FINISH and no other command, with
// init_done rising after both. A boot with training is then written as a
// recalibration, and after it a recalibration with CTRL 0: neither may take
// a command in FINISH, and the second none at all. Seed 2 runs the boot
// with training first after por_n, then the recalibration with CTRL 0, and
// then por_n and the boot with CTRL 0 again.
PMR_TEST(boot_exit_first) {
  TrainEnv env(args.seed, default_ctrl());
  Bench &b = env.bench;
  env.dram.randomize(16, 40, 16, 40);
  PortLog ports(env.dram);
  b.add_agent(&ports);
  StatusTrace trace;
  bool trained_first = args.seed % 2 == 0;

  b.power_on();
  if (!trained_first) {
    PlainBoot run = plain_boot(env, ports, trace, "first boot after por_n, CTRL 0");
    if (!run.done) return env.finish();
    trained_boot(env, ports, trace, "recalibration with training");
  } else {
    trained_boot(env, ports, trace, "first boot after por_n, with training");
  }
  PlainBoot again = plain_boot(env, ports, trace, "recalibration with CTRL 0");
  if (again.done && !again.out.finish.empty())
    env.fail("recalibration with CTRL 0 after a boot with training took %zu commands in FINISH",
             again.out.finish.size());
  if (trained_first) {
    b.power_on();
    plain_boot(env, ports, trace, "first boot after the second por_n, CTRL 0");
  }
  return env.finish();
}

// PORT WATCHDOG IN FINISH
// The first boot after power-on runs with CTRL 0 and a port budget of 40
// cycles. The controller holds the grant of the first exit of FINISH for
// 200 cycles. While it waits, STATUS must read FINISH with init_done low,
// and trn_req must stay up with MPR_EXIT. WDOG_STATUS is still clear 20
// cycles into the wait and shows bit 5, with STICKY.WDOG, 100 cycles in.
// Once MPR_EXIT is taken, WL_EXIT follows and then init_done. The expiry
// has no other effect: no RETRY or FALLBACK, RECOV_STATUS 0, every table
// valid and every interpolator on its start code.
PMR_TEST(boot_exit_wdog5) {
  TrainEnv env(args.seed, default_ctrl());
  Bench &b = env.bench;
  PortLog ports(env.dram);
  b.add_agent(&ports);
  StatusTrace trace;

  b.power_on();
  random_starts(env);
  env.configure();
  b.apb_write(PMR_WDOG(PMR_WDOG_PORT), kPortBudget);
  b.apb_write(PMR_CTRL, 0);
  b.apb_write(PMR_STICKY, PMR_STK_ALL);
  b.apb_write(PMR_WDOG_STATUS, PMR_WDOG_STATUS_MASK);
  env.ctrl.cfg.exit_hold = kFinishHold;
  size_t from = ports.taken.size();
  size_t asked = ports.requests.size();
  ModeState owed = ports.owed;
  b.apb_write(PMR_CTRL, PMR_CTRL_BOOT);
  uint64_t written = b.clk_cycles;

  // the hold ends with the first grant, so WL_EXIT is granted as usual
  uint64_t request = 0;
  bool early_read = false, late_read = false;
  unsigned wait_polls = 0;
  bool done = trace.until_done(b, kPlainBoot, [&](uint32_t status) {
    if (ports.taken.size() > from) env.ctrl.cfg.exit_hold = 0;
    if (!request && ports.requests.size() > asked) {
      request = ports.requests[asked].edge;
      b.info("first request 0x%02x at %llu, its grant held %u cycles", ports.requests[asked].cmd,
             (unsigned long long)request, kFinishHold);
    }
    // a poll sampled at the edge of the request still shows the state before it
    if (!request || b.clk_cycles <= request || ports.taken.size() > from) return;
    wait_polls++;
    if (PMR_STATUS_STATE(status) != PMR_BOOT_FINISH || (status & PMR_STATUS_INIT_DONE) ||
        !(status & PMR_STATUS_BUSY))
      env.fail("STATUS 0x%08x at %llu while the FINISH exit waits", status,
               (unsigned long long)b.clk_cycles);
    if (!b.top->trn_req || b.top->trn_cmd != ctrl::kMprExit || b.top->init_done)
      env.fail("trn_req %d trn_cmd 0x%02x init_done %d at %llu while MPR_EXIT waits",
               b.top->trn_req, b.top->trn_cmd, b.top->init_done,
               (unsigned long long)b.clk_cycles);
    if (!early_read && b.clk_cycles >= request + kPortBudget / 2) {
      early_read = true;
      uint32_t wdog = b.apb_read(PMR_WDOG_STATUS);
      if (wdog) env.fail("WDOG_STATUS 0x%02x %llu cycles into the wait, budget %u", wdog,
                         (unsigned long long)(b.clk_cycles - request), kPortBudget);
    }
    if (!late_read && b.clk_cycles >= request + 100) {
      late_read = true;
      uint32_t wdog = b.apb_read(PMR_WDOG_STATUS);
      uint32_t sticky = b.apb_read(PMR_STICKY);
      b.info("%llu cycles into the wait: WDOG_STATUS 0x%02x STICKY 0x%04x",
             (unsigned long long)(b.clk_cycles - request), wdog, sticky);
      if (wdog != PMR_WDOG_BIT(PMR_WDOG_PORT) || !(sticky & PMR_STK_WDOG))
        env.fail("WDOG_STATUS 0x%02x STICKY 0x%04x %llu cycles into the wait, expected watchdog "
                 "5 and WDOG",
                 wdog, sticky, (unsigned long long)(b.clk_cycles - request));
    }
  });
  env.ctrl.cfg.exit_hold = 0;
  if (!done) {
    env.fail("no DONE %llu cycles after CTRL.BOOT (states %s)", (unsigned long long)kPlainBoot,
             trace.sequence(written).c_str());
    return env.finish();
  }
  b.info("states %s, %u polls while the exit waited", trace.sequence(written).c_str(), wait_polls);
  if (!request) env.fail("no command was requested in the boot");
  if (request && !late_read)
    env.fail("the exit was granted before WDOG_STATUS was read in the wait");

  const char *when = "boot with the FINISH exit held";
  FinishOutcome out = check_finish(b, ports, trace, from, written, owed, when);
  check_untrained(b, trace, out, written, when);
  if (!out.finish.empty() && request && out.finish[0].edge <= request + kFinishHold)
    env.fail("the first FINISH exit was taken at %llu, its grant was held to %llu",
             (unsigned long long)out.finish[0].edge,
             (unsigned long long)(request + kFinishHold));
  check_calibrated(env, env.cfg.start, PMR_STK_BOOT_DONE | PMR_STK_WDOG, when);
  uint32_t wdog = b.apb_read(PMR_WDOG_STATUS);
  uint32_t pi_fallback = b.apb_read(PMR_PI_FALLBACK);
  uint32_t lane_fallback = b.apb_read(PMR_LANE_FALLBACK);
  uint32_t recov = b.apb_read(PMR_RECOV_STATUS);
  if (wdog != PMR_WDOG_BIT(PMR_WDOG_PORT) || pi_fallback || lane_fallback || recov)
    env.fail("%s: WDOG_STATUS 0x%02x PI_FALLBACK 0x%04x LANE_FALLBACK 0x%x RECOV_STATUS "
             "0x%08x, expected watchdog 5 alone and no fallback or retry",
             when, wdog, pi_fallback, lane_fallback, recov);
  return env.finish();
}

namespace {

// Withholds every grant from the n-th MPR_READ request of a read-eye slice
// on, in a mission window whose MPR_ENTER was taken, until release().
class SliceHold : public Agent {
 public:
  SliceHold(CtrlModel &ctrl, const PortLog &ports, unsigned nth)
      : ctrl(ctrl), ports(ports), nth(nth) {}

  bool holding = false;
  uint64_t since = 0;
  uint8_t held = 0;
  size_t window = 0;

  void release() {
    if (!holding) return;
    ctrl.cfg.gnt_prob = saved;
    holding = false;
    released = true;
  }

  void clk_after_edge(Bench &b) override {
    if (holding || released) return;
    if (ctrl.windows.size() != seen_windows) {
      seen_windows = ctrl.windows.size();
      entered = false;
      reads = 0;
    }
    bool open = b.top->maint_req && b.top->maint_ack && b.top->init_done;
    for (; taken < ports.taken.size(); taken++)
      if (open && opcode(ports.taken[taken].cmd) == ctrl::kMprEnter) entered = true;
    for (; asked < ports.requests.size(); asked++) {
      const PortCommand &r = ports.requests[asked];
      if (!entered || opcode(r.cmd) != ctrl::kMprRead || ++reads != nth) continue;
      saved = ctrl.cfg.gnt_prob;
      ctrl.cfg.gnt_prob = 0.0;
      holding = true;
      since = r.edge;
      held = r.cmd;
      window = seen_windows - 1;
      b.info("grants withheld from MPR_READ %u of the slice, requested at %llu", nth,
             (unsigned long long)r.edge);
      return;
    }
  }

 private:
  CtrlModel &ctrl;
  const PortLog &ports;
  unsigned nth;
  size_t seen_windows = 0;
  size_t taken = 0;
  size_t asked = 0;
  bool entered = false;
  unsigned reads = 0;
  bool released = false;
  double saved = 0.0;
};

// Runs the recalibration to DONE, polling STATUS, and calls at_fall once
// when init_done has been low for delay cycles
bool recal_to_done(MissionEnv &env, PortLog &ports, StatusTrace &trace, uint64_t written,
                   unsigned delay, const std::function<void()> &at_fall) {
  Bench &b = env.bench;
  bool acted = false;
  return trace.until_done(b, kRecheckBound + kPlainBoot, [&](uint32_t) {
    uint64_t fall = ports.fall_after(written);
    if (!acted && fall && b.clk_cycles >= fall + delay) {
      acted = true;
      at_fall();
    }
  });
}

// the lane state that a new boot leaves: every lane tracked, none faulty or
// in a retrain, RECOV_STATE IDLE
void check_lanes_cleared(MissionEnv &env, const char *when) {
  Bench &b = env.bench;
  uint32_t state = b.apb_read(PMR_LANE_STATE);
  uint32_t recov = b.apb_read(PMR_RECOV_STATUS);
  if ((state & 0xFF0u) || (state & 0xFu) != 0xFu || PMR_RECOV_STATE(recov) != PMR_RECOV_IDLE)
    env.fail("%s: LANE_STATE 0x%04x RECOV_STATUS 0x%08x, expected every lane tracked, none "
             "faulty or in a retrain, and IDLE",
             when, state, recov);
}

}  // namespace

// RECALIBRATION WHILE A READ-EYE SLICE HOLDS MPR MODE
// A lane is retrained on CTRL.RETRAIN with the port budget at its largest.
// From the n-th MPR_READ of a read-eye slice (n = seed, 1 to 3), after the
// slice's MPR_ENTER was taken, the controller withholds every grant. CTRL
// is then written with BOOT and no training enable, with the tone present,
// so RECHECK passes while the slice holds MPR mode open. The grants return
// 0 to 15 cycles after init_done has fallen. Up to FINISH the block may
// take the command that waited, and further MPR_READs that the slice
// offered before its abort, back to back, but no other command. FINISH must take MPR_EXIT
// alone, and init_done must rise after it with the DRAM in neither mode.
// No training state may run, and the new boot clears the retrain. The
// application traffic after DONE must meet no open mode.
PMR_TEST(recal_exit_slice) {
  DropBench t(args.seed);
  MissionEnv &env = t.env;
  Bench &b = env.bench;
  PortLog ports(env.dram);
  b.add_agent(&ports);
  StatusTrace trace;
  if (!t.start()) return env.finish();

  unsigned nth = 1 + unsigned(args.seed - 1) % 3;
  unsigned delay = unsigned(env.rng() % 16);
  int lane = int(env.rng() % dram::kLanes);
  SliceHold hold(env.ctrl, ports, nth);
  b.add_agent(&hold);
  b.apb_write(PMR_WDOG(PMR_WDOG_PORT), kWideBudget);
  env.follow(lane, false);
  b.apb_write(PMR_CTRL, PMR_CTRL_RETRAIN | PMR_CTRL_RETRAIN_LANES(1u << lane));
  b.info("lane %d queued for a retrain, grants withheld from MPR_READ %u of a slice", lane, nth);

  t.run(kStartWindows * uint64_t(t.cfg.interval), [&] { return hold.holding; });
  if (!hold.holding) {
    if (t.limit.hung) t.report_hang("before the held MPR_READ");
    env.fail("no read-eye slice of lane %d requested MPR_READ %u in %u windows", lane, nth,
             kStartWindows);
    return env.finish();
  }
  // the reads of the slice retire before the log is cleared for the boot
  if (!b.run_until([&] { return env.ctrl.idle(); }, 200))
    env.fail("reads of the slice still in flight 200 cycles into the hold");

  // RECALIBRATION
  env.begin_boot();
  size_t from = ports.taken.size();
  ModeState owed = ports.owed;
  b.apb_write(PMR_CTRL, PMR_CTRL_BOOT);
  uint64_t written = b.clk_cycles;
  b.info("CTRL.BOOT written at %llu with the DRAM in %s, MPR_READ 0x%02x waiting since %llu",
         (unsigned long long)written, dram::mode_name(ports.mode()), hold.held,
         (unsigned long long)hold.since);
  bool at_fall_ok = false;
  bool done = recal_to_done(env, ports, trace, written, delay, [&] {
    uint64_t fall = ports.fall_after(written);
    at_fall_ok = ports.mode() == dram::MODE_MPR && b.top->trn_req && b.top->trn_cmd == hold.held;
    b.info("init_done fell at %llu (%llu cycles after CTRL.BOOT), DRAM in %s, trn_req %d 0x%02x, "
           "grants back at %llu",
           (unsigned long long)fall, (unsigned long long)(fall - written),
           dram::mode_name(ports.mode()), b.top->trn_req, b.top->trn_cmd,
           (unsigned long long)b.clk_cycles);
    hold.release();
    b.apb_write(PMR_TRK_CFG, t.cfg.settings.trk_cfg(false, t.cfg.recover));
  });
  hold.release();
  uint64_t fall = ports.fall_after(written);
  if (!fall) {
    env.fail("init_done did not fall after CTRL.BOOT (states %s)", trace.sequence(written).c_str());
    return env.finish();
  }
  if (!trace.seen(PMR_BOOT_RECHECK, written))
    env.fail("STATUS never showed RECHECK after CTRL.BOOT");
  if (!at_fall_ok)
    env.fail("the slice did not hold MPR mode with MPR_READ waiting when init_done fell, the "
             "case is not reached");
  if (!done) {
    env.fail("no DONE after the recalibration (states %s)", trace.sequence(written).c_str());
    return env.finish();
  }
  b.info("states %s", trace.sequence(written).c_str());

  const char *when = "recalibration in a slice";
  if (!owed.mpr || owed.wl)
    env.fail("%s: %s may be open at CTRL.BOOT, the case needs MPR mode alone", when,
             dram::mode_name(owed.mode()));
  FinishOutcome out = check_finish(b, ports, trace, from, written, owed, when);
  // The waiting MPR_READ is taken once the grants return. MPR_READs that the
  // slice offered before its abort may follow it back to back, each
  // requested at the edge that took the one before. Nothing else may come
  // outside FINISH.
  std::vector<PortCommand> queued, late;
  uint64_t chain = 0;
  for (const PortCommand &c : out.others) {
    if (c.edge <= fall) continue;
    uint64_t asked = 0;
    for (const PortCommand &r : ports.requests)
      if (r.edge < c.edge) asked = r.edge;
    if (!chain && c.cmd == hold.held && asked == hold.since) {
      chain = c.edge;
    } else if (chain && c.cmd == hold.held && asked == chain && late.empty()) {
      queued.push_back(c);
      chain = c.edge;
    } else {
      late.push_back(c);
    }
  }
  if (!chain) env.fail("%s: the waiting MPR_READ was not taken after init_done fell", when);
  b.info("%s: %zu MPR_READs taken back to back after the waiting one", when, queued.size());
  if (!late.empty())
    env.fail("%s: commands taken after init_done fell and outside FINISH, besides the waiting "
             "MPR_READ and those queued behind it: %s",
             when, command_list(late).c_str());
  const uint32_t training[] = {PMR_BOOT_WL, PMR_BOOT_RDEYE, PMR_BOOT_WREYE};
  for (uint32_t state : training)
    if (trace.seen(state, fall))
      env.fail("%s: STATUS showed state %u in a boot with no training enable", when, state);
  check_lanes_cleared(env, when);

  b.run_clk(kAfterDone);
  if (env.dram.mode != dram::MODE_NONE)
    env.fail("%s: DRAM model in %s %u cycles after DONE", when, dram::mode_name(env.dram.mode),
             kAfterDone);
  return env.finish();
}


// LOST TONE BETWEEN RECHECK AND THE SWEEP
// Tracking runs with the tracker and port budgets at their largest, and
// the controller grants a window but no command in it. CTRL.BOOT is then
// written with no training enable and passes RECHECK while that window is
// still granted, so CAL waits for the window to end. The tone is stopped
// (odd seeds) or its domain held in reset (even seeds), STATUS.TONE_LOST
// is awaited, and the grants return, at once or the cycles of the setting
// hold later, which ends the window. The boot must
// go on at START with invalid tables and TONE_LOST, and reach DONE with
// init_done high within 300,000 cycles of the return of the grants, every
// interpolator on the raw code of its start index. The states and the
// number of sweep results are printed.
PMR_TEST(recal_lost_before_sweep) {
  const uint64_t kDoneBound = 300000;
  DropBench t(args.seed);
  MissionEnv &env = t.env;
  Bench &b = env.bench;
  PortLog ports(env.dram);
  b.add_agent(&ports);
  StatusTrace trace;
  if (!t.start()) return env.finish();
  b.apb_write(PMR_WDOG(PMR_WDOG_WIN), kWideBudget);
  b.apb_write(PMR_WDOG(PMR_WDOG_PORT), kWideBudget);
  bool tone_reset = args.seed % 2 == 0;

  // GRANTED WINDOW WITH ITS FIRST COMMAND WAITING
  uint64_t between = 4 * uint64_t(t.cfg.interval);
  if (!b.run_until([&] { return !b.top->maint_req && !b.top->maint_ack; }, between)) {
    env.fail("no cycle between two windows in %llu cycles", (unsigned long long)between);
    return env.finish();
  }
  double saved = env.ctrl.cfg.gnt_prob;
  env.ctrl.cfg.gnt_prob = 0.0;
  if (!b.run_until([&] { return b.top->maint_ack && b.top->trn_req; }, between)) {
    env.fail("no granted window with a waiting command in %llu cycles",
             (unsigned long long)between);
    return env.finish();
  }
  b.info("window granted, command 0x%02x waiting at %llu", b.top->trn_cmd,
         (unsigned long long)b.clk_cycles);

  // RECHECK PASSES WITH THE WINDOW GRANTED
  env.begin_boot();
  b.apb_write(PMR_CTRL, PMR_CTRL_BOOT);
  uint64_t written = b.clk_cycles;
  uint64_t end = b.clk_cycles + kRecheckBound;
  while (b.clk_cycles < end && !ports.fall_after(written)) trace.read(b);
  uint64_t fall = ports.fall_after(written);
  if (!fall) {
    env.fail("init_done still high %llu cycles after CTRL.BOOT (states %s)",
             (unsigned long long)kRecheckBound, trace.sequence(written).c_str());
    return env.finish();
  }
  uint32_t status = trace.read(b);
  b.info("init_done fell at %llu, %llu cycles after CTRL.BOOT: STATUS 0x%08x, maint_req %d "
         "maint_ack %d, trn_req %d 0x%02x",
         (unsigned long long)fall, (unsigned long long)(fall - written), status,
         b.top->maint_req, b.top->maint_ack, b.top->trn_req, b.top->trn_cmd);
  if (PMR_STATUS_STATE(status) != PMR_BOOT_CAL || !b.top->maint_req || !b.top->maint_ack) {
    env.fail("STATUS 0x%08x, maint_req %d, maint_ack %d after the fall of init_done, the case "
             "needs CAL with the window granted",
             status, b.top->maint_req, b.top->maint_ack);
    env.ctrl.cfg.gnt_prob = saved;
    return env.finish();
  }

  // TONE LOST BEFORE THE SWEEP
  int results = env.probe.result_count();
  if (tone_reset)
    b.set_tone_rst_n(false);
  else
    env.bank.set_tone_running(false);
  uint64_t lost_at = b.clk_cycles;
  uint64_t lost_end = b.clk_cycles + 1000;
  bool lost = false;
  while (!lost && b.clk_cycles < lost_end) lost = trace.read(b) & PMR_STATUS_TONE_LOST;
  b.info("tone %s at %llu, STATUS.TONE_LOST %s after %llu cycles, %d sweep results so far",
         tone_reset ? "domain reset" : "stopped", (unsigned long long)lost_at,
         lost ? "set" : "still clear", (unsigned long long)(b.clk_cycles - lost_at), results);
  if (!lost) env.fail("STATUS.TONE_LOST not set 1000 cycles after the tone was lost");
  b.run_clk(uint64_t(args.number("hold", 0)));
  if (!b.top->maint_ack || !b.top->maint_req)
    env.fail("the window ended before its grants returned");
  env.ctrl.cfg.gnt_prob = saved;
  b.apb_write(PMR_TRK_CFG, t.cfg.settings.trk_cfg(false, t.cfg.recover));
  uint64_t released = b.clk_cycles;

  // TO DONE
  bool done = trace.until_done(b, kDoneBound);
  uint64_t window_end = 0;
  for (const WindowRecord &w : env.ctrl.windows)
    if (w.ack_rise < released && w.req_fall >= released) window_end = w.req_fall;
  b.info("grants back at %llu, window ended at %llu, states %s, %d sweep results", 
         (unsigned long long)released, (unsigned long long)window_end,
         trace.sequence(written).c_str(), env.probe.result_count());
  b.info("states from CTRL.BOOT: %s", trace.sequence(written, true).c_str());
  if (!done) {
    env.fail("no DONE %llu cycles after the grants returned (STATUS 0x%08x, states %s)",
             (unsigned long long)kDoneBound, b.apb_read(PMR_STATUS),
             trace.sequence(written).c_str());
    b.info("STICKY 0x%04x WDOG_STATUS 0x%02x RECOV_STATUS 0x%08x TABLE_VALID 0x%04x, trn_req "
           "%d, maint_req %d",
           b.apb_read(PMR_STICKY), b.apb_read(PMR_WDOG_STATUS), b.apb_read(PMR_RECOV_STATUS),
           b.apb_read(PMR_TABLE_VALID), b.top->trn_req, b.top->maint_req);
    for (int pi = 0; pi < PiBank::kPiNum; pi++) {
      uint32_t code = b.apb_read(PMR_CODE(pi));
      b.info("CODE%d 0x%08x (start index %d), port code %d, %llu strobes", pi, code,
             env.train.start[pi], port_code(b, pi), (unsigned long long)env.bank.strobes(pi));
    }
  } else {
    b.info("DONE %llu cycles after the grants returned", (unsigned long long)(b.clk_cycles - released));
    uint32_t sticky = b.apb_read(PMR_STICKY);
    uint32_t valid = b.apb_read(PMR_TABLE_VALID);
    b.info("STICKY 0x%04x TABLE_VALID 0x%04x", sticky, valid);
    if (!b.top->init_done) env.fail("init_done low in DONE");
    if (!(sticky & PMR_STK_TONE_LOST)) env.fail("STICKY 0x%04x without TONE_LOST", sticky);
    if (valid) env.fail("TABLE_VALID 0x%04x after a boot that met a lost tone", valid);
    if (trace.seen(PMR_BOOT_FINE, released))
      env.fail("STATUS showed FINE after the tone was lost (states %s)",
               trace.sequence(written).c_str());
    for (int pi = 0; pi < PiBank::kPiNum; pi++) {
      uint32_t code = b.apb_read(PMR_CODE(pi));
      if (int(PMR_CODE_RAW(code)) != env.train.start[pi] ||
          int(PMR_CODE_INDEX(code)) != env.train.start[pi])
        env.fail("CODE%d 0x%08x, start index %d on an invalid table", pi, code,
                 env.train.start[pi]);
    }
  }
  if (tone_reset)
    b.set_tone_rst_n(true);
  else
    env.bank.set_tone_running(true);
  b.run_clk(kAfterDone);
  return env.finish();
}
