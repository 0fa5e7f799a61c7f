// Error supervisor assertions: ownership, slot handshake and lane isolation.

module pmr_recovery_checker (
    clk,
    rst_n,
    init_done,
    bs_mission,
    own_sel,
    tp_sel,
    tp_idle,
    st_settled,
    sup_mv_valid,
    sup_save,
    recov_lane,
    lane_retraining,
    lane_faulty,
    rc_track_lanes,
    win_open,
    win_slot_req,
    win_slot_go,
    win_slot_done,
    win_drop,
    eye_start,
    eye_resume,
    eye_lanes,
    eye_narrow,
    eye_sweep_count,
    eye_done,
    eye_pause,
    ev_retrain_ok,
    ev_lane_fallback
);

  `include "pmr_defs.vh"
  `include "pmr_recov_defs.vh"

  input clk;
  input rst_n;
  input init_done;
  input bs_mission;
  input [PI_NUM*OWN_W-1:0] own_sel;
  input [TP_SEL_W-1:0] tp_sel;
  input tp_idle;
  input [PI_NUM-1:0] st_settled;
  input [PI_NUM-1:0] sup_mv_valid;
  input [PI_NUM-1:0] sup_save;
  input [LANE_W-1:0] recov_lane;
  input [LANE_NUM-1:0] lane_retraining;
  input [LANE_NUM-1:0] lane_faulty;
  input [LANE_NUM-1:0] rc_track_lanes;
  input win_open;
  input win_slot_req;
  input win_slot_go;
  input win_slot_done;
  input win_drop;
  input eye_start;
  input eye_resume;
  input [LANE_NUM-1:0] eye_lanes;
  input eye_narrow;
  input [7:0] eye_sweep_count;
  input eye_done;
  input eye_pause;
  input ev_retrain_ok;
  input [LANE_NUM-1:0] ev_lane_fallback;

  wire [LANE_NUM-1:0] recov_bit;
  wire [PI_NUM-1:0] recov_pis;
  reg slot_open_q;  // a slot was given and not yet handed back or dropped
  reg run_open_q;  // an eye run of the mission is between start and done

  assign recov_bit = {{(LANE_NUM - 1) {1'b0}}, 1'b1} << recov_lane;
  assign recov_pis = lane_pis(recov_bit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_open_q <= 1'b0;
      run_open_q  <= 1'b0;
    end else begin
      if (win_slot_go) begin
        slot_open_q <= 1'b1;
      end else if (win_slot_done || win_drop || !init_done) begin
        slot_open_q <= 1'b0;
      end
      if (bs_mission && eye_start) begin
        run_open_q <= 1'b1;
      end else if (eye_done) begin
        run_open_q <= 1'b0;
      end
    end
  end

  // OWNERSHIP
  // In mission only the lane in recovery may belong to anyone but the
  // tracker, and CK/CA stays with the supervisor.
  genvar pi;
  generate
    for (pi = 0; pi < PI_NUM; pi = pi + 1) begin : g_pi
      if (pi == PI_CKCA) begin : g_ckca
        a_ckca_owner :
        assert property (@(posedge clk) disable iff (!rst_n)
            bs_mission |-> own_sel[pi*OWN_W+:OWN_W] == OWN_SUP);
      end else begin : g_lane
        a_other_lane_tracker :
        assert property (@(posedge clk) disable iff (!rst_n)
            bs_mission && !recov_pis[pi] |-> own_sel[pi*OWN_W+:OWN_W] == OWN_TRK);
      end

      a_owner_change_settled :
      assert property (@(posedge clk) disable iff (!rst_n) $changed(
          own_sel[pi*OWN_W+:OWN_W]
      ) |-> $past(
          st_settled[pi] && !sup_mv_valid[pi]
      ));
    end
  endgenerate

  a_port_owner_change_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(tp_sel) |-> $past(tp_idle));

  // NO MOVE OF ANOTHER LANE
  a_moves_own_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      bs_mission |-> (sup_mv_valid & ~recov_pis) == 0);

  a_saves_own_lane :
  assert property (@(posedge clk) disable iff (!rst_n) bs_mission |-> (sup_save & ~recov_pis) == 0);

  a_eye_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      bs_mission && (eye_start || eye_resume) |-> eye_lanes == recov_bit);

  // TRACKED LANES
  a_track_not_faulty :
  assert property (@(posedge clk) disable iff (!rst_n) (rc_track_lanes & lane_faulty) == 0);

  a_track_not_retraining :
  assert property (@(posedge clk) disable iff (!rst_n) (rc_track_lanes & lane_retraining) == 0);

  a_track_mission :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> rc_track_lanes == 0);

  // SLOT HANDSHAKE
  a_slot_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) win_slot_done |-> slot_open_q);

  a_slot_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) win_slot_done |-> $past(
      tp_idle
  ) && (recov_pis & ~$past(
      st_settled
  )) == 0);

  a_slot_go_requested :
  assert property (@(posedge clk) disable iff (!rst_n) win_slot_go |-> $past(win_slot_req));

  a_run_starts_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      bs_mission && (eye_start || eye_resume) |-> $past(
      win_slot_go
  ));

  // The eye trainer takes eye_start only when idle, so a run that paused
  // must be resumed or aborted before another starts.
  a_start_no_run_open :
  assert property (@(posedge clk) disable iff (!rst_n) eye_start |-> !run_open_q);

  a_resume_paused_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      bs_mission && eye_resume |-> run_open_q && !eye_start);

  a_pause_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) bs_mission && eye_pause |-> run_open_q);

  // REFRESHES
  // A refresh sweeps the eye found earlier in the retrain with a margin on
  // either side, so it has at least one point and both margins.
  a_narrow_in_mission :
  assert property (@(posedge clk) disable iff (!rst_n) eye_narrow |-> bs_mission);

  a_refresh_margins :
  assert property (@(posedge clk) disable iff (!rst_n)
      eye_start && eye_narrow |-> eye_sweep_count >= {REFRESH_MARGIN, 1'b1});

  // ONE LANE AT A TIME
  a_one_lane_retraining :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_retraining));

  a_lane_change_after_run :
  assert property (@(posedge clk) disable iff (!rst_n) bs_mission && $changed(
      recov_lane
  ) |-> !$past(
      run_open_q
  ));

  // OUTCOMES
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(ev_retrain_ok && ev_lane_fallback != 0));

endmodule

bind pmr_recovery pmr_recovery_checker u_recovery_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .bs_mission(bs_mission),
    .own_sel(own_sel),
    .tp_sel(tp_sel),
    .tp_idle(tp_idle),
    .st_settled(st_settled),
    .sup_mv_valid(sup_mv_valid),
    .sup_save(sup_save),
    .recov_lane(recov_lane),
    .lane_retraining(lane_retraining),
    .lane_faulty(lane_faulty),
    .rc_track_lanes(rc_track_lanes),
    .win_open(win_open),
    .win_slot_req(win_slot_req),
    .win_slot_go(win_slot_go),
    .win_slot_done(win_slot_done),
    .win_drop(win_drop),
    .eye_start(eye_start),
    .eye_resume(eye_resume),
    .eye_lanes(eye_lanes),
    .eye_narrow(eye_narrow),
    .eye_sweep_count(eye_sweep_count),
    .eye_done(eye_done),
    .eye_pause(eye_pause),
    .ev_retrain_ok(ev_retrain_ok),
    .ev_lane_fallback(ev_lane_fallback)
);
