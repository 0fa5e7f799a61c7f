#include "bench.h"

#include <algorithm>
#include <atomic>
#include <cerrno>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <limits>
#include <string>

#include "Vpmr_top.h"
#include "coverage_file.h"
#include "verilated.h"

namespace {

// WATCHDOG
std::atomic<uint64_t> watchdog_limit{std::numeric_limits<uint64_t>::max()};
std::atomic<uint64_t> watchdog_count{0};
std::atomic<unsigned> total_errors{0};

const unsigned kPrintLimit = 40;   // errors printed per bench
const unsigned kApbTimeout = 20000;
const uint64_t kResetCycles = 4;

}  // namespace

void pmr_set_watchdog(uint64_t clk_cycles) {
  watchdog_limit = clk_cycles;
  watchdog_count = 0;
  total_errors = 0;
}

unsigned pmr_total_errors() { return total_errors; }

// CONSTRUCTION
Bench::Bench(const BenchConfig &config) : cfg(config), rng(config.seed) {
  context = new VerilatedContext;
  std::string seed_arg =
      "+verilator+seed+" + std::to_string(cfg.seed % 2147483646u + 1u);
  const char *argv[] = {"pmr_tb",
                        cfg.random_init ? "+verilator+rand+reset+2"
                                        : "+verilator+rand+reset+0",
                        seed_arg.c_str()};
  // The library reads errno after parsing a number without clearing it, so a
  // stale ERANGE from earlier math would fail the arguments.
  errno = 0;
  context->commandArgs(3, argv);
  // assertion failures are counted, not fatal, so a test can report them
  context->errorLimit(std::numeric_limits<int>::max());
  context->fatalOnError(false);
  Verilated::threadContextp(context);
  top = new Vpmr_top(context);

  clk_half_ps = 1.0e6 / cfg.clk_mhz / 2.0;
  tone_period_ps = 1.0e6 / cfg.tone_mhz;
  next_clk_ps = clk_half_ps;
  std::uniform_real_distribution<double> start(0.0, tone_period_ps);
  tone_grid_ps = start(rng) + 1.0;
  next_tone_ps = tone_grid_ps;

  // QUIET INPUTS
  top->clk = 0;
  top->tone_clk = 0;
  top->rst_n = 1;
  top->por_n = 1;
  top->tone_rst_n = 1;
  top->pd_xor = 0;
  top->pd_early = 0;
  for (int word = 0; word < 8; word++) top->dq_smp[word] = 0;
  top->dqs_smp = 0;
  top->smp_valid = 0;
  top->trn_gnt = 0;
  top->maint_ack = 0;
  top->psel = 0;
  top->penable = 0;
  top->pwrite = 0;
  top->paddr = 0;
  top->pwdata = 0;
  eval();
}

// The context is kept, because the library keeps pointers to the last
// context of each thread and would be left with a dangling one.
Bench::~Bench() {
  top->final();
  pmr_write_coverage(context);
  delete top;
}

void Bench::add_agent(Agent *agent) { agents.push_back(agent); }

void Bench::eval() {
  Verilated::threadContextp(context);
  context->time(static_cast<uint64_t>(now_ps));
  top->eval();
  if (context->errorCount() > 0) {
    error("%d assertion failure(s) reported by the model",
          context->errorCount());
    context->errorCount(0);
  }
}

// STEPPING
bool Bench::clk_rise_next() const {
  if (clk_level) return false;
  if (!timed.empty() && timed.begin()->first < next_clk_ps) return false;
  bool tone_edge_due = tone_running || tone_level;
  return !tone_edge_due || next_clk_ps <= next_tone_ps;
}

double Bench::next_clk_rise() const {
  return clk_level ? next_clk_ps + clk_half_ps : next_clk_ps;
}

void Bench::at_time(double ps, const std::function<void()> &action) {
  if (ps < now_ps)
    error("action set for %.3f ns, already past", ps / 1000.0);
  timed.emplace(std::max(ps, now_ps), action);
}

void Bench::step() {
  if (!tone_running && !tone_level) tone_paused = true;
  if (tone_paused && tone_running) {
    tone_paused = false;
    tone_grid_ps = now_ps + tone_period_ps / 2.0;
    next_tone_ps = tone_grid_ps;
  }

  bool tone_edge_due = tone_running || tone_level;
  bool clk_next = !tone_edge_due || next_clk_ps <= next_tone_ps;
  double edge_ps = clk_next ? next_clk_ps : next_tone_ps;
  if (!timed.empty() && timed.begin()->first < edge_ps) {
    auto first = timed.begin();
    std::function<void()> action = first->second;
    now_ps = first->first;
    timed.erase(first);
    action();
    return;
  }
  if (clk_next)
    clk_edge();
  else
    tone_edge();
}

