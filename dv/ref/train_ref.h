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
};

struct Prediction {
  LaneResult lane[dram::kLanes];
  std::vector<int> votes[dram::kLanes];
  std::vector<bool> rd_pass[dram::kLanes];
  std::vector<bool> wr_pass[dram::kLanes];
};

// Decisions taken from the noise-free DRAM rule at each point.
Prediction predict_ideal(const TrainConfig &cfg,
                         const std::vector<Table> &tables, const PiBank &bank,
                         const DramModel &dram);

// Decisions taken from the bursts that the controller really returned,
// retired by the arrival-window rule. Problems with the command sequence
// itself are appended to errors.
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
std::vector<std::string> check_noise_band(const TrainConfig &cfg,
                                          const std::vector<Table> &tables,
                                          const PiBank &bank,
                                          const DramModel &dram,
                                          const LaneResult seen[dram::kLanes],
                                          const NoiseBand &band);

// circular distance between two indices
int index_distance(int a, int b);

}  // namespace train_ref
