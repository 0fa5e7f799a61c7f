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

bool is_read(int op) {
  return op == ctrl::kWlPulse || op == ctrl::kMprRead || op == ctrl::kPatRead ||
         op == ctrl::kPrbRead;
}

}  // namespace

const char *ctrl::op_name(int op) {
  static const char *names[] = {"NONE",      "WL_ENTER",  "WL_PULSE", "WL_EXIT",
                                "MPR_ENTER", "MPR_READ",  "MPR_EXIT", "PAT_WRITE",
                                "PAT_READ",  "PRB_WRITE", "PRB_READ"};
  return op >= 0 && op <= 10 ? names[op] : "UNKNOWN";
}

CtrlModel::CtrlModel(Bench &bench, DramModel &dram, const CtrlConfig &cfg,
                     uint64_t seed)
    : cfg(cfg), bench(bench), dram(dram), rng(seed ^ 0x6374726cull) {
  for (int l = 0; l < dram::kLanes; l++)
    for (int w = 0; w < dram::kAppWords; w++)
      app_data[l].push_back(dram.app_word(l, w));
}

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
  open_at_log = open_modes;
  log_since = cycle;
}

// The DRAM has no reset from the block and keeps its mode, so a mode left
// open here is closed only by a later exit. Like a mode that a cut window
// left, it does not restrict the sweep of the next boot.
void CtrlModel::reset_state() {
  req_seen = false;
  taken_last = false;
  write_phase = false;
  mode_left = dram.mode != dram::MODE_NONE;
  open_modes = OpenModes{true, true};
  open_at_log = open_modes;
  log_since = cycle;
  for (auto &lane : bursts) lane.clear();
  writes.clear();
  // reads cut by the reset retire silently
  for (int r : open_reads)
    for (int l = 0; l < dram::kLanes; l++) reads[r].retired[l] = true;
  open_reads.clear();
  busy_until = 0;

  // a window open at the reset ends there
  if (ack_state == ACK_HIGH || ack_state == ACK_RELEASE) {
    windows.back().cut = true;
    windows.back().ack_fall = cycle;
  }
  ack_state = ACK_IDLE;
  ack = false;
  req_level = false;
  dropped = false;
  restore_wait = false;
  drop_edge = 0;
  for (auto &p : pending) p = false;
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
  CmdRecord entry{edge, cmd, {}};
  for (int pi = 0; pi < PiBank::kPiNum; pi++) entry.codes[pi] = codes[pi];
  cmds.push_back(entry);
  open_modes.take(cmd);
  bool legal = true;

  // From an early drop to the end of its restore window the port takes only
  // the exit of a mode that an earlier command left entered.
  WindowRecord none;
  WindowRecord &window = windows.empty() ? none : windows.back();
  if (window.mission && window.restore) {
    bool needed = (op == ctrl::kMprExit && dram.mode == dram::MODE_MPR) ||
                  (op == ctrl::kWlExit && dram.mode == dram::MODE_WL);
    if (!needed && restore_errors++ < 10)
      report("ctrl: %s (cmd 0x%02x) taken at cycle %llu in the restore window "
             "after the early drop at cycle %llu, with %s",
             ctrl::op_name(op), cmd, (unsigned long long)edge,
             (unsigned long long)drop_edge,
             dram.mode == dram::MODE_MPR  ? "MPR mode open"
             : dram.mode == dram::MODE_WL ? "leveling mode open"
                                          : "no mode open");
  }

  // slot and point bookkeeping for the drop plans
  if (window_taken++ == 0)
    for (int pi = 0; pi < PiBank::kPiNum; pi++) codes_first[pi] = codes[pi];
  if (window.slot_start) {
    window.slot_commands++;
    if (op == ctrl::kPatWrite) {
      point_strobe = last_strobe;
      point_previous = std::max(point_write, window.slot_start);
      point_write = edge;
    }
    point_read = op == ctrl::kPatRead;
    if (op == ctrl::kMprRead) slot_read = true;
    if (op == ctrl::kMprExit && slot_read) {
      exit_taken = edge;
      slot_read = false;
    }
  }

  // Exits are mode-register writes, taken in any mode, and each one leaves
  // only its own mode.
  dram::Mode &mode = dram.mode;
  if (op == ctrl::kWlEnter || op == ctrl::kMprEnter || op == ctrl::kWlExit ||
      op == ctrl::kMprExit)
    mode_left = false;
  switch (op) {
    case ctrl::kWlEnter:
    case ctrl::kMprEnter:
      legal = mode == dram::MODE_NONE;
      if (legal) {
        mode = op == ctrl::kWlEnter ? dram::MODE_WL : dram::MODE_MPR;
        mode_since = edge;
      }
      write_phase = false;
      break;
    case ctrl::kWlExit:
      if (mode == dram::MODE_WL) mode = dram::MODE_NONE;
      break;
    case ctrl::kMprExit:
      if (mode == dram::MODE_MPR) mode = dram::MODE_NONE;
      break;
    case ctrl::kWlPulse:
      legal = mode == dram::MODE_WL;
      break;
    case ctrl::kMprRead:
      legal = mode == dram::MODE_MPR;
      break;
    case ctrl::kPatWrite:
      legal = mode == dram::MODE_NONE && select < 4;
      break;
    case ctrl::kPatRead:
    case ctrl::kPrbWrite:
    case ctrl::kPrbRead:
      legal = mode == dram::MODE_NONE;
      break;
    default:
      legal = false;
      break;
  }
  if (ack_state == ACK_HIGH) windows.back().commands++;
  if (!legal) {
    report("ctrl: %s (cmd 0x%02x) not allowed in mode %d at cycle %llu",
           ctrl::op_name(op), cmd, int(dram.mode), (unsigned long long)edge);
    if (op == ctrl::kPatWrite)
      for (int l = 0; l < dram::kLanes; l++) dram.stray_write(l, rng());
    return;
  }

  // write burst leaves after the write latency
  if (op == ctrl::kPatWrite || op == ctrl::kPrbWrite) {
    bool probe = op == ctrl::kPrbWrite;
    write_phase = true;
    if (!probe) {
      last_select = select;
      write_selects.push_back(select);
    }
    uint64_t out = edge + cfg.wr_lat;
    for (int l = 0; l < dram::kLanes; l++) {
      Pending p;
      p.transfer = dram.begin(l);
      p.select = select;
      p.probe = probe;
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
  record.select = op == ctrl::kPrbRead ? select : last_select;
  record.taken = edge;
  for (int pi = 0; pi < PiBank::kPiNum; pi++) record.codes[pi] = codes[pi];
  reads.push_back(record);
  int index = int(reads.size()) - 1;
  open_reads.push_back(index);
  unsigned n = ordinal[op]++;
  window_reads++;
  last_read = edge;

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
  if (reads[read].opcode == ctrl::kPatRead || reads[read].opcode == ctrl::kPrbRead)
    t = std::max(t, last_write_out + 1);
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
    rec.dq[lane] = burst->dq;
    rec.dqs[lane] = burst->dqs;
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
    top->maint_ack = 0;
    return;
  }

  if (cfg.drive_maint)
    drive_ack(top, edge);
  else
    ack = top->maint_ack;

  // grant with random backpressure and long stalls, and after the boot
  // only inside a window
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
  if (init_seen && !(cfg.drive_maint ? ack_state == ACK_HIGH : ack))
    gnt = false;
  int op_seen = cmd_seen & 0xF;
  bool exit_cmd = op_seen == ctrl::kMprExit || op_seen == ctrl::kWlExit;
  if (req_seen && exit_cmd && cfg.exit_hold) {
    if (edge <= cmd_since + cfg.exit_hold)
      gnt = false;
    else if (gnt)
      exits_held++;
  }
  top->trn_gnt = gnt;
  taken_last = req_seen && gnt;
  if (taken_last) take(cmd_seen, edge);

  // write bursts leaving now
  for (int l = 0; l < dram::kLanes; l++) {
    auto it = writes.find(edge * dram::kLanes + l);
    if (it == writes.end()) continue;
    if (it->second.probe)
      dram.prb_write(it->second.transfer, it->second.select);
    else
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
      else if (op == ctrl::kPrbRead)
        burst = dram.prb_read(p.transfer, reads[p.read].select);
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
      window_retired++;
      last_retired = edge;
      it = open_reads.erase(it);
    } else {
      ++it;
    }
  }
}

