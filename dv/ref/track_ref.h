#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "train_ref.h"

namespace track_ref {

const int kLanes = 4;
const int kPiNum = 13;
const int kSlots = 8;
const int kMaxPoints = 8;
const int kPeriod = 65536;

// edges of a lane, in the bit order of TRK_CFG.EDGE_SET and TRK_EDGE
enum Edge { RD_LEFT, RD_RIGHT, WR_LEFT, WR_RIGHT, kEdgeNum };

inline int pi_wdqs(int lane) { return 3 * lane; }
inline int pi_wdq(int lane) { return 3 * lane + 1; }
inline int pi_rdqs(int lane) { return 3 * lane + 2; }
inline bool is_read_edge(int edge) { return edge == RD_LEFT || edge == RD_RIGHT; }
inline bool is_left_edge(int edge) { return edge == RD_LEFT || edge == WR_LEFT; }
inline int edge_pi(int lane, int edge) {
  return is_read_edge(edge) ? pi_rdqs(lane) : pi_wdq(lane);
}

// TRK_CFG fields and RETRY_CFG.SPAN as written, at their reset values
struct Settings {
  unsigned span = 1;
  unsigned retry_span = 4;
  unsigned reads = 4;
  unsigned edge_set = 0xF;
  unsigned hyst = 32;
  unsigned acc = 4;
  unsigned persist = 1;

  int span_used(bool widened) const;
  int reads_used() const;        // R
  int write_reads_used() const;  // R', probe words of a write point
  int acc_used() const;
  int persist_used() const;  // K
  uint32_t trk_cfg(bool track_en, bool recover_en) const;
};

// a read window probes read edges, a write window write edges
bool write_window(unsigned n);

// PHASE ARITHMETIC
int mod128(int value);
int wrap16(int64_t value);
int sd(int64_t value);  // low 16 bits as a signed value
int64_t shift_down(int64_t value, int bits);  // arithmetic, toward minus infinity
int ph(const train_ref::Table &table, int index);

// Probe point indices of an edge, outside first; returns m = 2S.
int probe_points(int estimate, int span, bool left, int points[kMaxPoints]);

// W_e from the phases and match counts of the points, outside first. With
// arrived given, a point counts only its reads whose burst came, in the
// scale of all its reads. reads is R, or R' for a write edge.
// With indices given (the point indices, outside first), the end points
// hold the estimate against their grid points, reach past them (512 for a
// read edge, 1024 for a write edge).
int window_estimate(const int *phases, const int *matches, int count,
                    int reads, bool left, const int *arrived = nullptr,
                    const int *indices = nullptr, int reach = 512);
// chance-corrected count G of one point, r of its R reads arrived
int64_t point_count(int matches, int arrived, int reads);

int64_t q_of(int count);  // 2^16 / count rounded, count 1 to 8

struct History {
  int slot[kSlots] = {};
  bool valid[kSlots] = {};
  void clear();
};
// new estimate once slot n mod 8 has been written
int accumulate(int estimate, const History &history, unsigned n, int acc);

struct Decision {
  int center = 0;     // C
  int neighbour = 0;  // V
  int distance = 0;   // D
  int direction = 1;  // s
  bool move = false;
  int target = 0;  // W + s when moving, else W
};
// The move rule alone: move and target tell whether a move is wanted.

// Persistence of one decided interpolator: counts the decisions in a row
// that want a move in one direction. Returns true when the move is made,
// after which the count is cleared.
bool persist(bool wanted, int direction, int k, int &wanted_direction,
             int &count);
Decision decide(const train_ref::Table &table, int work, int left, int right,
                int hyst);

// TRK_EDGE field of an estimate against a working index
int edge_field(int estimate, int work);

// OBSERVED WINDOW
// One command taken by the controller, with the raw codes on the bus at the
// edge that took it and, for a read, the bursts that retired it.
struct Command {
  uint64_t cycle = 0;
  uint8_t cmd = 0;
  int codes[kPiNum] = {};
  bool read = false;
  bool matched[kLanes] = {};
  uint64_t dq[kLanes] = {};
  uint8_t dqs[kLanes] = {};
  uint64_t retired = 0;  // edge at which its last lane retired
  int opcode() const { return cmd & 0xF; }
  int select() const { return cmd >> 4; }
};

struct CodeChange {
  uint64_t cycle = 0;
  int pi = 0;
  int code = 0;
};

// One window from the rise to the fall of maint_req
struct WindowLog {
  uint64_t open = 0;
  uint64_t grant = 0;
  uint64_t drop = 0;  // first edge with maint_ack low before the fall, or 0
  uint64_t close = 0;
  int code_open[kPiNum] = {};
  int code_close[kPiNum] = {};
  std::vector<Command> commands;
  std::vector<CodeChange> changes;
  bool early() const { return drop != 0; }
};

// Trained results of a lane, as the boot or a retrain left them
struct LaneSetup {
  bool rd_ok = false;
  bool wr_ok = false;
  int rd_left = 0;
  int rd_right = 0;
  int wr_left = 0;
  int wr_right = 0;
};

// PLAN OF ONE TRACKING WINDOW
struct Plan {
  unsigned n = 0;
  int pattern = 0;  // c
  bool write = false;  // a write window
  bool rd_tracked[kLanes] = {};
  bool wr_tracked[kLanes] = {};
  bool decided[kPiNum] = {};
  Decision decision[kPiNum];
  int work[kPiNum] = {};   // working index at preparation
  int moved[kPiNum] = {};  // index after step 1
  bool probed[kLanes][kEdgeNum] = {};
  int count[kLanes][kEdgeNum] = {};
  int points[kLanes][kEdgeNum][kMaxPoints] = {};
  int read_steps = 0;   // probe points of a read window
  int write_steps = 0;  // probe points of a write window
  int per_point = 0;    // commands of a point, R or R'
  bool wanted[kPiNum] = {};  // the move rule wants a move
  std::vector<uint8_t> commands;
};

// Drift tracker of the interface note, section Mission, fed with what the
// ports showed. A lane that the reference does not follow (a lane handed to
// a retrain, for example) is neither checked nor tracked by it.
class Tracker {
 public:
  Settings settings;
  std::vector<train_ref::Table> tables;  // as read back, one per interpolator
  unsigned drop_margin = 5;  // saves survive a drop this late after the center read
  unsigned late_cycles = 4;  // a step launched before a drop may land this late

