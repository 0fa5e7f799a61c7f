#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "../tb/bench.h"
#include "dram_model.h"

// OPCODES
namespace ctrl {
const int kWlEnter = 1;
const int kWlPulse = 2;
const int kWlExit = 3;
const int kMprEnter = 4;
const int kMprRead = 5;
const int kMprExit = 6;
const int kPatWrite = 7;
const int kPatRead = 8;
}  // namespace ctrl

struct CtrlConfig {
  double gnt_prob = 0.7;     // trn_gnt high in a cycle outside a stall
  double stall_prob = 0.0;   // chance per cycle that a stall starts
  unsigned stall_min = 200;  // stall length in cycles
  unsigned stall_max = 2000;
  unsigned lat_min = 4;  // must match TRN_LAT
  unsigned lat_max = 32;
  unsigned wr_lat = 8;
  bool lat_fixed = false;  // every burst at lat_value, else random
  unsigned lat_value = 32;
};

enum FaultKind { FAULT_DROP, FAULT_EXTRA, FAULT_LATE };

// Applied to the burst of one lane for the n-th command of an opcode.
struct Fault {
  FaultKind kind;
  int opcode;
  unsigned ordinal;
  int lane;
  unsigned delay;  // cycles past the window for a late burst
};

// One read or leveling pulse as the controller saw it, retired by the
// arrival-window rule of the interface note.
struct ReadRecord {
  int opcode = 0;
  int select = 0;  // pattern expected by a PAT_READ
  uint64_t taken = 0;
  bool retired[dram::kLanes] = {};
  bool matched[dram::kLanes] = {};
  bool pass[dram::kLanes] = {};
  bool feedback[dram::kLanes] = {};
  uint64_t retired_at[dram::kLanes] = {};
  int codes[PiBank::kPiNum] = {};  // raw codes on the bus when taken
};

struct CmdRecord {
  uint64_t cycle;
  uint8_t cmd;
};

class CtrlModel : public Agent {
 public:
  CtrlModel(Bench &bench, DramModel &dram, const CtrlConfig &cfg,
            uint64_t seed);

  CtrlConfig cfg;
  std::vector<Fault> faults;

  // LOG OF THE CURRENT BOOT
  std::vector<CmdRecord> cmds;
  std::vector<ReadRecord> reads;
  std::vector<int> write_selects;
  unsigned proto_events = 0;  // dropped bursts and expired windows
  unsigned faults_applied = 0;
  unsigned strobe_violations = 0;
  unsigned move_violations = 0;
  uint64_t stalled_requests = 0;      // cycles a request waited in a stall
  std::vector<std::string> messages;  // first errors, kept for the summary
  void clear_log();

  // reads of one opcode in command order
  std::vector<const ReadRecord *> reads_of(int opcode) const;
  bool idle() const;

  void clk_before_edge(Bench &b) override;
  void clk_after_edge(Bench &b) override;

 private:
  struct Pending {
    int read = -1;   // index into reads, -1 for a write
    int select = 0;  // pattern of a write
    Transfer transfer;
    bool stray = false;
  };
  enum Mode { MODE_NONE, MODE_WL, MODE_MPR };

  Bench &bench;
  DramModel &dram;
  std::mt19937_64 rng;
  uint64_t cycle = 0;

  // command port
  bool req_seen = false;
  uint8_t cmd_seen = 0;
  bool taken_last = false;
  unsigned stall_left = 0;
  Mode mode = MODE_NONE;
  bool write_phase = false;
  int last_select = 0;
  unsigned ordinal[16] = {};

  // bursts and writes in flight
  std::map<uint64_t, Pending> bursts[dram::kLanes];
  uint64_t last_burst[dram::kLanes] = {};
  std::map<uint64_t, Pending> writes;
  uint64_t last_write_out = 0;
  std::deque<int> open_reads;
  uint64_t busy_until = 0;

  // code watch
  int codes[PiBank::kPiNum] = {};
  bool codes_known = false;
  bool init_seen = false;
  bool window_now = false;  // maint_req and maint_ack high
  bool moved_outside[PiBank::kPiNum] = {};  // code changed since the window closed

  void reset_state();
  void take(uint8_t cmd, uint64_t edge);
  void schedule(int read, int lane, uint64_t edge);
  void place(int lane, uint64_t t, const Pending &p);
  void retire(uint64_t edge, int lane, const Burst *burst);
  bool may_move(int pi) const;
  void report(const char *fmt, ...);
};
