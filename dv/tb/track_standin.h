#pragma once

#include <cstdint>

#include "bench.h"
#include "mission_env.h"

// Scripted stand-in for the tracker. It overwrites the mission outputs of
// the top level after every edge, ahead of every model, and runs the
// windows of the note as the reference plans them: the interval, the steps
// with their walks and commands, early drops and restore windows. It lets
// the mission harness and the reference be run end to end without the
// tracker in the design. Registers are not modelled.
class TrackStandIn : public Agent {
 public:
  explicit TrackStandIn(MissionEnv *&env);

  bool active = false;
  unsigned windows = 0;
  unsigned restores = 0;

  // takes over from the design's codes, with tracking enabled from now
  void start(Bench &bench);
  void clk_after_edge(Bench &bench) override;

 private:
  enum Phase { IDLE, WAIT, RUN, RESTORE };
  MissionEnv *&env;
  Phase phase = IDLE;
  bool req = false;
  bool ack_level = false;
  bool ack_low_seen = true;
  bool trn_req = false;
  uint8_t trn_cmd = 0;
  uint64_t next_rise = 0;
  int code[track_ref::kPiNum] = {};
  int target[track_ref::kPiNum] = {};
  int pending = 0;  // interpolators with a change waiting for its strobe
  uint64_t changed_at[track_ref::kPiNum] = {};
  bool strobe_due[track_ref::kPiNum] = {};
  uint64_t settle_until[track_ref::kPiNum] = {};

  track_ref::Plan plan;
  size_t step = 0;  // command of the plan next to send
  bool passed[track_ref::kLanes] = {};
  bool verdict = false;
  size_t center_read = 0;  // index into ctrl.reads

  bool settled(uint64_t now) const;
  void walk(uint64_t now, uint32_t &update);
  void drive(Bench &bench, uint32_t update);
  void aim(size_t index);
};
