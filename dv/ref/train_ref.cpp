#include "train_ref.h"

#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>

namespace train_ref {

namespace {

int mod128(int value) { return ((value % 128) + 128) % 128; }

double phase_at(const PiBank &bank, const std::vector<Table> &tables, int pi,
                int index) {
  return bank.code_phase(pi, tables[pi].code[index]) + bank.offset(pi);
}

std::string format(const char *fmt, ...) {
  char text[320];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  return text;
}

// names of the first few commands, with the byte where a field is set
std::string command_list(const std::vector<uint8_t> &cmds) {
  static const char *names[] = {"NONE",      "WL_ENTER", "WL_PULSE",
                                "WL_EXIT",   "MPR_ENTER", "MPR_READ",
                                "MPR_EXIT",  "PAT_WRITE", "PAT_READ",
                                "PRB_WRITE", "PRB_READ"};
  const size_t kShown = 6;
  if (cmds.empty()) return "nothing";
  std::string text;
  for (size_t i = 0; i < cmds.size() && i < kShown; i++) {
    int op = cmds[i] & 0xF;
    if (!text.empty()) text += ", ";
    text += op <= 10 ? names[op] : "UNKNOWN";
    if (cmds[i] > 10) text += format(" (0x%02x)", cmds[i]);
  }
  if (cmds.size() > kShown)
    text += format(" and %zu more", cmds.size() - kShown);
  return text;
}

}  // namespace

Table::Table() {
  for (int k = 0; k < 128; k++) {
    code[k] = k;
    residue[k] = 0;
  }
}

int index_distance(int a, int b) {
  int d = mod128(a - b);
  return d > 64 ? 128 - d : d;
}

// LEVELING EDGE
int wl_edge(const std::vector<int> &votes, unsigned confirm, bool full) {
  int n = int(votes.size());
  int best = -1;
  int best_run = 0;
  for (int i = 0; i < n; i++) {
    if (votes[i] != 1) continue;
    if (i == 0 && !full) continue;
    if (votes[(i + n - 1) % n] != 0) continue;
    int run = 0;
    while (run < n && (full || i + run < n) && votes[(i + run) % n] == 1) run++;
    if (run >= int(confirm) && run > best_run) {
      best = i;
      best_run = run;
    }
  }
  return best;
}

// EYE
Eye find_eye(const std::vector<bool> &pass, bool full) {
  int n = int(pass.size());
  Eye eye;
  int best_run = 0;
  int passing = 0;
  for (bool b : pass) passing += b;
  if (passing == n && n > 0) {
    eye.found = true;
    eye.left = 0;
    eye.right = n - 1;
    return eye;
  }
  for (int i = 0; i < n; i++) {
    if (!pass[i]) continue;
    bool starts = i == 0 ? !full || !pass[n - 1] : !pass[i - 1];
    if (!starts) continue;
    int run = 0;
    while (run < n && (full || i + run < n) && pass[(i + run) % n]) run++;
    if (run > best_run) {
      best_run = run;
      eye.found = true;
      eye.left = i;
      eye.right = (i + run - 1) % n;
    }
  }
  return eye;
}

int eye_center(int left, int right, int res_left, int res_right) {
  int right_unwrapped = right >= left ? right : right + 128;
  int sum = 512 * left + 16 * res_left + 512 * right_unwrapped + 16 * res_right;
  int c = sum >> 1;
  return mod128((c + 256) >> 9);
}


RunSettings run_settings(const TrainConfig &cfg, int stage, unsigned attempt) {
  RunSettings r;
  r.sweep.first = cfg.sweep.first;
  r.sweep.count = std::min(std::max(cfg.sweep.count, 1), 128);
  unsigned reads = cfg.reads ? cfg.reads : 1;
  r.per_point = stage == STAGE_WL ? cfg.wl_votes : reads;
  if (attempt == 0) return r;
  r.sweep.count = 128;
  unsigned wide_reads = cfg.reads_wide ? cfg.reads_wide : 1;
  r.per_point = stage == STAGE_WL ? cfg.wl_votes_wide : wide_reads;
  return r;
}

namespace {

void start_lane(const TrainConfig &cfg, int l, LaneResult &r) {
  for (int k = 0; k < 3; k++) r.final_index[k] = cfg.start[3 * l + k];
  for (int stage = 0; stage < kStages; stage++) r.sweep[stage] = cfg.sweep;
}

// Leveling result of one lane from its votes; false when no edge
bool level_lane(const TrainConfig &cfg, const Sweep &sweep,
                const std::vector<int> &votes, LaneResult &r) {
  int position = wl_edge(votes, cfg.wl_confirm, sweep.full());
  r.sweep[STAGE_WL] = sweep;
  r.wl_ok = position >= 0;
  r.edge = 0;
  if (!r.wl_ok) return false;
  r.edge = sweep.point(position);
  r.final_index[0] = r.edge;
  r.final_index[1] = mod128(r.edge + 32);
  return true;
}

// Eye result of one lane from its passing points; false when no eye
bool eye_lane(const std::vector<Table> &tables, const Sweep &sweep,
              const std::vector<bool> &pass, int l, bool write,
              LaneResult &r) {
  int pi = write ? dram::pi_wdq(l) : dram::pi_rdqs(l);
  Eye eye = find_eye(pass, sweep.full());
  int left = 0, right = 0, center = 0;
  if (eye.found) {
    left = sweep.point(eye.left);
    right = sweep.point(eye.right);
    center = eye_center(left, right, tables[pi].residue[left],
                        tables[pi].residue[right]);
  }
  if (write) {
    r.sweep[STAGE_WR] = sweep;
    r.wr_ok = eye.found;
    r.wr_left = left;
    r.wr_right = right;
    r.wr_center = center;
    if (eye.found) r.final_index[1] = center;
  } else {
    r.sweep[STAGE_RD] = sweep;
    r.rd_ok = eye.found;
    r.rd_left = left;
    r.rd_right = right;
    r.rd_center = center;
    if (eye.found) r.final_index[2] = center;
  }
  return eye.found;
}

}  // namespace

// NOISE-FREE PREDICTION
Prediction predict_ideal(const TrainConfig &cfg,
                         const std::vector<Table> &tables, const PiBank &bank,
                         const DramModel &dram) {
  Prediction p;
  double ck = phase_at(bank, tables, dram::kPiCkca, cfg.start[dram::kPiCkca]);
  unsigned tries = cfg.retry_max > 0 ? 2 : 1;
  for (int l = 0; l < dram::kLanes; l++) {
    LaneResult &r = p.lane[l];
    start_lane(cfg, l, r);

    // noise-free, so every retry repeats the first widened one
    for (unsigned a = 0; a < tries && cfg.wl_en; a++) {
      RunSettings run = run_settings(cfg, STAGE_WL, a);
      Sweep s = run.sweep;
      p.votes[l].clear();
      // with no pulse per point every vote is 0
      for (int i = 0; i < s.count; i++) {
        double phase = phase_at(bank, tables, dram::pi_wdqs(l), s.point(i));
        bool one = run.per_point > 0 && dram.wl_level(l, phase, ck);
        p.votes[l].push_back(one ? 1 : 0);
      }
      if (level_lane(cfg, s, p.votes[l], r)) break;
      if (a + 1 == tries) p.fallen[STAGE_WL] |= 1u << l;
    }

    for (unsigned a = 0; a < tries && cfg.rd_en; a++) {
      Sweep s = run_settings(cfg, STAGE_RD, a).sweep;
      p.rd_pass[l].clear();
      for (int i = 0; i < s.count; i++) {
        double phase = phase_at(bank, tables, dram::pi_rdqs(l), s.point(i));
        p.rd_pass[l].push_back(dram.rd_inside(l, phase));
      }
      if (eye_lane(tables, s, p.rd_pass[l], l, false, r)) break;
      if (a + 1 == tries) p.fallen[STAGE_RD] |= 1u << l;
    }

    double read_phase =
        phase_at(bank, tables, dram::pi_rdqs(l), r.final_index[2]);
    bool read_back = dram.rd_inside(l, read_phase);
    for (unsigned a = 0; a < tries && cfg.wr_en; a++) {
      Sweep s = run_settings(cfg, STAGE_WR, a).sweep;
      p.wr_pass[l].clear();
      for (int i = 0; i < s.count; i++) {
        double phase = phase_at(bank, tables, dram::pi_wdq(l), s.point(i));
        p.wr_pass[l].push_back(read_back && dram.wr_inside(l, phase, ck));
      }
      if (eye_lane(tables, s, p.wr_pass[l], l, true, r)) break;
      if (a + 1 == tries) p.fallen[STAGE_WR] |= 1u << l;
    }
  }
  return p;
}

// NOISE BAND CHECK
std::vector<std::string> check_noise_band(const TrainConfig &cfg,
                                          const std::vector<Table> &tables,
                                          const PiBank &bank,
                                          const DramModel &dram,
                                          const LaneResult seen[dram::kLanes],
                                          const Prediction &plan,
                                          const NoiseBand &band) {
  std::vector<std::string> errors;
  double ck = phase_at(bank, tables, dram::kPiCkca, cfg.start[dram::kPiCkca]);

  for (int l = 0; l < dram::kLanes; l++) {
    const LaneResult &r = seen[l];
    // sweep of the attempt that decided each stage
    const Sweep *s = &plan.lane[l].sweep[STAGE_WL];
    auto position = [&](int index) { return mod128(index - s->first); };
    auto inside = [&](int index) { return position(index) < s->count; };

    // leveling, where the high half of CK spans 0 to 64 steps
    if (cfg.wl_en && r.wl_ok) {
      auto rel = [&](int index) {
        double phase = phase_at(bank, tables, dram::pi_wdqs(l), index);
        return dram::wrap(phase + dram.lane[l].skew - ck);
      };
      double x = rel(r.edge);
      double before = rel(mod128(r.edge - 1));
      bool can_one = x < 64 + band.leveling || x >= 128 - band.leveling;
      bool rising = std::fabs(dram::diff(x, 0)) < 16;
      bool first = position(r.edge) == 0 && !s->full();
      bool can_zero =
          first || !(before >= band.leveling && before < 64 - band.leveling);
      if (!inside(r.edge) || !can_one || !rising || !can_zero)
        errors.push_back(
            format("lane %d edge %d: DQS %.2f steps after CK, "
                   "the point before %.2f",
                   l, r.edge, dram::diff(x, 0), dram::diff(before, 0)));
    }

    // eyes, by distance from the eye center
    auto check_eye = [&](const char *name, int pi, int left, int right,
                         int center, auto distance, double half) {
      bool can_pass = true;
      int length = mod128(right - left) + 1;
      for (int k = 0; k < length; k++)
        can_pass = can_pass && distance(mod128(left + k)) < half + band.eye;
      bool left_end = position(left) == 0 && !s->full();
      bool right_end = position(right) == s->count - 1 && !s->full();
      bool whole = length == 128;
      bool left_fail =
          whole || left_end || distance(mod128(left - 1)) > half - band.eye;
      bool right_fail =
          whole || right_end || distance(mod128(right + 1)) > half - band.eye;
      if (!inside(left) || !inside(right) || !can_pass || !left_fail ||
          !right_fail)
        errors.push_back(format(
            "lane %d %s eye %d..%d does not match the "
            "DRAM eye (distances %.2f, %.2f, half %.2f)",
            l, name, left, right, distance(left), distance(right), half));
      int want = eye_center(left, right, tables[pi].residue[left],
                            tables[pi].residue[right]);
      if (center != want)
        errors.push_back(format("lane %d %s center %d, formula gives %d", l,
                                name, center, want));
    };
    if (cfg.rd_en && r.rd_ok) {
      s = &plan.lane[l].sweep[STAGE_RD];
      int pi = dram::pi_rdqs(l);
      auto distance = [&](int index) {
        double phase = phase_at(bank, tables, pi, index);
        return std::fabs(dram::diff(phase, dram.lane[l].rd_center));
      };
      check_eye("read", pi, r.rd_left, r.rd_right, r.rd_center, distance,
                dram.lane[l].rd_width / 2);
    }
    if (cfg.wr_en && r.wr_ok) {
      s = &plan.lane[l].sweep[STAGE_WR];
      int pi = dram::pi_wdq(l);
      auto distance = [&](int index) {
        double phase = phase_at(bank, tables, pi, index);
        return std::fabs(dram::diff(phase, dram.wr_center(l, ck)));
      };
      check_eye("write", pi, r.wr_left, r.wr_right, r.wr_center, distance,
                dram.lane[l].wr_width / 2);
    }
  }
  return errors;
}

// PREDICTION FROM THE CONTROLLER LOG
namespace {

// Walks the command log in order, with the read record of each read
class LogCursor {
 public:
  LogCursor(const CtrlModel &ctrl, std::vector<std::string> &errors)
      : ctrl(ctrl), errors(errors) {}

