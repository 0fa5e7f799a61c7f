// Error supervisor of the mission: fault detection, lane retrain in window slots and fallback.

module pmr_recovery (
    clk,
    rst_n,
    ctrl_boot,
    ctrl_retrain,
    ctrl_retrain_lanes,
    cfg_recover_en,
    cfg_retry_max,
    lane_fallback,
    sv_state,
    ev_retry,
    ev_fallback,
    ev_pi_fallback,
    ev_lane_fallback,
    ev_lane_fault,
    ev_retrain_ok,
    lane_tracked,
    lane_faulty,
    lane_retraining,
    lane_center_fail,
    recov_state,
    recov_lane,
    recov_attempt,
    recov_detect,
    init_done,
    bs_mission,
    bs_boot_start,
    mission_idle,
    bs_own_sel,
    bs_tp_sel,
    bs_mv_valid,
    bs_mv_kind,
    bs_mv_target,
    bs_save,
    bs_eye_start,
    bs_eye_mode_wr,
    bs_eye_lanes,
    bs_eye_wide,
    bs_eye_abort,
    bs_ev_retry,
    bs_ev_fallback,
    bs_ev_pi_fallback,
    bs_ev_lane_fallback,
    bs_attempt,
    bs_recov_state,
    bs_failed_lanes,
    bs_wd_run,
    maint_req,
    win_open,
    win_drop,
    slot_hold,
    win_slot_req,
    win_slot_go,
    win_slot_done,
    rc_track_lanes,
    rc_wide_lanes,
    rc_trk_abort,
    trk_center_valid,
    trk_center_pass,
    trk_fail,
    trk_fail_lanes,
    own_sel,
    tp_sel,
    sup_mv_valid,
    sup_mv_kind,
    sup_mv_target,
    sup_mv_ready,
    mv_done,
    st_settled,
    sup_save,
    eye_start,
    eye_resume,
    eye_abort,
    eye_mode_wr,
    eye_lanes,
    eye_wide,
    eye_narrow,
    eye_sweep_first,
    eye_sweep_count,
    eye_slice,
    eye_slice_cycles,
    eye_done,
    eye_pause,
    rd_ok,
    rd_left,
    rd_right,
    wr_ok,
    wr_left,
    wr_right,
    tp_idle,
    wd_run,
    wd_expire,
    wd_step_expire
);

  `include "pmr_defs.vh"
  `include "pmr_reg_defs.vh"
  `include "pmr_recov_defs.vh"

  input clk;
  input rst_n;
  // REGISTERS
  input ctrl_boot;  // pulse
  input ctrl_retrain;  // pulse
  input [LANE_NUM-1:0] ctrl_retrain_lanes;
  input cfg_recover_en;
  input [RETRY_W-1:0] cfg_retry_max;
  input [LANE_NUM-1:0] lane_fallback;  // level, LANE_FALLBACK
  input [STATUS_STATE_W-1:0] sv_state;
  output ev_retry;  // pulse
  output ev_fallback;  // pulse
  output [PI_NUM-1:0] ev_pi_fallback;  // pulse
  output [LANE_NUM-1:0] ev_lane_fallback;  // pulse
  output ev_lane_fault;  // pulse
  output ev_retrain_ok;  // pulse
  output [LANE_NUM-1:0] lane_tracked;
  output [LANE_NUM-1:0] lane_faulty;
  output [LANE_NUM-1:0] lane_retraining;
  output [LANE_NUM-1:0] lane_center_fail;
  output [RECOV_STATE_W-1:0] recov_state;
  output [LANE_W-1:0] recov_lane;
  output [RETRY_W-1:0] recov_attempt;
  output [DETECT_W-1:0] recov_detect;
  // BOOT SEQUENCER
  input init_done;
  input bs_mission;
  input bs_boot_start;  // pulse
  output mission_idle;
  input [PI_NUM*OWN_W-1:0] bs_own_sel;
  input [TP_SEL_W-1:0] bs_tp_sel;
  input [PI_NUM-1:0] bs_mv_valid;
  input [PI_NUM*MV_KIND_W-1:0] bs_mv_kind;
  input [PI_NUM*CODE_W-1:0] bs_mv_target;
  input [PI_NUM-1:0] bs_save;  // pulse
  input bs_eye_start;  // pulse
  input bs_eye_mode_wr;
  input [LANE_NUM-1:0] bs_eye_lanes;
  input bs_eye_wide;
  input bs_eye_abort;  // pulse
  input bs_ev_retry;  // pulse
  input bs_ev_fallback;  // pulse
  input [PI_NUM-1:0] bs_ev_pi_fallback;  // pulse
  input [LANE_NUM-1:0] bs_ev_lane_fallback;  // pulse
  input [RETRY_W-1:0] bs_attempt;
  input [RECOV_STATE_W-1:0] bs_recov_state;
  input [LANE_NUM-1:0] bs_failed_lanes;
  input [WDOG_WIN-1:0] bs_wd_run;
  // WINDOW
  input maint_req;
  input win_open;
  input win_drop;  // pulse
  input slot_hold;  // window closed in mission, no move may start
  output win_slot_req;
  input win_slot_go;  // pulse
  output win_slot_done;  // pulse
  // TRACKER
  output [LANE_NUM-1:0] rc_track_lanes;
  output [LANE_NUM-1:0] rc_wide_lanes;
  output rc_trk_abort;  // pulse
  input trk_center_valid;  // pulse
  input [LANE_NUM-1:0] trk_center_pass;
  input trk_fail;  // pulse
  input [LANE_NUM-1:0] trk_fail_lanes;
  // OWNERSHIP
  output [PI_NUM*OWN_W-1:0] own_sel;
  output [TP_SEL_W-1:0] tp_sel;
  // OWN MOVES AND STEPPER STATUS
  output [PI_NUM-1:0] sup_mv_valid;
  output [PI_NUM*MV_KIND_W-1:0] sup_mv_kind;
  output [PI_NUM*CODE_W-1:0] sup_mv_target;
  input [PI_NUM-1:0] sup_mv_ready;
  input [PI_NUM-1:0] mv_done;  // pulse
  input [PI_NUM-1:0] st_settled;
  output [PI_NUM-1:0] sup_save;  // pulse, save_work and save_good
  // EYE TRAINER
  output eye_start;  // pulse
  output eye_resume;  // pulse
  output eye_abort;  // pulse
  output eye_mode_wr;
  output [LANE_NUM-1:0] eye_lanes;
  output eye_wide;
  output eye_narrow;
  output [CODE_W-1:0] eye_sweep_first;
  output [7:0] eye_sweep_count;
  output [SLICE_W-1:0] eye_slice;
  output [SLICE_TIME_W-1:0] eye_slice_cycles;
  input eye_done;  // pulse
  input eye_pause;  // pulse
  input [LANE_NUM-1:0] rd_ok;
  input [LANE_NUM*CODE_W-1:0] rd_left;
  input [LANE_NUM*CODE_W-1:0] rd_right;
  input [LANE_NUM-1:0] wr_ok;
  input [LANE_NUM*CODE_W-1:0] wr_left;
  input [LANE_NUM*CODE_W-1:0] wr_right;
  input tp_idle;
  // WATCHDOGS
  output [WDOG_PORT-1:0] wd_run;  // watchdogs 0 to 4
  input [WDOG_STEP-1:0] wd_expire;  // pulses
  input [PI_NUM-1:0] wd_step_expire;  // pulses

  // RETRAIN SEQUENCE
  localparam RSEQ_W = 3;
  localparam RSEQ_IDLE = 3'd0;  // nothing selected, slot asked for when lanes wait
  localparam RSEQ_WAIT = 3'd1;  // lane selected, slot asked for
  localparam RSEQ_RUN = 3'd2;  // eye slice running
  localparam RSEQ_SETTLE = 3'd3;  // slice over, waiting for the lane and the port
  localparam RSEQ_FALL = 3'd4;  // walks to the last-good codes
  localparam RSEQ_END = 3'd5;  // slot handed back

  // STEPS OF A RETRAIN
  localparam STEP_W = 2;
  localparam STEP_RD = 2'd0;  // read eye
  localparam STEP_WR = 2'd1;  // write eye
  localparam STEP_WREF = 2'd2;  // write refresh, a narrow write eye
  localparam STEP_RREF = 2'd3;  // read refresh, a narrow read eye

  // OWNER OF THE LANE IN RETRAIN
  localparam LOWN_W = 2;
  localparam LOWN_TRK = 2'd0;
  localparam LOWN_EYE = 2'd1;
  localparam LOWN_SUP = 2'd2;

  localparam [DETECT_W-1:0] DETECT_MAX = {DETECT_W{1'b1}};
  localparam [LANE_NUM-1:0] NO_LANES = {LANE_NUM{1'b0}};
  localparam [PI_NUM-1:0] NO_PIS = {PI_NUM{1'b0}};

  // LANE STATE
  reg [LANE_NUM-1:0] faulty_q;
  reg [LANE_NUM-1:0] queued_q;  // retrain asked for
  reg [LANE_NUM-1:0] trk_fall_q;  // tracking fallback walk asked for
  reg [LANE_NUM-1:0] failed_q;  // fallen back, not tracked
  reg [LANE_NUM-1:0] hold_q;  // fell back, LANE_FALLBACK not seen yet
  reg [LANE_NUM-1:0] center_fail_q;
  reg [LANE_NUM-1:0] streak_q;  // last center check failed
  reg [LANE_NUM*DETECT_W-1:0] gap_q;  // windows since the first failed check
  reg [DETECT_W-1:0] detect_q;
  reg [LANE_NUM*RETRY_W-1:0] trk_count_q;  // tracking attempt per lane
  reg mission_q;

  // WINDOW STATE
  reg win_open_q;
  reg slot_seen_q;  // the tracker has given this window's slot
  reg center_seen_q;  // this window reported its center checks
  reg [LANE_NUM-1:0] win_tracked_q;
  reg [LANE_NUM-1:0] win_failed_q;

  // RETRAIN SEQUENCE STATE
  reg [RSEQ_W-1:0] rseq_q;
  reg [LANE_W-1:0] lane_q;
  reg fall_kind_q;  // the lane is on a tracking fallback walk, not a retrain
  reg [STEP_W-1:0] step_q;
  reg [RETRY_W-1:0] attempt_q;
  reg started_q;  // the eye run has started, so the next slice resumes it
  reg aborting_q;
  reg dropped_q;  // the window of the slot was dropped
  reg park_due_q;  // the lane walks back in its next slot
  reg cancel_q;  // a boot has started
  reg slot_q;
  reg run_ok_q;
  reg run_end_q;  // the eye run has ended, not paused
  reg final_q;  // the walk ends the lane's recovery
  reg [LOWN_W-1:0] lane_owner_q;

  // PULSES
  reg eye_start_q;
  reg eye_resume_q;
  reg eye_abort_q;
  reg slot_done_q;
  reg trk_abort_q;
  reg [PI_NUM-1:0] save_q;
  reg ev_retry_q;
  reg ev_fallback_q;
  reg [PI_NUM-1:0] ev_pi_fallback_q;
  reg [LANE_NUM-1:0] ev_lane_fallback_q;
  reg ev_lane_fault_q;
  reg ev_retrain_ok_q;

  // OWN MOVES
  reg [PI_NUM-1:0] move_pend_q;
  reg [PI_NUM-1:0] done_pend_q;

  // LANES AND INTERPOLATORS OF THE RETRAIN
  wire [LANE_NUM-1:0] lane_bit;
  wire [LANE_NUM-1:0] active_lanes;
  wire [PI_NUM-1:0] lane_all_pis;
  wire [PI_NUM-1:0] trained_pis;
  wire [PI_NUM-1:0] fall_pis;
  wire lane_settled;
  wire in_mission;
  wire step_wr;
  reg [STEP_W-1:0] next_step;
  reg [CODE_W-1:0] ref_left_q;  // edges swept by the refresh
  reg [CODE_W-1:0] ref_right_q;
  wire unbracketed;

  assign step_wr = (step_q == STEP_WR) || (step_q == STEP_WREF);

  always @* begin
    case (step_q)
      STEP_RD: next_step = STEP_WR;
      STEP_WR: next_step = STEP_WREF;
      default: next_step = STEP_RREF;
    endcase
  end
  assign lane_bit = {{(LANE_NUM - 1) {1'b0}}, 1'b1} << lane_q;
  assign active_lanes = (rseq_q != RSEQ_IDLE) ? lane_bit : NO_LANES;
  assign lane_all_pis = lane_pis(lane_bit);
  assign trained_pis = lane_all_pis & (step_wr ? WDQ_PIS : RDQS_PIS);
  assign fall_pis = lane_all_pis & (fall_kind_q ? (RDQS_PIS | WDQ_PIS) : (step_wr ? WDQ_PIS : RDQS_PIS));
  assign lane_settled = ((st_settled & lane_all_pis) == lane_all_pis);
  assign in_mission = bs_mission & init_done;

  // TRACKED LANES
  wire [LANE_NUM-1:0] track_lanes;

  assign track_lanes = in_mission ? ~(faulty_q | queued_q | trk_fall_q | failed_q | active_lanes) : NO_LANES;

  // WATCHDOG ABORTS
  wire [PI_NUM-1:0] trk_pis;
  wire eye_owned;
  wire eye_expire;
  wire trk_expire;

  assign eye_owned = (lane_owner_q == LOWN_EYE);
  assign trk_pis = lane_pis(~((eye_owned || lane_owner_q == LOWN_SUP) ? lane_bit : NO_LANES));
  assign eye_expire = wd_expire[WDOG_EYE] | (wd_expire[WDOG_PORT] & eye_owned) |
      (|(wd_step_expire & lane_all_pis) & eye_owned);
  assign trk_expire = bs_mission & (wd_expire[WDOG_WIN] | (wd_expire[WDOG_PORT] & ~eye_owned) |
      (|(wd_step_expire & trk_pis)));

  // FAULT DETECTION
  // Every report counts for the row of its lane, whatever the lane is doing,
  // but a passing retrain starts the row again, because the lane sits on
  // sweep points during the checks of its own retrain. A lane that is
  // watched, neither faulty nor waiting for or in a retrain, becomes faulty
  // on the second failed report of a row. A restore window reports nothing
  // and so does not break a row.
  wire [LANE_NUM-1:0] watched;
  wire [LANE_NUM-1:0] center_fail;
  wire [LANE_NUM-1:0] new_fault;
  wire win_rise;
  wire win_fall;
  reg [DETECT_W-1:0] new_detect;
  integer lane;

  assign watched = ~(faulty_q | queued_q | trk_fall_q | active_lanes);
  assign center_fail = ~trk_center_pass;
  assign new_fault = (in_mission & trk_center_valid) ? (watched & center_fail & streak_q) : NO_LANES;
  assign win_rise = win_open & ~win_open_q;
  assign win_fall = ~win_open & win_open_q;

  // A slot offered in the cycle of the drop pulse belongs to a window that
  // has already closed, so it is not taken.
  wire slot_go;

  assign slot_go = win_slot_go & ~win_drop;

  always @* begin
    new_detect = detect_q;
    for (lane = LANE_NUM - 1; lane >= 0; lane = lane - 1) begin
      if (new_fault[lane]) begin
        new_detect = gap_q[lane*DETECT_W+:DETECT_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      center_fail_q   <= NO_LANES;
      streak_q        <= NO_LANES;
      gap_q           <= {(LANE_NUM * DETECT_W) {1'b0}};
      detect_q        <= {DETECT_W{1'b0}};
      ev_lane_fault_q <= 1'b0;
    end else if (bs_boot_start) begin
      center_fail_q   <= NO_LANES;
      streak_q        <= NO_LANES;
      ev_lane_fault_q <= 1'b0;
    end else begin
      ev_lane_fault_q <= |new_fault;
      detect_q        <= new_detect;
      if (in_mission && trk_center_valid) begin
        center_fail_q <= center_fail;
        streak_q      <= center_fail;
      end else if (ev_retrain_ok_q) begin
        streak_q <= streak_q & ~lane_bit;
      end

      for (lane = 0; lane < LANE_NUM; lane = lane + 1) begin
        if (in_mission && trk_center_valid && center_fail[lane] && !streak_q[lane]) begin
          gap_q[lane*DETECT_W+:DETECT_W] <= {DETECT_W{1'b0}};
        end else if (win_rise && streak_q[lane] &&
                     (gap_q[lane*DETECT_W+:DETECT_W] != DETECT_MAX)) begin
          gap_q[lane*DETECT_W+:DETECT_W] <= gap_q[lane*DETECT_W+:DETECT_W] + 1'b1;
        end
      end
    end
  end

  // TRACKING STEPS
  // A lane's tracking step fails on a failed lookup or on a tracker abort,
  // and is judged when the window ends, for the lanes still tracked then.
  wire [LANE_NUM-1:0] trk_failed;
  wire [LANE_NUM-1:0] trk_judged;
  wire [LANE_NUM-1:0] trk_exhausted;

  assign trk_judged = win_fall ? (win_tracked_q & track_lanes) : NO_LANES;
  assign trk_failed = trk_judged & (win_failed_q | (trk_fail ? trk_fail_lanes : NO_LANES) |
      (trk_abort_q ? win_tracked_q : NO_LANES));

  genvar gl;
  generate
    for (gl = 0; gl < LANE_NUM; gl = gl + 1) begin : g_lane
      assign trk_exhausted[gl] = trk_failed[gl] &
          (trk_count_q[gl*RETRY_W+:RETRY_W] >= cfg_retry_max);
      assign rc_wide_lanes[gl] = (trk_count_q[gl*RETRY_W+:RETRY_W] != {RETRY_W{1'b0}});
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_open_q    <= 1'b0;
      slot_seen_q   <= 1'b0;
      center_seen_q <= 1'b0;
      win_tracked_q <= NO_LANES;
      win_failed_q  <= NO_LANES;
      trk_count_q   <= {(LANE_NUM * RETRY_W) {1'b0}};
    end else begin
      win_open_q <= win_open;
      if (win_rise) begin
        slot_seen_q   <= 1'b0;
        center_seen_q <= 1'b0;
        win_tracked_q <= track_lanes;
        win_failed_q  <= NO_LANES;
      end else begin
        if (slot_go) begin
          slot_seen_q <= 1'b1;
        end
        if (trk_center_valid) begin
          center_seen_q <= 1'b1;
        end
        if (trk_fail) begin
          win_failed_q <= win_failed_q | (trk_fail_lanes & win_tracked_q);
        end
        if (trk_abort_q) begin
          win_failed_q <= win_failed_q | win_tracked_q;
        end
      end

      for (lane = 0; lane < LANE_NUM; lane = lane + 1) begin
        if (bs_boot_start || (ev_retrain_ok_q && lane_bit[lane])) begin
          trk_count_q[lane*RETRY_W+:RETRY_W] <= {RETRY_W{1'b0}};
        end else if (trk_failed[lane] && !trk_exhausted[lane]) begin
          trk_count_q[lane*RETRY_W+:RETRY_W] <= trk_count_q[lane*RETRY_W+:RETRY_W] + 1'b1;
        end else if (trk_judged[lane] && (center_seen_q || trk_center_valid)) begin
          trk_count_q[lane*RETRY_W+:RETRY_W] <= {RETRY_W{1'b0}};
        end
      end
    end
  end

  // LANE QUEUE
  // Faulty lanes queue themselves whenever recovery is enabled and their
  // LANE_FALLBACK bit is clear. The hold covers the cycles between a
  // fallback and its bit showing in the register.
  wire [LANE_NUM-1:0] auto_queue;
  wire [LANE_NUM-1:0] sw_queue;
  wire [LANE_NUM-1:0] waiting;
  wire retrain_ok_now;
  reg [LANE_W-1:0] pick_lane;

  assign auto_queue = (in_mission & cfg_recover_en) ?
      (faulty_q & ~lane_fallback & ~hold_q & ~queued_q & ~trk_fall_q & ~active_lanes) : NO_LANES;
  assign sw_queue = (in_mission && ctrl_retrain && !ctrl_boot && (sv_state == BOOT_DONE)) ?
      (ctrl_retrain_lanes & ~queued_q & ~active_lanes) : NO_LANES;
  assign waiting = queued_q | trk_fall_q;
  assign retrain_ok_now = ev_retrain_ok_q;

  always @* begin
    pick_lane = {LANE_W{1'b0}};
    for (lane = LANE_NUM - 1; lane >= 0; lane = lane - 1) begin
      if (waiting[lane]) begin
        pick_lane = lane[LANE_W-1:0];
      end
    end
  end

  wire pick;
  wire pick_fall;
  wire pick_retrain;
  wire handover;
  wire [LANE_NUM-1:0] pick_bit;

  assign pick = (rseq_q == RSEQ_IDLE) & in_mission & ~cancel_q & slot_go & (waiting != NO_LANES);
  assign pick_bit = {{(LANE_NUM - 1) {1'b0}}, 1'b1} << pick_lane;
  assign pick_fall = pick & ((trk_fall_q & pick_bit) != NO_LANES);
  assign pick_retrain = pick & ~pick_fall;

  // The next queued lane is taken as the lane ahead of it is handed back,
  // not at the next slot, so RETRAINING passes straight from one to the other.
  assign handover = (rseq_q == RSEQ_END) & final_q & ~park_due_q & ~cancel_q & ~bs_boot_start &
      in_mission & (queued_q != NO_LANES) & (trk_fall_q == NO_LANES);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      faulty_q   <= NO_LANES;
      queued_q   <= NO_LANES;
      trk_fall_q <= NO_LANES;
      failed_q   <= NO_LANES;
      hold_q     <= NO_LANES;
      mission_q  <= 1'b0;
    end else if (bs_boot_start) begin
      faulty_q   <= NO_LANES;
      queued_q   <= NO_LANES;
      trk_fall_q <= NO_LANES;
      failed_q   <= NO_LANES;
      hold_q     <= NO_LANES;
    end else begin
      mission_q <= in_mission;
      faulty_q <= (faulty_q | new_fault) & ~(retrain_ok_now ? lane_bit : NO_LANES);
      queued_q <= (queued_q | auto_queue | sw_queue) & ~((pick_retrain || handover) ? pick_bit : NO_LANES);
      trk_fall_q <= (trk_fall_q | trk_exhausted) & ~(pick_fall ? pick_bit : NO_LANES);
      hold_q <= (hold_q | ev_lane_fallback_q) & ~lane_fallback;
      if (in_mission && !mission_q) begin
        failed_q <= bs_failed_lanes;
      end else begin
        failed_q <= (failed_q | trk_exhausted | ev_lane_fallback_q) &
            ~(retrain_ok_now ? lane_bit : NO_LANES);
      end
    end
  end

  // RETRAIN SEQUENCE
  // One lane at a time, one slice per slot. Between slices the lane is
  // parked on its last-good codes and belongs to nobody that moves it.
  wire slice_end;
  wire abort_now;
  wire run_paused;
  wire slot_cut;
  wire settle_cancel;
  wire step_ok;
  wire retry_left;
  wire moves_over;
  wire [PI_NUM-1:0] done_pend_d;
  reg [PI_NUM-1:0] fall_load;

  assign slice_end = eye_pause | eye_done;
  assign abort_now = (rseq_q == RSEQ_RUN) & ~aborting_q & ~slice_end &
      (eye_expire | win_drop | cancel_q | bs_boot_start);

  // The slice is judged as SETTLE ends, and a drop or a boot up to that
  // cycle counts. A run that paused is then aborted unless the next slot
  // resumes it, because the eye trainer takes eye_start only when idle.
  assign run_paused = ~run_end_q & ~aborting_q;
  assign slot_cut = dropped_q | (win_drop & slot_q);
  assign settle_cancel = cancel_q | bs_boot_start;
  assign step_ok = step_wr ? |(wr_ok & lane_bit) : |(rd_ok & lane_bit);
  assign retry_left = (attempt_q < cfg_retry_max);
  assign done_pend_d = done_pend_q & ~mv_done & ~(~move_pend_q & st_settled);
  assign moves_over = (done_pend_d == NO_PIS) & (move_pend_q == NO_PIS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rseq_q             <= RSEQ_IDLE;
      lane_q             <= {LANE_W{1'b0}};
      fall_kind_q        <= 1'b0;
      step_q             <= STEP_RD;
      ref_left_q         <= {CODE_W{1'b0}};
      ref_right_q        <= {CODE_W{1'b0}};
      attempt_q          <= {RETRY_W{1'b0}};
      started_q          <= 1'b0;
      aborting_q         <= 1'b0;
      dropped_q          <= 1'b0;
      park_due_q         <= 1'b0;
      cancel_q           <= 1'b0;
      slot_q             <= 1'b0;
      run_ok_q           <= 1'b0;
      run_end_q          <= 1'b0;
      final_q            <= 1'b0;
      lane_owner_q       <= LOWN_TRK;
      eye_start_q        <= 1'b0;
      eye_resume_q       <= 1'b0;
      eye_abort_q        <= 1'b0;
      slot_done_q        <= 1'b0;
      save_q             <= NO_PIS;
      fall_load          <= NO_PIS;
      ev_retry_q         <= 1'b0;
      ev_fallback_q      <= 1'b0;
      ev_pi_fallback_q   <= NO_PIS;
      ev_lane_fallback_q <= NO_LANES;
      ev_retrain_ok_q    <= 1'b0;
    end else begin
      eye_start_q        <= 1'b0;
      eye_resume_q       <= 1'b0;
      eye_abort_q        <= 1'b0;
      slot_done_q        <= 1'b0;
      save_q             <= NO_PIS;
      fall_load          <= NO_PIS;
      ev_retry_q         <= 1'b0;
      ev_fallback_q      <= 1'b0;
      ev_pi_fallback_q   <= NO_PIS;
      ev_lane_fallback_q <= NO_LANES;
      ev_retrain_ok_q    <= 1'b0;

      if (bs_boot_start) begin
        cancel_q <= 1'b1;
      end else if (rseq_q == RSEQ_IDLE) begin
        cancel_q <= 1'b0;
      end

      if (abort_now) begin
        aborting_q  <= 1'b1;
        eye_abort_q <= 1'b1;
      end

      // A slot that finds nothing to do, or comes during a cancel, is handed
      // back at once so that the window can close.
      if (slot_go && !pick && !((rseq_q == RSEQ_WAIT) && !cancel_q)) begin
        slot_done_q <= 1'b1;
      end

      // A dropped window ends the slot at once, with no slot_done, and so
      // does a boot, which ends the window.
      if (win_drop && slot_q) begin
        dropped_q <= 1'b1;
        slot_q    <= 1'b0;
      end else if (!init_done) begin
        slot_q <= 1'b0;
      end

      case (rseq_q)
        RSEQ_IDLE: begin
          if (pick) begin
            lane_q     <= pick_lane;
            slot_q     <= 1'b1;
            dropped_q  <= 1'b0;
            aborting_q <= 1'b0;
            final_q    <= 1'b0;
            if (pick_fall) begin
              fall_kind_q  <= 1'b1;
              lane_owner_q <= LOWN_SUP;
              fall_load    <= lane_pis(pick_bit) & (RDQS_PIS | WDQ_PIS);
              final_q      <= 1'b1;
              rseq_q       <= RSEQ_FALL;
            end else begin
              fall_kind_q  <= 1'b0;
              step_q       <= STEP_RD;
              attempt_q    <= {RETRY_W{1'b0}};
              started_q    <= 1'b1;
              lane_owner_q <= LOWN_EYE;
              eye_start_q  <= 1'b1;
              rseq_q       <= RSEQ_RUN;
            end
          end
        end

        RSEQ_WAIT: begin
          if (cancel_q && started_q) begin
            aborting_q  <= 1'b1;
            eye_abort_q <= 1'b1;
            park_due_q  <= 1'b0;
            rseq_q      <= RSEQ_RUN;
          end else if (cancel_q) begin
            park_due_q <= 1'b0;
            rseq_q     <= RSEQ_IDLE;
          end else if (slot_go && park_due_q) begin
            slot_q       <= 1'b1;
            dropped_q    <= 1'b0;
            park_due_q   <= 1'b0;
            lane_owner_q <= LOWN_SUP;
            fall_load    <= lane_all_pis;
            rseq_q       <= RSEQ_FALL;
          end else if (slot_go) begin
            slot_q       <= 1'b1;
            dropped_q    <= 1'b0;
            aborting_q   <= 1'b0;
            lane_owner_q <= LOWN_EYE;
            eye_start_q  <= ~started_q;
            eye_resume_q <= started_q;
            started_q    <= 1'b1;
            rseq_q       <= RSEQ_RUN;
          end
        end

        RSEQ_RUN: begin
          if (slice_end) begin
            run_end_q <= eye_done;
            run_ok_q  <= eye_done & step_ok & ~aborting_q & ~dropped_q & ~(win_drop & slot_q);
            rseq_q    <= RSEQ_SETTLE;
          end
        end

        RSEQ_SETTLE: begin
          if (tp_idle && lane_settled) begin
            if (settle_cancel) begin
              eye_abort_q <= run_paused;
              rseq_q      <= RSEQ_END;
            end else if (run_paused && !slot_cut) begin
              rseq_q <= RSEQ_END;
            end else if (run_ok_q && !slot_cut && !unbracketed) begin
              save_q    <= trained_pis;
              attempt_q <= {RETRY_W{1'b0}};
              started_q <= 1'b0;
              if (step_q == STEP_RREF) begin
                final_q         <= 1'b1;
                ev_retrain_ok_q <= 1'b1;
              end
              step_q <= next_step;
              if (next_step == STEP_WREF) begin
                ref_left_q  <= wr_left[lane_q*CODE_W+:CODE_W];
                ref_right_q <= wr_right[lane_q*CODE_W+:CODE_W];
              end else begin
                ref_left_q  <= rd_left[lane_q*CODE_W+:CODE_W];
                ref_right_q <= rd_right[lane_q*CODE_W+:CODE_W];
              end
              rseq_q <= RSEQ_END;
            end else begin
              // The walk back needs a window. After a dropped window it
              // waits for the next slot rather than straddle the restore
              // window, which moves only the tracker's own interpolators.
              eye_abort_q <= run_paused;
              started_q   <= 1'b0;
              if (slot_cut) begin
                park_due_q <= 1'b1;
                rseq_q     <= RSEQ_END;
              end else begin
                lane_owner_q <= LOWN_SUP;
                fall_load    <= lane_all_pis;
                rseq_q       <= RSEQ_FALL;
              end
              if (retry_left) begin
                attempt_q  <= attempt_q + 1'b1;
                ev_retry_q <= 1'b1;
              end else begin
                final_q <= 1'b1;
              end
            end
          end
        end

        RSEQ_FALL: begin
          if (moves_over && (fall_load == NO_PIS) && lane_settled && dropped_q) begin
            park_due_q <= ~cancel_q;
            rseq_q     <= RSEQ_END;
          end else if (moves_over && (fall_load == NO_PIS) && lane_settled) begin
            if (final_q && !cancel_q) begin
              ev_fallback_q      <= 1'b1;
              ev_pi_fallback_q   <= fall_pis;
              ev_lane_fallback_q <= lane_bit;
            end
            rseq_q <= RSEQ_END;
          end
        end

        default: begin
          slot_q       <= 1'b0;
          slot_done_q  <= slot_q & ~win_drop & init_done;
          lane_owner_q <= LOWN_TRK;
          if (handover) begin
            lane_q      <= pick_lane;
            fall_kind_q <= 1'b0;
            step_q      <= STEP_RD;
            attempt_q   <= {RETRY_W{1'b0}};
            started_q   <= 1'b0;
            final_q     <= 1'b0;
            rseq_q      <= RSEQ_WAIT;
          end else begin
            rseq_q <= (cancel_q || (final_q && !park_due_q)) ? RSEQ_IDLE : RSEQ_WAIT;
          end
        end
      endcase
    end
  end

  // OWN MOVES
  // A move that meets a parity error ends with mv_err and an aborted one
  // with neither pulse, so a taken move also counts as ended once its
  // stepper shows settled again. A walk cut by a dropped window hands over
  // nothing more, and the lane walks again in its next slot.
  wire [PI_NUM-1:0] sup_take;

  assign sup_take = sup_mv_ready & ~{PI_NUM{slot_hold}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_pend_q <= NO_PIS;
      done_pend_q <= NO_PIS;
    end else if (fall_load != NO_PIS) begin
      move_pend_q <= fall_load;
      done_pend_q <= fall_load;
    end else if ((rseq_q == RSEQ_FALL) && dropped_q) begin
      move_pend_q <= NO_PIS;
      done_pend_q <= done_pend_d;
    end else begin
      move_pend_q <= move_pend_q & ~sup_take;
      done_pend_q <= done_pend_d;
    end
  end

  // TRACKER ABORT AND TRACKING RETRIES
  reg trk_retry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_abort_q <= 1'b0;
      trk_retry_q <= 1'b0;
    end else begin
      trk_abort_q <= trk_expire;
      trk_retry_q <= |(trk_failed & ~trk_exhausted);
    end
  end

  // OWNERSHIP
  // In mission every lane belongs to the tracker but the one in retrain,
  // and CK/CA to the supervisor, which never moves it there.
  reg [PI_NUM*OWN_W-1:0] mission_own;
  reg [OWN_W-1:0] lane_owner;
  integer pi;

  always @* begin
    case (lane_owner_q)
      LOWN_EYE: lane_owner = OWN_EYE;
      LOWN_SUP: lane_owner = OWN_SUP;
      default:  lane_owner = OWN_TRK;
    endcase
    for (pi = 0; pi < PI_NUM; pi = pi + 1) begin
      if (pi == PI_CKCA) begin
        mission_own[pi*OWN_W+:OWN_W] = OWN_SUP;
      end else if (lane_all_pis[pi]) begin
        mission_own[pi*OWN_W+:OWN_W] = lane_owner;
      end else begin
        mission_own[pi*OWN_W+:OWN_W] = OWN_TRK;
      end
    end
  end

  // REFRESH SWEEP
  // A refresh sweeps the edges that the eye of its kind found earlier in
  // this retrain, latched as the refresh begins, with a margin that doubles
  // at every retry. A count above 128 acts as 128 in the sweep.
  wire [CODE_W-1:0] refresh_margin;
  wire [CODE_W-1:0] refresh_first;
  wire [CODE_W-1:0] refresh_last;
  wire [CODE_W-1:0] refresh_width;
  wire [7:0] refresh_count;
  wire [8:0] refresh_sum;
  wire [CODE_W-1:0] result_left;
  wire [CODE_W-1:0] result_right;

  assign refresh_margin = REFRESH_MARGIN << attempt_q;
  assign refresh_first = ref_left_q - refresh_margin;
  assign refresh_last = ref_right_q + refresh_margin;
  assign refresh_width = ref_right_q - ref_left_q;
  assign refresh_sum = {2'b00, refresh_width} + {1'b0, refresh_margin, 1'b0} + 9'd1;
  assign refresh_count = refresh_sum[8] ? 8'd128 : refresh_sum[7:0];
  assign result_left = step_wr ? wr_left[lane_q*CODE_W+:CODE_W] : rd_left[lane_q*CODE_W+:CODE_W];
  assign result_right = step_wr ? wr_right[lane_q*CODE_W+:CODE_W] : rd_right[lane_q*CODE_W+:CODE_W];

  // An eye that reaches the first or the last point of a refresh may go on
  // past it, so its center cannot be trusted and the attempt fails.
  assign unbracketed = eye_narrow && (refresh_count < 8'd128) &&
      ((result_left == refresh_first) || (result_right == refresh_last));

  // STATUS
  reg [RECOV_STATE_W-1:0] mission_state;

  always @* begin
    case (rseq_q)
      RSEQ_IDLE: mission_state = (waiting != NO_LANES) ? RECOV_WAIT : RECOV_IDLE;
      RSEQ_FALL: mission_state = final_q ? RECOV_FALLBACK : (step_wr ? RECOV_WREYE : RECOV_RDEYE);
      default:   mission_state = step_wr ? RECOV_WREYE : RECOV_RDEYE;
    endcase
    if (fall_kind_q && (rseq_q != RSEQ_IDLE)) begin
      mission_state = RECOV_FALLBACK;
    end
  end

  // The boot's attempt is copied while the boot runs, so that it stays shown
  // in mission until the first retrain run starts. A pick loads 0 at once,
  // because RECOV_STATE shows the new lane from that edge. A tracking
  // fallback walk starts no eye run and leaves the value alone.
  reg [RETRY_W-1:0] shown_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_q <= {RETRY_W{1'b0}};
    end else if (!bs_mission) begin
      shown_q <= bs_attempt;
    end else if (pick_retrain) begin
      shown_q <= {RETRY_W{1'b0}};
    end else if (eye_start_q || ev_retry_q) begin
      shown_q <= attempt_q;
    end
  end

  // OUTPUTS
  assign ev_retry = bs_ev_retry | ev_retry_q | trk_retry_q;
  assign ev_fallback = bs_ev_fallback | ev_fallback_q;
  assign ev_pi_fallback = bs_ev_pi_fallback | ev_pi_fallback_q;
  assign ev_lane_fallback = bs_ev_lane_fallback | ev_lane_fallback_q;
  assign ev_lane_fault = ev_lane_fault_q;
  assign ev_retrain_ok = ev_retrain_ok_q;
  assign lane_tracked = track_lanes;
  assign lane_faulty = faulty_q;
  assign lane_retraining = fall_kind_q ? NO_LANES : active_lanes;
  assign lane_center_fail = center_fail_q;
  assign recov_state = bs_mission ? mission_state : bs_recov_state;
  assign recov_lane = lane_q;
  assign recov_attempt = bs_mission ? shown_q : bs_attempt;
  assign recov_detect = detect_q;
  assign mission_idle = (rseq_q == RSEQ_IDLE) & ~maint_req & ~win_open;
  assign win_slot_req = in_mission & ~cancel_q &
      (((rseq_q == RSEQ_IDLE) & (waiting != NO_LANES)) | ((rseq_q == RSEQ_WAIT) & lane_settled));
  assign win_slot_done = slot_done_q;
  assign rc_track_lanes = track_lanes;
  assign rc_trk_abort = trk_abort_q;
  assign own_sel = bs_mission ? mission_own : bs_own_sel;
  assign tp_sel = bs_mission ? (eye_owned ? TP_SEL_EYE : TP_SEL_TRK) : bs_tp_sel;
  assign sup_mv_valid = bs_mission ? (move_pend_q & ~{PI_NUM{slot_hold}}) : bs_mv_valid;
  assign sup_mv_kind = bs_mission ? {PI_NUM{MV_GOOD}} : bs_mv_kind;
  assign sup_mv_target = bs_mission ? {(PI_NUM * CODE_W) {1'b0}} : bs_mv_target;
  assign sup_save = bs_save | save_q;
  assign eye_start = bs_eye_start | eye_start_q;
  assign eye_resume = eye_resume_q;
  assign eye_abort = bs_eye_abort | eye_abort_q;
  assign eye_mode_wr = bs_mission ? step_wr : bs_eye_mode_wr;
  assign eye_lanes = bs_mission ? lane_bit : bs_eye_lanes;
  assign eye_wide = bs_mission ? (attempt_q != {RETRY_W{1'b0}}) : bs_eye_wide;
  assign eye_narrow = bs_mission & ((step_q == STEP_WREF) || (step_q == STEP_RREF));
  assign eye_sweep_first = refresh_first;
  assign eye_sweep_count = refresh_count;
  assign eye_slice = bs_mission ? SLICE_POINTS : {SLICE_W{1'b0}};
  assign eye_slice_cycles = bs_mission ? SLICE_CYCLES : {SLICE_TIME_W{1'b0}};
  assign wd_run = {
    win_open & ~slot_seen_q, bs_wd_run[WDOG_EYE] | (rseq_q == RSEQ_RUN), bs_wd_run[WDOG_EYE-1:0]
  };

endmodule
