#include "ctrl_model.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>

#include "../tb/pmr_fields.h"
#include "Vpmr_top.h"

namespace {

int pi_code_of(Vpmr_top *top, int pi) {
  return gray_to_binary(pi_code_field(top->pi_code, pi));
}

const char *op_name(int op) {
  static const char *names[] = {"NONE",     "WL_ENTER",  "WL_PULSE",
                                "WL_EXIT",  "MPR_ENTER", "MPR_READ",
                                "MPR_EXIT", "PAT_WRITE", "PAT_READ"};
  return op >= 0 && op <= 8 ? names[op] : "UNKNOWN";
}

bool is_read(int op) {
  return op == ctrl::kWlPulse || op == ctrl::kMprRead || op == ctrl::kPatRead;
}

}  // namespace

CtrlModel::CtrlModel(Bench &bench, DramModel &dram, const CtrlConfig &cfg,
                     uint64_t seed)
    : cfg(cfg), bench(bench), dram(dram), rng(seed ^ 0x6374726cull) {}

void CtrlModel::report(const char *fmt, ...) {
  char text[400];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  bench.error("%s", text);
  if (messages.size() < 20) messages.push_back(text);
}

void CtrlModel::clear_log() {
  cmds.clear();
  reads.clear();
  write_selects.clear();
  open_reads.clear();
  proto_events = 0;
  faults_applied = 0;
  for (auto &n : ordinal) n = 0;
}

void CtrlModel::reset_state() {
  req_seen = false;
  taken_last = false;
  mode = MODE_NONE;
  write_phase = false;
  for (auto &lane : bursts) lane.clear();
  writes.clear();
  // reads cut by the reset retire silently
  for (int r : open_reads)
    for (int l = 0; l < dram::kLanes; l++) reads[r].retired[l] = true;
  open_reads.clear();
  busy_until = 0;
}

std::vector<const ReadRecord *> CtrlModel::reads_of(int opcode) const {
  std::vector<const ReadRecord *> list;
  for (auto &r : reads)
    if (r.opcode == opcode) list.push_back(&r);
  return list;
}

bool CtrlModel::idle() const {
  return open_reads.empty() && writes.empty() && cycle > busy_until;
}

// COMMAND TAKEN AT AN EDGE
void CtrlModel::take(uint8_t cmd, uint64_t edge) {
  int op = cmd & 0xF;
  int select = cmd >> 4;
  cmds.push_back({edge, cmd});
  bool legal = true;

  switch (op) {
    case ctrl::kWlEnter:
    case ctrl::kMprEnter:
      legal = mode == MODE_NONE;
      if (legal) mode = op == ctrl::kWlEnter ? MODE_WL : MODE_MPR;
      write_phase = false;
      break;
    case ctrl::kWlExit:
      legal = mode == MODE_WL;
      if (legal) mode = MODE_NONE;
      break;
    case ctrl::kMprExit:
      legal = mode == MODE_MPR;
      if (legal) mode = MODE_NONE;
      break;
    case ctrl::kWlPulse:
      legal = mode == MODE_WL;
      break;
    case ctrl::kMprRead:
      legal = mode == MODE_MPR;
      break;
    case ctrl::kPatWrite:
      legal = mode == MODE_NONE && select < 4;
      break;
    case ctrl::kPatRead:
      legal = mode == MODE_NONE;
      break;
    default:
      legal = false;
      break;
  }
  if (!legal) {
    report("ctrl: %s (cmd 0x%02x) not allowed in mode %d at cycle %llu",
           op_name(op), cmd, int(mode), (unsigned long long)edge);
    if (op == ctrl::kPatWrite)
      for (int l = 0; l < dram::kLanes; l++) dram.stray_write(l, rng());
    return;
  }

  // write burst leaves after the write latency
  if (op == ctrl::kPatWrite) {
    write_phase = true;
    last_select = select;
    write_selects.push_back(select);
    uint64_t out = edge + cfg.wr_lat;
    for (int l = 0; l < dram::kLanes; l++) {
      Pending p;
      p.transfer = dram.begin(l);
      p.select = select;
      writes.insert({out * dram::kLanes + l, p});
    }
    last_write_out = out;
    busy_until = std::max(busy_until, out);
    return;
  }
  if (!is_read(op)) return;

  if (open_reads.size() >= 4)
    report("ctrl: a fifth read taken at cycle %llu with four unretired",
           (unsigned long long)edge);
  ReadRecord record;
  record.opcode = op;
  record.select = last_select;
  record.taken = edge;
  for (int pi = 0; pi < PiBank::kPiNum; pi++) record.codes[pi] = codes[pi];
  reads.push_back(record);
  int index = int(reads.size()) - 1;
  open_reads.push_back(index);
  unsigned n = ordinal[op]++;

  for (int l = 0; l < dram::kLanes; l++) {
    const Fault *fault = nullptr;
    for (auto &f : faults)
      if (f.opcode == op && f.ordinal == n && f.lane == l) fault = &f;
    if (fault) faults_applied++;
    Pending p;
    p.read = index;
    p.transfer = dram.begin(l);
    if (fault && fault->kind == FAULT_DROP) continue;
    if (fault && fault->kind == FAULT_LATE) {
      p.stray = true;
      place(l, edge + cfg.lat_max + std::max(1u, fault->delay), p);
      continue;
    }
    schedule(index, l, edge);
    if (fault && fault->kind == FAULT_EXTRA) {
      p.stray = true;
      place(l, edge + cfg.lat_min + fault->delay, p);
    }
  }
}

