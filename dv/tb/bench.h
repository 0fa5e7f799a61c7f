// Top-level bench: clocks, resets, APB driver and model agents around Vpmr_top
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

class Vpmr_top;
class VerilatedContext;
class Bench;

// Thrown when the clk cycles of one test pass its watchdog bound
struct WatchdogHit {};
// bound on the clk cycles of all benches of the running test
void pmr_set_watchdog(uint64_t clk_cycles);
// errors of all benches since the last pmr_set_watchdog
unsigned pmr_total_errors();

// A model hooked to the bench. Inputs are set in the "before" calls, outputs
// are read in the "after" calls.
struct Agent {
  virtual ~Agent() {}
  virtual void clk_before_edge(Bench &) {}
  virtual void clk_after_edge(Bench &) {}
  virtual void tone_before_edge(Bench &) {}
  virtual void tone_after_edge(Bench &) {}
  virtual void on_por(Bench &) {}
};

struct BenchConfig {
  uint64_t seed = 1;
  double clk_mhz = 80.0;
  double tone_mhz = 76.984;
  double tone_jitter_ps = 0.0;  // rms, on tone edges
  bool random_init = true;      // random initial state of every flop
};

class Bench {
 public:
  explicit Bench(const BenchConfig &cfg);
  ~Bench();

  Vpmr_top *top;
  BenchConfig cfg;
  std::mt19937_64 rng;

  double now_ps = 0.0;          // time of the last evaluated edge
  uint64_t clk_cycles = 0;      // rising clk edges since construction
  uint64_t tone_cycles = 0;     // rising tone edges since construction
  bool tone_running = true;     // false stops tone_clk (lost tone)

  void add_agent(Agent *agent);

  // advance to the next clock edge of either clock
  void step();
  // n rising clk edges
  void run_clk(uint64_t n);
  // run until cond() is true after a rising clk edge; false on timeout
  bool run_until(const std::function<bool()> &cond, uint64_t max_clk_cycles);
  // Runs action at time ps, as a step of its own between clock edges. An
  // action due at the time of an edge runs after that edge.
  void at_time(double ps, const std::function<void()> &action);
  // time of the next rising clk edge, and while the tone runs the nominal
  // time of the next rising tone edge
  double next_clk_rise() const;
  double next_tone_rise() const { return tone_grid_ps; }

  // resets, asynchronous to both clocks: applied at the current time
  void set_por_n(bool v);
  void set_rst_n(bool v);
  void set_tone_rst_n(bool v);
  // por_n, rst_n and tone_rst_n low for a few cycles, then released
  void power_on();
  void power_on_tone_first();

  // APB transfers, blocking; return the number of cycles taken
  uint32_t apb_read(uint32_t addr, bool *slverr = nullptr);
  void apb_write(uint32_t addr, uint32_t data, bool *slverr = nullptr);
  unsigned apb_cycles = 0;      // access cycles of the last transfer

  // failure bookkeeping: a test passes when errors() is zero at its end
  void error(const char *fmt, ...);
  void info(const char *fmt, ...);
  unsigned errors() const { return error_count; }

 private:
  std::vector<Agent *> agents;
  double next_clk_ps, next_tone_ps;
  bool clk_level = false, tone_level = false;
  unsigned error_count = 0;

  VerilatedContext *context;
  double clk_half_ps, tone_period_ps;
  double tone_grid_ps;          // nominal time of the next rising tone edge
  bool tone_paused = false;
  std::normal_distribution<double> tone_gauss{0.0, 1.0};
  std::multimap<double, std::function<void()>> timed;

  void clk_edge();
  void tone_edge();
  void eval();
  bool clk_rise_next() const;
  uint32_t apb_transfer(bool write, uint32_t addr, uint32_t data,
                        bool *slverr);
};

// Test registry
struct TestArgs {
  uint64_t seed = 1;
  std::string name;
  bool quick = false;  // shorter runs for smoke tests
  // --set KEY=VALUE settings of a test that takes them; a key that the test
  // never asks for fails the run
  std::map<std::string, std::string> settings;
  mutable std::map<std::string, bool> asked;
  double number(const std::string &key, double fallback) const;
};
typedef int (*TestFn)(const TestArgs &);  // returns number of errors
struct TestReg {
  TestReg(const char *name, TestFn fn);
};
#define PMR_TEST(name)                                  \
  static int name(const TestArgs &);                    \
  static TestReg reg_##name(#name, name);               \
  static int name(const TestArgs &args)
