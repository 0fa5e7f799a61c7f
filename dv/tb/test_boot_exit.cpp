#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "../../sw/pmr_regs.h"
#include "../ref/cal_ref.h"
#include "../ref/train_ref.h"
#include "Vpmr_top.h"
#include "bench.h"
#include "train_env.h"

namespace {

enum BootCase { CASE_RDEYE, CASE_WL_RDEYE, CASE_WL };

const unsigned kExitLog2 = 8;
const int kQmaxCeiling = 16;
const unsigned kEyeWidth = 40;
// Every exit waits this long for its grant, so that a STATUS poll, one every
// two cycles, always shows the state in which an exit was requested.
const unsigned kExitHold = 6;
const unsigned kSparsePoll = 32;  // cycles between polls before WL
const unsigned kTrackInterval = 1000;
const double kAppRate = 0.05;
const uint32_t kReadPis = 0x924;   // read DQS of every lane
const uint32_t kWritePis = 0x6DB;  // write DQS and write DQ of every lane

std::string op_list(const std::vector<int> &ops) {
  if (ops.empty()) return "nothing";
  std::string text;
  for (int op : ops) text += std::string(text.empty() ? "" : ", ") + ctrl::op_name(op);
  return text;
}

bool is_mpr(int op) {
  return op == ctrl::kMprEnter || op == ctrl::kMprRead || op == ctrl::kMprExit;
}

bool is_leveling(int op) {
  return op == ctrl::kWlEnter || op == ctrl::kWlPulse || op == ctrl::kWlExit;
}

// Highest QMAX up to the ceiling that passes the long check for the counts
// next to the ideal N_L, 0 when none does
int pick_qmax(const Bench &b) {
  int k_log2 = int(kExitLog2) + calref::kLongExtraLog2;
  double ideal = std::ldexp(b.cfg.clk_mhz / b.cfg.tone_mhz, k_log2);
  int qmax = kQmaxCeiling;
  for (uint64_t count = uint64_t(ideal) - 1; count <= uint64_t(ideal) + 1; count++) {
    int order = calref::ratio_reject_order(count, k_log2, kQmaxCeiling, PMR_RATIO_LIMIT_RESET);
    if (order) qmax = std::min(qmax, order - 1);
  }
  return qmax;
}

// INIT_DONE AND THE FIRST GRANT
// Keeps the rise of init_done with the mode found there, and every cycle
// from it up to the first grant in which the DRAM model is not in normal
// mode, with the application commands issued in that span.
class RiseWatch : public Agent {
 public:
  RiseWatch(CtrlModel &ctrl, DramModel &dram) : ctrl(ctrl), dram(dram) {}

  uint64_t rise = 0;
  dram::Mode rise_mode = dram::MODE_NONE;
  uint64_t grant = 0;       // first edge with maint_ack high after the rise
  uint64_t open_first = 0;  // first cycle with a mode open before the grant
  uint64_t open_cycles = 0;
  uint64_t app_before_grant = 0;

  void clk_after_edge(Bench &b) override {
    Vpmr_top *top = b.top;
    bool init_done = top->init_done;
    if (init_done && !last_init_done && !rise) {
      rise = b.clk_cycles;
      rise_mode = dram.mode;
    }
    last_init_done = init_done;
    if (!rise || grant) return;
    if (top->maint_ack) {
      grant = b.clk_cycles;
      app_before_grant = ctrl.app_reads + ctrl.app_writes;
      return;
    }
    if (dram.mode != dram::MODE_NONE) {
      if (!open_first) open_first = b.clk_cycles;
      open_cycles++;
    }
  }

