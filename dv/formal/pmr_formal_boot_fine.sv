// Proof harness of the long verdict that FINE acts on.

module pmr_formal_boot_fine (
    clk,
    rst_n,
    ctrl_boot,
    ctrl_wl_en,
    ctrl_rdeye_en,
    ctrl_wreye_en,
    cfg_start_code,
    cfg_log2,
    cfg_retry_max,
    mission_idle,
    cal_busy,
    cal_done,
    tm_short_done,
    tm_long_done,
    tm_band_ok,
    tm_ratio_ok,
    tm_lost,
    tm_short_idle,
    tm_tick,
    lb_done,
    lb_pass,
    lb_fail_mono,
    lb_fail_gap,
    lb_fail_span,
    sup_mv_ready,
    mv_done,
    st_settled,
    wl_done,
    wl_ok,
    eye_done,
    rd_ok,
    wr_ok,
    tp_idle,
    tp_mpr_open,
    tp_wl_open,
    wd_expire,
    wd_step_expire
);

  `include "pmr_defs.vh"
  `include "pmr_cal_defs.vh"
  `include "pmr_reg_defs.vh"
  `include "pmr_recov_defs.vh"

  input clk;
  input rst_n;
  input ctrl_boot;
  input ctrl_wl_en;
  input ctrl_rdeye_en;
  input ctrl_wreye_en;
  input [PI_NUM*CODE_W-1:0] cfg_start_code;
  input [LOG2_W-1:0] cfg_log2;
  input [RETRY_W-1:0] cfg_retry_max;
  input mission_idle;
  input cal_busy;
  input cal_done;
  input tm_short_done;
  input tm_long_done;
  input tm_band_ok;
  input tm_ratio_ok;
  input tm_lost;
  input tm_short_idle;
  input tm_tick;
  input lb_done;
  input [PI_NUM-1:0] lb_pass;
  input [PI_NUM-1:0] lb_fail_mono;
  input [PI_NUM-1:0] lb_fail_gap;
  input [PI_NUM-1:0] lb_fail_span;
  input [PI_NUM-1:0] sup_mv_ready;
  input [PI_NUM-1:0] mv_done;
  input [PI_NUM-1:0] st_settled;
  input wl_done;
  input [LANE_NUM-1:0] wl_ok;
  input eye_done;
  input [LANE_NUM-1:0] rd_ok;
  input [LANE_NUM-1:0] wr_ok;
  input tp_idle;
  input tp_mpr_open;
  input tp_wl_open;
  input [WDOG_STEP-1:0] wd_expire;
  input [PI_NUM-1:0] wd_step_expire;

  wire [STATUS_STATE_W-1:0] sv_state;
  wire sv_busy;
  wire sv_tone_ok;
  wire ev_boot_done;
  wire ev_tone_band;
  wire ev_tone_ratio;
  wire ev_tone_lost;
  wire ev_table_fail;
  wire ev_recal_refused;
  wire bs_ev_retry;
  wire bs_ev_fallback;
  wire [PI_NUM-1:0] bs_ev_pi_fallback;
  wire [LANE_NUM-1:0] bs_ev_lane_fallback;
  wire [RETRY_W-1:0] bs_attempt;
  wire [RECOV_STATE_W-1:0] bs_recov_state;
  wire [LANE_NUM-1:0] bs_failed_lanes;
  wire init_done;
  wire bs_mission;
  wire bs_boot_start;
  wire [PI_NUM*OWN_W-1:0] bs_own_sel;
  wire [TP_SEL_W-1:0] bs_tp_sel;
  wire cal_start_short;
  wire cal_start_sweep;
  wire cal_abort;
  wire [LOG2_W-1:0] cal_log2;
  wire lb_start;
  wire [PI_NUM-1:0] tw_mask;
  wire tv_clear;
  wire [PI_NUM-1:0] tv_set;
  wire [PI_NUM-1:0] fail_mono;
  wire [PI_NUM-1:0] fail_gap;
  wire [PI_NUM-1:0] fail_span;
  wire [PI_NUM-1:0] bs_mv_valid;
  wire [PI_NUM*MV_KIND_W-1:0] bs_mv_kind;
  wire [PI_NUM*CODE_W-1:0] bs_mv_target;
  wire [PI_NUM-1:0] bs_save;
  wire wl_start;
  wire [LANE_NUM-1:0] wl_lanes;
  wire wl_wide;
  wire wl_abort;
  wire bs_eye_start;
  wire bs_eye_mode_wr;
  wire [LANE_NUM-1:0] bs_eye_lanes;
  wire bs_eye_wide;
  wire bs_eye_abort;
  wire tp_close;
  wire [WDOG_WIN-1:0] bs_wd_run;

  pmr_boot_seq u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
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

  // HISTORY
  reg reset_seen_q;
  reg past_valid_q;
  reg fine_q;  // FINE at the last edge
  reg lost_q;
  reg verdict_q;  // long verdict since the sweep started
  reg verdict_ok_q;
  reg fine_ok_q;  // verdict_ok_q as FINE saw it

  initial begin
    reset_seen_q = 1'b0;
    past_valid_q = 1'b0;
  end

  always @(posedge clk) begin
    reset_seen_q <= reset_seen_q || !rst_n;
    past_valid_q <= reset_seen_q && rst_n;
    fine_q <= sv_state == BOOT_FINE;
    lost_q <= tm_lost;
    fine_ok_q <= verdict_ok_q;
  end

  // The sequencer starts the sweep one cycle after it clears its own record,
  // so a verdict in the cycle of cal_start_sweep is already the new one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q    <= 1'b0;
      verdict_ok_q <= 1'b0;
    end else if (cal_start_sweep) begin
      verdict_q    <= tm_long_done;
      verdict_ok_q <= tm_long_done && tm_ratio_ok;
    end else if (tm_long_done) begin
      verdict_q    <= 1'b1;
      verdict_ok_q <= tm_ratio_ok;
    end
  end

  // LONG VERDICT IN FINE
  always @(posedge clk) begin
    if (rst_n && past_valid_q) begin
      if (sv_state == BOOT_FINE) begin
        assert (verdict_q);
      end

      if (fine_q && !lost_q) begin
        assert (sv_tone_ok == fine_ok_q);
      end
    end
  end

endmodule