  // working indices after a boot and the lanes' trained edges
  void start(const LaneSetup lanes[kLanes], const int work[kPiNum]);
  void follow(int lane, bool on);
  // a lane back from a retrain, with its new results and working indices
  // (write DQS, write DQ, read DQS); it is armed in the next window
  void rejoin(int lane, const LaneSetup &results, const int work[3]);
  bool followed(int lane) const { return follow_lane[lane]; }
  // commands after the tracker's own in a window belong to a retrain slot
  bool slots = false;

  // checks one window against the note and moves the state on
  void window(const WindowLog &log, std::vector<std::string> &problems);

  // EXPECTED STATE
  unsigned n() const { return window_n; }
  bool restore_due() const { return restore_next; }
  int work(int pi) const { return work_index[pi]; }
  int good(int pi) const { return good_index[pi]; }
  bool owned(int pi) const;  // tracked interpolator of a followed lane
  bool armed(int lane) const { return lane_armed[lane]; }
  bool edge_known(int lane) const { return edge_valid[lane]; }
  uint32_t trk_edge(int lane) const { return edge_register[lane]; }
  int estimate(int lane, int edge) const { return estimates[lane][edge]; }
  bool verdicts_known() const { return center_known; }
  unsigned center_fail() const { return center_fails; }
  unsigned faulty() const { return faulty_lanes; }
  // a save that the codes after a drop could not settle; the working index
  // must then be one of the two
  bool save_open(int pi) const { return open_save[pi]; }
  int save_choice(int pi, int which) const {
    return which ? open_new[pi] : work_index[pi];
  }
  void settle_save(int pi, int index);
  const Plan &plan() const { return last_plan; }
  // plan of the next tracking window as it would be prepared now
  Plan preview() const;
  // raw code of every interpolator when command index of a window is taken,
  // -1 where it is not followed and -2 where it keeps its code from the open
  void expected_codes(const Plan &plan, const bool passed[kLanes],
                      size_t index, int codes[kPiNum]) const;

