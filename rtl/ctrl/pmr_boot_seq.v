// Boot sequencer with step retries and fallback to last-good codes.

module pmr_boot_seq (
    clk,
    rst_n,
    ctrl_boot,
    ctrl_wl_en,
    ctrl_rdeye_en,
    ctrl_wreye_en,
    cfg_start_code,
    cfg_log2,
    cfg_retry_max,
    sv_state,
    sv_busy,
    sv_tone_ok,
    ev_boot_done,
    ev_tone_band,
    ev_tone_ratio,
    ev_tone_lost,
    ev_table_fail,
    ev_recal_refused,
    bs_ev_retry,
    bs_ev_fallback,
    bs_ev_pi_fallback,
    bs_ev_lane_fallback,
    bs_attempt,
    bs_recov_state,
    bs_failed_lanes,
    init_done,
    bs_mission,
    bs_boot_start,
    mission_idle,
    bs_own_sel,
    bs_tp_sel,
    cal_start_short,
    cal_start_sweep,
    cal_abort,
    cal_log2,
    cal_busy,
    cal_done,
    tm_short_done,
    tm_long_done,
    tm_band_ok,
    tm_ratio_ok,
    tm_lost,
    tm_short_idle,
    tm_tick,
    lb_start,
    lb_done,
    lb_pass,
    lb_fail_mono,
    lb_fail_gap,
    lb_fail_span,
    tw_mask,
    tv_clear,
    tv_set,
    fail_mono,
    fail_gap,
    fail_span,
    bs_mv_valid,
    bs_mv_kind,
    bs_mv_target,
    sup_mv_ready,
    mv_done,
    st_settled,
    bs_save,
    wl_start,
    wl_lanes,
    wl_wide,
    wl_abort,
    wl_done,
    wl_ok,
    bs_eye_start,
    bs_eye_mode_wr,
    bs_eye_lanes,
    bs_eye_wide,
    bs_eye_abort,
    eye_done,
    rd_ok,
    wr_ok,
    tp_idle,
    tp_mpr_open,
    tp_wl_open,
    tp_close,
    bs_wd_run,
    wd_expire,
    wd_step_expire
);

  `include "pmr_defs.vh"
  `include "pmr_cal_defs.vh"
  `include "pmr_reg_defs.vh"
  `include "pmr_recov_defs.vh"

  input clk;
  input rst_n;
  // REGISTERS
  input ctrl_boot;  // pulse
  input ctrl_wl_en;
  input ctrl_rdeye_en;
  input ctrl_wreye_en;
  input [PI_NUM*CODE_W-1:0] cfg_start_code;
  input [LOG2_W-1:0] cfg_log2;
  input [RETRY_W-1:0] cfg_retry_max;
  output [STATUS_STATE_W-1:0] sv_state;
  output sv_busy;
  output sv_tone_ok;
  output ev_boot_done;  // pulse
  output ev_tone_band;  // pulse
  output ev_tone_ratio;  // pulse
  output ev_tone_lost;  // pulse
  output ev_table_fail;  // pulse
  output ev_recal_refused;  // pulse
  output bs_ev_retry;  // pulse
  output bs_ev_fallback;  // pulse
  output [PI_NUM-1:0] bs_ev_pi_fallback;  // pulse
  output [LANE_NUM-1:0] bs_ev_lane_fallback;  // pulse
  output [RETRY_W-1:0] bs_attempt;
  output [RECOV_STATE_W-1:0] bs_recov_state;
  output [LANE_NUM-1:0] bs_failed_lanes;  // fallen back in this boot
  // MISSION HAND-OVER
  output init_done;
  output bs_mission;  // mission units own the steppers and the port
  output bs_boot_start;  // pulse
  input mission_idle;
  // OWNERSHIP IN A BOOT
  output [PI_NUM*OWN_W-1:0] bs_own_sel;
  output [TP_SEL_W-1:0] bs_tp_sel;
  // CALIBRATION
  output cal_start_short;
  output cal_start_sweep;
  output cal_abort;
  output [LOG2_W-1:0] cal_log2;
  input cal_busy;
  input cal_done;
  input tm_short_done;
  input tm_long_done;
  input tm_band_ok;
  input tm_ratio_ok;
  input tm_lost;
  input tm_short_idle;
  input tm_tick;
  output lb_start;
  input lb_done;
  input [PI_NUM-1:0] lb_pass;
  input [PI_NUM-1:0] lb_fail_mono;
  input [PI_NUM-1:0] lb_fail_gap;
  input [PI_NUM-1:0] lb_fail_span;
  output [PI_NUM-1:0] tw_mask;  // tables written by this attempt
  output tv_clear;
  output [PI_NUM-1:0] tv_set;
  output [PI_NUM-1:0] fail_mono;
  output [PI_NUM-1:0] fail_gap;
  output [PI_NUM-1:0] fail_span;
  // OWN MOVES AND STEPPER STATUS
  output [PI_NUM-1:0] bs_mv_valid;
  output [PI_NUM*MV_KIND_W-1:0] bs_mv_kind;
  output [PI_NUM*CODE_W-1:0] bs_mv_target;
  input [PI_NUM-1:0] sup_mv_ready;
  input [PI_NUM-1:0] mv_done;  // pulse
  input [PI_NUM-1:0] st_settled;
  output [PI_NUM-1:0] bs_save;  // pulse, save_work and save_good
  // ENGINES
  output wl_start;  // pulse
  output [LANE_NUM-1:0] wl_lanes;
  output wl_wide;
  output wl_abort;  // pulse
  input wl_done;  // pulse
  input [LANE_NUM-1:0] wl_ok;
  output bs_eye_start;  // pulse
  output bs_eye_mode_wr;
  output [LANE_NUM-1:0] bs_eye_lanes;
  output bs_eye_wide;
  output bs_eye_abort;  // pulse
  input eye_done;  // pulse
  input [LANE_NUM-1:0] rd_ok;
  input [LANE_NUM-1:0] wr_ok;
  input tp_idle;
  input tp_mpr_open;
  input tp_wl_open;
  output tp_close;  // level, the port sends the exits of open modes
  // WATCHDOGS
  output [WDOG_WIN-1:0] bs_wd_run;  // watchdogs 0 to 3
  input [WDOG_STEP-1:0] wd_expire;  // pulses
  input [PI_NUM-1:0] wd_step_expire;  // pulses

  // SEQUENCE WITHIN A BOOT STATE
  localparam SEQ_W = 3;
  localparam SEQ_HAND = 3'd0;  // hand the steppers over and start the unit
  localparam SEQ_RUN = 3'd1;  // wait for the unit
  localparam SEQ_SETTLE = 3'd2;  // wait for settled steppers, then save the codes
  localparam SEQ_FALL = 3'd3;  // walks to the last-good codes

  localparam [PI_NUM-1:0] ALL_PIS = {PI_NUM{1'b1}};
  localparam [LANE_NUM-1:0] ALL_LANES = {LANE_NUM{1'b1}};

  // REGISTERS
  reg [STATUS_STATE_W-1:0] state_q;
  reg [SEQ_W-1:0] seq_q;
  reg [OWN_W-1:0] owner_q;
  reg [TP_SEL_W-1:0] tp_sel_q;
  reg eye_mode_wr_q;
  reg init_done_q;
  reg mission_q;
  reg tone_ok_q;
  reg [RETRY_W-1:0] attempt_q;
  reg [RETRY_W-1:0] shown_q;  // ATTEMPT field, held between steps
  reg aborting_q;  // the engine run was aborted and has not ended yet
  reg [LANE_NUM-1:0] lanes_q;  // lanes of the run in progress
  reg [LANE_NUM-1:0] fail_lanes_q;
  reg [LANE_NUM-1:0] failed_lanes_q;
  reg [PI_NUM-1:0] mask_q;  // interpolators being calibrated
  reg [LOG2_W-1:0] log2_q;
  reg [PI_NUM-1:0] fail_mono_q;
  reg [PI_NUM-1:0] fail_gap_q;
  reg [PI_NUM-1:0] fail_span_q;

  // PULSES
  reg short_start_q;
  reg sweep_start_q;
  reg wl_start_q;
  reg wl_abort_q;
  reg eye_start_q;
  reg eye_abort_q;
  reg tv_clear_q;
  reg [PI_NUM-1:0] tv_set_q;
  reg [PI_NUM-1:0] save_q;
  reg boot_start_q;
  reg ev_boot_done_q;
  reg ev_tone_band_q;
  reg ev_tone_ratio_q;
  reg ev_table_fail_q;
  reg ev_recal_refused_q;
  reg ev_retry_q;
  reg ev_fallback_q;
  reg [PI_NUM-1:0] ev_pi_fallback_q;
  reg [LANE_NUM-1:0] ev_lane_fallback_q;

  // CONDITIONS
  wire all_settled;
  wire quiet;
  wire hand_ok;
  wire settle_ok;
  wire modes_closed;
  wire in_cal;
  wire in_train;
  wire lost_abort;
  wire sweep_go;
  wire move_go;
  wire moves_over;
  wire cal_fin;
  wire lb_fin;
  wire long_fin;
  wire long_pass;
  wire retry_left;
  wire [PI_NUM-1:0] long_fail;
  wire [LOG2_W-1:0] wide_log2;
  wire [STATUS_STATE_W-1:0] next_train;
  wire [PI_NUM-1:0] trained_pis;  // interpolators the training state moves
  wire [LANE_NUM-1:0] run_ok;
  wire fall_go;
  wire abort_req;

  assign all_settled = &st_settled;
  assign hand_ok = all_settled & ~cal_busy & ~cal_abort & (~mission_q | mission_idle);
  assign settle_ok = all_settled & tp_idle;
  assign modes_closed = ~tp_mpr_open & ~tp_wl_open;
  assign in_cal = (state_q == BOOT_TONE) | (state_q == BOOT_CAL) | (state_q == BOOT_FINE);
  assign in_train = (state_q == BOOT_WL) | (state_q == BOOT_RDEYE) | (state_q == BOOT_WREYE);
  assign lost_abort = in_cal & tm_lost;
  assign sweep_go = (state_q == BOOT_CAL) & (seq_q == SEQ_HAND) & hand_ok & quiet & ~tm_lost;
  assign move_go = (state_q == BOOT_START) & (seq_q == SEQ_HAND) & hand_ok;
  assign long_fail = mask_q & ~lb_pass;
  assign retry_left = (attempt_q < cfg_retry_max);
  assign wide_log2 = (cfg_log2 < SAMPLE_LOG2_WIDE) ? cfg_log2 + 1'b1 : SAMPLE_LOG2_WIDE;

  // ABORTS
  // A watchdog of a stepper aborts the engine that owns it. The command
  // port belongs to the engine of the training state.
  wire step_expired;
  wire cal_expire;
  wire tone_expire;
  wire train_expire;

  assign step_expired = |wd_step_expire;
  assign cal_expire = wd_expire[WDOG_CAL] | (step_expired & (owner_q == OWN_CAL));
  assign tone_expire = wd_expire[WDOG_TONE];
  assign train_expire = (state_q == BOOT_WL) ?
      (wd_expire[WDOG_WL] | wd_expire[WDOG_PORT] | (step_expired & (owner_q == OWN_WL))) :
      (wd_expire[WDOG_EYE] | wd_expire[WDOG_PORT] | (step_expired & (owner_q == OWN_EYE)));

  // BOOT SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q            <= BOOT_IDLE;
      seq_q              <= SEQ_HAND;
      owner_q            <= OWN_SUP;
      tp_sel_q           <= TP_SEL_WL;
      eye_mode_wr_q      <= 1'b0;
      init_done_q        <= 1'b0;
      mission_q          <= 1'b0;
      tone_ok_q          <= 1'b0;
      attempt_q          <= {RETRY_W{1'b0}};
      shown_q            <= {RETRY_W{1'b0}};
      aborting_q         <= 1'b0;
      lanes_q            <= ALL_LANES;
      fail_lanes_q       <= {LANE_NUM{1'b0}};
      failed_lanes_q     <= {LANE_NUM{1'b0}};
      mask_q             <= ALL_PIS;
      log2_q             <= SAMPLE_LOG2_RST;
      fail_mono_q        <= {PI_NUM{1'b0}};
      fail_gap_q         <= {PI_NUM{1'b0}};
      fail_span_q        <= {PI_NUM{1'b0}};
      short_start_q      <= 1'b0;
      sweep_start_q      <= 1'b0;
      wl_start_q         <= 1'b0;
      wl_abort_q         <= 1'b0;
      eye_start_q        <= 1'b0;
      eye_abort_q        <= 1'b0;
      tv_clear_q         <= 1'b0;
      tv_set_q           <= {PI_NUM{1'b0}};
      save_q             <= {PI_NUM{1'b0}};
      boot_start_q       <= 1'b0;
      ev_boot_done_q     <= 1'b0;
      ev_tone_band_q     <= 1'b0;
      ev_tone_ratio_q    <= 1'b0;
      ev_table_fail_q    <= 1'b0;
      ev_recal_refused_q <= 1'b0;
      ev_retry_q         <= 1'b0;
      ev_fallback_q      <= 1'b0;
      ev_pi_fallback_q   <= {PI_NUM{1'b0}};
      ev_lane_fallback_q <= {LANE_NUM{1'b0}};
    end else begin
      short_start_q      <= 1'b0;
      sweep_start_q      <= 1'b0;
      wl_start_q         <= 1'b0;
      wl_abort_q         <= 1'b0;
      eye_start_q        <= 1'b0;
      eye_abort_q        <= 1'b0;
      tv_clear_q         <= 1'b0;
      tv_set_q           <= {PI_NUM{1'b0}};
      save_q             <= {PI_NUM{1'b0}};
      boot_start_q       <= 1'b0;
      ev_boot_done_q     <= 1'b0;
      ev_tone_band_q     <= 1'b0;
      ev_tone_ratio_q    <= 1'b0;
      ev_table_fail_q    <= 1'b0;
      ev_recal_refused_q <= 1'b0;
      ev_retry_q         <= 1'b0;
      ev_fallback_q      <= 1'b0;
      ev_pi_fallback_q   <= {PI_NUM{1'b0}};
      ev_lane_fallback_q <= {LANE_NUM{1'b0}};

      if (lost_abort) begin
        state_q <= BOOT_START;
        seq_q   <= SEQ_HAND;
      end else begin
        case (state_q)
          BOOT_IDLE, BOOT_DONE: begin
            if (ctrl_boot && (state_q == BOOT_IDLE)) begin
              state_q        <= BOOT_TONE;
              seq_q          <= SEQ_HAND;
              tone_ok_q      <= 1'b0;
              tv_clear_q     <= 1'b1;
              boot_start_q   <= 1'b1;
              attempt_q      <= {RETRY_W{1'b0}};
              failed_lanes_q <= {LANE_NUM{1'b0}};
            end else if (ctrl_boot && tm_lost) begin
              ev_recal_refused_q <= 1'b1;
            end else if (ctrl_boot) begin
              state_q   <= BOOT_RECHECK;
              seq_q     <= SEQ_HAND;
              tone_ok_q <= 1'b0;
              attempt_q <= {RETRY_W{1'b0}};
            end
          end

          // A lost tone refuses a recalibration also while it waits to
          // request its window, which can wait on a late check.
          BOOT_TONE, BOOT_RECHECK: begin
            if ((state_q == BOOT_RECHECK) && tm_lost) begin
              ev_recal_refused_q <= 1'b1;
              state_q            <= BOOT_DONE;
            end else if (seq_q == SEQ_HAND) begin
              if ((state_q == BOOT_RECHECK) ? (~cal_busy & ~cal_abort & quiet) : (hand_ok & quiet)) begin
                if (state_q == BOOT_TONE) begin
                  owner_q <= OWN_CAL;
                end
                short_start_q <= 1'b1;
                shown_q       <= attempt_q;
                seq_q         <= SEQ_RUN;
              end
            end else if (tone_expire) begin
              seq_q <= SEQ_HAND;
              if (retry_left) begin
                attempt_q  <= attempt_q + 1'b1;
                shown_q    <= attempt_q + 1'b1;
                ev_retry_q <= 1'b1;
              end else if (state_q == BOOT_RECHECK) begin
                ev_recal_refused_q <= 1'b1;
                state_q            <= BOOT_DONE;
              end else begin
                ev_fallback_q    <= 1'b1;
                ev_pi_fallback_q <= ALL_PIS;
                state_q          <= BOOT_START;
              end
            end else if (tm_short_done) begin
              tone_ok_q       <= tm_band_ok & tm_ratio_ok;
              ev_tone_band_q  <= ~tm_band_ok;
              ev_tone_ratio_q <= ~tm_ratio_ok;
              seq_q           <= SEQ_HAND;
              attempt_q       <= {RETRY_W{1'b0}};
              mask_q          <= ALL_PIS;
              if (tm_band_ok && tm_ratio_ok) begin
                state_q <= BOOT_CAL;
                if (state_q == BOOT_RECHECK) begin
                  init_done_q    <= 1'b0;
                  tv_clear_q     <= 1'b1;
                  boot_start_q   <= 1'b1;
                  failed_lanes_q <= {LANE_NUM{1'b0}};
                end
              end else if (state_q == BOOT_RECHECK) begin
                ev_recal_refused_q <= 1'b1;
                state_q            <= BOOT_DONE;
              end else begin
                state_q <= BOOT_START;
              end
            end
          end

          BOOT_CAL: begin
            if (seq_q == SEQ_HAND) begin
              if (sweep_go) begin
                mission_q     <= 1'b0;
                owner_q       <= OWN_CAL;
                sweep_start_q <= 1'b1;
                shown_q       <= attempt_q;
                log2_q        <= (attempt_q == {RETRY_W{1'b0}}) ? cfg_log2 : wide_log2;
                seq_q         <= SEQ_RUN;
              end
            end else if (cal_expire) begin
              seq_q <= SEQ_HAND;
              if (retry_left) begin
                attempt_q  <= attempt_q + 1'b1;
                shown_q    <= attempt_q + 1'b1;
                ev_retry_q <= 1'b1;
              end else begin
                ev_fallback_q    <= 1'b1;
                ev_pi_fallback_q <= mask_q;
                state_q          <= BOOT_START;
              end
            end else if (cal_fin && lb_fin && long_fin) begin
              state_q <= BOOT_FINE;
            end
          end

          // A long verdict that comes in the last cycle of CAL is latched
          // with the exit, so FINE always finds it in long_pass.
          BOOT_FINE: begin
            tone_ok_q       <= long_pass;
            ev_tone_ratio_q <= ~long_pass;
            ev_table_fail_q <= |long_fail;
            tv_set_q        <= long_pass ? (mask_q & lb_pass) : {PI_NUM{1'b0}};
            fail_mono_q     <= (fail_mono_q & ~mask_q) | (lb_fail_mono & mask_q);
            fail_gap_q      <= (fail_gap_q & ~mask_q) | (lb_fail_gap & mask_q);
            fail_span_q     <= (fail_span_q & ~mask_q) | (lb_fail_span & mask_q);
            seq_q           <= SEQ_HAND;
            if (long_pass && (long_fail != {PI_NUM{1'b0}}) && retry_left) begin
              attempt_q  <= attempt_q + 1'b1;
              shown_q    <= attempt_q + 1'b1;
              ev_retry_q <= 1'b1;
              mask_q     <= long_fail;
              state_q    <= BOOT_CAL;
            end else begin
              ev_fallback_q    <= long_pass & (long_fail != {PI_NUM{1'b0}});
              ev_pi_fallback_q <= long_pass ? long_fail : {PI_NUM{1'b0}};
              state_q          <= BOOT_START;
            end
          end

          BOOT_START: begin
            if (seq_q == SEQ_HAND) begin
              // A recalibration that lost its tone before the sweep comes
              // here still in mission, and takes the steppers back now.
              if (move_go) begin
                mission_q <= 1'b0;
                owner_q   <= OWN_SUP;
                attempt_q <= {RETRY_W{1'b0}};
                shown_q   <= {RETRY_W{1'b0}};
                seq_q     <= SEQ_RUN;
              end
            end else if (seq_q == SEQ_RUN) begin
              if (moves_over) begin
                seq_q <= SEQ_SETTLE;
              end
            end else if (all_settled) begin
              save_q  <= ALL_PIS;
              lanes_q <= ALL_LANES;
              state_q <= next_train;
              seq_q   <= (next_train == BOOT_FINISH) ? SEQ_SETTLE : SEQ_HAND;
            end
          end

          BOOT_WL, BOOT_RDEYE, BOOT_WREYE: begin
            case (seq_q)
              SEQ_HAND: begin
                if (hand_ok) begin
                  owner_q       <= (state_q == BOOT_WL) ? OWN_WL : OWN_EYE;
                  tp_sel_q      <= (state_q == BOOT_WL) ? TP_SEL_WL : TP_SEL_EYE;
                  eye_mode_wr_q <= (state_q == BOOT_WREYE);
                  wl_start_q    <= (state_q == BOOT_WL);
                  eye_start_q   <= (state_q != BOOT_WL);
                  shown_q       <= attempt_q;
                  aborting_q    <= 1'b0;
                  seq_q         <= SEQ_RUN;
                end
              end

              SEQ_RUN: begin
                if (wl_done || eye_done) begin
                  fail_lanes_q <= aborting_q ? lanes_q : (lanes_q & ~run_ok);
                  seq_q        <= SEQ_SETTLE;
                end else if (train_expire && !aborting_q) begin
                  aborting_q  <= 1'b1;
                  wl_abort_q  <= (state_q == BOOT_WL);
                  eye_abort_q <= (state_q != BOOT_WL);
                end
              end

              SEQ_SETTLE: begin
                if (settle_ok) begin
                  save_q <= trained_pis & lane_pis(lanes_q & ~fail_lanes_q);
                  if (fail_lanes_q == {LANE_NUM{1'b0}}) begin
                    attempt_q <= {RETRY_W{1'b0}};
                    lanes_q   <= ALL_LANES;
                    state_q   <= next_train;
                    seq_q     <= (next_train == BOOT_FINISH) ? SEQ_SETTLE : SEQ_HAND;
                  end else if (retry_left) begin
                    attempt_q  <= attempt_q + 1'b1;
                    shown_q    <= attempt_q + 1'b1;
                    ev_retry_q <= 1'b1;
                    lanes_q    <= fail_lanes_q;
                    seq_q      <= SEQ_HAND;
                  end else begin
                    owner_q <= OWN_SUP;
                    seq_q   <= SEQ_FALL;
                  end
                end
              end

              default: begin
                if (moves_over && (bs_mv_valid == {PI_NUM{1'b0}})) begin
                  ev_fallback_q      <= 1'b1;
                  ev_pi_fallback_q   <= trained_pis & lane_pis(fail_lanes_q);
                  ev_lane_fallback_q <= fail_lanes_q;
                  failed_lanes_q     <= failed_lanes_q | fail_lanes_q;
                  attempt_q          <= {RETRY_W{1'b0}};
                  lanes_q            <= ALL_LANES;
                  state_q            <= next_train;
                  seq_q              <= (next_train == BOOT_FINISH) ? SEQ_SETTLE : SEQ_HAND;
                end
              end
            endcase
          end

          // The port sends an exit for each mode that may be open, and tp_idle
          // stays low while one waits for its grant.
          BOOT_FINISH: begin
            if (settle_ok && modes_closed) begin
              init_done_q    <= 1'b1;
              mission_q      <= 1'b1;
              ev_boot_done_q <= 1'b1;
              state_q        <= BOOT_DONE;
            end
          end

          default: begin
            state_q <= BOOT_IDLE;
            seq_q   <= SEQ_HAND;
          end
        endcase
      end

    end
  end

  // CALIBRATION WATCH
  assign abort_req = lost_abort |
      ((state_q == BOOT_CAL) & (seq_q == SEQ_RUN) & cal_expire) |
      (((state_q == BOOT_TONE) | (state_q == BOOT_RECHECK)) & (seq_q == SEQ_RUN) &
       (tone_expire | ((state_q == BOOT_RECHECK) & tm_lost)));

  pmr_boot_cal u_boot_cal (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort_req    (abort_req),
      .sweep_go     (sweep_go),
      .lost_abort   (lost_abort),
      .cal_busy     (cal_busy),
      .cal_done     (cal_done),
      .lb_done      (lb_done),
      .tm_long_done (tm_long_done),
      .tm_ratio_ok  (tm_ratio_ok),
      .tm_lost      (tm_lost),
      .tm_short_idle(tm_short_idle),
      .tm_tick      (tm_tick),
      .cal_abort    (cal_abort),
      .quiet        (quiet),
      .cal_fin      (cal_fin),
      .lb_fin       (lb_fin),
      .long_fin     (long_fin),
      .long_pass    (long_pass),
      .ev_tone_lost (ev_tone_lost)
  );

  // TRAINING STATES AND OWN MOVES
  assign fall_go = in_train & (seq_q == SEQ_SETTLE) & settle_ok &
      (fail_lanes_q != {LANE_NUM{1'b0}}) & ~retry_left;

  pmr_boot_train u_boot_train (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl_boot     (ctrl_boot),
      .ctrl_wl_en    (ctrl_wl_en),
      .ctrl_rdeye_en (ctrl_rdeye_en),
      .ctrl_wreye_en (ctrl_wreye_en),
      .cfg_start_code(cfg_start_code),
      .tm_lost       (tm_lost),
      .boot_state    (state_q),
      .next_train    (next_train),
      .trained_pis   (trained_pis),
      .run_ok        (run_ok),
      .wl_ok         (wl_ok),
      .rd_ok         (rd_ok),
      .wr_ok         (wr_ok),
      .move_go       (move_go),
      .fall_go       (fall_go),
      .fail_lanes    (fail_lanes_q),
      .mv_valid      (bs_mv_valid),
      .mv_kind       (bs_mv_kind),
      .mv_target     (bs_mv_target),
      .moves_over    (moves_over),
      .sup_mv_ready  (sup_mv_ready),
      .mv_done       (mv_done),
      .st_settled    (st_settled)
  );

  // RECOVERY STATUS
  reg [RECOV_STATE_W-1:0] recov_state;

  always @* begin
    if (in_train && (seq_q == SEQ_FALL)) begin
      recov_state = RECOV_FALLBACK;
    end else if (attempt_q != {RETRY_W{1'b0}} && (state_q != BOOT_DONE)) begin
      recov_state = RECOV_RETRY;
    end else begin
      recov_state = RECOV_IDLE;
    end
  end

  // OUTPUTS
  assign sv_state = state_q;
  assign sv_busy = (state_q != BOOT_IDLE) & (state_q != BOOT_DONE);
  assign sv_tone_ok = tone_ok_q;
  assign ev_boot_done = ev_boot_done_q;
  assign ev_tone_band = ev_tone_band_q;
  assign ev_tone_ratio = ev_tone_ratio_q;
  assign ev_table_fail = ev_table_fail_q;
  assign ev_recal_refused = ev_recal_refused_q;
  assign bs_ev_retry = ev_retry_q;
  assign bs_ev_fallback = ev_fallback_q;
  assign bs_ev_pi_fallback = ev_pi_fallback_q;
  assign bs_ev_lane_fallback = ev_lane_fallback_q;
  assign bs_attempt = shown_q;
  assign bs_recov_state = recov_state;
  assign bs_failed_lanes = failed_lanes_q;
  assign init_done = init_done_q;
  assign bs_mission = mission_q;
  assign bs_boot_start = boot_start_q;
  assign bs_own_sel = {PI_NUM{owner_q}};
  assign bs_tp_sel = tp_sel_q;
  assign cal_start_short = short_start_q;
  assign cal_start_sweep = sweep_start_q;
  assign cal_log2 = log2_q;
  assign lb_start = sweep_start_q;
  assign tw_mask = mask_q;
  assign tv_clear = tv_clear_q;
  assign tv_set = tv_set_q;
  assign fail_mono = fail_mono_q;
  assign fail_gap = fail_gap_q;
  assign fail_span = fail_span_q;
  assign bs_save = save_q;
  assign wl_start = wl_start_q;
  assign wl_lanes = lanes_q;
  assign wl_wide = (attempt_q != {RETRY_W{1'b0}});
  assign wl_abort = wl_abort_q;
  assign bs_eye_start = eye_start_q;
  assign bs_eye_mode_wr = eye_mode_wr_q;
  assign bs_eye_lanes = lanes_q;
  assign bs_eye_wide = (attempt_q != {RETRY_W{1'b0}});
  assign bs_eye_abort = eye_abort_q;
  assign tp_close = (state_q == BOOT_FINISH);
  assign bs_wd_run = {
    in_train & (seq_q == SEQ_RUN) & (state_q != BOOT_WL),
    (state_q == BOOT_WL) & (seq_q == SEQ_RUN),
    ((state_q == BOOT_TONE) | (state_q == BOOT_RECHECK)) & (seq_q == SEQ_RUN),
    (state_q == BOOT_CAL) & (seq_q == SEQ_RUN)
  };

endmodule