// Before init_done only the interpolators of the running sweep move, and
// after it only read DQS and write DQ while maint_req is high.
bool CtrlModel::may_move(int pi, bool maint_req) const {
  if (init_seen) return maint_req && pi % 3 != 0 && pi != dram::kPiCkca;
  dram::Mode mode = mode_left ? dram::MODE_NONE : dram.mode;
  if (pi == dram::kPiCkca) return mode == dram::MODE_NONE && !write_phase;
  int role = pi % 3;
  if (mode == dram::MODE_WL) return role != 2;
  if (mode == dram::MODE_MPR) return role == 2;
  if (write_phase) return role == 1;
  return true;
}

// A step launched before an early drop can still land up to the third edge
// after it, once per interpolator, and its strobe then waits for the restore
// window. A change at the fourth edge comes from a step launched in the
// cycle after the drop edge.
bool CtrlModel::late_step(int pi) {
  if (cycle > drop_edge + 3 || late_landed[pi]) return false;
  late_landed[pi] = true;
  return true;
}

// MAINTENANCE HANDSHAKE
bool CtrlModel::drop_due(uint64_t edge) {
  // An early drop needs maint_req high at its edge. At the edge after the
  // fall of maint_req a low maint_ack is the usual release, so a plan that
  // falls due there waits for a later window.
  const WindowRecord &w = windows.back();
  if (!w.mission || !req_level) return false;
  bool any_pending = false;
  for (bool p : pending) any_pending = any_pending || p;
  for (size_t i = 0; i < drops.size(); i++) {
    DropPlan &p = drops[i];
    if (p.fired || mission_grants < p.window + 1) continue;
    bool due = false;
    switch (p.event) {
      case DROP_CYCLE:
        due = edge >= w.ack_rise + std::max(1u, p.delay);
        break;
      case DROP_PENDING:
        due = window_changes > p.skip && any_pending &&
              edge >= last_change + 1 + p.delay;
        break;
      case DROP_STROBE:
        due = window_strobes > p.skip && edge >= last_strobe + 1 + p.delay;
        break;
      case DROP_MPR:
      case DROP_WL: {
        dram::Mode want = p.event == DROP_MPR ? dram::MODE_MPR : dram::MODE_WL;
        due = dram.mode == want && mode_since >= w.ack_rise &&
              edge >= mode_since + 1 + p.delay;
        break;
      }
      case DROP_READ:
        due = window_reads > p.skip && !open_reads.empty() &&
              edge >= last_read + 1 + p.delay;
        break;
      case DROP_RETIRED:
        due = window_retired > p.skip && edge >= last_retired + 1 + p.delay;
        break;
      case DROP_WAITING:
        p.anchor = cmd_since;
        due = w.slot_start && req_seen && (p.opcodes >> (cmd_seen & 0xF) & 1u) &&
              edge >= cmd_since + 1 + p.delay;
        break;
      case DROP_PAUSE: {
        // T counts from the slot's first request and P from the point's
        // settle, so both can be a cycle or two off the design's counters
        bool ended = w.slot_start && point_read && open_reads.empty() &&
                     writes.empty() && !req_seen && last_change <= last_retired &&
                     last_retired >= point_strobe + cfg.settle;
        uint64_t settled = point_strobe + cfg.settle;
        p.slice_time =
            ended ? unsigned(2 * last_retired - w.slot_start - settled) : 0;
        p.anchor = last_retired;
        if (p.strobed && point_strobe <= point_previous) ended = false;
        due = ended && p.slice_time >= p.skip && edge >= last_retired + 1 + p.delay;
        break;
      }
      case DROP_PART_END: {
        uint64_t end = std::max(std::max(home_since, last_retired),
                                last_strobe + cfg.settle);
        p.anchor = end;
        p.settled = std::max(std::max(home_since, last_retired),
                             last_strobe + cfg.settle + 1);
        due = !w.restore && p.skip && window_taken == p.skip && home_since && !any_pending &&
              open_reads.empty() && writes.empty() && edge >= end + 1 + p.delay;
        break;
      }
      case DROP_EXIT:
        p.anchor = exit_taken;
        due = exit_taken && last_change <= exit_taken &&
              edge >= exit_taken + 1 + p.delay;
        break;
    }
    if (due) {
      p.fired = true;
      p.cycle = edge;
      windows.back().drop = int(i);
      return true;
    }
  }
  return false;
}