 private:
  CtrlModel &ctrl;
  DramModel &dram;
  bool last_init_done = false;
};

struct Poll {
  uint64_t cycle;  // edge count when the read returned
  uint32_t state;
};

// state shown by the last poll that returned at or before the cycle
int state_before(const std::vector<Poll> &polls, uint64_t cycle) {
  int state = -1;
  for (const Poll &p : polls) {
    if (p.cycle > cycle) break;
    state = int(p.state);
  }
  return state;
}

// exits that the interface note asks of FINISH after these commands, with
// both modes counted as open from the reset
std::vector<int> exits_due(const std::vector<CmdRecord> &cmds, size_t count) {
  bool mpr_open = true, wl_open = true;
  for (size_t i = 0; i < count; i++) {
    int op = cmds[i].cmd & 0xF;
    if (op == ctrl::kMprEnter) mpr_open = true;
    if (op == ctrl::kMprExit) mpr_open = false;
    if (op == ctrl::kWlEnter) wl_open = true;
    if (op == ctrl::kWlExit) wl_open = false;
  }
  std::vector<int> ops;
  if (mpr_open) ops.push_back(ctrl::kMprExit);
  if (wl_open) ops.push_back(ctrl::kWlExit);
  return ops;
}

int boot_exit_case(const TestArgs &args, BootCase kind) {
  std::mt19937_64 rng(args.seed * 131 + unsigned(kind) * 17 + 5);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  bool leveling = kind != CASE_RDEYE;
  bool read_eye = kind != CASE_WL;
  unsigned engine = kind == CASE_WL ? PMR_WDOG_WL : PMR_WDOG_EYE;
  unsigned retries = unsigned(args.seed + unsigned(kind)) % 4;
  // each seed takes its own third of the budget range
  uint32_t budget = 150 + 450 * uint32_t((args.seed + 2) % 3) + uint32_t(rng() % 451);
  budget = std::min(budget, 1500u);

  CtrlConfig config;
  config.gnt_prob = 0.3 + 0.7 * unit(rng);
  config.exit_hold = kExitHold;
  config.app_rate = kAppRate;
  TrainEnv env(args.seed, config);
  Bench &b = env.bench;
  env.dram.randomize(kEyeWidth, kEyeWidth, kEyeWidth, kEyeWidth);
  env.sample_log2 = kExitLog2;
  int qmax = pick_qmax(b);
  if (qmax < 1) {
    env.fail("no QMAX up to %d passes the long check of a %.3f MHz tone", kQmaxCeiling,
             b.cfg.tone_mhz);
    return env.finish();
  }
  env.qmax_long = unsigned(qmax);
  env.cfg.wl_en = leveling;
  env.cfg.rd_en = read_eye;
  env.cfg.wr_en = false;
  env.cfg.retry_max = retries;
  uint32_t enables = (leveling ? PMR_CTRL_WL_EN : 0u) | (read_eye ? PMR_CTRL_RDEYE_EN : 0u);
  b.info("CTRL 0x%03x, RETRY_MAX %u, WDOG%u %u, grant probability %.2f, QMAX %d", enables,
         retries, engine, budget, config.gnt_prob, qmax);

  RiseWatch watch(env.ctrl, env.dram);
  b.add_agent(&watch);

  // RESETS AND SETTINGS
  b.power_on();
  b.set_rst_n(false);
  b.run_clk(4);
  b.set_rst_n(true);
  b.run_clk(8);
  env.configure();
  b.apb_write(PMR_WDOG(engine), budget);
  b.apb_write(PMR_STICKY, PMR_STK_ALL);
  b.apb_write(PMR_WDOG_STATUS, PMR_WDOG_STATUS_MASK);
  b.apb_write(PMR_LANE_FALLBACK, PMR_LANE_FALLBACK_MASK);
  b.apb_write(PMR_PI_FALLBACK, PMR_PI_FALLBACK_MASK);
  env.ctrl.clear_log();
  b.apb_write(PMR_CTRL, enables);
  b.apb_write(PMR_CTRL, enables | PMR_CTRL_BOOT);

  // BOOT, STATUS POLLED
  std::vector<Poll> polls;
  uint64_t limit = b.clk_cycles + kBootTimeout;
  while (!b.top->init_done && b.clk_cycles < limit) {
    uint32_t state = PMR_STATUS_STATE(b.apb_read(PMR_STATUS));
    polls.push_back({b.clk_cycles, state});
    if (state < PMR_BOOT_WL && !b.top->init_done) b.run_clk(kSparsePoll);
  }
  if (!watch.rise) {
    env.fail("init_done did not rise in %llu cycles", (unsigned long long)kBootTimeout);
    return env.finish();
  }
  b.info("init_done rose at cycle %llu with the DRAM in %s", (unsigned long long)watch.rise,
         dram::mode_name(watch.rise_mode));
  if (watch.rise_mode != dram::MODE_NONE)
    env.fail("init_done rose at cycle %llu with the DRAM in %s", (unsigned long long)watch.rise,
             dram::mode_name(watch.rise_mode));

  // REGISTERS AFTER THE BOOT
  uint32_t status = b.apb_read(PMR_STATUS);
  uint32_t sticky = b.apb_read(PMR_STICKY);
  uint32_t wdog = b.apb_read(PMR_WDOG_STATUS);
  uint32_t valid = b.apb_read(PMR_TABLE_VALID);
  uint32_t lane_fallback = b.apb_read(PMR_LANE_FALLBACK);
  uint32_t pi_fallback = b.apb_read(PMR_PI_FALLBACK);
  uint32_t recov = b.apb_read(PMR_RECOV_STATUS);
  b.info("STATUS 0x%04x STICKY 0x%04x WDOG_STATUS 0x%02x TABLE_VALID 0x%04x LANE_FALLBACK 0x%x "
         "PI_FALLBACK 0x%04x RECOV_STATUS 0x%06x",
         status, sticky, wdog, valid, lane_fallback, pi_fallback, recov);
  if (valid != PMR_PI_MASK)
    env.fail("TABLE_VALID 0x%04x, every table must be valid at QMAX %d", valid, qmax);
  if (PMR_STATUS_STATE(status) != PMR_BOOT_DONE || !(status & PMR_STATUS_INIT_DONE) ||
      (status & PMR_STATUS_BUSY))
    env.fail("STATUS 0x%04x after init_done rose, expected DONE", status);
  if (wdog != PMR_WDOG_BIT(engine))
    env.fail("WDOG_STATUS 0x%02x, expected watchdog %u alone", wdog, engine);
  uint32_t want_set = PMR_STK_BOOT_DONE | PMR_STK_WDOG | PMR_STK_FALLBACK |
                      (retries ? PMR_STK_RETRY : 0u);
  uint32_t want_clear = PMR_STK_WL_FAIL | PMR_STK_EYE_FAIL | PMR_STK_PARITY |
                        PMR_STK_TABLE_FAIL | (retries ? 0u : PMR_STK_RETRY);
  if ((sticky & want_set) != want_set || (sticky & want_clear))
    env.fail("STICKY 0x%04x, expected 0x%04x set and 0x%04x clear", sticky, want_set,
             want_clear);
  if (bool(sticky & PMR_STK_PROTO) != (env.ctrl.proto_events > 0))
    env.fail("STICKY.PROTO %d after %u dropped or expired bursts", bool(sticky & PMR_STK_PROTO),
             env.ctrl.proto_events);
  uint32_t want_pis = kind == CASE_WL ? kWritePis : kReadPis;
  if (lane_fallback != PMR_LANE_FALLBACK_MASK || pi_fallback != want_pis)
    env.fail("LANE_FALLBACK 0x%x PI_FALLBACK 0x%04x, expected 0xf and 0x%04x", lane_fallback,
             pi_fallback, want_pis);
  if (PMR_RECOV_ATTEMPT(recov) != retries)
    env.fail("RECOV_STATUS 0x%06x, expected ATTEMPT %u", recov, retries);
  for (int pi = 0; pi < 3 * dram::kLanes; pi++) {
    if (!(want_pis >> pi & 1u)) continue;
    uint32_t code = b.apb_read(PMR_CODE(pi));
    uint32_t work = b.apb_read(PMR_WORK(pi));
    if (int(PMR_CODE_INDEX(code)) != env.cfg.start[pi] ||
        int(PMR_GOOD_INDEX(work)) != env.cfg.start[pi] || !(code & PMR_CODE_SETTLED))
      env.fail("pi %d CODE 0x%08x WORK 0x%04x after its fallback, expected index %d settled", pi,
               code, work, env.cfg.start[pi]);
  }
  if (kind == CASE_WL_RDEYE)
    for (int l = 0; l < dram::kLanes; l++)
      if (!(b.apb_read(PMR_LANE_WR(l)) & PMR_LANE_WL_OK))
        env.fail("lane %d WL_OK clear, leveling must pass", l);

  // COMMANDS OF FINISH
  // A command belongs to FINISH when the last poll before it showed FINISH.
  // Commands after init_done rose are mission commands.
  std::vector<CmdRecord> boot_cmds;
  for (const CmdRecord &c : env.ctrl.cmds)
    if (c.cycle <= watch.rise) boot_cmds.push_back(c);
  size_t finish_from = boot_cmds.size();
  std::vector<int> finish_ops;
  for (size_t i = 0; i < boot_cmds.size(); i++) {
    const CmdRecord &c = boot_cmds[i];
    int state = state_before(polls, c.cycle);
    int op = c.cmd & 0xF;
    if (state >= int(PMR_BOOT_FINISH)) {
      finish_from = std::min(finish_from, i);
      finish_ops.push_back(op);
      if (state != int(PMR_BOOT_FINISH))
        env.fail("%s taken at cycle %llu with STATUS.STATE %d", ctrl::op_name(op),
                 (unsigned long long)c.cycle, state);
    } else if (finish_from < boot_cmds.size()) {
      env.fail("%s taken at cycle %llu in state %d, after a command of FINISH", ctrl::op_name(op),
               (unsigned long long)c.cycle, state);
    }
  }
  std::vector<int> due = exits_due(boot_cmds, finish_from);
  std::vector<int> expect = {kind == CASE_WL ? ctrl::kWlExit : ctrl::kMprExit};
  b.info("FINISH sent %s, the note asks for %s", op_list(finish_ops).c_str(),
         op_list(due).c_str());
  if (due != expect)
    env.fail("the training runs leave %s to close in FINISH, the case needs %s",
             op_list(due).c_str(), op_list(expect).c_str());
  if (finish_ops != due)
    env.fail("FINISH sent %s, expected exactly %s", op_list(finish_ops).c_str(),
             op_list(due).c_str());

  // the last command of the aborted engine's mode closes it in FINISH
  auto of_mode = kind == CASE_WL ? is_leveling : is_mpr;
  int want_last = kind == CASE_WL ? ctrl::kWlExit : ctrl::kMprExit;
  const CmdRecord *last = nullptr;
  size_t last_index = 0;
  for (size_t i = 0; i < boot_cmds.size(); i++)
    if (of_mode(boot_cmds[i].cmd & 0xF)) {
      last = &boot_cmds[i];
      last_index = i;
    }
  if (!last) {
    env.fail("no %s command before init_done rose", kind == CASE_WL ? "leveling" : "MPR");
  } else {
    int op = last->cmd & 0xF;
    int state = state_before(polls, last->cycle);
    b.info("last %s command %s taken at cycle %llu, STATUS.STATE %d",
           kind == CASE_WL ? "leveling" : "MPR", ctrl::op_name(op),
           (unsigned long long)last->cycle, state);
    if (op != want_last || last_index < finish_from || state != int(PMR_BOOT_FINISH))
      env.fail("last %s command before init_done rose is %s at cycle %llu in state %d, "
               "expected %s in FINISH after the last attempt",
               kind == CASE_WL ? "leveling" : "MPR", ctrl::op_name(op),
               (unsigned long long)last->cycle, state, ctrl::op_name(want_last));
  }

  // TRAINING RUNS
  // The runs are rebuilt from the commands up to the rise of init_done, and
  // the training reference checks FINISH by the same rule. Every attempt of
  // the engine under its short budget must be cut after its opening command.
  env.read_tables();
  CtrlModel boot_log = env.ctrl;
  boot_log.cmds = boot_cmds;
  boot_log.reads.erase(std::remove_if(boot_log.reads.begin(), boot_log.reads.end(),
                                      [&](const ReadRecord &r) { return r.taken > watch.rise; }),
                       boot_log.reads.end());
  std::vector<std::string> problems;
  train_ref::Prediction plan =
      train_ref::predict_from_log(env.cfg, env.tables, boot_log, problems);
  for (const std::string &text : problems) env.fail("command log: %s", text.c_str());
  int cut_stage = kind == CASE_WL ? train_ref::STAGE_WL : train_ref::STAGE_RD;
  unsigned cut_runs = 0, level_runs = 0;
  for (const train_ref::RunRecord &run : plan.runs) {
    b.info("run: stage %d attempt %u lanes 0x%x failed 0x%x%s", run.stage, run.attempt,
           run.lanes, run.failed, run.aborted ? " (aborted)" : "");
    if (run.stage == cut_stage) {
      if (!run.aborted || run.attempt != cut_runs)
        env.fail("stage %d attempt %u %s, expected attempt %u aborted", run.stage, run.attempt,
                 run.aborted ? "aborted" : "ran to its end", cut_runs);
      cut_runs++;
    } else if (run.stage == train_ref::STAGE_WL) {
      level_runs++;
      if (run.aborted || run.failed)
        env.fail("leveling attempt %u %s on lanes 0x%x", run.attempt,
                 run.aborted ? "aborted" : "failed", run.failed);
    }
  }
  if (cut_runs != retries + 1)
    env.fail("%u aborted attempts, expected %u", cut_runs, retries + 1);
  if (kind == CASE_WL_RDEYE && level_runs != 1)
    env.fail("%u leveling runs, expected one", level_runs);

  // MISSION
  // Tracking brings a window. Up to its grant the application traffic of the
  // controller model meets the DRAM, which must be in normal mode.
  b.apb_write(PMR_TRK_INTERVAL, kTrackInterval);
  b.apb_write(PMR_TRK_CFG, PMR_TRK_CFG_RESET | PMR_TRK_TRACK_EN);
  b.run_until([&] { return watch.grant && !b.top->maint_req && !b.top->maint_ack; },
              4 * kTrackInterval);
  b.run_clk(kTrackInterval / 2);
  b.info("first grant at cycle %llu, %llu application commands before it",
         (unsigned long long)watch.grant, (unsigned long long)watch.app_before_grant);
  if (!watch.grant)
    env.fail("no window granted in %u cycles of tracking", 4 * kTrackInterval);
  if (!watch.app_before_grant) env.fail("no application command before the first grant");
  if (watch.open_cycles)
    env.fail("the DRAM out of normal mode in %llu cycles between the rise of init_done and the "
             "first grant, from cycle %llu",
             (unsigned long long)watch.open_cycles, (unsigned long long)watch.open_first);
  return env.finish();
}

// Stand-in for the block's init_done and maint_req, written over the
// design's outputs after every edge, ahead of the DRAM model. Inside a reset
// both read low.
class PortScript : public Agent {
 public:
  bool init_done = false;
  bool maint_req = false;

