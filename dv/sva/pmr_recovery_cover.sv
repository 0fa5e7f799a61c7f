// Cover points of the error supervisor in mission.

module pmr_recovery_cover (
    clk,
    rst_n,
    recov_state,
    recov_lane
);

  `include "pmr_defs.vh"
  `include "pmr_recov_defs.vh"

  input clk;
  input rst_n;
  input [RECOV_STATE_W-1:0] recov_state;
  input [LANE_W-1:0] recov_lane;

  // RETRAIN BY LANE AND EYE
  c_retrain_lane0 :
  cover property (@(posedge clk) disable iff (!rst_n) recov_state == RECOV_RDEYE && recov_lane == 2'd0);

  c_retrain_lane1 :
  cover property (@(posedge clk) disable iff (!rst_n) recov_state == RECOV_RDEYE && recov_lane == 2'd1);

  c_retrain_lane2 :
  cover property (@(posedge clk) disable iff (!rst_n) recov_state == RECOV_RDEYE && recov_lane == 2'd2);

  c_retrain_lane3 :
  cover property (@(posedge clk) disable iff (!rst_n) recov_state == RECOV_RDEYE && recov_lane == 2'd3);

  c_retrain_write_eye :
  cover property (@(posedge clk) disable iff (!rst_n) recov_state == RECOV_WREYE);

  c_retrain_fallback :
  cover property (@(posedge clk) disable iff (!rst_n) recov_state == RECOV_FALLBACK);

endmodule

bind pmr_recovery pmr_recovery_cover u_recovery_cover (
    .clk(clk),
    .rst_n(rst_n),
    .recov_state(recov_state),
    .recov_lane(recov_lane)
);