// A grant comes after a random delay and is held until maint_req falls,
// unless a drop plan takes it away first.
void CtrlModel::drive_ack(Vpmr_top *top, uint64_t edge) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  switch (ack_state) {
    case ACK_IDLE:
      // after an early drop maint_req stays up as the restore request
      if (req_level) {
        unsigned most = unit(rng) < cfg.ack_long_prob ? cfg.ack_long_max
                                                      : cfg.ack_max;
        most = std::max(most, cfg.ack_min);
        ack_at = edge + cfg.ack_min + rng() % (most - cfg.ack_min + 1);
        ack_state = ACK_WAIT;
      }
      break;
    case ACK_WAIT:
      if (!req_level) {
        ack_state = ACK_IDLE;
      } else if (edge >= ack_at && !cfg.withhold) {
        ack = true;
        ack_state = ACK_HIGH;
        WindowRecord w;
        w.req_rise = dropped ? drop_edge : req_since;
        w.restore = dropped;
        w.ack_rise = edge;
        w.mission = init_seen;
        dropped = restore_wait = false;
        windows.push_back(w);
        if (init_seen) mission_grants++;
        window_changes = window_strobes = window_reads = window_retired = 0;
        window_taken = 0;
        point_read = false;
        slot_read = false;
        exit_taken = 0;
        home_since = 0;
        for (int pi = 0; pi < PiBank::kPiNum; pi++) codes_open[pi] = codes[pi];
      }
      break;
    case ACK_HIGH:
      if (drop_due(edge)) {
        ack = false;
        ack_state = ACK_IDLE;
        dropped = true;
        restore_wait = true;
        drop_edge = edge;
        for (bool &landed : late_landed) landed = false;
        windows.back().early = true;
        windows.back().ack_fall = edge;
        static const char *kEvents[] = {"cycle",   "pending", "strobe",
                                        "MPR",     "leveling", "read",
                                        "retired", "waiting", "pause",
                                        "part end", "exit"};
        DropPlan &plan = drops[windows.back().drop];
        plan.waiting = req_seen ? cmd_seen : 0;
        // a plan may grant the restore window a set number of edges later
        if (plan.restore_delay) {
          ack_state = ACK_WAIT;
          ack_at = edge + plan.restore_delay;
        }
        bench.info("ctrl: maint_ack dropped early at cycle %llu (plan %d: %s, "
                   "skip %u, delay %u, from cycle %llu, restore delay %u)",
                   (unsigned long long)edge, windows.back().drop,
                   kEvents[plan.event], plan.skip, plan.delay,
                   (unsigned long long)plan.anchor, plan.restore_delay);
        check_app("in a window cut short");
        break;
      }
      if (req_level) break;
      ack_state = ACK_RELEASE;
      ack_at = edge + rng() % (cfg.release_max + 1);
      [[fallthrough]];
    case ACK_RELEASE:
      if (edge >= ack_at) {
        ack = false;
        ack_state = ACK_IDLE;
        windows.back().ack_fall = edge;
        if (windows.back().mission) check_app("after a window");
      }
      break;
  }
  top->maint_ack = ack;
}