  void clk_after_edge(Bench &b) override {
    bool reset = !b.top->rst_n || !b.top->por_n;
    b.top->init_done = init_done && !reset;
    b.top->maint_req = maint_req && !reset;
  }
};

}  // namespace

// MODE EXITS OF FINISH
// A boot after por_n and rst_n, with 256-sample calibration and QMAX low
// enough for all 13 tables to be valid, eyes 40 steps wide, and grants
// drawn with probability 0.3 to 1 per cycle. The engine under test gets a
// budget of 150 to 1,500 cycles, far below one run, with RETRY_MAX 0 to 3,
// so every attempt is aborted after its opening command and every lane
// falls back. FINISH must then send the exit of the mode the last attempt
// left open, and nothing else, before init_done rises. Each exit waits six
// cycles for its grant, so the STATUS polls show the state it was sent in.
// Checked: WDOG_STATUS, STICKY, LANE_FALLBACK, PI_FALLBACK and ATTEMPT, the
// fallen-back interpolators on their start codes, the attempts rebuilt
// from the command log, the exits of FINISH by the training reference on
// that log and again by the STATUS polls against the rule of the interface
// note, the last command of the open mode, the DRAM model's mode at the
// rise of init_done and up to the first tracking window, and the
// controller's application traffic in that span.
PMR_TEST(boot_exit_rdeye) { return boot_exit_case(args, CASE_RDEYE); }

