// Boot sequencer assertions.

module pmr_boot_seq_checker (
    clk,
    rst_n,
    ctrl_boot,
    sv_state,
    sv_busy,
    init_done,
    bs_mission,
    mission_idle,
    bs_own_sel,
    tp_idle,
    tp_mpr_open,
    tp_wl_open,
    st_settled,
    bs_mv_valid,
    sup_mv_ready,
    bs_mv_target,
    bs_save,
    tv_clear,
    tv_set,
    tw_mask,
    tm_lost,
    cal_abort,
    cal_busy,
    cal_start_sweep,
    wl_start,
    wl_lanes,
    bs_eye_start,
    bs_eye_lanes
);

  `include "pmr_defs.vh"
  `include "pmr_reg_defs.vh"

  input clk;
  input rst_n;
  input ctrl_boot;
  input [STATUS_STATE_W-1:0] sv_state;
  input sv_busy;
  input init_done;
  input bs_mission;
  input mission_idle;
  input [PI_NUM*OWN_W-1:0] bs_own_sel;
  input tp_idle;
  input tp_mpr_open;
  input tp_wl_open;
  input [PI_NUM-1:0] st_settled;
  input [PI_NUM-1:0] bs_mv_valid;
  input [PI_NUM-1:0] sup_mv_ready;
  input [PI_NUM*CODE_W-1:0] bs_mv_target;
  input [PI_NUM-1:0] bs_save;
  input tv_clear;
  input [PI_NUM-1:0] tv_set;
  input [PI_NUM-1:0] tw_mask;
  input tm_lost;
  input cal_abort;
  input cal_busy;
  input cal_start_sweep;
  input wl_start;
  input [LANE_NUM-1:0] wl_lanes;
  input bs_eye_start;
  input [LANE_NUM-1:0] bs_eye_lanes;

  // INIT DONE
  a_done_when_settled :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      init_done
  ) |-> $past(
      (&st_settled) && tp_idle
  ));

  a_done_modes_closed :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      init_done
  ) |-> $past(
      !tp_mpr_open && !tp_wl_open
  ));

  a_done_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done |-> (sv_state == BOOT_DONE) || (sv_state == BOOT_RECHECK));

  a_busy_not_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      sv_busy && init_done |-> sv_state == BOOT_RECHECK);

  // OWNERSHIP
  a_owner_change_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      bs_own_sel
  ) |-> $past(
      (&st_settled) && (bs_mv_valid == 0) && !cal_busy
  ));

  a_mission_hand_back :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      bs_mission
  ) |-> $past(
      mission_idle && (&st_settled) && !init_done
  ));

  a_sweep_after_mission :
  assert property (@(posedge clk) disable iff (!rst_n) cal_start_sweep |-> $past(
      !bs_mission || mission_idle
  ));

  // CALIBRATION ABORT
  a_abort_held :
  assert property (@(posedge clk) disable iff (!rst_n) cal_abort && cal_busy |=> cal_abort);

  // BOOT REQUESTS
  a_boot_ignored_busy :
  assert property (@(posedge clk) disable iff (!rst_n) sv_busy && ctrl_boot |=> !tv_clear);

  a_boot_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      sv_state == BOOT_IDLE && ctrl_boot |=> tv_clear && sv_busy && !init_done &&
      sv_state == BOOT_TONE);

  a_recal_check :
  assert property (@(posedge clk) disable iff (!rst_n)
      sv_state == BOOT_DONE && ctrl_boot && !tm_lost |=> !tv_clear && init_done &&
      sv_state == BOOT_RECHECK);

  a_recal_refused_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      sv_state == BOOT_DONE && ctrl_boot && tm_lost |=> sv_state == BOOT_DONE && init_done);

  // MOVE HANDSHAKE
  genvar pi;
  generate
    for (pi = 0; pi < PI_NUM; pi = pi + 1) begin : g_pi
      a_move_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          bs_mv_valid[pi] && !sup_mv_ready[pi] && !bs_mission |=>
          bs_mv_valid[pi] && $stable(
          bs_mv_target[pi*CODE_W+:CODE_W]
      ));
    end
  endgenerate

  // SAVES, VALID FLAGS AND THE REBUILD MASK
  a_save_settled :
  assert property (@(posedge clk) disable iff (!rst_n) bs_save != 0 |-> $past(&st_settled));

  a_valid_in_fine :
  assert property (@(posedge clk) disable iff (!rst_n) tv_set != 0 |-> $past(
      sv_state == BOOT_FINE && !tm_lost
  ));

  // The valid flags leave one cycle after FINE, when a retry may already
  // have narrowed the mask.
  a_valid_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n) (tv_set & ~$past(tw_mask)) == 0);

  a_mask_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sv_state == BOOT_CAL && !cal_start_sweep |=> $stable(
      tw_mask
  ) || sv_state != BOOT_CAL);

  a_mask_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) cal_start_sweep |-> tw_mask != 0);

  // RETRY RUNS
  a_wl_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) wl_start |-> wl_lanes != 0);

  a_eye_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) bs_eye_start |-> bs_eye_lanes != 0);

endmodule

bind pmr_boot_seq pmr_boot_seq_checker u_boot_seq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ctrl_boot(ctrl_boot),
    .sv_state(sv_state),
    .sv_busy(sv_busy),
    .init_done(init_done),
    .bs_mission(bs_mission),
    .mission_idle(mission_idle),
    .bs_own_sel(bs_own_sel),
    .tp_idle(tp_idle),
    .tp_mpr_open(tp_mpr_open),
    .tp_wl_open(tp_wl_open),
    .st_settled(st_settled),
    .bs_mv_valid(bs_mv_valid),
    .sup_mv_ready(sup_mv_ready),
    .bs_mv_target(bs_mv_target),
    .bs_save(bs_save),
    .tv_clear(tv_clear),
    .tv_set(tv_set),
    .tw_mask(tw_mask),
    .tm_lost(tm_lost),
    .cal_abort(cal_abort),
    .cal_busy(cal_busy),
    .cal_start_sweep(cal_start_sweep),
    .wl_start(wl_start),
    .wl_lanes(wl_lanes),
    .bs_eye_start(bs_eye_start),
    .bs_eye_lanes(bs_eye_lanes)
);