void CtrlModel::watch_window(Vpmr_top *top) {
  bool req = top->maint_req;
  if (!cfg.drive_maint) {
    if (req && !req_level) req_rises.push_back(cycle);
    req_level = req;
    return;
  }
  if (req && !req_level) {
    req_since = cycle;
    req_rises.push_back(cycle);
    if (ack && window_errors++ < 10)
      report("ctrl: maint_req rose at cycle %llu with maint_ack still high",
             (unsigned long long)cycle);
  }
  if (!req && req_level) {
    if (dropped && top->init_done && window_errors++ < 10)
      report("ctrl: maint_req fell at cycle %llu between an early drop and "
             "its restore window",
             (unsigned long long)cycle);
    // the fall of init_done ends a window at once
    if (ack_state == ACK_HIGH && !top->init_done) {
      windows.back().req_fall = cycle;
    } else if (ack_state == ACK_HIGH) {
      windows.back().req_fall = cycle;
      bool any_pending = false;
      for (bool p : pending) any_pending = any_pending || p;
      bool in_flight =
          !open_reads.empty() || !writes.empty() || cycle < busy_until;
      const char *problem = nullptr;
      if (top->trn_req)
        problem = "a command request up";
      else if (in_flight)
        problem = "a transfer in flight";
      else if (any_pending)
        problem = "a strobe pending";
      else if (cycle < last_strobe + cfg.settle)
        problem = "an interpolator not settled";
      else if (dram.mode != dram::MODE_NONE)
        problem = dram.mode == dram::MODE_MPR ? "the DRAM in MPR mode"
                                              : "the DRAM leveling";
      if (problem && window_errors++ < 10)
        report("ctrl: maint_req fell at cycle %llu with %s",
               (unsigned long long)cycle, problem);
    } else if (ack_state == ACK_WAIT && init_seen && top->init_done &&
               !dropped && window_errors++ < 10) {
      report("ctrl: maint_req fell at cycle %llu before its grant",
             (unsigned long long)cycle);
    }
    dropped = restore_wait = false;
  }
  req_level = req;
}

