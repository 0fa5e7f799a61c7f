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
  char text[200];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  return text;
}

// Fill the read and write eye fields of a lane from its pass vectors.
void finish_eyes(const TrainConfig &cfg, const std::vector<Table> &tables,
                 int l, Prediction &p, bool with_write) {
  LaneResult &r = p.lane[l];
  const Sweep &s = cfg.sweep;
  int rdqs = dram::pi_rdqs(l);
  int wdq = dram::pi_wdq(l);
  if (cfg.rd_en) {
    Eye eye = find_eye(p.rd_pass[l], s.full());
    r.rd_ok = eye.found;
    if (eye.found) {
      r.rd_left = s.point(eye.left);
      r.rd_right = s.point(eye.right);
      r.rd_center =
          eye_center(r.rd_left, r.rd_right, tables[rdqs].residue[r.rd_left],
                     tables[rdqs].residue[r.rd_right]);
      r.final_index[2] = r.rd_center;
    }
  }
  if (cfg.wr_en && with_write) {
    Eye eye = find_eye(p.wr_pass[l], s.full());
    r.wr_ok = eye.found;
    if (eye.found) {
      r.wr_left = s.point(eye.left);
      r.wr_right = s.point(eye.right);
      r.wr_center =
          eye_center(r.wr_left, r.wr_right, tables[wdq].residue[r.wr_left],
                     tables[wdq].residue[r.wr_right]);
      r.final_index[1] = r.wr_center;
    }
  }
}

void start_lane(const TrainConfig &cfg, int l, LaneResult &r) {
  for (int k = 0; k < 3; k++) r.final_index[k] = cfg.start[3 * l + k];
}

