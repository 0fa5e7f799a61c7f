// Drift tracker: maintenance windows, edge probes and working code moves.

module pmr_drift_tracker (
    clk,
    rst_n,
    cfg_track_en,
    cfg_span,
    cfg_trk_reads,
    cfg_edge_set,
    cfg_hyst,
    cfg_acc,
    cfg_persist,
    cfg_interval,
    cfg_retry_span,
    init_done,
    maint_req,
    maint_ack,
    win_open,
    win_drop,
    rc_track_lanes,
    rc_wide_lanes,
    rc_trk_abort,
    win_slot_req,
    win_slot_go,
    win_slot_done,
    own_sel,
    rd_ok,
    rd_left,
    rd_right,
    wr_ok,
    wr_left,
    wr_right,
    st_work_index,
    st_settled,
    out_pending,
    trk_mv_valid,
    trk_mv_kind,
    trk_mv_target,
    trk_mv_ready,
    mv_done,
    mv_err,
    trk_mv_abort,
    save_work,
    save_good,
    lk_req,
    lk_pi,
    lk_index,
    lk_ack,
    lk_code,
    lk_residue,
    lk_perr,
    tp_cmd_valid,
    tp_cmd_op,
    tp_cmd_pat,
    tp_cmd_ready,
    tp_abort,
    tp_withdraw,
    tp_res_valid,
    tp_res_pass,
    tp_res_match,
    tp_res_expired,
    tp_idle,
    tp_mpr_open,
    tp_wl_open,
    trk_windows,
    trk_win_len_max,
    trk_edge,
    trk_center_valid,
    trk_center_pass,
    trk_fail,
    trk_fail_lanes,
    trk_parity_pi
);

  `include "pmr_defs.vh"
  `include "pmr_trn_defs.vh"
  `include "pmr_trk_defs.vh"

  localparam FIELD_W = 4;  // four-bit register fields

  input clk;
  input rst_n;
  // REGISTERS
  input cfg_track_en;
  input [FIELD_W-1:0] cfg_span;
  input [FIELD_W-1:0] cfg_trk_reads;
  input [TRK_EDGE_NUM-1:0] cfg_edge_set;
  input [HYST_W-1:0] cfg_hyst;
  input [FIELD_W-1:0] cfg_acc;
  input [FIELD_W-1:0] cfg_persist;
  input [INTERVAL_W-1:0] cfg_interval;
  input [FIELD_W-1:0] cfg_retry_span;
  // WINDOW
  input init_done;
  output maint_req;
  input maint_ack;
  output win_open;
  output win_drop;  // pulse
  // ERROR SUPERVISOR
  input [LANE_NUM-1:0] rc_track_lanes;
  input [LANE_NUM-1:0] rc_wide_lanes;
  input rc_trk_abort;  // pulse
  input win_slot_req;
  output win_slot_go;  // pulse
  input win_slot_done;  // pulse
  input [PI_NUM*OWN_W-1:0] own_sel;
  // EYE RESULTS
  input [LANE_NUM-1:0] rd_ok;
  input [LANE_NUM*CODE_W-1:0] rd_left;
  input [LANE_NUM*CODE_W-1:0] rd_right;
  input [LANE_NUM-1:0] wr_ok;
  input [LANE_NUM*CODE_W-1:0] wr_left;
  input [LANE_NUM*CODE_W-1:0] wr_right;
  // STEPPERS
  // Only the working indices of the lane interpolators are used.
  /* verilator lint_off UNUSEDSIGNAL */
  input [PI_NUM*CODE_W-1:0] st_work_index;
  /* verilator lint_on UNUSEDSIGNAL */
  input [PI_NUM-1:0] st_settled;
  input [PI_NUM-1:0] out_pending;
  output [PI_NUM-1:0] trk_mv_valid;
  output [PI_NUM*MV_KIND_W-1:0] trk_mv_kind;
  output [PI_NUM*CODE_W-1:0] trk_mv_target;
  input [PI_NUM-1:0] trk_mv_ready;
  input [PI_NUM-1:0] mv_done;
  input [PI_NUM-1:0] mv_err;
  output [PI_NUM-1:0] trk_mv_abort;  // pulse
  output [PI_NUM-1:0] save_work;  // pulse
  output [PI_NUM-1:0] save_good;  // pulse
  // TABLE LOOKUP
  output lk_req;
  output [PI_W-1:0] lk_pi;
  output [CODE_W-1:0] lk_index;
  input lk_ack;
  input [CODE_W-1:0] lk_code;
  input [RES_W-1:0] lk_residue;
  input lk_perr;
  // COMMAND PORT
  output tp_cmd_valid;
  output [TRN_OP_W-1:0] tp_cmd_op;
  output [TRN_PAT_W-1:0] tp_cmd_pat;
  input tp_cmd_ready;
  output tp_abort;
  output tp_withdraw;
  input [LANE_NUM-1:0] tp_res_valid;
  input [LANE_NUM-1:0] tp_res_pass;
  input [LANE_NUM*MATCH_W-1:0] tp_res_match;
  input [LANE_NUM-1:0] tp_res_expired;
  input tp_idle;
  input tp_mpr_open;
  input tp_wl_open;
  // STATUS
  output [15:0] trk_windows;
  output [15:0] trk_win_len_max;
  output [LANE_NUM*TRK_EDGE_NUM*EDGE_REG_W-1:0] trk_edge;
  output trk_center_valid;  // pulse
  output [LANE_NUM-1:0] trk_center_pass;
  output trk_fail;  // pulse
  output [LANE_NUM-1:0] trk_fail_lanes;
  output [PI_NUM-1:0] trk_parity_pi;  // pulse

  // SETTINGS AS THEY ACT
  wire [SPAN_W-1:0] span_normal;
  wire [SPAN_W-1:0] span_wide;
  wire [TRK_READS_W-1:0] reads;
  wire [ACC_W-1:0] acc;
  wire [PERSIST_W-1:0] persist;

  assign span_normal = (cfg_span == 4'd0) ? 3'd1 : (cfg_span > 4'd4) ? SPAN_MAX : cfg_span[SPAN_W-1:0];
  assign span_wide = (cfg_retry_span == 4'd0) ? 3'd1 :
      (cfg_retry_span > 4'd4) ? SPAN_MAX : cfg_retry_span[SPAN_W-1:0];
  assign reads = (cfg_trk_reads > 4'd3) ? 3'd4 : (cfg_trk_reads > 4'd1) ? 3'd2 : 3'd1;
  assign persist = (cfg_persist == 4'd0) ? 4'd1 : (cfg_persist > PERSIST_MAX) ? PERSIST_MAX : cfg_persist;
  assign acc = (cfg_acc == 4'd0) ? 4'd1 : (cfg_acc > ACC_MAX) ? ACC_MAX : cfg_acc;

  // SETTINGS OF THE NEXT WINDOW
  // Sampled when its preparation starts. ACC is taken by the lanes at the
  // same edge, with the accumulation of the window that ended.
  wire prep_start;
  reg [SPAN_W-1:0] span_normal_q;
  reg [SPAN_W-1:0] span_wide_q;
  reg [TRK_READS_W-1:0] reads_q;
  reg [READS_LOG_W-1:0] reads_log_q;
  reg [TRK_EDGE_NUM-1:0] edge_set_q;
  reg [HYST_W-1:0] hyst_q;
  reg [PERSIST_W-1:0] persist_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_normal_q <= SPAN_MAX;
      span_wide_q <= SPAN_MAX;
      reads_q <= 3'd1;
      reads_log_q <= 2'd0;
      edge_set_q <= {TRK_EDGE_NUM{1'b0}};
      hyst_q <= {HYST_W{1'b0}};
      persist_q <= 4'd1;
    end else if (prep_start) begin
      span_normal_q <= span_normal;
      span_wide_q <= span_wide;
      reads_q <= reads;
      reads_log_q <= {reads[2], reads[1]};
      edge_set_q <= cfg_edge_set;
      hyst_q <= cfg_hyst;
      persist_q <= persist;
    end
  end

  // WINDOW PROTOCOL
  wire track_on;
  wire win_live;
  wire win_restore;
  wire win_end;
  wire seq_close;
  wire seq_ready;
  wire seq_exit;
  wire close_ok;
  wire moves_busy;

  assign close_ok = (&st_settled) && !(|out_pending) && tp_idle && !moves_busy;

  pmr_window_ctrl u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .cfg_track_en   (cfg_track_en),
      .cfg_interval   (cfg_interval),
      .maint_req      (maint_req),
      .maint_ack      (maint_ack),
      .seq_close      (seq_close),
      .seq_ready      (seq_ready),
      .seq_exit       (seq_exit),
      .close_ok       (close_ok),
      .track_on       (track_on),
      .win_open       (win_open),
      .win_live       (win_live),
      .win_restore    (win_restore),
      .win_drop       (win_drop),
      .win_end        (win_end),
      .win_withdraw   (tp_withdraw),
      .trk_windows    (trk_windows),
      .trk_win_len_max(trk_win_len_max)
  );

  // LANE CONTROL
  wire [LANE_NUM-1:0] armed;
  wire [LANE_NUM-1:0] arm;
  wire [LANE_NUM-1:0] disarm;
  wire plan_start;
  wire plan_rd_right;
  wire plan_rd_want;
  wire plan_wr_right;
  wire plan_wr_want;
  wire fetch_start;
  wire fetch_busy;
  wire [ITEM_W-1:0] item;
  wire [LANE_NUM-1:0] item_need;
  wire [LANE_NUM*CODE_W-1:0] item_index;
  wire [LANE_NUM-1:0] item_wr;
  wire [LANE_NUM-1:0] fetch_ack;
  wire center_calc;
  wire decide;
  wire [LANE_NUM-1:0] rd_tracked;
  wire [LANE_NUM-1:0] wr_tracked;
  wire [LANE_NUM-1:0] rd_move;
  wire [LANE_NUM*CODE_W-1:0] rd_target;
  wire [LANE_NUM-1:0] wr_move;
  wire [LANE_NUM*CODE_W-1:0] wr_target;
  wire [LANE_NUM-1:0] rd_probe;
  wire [LANE_NUM-1:0] wr_probe;
  wire [LANE_NUM*POINT_CNT_W-1:0] rd_points;
  wire [LANE_NUM*POINT_CNT_W-1:0] wr_points;
  wire [POINT_W-1:0] visit;
  wire [LANE_NUM*CODE_W-1:0] rd_point_code;
  wire [LANE_NUM*CODE_W-1:0] wr_point_code;
  wire point_clear;
  wire collect;
  wire [LANE_NUM-1:0] point_pass;
  wire probe_begin;
  wire probe_wr;
  wire point_done;
  wire probe_end;
  wire acc_start;
  wire [HIST_W-1:0] acc_slot;
  wire [LANE_NUM-1:0] acc_busy;

  // MOVES
  wire batch_start;
  wire [PI_NUM-1:0] batch_mask;
  wire [PI_NUM*MV_KIND_W-1:0] batch_kind;
  wire [PI_NUM*CODE_W-1:0] batch_target;
  wire moves_abort;
  wire [PI_NUM-1:0] done_mask;
  wire [PI_NUM-1:0] err_mask;
  wire move_fail;
  wire [LANE_NUM-1:0] move_fail_lanes;
  wire [LANE_NUM-1:0] fetch_fail_lanes;

  pmr_track_seq u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .track_on        (track_on),
      .cfg_edge_set    (edge_set_q),
      .cfg_reads       (reads_q),
      .maint_req       (maint_req),
      .win_open        (win_open),
      .win_live        (win_live),
      .win_restore     (win_restore),
      .win_drop        (win_drop),
      .win_end         (win_end),
      .seq_close       (seq_close),
      .seq_ready       (seq_ready),
      .seq_exit        (seq_exit),
      .prep_start      (prep_start),
      .rc_track_lanes  (rc_track_lanes),
      .rc_trk_abort    (rc_trk_abort),
      .win_slot_req    (win_slot_req),
      .win_slot_go     (win_slot_go),
      .win_slot_done   (win_slot_done),
      .own_sel         (own_sel),
      .armed           (armed),
      .arm             (arm),
      .disarm          (disarm),
      .plan_start      (plan_start),
      .plan_rd_right   (plan_rd_right),
      .plan_rd_want    (plan_rd_want),
      .plan_wr_right   (plan_wr_right),
      .plan_wr_want    (plan_wr_want),
      .fetch_start     (fetch_start),
      .fetch_busy      (fetch_busy),
      .rd_tracked      (rd_tracked),
      .wr_tracked      (wr_tracked),
      .rd_move         (rd_move),
      .rd_target       (rd_target),
      .wr_move         (wr_move),
      .wr_target       (wr_target),
      .rd_probe        (rd_probe),
      .wr_probe        (wr_probe),
      .rd_points       (rd_points),
      .wr_points       (wr_points),
      .visit           (visit),
      .rd_point_code   (rd_point_code),
      .wr_point_code   (wr_point_code),
      .point_clear     (point_clear),
      .collect         (collect),
      .point_pass      (point_pass),
      .probe_begin     (probe_begin),
      .probe_wr        (probe_wr),
      .point_done      (point_done),
      .probe_end       (probe_end),
      .acc_start       (acc_start),
      .acc_slot        (acc_slot),
      .acc_busy        (acc_busy),
      .batch_start     (batch_start),
      .batch_mask      (batch_mask),
      .batch_kind      (batch_kind),
      .batch_target    (batch_target),
      .moves_abort     (moves_abort),
      .moves_busy      (moves_busy),
      .done_mask       (done_mask),
      .err_mask        (err_mask),
      .all_settled     (&st_settled),
      .tp_idle         (tp_idle),
      .tp_cmd_valid    (tp_cmd_valid),
      .tp_cmd_op       (tp_cmd_op),
      .tp_cmd_pat      (tp_cmd_pat),
      .tp_cmd_ready    (tp_cmd_ready),
      .tp_abort        (tp_abort),
      .tp_mpr_open     (tp_mpr_open),
      .tp_wl_open      (tp_wl_open),
      .save_work       (save_work),
      .save_good       (save_good),
      .trk_center_valid(trk_center_valid),
      .trk_center_pass (trk_center_pass),
      .prep_fail_lanes (fetch_fail_lanes),
      .move_fail       (move_fail),
      .move_fail_lanes (move_fail_lanes)
  );

  pmr_track_moves u_moves (
      .clk         (clk),
      .rst_n       (rst_n),
      .batch_start (batch_start),
      .batch_mask  (batch_mask),
      .batch_kind  (batch_kind),
      .batch_target(batch_target),
      .abort       (moves_abort),
      .live        (win_live),
      .busy        (moves_busy),
      .done_mask   (done_mask),
      .err_mask    (err_mask),
      .mv_valid    (trk_mv_valid),
      .mv_kind     (trk_mv_kind),
      .mv_target   (trk_mv_target),
      .mv_ready    (trk_mv_ready),
      .mv_done     (mv_done),
      .mv_err      (mv_err),
      .mv_abort    (trk_mv_abort)
  );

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
      .fail_lanes (fetch_fail_lanes),
      .parity_pi  (trk_parity_pi)
  );

  // LANES
  genvar lane;
  generate
    for (lane = 0; lane < LANE_NUM; lane = lane + 1) begin : g_lane
      localparam PI_RD = PI_PER_LANE * lane + PI_OFS_RDQS;
      localparam PI_WR = PI_PER_LANE * lane + PI_OFS_WDQ;

      pmr_track_lane u_lane (
          .clk           (clk),
          .rst_n         (rst_n),
          .cfg_span      (rc_wide_lanes[lane] ? span_wide_q : span_normal_q),
          .cfg_reads_log (reads_log_q),
          .cfg_persist   (persist_q),
          .cfg_acc       (acc),
          .cfg_hyst      (hyst_q),
          .arm           (arm[lane]),
          .disarm        (disarm[lane]),
          .armed         (armed[lane]),
          .rd_ok         (rd_ok[lane]),
          .wr_ok         (wr_ok[lane]),
          .eye_rd_left   (rd_left[lane*CODE_W+:CODE_W]),
          .eye_rd_right  (rd_right[lane*CODE_W+:CODE_W]),
          .eye_wr_left   (wr_left[lane*CODE_W+:CODE_W]),
          .eye_wr_right  (wr_right[lane*CODE_W+:CODE_W]),
          .work_rd       (st_work_index[PI_RD*CODE_W+:CODE_W]),
          .work_wr       (st_work_index[PI_WR*CODE_W+:CODE_W]),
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
    end
  endgenerate

  // FAILED TRACKING STEPS
  assign trk_fail = move_fail;
  assign trk_fail_lanes = move_fail_lanes;

endmodule
