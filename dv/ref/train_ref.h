#pragma once

#include <string>
#include <vector>

#include "../models/ctrl_model.h"
#include "../models/dram_model.h"
#include "../models/pi_model.h"

namespace train_ref {

// Linearization table of one interpolator as read back over APB. An invalid
// table maps every index to the equal raw code with residue 0.
struct Table {
  bool valid = false;
  int code[128];
  int residue[128];
  Table();
};

struct Sweep {
  int first = 0;
  int count = 128;
  bool full() const { return count == 128; }
  int point(int position) const { return (first + position) % 128; }
};

struct TrainConfig {
  Sweep sweep;
  unsigned wl_votes = 5;
  unsigned wl_confirm = 4;
  unsigned reads = 4;
  int start[PiBank::kPiNum] = {};  // START_CODE indices
  bool wl_en = true;
  bool rd_en = true;
  bool wr_en = true;

  // RETRIES, as written to RETRY_CFG
  unsigned retry_max = 0;
  unsigned wl_votes_wide = 9;
  unsigned reads_wide = 8;
  // every run opens with MPR_EXIT and WL_EXIT
  bool exit_commands = true;
};

// STAGES AND RUNS
enum Stage { STAGE_WL = 0, STAGE_RD = 1, STAGE_WR = 2 };
const int kStages = 3;

// Settings of one attempt: attempt 0 the programmed sweep, a retry 128
// points from SWEEP_FIRST with the wide votes or reads.
struct RunSettings {
  Sweep sweep;
  unsigned per_point = 1;  // votes or reads
};
RunSettings run_settings(const TrainConfig &cfg, int stage, unsigned attempt);

struct RunRecord {
  int stage = 0;
  unsigned attempt = 0;
  unsigned lanes = 0;   // lanes of the run
  unsigned failed = 0;  // lanes that failed it
  bool aborted = false; // cut short, so every lane of it failed
  RunSettings settings;
};

// DECISION RULES, positions in sweep order
int wl_edge(const std::vector<int> &votes, unsigned confirm, bool full);

struct Eye {
  bool found = false;
  int left = 0;  // positions
  int right = 0;
};
Eye find_eye(const std::vector<bool> &pass, bool full);

// center index from the left and right indices and their residues
int eye_center(int left, int right, int res_left, int res_right);

// RESULT OF ONE LANE
struct LaneResult {
  bool wl_ok = false;
  int edge = 0;
  bool rd_ok = false;
  int rd_left = 0, rd_right = 0, rd_center = 0;
  bool wr_ok = false;
  int wr_left = 0, wr_right = 0, wr_center = 0;
  // final indices of write DQS, write DQ and read DQS
  int final_index[3] = {};
  // sweep of the attempt that decided each stage
  Sweep sweep[kStages];
};

struct Prediction {
  LaneResult lane[dram::kLanes];
  std::vector<int> votes[dram::kLanes];
  std::vector<bool> rd_pass[dram::kLanes];
  std::vector<bool> wr_pass[dram::kLanes];
  std::vector<RunRecord> runs;
  unsigned fallen[kStages] = {};  // lanes failing their last attempt
};

// Decisions taken from the noise-free DRAM rule at each point. A lane that
// fails a stage is run again on the widened sweep when retries are set.
Prediction predict_ideal(const TrainConfig &cfg,
                         const std::vector<Table> &tables, const PiBank &bank,
                         const DramModel &dram);

// Decisions taken from the bursts that the controller really returned,
// retired by the arrival-window rule, run by run: attempt 0 on every lane,
// each retry on the lanes that failed the attempt before. A run that stops
// before its last command is taken as aborted. After the last run the log
// must hold exactly the exits that FINISH owes for the modes that may be
// open, replayed from the controller's open_at_log. Problems with the
// command sequence itself are appended to errors.
Prediction predict_from_log(const TrainConfig &cfg,
                            const std::vector<Table> &tables,
                            const CtrlModel &ctrl,
                            std::vector<std::string> &errors);

// Checks the positions that the block reported against the noise-free DRAM
// rule. A point counts as able to go either way when its phase lies within
// band steps of a decision boundary, so an edge passes when its own point
// could pass and its neighbour outside the run could fail. The centers must
// follow from the reported edges by the center formula.
struct NoiseBand {
  double leveling = 1.0;  // feedback chatter plus jitter, steps
  double eye = 0.5;       // jitter, steps
};
// The sweep of each lane and stage is taken from the plan, the prediction
// whose attempts decided the results.
std::vector<std::string> check_noise_band(const TrainConfig &cfg,
                                          const std::vector<Table> &tables,
                                          const PiBank &bank,
                                          const DramModel &dram,
                                          const LaneResult seen[dram::kLanes],
                                          const Prediction &plan,
                                          const NoiseBand &band);

// circular distance between two indices
int index_distance(int a, int b);

}  // namespace train_ref