// APPLICATION TRAFFIC
void CtrlModel::app_traffic(Vpmr_top *top) {
  if (cfg.app_rate <= 0.0 || !init_seen || top->maint_req || top->maint_ack)
    return;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  if (unit(rng) >= cfg.app_rate) return;
  int l = int(rng() % dram::kLanes);
  int w = int(rng() % dram::kAppWords);
  if (dram.mode != dram::MODE_NONE && app_errors++ < 10)
    report("ctrl: application command at cycle %llu with the DRAM in %s",
           (unsigned long long)cycle,
           dram.mode == dram::MODE_MPR ? "MPR mode" : "leveling mode");
  if (rng() & 1) {
    uint64_t data = rng();
    dram.app_write(l, w, data);
    app_data[l][w] = data;
    app_writes++;
    return;
  }
  uint64_t got = dram.app_read(l, w);
  app_reads++;
  if (got != app_data[l][w] && app_errors++ < 10)
    report("ctrl: application read of lane %d word %d at cycle %llu gave "
           "0x%016llx, written 0x%016llx",
           l, w, (unsigned long long)cycle, (unsigned long long)got,
           (unsigned long long)app_data[l][w]);
}

void CtrlModel::check_app(const char *when) {
  app_checks++;
  for (int l = 0; l < dram::kLanes; l++)
    for (int w = 0; w < dram::kAppWords; w++)
      if (dram.app_word(l, w) != app_data[l][w] && app_errors++ < 10)
        report("ctrl: application word %d of lane %d changed %s (cycle %llu)",
               w, l, when, (unsigned long long)cycle);
}