  struct Stats {
    unsigned tracking = 0;
    unsigned dropped = 0;
    unsigned restores = 0;
    unsigned moves = 0;
    unsigned probes[kEdgeNum] = {};
    unsigned center_fails = 0;
    unsigned slot_commands = 0;
    // decisions whose neighbour V, the fourth index when no nearer one
    // qualified, lies within HYST of the working phase, with the center more
    // than a step away
    unsigned held = 0;
  } stats;

 private:
  bool follow_lane[kLanes] = {true, true, true, true};
  LaneSetup setup[kLanes];
  int work_index[kPiNum] = {};
  int good_index[kPiNum] = {};
  bool lane_armed[kLanes] = {};
  int estimates[kLanes][kEdgeNum] = {};
  History history[kLanes][kEdgeNum];
  int wanted_direction[kPiNum] = {};  // persistence, 0 for none
  int wanted_count[kPiNum] = {};
  bool fresh[kPiNum] = {};  // a valid slot of its edges since its decision
  bool edge_valid[kLanes] = {true, true, true, true};
  uint32_t edge_register[kLanes] = {};
  unsigned window_n = 0;
  bool restore_next = false;
  bool center_known = true;
  unsigned center_fails = 0;
  unsigned fail_row[kLanes] = {};
  unsigned faulty_lanes = 0;
  bool open_save[kPiNum] = {};
  int open_new[kPiNum] = {};
  bool mpr_open = false;
  bool wl_open = false;
  int late_goal[kPiNum] = {-1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1};
  Plan last_plan;

  int code_of(int pi, int index) const;
  bool lane_tracked(int lane) const;
  Plan prepare();
  void targets(const Plan &plan, const bool passed[kLanes], int pi,
               std::vector<int> &list) const;
  void check_walks(const WindowLog &log, const Plan *plan,
                   const bool passed[kLanes], bool complete,
                   std::vector<std::string> &problems);
  void restore(const WindowLog &log, std::vector<std::string> &problems);
  void modes(const WindowLog &log);
};

// WINDOW PROTOCOL
// Edges are counted as the bench counts them: a rise or fall of maint_req at
// edge t is first seen high or low after edge t.
const uint64_t kPrepareCycles = 420;  // preparation, at most

// What a rise of maint_req waits for
struct RiseCause {
  uint64_t due = 0;            // edge at which the interval falls due
  uint64_t ack_low = 0;        // first edge at which maint_ack is seen low
                               // after the last window, 0 for the first rise
  uint64_t prepare_start = 0;  // edge at which the preparation starts
};

struct RiseBounds {
  uint64_t first = 0;
  uint64_t last = 0;
};

// earliest and latest edge of the rise
RiseBounds rise_bounds(const RiseCause &cause);

// Which of several TRK_CFG writes a tracking window uses: the last one whose
// access edge lies before the edge at which its preparation starts. Returns
// -1 when none does, and sets close when a write lands on that edge or the
// one before, where either value may be taken.
int setting_in_force(const std::vector<uint64_t> &write_edges,
                     uint64_t prepare_start, bool &close);

// DQ bits of a lane's burst that equal the pattern of the read, 0 when the
// read expired
int dq_matches(const Command &read, int lane);
bool read_passes(const Command &read, int lane);

}  // namespace track_ref
