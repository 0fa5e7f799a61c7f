// Pamiers-PHY training and drift-tracking engine for 13 phase interpolators.

module pmr_top (
    clk,
    rst_n,
    por_n,
    tone_clk,
    tone_rst_n,
    pi_code,
    pi_update,
    pd_xor,
    pd_early,
    dq_smp,
    dqs_smp,
    smp_valid,
    trn_req,
    trn_cmd,
    trn_gnt,
    maint_req,
    maint_ack,
    init_done,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq
);

  `include "pmr_defs.vh"
  `include "pmr_cal_defs.vh"
  `include "pmr_table_defs.vh"
  `include "pmr_trn_defs.vh"
  `include "pmr_reg_defs.vh"
  `include "pmr_trk_defs.vh"
  `include "pmr_recov_defs.vh"

  localparam PI_SLOTS = 1 << PI_W;

  input clk;
  input rst_n;
  input por_n;
  input tone_clk;
  input tone_rst_n;
  // INTERPOLATORS
  output [PI_NUM*CODE_W-1:0] pi_code;
  output [PI_NUM-1:0] pi_update;
  input [PI_NUM-1:0] pd_xor;
  input [PI_NUM-1:0] pd_early;
  // LANE SAMPLES
  input [LANE_NUM*BURST_W-1:0] dq_smp;
  input [LANE_NUM*DQS_W-1:0] dqs_smp;
  input [LANE_NUM-1:0] smp_valid;
  // CONTROLLER
  output trn_req;
  output [TRN_CMD_W-1:0] trn_cmd;
  input trn_gnt;
  output maint_req;
  input maint_ack;
  output init_done;
  // APB
  input psel;
  input penable;
  input pwrite;
  input [APB_ADDR_W-1:0] paddr;
  input [31:0] pwdata;
  output [31:0] prdata;
  output pready;
  output pslverr;
  output irq;

  // RESETS
  wire rst_ctl_n;
  wire rst_por_n;
  wire rst_tone_n;
  wire ctl_arst_n = rst_n & por_n;
  wire tone_arst_n = tone_rst_n & por_n;

  pmr_reset_sync u_rst_ctl (
      .clk       (clk),
      .arst_n    (ctl_arst_n),
      .rst_n_sync(rst_ctl_n)
  );

  pmr_reset_sync u_rst_por (
      .clk       (clk),
      .arst_n    (por_n),
      .rst_n_sync(rst_por_n)
  );

  pmr_reset_sync u_rst_tone (
      .clk       (tone_clk),
      .arst_n    (tone_arst_n),
      .rst_n_sync(rst_tone_n)
  );

  // REGISTER FIELDS
  wire ctrl_boot;
  wire ctrl_wl_en;
  wire ctrl_rdeye_en;
  wire ctrl_wreye_en;
  wire [SETTLE_W-1:0] cfg_settle;
  wire [LOG2_W-1:0] cfg_log2;
  wire [MONO_TOL_W-1:0] cfg_mono_tol;
  wire [FREQ_SHORT_W-1:0] cfg_band_min;
  wire [FREQ_SHORT_W-1:0] cfg_band_max;
  wire [QMAX_W-1:0] cfg_qmax;
  wire [QMAX_W-1:0] cfg_qmax_short;
  wire [LIMIT_W-1:0] cfg_limit;
  wire [LOST_W-1:0] cfg_lost_limit;
  wire [PI_NUM*CODE_W-1:0] cfg_start_code;
  wire [3:0] cfg_wl_votes;
  wire [3:0] cfg_wl_confirm;
  wire [3:0] cfg_reads;
  wire [LAT_W-1:0] cfg_lat_min;
  wire [LAT_W-1:0] cfg_lat_max;
  wire [LAT_W-1:0] cfg_wr_lat;
  wire [CODE_W-1:0] cfg_sweep_first;
  wire [7:0] cfg_sweep_count;

  // BOOT SEQUENCER
  wire [STATUS_STATE_W-1:0] sv_state;
  wire sv_busy;
  wire sv_tone_ok;
  wire ev_boot_done;
  wire ev_tone_band;
  wire ev_tone_ratio;
  wire ev_tone_lost;
  wire ev_table_fail;
  wire bs_ev_retry;
  wire bs_ev_fallback;
  wire [PI_NUM-1:0] bs_ev_pi_fallback;
  wire [LANE_NUM-1:0] bs_ev_lane_fallback;
  wire [RETRY_W-1:0] bs_attempt;
  wire [RECOV_STATE_W-1:0] bs_recov_state;
  wire [LANE_NUM-1:0] bs_failed_lanes;
  wire bs_mission;
  wire bs_boot_start;
  wire mission_idle;
  wire [PI_NUM*OWN_W-1:0] bs_own_sel;
  wire [TP_SEL_W-1:0] bs_tp_sel;
  wire [PI_NUM-1:0] bs_mv_valid;
  wire [PI_NUM*MV_KIND_W-1:0] bs_mv_kind;
  wire [PI_NUM*CODE_W-1:0] bs_mv_target;
  wire [PI_NUM-1:0] bs_save;
  wire bs_eye_start;
  wire bs_eye_mode_wr;
  wire [LANE_NUM-1:0] bs_eye_lanes;
  wire bs_eye_wide;
  wire bs_eye_abort;
  wire [WDOG_WIN-1:0] bs_wd_run;
  wire [LOG2_W-1:0] cal_log2;
  wire [PI_NUM-1:0] tw_mask;
  wire [PI_NUM-1:0] fail_mono;
  wire [PI_NUM-1:0] fail_gap;
  wire [PI_NUM-1:0] fail_span;

  // ERROR SUPERVISOR
  wire [PI_NUM*OWN_W-1:0] own_sel;
  wire [TP_SEL_W-1:0] tp_sel;
  wire [PI_NUM-1:0] sup_save;
  wire ev_retry;
  wire ev_fallback;
  wire [PI_NUM-1:0] ev_pi_fallback;
  wire [LANE_NUM-1:0] ev_lane_fallback;
  wire ev_lane_fault;
  wire ev_retrain_ok;
  wire [LANE_NUM-1:0] lane_tracked;
  wire [LANE_NUM-1:0] lane_faulty;
  wire [LANE_NUM-1:0] lane_retraining;
  wire [LANE_NUM-1:0] lane_center_fail;
  wire [RECOV_STATE_W-1:0] recov_state;
  wire [LANE_W-1:0] recov_lane;
  wire [RETRY_W-1:0] recov_attempt;
  wire [DETECT_W-1:0] recov_detect;
  wire win_slot_req;
  wire win_slot_done;
  wire ev_recal_refused;
  wire [LANE_NUM-1:0] rc_track_lanes;
  wire [LANE_NUM-1:0] rc_wide_lanes;
  wire rc_trk_abort;

  // ENGINE CONTROL
  wire wl_start;
  wire [LANE_NUM-1:0] wl_lanes;
  wire wl_wide;
  wire wl_abort;
  wire wl_done;
  wire eye_start;
  wire eye_resume;
  wire eye_abort;
  wire eye_mode_wr;
  wire [LANE_NUM-1:0] eye_lanes;
  wire eye_wide;
  wire eye_narrow;
  wire [CODE_W-1:0] eye_sweep_first;
  wire [7:0] eye_sweep_count;
  wire [SLICE_W-1:0] eye_slice;
  wire [SLICE_TIME_W-1:0] eye_slice_cycles;
  wire slot_hold;
  wire eye_pause;
  wire eye_done;
  wire [PI_NUM-1:0] wl_mv_abort;
  wire [PI_NUM-1:0] eye_mv_abort;

  // WATCHDOGS
  wire [WDOG_PORT-1:0] wd_run;
  wire [WDOG_STEP-1:0] wd_expire;
  wire [PI_NUM-1:0] wd_step_expire;
  wire [WDOG_NUM-1:0] ev_wdog;

  // CALIBRATION
  wire cal_start_short;
  wire cal_start_sweep;
  wire cal_abort;
  wire cal_busy;
  wire cal_done;
  wire cc_req;
  wire [CC_CMD_W-1:0] cc_cmd;
  wire [LOG2_W-1:0] cc_log2;
  wire cc_ack;
  wire [PI_NUM*COUNT_W-1:0] cc_xor_cnt;
  wire [PI_NUM*COUNT_W-1:0] cc_early_cnt;
  wire cc_gate_short;
  wire cc_gate_long;
  wire cc_activity;
  wire cal_res_valid;
  wire cal_res_ready;
  wire [PI_W-1:0] cal_res_pi;
  wire [CODE_W-1:0] cal_res_code;
  wire [COUNT_W-1:0] cal_res_xor;
  wire [COUNT_W-1:0] cal_res_early;
  wire cal_res_last;

  // TONE MONITOR
  wire tm_short_done;
  wire tm_long_done;
  wire tm_band_ok;
  wire tm_ratio_ok;
  wire tm_lost;
  wire tm_short_idle;
  wire tm_tick;
  wire [FREQ_SHORT_W-1:0] tm_short_count;
  wire [FREQ_LONG_W-1:0] tm_long_count;

  // BUILDER AND TABLE
  wire lb_start;
  wire lb_done;
  wire [PI_NUM-1:0] lb_pass;
  wire [PI_NUM-1:0] lb_fail_mono;
  wire [PI_NUM-1:0] lb_fail_gap;
  wire [PI_NUM-1:0] lb_fail_span;
  wire tw_valid;
  wire tw_ready;
  wire [PI_SLOTS-1:0] tw_mask_all;
  wire tw_write;
  wire table_tw_valid;
  wire lb_tw_ready;
  wire [PI_W-1:0] tw_pi;
  wire [CODE_W-1:0] tw_index;
  wire [CODE_W-1:0] tw_code;
  wire [RES_W-1:0] tw_residue;
  wire tv_clear;
  wire [PI_NUM-1:0] tv_set;
  wire [PI_NUM-1:0] tv_valid;
  wire [LK_NUM-1:0] lk_req;
  wire [LK_NUM*CODE_W-1:0] lk_index;
  wire [LK_NUM*PI_W-1:0] lk_pi;
  wire [LK_NUM-1:0] lk_ack;
  wire [CODE_W-1:0] lk_code;
  wire [RES_W-1:0] lk_residue;
  wire lk_perr;
  wire dbg_req;
  wire [PI_W-1:0] dbg_pi;
  wire [CODE_W-1:0] dbg_index;
  wire dbg_ack;
  wire [ENTRY_W-1:0] dbg_entry;
  wire dbg_perr;

  // MOVE PORTS
  wire [PI_NUM-1:0] sup_mv_valid;
  wire [PI_NUM*MV_KIND_W-1:0] sup_mv_kind;
  wire [PI_NUM*CODE_W-1:0] sup_mv_target;
  wire [PI_NUM-1:0] sup_mv_ready;
  wire [PI_NUM-1:0] cal_mv_valid;
  wire [PI_NUM*MV_KIND_W-1:0] cal_mv_kind;
  wire [PI_NUM*CODE_W-1:0] cal_mv_target;
  wire [PI_NUM-1:0] cal_mv_ready;
  wire [PI_NUM-1:0] wl_mv_valid;
  wire [PI_NUM*MV_KIND_W-1:0] wl_mv_kind;
  wire [PI_NUM*CODE_W-1:0] wl_mv_target;
  wire [PI_NUM-1:0] wl_mv_ready;
  wire [PI_NUM-1:0] eye_mv_valid;
  wire [PI_NUM*MV_KIND_W-1:0] eye_mv_kind;
  wire [PI_NUM*CODE_W-1:0] eye_mv_target;
  wire [PI_NUM-1:0] eye_mv_ready;
  wire [PI_NUM-1:0] mv_valid;
  wire [PI_NUM*MV_KIND_W-1:0] mv_kind;
  wire [PI_NUM*CODE_W-1:0] mv_target;
  wire [PI_NUM-1:0] mv_ready;
  wire [PI_NUM-1:0] mv_abort;
  wire [PI_NUM-1:0] mv_done;
  wire [PI_NUM-1:0] mv_err;
  wire [PI_NUM-1:0] save_work;
  wire [PI_NUM-1:0] save_good;

  // STEPPER STATUS
  wire [PI_NUM-1:0] step_req;
  wire [PI_NUM-1:0] step_dir;
  wire [PI_NUM-1:0] out_pending;
  wire [PI_NUM*CODE_W-1:0] st_raw;
  wire [PI_NUM*CODE_W-1:0] st_index;
  wire [PI_NUM*RES_W-1:0] st_residue;
  wire [PI_NUM-1:0] st_busy;
  wire [PI_NUM-1:0] st_settled;
  wire [PI_NUM*CODE_W-1:0] st_work_index;
  wire [PI_NUM*CODE_W-1:0] st_good_index;

  // TRAINING
  wire tp_cmd_valid;
  wire [TRN_OP_W-1:0] tp_cmd_op;
  wire [TRN_PAT_W-1:0] tp_cmd_pat;
  wire tp_cmd_ready;
  wire tp_abort;
  wire [LANE_NUM-1:0] tp_res_valid;
  wire [LANE_NUM-1:0] tp_res_pass;
  wire [LANE_NUM-1:0] tp_res_fbk;
  wire [LANE_NUM*DQ_W-1:0] tp_res_bits;
  wire tp_idle;
  wire tp_proto;
  wire wl_tp_cmd_valid;
  wire [TRN_OP_W-1:0] wl_tp_cmd_op;
  wire [TRN_PAT_W-1:0] wl_tp_cmd_pat;
  wire wl_tp_abort;
  wire eye_tp_cmd_valid;
  wire [TRN_OP_W-1:0] eye_tp_cmd_op;
  wire [TRN_PAT_W-1:0] eye_tp_cmd_pat;
  wire eye_tp_abort;
  wire [LANE_NUM-1:0] wl_ok;
  wire [LANE_NUM*CODE_W-1:0] wl_edge;
  wire ev_wl_fail;
  wire [LANE_NUM-1:0] rd_ok;
  wire [LANE_NUM*CODE_W-1:0] rd_left;
  wire [LANE_NUM*CODE_W-1:0] rd_right;
  wire [LANE_NUM*CODE_W-1:0] rd_center;
  wire [LANE_NUM-1:0] wr_ok;
  wire [LANE_NUM*CODE_W-1:0] wr_left;
  wire [LANE_NUM*CODE_W-1:0] wr_right;
  wire [LANE_NUM*CODE_W-1:0] wr_center;
  wire ev_eye_fail;
  wire eye_lk_req;
  wire [PI_W-1:0] eye_lk_pi;
  wire [CODE_W-1:0] eye_lk_index;

  // MISSION REGISTER FIELDS
  wire ctrl_retrain;
  wire [LANE_NUM-1:0] ctrl_retrain_lanes;
  wire cfg_track_en;
  wire cfg_recover_en;
  wire [TRK_FIELD_W-1:0] cfg_span;
  wire [TRK_FIELD_W-1:0] cfg_trk_reads;
  wire [TRK_EDGE_NUM-1:0] cfg_edge_set;
  wire [TRK_HYST_W-1:0] cfg_hyst;
  wire [TRK_FIELD_W-1:0] cfg_acc;
  wire [TRK_FIELD_W-1:0] cfg_persist;
  wire [TRK_INTERVAL_W-1:0] cfg_interval;
  wire [RETRY_MAX_W-1:0] cfg_retry_max;
  wire [RETRY_FIELD_W-1:0] cfg_retry_votes;
  wire [RETRY_FIELD_W-1:0] cfg_retry_reads;
  wire [RETRY_FIELD_W-1:0] cfg_retry_span;
  wire [WDOG_NUM*WDOG_W-1:0] cfg_wdog;
  wire [LANE_NUM-1:0] lane_fallback;

  // DRIFT TRACKER
  wire [PI_NUM-1:0] trk_mv_valid;
  wire [PI_NUM*MV_KIND_W-1:0] trk_mv_kind;
  wire [PI_NUM*CODE_W-1:0] trk_mv_target;
  wire [PI_NUM-1:0] trk_mv_ready;
  wire [PI_NUM-1:0] trk_mv_abort;
  wire [PI_NUM-1:0] trk_save_work;
  wire [PI_NUM-1:0] trk_save_good;
  wire [PI_NUM-1:0] trk_parity_pi;
  wire tp_withdraw;
  wire [LANE_NUM*MATCH_W-1:0] tp_res_match;
  wire [LANE_NUM-1:0] tp_res_expired;
  wire tp_mpr_open;
  wire tp_wl_open;
  wire tp_close;
  wire wl_tp_cmd_ready;
  wire eye_tp_cmd_ready;
  wire trk_tp_cmd_valid;
  wire [TRN_OP_W-1:0] trk_tp_cmd_op;
  wire [TRN_PAT_W-1:0] trk_tp_cmd_pat;
  wire trk_tp_cmd_ready;
  wire trk_tp_abort;
  wire trk_lk_req;
  wire [PI_W-1:0] trk_lk_pi;
  wire [CODE_W-1:0] trk_lk_index;
  wire win_open;
  wire ev_win_drop;
  wire win_slot_go;
  wire [15:0] trk_windows;
  wire [TRK_STATUS_LEN_W-1:0] trk_win_len_max;
  wire [LANE_NUM*TRK_EDGE_NUM*EDGE_REG_W-1:0] trk_edge;
  wire trk_center_valid;
  wire [LANE_NUM-1:0] trk_center_pass;
  wire trk_fail;
  wire [LANE_NUM-1:0] trk_fail_lanes;

  // COMMAND PORT OWNERSHIP
  assign tp_cmd_valid = (tp_sel == TP_SEL_TRK) ? trk_tp_cmd_valid :
      (tp_sel == TP_SEL_EYE) ? eye_tp_cmd_valid : wl_tp_cmd_valid;
  assign tp_cmd_op = (tp_sel == TP_SEL_TRK) ? trk_tp_cmd_op :
      (tp_sel == TP_SEL_EYE) ? eye_tp_cmd_op : wl_tp_cmd_op;
  assign tp_cmd_pat = (tp_sel == TP_SEL_TRK) ? trk_tp_cmd_pat :
      (tp_sel == TP_SEL_EYE) ? eye_tp_cmd_pat : wl_tp_cmd_pat;
  assign tp_abort = (tp_sel == TP_SEL_TRK) ? trk_tp_abort :
      (tp_sel == TP_SEL_EYE) ? eye_tp_abort : wl_tp_abort;
  assign wl_tp_cmd_ready = tp_cmd_ready & (tp_sel == TP_SEL_WL);
  assign eye_tp_cmd_ready = tp_cmd_ready & (tp_sel == TP_SEL_EYE);
  assign trk_tp_cmd_ready = tp_cmd_ready & (tp_sel == TP_SEL_TRK);

  // SAVES
  // The supervisor saves working and last-good codes together, the tracker
  // each on its own.
  assign save_work = sup_save | trk_save_work;
  assign save_good = sup_save | trk_save_good;

  assign lk_req[LK_TRACK] = trk_lk_req;
  assign lk_index[LK_TRACK*CODE_W+:CODE_W] = trk_lk_index;
  assign lk_pi[LK_TRACK*PI_W+:PI_W] = trk_lk_pi;

  pmr_drift_tracker u_drift_tracker (
      .clk             (clk),
      .rst_n           (rst_ctl_n),
      .cfg_track_en    (cfg_track_en),
      .cfg_span        (cfg_span),
      .cfg_trk_reads   (cfg_trk_reads),
      .cfg_edge_set    (cfg_edge_set),
      .cfg_hyst        (cfg_hyst),
      .cfg_acc         (cfg_acc),
      .cfg_persist     (cfg_persist),
      .cfg_interval    (cfg_interval),
      .cfg_retry_span  (cfg_retry_span),
      .init_done       (init_done),
      .maint_req       (maint_req),
      .maint_ack       (maint_ack),
      .win_open        (win_open),
      .win_drop        (ev_win_drop),
      .rc_track_lanes  (rc_track_lanes),
      .rc_wide_lanes   (rc_wide_lanes),
      .rc_trk_abort    (rc_trk_abort),
      .win_slot_req    (win_slot_req),
      .win_slot_go     (win_slot_go),
      .win_slot_done   (win_slot_done),
      .own_sel         (own_sel),
      .rd_ok           (rd_ok),
      .rd_left         (rd_left),
      .rd_right        (rd_right),
      .wr_ok           (wr_ok),
      .wr_left         (wr_left),
      .wr_right        (wr_right),
      .st_work_index   (st_work_index),
      .st_settled      (st_settled),
      .out_pending     (out_pending),
      .trk_mv_valid    (trk_mv_valid),
      .trk_mv_kind     (trk_mv_kind),
      .trk_mv_target   (trk_mv_target),
      .trk_mv_ready    (trk_mv_ready),
      .mv_done         (mv_done),
      .mv_err          (mv_err),
      .trk_mv_abort    (trk_mv_abort),
      .save_work       (trk_save_work),
      .save_good       (trk_save_good),
      .lk_req          (trk_lk_req),
      .lk_pi           (trk_lk_pi),
      .lk_index        (trk_lk_index),
      .lk_ack          (lk_ack[LK_TRACK]),
      .lk_code         (lk_code),
      .lk_residue      (lk_residue),
      .lk_perr         (lk_perr),
      .tp_cmd_valid    (trk_tp_cmd_valid),
      .tp_cmd_op       (trk_tp_cmd_op),
      .tp_cmd_pat      (trk_tp_cmd_pat),
      .tp_cmd_ready    (trk_tp_cmd_ready),
      .tp_abort        (trk_tp_abort),
      .tp_withdraw     (tp_withdraw),
      .tp_res_valid    (tp_res_valid),
      .tp_res_pass     (tp_res_pass),
      .tp_res_match    (tp_res_match),
      .tp_res_expired  (tp_res_expired),
      .tp_idle         (tp_idle),
      .tp_mpr_open     (tp_mpr_open),
      .tp_wl_open      (tp_wl_open),
      .trk_windows     (trk_windows),
      .trk_win_len_max (trk_win_len_max),
      .trk_edge        (trk_edge),
      .trk_center_valid(trk_center_valid),
      .trk_center_pass (trk_center_pass),
      .trk_fail        (trk_fail),
      .trk_fail_lanes  (trk_fail_lanes),
      .trk_parity_pi   (trk_parity_pi)
  );

  // TONE DOMAIN
  pmr_cal_counter u_cal_counter (
      .tone_clk     (tone_clk),
      .tone_rst_n   (rst_tone_n),
      .pd_xor       (pd_xor),
      .pd_early     (pd_early),
      .cc_req       (cc_req),
      .cc_cmd       (cc_cmd),
      .cc_log2      (cc_log2),
      .cc_ack       (cc_ack),
      .cc_xor_cnt   (cc_xor_cnt),
      .cc_early_cnt (cc_early_cnt),
      .cc_gate_short(cc_gate_short),
      .cc_gate_long (cc_gate_long),
      .cc_activity  (cc_activity)
  );

  // CALIBRATION CONTROL
  pmr_cal_ctrl u_cal_ctrl (
      .clk            (clk),
      .rst_n          (rst_ctl_n),
      .cal_start_short(cal_start_short),
      .cal_start_sweep(cal_start_sweep),
      .cal_abort      (cal_abort),
      .cal_busy       (cal_busy),
      .cal_done       (cal_done),
      .cfg_log2       (cal_log2),
      .cc_req         (cc_req),
      .cc_cmd         (cc_cmd),
      .cc_log2        (cc_log2),
      .cc_ack         (cc_ack),
      .cc_xor_cnt     (cc_xor_cnt),
      .cc_early_cnt   (cc_early_cnt),
      .cal_mv_valid   (cal_mv_valid),
      .cal_mv_kind    (cal_mv_kind),
      .cal_mv_target  (cal_mv_target),
      .cal_mv_ready   (cal_mv_ready),
      .st_settled     (st_settled),
      .res_valid      (cal_res_valid),
      .res_ready      (cal_res_ready),
      .res_pi         (cal_res_pi),
      .res_code       (cal_res_code),
      .res_xor        (cal_res_xor),
      .res_early      (cal_res_early),
      .res_last       (cal_res_last)
  );

  pmr_tone_mon u_tone_mon (
      .clk            (clk),
      .rst_n          (rst_ctl_n),
      .cc_gate_short  (cc_gate_short),
      .cc_gate_long   (cc_gate_long),
      .cc_activity    (cc_activity),
      .tone_rst_n_sync(rst_tone_n),
      .cfg_log2       (cal_log2),
      .cfg_band_min   (cfg_band_min),
      .cfg_band_max   (cfg_band_max),
      .cfg_qmax       (cfg_qmax),
      .cfg_qmax_short (cfg_qmax_short),
      .cfg_limit      (cfg_limit),
      .cfg_lost_limit (cfg_lost_limit),
      .tm_short_done  (tm_short_done),
      .tm_long_done   (tm_long_done),
      .tm_band_ok     (tm_band_ok),
      .tm_ratio_ok    (tm_ratio_ok),
      .tm_lost        (tm_lost),
      .tm_short_idle  (tm_short_idle),
      .tm_tick        (tm_tick),
      .tm_short_count (tm_short_count),
      .tm_long_count  (tm_long_count)
  );

  // TABLE BUILD AND STORE
  pmr_lin_builder u_lin_builder (
      .clk         (clk),
      .rst_n       (rst_ctl_n),
      .lb_start    (lb_start),
      .cfg_mono_tol(cfg_mono_tol),
      .cfg_log2    (cal_log2),
      .res_valid   (cal_res_valid),
      .res_ready   (cal_res_ready),
      .res_pi      (cal_res_pi),
      .res_code    (cal_res_code),
      .res_xor     (cal_res_xor),
      .res_early   (cal_res_early),
      .res_last    (cal_res_last),
      .tw_valid    (tw_valid),
      .tw_ready    (lb_tw_ready),
      .tw_pi       (tw_pi),
      .tw_index    (tw_index),
      .tw_code     (tw_code),
      .tw_residue  (tw_residue),
      .lb_done     (lb_done),
      .lb_pass     (lb_pass),
      .lb_fail_mono(lb_fail_mono),
      .lb_fail_gap (lb_fail_gap),
      .lb_fail_span(lb_fail_span)
  );

  // Only the tables of the interpolators being calibrated are written. The
  // writes of the others are taken and dropped. The mask is padded to every
  // value of tw_pi, so that the select is defined past interpolator 12.
  assign tw_mask_all = {{(PI_SLOTS - PI_NUM) {1'b0}}, tw_mask};
  assign tw_write = tw_mask_all[tw_pi];
  assign table_tw_valid = tw_valid & tw_write;
  assign lb_tw_ready = tw_ready | ~tw_write;

  pmr_table u_table (
      .clk       (clk),
      .rst_n     (rst_ctl_n),
      .tw_valid  (table_tw_valid),
      .tw_ready  (tw_ready),
      .tw_pi     (tw_pi),
      .tw_index  (tw_index),
      .tw_code   (tw_code),
      .tw_residue(tw_residue),
      .tv_clear  (tv_clear),
      .tv_set    (tv_set),
      .tv_valid  (tv_valid),
      .lk_req    (lk_req),
      .lk_index  (lk_index),
      .lk_pi     (lk_pi),
      .lk_ack    (lk_ack),
      .lk_code   (lk_code),
      .lk_residue(lk_residue),
      .lk_perr   (lk_perr),
      .dbg_req   (dbg_req),
      .dbg_pi    (dbg_pi),
      .dbg_index (dbg_index),
      .dbg_ack   (dbg_ack),
      .dbg_entry (dbg_entry),
      .dbg_perr  (dbg_perr)
  );

  // ENGINE LOOKUP PORT
  assign lk_req[LK_ENGINE] = eye_lk_req;
  assign lk_index[LK_ENGINE*CODE_W+:CODE_W] = eye_lk_index;
  assign lk_pi[LK_ENGINE*PI_W+:PI_W] = eye_lk_pi;

  // MOVE PORT OWNERSHIP
  // A stepper watchdog expiry aborts the move whoever owns the stepper.
  pmr_move_mux u_move_mux (
      .own_sel      (own_sel),
      .sup_mv_valid (sup_mv_valid),
      .sup_mv_kind  (sup_mv_kind),
      .sup_mv_target(sup_mv_target),
      .sup_mv_ready (sup_mv_ready),
      .sup_mv_abort (wd_step_expire | {PI_NUM{slot_hold}}),
      .cal_mv_valid (cal_mv_valid),
      .cal_mv_kind  (cal_mv_kind),
      .cal_mv_target(cal_mv_target),
      .cal_mv_ready (cal_mv_ready),
      .cal_mv_abort (wd_step_expire),
      .wl_mv_valid  (wl_mv_valid),
      .wl_mv_kind   (wl_mv_kind),
      .wl_mv_target (wl_mv_target),
      .wl_mv_ready  (wl_mv_ready),
      .wl_mv_abort  (wl_mv_abort | wd_step_expire),
      .eye_mv_valid (eye_mv_valid),
      .eye_mv_kind  (eye_mv_kind),
      .eye_mv_target(eye_mv_target),
      .eye_mv_ready (eye_mv_ready),
      .eye_mv_abort (eye_mv_abort | wd_step_expire),
      .trk_mv_valid (trk_mv_valid),
      .trk_mv_kind  (trk_mv_kind),
      .trk_mv_target(trk_mv_target),
      .trk_mv_ready (trk_mv_ready),
      .trk_mv_abort (trk_mv_abort | wd_step_expire),
      .mv_valid     (mv_valid),
      .mv_kind      (mv_kind),
      .mv_target    (mv_target),
      .mv_ready     (mv_ready),
      .mv_abort     (mv_abort)
  );

  // STEPPERS AND OUTPUT STAGES
  genvar pi;
  generate
    for (pi = 0; pi < PI_NUM; pi = pi + 1) begin : g_pi
      assign lk_pi[pi*PI_W+:PI_W] = pi[PI_W-1:0];

      pmr_stepper u_stepper (
          .clk          (clk),
          .rst_n        (rst_ctl_n),
          .cfg_settle   (cfg_settle),
          .mv_valid     (mv_valid[pi]),
          .mv_kind      (mv_kind[pi*MV_KIND_W+:MV_KIND_W]),
          .mv_target    (mv_target[pi*CODE_W+:CODE_W]),
          .mv_ready     (mv_ready[pi]),
          .mv_done      (mv_done[pi]),
          .mv_err       (mv_err[pi]),
          .mv_abort     (mv_abort[pi]),
          .save_work    (save_work[pi]),
          .save_good    (save_good[pi]),
          .lk_req       (lk_req[pi]),
          .lk_index     (lk_index[pi*CODE_W+:CODE_W]),
          .lk_ack       (lk_ack[pi]),
          .lk_code      (lk_code),
          .lk_residue   (lk_residue),
          .lk_perr      (lk_perr),
          .step_req     (step_req[pi]),
          .step_dir     (step_dir[pi]),
          .out_code     (pi_code[pi*CODE_W+:CODE_W]),
          .out_pending  (out_pending[pi]),
          .st_raw       (st_raw[pi*CODE_W+:CODE_W]),
          .st_index     (st_index[pi*CODE_W+:CODE_W]),
          .st_residue   (st_residue[pi*RES_W+:RES_W]),
          .st_busy      (st_busy[pi]),
          .st_settled   (st_settled[pi]),
          .st_work_index(st_work_index[pi*CODE_W+:CODE_W]),
          .st_good_index(st_good_index[pi*CODE_W+:CODE_W])
      );

      pmr_pi_out u_pi_out (
          .clk        (clk),
          .por_n      (rst_por_n),
          .step_req   (step_req[pi]),
          .step_dir   (step_dir[pi]),
          .init_done  (init_done),
          .maint_req  (maint_req),
          .maint_ack  (maint_ack),
          .pi_code    (pi_code[pi*CODE_W+:CODE_W]),
          .pi_update  (pi_update[pi]),
          .out_pending(out_pending[pi])
      );
    end
  endgenerate

  // COMMAND PORT
  pmr_train_port u_train_port (
      .clk           (clk),
      .rst_n         (rst_ctl_n),
      .cfg_lat_min   (cfg_lat_min),
      .cfg_lat_max   (cfg_lat_max),
      .cfg_wr_lat    (cfg_wr_lat),
      .trn_req       (trn_req),
      .trn_cmd       (trn_cmd),
      .trn_gnt       (trn_gnt),
      .dq_smp        (dq_smp),
      .dqs_smp       (dqs_smp),
      .smp_valid     (smp_valid),
      .tp_cmd_valid  (tp_cmd_valid),
      .tp_cmd_op     (tp_cmd_op),
      .tp_cmd_pat    (tp_cmd_pat),
      .tp_cmd_ready  (tp_cmd_ready),
      .tp_abort      (tp_abort),
      .tp_withdraw   (tp_withdraw),
      .tp_close      (tp_close),
      .tp_res_valid  (tp_res_valid),
      .tp_res_pass   (tp_res_pass),
      .tp_res_fbk    (tp_res_fbk),
      .tp_res_bits   (tp_res_bits),
      .tp_res_match  (tp_res_match),
      .tp_res_expired(tp_res_expired),
      .tp_idle       (tp_idle),
      .tp_mpr_open   (tp_mpr_open),
      .tp_wl_open    (tp_wl_open),
      .tp_proto      (tp_proto)
  );

  // TRAINING ENGINES
  // In mission the eye trainer and the supervisor move a lane only inside
  // its slot, and they must see the grant fall in the same cycle, not after
  // the registered drop pulse.
  assign slot_hold = init_done && !(win_open && maint_ack);

  pmr_wl_engine u_wl_engine (
      .clk            (clk),
      .rst_n          (rst_ctl_n),
      .cfg_votes      (cfg_wl_votes),
      .cfg_confirm    (cfg_wl_confirm),
      .cfg_sweep_first(cfg_sweep_first),
      .cfg_sweep_count(cfg_sweep_count),
      .cfg_retry_votes(cfg_retry_votes),
      .wl_start       (wl_start),
      .wl_lanes       (wl_lanes),
      .wl_wide        (wl_wide),
      .wl_abort       (wl_abort),
      .wl_done        (wl_done),
      .wl_ok          (wl_ok),
      .wl_edge        (wl_edge),
      .ev_wl_fail     (ev_wl_fail),
      .wl_mv_valid    (wl_mv_valid),
      .wl_mv_kind     (wl_mv_kind),
      .wl_mv_target   (wl_mv_target),
      .wl_mv_abort    (wl_mv_abort),
      .wl_mv_ready    (wl_mv_ready),
      .mv_done        (mv_done),
      .mv_err         (mv_err),
      .st_settled     (st_settled),
      .tp_cmd_valid   (wl_tp_cmd_valid),
      .tp_cmd_op      (wl_tp_cmd_op),
      .tp_cmd_pat     (wl_tp_cmd_pat),
      .tp_cmd_ready   (wl_tp_cmd_ready),
      .tp_abort       (wl_tp_abort),
      .tp_res_valid   (tp_res_valid),
      .tp_res_fbk     (tp_res_fbk),
      .tp_idle        (tp_idle)
  );

  pmr_eye_trainer u_eye_trainer (
      .clk             (clk),
      .rst_n           (rst_ctl_n),
      .cfg_reads       (cfg_reads),
      .cfg_sweep_first (cfg_sweep_first),
      .cfg_sweep_count (cfg_sweep_count),
      .cfg_retry_reads (cfg_retry_reads),
      .eye_start       (eye_start),
      .eye_mode_wr     (eye_mode_wr),
      .eye_lanes       (eye_lanes),
      .eye_wide        (eye_wide),
      .eye_narrow      (eye_narrow),
      .eye_sweep_first (eye_sweep_first),
      .eye_sweep_count (eye_sweep_count),
      .eye_slice       (eye_slice),
      .eye_slice_cycles(eye_slice_cycles),
      .eye_hold        (slot_hold),
      .eye_resume      (eye_resume),
      .eye_abort       (eye_abort),
      .eye_pause       (eye_pause),
      .eye_done        (eye_done),
      .rd_ok           (rd_ok),
      .rd_left         (rd_left),
      .rd_right        (rd_right),
      .rd_center       (rd_center),
      .wr_ok           (wr_ok),
      .wr_left         (wr_left),
      .wr_right        (wr_right),
      .wr_center       (wr_center),
      .ev_eye_fail     (ev_eye_fail),
      .eye_mv_valid    (eye_mv_valid),
      .eye_mv_kind     (eye_mv_kind),
      .eye_mv_target   (eye_mv_target),
      .eye_mv_abort    (eye_mv_abort),
      .eye_mv_ready    (eye_mv_ready),
      .mv_done         (mv_done),
      .mv_err          (mv_err),
      .st_settled      (st_settled),
      .lk_req          (eye_lk_req),
      .lk_pi           (eye_lk_pi),
      .lk_index        (eye_lk_index),
      .lk_ack          (lk_ack[LK_ENGINE]),
      .lk_residue      (lk_residue),
      .tp_cmd_valid    (eye_tp_cmd_valid),
      .tp_cmd_op       (eye_tp_cmd_op),
      .tp_cmd_pat      (eye_tp_cmd_pat),
      .tp_cmd_ready    (eye_tp_cmd_ready),
      .tp_abort        (eye_tp_abort),
      .tp_res_valid    (tp_res_valid),
      .tp_res_pass     (tp_res_pass),
      .tp_idle         (tp_idle)
  );

  // BOOT SEQUENCER
  pmr_boot_seq u_boot_seq (
      .clk                (clk),
      .rst_n              (rst_ctl_n),
      .ctrl_boot          (ctrl_boot),
      .ctrl_wl_en         (ctrl_wl_en),
      .ctrl_rdeye_en      (ctrl_rdeye_en),
      .ctrl_wreye_en      (ctrl_wreye_en),
      .cfg_start_code     (cfg_start_code),
      .cfg_log2           (cfg_log2),
      .cfg_retry_max      (cfg_retry_max),
      .sv_state           (sv_state),
      .sv_busy            (sv_busy),
      .sv_tone_ok         (sv_tone_ok),
      .ev_boot_done       (ev_boot_done),
      .ev_tone_band       (ev_tone_band),
      .ev_tone_ratio      (ev_tone_ratio),
      .ev_tone_lost       (ev_tone_lost),
      .ev_table_fail      (ev_table_fail),
      .ev_recal_refused   (ev_recal_refused),
      .bs_ev_retry        (bs_ev_retry),
      .bs_ev_fallback     (bs_ev_fallback),
      .bs_ev_pi_fallback  (bs_ev_pi_fallback),
      .bs_ev_lane_fallback(bs_ev_lane_fallback),
      .bs_attempt         (bs_attempt),
      .bs_recov_state     (bs_recov_state),
      .bs_failed_lanes    (bs_failed_lanes),
      .init_done          (init_done),
      .bs_mission         (bs_mission),
      .bs_boot_start      (bs_boot_start),
      .mission_idle       (mission_idle),
      .bs_own_sel         (bs_own_sel),
      .bs_tp_sel          (bs_tp_sel),
      .cal_start_short    (cal_start_short),
      .cal_start_sweep    (cal_start_sweep),
      .cal_abort          (cal_abort),
      .cal_log2           (cal_log2),
      .cal_busy           (cal_busy),
      .cal_done           (cal_done),
      .tm_short_done      (tm_short_done),
      .tm_long_done       (tm_long_done),
      .tm_band_ok         (tm_band_ok),
      .tm_ratio_ok        (tm_ratio_ok),
      .tm_lost            (tm_lost),
      .tm_short_idle      (tm_short_idle),
      .tm_tick            (tm_tick),
      .lb_start           (lb_start),
      .lb_done            (lb_done),
      .lb_pass            (lb_pass),
      .lb_fail_mono       (lb_fail_mono),
      .lb_fail_gap        (lb_fail_gap),
      .lb_fail_span       (lb_fail_span),
      .tw_mask            (tw_mask),
      .tv_clear           (tv_clear),
      .tv_set             (tv_set),
      .fail_mono          (fail_mono),
      .fail_gap           (fail_gap),
      .fail_span          (fail_span),
      .bs_mv_valid        (bs_mv_valid),
      .bs_mv_kind         (bs_mv_kind),
      .bs_mv_target       (bs_mv_target),
      .sup_mv_ready       (sup_mv_ready),
      .mv_done            (mv_done),
      .st_settled         (st_settled),
      .bs_save            (bs_save),
      .wl_start           (wl_start),
      .wl_lanes           (wl_lanes),
      .wl_wide            (wl_wide),
      .wl_abort           (wl_abort),
      .wl_done            (wl_done),
      .wl_ok              (wl_ok),
      .bs_eye_start       (bs_eye_start),
      .bs_eye_mode_wr     (bs_eye_mode_wr),
      .bs_eye_lanes       (bs_eye_lanes),
      .bs_eye_wide        (bs_eye_wide),
      .bs_eye_abort       (bs_eye_abort),
      .eye_done           (eye_done),
      .rd_ok              (rd_ok),
      .wr_ok              (wr_ok),
      .tp_idle            (tp_idle),
      .tp_mpr_open        (tp_mpr_open),
      .tp_wl_open         (tp_wl_open),
      .tp_close           (tp_close),
      .bs_wd_run          (bs_wd_run),
      .wd_expire          (wd_expire),
      .wd_step_expire     (wd_step_expire)
  );

  // ERROR SUPERVISOR
  pmr_recovery u_recovery (
      .clk                (clk),
      .rst_n              (rst_ctl_n),
      .ctrl_boot          (ctrl_boot),
      .ctrl_retrain       (ctrl_retrain),
      .ctrl_retrain_lanes (ctrl_retrain_lanes),
      .cfg_recover_en     (cfg_recover_en),
      .cfg_retry_max      (cfg_retry_max),
      .lane_fallback      (lane_fallback),
      .sv_state           (sv_state),
      .ev_retry           (ev_retry),
      .ev_fallback        (ev_fallback),
      .ev_pi_fallback     (ev_pi_fallback),
      .ev_lane_fallback   (ev_lane_fallback),
      .ev_lane_fault      (ev_lane_fault),
      .ev_retrain_ok      (ev_retrain_ok),
      .lane_tracked       (lane_tracked),
      .lane_faulty        (lane_faulty),
      .lane_retraining    (lane_retraining),
      .lane_center_fail   (lane_center_fail),
      .recov_state        (recov_state),
      .recov_lane         (recov_lane),
      .recov_attempt      (recov_attempt),
      .recov_detect       (recov_detect),
      .init_done          (init_done),
      .bs_mission         (bs_mission),
      .bs_boot_start      (bs_boot_start),
      .mission_idle       (mission_idle),
      .bs_own_sel         (bs_own_sel),
      .bs_tp_sel          (bs_tp_sel),
      .bs_mv_valid        (bs_mv_valid),
      .bs_mv_kind         (bs_mv_kind),
      .bs_mv_target       (bs_mv_target),
      .bs_save            (bs_save),
      .bs_eye_start       (bs_eye_start),
      .bs_eye_mode_wr     (bs_eye_mode_wr),
      .bs_eye_lanes       (bs_eye_lanes),
      .bs_eye_wide        (bs_eye_wide),
      .bs_eye_abort       (bs_eye_abort),
      .bs_ev_retry        (bs_ev_retry),
      .bs_ev_fallback     (bs_ev_fallback),
      .bs_ev_pi_fallback  (bs_ev_pi_fallback),
      .bs_ev_lane_fallback(bs_ev_lane_fallback),
      .bs_attempt         (bs_attempt),
      .bs_recov_state     (bs_recov_state),
      .bs_failed_lanes    (bs_failed_lanes),
      .bs_wd_run          (bs_wd_run),
      .maint_req          (maint_req),
      .win_open           (win_open),
      .win_drop           (ev_win_drop),
      .slot_hold          (slot_hold),
      .win_slot_req       (win_slot_req),
      .win_slot_go        (win_slot_go),
      .win_slot_done      (win_slot_done),
      .rc_track_lanes     (rc_track_lanes),
      .rc_wide_lanes      (rc_wide_lanes),
      .rc_trk_abort       (rc_trk_abort),
      .trk_center_valid   (trk_center_valid),
      .trk_center_pass    (trk_center_pass),
      .trk_fail           (trk_fail),
      .trk_fail_lanes     (trk_fail_lanes),
      .own_sel            (own_sel),
      .tp_sel             (tp_sel),
      .sup_mv_valid       (sup_mv_valid),
      .sup_mv_kind        (sup_mv_kind),
      .sup_mv_target      (sup_mv_target),
      .sup_mv_ready       (sup_mv_ready),
      .mv_done            (mv_done),
      .st_settled         (st_settled),
      .sup_save           (sup_save),
      .eye_start          (eye_start),
      .eye_resume         (eye_resume),
      .eye_abort          (eye_abort),
      .eye_mode_wr        (eye_mode_wr),
      .eye_lanes          (eye_lanes),
      .eye_wide           (eye_wide),
      .eye_narrow         (eye_narrow),
      .eye_sweep_first    (eye_sweep_first),
      .eye_sweep_count    (eye_sweep_count),
      .eye_slice          (eye_slice),
      .eye_slice_cycles   (eye_slice_cycles),
      .eye_done           (eye_done),
      .eye_pause          (eye_pause),
      .rd_ok              (rd_ok),
      .rd_left            (rd_left),
      .rd_right           (rd_right),
      .wr_ok              (wr_ok),
      .wr_left            (wr_left),
      .wr_right           (wr_right),
      .tp_idle            (tp_idle),
      .wd_run             (wd_run),
      .wd_expire          (wd_expire),
      .wd_step_expire     (wd_step_expire)
  );

  // WATCHDOGS
  pmr_watchdog u_watchdog (
      .clk           (clk),
      .rst_n         (rst_ctl_n),
      .cfg_wdog      (cfg_wdog),
      .wd_run        (wd_run),
      .trn_req       (trn_req),
      .trn_gnt       (trn_gnt),
      .tp_idle       (tp_idle),
      .tp_res_valid  (tp_res_valid),
      .mv_valid      (mv_valid),
      .mv_ready      (mv_ready),
      .st_busy       (st_busy),
      .wd_expire     (wd_expire),
      .wd_step_expire(wd_step_expire),
      .ev_wdog       (ev_wdog)
  );

  // REGISTERS
  pmr_apb_regs u_apb_regs (
      .clk               (clk),
      .rst_n             (rst_ctl_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .ctrl_boot         (ctrl_boot),
      .ctrl_wl_en        (ctrl_wl_en),
      .ctrl_rdeye_en     (ctrl_rdeye_en),
      .ctrl_wreye_en     (ctrl_wreye_en),
      .cfg_settle        (cfg_settle),
      .cfg_log2          (cfg_log2),
      .cfg_mono_tol      (cfg_mono_tol),
      .cfg_band_min      (cfg_band_min),
      .cfg_band_max      (cfg_band_max),
      .cfg_qmax          (cfg_qmax),
      .cfg_qmax_short    (cfg_qmax_short),
      .cfg_limit         (cfg_limit),
      .cfg_lost_limit    (cfg_lost_limit),
      .cfg_start_code    (cfg_start_code),
      .cfg_wl_votes      (cfg_wl_votes),
      .cfg_wl_confirm    (cfg_wl_confirm),
      .cfg_reads         (cfg_reads),
      .cfg_lat_min       (cfg_lat_min),
      .cfg_lat_max       (cfg_lat_max),
      .cfg_wr_lat        (cfg_wr_lat),
      .cfg_sweep_first   (cfg_sweep_first),
      .cfg_sweep_count   (cfg_sweep_count),
      .sv_state          (sv_state),
      .sv_busy           (sv_busy),
      .sv_tone_ok        (sv_tone_ok),
      .init_done         (init_done),
      .tm_lost           (tm_lost),
      .tm_short_count    (tm_short_count),
      .tm_long_count     (tm_long_count),
      .tv_valid          (tv_valid),
      .lb_fail_mono      (fail_mono),
      .lb_fail_gap       (fail_gap),
      .lb_fail_span      (fail_span),
      .st_raw            (st_raw),
      .st_index          (st_index),
      .st_residue        (st_residue),
      .st_busy           (st_busy),
      .st_settled        (st_settled),
      .st_work_index     (st_work_index),
      .st_good_index     (st_good_index),
      .wl_edge           (wl_edge),
      .wl_ok             (wl_ok),
      .rd_left           (rd_left),
      .rd_right          (rd_right),
      .rd_center         (rd_center),
      .rd_ok             (rd_ok),
      .wr_left           (wr_left),
      .wr_right          (wr_right),
      .wr_center         (wr_center),
      .wr_ok             (wr_ok),
      .tp_res_valid      (tp_res_valid),
      .tp_res_bits       (tp_res_bits),
      .ev_boot_done      (ev_boot_done),
      .ev_tone_band      (ev_tone_band),
      .ev_tone_ratio     (ev_tone_ratio),
      .ev_tone_lost      (ev_tone_lost),
      .ev_table_fail     (ev_table_fail),
      .ev_parity         (mv_err | trk_parity_pi),
      .ev_proto          (tp_proto),
      .ev_wl_fail        (ev_wl_fail),
      .ev_eye_fail       (ev_eye_fail),
      .dbg_req           (dbg_req),
      .dbg_pi            (dbg_pi),
      .dbg_index         (dbg_index),
      .dbg_ack           (dbg_ack),
      .dbg_entry         (dbg_entry),
      .dbg_perr          (dbg_perr),
      .ctrl_retrain      (ctrl_retrain),
      .ctrl_retrain_lanes(ctrl_retrain_lanes),
      .cfg_track_en      (cfg_track_en),
      .cfg_recover_en    (cfg_recover_en),
      .cfg_span          (cfg_span),
      .cfg_trk_reads     (cfg_trk_reads),
      .cfg_edge_set      (cfg_edge_set),
      .cfg_hyst          (cfg_hyst),
      .cfg_acc           (cfg_acc),
      .cfg_persist       (cfg_persist),
      .cfg_interval      (cfg_interval),
      .cfg_retry_max     (cfg_retry_max),
      .cfg_retry_votes   (cfg_retry_votes),
      .cfg_retry_reads   (cfg_retry_reads),
      .cfg_retry_span    (cfg_retry_span),
      .cfg_wdog          (cfg_wdog),
      .lane_fallback     (lane_fallback),
      .lane_tracked      (lane_tracked),
      .lane_faulty       (lane_faulty),
      .lane_retraining   (lane_retraining),
      .lane_center_fail  (lane_center_fail),
      .recov_state       (recov_state),
      .recov_lane        (recov_lane),
      .recov_attempt     (recov_attempt),
      .recov_detect      (recov_detect),
      .trk_windows       (trk_windows),
      .trk_win_len_max   (trk_win_len_max),
      .trk_edge          (trk_edge),
      .ev_wdog           (ev_wdog),
      .ev_retry          (ev_retry),
      .ev_fallback       (ev_fallback),
      .ev_lane_fault     (ev_lane_fault),
      .ev_win_drop       (ev_win_drop),
      .ev_retrain_ok     (ev_retrain_ok),
      .ev_recal_refused  (ev_recal_refused),
      .ev_lane_fallback  (ev_lane_fallback),
      .ev_pi_fallback    (ev_pi_fallback)
  );

endmodule
