#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "../../sw/pmr_regs.h"
#include "../tb/bench.h"
#include "dram_model.h"

class Vpmr_top;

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
const int kPrbWrite = 9;
const int kPrbRead = 10;

const char *op_name(int op);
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
  unsigned settle = PMR_SETTLE_RESET;  // must match SETTLE
  unsigned exit_hold = 0;  // cycles an MPR_EXIT or WL_EXIT waits for its grant

  // MAINTENANCE WINDOWS
  // The controller grants the windows. A test that drives maint_ack itself
  // clears this, and the grant rule then follows maint_ack as it finds it.
  bool drive_maint = true;
  unsigned ack_min = 1;  // cycles from maint_req to maint_ack
  unsigned ack_max = 40;
  double ack_long_prob = 0.1;  // chance that a grant takes up to ack_long_max
  unsigned ack_long_max = 600;
  unsigned release_max = 3;  // cycles from the fall of maint_req to the drop
  bool withhold = false;     // no grant while set

  // APPLICATION TRAFFIC
  double app_rate = 0.0;  // chance of a command in each free cycle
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
  int select = 0;  // pattern expected by a PAT_READ, word of a PRB_READ
  uint64_t taken = 0;
  bool retired[dram::kLanes] = {};
  bool matched[dram::kLanes] = {};
  bool pass[dram::kLanes] = {};
  bool feedback[dram::kLanes] = {};
  uint64_t retired_at[dram::kLanes] = {};
  int codes[PiBank::kPiNum] = {};  // raw codes on the bus when taken
  uint64_t dq[dram::kLanes] = {};  // burst that retired it
  uint8_t dqs[dram::kLanes] = {};
};

struct CmdRecord {
  uint64_t cycle;
  uint8_t cmd;
  int codes[PiBank::kPiNum];  // raw codes on the bus when taken
};

// Modes that may be open by the rule of FINISH: each opened by its enter
// command taken and closed by its exit, both open after a reset.
struct OpenModes {
  bool mpr = false;
  bool wl = false;
  void take(uint8_t cmd) {
    int op = cmd & 0xF;
    if (op == ctrl::kMprEnter) mpr = true;
    if (op == ctrl::kMprExit) mpr = false;
    if (op == ctrl::kWlEnter) wl = true;
    if (op == ctrl::kWlExit) wl = false;
  }
};

// Early drop of maint_ack. A plan is armed from the grant with ordinal
// window (grants after init_done, from 0) until it fires.
enum DropEvent {
  DROP_CYCLE,    // delay cycles after maint_ack rose, at least one
  DROP_PENDING,  // delay cycles after a code change past the first skip of
                 // the window, its strobe still pending
  DROP_STROBE,   // delay cycles after a strobe past the first skip
  DROP_MPR,      // delay cycles after MPR_ENTER, still in MPR mode
  DROP_WL,       // delay cycles after WL_ENTER, still leveling
  DROP_READ,     // delay cycles after a read past the first skip, with a
                 // read in flight
  DROP_RETIRED,  // delay cycles after a read past the first skip retired
  // The events below look at the retrain slot of a window, which opens
  // with the first MPR_EXIT that the window requests.
  DROP_WAITING,  // a slot command in opcodes has waited delay cycles for
                 // its grant
  DROP_PAUSE,    // delay cycles after a write-eye point of a slot ended, once
                 // T + P as the ports show it has reached skip cycles
  DROP_PART_END,  // delay cycles after the tracker's part ended (skip
                  // commands taken, reads retired, codes home and settled),
                  // before the slot has sent a command
  DROP_EXIT       // delay cycles after the edge at which a slot's MPR_EXIT
                  // was taken after its MPR_READs, with no code changed since
};

struct DropPlan {
  unsigned window = 0;
  DropEvent event = DROP_CYCLE;
  unsigned skip = 0;
  unsigned delay = 0;
  uint32_t opcodes = 0;        // DROP_WAITING, bit per opcode
  unsigned restore_delay = 0;  // edges from the drop to the restore grant,
                               // 0 for the usual grant delay
  bool fired = false;
  uint64_t cycle = 0;   // first edge with maint_ack low
  uint64_t anchor = 0;  // edge of the event that the delay counts from
  uint8_t waiting = 0;  // command withdrawn at the drop, 0 for none
  unsigned slice_time = 0;  // DROP_PAUSE, T + P at the end of the point
  bool strobed = false;     // DROP_PAUSE, only after a point whose move
                            // raised pi_update
  uint64_t settled = 0;  // DROP_PART_END, first edge with the part ended and
                         // the last strobe SETTLE + 1 edges back
};

// One grant. Cycles are clk edges: a rise or fall is the first edge at
// which the new level is seen.
struct WindowRecord {
  uint64_t req_rise = 0;  // rise of the maint_req that the grant answers
  uint64_t ack_rise = 0;
  uint64_t req_fall = 0;  // 0 when maint_ack fell first
  uint64_t ack_fall = 0;  // 0 while open
  bool mission = false;   // granted with init_done high
  bool early = false;     // maint_ack dropped before maint_req fell
  bool restore = false;   // granted after an early drop, req_rise the drop
  bool cut = false;       // ended by a reset
  int drop = -1;          // index of the plan that fired in it
  unsigned commands = 0;
  uint64_t slot_start = 0;  // first MPR_EXIT request of a slot, 0 for none
  unsigned slot_commands = 0;
  uint64_t length() const {
    return req_fall > ack_rise ? req_fall - ack_rise : 0;
  }
};