  int next() const {
    return at < ctrl.cmds.size() ? ctrl.cmds[at].cmd & 0xF : -1;
  }
  int next_select() const {
    return at < ctrl.cmds.size() ? ctrl.cmds[at].cmd >> 4 : -1;
  }
  size_t position() const { return at; }
  size_t size() const { return ctrl.cmds.size(); }

  // takes the next command, which must be op; a read returns its record
  const ReadRecord *take(int op) {
    int seen = next();
    if (seen != op) {
      report("command %zu is %d, expected %d", at, seen, op);
      return nullptr;
    }
    at++;
    bool read = op == ctrl::kWlPulse || op == ctrl::kMprRead ||
                op == ctrl::kPatRead;
    if (!read) return nullptr;
    if (read_at >= ctrl.reads.size()) {
      report("read command %zu has no read record", at - 1);
      return nullptr;
    }
    return &ctrl.reads[read_at++];
  }
  bool take_if(int op) {
    if (next() != op) return false;
    take(op);
    return true;
  }
  void report(const char *fmt, ...) {
    if (reported++ >= 6) return;
    char text[200];
    va_list args;
    va_start(args, fmt);
    std::vsnprintf(text, sizeof text, fmt, args);
    va_end(args);
    errors.push_back(text);
  }

 private:
  const CtrlModel &ctrl;
  std::vector<std::string> &errors;
  size_t at = 0;
  size_t read_at = 0;
  unsigned reported = 0;
};

}  // namespace

Prediction predict_from_log(const TrainConfig &cfg,
                            const std::vector<Table> &tables,
                            const CtrlModel &ctrl,
                            std::vector<std::string> &errors) {
  Prediction p;
  LogCursor log(ctrl, errors);
  for (int l = 0; l < dram::kLanes; l++) start_lane(cfg, l, p.lane[l]);
  unsigned code_errors = 0;
  auto check_code = [&](const ReadRecord *rec, int pi, int index) {
    int want = tables[pi].code[index];
    if (rec->codes[pi] != want && code_errors++ < 4)
      errors.push_back(
          format("pi %d at raw code %d during a read of index "
                 "%d, expected raw code %d",
                 pi, rec->codes[pi], index, want));
  };
  auto open_run = [&]() {
    if (!cfg.exit_commands) return;
    log.take(ctrl::kMprExit);
    log.take(ctrl::kWlExit);
  };

  const int stages[kStages] = {STAGE_WL, STAGE_RD, STAGE_WR};
  const bool enabled[kStages] = {cfg.wl_en, cfg.rd_en, cfg.wr_en};
  for (int stage : stages) {
    if (!enabled[stage]) continue;
    unsigned lanes = (1u << dram::kLanes) - 1;
    for (unsigned attempt = 0; lanes && attempt <= cfg.retry_max; attempt++) {
      RunRecord run;
      run.stage = stage;
      run.attempt = attempt;
      run.lanes = lanes;
      run.settings = run_settings(cfg, stage, attempt);
      const Sweep &s = run.settings.sweep;
      unsigned per_point = run.settings.per_point;
      open_run();
      if (stage == STAGE_WL) log.take(ctrl::kWlEnter);
      if (stage == STAGE_RD) log.take(ctrl::kMprEnter);

      // points of the run, each vote or read in order
      std::vector<int> ones[dram::kLanes];
      std::vector<bool> pass[dram::kLanes];
      for (int i = 0; i < s.count && !run.aborted; i++) {
        int index = s.point(i);
        if (stage == STAGE_WR) {
          if (log.next() != ctrl::kPatWrite) {
            run.aborted = true;
            break;
          }
          if (log.next_select() != i % 4)
            log.report("write eye point %d wrote pattern %d", i,
                       log.next_select());
          log.take(ctrl::kPatWrite);
        }
        int op = stage == STAGE_WL   ? ctrl::kWlPulse
                 : stage == STAGE_RD ? ctrl::kMprRead
                                     : ctrl::kPatRead;
        for (int l = 0; l < dram::kLanes; l++) {
          ones[l].push_back(0);
          pass[l].push_back(true);
        }
        for (unsigned k = 0; k < per_point; k++) {
          if (log.next() != op) {
            run.aborted = true;
            break;
          }
          const ReadRecord *rec = log.take(op);
          if (!rec) break;
          for (int l = 0; l < dram::kLanes; l++) {
            if (!(lanes >> l & 1u)) continue;
            if (stage == STAGE_WL) {
              check_code(rec, dram::pi_wdqs(l), index);
              ones[l].back() += rec->matched[l] && rec->feedback[l];
            } else {
              int pi = stage == STAGE_RD ? dram::pi_rdqs(l) : dram::pi_wdq(l);
              check_code(rec, pi, index);
              if (stage == STAGE_WR)
                check_code(rec, dram::pi_rdqs(l), p.lane[l].final_index[2]);
              pass[l].back() = pass[l].back() && rec->matched[l] &&
                               rec->pass[l];
            }
          }
        }
      }
      // an aborted run sends no closing exit
      if (stage == STAGE_WL && !run.aborted && !log.take_if(ctrl::kWlExit))
        log.report("leveling run %u has no WL_EXIT", attempt);
      if (stage == STAGE_RD && !run.aborted && !log.take_if(ctrl::kMprExit))
        log.report("read eye run %u has no MPR_EXIT", attempt);

      // decisions of the lanes of the run
      for (int l = 0; l < dram::kLanes; l++) {
        if (!(lanes >> l & 1u)) continue;
        LaneResult &r = p.lane[l];
        bool ok = false;
        if (!run.aborted && stage == STAGE_WL) {
          std::vector<int> votes;
          for (int n : ones[l])
            votes.push_back(2 * unsigned(n) > per_point ? 1 : 0);
          p.votes[l] = votes;
          ok = level_lane(cfg, s, votes, r);
        } else if (!run.aborted) {
          bool write = stage == STAGE_WR;
          (write ? p.wr_pass[l] : p.rd_pass[l]) = pass[l];
          ok = eye_lane(tables, s, pass[l], l, write, r);
        }
        if (!ok) run.failed |= 1u << l;
      }
      p.runs.push_back(run);
      lanes = run.failed;
    }

    // lanes that failed their last attempt read zero results
    p.fallen[stage] = lanes;
    for (int l = 0; l < dram::kLanes; l++) {
      if (!(lanes >> l & 1u)) continue;
      LaneResult &r = p.lane[l];
      if (stage == STAGE_WL) {
        r.wl_ok = false;
        r.edge = 0;
      } else if (stage == STAGE_RD) {
        r.rd_ok = false;
        r.rd_left = r.rd_right = r.rd_center = 0;
      } else {
        r.wr_ok = false;
        r.wr_left = r.wr_right = r.wr_center = 0;
      }
    }
  }

  // FINISH
  // After the last run FINISH sends MPR_EXIT when MPR mode may be open and
  // then WL_EXIT when leveling mode may be, and nothing else.
  OpenModes open = ctrl.open_at_log;
  for (size_t i = 0; i < log.position(); i++)
    if (ctrl.cmds[i].cycle > ctrl.log_since) open.take(ctrl.cmds[i].cmd);
  std::vector<uint8_t> owed, sent;
  if (open.mpr) owed.push_back(uint8_t(ctrl::kMprExit));
  if (open.wl) owed.push_back(uint8_t(ctrl::kWlExit));
  for (size_t i = log.position(); i < log.size(); i++)
    sent.push_back(ctrl.cmds[i].cmd);
  if (sent != owed)
    errors.push_back(format("after the last run FINISH sent %s, expected %s",
                            command_list(sent).c_str(),
                            command_list(owed).c_str()));
  return p;
}

}  // namespace train_ref
