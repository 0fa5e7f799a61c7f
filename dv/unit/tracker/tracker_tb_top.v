// Fetch engine and the four lane estimators of the drift tracker, with the estimates brought out.

module tracker_tb_top (
    clk,
    rst_n,
    cfg_span,
    cfg_two_reads,
    cfg_acc,
    cfg_hyst,
    arm,
    disarm,
    armed,
    rd_ok,
    wr_ok,
    eye_rd_left,
    eye_rd_right,
    eye_wr_left,
    eye_wr_right,
    work_rd,
    work_wr,
    plan_start,
    plan_rd_right,
    plan_rd_want,
    plan_wr_right,
    plan_wr_want,
    fetch_start,
    fetch_busy,
    lk_req,
    lk_pi,
    lk_index,
    lk_ack,
    lk_code,
    lk_residue,
    lk_perr,
    fail,
    fail_lanes,
    parity_pi,
    rd_tracked,
    wr_tracked,
    rd_move,
    rd_target,
    wr_move,
    wr_target,
    rd_probe,
    wr_probe,
    rd_points,
    wr_points,
    visit,
    rd_point_code,
    wr_point_code,
    point_clear,
    collect,
    tp_res_valid,
    tp_res_match,
    tp_res_pass,
    point_pass,
    probe_begin,
    probe_wr,
    point_done,
    probe_end,
    acc_start,
    acc_slot,
    acc_busy,
    trk_edge,
    estimates
);

  `include "pmr_defs.vh"
  `include "pmr_trk_defs.vh"

  input clk;
  input rst_n;
  input [LANE_NUM*SPAN_W-1:0] cfg_span;
  input cfg_two_reads;
  input [ACC_W-1:0] cfg_acc;
  input [HYST_W-1:0] cfg_hyst;
  input [LANE_NUM-1:0] arm;
  input [LANE_NUM-1:0] disarm;
  output [LANE_NUM-1:0] armed;
  input [LANE_NUM-1:0] rd_ok;
  input [LANE_NUM-1:0] wr_ok;
  input [LANE_NUM*CODE_W-1:0] eye_rd_left;
  input [LANE_NUM*CODE_W-1:0] eye_rd_right;
  input [LANE_NUM*CODE_W-1:0] eye_wr_left;
  input [LANE_NUM*CODE_W-1:0] eye_wr_right;
  input [LANE_NUM*CODE_W-1:0] work_rd;
  input [LANE_NUM*CODE_W-1:0] work_wr;
  input plan_start;
  input plan_rd_right;
  input plan_rd_want;
  input plan_wr_right;
  input plan_wr_want;
  input fetch_start;
  output fetch_busy;
  output lk_req;
  output [PI_W-1:0] lk_pi;
  output [CODE_W-1:0] lk_index;
  input lk_ack;
  input [CODE_W-1:0] lk_code;
  input [RES_W-1:0] lk_residue;
  input lk_perr;
  output fail;
  output [LANE_NUM-1:0] fail_lanes;
  output [PI_NUM-1:0] parity_pi;
  output [LANE_NUM-1:0] rd_tracked;
  output [LANE_NUM-1:0] wr_tracked;
  output [LANE_NUM-1:0] rd_move;
  output [LANE_NUM*CODE_W-1:0] rd_target;
  output [LANE_NUM-1:0] wr_move;
  output [LANE_NUM*CODE_W-1:0] wr_target;
  output [LANE_NUM-1:0] rd_probe;
  output [LANE_NUM-1:0] wr_probe;
  output [LANE_NUM*POINT_CNT_W-1:0] rd_points;
  output [LANE_NUM*POINT_CNT_W-1:0] wr_points;
  input [POINT_W-1:0] visit;
  output [LANE_NUM*CODE_W-1:0] rd_point_code;
  output [LANE_NUM*CODE_W-1:0] wr_point_code;
  input point_clear;
  input collect;
  input [LANE_NUM-1:0] tp_res_valid;
  input [LANE_NUM*MATCH_W-1:0] tp_res_match;
  input [LANE_NUM-1:0] tp_res_pass;
  output [LANE_NUM-1:0] point_pass;
  input probe_begin;
  input probe_wr;
  input point_done;
  input probe_end;
  input acc_start;
  input [HIST_W-1:0] acc_slot;
  output [LANE_NUM-1:0] acc_busy;
  output [LANE_NUM*TRK_EDGE_NUM*EDGE_REG_W-1:0] trk_edge;
  output [LANE_NUM*TRK_EDGE_NUM*PHASE_W-1:0] estimates;

  wire [ITEM_W-1:0] item;
  wire [LANE_NUM-1:0] item_need;
  wire [LANE_NUM*CODE_W-1:0] item_index;
  wire [LANE_NUM-1:0] item_wr;
  wire [LANE_NUM-1:0] fetch_ack;
  wire center_calc;
  wire decide;

  pmr_track_fetch u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .fetch_start(fetch_start),
      .fetch_busy (fetch_busy),
      .item       (item),
      .item_need  (item_need),
      .item_index (item_index),
      .item_wr    (item_wr),
      .fetch_ack  (fetch_ack),
      .center_calc(center_calc),
      .decide     (decide),
      .lk_req     (lk_req),
      .lk_pi      (lk_pi),
      .lk_index   (lk_index),
      .lk_ack     (lk_ack),
      .lk_perr    (lk_perr),
      .fail       (fail),
      .fail_lanes (fail_lanes),
      .parity_pi  (parity_pi)
  );

  genvar lane;
  generate
    for (lane = 0; lane < LANE_NUM; lane = lane + 1) begin : g_lane
      pmr_track_lane u_lane (
          .clk          (clk),
          .rst_n        (rst_n),
          .cfg_span     (cfg_span[lane*SPAN_W+:SPAN_W]),
          .cfg_two_reads(cfg_two_reads),
          .cfg_acc      (cfg_acc),
          .cfg_hyst     (cfg_hyst),
          .arm          (arm[lane]),
          .disarm       (disarm[lane]),
          .armed        (armed[lane]),
          .rd_ok        (rd_ok[lane]),
          .wr_ok        (wr_ok[lane]),
          .eye_rd_left  (eye_rd_left[lane*CODE_W+:CODE_W]),
          .eye_rd_right (eye_rd_right[lane*CODE_W+:CODE_W]),
          .eye_wr_left  (eye_wr_left[lane*CODE_W+:CODE_W]),
          .eye_wr_right (eye_wr_right[lane*CODE_W+:CODE_W]),
          .work_rd      (work_rd[lane*CODE_W+:CODE_W]),
          .work_wr      (work_wr[lane*CODE_W+:CODE_W]),
          .plan_start   (plan_start),
          .plan_rd_right(plan_rd_right),
          .plan_rd_want (plan_rd_want),
          .plan_wr_right(plan_wr_right),
          .plan_wr_want (plan_wr_want),
          .item         (item),
          .item_need    (item_need[lane]),
          .item_index   (item_index[lane*CODE_W+:CODE_W]),
          .item_wr      (item_wr[lane]),
          .fetch_ack    (fetch_ack[lane]),
          .lk_code      (lk_code),
          .lk_residue   (lk_residue),
          .lk_perr      (lk_perr),
          .center_calc  (center_calc),
          .decide       (decide),
          .rd_tracked   (rd_tracked[lane]),
          .wr_tracked   (wr_tracked[lane]),
          .rd_move      (rd_move[lane]),
          .rd_target    (rd_target[lane*CODE_W+:CODE_W]),
          .wr_move      (wr_move[lane]),
          .wr_target    (wr_target[lane*CODE_W+:CODE_W]),
          .rd_probe     (rd_probe[lane]),
          .wr_probe     (wr_probe[lane]),
          .rd_points    (rd_points[lane*POINT_CNT_W+:POINT_CNT_W]),
          .wr_points    (wr_points[lane*POINT_CNT_W+:POINT_CNT_W]),
          .visit        (visit),
          .rd_point_code(rd_point_code[lane*CODE_W+:CODE_W]),
          .wr_point_code(wr_point_code[lane*CODE_W+:CODE_W]),
          .point_clear  (point_clear),
          .collect      (collect),
          .tp_res_valid (tp_res_valid[lane]),
          .tp_res_match (tp_res_match[lane*MATCH_W+:MATCH_W]),
          .tp_res_pass  (tp_res_pass[lane]),
          .point_pass   (point_pass[lane]),
          .probe_begin  (probe_begin),
          .probe_wr     (probe_wr),
          .point_done   (point_done),
          .probe_end    (probe_end),
          .acc_start    (acc_start),
          .acc_slot     (acc_slot),
          .acc_busy     (acc_busy[lane]),
          .trk_edge     (trk_edge[lane*TRK_EDGE_NUM*EDGE_REG_W+:TRK_EDGE_NUM*EDGE_REG_W])
      );

      assign estimates[lane*TRK_EDGE_NUM*PHASE_W+:TRK_EDGE_NUM*PHASE_W] = u_lane.est_q;
    end
  endgenerate

endmodule