// Bursts of a lane leave in command order, and a read never overtakes the
// write burst before it.
void CtrlModel::schedule(int read, int lane, uint64_t edge) {
  unsigned span = cfg.lat_max - cfg.lat_min + 1;
  unsigned latency =
      cfg.lat_fixed ? cfg.lat_value : cfg.lat_min + unsigned(rng() % span);
  uint64_t t = edge + latency;
  t = std::max(t, last_burst[lane] + 1);
  if (reads[read].opcode == ctrl::kPatRead) t = std::max(t, last_write_out + 1);
  Pending p;
  p.read = read;
  p.transfer = dram.begin(lane);
  place(lane, t, p);
}

void CtrlModel::place(int lane, uint64_t t, const Pending &p) {
  while (bursts[lane].count(t)) t++;
  bursts[lane][t] = p;
  if (!p.stray) last_burst[lane] = t;
}

// ARRIVAL WINDOWS
void CtrlModel::retire(uint64_t edge, int lane, const Burst *burst) {
  for (int r : open_reads) {
    ReadRecord &rec = reads[r];
    if (rec.retired[lane] || rec.taken + cfg.lat_max >= edge) continue;
    rec.retired[lane] = true;
    rec.retired_at[lane] = rec.taken + cfg.lat_max;
    proto_events++;
  }
  if (!burst) return;

  for (int r : open_reads) {
    ReadRecord &rec = reads[r];
    if (rec.retired[lane] || edge < rec.taken + cfg.lat_min) continue;
    uint64_t expect = rec.opcode == ctrl::kMprRead
                          ? dram::kPatMpr
                          : dram::kPatterns[rec.select & 3];
    rec.retired[lane] = true;
    rec.matched[lane] = true;
    rec.retired_at[lane] = edge;
    rec.pass[lane] = burst->dq == expect && burst->dqs == dram::kDqsExpect;
    rec.feedback[lane] = burst->dq & 1;
    return;
  }
  proto_events++;
}