// As boot_exit_rdeye with leveling ahead of the read eye: leveling passes
// on every lane and closes its own mode, so FINISH sends MPR_EXIT only.
PMR_TEST(boot_exit_wl_rdeye) { return boot_exit_case(args, CASE_WL_RDEYE); }

// As boot_exit_rdeye with leveling alone under the short budget: FINISH
// sends WL_EXIT only, because each run opens with MPR_EXIT.
PMR_TEST(boot_exit_wl) { return boot_exit_case(args, CASE_WL); }

// MODE MONITOR OF THE DRAM MODEL
// The DRAM model's checks driven by a script of init_done and maint_req, with
// the mode set by hand. Planted: init_done rising in MPR mode and maint_req
// falling in leveling mode with init_done high, one report each. Exempt: a
// fall of maint_req after the fall of init_done, an early drop and its
// restore window ending in normal mode, and the falls that a reset of rst_n
// or of por_n makes in either mode. The planted reports are dropped from the
// count once judged.
PMR_TEST(mode_monitor) {
  BenchConfig config;
  config.seed = args.seed;
  Bench b(config);
  PiBank bank(b, args.seed * 3 + 1);
  PortScript script;
  DramModel dram(b, bank, args.seed * 5 + 2);
  b.add_agent(&script);
  b.add_agent(&bank);
  b.add_agent(&dram);
  unsigned misses = 0;
  auto expect = [&](const char *when, unsigned rises, unsigned falls) {
    if (dram.rise_errors == rises && dram.fall_errors == falls) return;
    std::printf("ERROR monitor: %s: %u rise and %u fall reports, expected %u and %u\n", when,
                dram.rise_errors, dram.fall_errors, rises, falls);
    misses++;
  };
  auto wait = [&] { b.run_clk(3); };
  b.power_on();

  // boot and a window in normal mode, an early drop in MPR mode
  std::printf("INFO  planted mode errors, two reports expected\n");
  script.init_done = true;
  wait();
  script.maint_req = true;
  b.top->maint_ack = 1;
  dram.mode = dram::MODE_MPR;
  wait();
  b.top->maint_ack = 0;
  wait();
  b.top->maint_ack = 1;
  dram.mode = dram::MODE_NONE;
  wait();
  script.maint_req = false;
  wait();
  b.top->maint_ack = 0;
  expect("normal mode and an early drop", 0, 0);

  // planted: maint_req falls while leveling
  script.maint_req = true;
  dram.mode = dram::MODE_WL;
  wait();
  script.maint_req = false;
  wait();
  expect("maint_req fell while leveling", 0, 1);

  // fall of init_done ahead of maint_req, then init_done rises in MPR mode
  dram.mode = dram::MODE_MPR;
  script.maint_req = true;
  wait();
  script.init_done = false;
  wait();
  script.maint_req = false;
  wait();
  expect("fall of init_done", 0, 1);
  script.init_done = true;
  wait();
  expect("init_done rose in MPR mode", 1, 1);

  // resets cut a window in either mode
  const bool por[2] = {false, true};
  for (bool power : por) {
    dram.mode = power ? dram::MODE_MPR : dram::MODE_WL;
    script.maint_req = true;
    wait();
    if (power)
      b.set_por_n(false);
    else
      b.set_rst_n(false);
    wait();
    script.maint_req = false;
    script.init_done = false;
    if (power)
      b.set_por_n(true);
    else
      b.set_rst_n(true);
    wait();
    dram.mode = dram::MODE_NONE;
    script.init_done = true;
    wait();
    expect(power ? "por_n in a window" : "rst_n in a window", 1, 1);
  }

  unsigned planted = b.errors();
  b.info("%u reports of the planted errors", planted);
  if (planted != 2) {
    std::printf("ERROR monitor: %u errors on the bench, expected the two planted\n", planted);
    misses++;
  }
  pmr_set_watchdog(1000000);
  return int(misses);
}

