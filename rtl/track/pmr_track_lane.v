// Edge estimates, edge history and move decisions of one lane.

module pmr_track_lane (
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
    item,
    item_need,
    item_index,
    item_wr,
    fetch_ack,
    lk_code,
    lk_residue,
    lk_perr,
    center_calc,
    decide,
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
    trk_edge
);

  `include "pmr_defs.vh"
  `include "pmr_trk_defs.vh"
  `include "pmr_phase.vh"

  input clk;
  input rst_n;
  // SETTINGS, as they act
  input [SPAN_W-1:0] cfg_span;
  input [READS_LOG_W-1:0] cfg_reads_log;
  input [PERSIST_W-1:0] cfg_persist;
  input [ACC_W-1:0] cfg_acc;
  input [HYST_W-1:0] cfg_hyst;
  // ARMING
  input arm;  // pulse
  input disarm;  // pulse
  output armed;
  input rd_ok;
  input wr_ok;
  input [CODE_W-1:0] eye_rd_left;
  input [CODE_W-1:0] eye_rd_right;
  input [CODE_W-1:0] eye_wr_left;
  input [CODE_W-1:0] eye_wr_right;
  input [CODE_W-1:0] work_rd;
  input [CODE_W-1:0] work_wr;
  // PLAN OF THE NEXT WINDOW
  input plan_start;  // pulse
  input plan_rd_right;  // the read edge of the rotation is the right one
  input plan_rd_want;
  input plan_wr_right;
  input plan_wr_want;
  // TABLE FETCH
  input [ITEM_W-1:0] item;  // held until its lookup returns
  output item_need;
  output [CODE_W-1:0] item_index;
  output item_wr;  // the item belongs to the write DQ
  input fetch_ack;  // pulse, the entry of item
  input [CODE_W-1:0] lk_code;
  input [RES_W-1:0] lk_residue;
  input lk_perr;
  input center_calc;  // pulse, working entries are in
  input decide;  // pulse, every entry is in
  // DECISIONS AND PROBE POINTS
  output rd_tracked;
  output wr_tracked;
  output rd_move;
  output [CODE_W-1:0] rd_target;
  output wr_move;
  output [CODE_W-1:0] wr_target;
  output rd_probe;
  output wr_probe;
  output [POINT_CNT_W-1:0] rd_points;
  output [POINT_CNT_W-1:0] wr_points;
  input [POINT_W-1:0] visit;
  output [CODE_W-1:0] rd_point_code;
  output [CODE_W-1:0] wr_point_code;
  // RESULTS
  input point_clear;  // pulse, a burst of commands starts
  input collect;  // level, results belong to the burst
  input tp_res_valid;
  input [MATCH_W-1:0] tp_res_match;
  input tp_res_expired;
  input tp_res_pass;
  output point_pass;
  input probe_begin;  // pulse
  input probe_wr;  // with probe_begin, the write edge is probed
  input point_done;  // pulse, the results of point visit are in
  input probe_end;  // pulse
  // ACCUMULATION
  input acc_start;  // pulse
  input [HIST_W-1:0] acc_slot;  // window number mod 8
  output acc_busy;
  output [TRK_EDGE_NUM*EDGE_REG_W-1:0] trk_edge;

  localparam [PHASE_W-1:0] HALF_STEP_UNITS = 16'd256;

  // ARMING
  reg armed_q;
  reg fresh_q;  // armed in this preparation
  reg [TRK_EDGE_NUM*PHASE_W-1:0] est_q;  // edge estimates, by EDGE_*

  assign rd_tracked = armed_q && rd_ok;
  assign wr_tracked = armed_q && wr_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      fresh_q <= 1'b0;
    end else if (disarm) begin
      armed_q <= 1'b0;
      fresh_q <= 1'b0;
    end else if (arm) begin
      armed_q <= 1'b1;
      fresh_q <= 1'b1;
    end else if (decide) begin
      fresh_q <= 1'b0;
    end
  end

  // PLAN
  reg [SPAN_W-1:0] span_q;
  reg [READS_LOG_W-1:0] reads_log_q;
  reg [CODE_W-1:0] work_rd_q;
  reg [CODE_W-1:0] work_wr_q;
  reg rd_right_q;
  reg wr_right_q;
  reg rd_probe_q;
  reg wr_probe_q;
  reg [CODE_W-1:0] rd_base_q;
  reg [CODE_W-1:0] wr_base_q;
  // Only the index bits of an estimate place its probe points.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PHASE_W-1:0] est_rd_plan;
  wire [PHASE_W-1:0] est_wr_plan;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [POINT_CNT_W-1:0] points;

  assign est_rd_plan = rd_right_q ? est_q[EDGE_RD_RIGHT*PHASE_W+:PHASE_W] :
      est_q[EDGE_RD_LEFT*PHASE_W+:PHASE_W];
  assign est_wr_plan = wr_right_q ? est_q[EDGE_WR_RIGHT*PHASE_W+:PHASE_W] :
      est_q[EDGE_WR_LEFT*PHASE_W+:PHASE_W];
  assign points = {span_q, 1'b0};

  // PROBE INDICES
  // Step v visits b + S - v on a left edge and b - S + 1 + v on a right
  // edge, the innermost point first.
  wire [ CODE_W-1:0] span_index;
  wire [ CODE_W-1:0] visit_index;
  wire [POINT_W-1:0] est_visit;  // point of the window estimate
  reg  [ CODE_W-1:0] item_visit_index;
  wire [ CODE_W-1:0] rd_visit_index;
  wire [ CODE_W-1:0] wr_visit_index;

  assign span_index = {{(CODE_W - SPAN_W) {1'b0}}, span_q};
  assign visit_index = {{(CODE_W - POINT_W) {1'b0}}, est_visit};
  assign rd_visit_index = rd_right_q ? rd_base_q - span_index + 1'b1 + visit_index :
      rd_base_q + span_index - visit_index;
  assign wr_visit_index = wr_right_q ? wr_base_q - span_index + 1'b1 + visit_index :
      wr_base_q + span_index - visit_index;

  // FETCH ITEMS
  // 0 and 1 are the working entries, 2 to 5 and 6 to 9 the neighbours at
  // one to four indices in the direction of the center, 10 to 17 and 18 to
  // 25 the probe points by visit step.
  reg [CODE_W-1:0] rd_code_q[0:POINT_MAX-1];
  reg [RES_W-1:0] rd_res_q[0:POINT_MAX-1];
  reg [CODE_W-1:0] wr_code_q[0:POINT_MAX-1];
  reg [RES_W-1:0] wr_res_q[0:POINT_MAX-1];
  reg rd_up_q;
  reg wr_up_q;
  reg need;
  reg [CODE_W-1:0] fetch_index;
  reg is_wr;
  wire [CODE_W-1:0] nb_rd_step;
  wire [CODE_W-1:0] nb_wr_step;
  wire [ITEM_W-1:0] pt_rd_step;
  wire [ITEM_W-1:0] pt_wr_step;

  assign nb_rd_step = {{(CODE_W - ITEM_W) {1'b0}}, item - ITEM_NB_RD + 1'b1};
  assign nb_wr_step = {{(CODE_W - ITEM_W) {1'b0}}, item - ITEM_NB_WR + 1'b1};
  assign pt_rd_step = item - ITEM_PT_RD;
  assign pt_wr_step = item - ITEM_PT_WR;

  always @(*) begin
    need = 1'b0;
    fetch_index = work_rd_q;
    is_wr = 1'b0;
    item_visit_index = {CODE_W{1'b0}};
    if (item == ITEM_WORK_RD) begin
      need = rd_tracked;
    end else if (item == ITEM_WORK_WR) begin
      need = wr_tracked;
      fetch_index = work_wr_q;
      is_wr = 1'b1;
    end else if (item < ITEM_NB_WR) begin
      need = rd_tracked;
      fetch_index = rd_up_q ? work_rd_q + nb_rd_step : work_rd_q - nb_rd_step;
    end else if (item < ITEM_PT_RD) begin
      need = wr_tracked;
      fetch_index = wr_up_q ? work_wr_q + nb_wr_step : work_wr_q - nb_wr_step;
      is_wr = 1'b1;
    end else if (item < ITEM_PT_WR) begin
      item_visit_index = {{(CODE_W - ITEM_W) {1'b0}}, pt_rd_step};
      need = rd_probe_q && ({1'b0, pt_rd_step[POINT_CNT_W-1:0]} < {1'b0, points});
      fetch_index = rd_right_q ? rd_base_q - span_index + 1'b1 + item_visit_index :
          rd_base_q + span_index - item_visit_index;
    end else begin
      item_visit_index = {{(CODE_W - ITEM_W) {1'b0}}, pt_wr_step};
      need = wr_probe_q && (item <= ITEM_LAST) &&
          ({1'b0, pt_wr_step[POINT_CNT_W-1:0]} < {1'b0, points});
      fetch_index = wr_right_q ? wr_base_q - span_index + 1'b1 + item_visit_index :
          wr_base_q + span_index - item_visit_index;
      is_wr = 1'b1;
    end
  end

  // The index of an item is registered for its phase, which keeps the item
  // decode out of the neighbour compare. An item is held until its entry
  // returns, at least two cycles after the request.
  reg [CODE_W-1:0] fetch_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_index_q <= {CODE_W{1'b0}};
    end else begin
      fetch_index_q <= fetch_index;
    end
  end

  assign item_need  = need;
  assign item_index = fetch_index;
  assign item_wr    = is_wr;

  // DECISION STATE
  reg [CODE_W-1:0] rd_wcode_q;
  reg [CODE_W-1:0] wr_wcode_q;
  reg [PHASE_W-1:0] rd_wphase_q;
  reg [PHASE_W-1:0] wr_wphase_q;
  reg [PHASE_W-1:0] rd_center_q;
  reg [PHASE_W-1:0] wr_center_q;
  reg [PHASE_W-1:0] rd_dist_q;
  reg [PHASE_W-1:0] wr_dist_q;
  reg rd_found_q;
  reg wr_found_q;
  reg rd_err_q;
  reg wr_err_q;
  reg rd_move_q;
  reg wr_move_q;
  wire [PHASE_W-1:0] item_phase;
  wire [PHASE_W-1:0] rd_item_dist;
  wire [PHASE_W-1:0] wr_item_dist;
  wire nb_rd_last;
  wire nb_wr_last;
  wire nb_rd_taken;
  wire nb_wr_taken;

  assign item_phase   = phase_of(fetch_index_q, lk_residue);
  assign rd_item_dist = item_phase - rd_wphase_q;
  assign wr_item_dist = item_phase - wr_wphase_q;
  assign nb_rd_last   = item == ITEM_NB_RD + NEIGHBOUR_NUM - 1;
  assign nb_wr_last   = item == ITEM_NB_WR + NEIGHBOUR_NUM - 1;

  // NEIGHBOUR CHOICE
  // A neighbour counts only when its phase lies more than the hysteresis
  // beyond the working phase toward the center. A nearer one could never
  // win the move rule and would hold the code while the eye drifts away.
  function beyond;
    input [PHASE_W-1:0] distance;
    input up;
    input [HYST_W-1:0] hyst;
    reg signed [PHASE_W:0] dist_signed;
    reg signed [PHASE_W:0] hyst_signed;
    begin
      dist_signed = $signed({distance[PHASE_W-1], distance});
      hyst_signed = $signed({{(PHASE_W + 1 - HYST_W) {1'b0}}, hyst});
      beyond = up ? (dist_signed > hyst_signed) : (dist_signed < -hyst_signed);
    end
  endfunction

  assign nb_rd_taken = nb_rd_last || (lk_code != rd_wcode_q && beyond(
      rd_item_dist, rd_up_q, cfg_hyst
  ));
  assign nb_wr_taken = nb_wr_last || (lk_code != wr_wcode_q && beyond(
      wr_item_dist, wr_up_q, cfg_hyst
  ));

  // CENTER
  // The center is the left edge plus half the distance to the right edge
  // taken modulo a period, so an eye across the wrap keeps its center.
  // Half the width drops its lowest bit.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PHASE_W-1:0] rd_width;
  wire [PHASE_W-1:0] wr_width;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PHASE_W-1:0] rd_center_abs;
  wire [PHASE_W-1:0] wr_center_abs;

  assign rd_width = est_q[EDGE_RD_RIGHT*PHASE_W+:PHASE_W] - est_q[EDGE_RD_LEFT*PHASE_W+:PHASE_W];
  assign wr_width = est_q[EDGE_WR_RIGHT*PHASE_W+:PHASE_W] - est_q[EDGE_WR_LEFT*PHASE_W+:PHASE_W];
  assign rd_center_abs = est_q[EDGE_RD_LEFT*PHASE_W+:PHASE_W] + {1'b0, rd_width[PHASE_W-1:1]};
  assign wr_center_abs = est_q[EDGE_WR_LEFT*PHASE_W+:PHASE_W] + {1'b0, wr_width[PHASE_W-1:1]};

  wire [PHASE_W-1:0] rd_center_rel;
  wire [PHASE_W-1:0] wr_center_rel;

  assign rd_center_rel = rd_center_abs - rd_wphase_q;
  assign wr_center_rel = wr_center_abs - wr_wphase_q;

  // MOVE RULE
  // The neighbour wins when its distance to the center plus the
  // hysteresis is below the working distance, on integers without wrap.
  // Both sides are registered and compared a cycle later, which is too deep
  // for one cycle at 80 MHz. The decide pulse comes at least two cycles after
  // the last neighbour entry, so the registers have settled by then.
  function [PHASE_W+1:0] margin_of;
    input [PHASE_W-1:0] center;
    input [PHASE_W-1:0] distance;
    input [HYST_W-1:0] hyst;
    reg signed [PHASE_W:0] gap;
    reg [PHASE_W:0] gap_abs;
    begin
      gap = $signed({center[PHASE_W-1], center}) - $signed({distance[PHASE_W-1], distance});
      gap_abs = gap[PHASE_W] ? -gap : gap;
      margin_of = {1'b0, gap_abs} + {{(PHASE_W + 2 - HYST_W) {1'b0}}, hyst};
    end
  endfunction

  function [PHASE_W:0] reach_of;
    input [PHASE_W-1:0] center;
    begin
      reach_of = center[PHASE_W-1] ? -{1'b1, center} : {1'b0, center};
    end
  endfunction

  reg [PHASE_W+1:0] rd_margin_q;
  reg [PHASE_W+1:0] wr_margin_q;
  reg [PHASE_W:0] rd_reach_q;
  reg [PHASE_W:0] wr_reach_q;
  wire rd_better;
  wire wr_better;
  wire rd_reach;
  wire wr_reach;
  wire lane_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_margin_q <= {(PHASE_W + 2) {1'b0}};
      wr_margin_q <= {(PHASE_W + 2) {1'b0}};
      rd_reach_q  <= {(PHASE_W + 1) {1'b0}};
      wr_reach_q  <= {(PHASE_W + 1) {1'b0}};
    end else begin
      rd_margin_q <= margin_of(rd_center_q, rd_dist_q, cfg_hyst);
      wr_margin_q <= margin_of(wr_center_q, wr_dist_q, cfg_hyst);
      rd_reach_q  <= reach_of(rd_center_q);
      wr_reach_q  <= reach_of(wr_center_q);
    end
  end

  assign rd_better = rd_margin_q < {1'b0, rd_reach_q};
  assign wr_better = wr_margin_q < {1'b0, wr_reach_q};
  assign lane_err  = rd_err_q || wr_err_q;

  // PLAN AND FETCH RESULTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_q <= SPAN_MAX;
      reads_log_q <= {READS_LOG_W{1'b0}};
      work_rd_q <= {CODE_W{1'b0}};
      work_wr_q <= {CODE_W{1'b0}};
      rd_right_q <= 1'b0;
      wr_right_q <= 1'b0;
      rd_probe_q <= 1'b0;
      wr_probe_q <= 1'b0;
      rd_base_q <= {CODE_W{1'b0}};
      wr_base_q <= {CODE_W{1'b0}};
      rd_up_q <= 1'b0;
      wr_up_q <= 1'b0;
      rd_wcode_q <= {CODE_W{1'b0}};
      wr_wcode_q <= {CODE_W{1'b0}};
      rd_wphase_q <= {PHASE_W{1'b0}};
      wr_wphase_q <= {PHASE_W{1'b0}};
      rd_center_q <= {PHASE_W{1'b0}};
      wr_center_q <= {PHASE_W{1'b0}};
      rd_dist_q <= {PHASE_W{1'b0}};
      wr_dist_q <= {PHASE_W{1'b0}};
      rd_found_q <= 1'b0;
      wr_found_q <= 1'b0;
      rd_err_q <= 1'b0;
      wr_err_q <= 1'b0;
      rd_move_q <= 1'b0;
      wr_move_q <= 1'b0;
    end else if (plan_start) begin
      span_q <= cfg_span;
      reads_log_q <= cfg_reads_log;
      work_rd_q <= work_rd;
      work_wr_q <= work_wr;
      rd_right_q <= plan_rd_right;
      wr_right_q <= plan_wr_right;
      rd_probe_q <= plan_rd_want && rd_tracked;
      wr_probe_q <= plan_wr_want && wr_tracked;
      rd_found_q <= 1'b0;
      wr_found_q <= 1'b0;
      rd_err_q <= 1'b0;
      wr_err_q <= 1'b0;
      rd_move_q <= 1'b0;
      wr_move_q <= 1'b0;
    end else if (fetch_ack) begin
      // An error also stops the probe point lookups of its interpolator,
      // because its edge is not probed in this window.
      if (item == ITEM_WORK_RD) begin
        rd_wcode_q  <= lk_code;
        rd_wphase_q <= item_phase;
      end else if (item == ITEM_WORK_WR) begin
        wr_wcode_q  <= lk_code;
        wr_wphase_q <= item_phase;
      end else if (item < ITEM_NB_WR) begin
        if (!rd_found_q && nb_rd_taken) begin
          rd_found_q <= 1'b1;
          rd_dist_q  <= rd_item_dist;
        end
      end else if (item < ITEM_PT_RD) begin
        if (!wr_found_q && nb_wr_taken) begin
          wr_found_q <= 1'b1;
          wr_dist_q  <= wr_item_dist;
        end
      end
      if (lk_perr && is_wr) begin
        wr_err_q   <= 1'b1;
        wr_probe_q <= 1'b0;
      end else if (lk_perr) begin
        rd_err_q   <= 1'b1;
        rd_probe_q <= 1'b0;
      end
    end else if (center_calc) begin
      rd_base_q <= est_rd_plan[PHASE_W-1:STEP_SHIFT];
      wr_base_q <= est_wr_plan[PHASE_W-1:STEP_SHIFT];
      rd_center_q <= rd_center_rel;
      wr_center_q <= wr_center_rel;
      rd_up_q <= !rd_center_rel[PHASE_W-1];
      wr_up_q <= !wr_center_rel[PHASE_W-1];
    end else if (decide) begin
      rd_move_q <= rd_reach && !lane_err;
      wr_move_q <= wr_reach && !lane_err;
    end
  end

  // PERSISTENCE
  // An interpolator is decided only once after each window that gave one
  // of its edges a new slot, so a count of K stands for K estimates. A move
  // is made once the same move has been wanted in cfg_persist decisions in
  // a row. The count restarts after every move, and also when a parity
  // error holds the lane at that point.
  reg rd_new_q;
  reg wr_new_q;
  wire slot_rd;
  wire slot_wr;
  reg [PERSIST_W-1:0] rd_count_q;
  reg [PERSIST_W-1:0] wr_count_q;
  reg rd_dir_q;
  reg wr_dir_q;
  wire rd_want;
  wire wr_want;
  wire [PERSIST_W-1:0] rd_count_next;
  wire [PERSIST_W-1:0] wr_count_next;

  assign rd_want = rd_tracked && rd_better && rd_new_q;
  assign wr_want = wr_tracked && wr_better && wr_new_q;
  assign rd_count_next = !rd_want ? {PERSIST_W{1'b0}} :
      (rd_count_q != {PERSIST_W{1'b0}} && rd_dir_q == rd_up_q) ? rd_count_q + 1'b1 :
      {{(PERSIST_W - 1) {1'b0}}, 1'b1};
  assign wr_count_next = !wr_want ? {PERSIST_W{1'b0}} :
      (wr_count_q != {PERSIST_W{1'b0}} && wr_dir_q == wr_up_q) ? wr_count_q + 1'b1 :
      {{(PERSIST_W - 1) {1'b0}}, 1'b1};
  assign rd_reach = rd_want && rd_count_next >= cfg_persist;
  assign wr_reach = wr_want && wr_count_next >= cfg_persist;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_count_q <= {PERSIST_W{1'b0}};
      wr_count_q <= {PERSIST_W{1'b0}};
      rd_dir_q   <= 1'b0;
      wr_dir_q   <= 1'b0;
    end else if (arm) begin
      rd_count_q <= {PERSIST_W{1'b0}};
      wr_count_q <= {PERSIST_W{1'b0}};
      rd_dir_q   <= 1'b0;
      wr_dir_q   <= 1'b0;
    end else if (decide) begin
      if (rd_new_q || !rd_tracked) begin
        rd_count_q <= rd_reach ? {PERSIST_W{1'b0}} : rd_count_next;
        rd_dir_q   <= rd_up_q;
      end
      if (wr_new_q || !wr_tracked) begin
        wr_count_q <= wr_reach ? {PERSIST_W{1'b0}} : wr_count_next;
        wr_dir_q   <= wr_up_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_new_q <= 1'b0;
      wr_new_q <= 1'b0;
    end else if (arm || decide) begin
      rd_new_q <= 1'b0;
      wr_new_q <= 1'b0;
    end else begin
      rd_new_q <= rd_new_q || slot_rd;
      wr_new_q <= wr_new_q || slot_wr;
    end
  end

  // Probe point entries carry no reset, because they are written before use.
  always @(posedge clk) begin
    if (fetch_ack && item >= ITEM_PT_RD && item < ITEM_PT_WR) begin
      rd_code_q[pt_rd_step[POINT_W-1:0]] <= lk_code;
      rd_res_q[pt_rd_step[POINT_W-1:0]]  <= lk_residue;
    end
    if (fetch_ack && item >= ITEM_PT_WR && item <= ITEM_LAST) begin
      wr_code_q[pt_wr_step[POINT_W-1:0]] <= lk_code;
      wr_res_q[pt_wr_step[POINT_W-1:0]]  <= lk_residue;
    end
  end

  // POINT RESULTS AND WINDOW ESTIMATE
  wire [PHASE_W-1:0] rd_est;
  wire [PHASE_W-1:0] wr_est;
  wire rd_est_valid;
  wire wr_est_valid;

  pmr_track_probe u_probe (
      .clk           (clk),
      .rst_n         (rst_n),
      .reads_log     (reads_log_q),
      .points        (points),
      .visit         (visit),
      .rd_right      (rd_right_q),
      .wr_right      (wr_right_q),
      .rd_probe      (rd_probe_q),
      .wr_probe      (wr_probe_q),
      .rd_visit_index(rd_visit_index),
      .wr_visit_index(wr_visit_index),
      .rd_point_res  (rd_res_q[est_visit]),
      .wr_point_res  (wr_res_q[est_visit]),
      .plan_start    (plan_start),
      .point_clear   (point_clear),
      .collect       (collect),
      .tp_res_valid  (tp_res_valid),
      .tp_res_match  (tp_res_match),
      .tp_res_expired(tp_res_expired),
      .tp_res_pass   (tp_res_pass),
      .point_pass    (point_pass),
      .probe_begin   (probe_begin),
      .probe_wr      (probe_wr),
      .point_done    (point_done),
      .probe_end     (probe_end),
      .rd_est        (rd_est),
      .wr_est        (wr_est),
      .rd_est_valid  (rd_est_valid),
      .wr_est_valid  (wr_est_valid),
      .est_visit     (est_visit)
  );

  // ACCUMULATION
  wire est_we;
  wire [EDGE_W-1:0] est_edge;
  wire [PHASE_W-1:0] est_value;
  wire seed_rd;
  wire seed_wr;

  pmr_track_acc u_acc (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_acc     (cfg_acc),
      .arm         (arm),
      .hist_hold   (seed_rd || seed_wr),
      .armed       (armed_q),
      .rd_tracked  (rd_tracked),
      .wr_tracked  (wr_tracked),
      .rd_right    (rd_right_q),
      .wr_right    (wr_right_q),
      .work_rd     (work_rd),
      .work_wr     (work_wr),
      .rd_est      (rd_est),
      .wr_est      (wr_est),
      .rd_est_valid(rd_est_valid),
      .wr_est_valid(wr_est_valid),
      .est         (est_q),
      .acc_start   (acc_start),
      .acc_slot    (acc_slot),
      .acc_busy    (acc_busy),
      .est_we      (est_we),
      .est_edge    (est_edge),
      .est_value   (est_value),
      .slot_rd     (slot_rd),
      .slot_wr     (slot_wr),
      .trk_edge    (trk_edge)
  );

  // SEED OF A FRESH LANE
  // The edges of a lane armed in this preparation are centered on the
  // working phase, so its first decision keeps the code. An entry with a
  // parity error leaves the edges that arming took from the eye indices.
  wire [ CODE_W-1:0] rd_width_index;
  wire [ CODE_W-1:0] wr_width_index;
  wire [PHASE_W-1:0] rd_half_width;
  wire [PHASE_W-1:0] wr_half_width;

  assign rd_width_index = eye_rd_right - eye_rd_left;
  assign wr_width_index = eye_wr_right - eye_wr_left;
  assign rd_half_width = {1'b0, rd_width_index, {(STEP_SHIFT - 1) {1'b0}}};
  assign wr_half_width = {1'b0, wr_width_index, {(STEP_SHIFT - 1) {1'b0}}};
  assign seed_rd = fresh_q && fetch_ack && (item == ITEM_WORK_RD) && !lk_perr;
  assign seed_wr = fresh_q && fetch_ack && (item == ITEM_WORK_WR) && !lk_perr;

  // ESTIMATES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_q <= {(TRK_EDGE_NUM * PHASE_W) {1'b0}};
    end else if (arm) begin
      est_q[EDGE_RD_LEFT*PHASE_W+:PHASE_W] <= {eye_rd_left, {STEP_SHIFT{1'b0}}} - HALF_STEP_UNITS;
      est_q[EDGE_RD_RIGHT*PHASE_W+:PHASE_W] <= {eye_rd_right, {STEP_SHIFT{1'b0}}} + HALF_STEP_UNITS;
      est_q[EDGE_WR_LEFT*PHASE_W+:PHASE_W] <= {eye_wr_left, {STEP_SHIFT{1'b0}}} - HALF_STEP_UNITS;
      est_q[EDGE_WR_RIGHT*PHASE_W+:PHASE_W] <= {eye_wr_right, {STEP_SHIFT{1'b0}}} + HALF_STEP_UNITS;
    end else if (seed_rd) begin
      est_q[EDGE_RD_LEFT*PHASE_W+:PHASE_W]  <= item_phase - rd_half_width - HALF_STEP_UNITS;
      est_q[EDGE_RD_RIGHT*PHASE_W+:PHASE_W] <= item_phase + rd_half_width + HALF_STEP_UNITS;
    end else if (seed_wr) begin
      est_q[EDGE_WR_LEFT*PHASE_W+:PHASE_W]  <= item_phase - wr_half_width - HALF_STEP_UNITS;
      est_q[EDGE_WR_RIGHT*PHASE_W+:PHASE_W] <= item_phase + wr_half_width + HALF_STEP_UNITS;
    end else if (est_we) begin
      est_q[est_edge*PHASE_W+:PHASE_W] <= est_value;
    end
  end

  assign armed = armed_q;

  assign rd_move = rd_move_q;
  assign wr_move = wr_move_q;
  assign rd_target = rd_up_q ? work_rd_q + 1'b1 : work_rd_q - 1'b1;
  assign wr_target = wr_up_q ? work_wr_q + 1'b1 : work_wr_q - 1'b1;
  assign rd_probe = rd_probe_q;
  assign wr_probe = wr_probe_q;
  assign rd_points = points;
  assign wr_points = points;
  assign rd_point_code = rd_code_q[visit];
  assign wr_point_code = wr_code_q[visit];

endmodule