void Bench::clk_edge() {
  now_ps = next_clk_ps;
  next_clk_ps += clk_half_ps;
  if (clk_level) {
    clk_level = false;
    top->clk = 0;
    eval();
    return;
  }

  for (Agent *agent : agents) agent->clk_before_edge(*this);
  // Settle the new inputs before the edge, so that assertions sample the same
  // values as the flops do.
  eval();
  clk_level = true;
  top->clk = 1;
  eval();
  clk_cycles++;
  for (Agent *agent : agents) agent->clk_after_edge(*this);

  if (++watchdog_count > watchdog_limit) {
    error("watchdog: %llu clk cycles passed",
          static_cast<unsigned long long>(watchdog_limit.load()));
    throw WatchdogHit();
  }
}

void Bench::tone_edge() {
  now_ps = next_tone_ps;
  if (tone_level) {
    tone_level = false;
    top->tone_clk = 0;
    eval();
    next_tone_ps = tone_grid_ps;
    if (cfg.tone_jitter_ps > 0.0)
      next_tone_ps += cfg.tone_jitter_ps * tone_gauss(rng);
    if (next_tone_ps <= now_ps) next_tone_ps = now_ps + 1.0;
    return;
  }

  for (Agent *agent : agents) agent->tone_before_edge(*this);
  eval();
  tone_level = true;
  top->tone_clk = 1;
  eval();
  tone_cycles++;
  for (Agent *agent : agents) agent->tone_after_edge(*this);
  next_tone_ps = tone_grid_ps + tone_period_ps / 2.0;
  tone_grid_ps += tone_period_ps;
}

void Bench::run_clk(uint64_t n) {
  uint64_t target = clk_cycles + n;
  while (clk_cycles < target) step();
}

bool Bench::run_until(const std::function<bool()> &cond,
                      uint64_t max_clk_cycles) {
  uint64_t limit = clk_cycles + max_clk_cycles;
  while (clk_cycles < limit) {
    run_clk(1);
    if (cond()) return true;
  }
  return false;
}

// RESETS
void Bench::set_por_n(bool v) {
  top->por_n = v;
  eval();
  if (!v)
    for (Agent *agent : agents) agent->on_por(*this);
}

void Bench::set_rst_n(bool v) {
  top->rst_n = v;
  eval();
}

void Bench::set_tone_rst_n(bool v) {
  top->tone_rst_n = v;
  eval();
}

void Bench::power_on() {
  set_por_n(false);
  set_rst_n(false);
  set_tone_rst_n(false);
  run_clk(kResetCycles);
  // the tone reset is held for whole tone cycles too
  uint64_t tone_target = tone_cycles + kResetCycles;
  while (tone_cycles < tone_target && tone_running) step();
  set_tone_rst_n(true);
  set_rst_n(true);
  set_por_n(true);
  // let every reset synchronizer release before the test goes on
  run_clk(kResetCycles * 2);
}

// The tone domain leaves reset ahead of the controller, so no lost tone
// shows in STICKY after power-on.
void Bench::power_on_tone_first() {
  set_por_n(false);
  set_rst_n(false);
  set_tone_rst_n(false);
  run_clk(4);
  set_tone_rst_n(true);
  set_por_n(true);
  run_clk(16);
  set_rst_n(true);
  run_clk(8);
}

// APB
uint32_t Bench::apb_transfer(bool write, uint32_t addr, uint32_t data,
                             bool *slverr) {
  top->psel = 1;
  top->penable = 0;
  top->pwrite = write;
  top->paddr = addr & 0xFFFu;
  top->pwdata = write ? data : 0;
  eval();
  run_clk(1);

  top->penable = 1;
  eval();
  uint32_t read_data = 0;
  bool error_flag = false;
  apb_cycles = 0;
  while (true) {
    while (!clk_rise_next()) step();
    apb_cycles++;
    bool ready = top->pready;
    read_data = top->prdata;
    error_flag = top->pslverr;
    step();
    if (ready) break;
    if (apb_cycles >= kApbTimeout) {
      // a hung bus leaves nothing to check, so the test ends here
      error("APB %s of 0x%03x: no pready in %u cycles",
            write ? "write" : "read", addr, kApbTimeout);
      throw WatchdogHit();
    }
  }

  top->psel = 0;
  top->penable = 0;
  top->pwrite = 0;
  eval();
  if (slverr) *slverr = error_flag;
  return read_data;
}

uint32_t Bench::apb_read(uint32_t addr, bool *slverr) {
  return apb_transfer(false, addr, 0, slverr);
}

void Bench::apb_write(uint32_t addr, uint32_t data, bool *slverr) {
  apb_transfer(true, addr, data, slverr);
}

// MESSAGES
void Bench::error(const char *fmt, ...) {
  error_count++;
  total_errors++;
  if (error_count > kPrintLimit) {
    if (error_count == kPrintLimit + 1)
      std::printf("ERROR further errors not printed\n");
    return;
  }
  char text[1024];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  std::printf("ERROR @%.0f ns clk %llu: %s\n", now_ps / 1000.0,
              static_cast<unsigned long long>(clk_cycles), text);
  std::fflush(stdout);
}

void Bench::info(const char *fmt, ...) {
  char text[1024];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  std::printf("INFO  @%.0f ns: %s\n", now_ps / 1000.0, text);
  std::fflush(stdout);
}