class CtrlModel : public Agent {
 public:
  CtrlModel(Bench &bench, DramModel &dram, const CtrlConfig &cfg,
            uint64_t seed);

  CtrlConfig cfg;
  std::vector<Fault> faults;
  std::vector<DropPlan> drops;

  // WINDOWS AND APPLICATION TRAFFIC, kept across boots
  std::vector<WindowRecord> windows;
  std::vector<uint64_t> req_rises;  // every rise of maint_req
  unsigned mission_grants = 0;
  uint64_t app_reads = 0;
  uint64_t app_writes = 0;
  uint64_t app_checks = 0;  // whole-region checks
  unsigned app_errors = 0;
  unsigned window_errors = 0;
  unsigned restore_errors = 0;  // commands other than an exit it needs
  // compares the whole application region with the controller's own data
  void check_app(const char *when);

  // LOG OF THE CURRENT BOOT
  std::vector<CmdRecord> cmds;
  std::vector<ReadRecord> reads;
  std::vector<int> write_selects;
  unsigned proto_events = 0;  // dropped bursts and expired windows
  unsigned faults_applied = 0;
  unsigned strobe_violations = 0;
  unsigned move_violations = 0;
  uint64_t stalled_requests = 0;      // cycles a request waited in a stall
  unsigned exits_held = 0;            // exits granted after exit_hold
  std::vector<std::string> messages;  // first errors, kept for the summary
  void clear_log();

  // MODES THAT MAY BE OPEN
  // open_at_log holds them before the first command of the log taken after
  // edge log_since, which is the last reset when one came after clear_log.
  // A model that has seen no reset starts with neither open, so a log
  // written by hand owes no exit to FINISH.
  OpenModes open_modes;
  OpenModes open_at_log;
  uint64_t log_since = 0;

  // reads of one opcode in command order
  std::vector<const ReadRecord *> reads_of(int opcode) const;
  bool idle() const;

  void clk_before_edge(Bench &b) override;
  void clk_after_edge(Bench &b) override;

 private:
  struct Pending {
    int read = -1;   // index into reads, -1 for a write
    int select = 0;  // pattern of a write, word of a probe write
    bool probe = false;
    Transfer transfer;
    bool stray = false;
  };
  enum AckState { ACK_IDLE, ACK_WAIT, ACK_HIGH, ACK_RELEASE };

  Bench &bench;
  DramModel &dram;
  std::mt19937_64 rng;
  uint64_t cycle = 0;

  // command port
  bool req_seen = false;
  uint8_t cmd_seen = 0;
  bool taken_last = false;
  unsigned stall_left = 0;
  bool write_phase = false;
  bool mode_left = false;  // mode left by a reset or a recalibration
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
  bool pending[PiBank::kPiNum] = {};
  uint64_t last_strobe = 0;

  // maintenance handshake
  AckState ack_state = ACK_IDLE;
  bool ack = false;
  bool req_level = false;
  uint64_t req_since = 0;
  uint64_t ack_at = 0;
  bool dropped = false;        // from an early drop to the restore grant
  bool restore_wait = false;  // the same, cleared by the fall of init_done
  uint64_t drop_edge = 0;     // edge of the last early drop
  bool late_landed[PiBank::kPiNum] = {};

  // events of the open window, for the drop plans
  unsigned window_changes = 0;
  unsigned window_strobes = 0;
  unsigned window_reads = 0;
  unsigned window_retired = 0;
  uint64_t last_change = 0;
  uint64_t last_read = 0;
  uint64_t last_retired = 0;
  uint64_t mode_since = 0;
  unsigned window_taken = 0;
  uint64_t cmd_since = 0;  // edge from which the request in view has waited
  uint64_t point_strobe = 0;  // last strobe before the point's first command
  uint64_t point_write = 0;     // PAT_WRITE of the point
  uint64_t point_previous = 0;  // PAT_WRITE of the point before, or slot start
  bool point_read = false;    // the last command of the slot was a PAT_READ
  bool slot_read = false;     // an MPR_READ of the slot since its last exit
  uint64_t exit_taken = 0;    // MPR_EXIT taken after the slot's MPR_READs
  uint64_t home_since = 0;    // edge from which the tracker's codes are home
  int codes_open[PiBank::kPiNum] = {};   // at the grant
  int codes_first[PiBank::kPiNum] = {};  // at the first command taken

  // application data as the controller wrote it
  std::vector<uint64_t> app_data[dram::kLanes];

  void reset_state();
  void take(uint8_t cmd, uint64_t edge);
  void schedule(int read, int lane, uint64_t edge);
  void place(int lane, uint64_t t, const Pending &p);
  void retire(uint64_t edge, int lane, const Burst *burst);
  bool may_move(int pi, bool maint_req) const;
  bool late_step(int pi);
  bool drop_due(uint64_t edge);
  void drive_ack(Vpmr_top *top, uint64_t edge);
  void watch_window(Vpmr_top *top);
  void app_traffic(Vpmr_top *top);
  void report(const char *fmt, ...);
};