void CtrlModel::clk_before_edge(Bench &b) {
  Vpmr_top *top = b.top;
  uint64_t edge = cycle + 1;
  if (!top->rst_n || !top->por_n) {
    reset_state();
    top->trn_gnt = 0;
    top->smp_valid = 0;
    return;
  }

  // grant with random backpressure and long stalls
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  bool gnt;
  if (stall_left > 0) {
    stall_left--;
    gnt = false;
    stalled_requests += req_seen;
  } else if (unit(rng) < cfg.stall_prob) {
    stall_left =
        cfg.stall_min + unsigned(rng() % (cfg.stall_max - cfg.stall_min + 1));
    gnt = false;
  } else {
    gnt = unit(rng) < cfg.gnt_prob;
  }
  // in mission, commands are granted only inside a maintenance window
  if (top->init_done && !top->maint_ack) gnt = false;
  top->trn_gnt = gnt;
  taken_last = req_seen && gnt;
  if (taken_last) take(cmd_seen, edge);

  // write bursts leaving now
  for (int l = 0; l < dram::kLanes; l++) {
    auto it = writes.find(edge * dram::kLanes + l);
    if (it == writes.end()) continue;
    dram.pat_write(it->second.transfer, it->second.select);
    writes.erase(it);
  }

  // read bursts, idle lanes carry noise
  uint32_t valid = 0;
  uint32_t dqs = 0;
  for (int l = 0; l < dram::kLanes; l++) {
    Burst burst;
    auto it = bursts[l].find(edge);
    bool present = it != bursts[l].end();
    if (present) {
      const Pending &p = it->second;
      int op = reads[p.read].opcode;
      if (op == ctrl::kWlPulse)
        burst = dram.wl_burst(p.transfer);
      else if (op == ctrl::kMprRead)
        burst = dram.mpr_burst(p.transfer);
      else
        burst = dram.pat_read(p.transfer);
      bursts[l].erase(it);
      valid |= 1u << l;
    } else {
      burst.dq = rng();
      burst.dqs = uint8_t(rng());
    }
    top->dq_smp[2 * l] = uint32_t(burst.dq);
    top->dq_smp[2 * l + 1] = uint32_t(burst.dq >> 32);
    dqs |= uint32_t(burst.dqs) << (8 * l);
    retire(edge, l, present ? &burst : nullptr);
  }
  top->smp_valid = valid;
  top->dqs_smp = dqs;

  // retired reads leave the open list in order
  for (auto it = open_reads.begin(); it != open_reads.end();) {
    const ReadRecord &rec = reads[*it];
    bool done = true;
    for (int l = 0; l < dram::kLanes; l++) done = done && rec.retired[l];
    if (done) {
      for (int l = 0; l < dram::kLanes; l++)
        busy_until = std::max(busy_until, rec.retired_at[l]);
      it = open_reads.erase(it);
    } else {
      ++it;
    }
  }
}

bool CtrlModel::may_move(int pi) const {
  // In mission only the read DQS and write DQ move, inside a window, and
  // once more after an early drop for the step still on its way.
  if (init_seen)
    return (pi % 3 != 0) && pi != dram::kPiCkca && (window_now || !moved_outside[pi]);
  if (pi == dram::kPiCkca) return mode == MODE_NONE && !write_phase;
  int role = pi % 3;
  if (mode == MODE_WL) return role != 2;
  if (mode == MODE_MPR) return role == 2;
  if (write_phase) return role == 1;
  return true;
}

void CtrlModel::clk_after_edge(Bench &b) {
  Vpmr_top *top = b.top;
  cycle++;
  if (!top->rst_n || !top->por_n) {
    reset_state();
    codes_known = false;
    return;
  }

  // request held until granted, except one withdrawn as a window closes
  bool withdrawn = top->init_done && !top->trn_req && !top->maint_ack;
  if (req_seen && !taken_last && !withdrawn &&
      (!top->trn_req || top->trn_cmd != cmd_seen))
    report(
        "ctrl: trn_req/trn_cmd changed from 1/0x%02x to %d/0x%02x "
        "without a grant at cycle %llu",
        cmd_seen, top->trn_req, top->trn_cmd, (unsigned long long)cycle);
  req_seen = top->trn_req;
  cmd_seen = top->trn_cmd;

  // no lane strobe while a transfer is in flight
  bool in_flight = !open_reads.empty() || cycle <= busy_until;
  uint32_t lane_strobes = top->pi_update & 0xFFF;
  if (in_flight && lane_strobes) {
    if (strobe_violations++ < 10)
      report("ctrl: pi_update 0x%03x at cycle %llu with a transfer in flight",
             lane_strobes, (unsigned long long)cycle);
  }

  // only the interpolators of the running sweep move, and in mission the
  // tracked ones inside a window
  init_seen = top->init_done;
  window_now = top->maint_req && top->maint_ack;
  if (init_seen) write_phase = false;
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    int code = pi_code_of(top, pi);
    if (codes_known && code != codes[pi] && !may_move(pi)) {
      if (move_violations++ < 10)
        report("ctrl: pi %d moved %d -> %d at cycle %llu in mode %d%s", pi,
               codes[pi], code, (unsigned long long)cycle, int(mode),
               write_phase ? " (write eye)" : "");
    }
    if (window_now) {
      moved_outside[pi] = false;
    } else if (codes_known && code != codes[pi]) {
      moved_outside[pi] = true;
    }
    codes[pi] = code;
  }
  codes_known = true;
}
