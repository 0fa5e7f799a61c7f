#include "track_standin.h"

#include "Vpmr_top.h"
#include "pmr_fields.h"

TrackStandIn::TrackStandIn(MissionEnv *&env) : env(env) {}

void TrackStandIn::start(Bench &bench) {
  active = true;
  phase = IDLE;
  req = trn_req = false;
  ack_low_seen = true;
  next_rise = bench.clk_cycles + env->cfg.interval;
  for (int pi = 0; pi < track_ref::kPiNum; pi++) {
    code[pi] = target[pi] =
        gray_to_binary(pi_code_field(bench.top->pi_code, pi));
    strobe_due[pi] = false;
    settle_until[pi] = 0;
  }
  pending = 0;
}

bool TrackStandIn::settled(uint64_t now) const {
  if (pending) return false;
  for (int pi = 0; pi < track_ref::kPiNum; pi++)
    if (code[pi] != target[pi] || now < settle_until[pi]) return false;
  return true;
}

// One step at a time per interpolator, all in parallel: a code change, its
// strobe two cycles later, then SETTLE cycles.
void TrackStandIn::walk(uint64_t now, uint32_t &update) {
  bool open = req && ack_level;
  for (int pi = 0; pi < track_ref::kPiNum; pi++) {
    if (strobe_due[pi]) {
      if (open && now >= changed_at[pi] + 2) {
        update |= 1u << pi;
        strobe_due[pi] = false;
        pending--;
        settle_until[pi] = now + env->cfg.settle + 1;
      }
      continue;
    }
    if (!open || code[pi] == target[pi] || now < settle_until[pi]) continue;
    int up = (target[pi] - code[pi]) & 0x7F;
    code[pi] = (code[pi] + (up <= 64 ? 1 : 127)) & 0x7F;
    changed_at[pi] = now;
    strobe_due[pi] = true;
    pending++;
  }
}

void TrackStandIn::aim(size_t index) {
  int want[track_ref::kPiNum];
  env->ref.expected_codes(plan, passed, index, want);
  for (int pi = 0; pi < track_ref::kPiNum; pi++)
    if (want[pi] >= 0) target[pi] = want[pi];
}

void TrackStandIn::clk_after_edge(Bench &bench) {
  if (!active || !env) return;
  Vpmr_top *top = bench.top;
  if (!top->rst_n || !top->por_n || !top->init_done) {
    active = false;
    return;
  }
  uint64_t now = bench.clk_cycles;
  bool ack = top->maint_ack;
  bool gnt = top->trn_gnt;
  CtrlModel &ctrl = env->ctrl;
  track_ref::Tracker &ref = env->ref;
  if (trn_req && gnt) trn_req = false;
  uint32_t update = 0;

  // early drop: the waiting command is withdrawn and the window ends
  bool dropped = req && ack_level && !ack;
  if (!ack) ack_low_seen = true;
  ack_level = ack;
  // maint_req stays up as the request of the restore window
  if (dropped && (phase == RUN || phase == RESTORE)) {
    trn_req = false;
    phase = WAIT;
    for (int pi = 0; pi < track_ref::kPiNum; pi++) target[pi] = code[pi];
    walk(now, update);
    drive(bench, update);
    return;
  }

  switch (phase) {
    case IDLE:
      if (now >= next_rise && ack_low_seen && !ack) {
        req = true;
        ack_low_seen = false;
        next_rise = now + env->cfg.interval;
        phase = WAIT;
      }
      break;
    case WAIT:
      if (!ack) break;
      if (ref.restore_due()) {
        restores++;
        step = 0;
        phase = RESTORE;
      } else {
        plan = ref.preview();

        for (bool &p : passed) p = true;
        verdict = false;
        step = 0;
        aim(0);
        phase = RUN;
      }
      break;
    case RUN:
      if (trn_req) break;
      if (step == 2 && !verdict) {
        if (!ctrl.idle()) break;
        const ReadRecord &r = ctrl.reads[center_read];
        for (int l = 0; l < track_ref::kLanes; l++) {
          track_ref::Command c;
          c.cmd = uint8_t(8 | plan.pattern << 4);
          c.matched[l] = r.matched[l];
          c.dq[l] = r.dq[l];
          c.dqs[l] = r.dqs[l];
          passed[l] = track_ref::read_passes(c, l);
        }
        verdict = true;
      }
      if (step <= plan.commands.size()) {
        int want[track_ref::kPiNum];
        env->ref.expected_codes(plan, passed, step, want);
        bool moves = false;
        for (int pi = 0; pi < track_ref::kPiNum; pi++)
          if (want[pi] >= 0 && want[pi] != code[pi]) moves = true;
        if (moves && !ctrl.idle()) break;
        aim(step);
        if (!settled(now)) break;
      }
      if (step < plan.commands.size()) {
        trn_req = true;
        trn_cmd = plan.commands[step];
        if (step == 1) center_read = ctrl.reads.size();
        step++;
      } else if (ctrl.idle()) {
        req = false;
        windows++;
        phase = IDLE;
      }
      break;
    case RESTORE:
      // a walk cut by the drop is strobed first; once no read is in flight
      // every interpolator walks to the code of its working index
      if (!ctrl.idle() || pending) break;
      if (step == 0) {
        for (int pi = 0; pi < track_ref::kPiNum; pi++) {
          if (!ref.owned(pi)) continue;
          if (ref.save_open(pi)) ref.settle_save(pi, ref.save_choice(pi, 0));
          target[pi] = ref.tables[pi].code[ref.work(pi)];
        }
        step = 1;
      }
      if (!settled(now)) break;
      req = false;
      phase = IDLE;
      break;
  }
  walk(now, update);
  drive(bench, update);
}

void TrackStandIn::drive(Bench &bench, uint32_t update) {
  Vpmr_top *top = bench.top;
  top->maint_req = req;
  top->trn_req = trn_req;
  top->trn_cmd = trn_cmd;
  top->pi_update = update;
  uint64_t words[2] = {0, 0};
  for (int pi = 0; pi < track_ref::kPiNum; pi++) {
    uint64_t gray = uint64_t(binary_to_gray(code[pi]));
    int bit = 7 * pi;
    words[bit / 64] |= gray << (bit % 64);
    if (bit % 64 > 57) words[bit / 64 + 1] |= gray >> (64 - bit % 64);
  }
  top->pi_code[0] = uint32_t(words[0]);
  top->pi_code[1] = uint32_t(words[0] >> 32);
  top->pi_code[2] = uint32_t(words[1]) & 0x7FFFFFFu;
}