// FINISH IN THE TRAINING REFERENCE
// Hand logs of a boot, each given with the exits that FINISH owes and with
// planted errors: an exit missing, the two exits swapped, an exit too many
// and a command after the exits. After a reset both modes may be open, so a
// boot with no training owes MPR_EXIT and then WL_EXIT, and a read-eye run
// cut after its MPR_ENTER owes MPR_EXIT alone. A log cleared with no mode
// open owes nothing. The reference must report each planted log once and
// pass the others.
PMR_TEST(finish_rules) {
  BenchConfig config;
  config.seed = args.seed;
  Bench b(config);
  PiBank bank(b, 1);
  DramModel dram(b, bank, 1);
  std::vector<train_ref::Table> tables(PiBank::kPiNum);
  unsigned misses = 0;

  struct Case {
    const char *name;
    bool after_reset;
    bool read_eye;
    std::vector<int> finish;
    bool planted;
  };
  const int kMpr = ctrl::kMprExit, kWl = ctrl::kWlExit;
  const std::vector<Case> cases = {
      {"no training after a reset", true, false, {kMpr, kWl}, false},
      {"no training after a reset, nothing sent", true, false, {}, true},
      {"no training after a reset, WL_EXIT first", true, false, {kWl, kMpr}, true},
      {"no training after a reset, MPR_EXIT alone", true, false, {kMpr}, true},
      {"no training after a reset, a third exit", true, false, {kMpr, kWl, kMpr}, true},
      {"read eye cut", true, true, {kMpr}, false},
      {"read eye cut, WL_EXIT as well", true, true, {kMpr, kWl}, true},
      {"read eye cut, nothing sent", true, true, {}, true},
      {"read eye cut, PAT_READ after the exit", true, true, {kMpr, ctrl::kPatRead}, true},
      {"no training with no mode open", false, false, {}, false},
      {"no training with no mode open, MPR_EXIT", false, false, {kMpr}, true},
  };

  for (const Case &c : cases) {
    train_ref::TrainConfig cfg;
    cfg.wl_en = cfg.wr_en = false;
    cfg.rd_en = c.read_eye;
    cfg.sweep.count = 8;
    cfg.reads = 1;
    CtrlModel log(b, dram, CtrlConfig(), 1);
    if (c.after_reset) log.open_at_log = OpenModes{true, true};
    std::vector<int> ops;
    if (c.read_eye) ops = {ctrl::kMprExit, ctrl::kWlExit, ctrl::kMprEnter};
    ops.insert(ops.end(), c.finish.begin(), c.finish.end());
    for (int op : ops) log.cmds.push_back({log.cmds.size() + 1, uint8_t(op), {}});

    std::vector<std::string> problems;
    train_ref::Prediction plan = train_ref::predict_from_log(cfg, tables, log, problems);
    for (const std::string &text : problems) b.info("%s: %s", c.name, text.c_str());
    size_t want = c.planted ? 1 : 0;
    if (problems.size() != want) {
      std::printf("ERROR finish rules: %s: %zu reports, expected %zu\n", c.name, problems.size(),
                  want);
      misses++;
    }
    if (c.read_eye && (plan.runs.size() != 1 || !plan.runs[0].aborted)) {
      std::printf("ERROR finish rules: %s: the run is not rebuilt as one aborted run\n", c.name);
      misses++;
    }
  }
  return int(misses) + int(b.errors());
}