void finish_leveling(const TrainConfig &cfg, int l, Prediction &p) {
  LaneResult &r = p.lane[l];
  int position = wl_edge(p.votes[l], cfg.wl_confirm, cfg.sweep.full());
  r.wl_ok = position >= 0;
  if (r.wl_ok) {
    r.edge = cfg.sweep.point(position);
    r.final_index[0] = r.edge;
    r.final_index[1] = mod128(r.edge + 32);
  }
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

// NOISE-FREE PREDICTION
Prediction predict_ideal(const TrainConfig &cfg,
                         const std::vector<Table> &tables, const PiBank &bank,
                         const DramModel &dram) {
  Prediction p;
  const Sweep &s = cfg.sweep;
  double ck = phase_at(bank, tables, dram::kPiCkca, cfg.start[dram::kPiCkca]);
  for (int l = 0; l < dram::kLanes; l++) {
    LaneResult &r = p.lane[l];
    start_lane(cfg, l, r);
    for (int i = 0; i < s.count && cfg.wl_en; i++) {
      double phase = phase_at(bank, tables, dram::pi_wdqs(l), s.point(i));
      p.votes[l].push_back(dram.wl_level(l, phase, ck) ? 1 : 0);
    }
    if (cfg.wl_en) finish_leveling(cfg, l, p);

    for (int i = 0; i < s.count && cfg.rd_en; i++) {
      double phase = phase_at(bank, tables, dram::pi_rdqs(l), s.point(i));
      p.rd_pass[l].push_back(dram.rd_inside(l, phase));
    }
    finish_eyes(cfg, tables, l, p, false);

    double read_phase =
        phase_at(bank, tables, dram::pi_rdqs(l), r.final_index[2]);
    bool read_back = dram.rd_inside(l, read_phase);
    for (int i = 0; i < s.count && cfg.wr_en; i++) {
      double phase = phase_at(bank, tables, dram::pi_wdq(l), s.point(i));
      p.wr_pass[l].push_back(read_back && dram.wr_inside(l, phase, ck));
    }
    finish_eyes(cfg, tables, l, p, true);
  }
  return p;
}

// NOISE BAND CHECK
std::vector<std::string> check_noise_band(const TrainConfig &cfg,
                                          const std::vector<Table> &tables,
                                          const PiBank &bank,
                                          const DramModel &dram,
                                          const LaneResult seen[dram::kLanes],
                                          const NoiseBand &band) {
  std::vector<std::string> errors;
  const Sweep &s = cfg.sweep;
  double ck = phase_at(bank, tables, dram::kPiCkca, cfg.start[dram::kPiCkca]);
  auto position = [&](int index) { return mod128(index - s.first); };
  auto inside = [&](int index) { return position(index) < s.count; };

  for (int l = 0; l < dram::kLanes; l++) {
    const LaneResult &r = seen[l];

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
      bool first = position(r.edge) == 0 && !s.full();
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
      bool left_end = position(left) == 0 && !s.full();
      bool right_end = position(right) == s.count - 1 && !s.full();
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
      int pi = dram::pi_rdqs(l);
      auto distance = [&](int index) {
        double phase = phase_at(bank, tables, pi, index);
        return std::fabs(dram::diff(phase, dram.lane[l].rd_center));
      };
      check_eye("read", pi, r.rd_left, r.rd_right, r.rd_center, distance,
                dram.lane[l].rd_width / 2);
    }
    if (cfg.wr_en && r.wr_ok) {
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
Prediction predict_from_log(const TrainConfig &cfg,
                            const std::vector<Table> &tables,
                            const CtrlModel &ctrl,
                            std::vector<std::string> &errors) {
  Prediction p;
  const Sweep &s = cfg.sweep;

  // command sequence of a boot
  std::vector<int> expect;
  if (cfg.wl_en) {
    expect.push_back(ctrl::kWlEnter);
    for (int i = 0; i < s.count * int(cfg.wl_votes); i++)
      expect.push_back(ctrl::kWlPulse);
    expect.push_back(ctrl::kWlExit);
  }
  if (cfg.rd_en) {
    expect.push_back(ctrl::kMprEnter);
    for (int i = 0; i < s.count * int(cfg.reads); i++)
      expect.push_back(ctrl::kMprRead);
    expect.push_back(ctrl::kMprExit);
  }
  if (cfg.wr_en) {
    for (int i = 0; i < s.count; i++) {
      expect.push_back(ctrl::kPatWrite | (i % 4) << 4);
      for (unsigned k = 0; k < cfg.reads; k++) expect.push_back(ctrl::kPatRead);
    }
  }
  size_t n = std::min(expect.size(), ctrl.cmds.size());
  for (size_t i = 0; i < n; i++) {
    int seen = ctrl.cmds[i].cmd;
    int want = expect[i];
    bool same =
        (want & 0xF) == ctrl::kPatWrite ? seen == want : (seen & 0xF) == want;
    if (!same) {
      errors.push_back(
          format("command %d is 0x%02x, expected 0x%02x", int(i), seen, want));
      break;
    }
  }
  if (expect.size() != ctrl.cmds.size())
    errors.push_back(format("%d commands sent, expected %d",
                            int(ctrl.cmds.size()), int(expect.size())));

  auto pulses = ctrl.reads_of(ctrl::kWlPulse);
  auto mpr = ctrl.reads_of(ctrl::kMprRead);
  auto pat = ctrl.reads_of(ctrl::kPatRead);
  unsigned code_errors = 0;
  auto check_code = [&](const ReadRecord *rec, int pi, int index) {
    int want = tables[pi].code[index];
    if (rec->codes[pi] != want && code_errors++ < 4)
      errors.push_back(
          format("pi %d at raw code %d during a read of index "
                 "%d, expected raw code %d",
                 pi, rec->codes[pi], index, want));
  };

  for (int l = 0; l < dram::kLanes; l++) {
    LaneResult &r = p.lane[l];
    start_lane(cfg, l, r);

    // votes
    for (int i = 0; i < s.count && cfg.wl_en; i++) {
      unsigned ones = 0;
      for (unsigned k = 0; k < cfg.wl_votes; k++) {
        size_t j = size_t(i) * cfg.wl_votes + k;
        if (j >= pulses.size()) break;
        const ReadRecord *rec = pulses[j];
        check_code(rec, dram::pi_wdqs(l), s.point(i));
        ones += rec->matched[l] && rec->feedback[l];
      }
      p.votes[l].push_back(2 * ones > cfg.wl_votes ? 1 : 0);
    }
    if (cfg.wl_en) finish_leveling(cfg, l, p);

    // read eye
    for (int i = 0; i < s.count && cfg.rd_en; i++) {
      bool pass = true;
      for (unsigned k = 0; k < cfg.reads; k++) {
        size_t j = size_t(i) * cfg.reads + k;
        if (j >= mpr.size()) {
          pass = false;
          break;
        }
        check_code(mpr[j], dram::pi_rdqs(l), s.point(i));
        pass = pass && mpr[j]->matched[l] && mpr[j]->pass[l];
      }
      p.rd_pass[l].push_back(pass);
    }
    finish_eyes(cfg, tables, l, p, false);

    // write eye
    for (int i = 0; i < s.count && cfg.wr_en; i++) {
      bool pass = true;
      for (unsigned k = 0; k < cfg.reads; k++) {
        size_t j = size_t(i) * cfg.reads + k;
        if (j >= pat.size()) {
          pass = false;
          break;
        }
        check_code(pat[j], dram::pi_wdq(l), s.point(i));
        check_code(pat[j], dram::pi_rdqs(l), r.final_index[2]);
        pass = pass && pat[j]->matched[l] && pat[j]->pass[l];
      }
      p.wr_pass[l].push_back(pass);
    }
    finish_eyes(cfg, tables, l, p, true);
  }
  return p;
}

}  // namespace train_ref