void CtrlModel::clk_after_edge(Bench &b) {
  Vpmr_top *top = b.top;
  cycle++;
  if (!top->rst_n || !top->por_n) {
    reset_state();
    codes_known = false;
    return;
  }

  // A request is held until granted, except that an early drop or the fall
  // of init_done withdraws it. After the boot it is up only with maint_ack.
  bool init_now = top->init_done;
  if (!cfg.drive_maint) ack = top->maint_ack;
  bool withdrawn =
      !top->trn_req && ((init_seen && !ack) || (init_seen && !init_now));
  if (req_seen && !taken_last && !withdrawn &&
      (!top->trn_req || top->trn_cmd != cmd_seen))
    report(
        "ctrl: trn_req/trn_cmd changed from 1/0x%02x to %d/0x%02x "
        "without a grant at cycle %llu",
        cmd_seen, top->trn_req, top->trn_cmd, (unsigned long long)cycle);
  if (top->trn_req && init_seen && init_now && !ack && window_errors++ < 10)
    report("ctrl: trn_req high at cycle %llu with maint_ack low",
           (unsigned long long)cycle);
  if (top->trn_req && (!req_seen || taken_last || top->trn_cmd != cmd_seen))
    cmd_since = cycle;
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

  // code moves, strobes and pending strobes
  bool was_init = init_seen;
  init_seen = top->init_done;
  if (init_seen) write_phase = false;
  // A pattern write taken after init_done fell, in the window that the fall
  // met, must not carry the write-eye rule into the sweep, because the boot
  // goes on at CAL only once that window has ended.
  // For the same reason an MPR or leveling mode that the window left entered
  // does not restrict the sweep. The next training run exits it first.
  if (!init_seen && req_level && !top->maint_req) {
    write_phase = false;
    mode_left = dram.mode != dram::MODE_NONE;
  }
  bool maint_req = top->maint_req || req_level;
  for (int pi = 0; pi < PiBank::kPiNum; pi++) {
    int code = pi_code_of(top, pi);
    if (codes_known && code != codes[pi]) {
      if (!may_move(pi, maint_req) && move_violations++ < 10)
        report("ctrl: pi %d moved %d -> %d at cycle %llu in mode %d%s", pi,
               codes[pi], code, (unsigned long long)cycle, int(dram.mode),
               write_phase ? " (write eye)" : "");
      else if (restore_wait && init_seen && !late_step(pi) &&
               move_violations++ < 10)
        report("ctrl: pi %d moved %d -> %d at cycle %llu after an early drop",
               pi, codes[pi], code, (unsigned long long)cycle);
      pending[pi] = true;
      window_changes++;
      last_change = cycle;
    }
    if (top->pi_update >> pi & 1u) {
      if (restore_wait && init_seen && move_violations++ < 10)
        report("ctrl: pi %d strobed at cycle %llu after an early drop, before "
               "the restore window",
               pi, (unsigned long long)cycle);
      pending[pi] = false;
      window_strobes++;
      last_strobe = cycle;
    }
    codes[pi] = code;
  }
  codes_known = true;
  if (was_init && !init_seen) dropped = restore_wait = false;

  // the slot opens with the first MPR_EXIT that a tracking window requests,
  // and the tracker's codes are home when each sits where it was at the
  // grant or at the window's first command
  if (ack_state == ACK_HIGH && init_seen) {
    WindowRecord &window = windows.back();
    if (!window.restore && !window.slot_start && top->trn_req &&
        (top->trn_cmd & 0xF) == ctrl::kMprExit)
      window.slot_start = cycle;
    bool home = window_taken > 0;
    for (int pi = 0; pi < PiBank::kPiNum && home; pi++)
      home = codes[pi] == codes_open[pi] || codes[pi] == codes_first[pi];
    if (!home)
      home_since = 0;
    else if (!home_since)
      home_since = cycle;
  }

  watch_window(top);
  app_traffic(top);
}
