// Drift tracker units under test, with the estimates brought out.

module tracker_tb_top (
    clk,
    rst_n,
    cfg_span,
    cfg_reads_log,
    cfg_persist,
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
    tp_res_expired,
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
    estimates,
    seq_init_done,
    seq_track_en,
    seq_interval,
    seq_maint_req,
    seq_maint_ack,
    seq_fetch_start,
    seq_fetch_busy,
    seq_settled,
    seq_plan_rd_right,
    seq_plan_wr_right,
    seq_rd_move,
    seq_done_mask,
    seq_err_mask,
    seq_prep_fail_lanes,
    seq_trk_abort,
    seq_point_pass,
    seq_acc_start,
    seq_acc_slot,
    seq_tp_idle,
    seq_tp_cmd_ready,
    seq_tp_mpr_open,
    seq_tp_wl_open,
    seq_cmd_valid,
    seq_cmd_op,
    seq_cmd_pat,
    seq_save_work,
    seq_move_fail,
    seq_move_fail_lanes,
    seq_trk_windows,
    seq_slot_req,
    seq_slot_go,
    seq_slot_done,
    seq_withdraw,
    seq_moves_abort,
    seq_own_sel,
    seq_batch_start,
    seq_batch_mask
);

  `include "pmr_defs.vh"
  `include "pmr_trn_defs.vh"
  `include "pmr_trk_defs.vh"

  input clk;
  input rst_n;
  input [LANE_NUM*SPAN_W-1:0] cfg_span;
  input [READS_LOG_W-1:0] cfg_reads_log;
  input [PERSIST_W-1:0] cfg_persist;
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
  input [LANE_NUM-1:0] tp_res_expired;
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
  // WINDOW PROTOCOL AND STEP SEQUENCE
  input seq_init_done;
  input seq_track_en;
  input [INTERVAL_W-1:0] seq_interval;
  output seq_maint_req;
  input seq_maint_ack;
  output seq_fetch_start;
  input seq_fetch_busy;
  input seq_settled;
  output seq_plan_rd_right;
  output seq_plan_wr_right;
  input [LANE_NUM-1:0] seq_rd_move;
  input [PI_NUM-1:0] seq_done_mask;
  input [PI_NUM-1:0] seq_err_mask;
  input [LANE_NUM-1:0] seq_prep_fail_lanes;
  input seq_trk_abort;
  input [LANE_NUM-1:0] seq_point_pass;
  output seq_acc_start;
  output [HIST_W-1:0] seq_acc_slot;
  input seq_tp_idle;
  input seq_tp_cmd_ready;
  input seq_tp_mpr_open;
  input seq_tp_wl_open;
  output seq_cmd_valid;
  output [TRN_OP_W-1:0] seq_cmd_op;
  output [TRN_PAT_W-1:0] seq_cmd_pat;
  output [PI_NUM-1:0] seq_save_work;
  output seq_move_fail;
  output [LANE_NUM-1:0] seq_move_fail_lanes;
  output [15:0] seq_trk_windows;
  input seq_slot_req;
  output seq_slot_go;
  input seq_slot_done;
  output seq_withdraw;
  output seq_moves_abort;
  input [PI_NUM*OWN_W-1:0] seq_own_sel;
  output seq_batch_start;
  output [PI_NUM-1:0] seq_batch_mask;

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
      .fail_lanes (fail_lanes),
      .parity_pi  (parity_pi)
  );

  assign fail = |fail_lanes;

  genvar lane;
  generate
    for (lane = 0; lane < LANE_NUM; lane = lane + 1) begin : g_lane
      pmr_track_lane u_lane (
          .clk           (clk),
          .rst_n         (rst_n),
          .cfg_span      (cfg_span[lane*SPAN_W+:SPAN_W]),
          .cfg_reads_log (cfg_reads_log),
          .cfg_persist   (cfg_persist),
          .cfg_acc       (cfg_acc),
          .cfg_hyst      (cfg_hyst),
          .arm           (arm[lane]),
          .disarm        (disarm[lane]),
          .armed         (armed[lane]),
          .rd_ok         (rd_ok[lane]),
          .wr_ok         (wr_ok[lane]),
          .eye_rd_left   (eye_rd_left[lane*CODE_W+:CODE_W]),
          .eye_rd_right  (eye_rd_right[lane*CODE_W+:CODE_W]),
          .eye_wr_left   (eye_wr_left[lane*CODE_W+:CODE_W]),
          .eye_wr_right  (eye_wr_right[lane*CODE_W+:CODE_W]),
          .work_rd       (work_rd[lane*CODE_W+:CODE_W]),
          .work_wr       (work_wr[lane*CODE_W+:CODE_W]),
          .plan_start    (plan_start),
          .plan_rd_right (plan_rd_right),
          .plan_rd_want  (plan_rd_want),
          .plan_wr_right (plan_wr_right),
          .plan_wr_want  (plan_wr_want),
          .item          (item),
          .item_need     (item_need[lane]),
          .item_index    (item_index[lane*CODE_W+:CODE_W]),
          .item_wr       (item_wr[lane]),
          .fetch_ack     (fetch_ack[lane]),
          .lk_code       (lk_code),
          .lk_residue    (lk_residue),
          .lk_perr       (lk_perr),
          .center_calc   (center_calc),
          .decide        (decide),
          .rd_tracked    (rd_tracked[lane]),
          .wr_tracked    (wr_tracked[lane]),
          .rd_move       (rd_move[lane]),
          .rd_target     (rd_target[lane*CODE_W+:CODE_W]),
          .wr_move       (wr_move[lane]),
          .wr_target     (wr_target[lane*CODE_W+:CODE_W]),
          .rd_probe      (rd_probe[lane]),
          .wr_probe      (wr_probe[lane]),
          .rd_points     (rd_points[lane*POINT_CNT_W+:POINT_CNT_W]),
          .wr_points     (wr_points[lane*POINT_CNT_W+:POINT_CNT_W]),
          .visit         (visit),
          .rd_point_code (rd_point_code[lane*CODE_W+:CODE_W]),
          .wr_point_code (wr_point_code[lane*CODE_W+:CODE_W]),
          .point_clear   (point_clear),
          .collect       (collect),
          .tp_res_valid  (tp_res_valid[lane]),
          .tp_res_match  (tp_res_match[lane*MATCH_W+:MATCH_W]),
          .tp_res_expired(tp_res_expired[lane]),
          .tp_res_pass   (tp_res_pass[lane]),
          .point_pass    (point_pass[lane]),
          .probe_begin   (probe_begin),
          .probe_wr      (probe_wr),
          .point_done    (point_done),
          .probe_end     (probe_end),
          .acc_start     (acc_start),
          .acc_slot      (acc_slot),
          .acc_busy      (acc_busy[lane]),
          .trk_edge      (trk_edge[lane*TRK_EDGE_NUM*EDGE_REG_W+:TRK_EDGE_NUM*EDGE_REG_W])
      );

      assign estimates[lane*TRK_EDGE_NUM*PHASE_W+:TRK_EDGE_NUM*PHASE_W] = u_lane.est_q;
    end
  endgenerate

  // WINDOW PROTOCOL AND STEP SEQUENCE
  // No edge is probed, so a window is its moves, center check, saves and
  // the slot with the mode exits that follow it.
  wire seq_track_on;
  wire seq_win_open;
  wire seq_win_live;
  wire seq_win_restore;
  wire seq_win_drop;
  wire seq_win_end;
  wire seq_close;
  wire seq_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] seq_win_len_max;
  wire seq_prep_start;
  wire [LANE_NUM-1:0] seq_arm;
  wire [LANE_NUM-1:0] seq_disarm;
  wire seq_plan_start;
  wire seq_plan_rd_want;
  wire seq_plan_wr_want;
  wire [POINT_W-1:0] seq_visit;
  wire seq_point_clear;
  wire seq_collect;
  wire seq_probe_begin;
  wire seq_probe_wr;
  wire seq_point_done;
  wire seq_probe_end;
  wire [PI_NUM*MV_KIND_W-1:0] seq_batch_kind;
  wire [PI_NUM*CODE_W-1:0] seq_batch_target;
  wire seq_tp_abort;
  wire [PI_NUM-1:0] seq_save_good;
  wire seq_center_valid;
  wire [LANE_NUM-1:0] seq_center_pass;
  /* verilator lint_on UNUSEDSIGNAL */
  wire seq_exit;

  pmr_window_ctrl u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (seq_init_done),
      .cfg_track_en   (seq_track_en),
      .cfg_interval   (seq_interval),
      .maint_req      (seq_maint_req),
      .maint_ack      (seq_maint_ack),
      .seq_close      (seq_close),
      .seq_ready      (seq_ready),
      .seq_exit       (seq_exit),
      .close_ok       (1'b1),
      .track_on       (seq_track_on),
      .win_open       (seq_win_open),
      .win_live       (seq_win_live),
      .win_restore    (seq_win_restore),
      .win_drop       (seq_win_drop),
      .win_end        (seq_win_end),
      .win_withdraw   (seq_withdraw),
      .trk_windows    (seq_trk_windows),
      .trk_win_len_max(seq_win_len_max)
  );

  pmr_track_seq u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (seq_init_done),
      .track_on        (seq_track_on),
      .cfg_edge_set    ({TRK_EDGE_NUM{1'b1}}),
      .cfg_reads       (3'd1),
      .maint_req       (seq_maint_req),
      .win_open        (seq_win_open),
      .win_live        (seq_win_live),
      .win_restore     (seq_win_restore),
      .win_drop        (seq_win_drop),
      .win_end         (seq_win_end),
      .seq_close       (seq_close),
      .seq_ready       (seq_ready),
      .seq_exit        (seq_exit),
      .prep_start      (seq_prep_start),
      .rc_track_lanes  ({LANE_NUM{1'b1}}),
      .rc_trk_abort    (seq_trk_abort),
      .win_slot_req    (seq_slot_req),
      .win_slot_go     (seq_slot_go),
      .win_slot_done   (seq_slot_done),
      .own_sel         (seq_own_sel),
      .armed           ({LANE_NUM{1'b1}}),
      .arm             (seq_arm),
      .disarm          (seq_disarm),
      .plan_start      (seq_plan_start),
      .plan_rd_right   (seq_plan_rd_right),
      .plan_rd_want    (seq_plan_rd_want),
      .plan_wr_right   (seq_plan_wr_right),
      .plan_wr_want    (seq_plan_wr_want),
      .fetch_start     (seq_fetch_start),
      .fetch_busy      (seq_fetch_busy),
      .rd_tracked      ({LANE_NUM{1'b1}}),
      .wr_tracked      ({LANE_NUM{1'b1}}),
      .rd_move         (seq_rd_move),
      .rd_target       ({(LANE_NUM * CODE_W) {1'b0}}),
      .wr_move         ({LANE_NUM{1'b0}}),
      .wr_target       ({(LANE_NUM * CODE_W) {1'b0}}),
      .rd_probe        ({LANE_NUM{1'b0}}),
      .wr_probe        ({LANE_NUM{1'b0}}),
      .rd_points       ({(LANE_NUM * POINT_CNT_W) {1'b0}}),
      .wr_points       ({(LANE_NUM * POINT_CNT_W) {1'b0}}),
      .visit           (seq_visit),
      .rd_point_code   ({(LANE_NUM * CODE_W) {1'b0}}),
      .wr_point_code   ({(LANE_NUM * CODE_W) {1'b0}}),
      .point_clear     (seq_point_clear),
      .collect         (seq_collect),
      .point_pass      (seq_point_pass),
      .probe_begin     (seq_probe_begin),
      .probe_wr        (seq_probe_wr),
      .point_done      (seq_point_done),
      .probe_end       (seq_probe_end),
      .acc_start       (seq_acc_start),
      .acc_slot        (seq_acc_slot),
      .acc_busy        ({LANE_NUM{1'b0}}),
      .batch_start     (seq_batch_start),
      .batch_mask      (seq_batch_mask),
      .batch_kind      (seq_batch_kind),
      .batch_target    (seq_batch_target),
      .moves_abort     (seq_moves_abort),
      .moves_busy      (1'b0),
      .done_mask       (seq_done_mask),
      .err_mask        (seq_err_mask),
      .all_settled     (seq_settled),
      .tp_idle         (seq_tp_idle),
      .tp_cmd_valid    (seq_cmd_valid),
      .tp_cmd_op       (seq_cmd_op),
      .tp_cmd_pat      (seq_cmd_pat),
      .tp_cmd_ready    (seq_tp_cmd_ready),
      .tp_abort        (seq_tp_abort),
      .tp_mpr_open     (seq_tp_mpr_open),
      .tp_wl_open      (seq_tp_wl_open),
      .save_work       (seq_save_work),
      .save_good       (seq_save_good),
      .trk_center_valid(seq_center_valid),
      .trk_center_pass (seq_center_pass),
      .prep_fail_lanes (seq_prep_fail_lanes),
      .move_fail       (seq_move_fail),
      .move_fail_lanes (seq_move_fail_lanes)
  );

endmodule
