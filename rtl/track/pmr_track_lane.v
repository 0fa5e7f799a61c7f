// Edge estimates, edge history and move decisions of one lane.

module pmr_track_lane (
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

  input clk;
  input rst_n;
  // SETTINGS, as they act
  input [SPAN_W-1:0] cfg_span;
  input cfg_two_reads;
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
  localparam signed [AREA_W-1:0] ROUND_ONE_READ = 30'sd64;
  localparam signed [AREA_W-1:0] ROUND_TWO_READS = 30'sd128;
  localparam [MSUM_W:0] BITS_ONE_READ = 9'd64;
  localparam [MSUM_W:0] BITS_TWO_READS = 9'd128;
  localparam signed [EDGE_REG_W+1:0] FIELD_MAX = 10'sd127;
  localparam signed [EDGE_REG_W+1:0] FIELD_MIN = -10'sd128;

  // PHASE OF AN ENTRY
  function [PHASE_W-1:0] phase_of;
    input [CODE_W-1:0] index;
    input [RES_W-1:0] residue;
    begin
      phase_of = {index, {STEP_SHIFT{1'b0}}} +
          {{(PHASE_W - RES_W - RES_SHIFT) {residue[RES_W-1]}}, residue, {RES_SHIFT{1'b0}}};
    end
  endfunction

  // ARMING
  reg armed_q;
  reg fresh_q;  // armed in this preparation
  reg [TRK_EDGE_NUM*PHASE_W-1:0] est_q;  // edge estimates, by EDGE_*
  reg [TRK_EDGE_NUM*HIST_NUM-1:0] hist_valid_q;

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
  reg two_reads_q;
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
  wire [CODE_W-1:0] span_index;
  wire [CODE_W-1:0] visit_index;
  reg  [CODE_W-1:0] item_visit_index;
  wire [CODE_W-1:0] rd_visit_index;
  wire [CODE_W-1:0] wr_visit_index;

  assign span_index = {{(CODE_W - SPAN_W) {1'b0}}, span_q};
  assign visit_index = {{(CODE_W - POINT_W) {1'b0}}, visit};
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

  assign item_phase = phase_of(fetch_index_q, lk_residue);
  assign rd_item_dist = item_phase - rd_wphase_q;
  assign wr_item_dist = item_phase - wr_wphase_q;
  assign nb_rd_last = item == ITEM_NB_RD + NEIGHBOUR_NUM - 1;
  assign nb_wr_last = item == ITEM_NB_WR + NEIGHBOUR_NUM - 1;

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

  assign nb_rd_taken = nb_rd_last ||
      (lk_code != rd_wcode_q && beyond(rd_item_dist, rd_up_q, cfg_hyst));
  assign nb_wr_taken = nb_wr_last ||
      (lk_code != wr_wcode_q && beyond(wr_item_dist, wr_up_q, cfg_hyst));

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
      two_reads_q <= 1'b0;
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
      two_reads_q <= cfg_two_reads;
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
      rd_move_q <= rd_tracked && !lane_err && rd_better;
      wr_move_q <= wr_tracked && !lane_err && wr_better;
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

  // POINT RESULTS
  // An expired read is left out of the pass fraction, so only the reads
  // whose burst arrived are counted.
  reg [MSUM_W-1:0] msum_q;
  reg [TRK_READS_W-1:0] arrived_q;
  reg pass_q;
  reg got_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msum_q <= {MSUM_W{1'b0}};
      arrived_q <= {TRK_READS_W{1'b0}};
      pass_q <= 1'b0;
      got_q <= 1'b0;
    end else if (point_clear) begin
      msum_q <= {MSUM_W{1'b0}};
      arrived_q <= {TRK_READS_W{1'b0}};
      pass_q <= 1'b1;
      got_q <= 1'b0;
    end else if (collect && tp_res_valid) begin
      pass_q <= pass_q && tp_res_pass;
      got_q  <= 1'b1;
      if (!tp_res_expired) begin
        msum_q <= msum_q + {{(MSUM_W - MATCH_W) {1'b0}}, tp_res_match};
        arrived_q <= arrived_q + 1'b1;
      end
    end
  end

  assign point_pass = pass_q && got_q;

  // WINDOW ESTIMATE
  // Each point after the first adds the trapezoid between it and the point
  // visited before it, the sum of their chance-corrected counts times the
  // inward distance between them.
  reg probe_wr_q;
  reg probe_on_q;
  reg [PHASE_W-1:0] x_first_q;
  reg [PHASE_W-1:0] x_prev_q;
  reg [GAIN_W-1:0] gain_prev_q;
  reg [GAIN_W:0] gain_sum_q;
  reg signed [PHASE_W:0] delta_q;
  reg product_en_q;
  reg signed [AREA_W-1:0] area_q;
  reg [1:0] end_q;
  reg [PHASE_W-1:0] rd_est_q;
  reg [PHASE_W-1:0] wr_est_q;
  reg rd_est_valid_q;
  reg wr_est_valid_q;
  reg lost_q;  // a point of the probe had every read expired
  wire probe_right;
  wire [CODE_W-1:0] x_index;
  wire [RES_W-1:0] x_residue;
  wire [PHASE_W-1:0] x_now;
  wire [PHASE_W-1:0] x_step;
  wire signed [PHASE_W:0] x_step_signed;
  wire [MSUM_W:0] bits_all;
  wire [MSUM_W:0] msum_twice;
  // The corrected count is at most 128, and phases are kept modulo 2^16.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MSUM_W:0] gain_wide;
  wire signed [AREA_W-1:0] area_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GAIN_W-1:0] gain;
  wire point_take;
  wire point_lost;
  wire signed [AREA_W-1:0] product;
  wire signed [AREA_W-1:0] area_round;
  wire [PHASE_W-1:0] area_units;
  wire [PHASE_W-1:0] est_new;

  assign probe_right = probe_wr_q ? wr_right_q : rd_right_q;
  assign x_index = probe_wr_q ? wr_visit_index : rd_visit_index;
  assign x_residue = probe_wr_q ? wr_res_q[visit] : rd_res_q[visit];
  assign x_now = phase_of(x_index, x_residue);
  assign x_step = x_prev_q - x_now;
  assign x_step_signed = $signed({x_step[PHASE_W-1], x_step});
  // A point with one of its two reads expired counts in the scale of two
  // reads, so its single-read count is doubled.
  assign bits_all = (arrived_q == 2'd2) ? BITS_TWO_READS :
      (arrived_q == 2'd1) ? BITS_ONE_READ : {(MSUM_W + 1) {1'b0}};
  assign msum_twice = {msum_q, 1'b0};
  assign gain_wide = (msum_twice > bits_all) ? msum_twice - bits_all : {(MSUM_W + 1) {1'b0}};
  assign gain = (two_reads_q && arrived_q == 2'd1) ? {gain_wide[GAIN_W-2:0], 1'b0} :
      gain_wide[GAIN_W-1:0];
  assign point_lost = arrived_q == {TRK_READS_W{1'b0}};
  assign point_take = point_done && probe_on_q && ({1'b0, visit} < points);
  assign product = $signed({1'b0, gain_sum_q}) * delta_q;
  assign area_round = area_q + (two_reads_q ? ROUND_TWO_READS : ROUND_ONE_READ);
  assign area_shifted = two_reads_q ? (area_round >>> (SHIFT_ONE_READ + 1)) :
      (area_round >>> SHIFT_ONE_READ);
  assign area_units = area_shifted[PHASE_W-1:0];
  assign est_new = probe_right ? x_first_q + area_units : x_first_q - area_units;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_wr_q <= 1'b0;
      probe_on_q <= 1'b0;
      lost_q <= 1'b0;
      x_first_q <= {PHASE_W{1'b0}};
      x_prev_q <= {PHASE_W{1'b0}};
      gain_prev_q <= {GAIN_W{1'b0}};
      gain_sum_q <= {(GAIN_W + 1) {1'b0}};
      delta_q <= {(PHASE_W + 1) {1'b0}};
      product_en_q <= 1'b0;
      area_q <= {AREA_W{1'b0}};
      end_q <= 2'b00;
      rd_est_q <= {PHASE_W{1'b0}};
      wr_est_q <= {PHASE_W{1'b0}};
      rd_est_valid_q <= 1'b0;
      wr_est_valid_q <= 1'b0;
    end else begin
      product_en_q <= point_take && (visit != {POINT_W{1'b0}});
      end_q <= {end_q[0], probe_end};
      if (probe_begin) begin
        probe_wr_q <= probe_wr;
        probe_on_q <= probe_wr ? wr_probe_q : rd_probe_q;
        area_q <= {AREA_W{1'b0}};
        lost_q <= 1'b0;
      end else begin
        if (product_en_q) begin
          area_q <= area_q + product;
        end
        if (point_take && point_lost) begin
          lost_q <= 1'b1;
        end
      end
      if (point_take) begin
        x_prev_q <= x_now;
        gain_prev_q <= gain;
        gain_sum_q <= {1'b0, gain_prev_q} + {1'b0, gain};
        delta_q <= probe_right ? -x_step_signed : x_step_signed;
        if (visit == {POINT_W{1'b0}}) begin
          x_first_q <= x_now;
        end
      end
      if (plan_start) begin
        rd_est_valid_q <= 1'b0;
        wr_est_valid_q <= 1'b0;
      end else if (end_q[1] && probe_wr_q) begin
        wr_est_q <= est_new;
        wr_est_valid_q <= probe_on_q && !lost_q;
      end else if (end_q[1]) begin
        rd_est_q <= est_new;
        rd_est_valid_q <= probe_on_q && !lost_q;
      end
    end
  end

  // ACCUMULATION
  localparam ACC_STATE_W = 4;
  localparam ACC_IDLE = 4'd0;
  localparam ACC_WRITE = 4'd1;  // this window's slot
  localparam ACC_READ = 4'd2;  // one slot per cycle
  localparam ACC_TAIL = 4'd3;  // last read data
  localparam ACC_MUL = 4'd4;  // radix-4 multiply, two reciprocal bits a cycle
  localparam ACC_ADD = 4'd5;
  localparam ACC_FIELD = 4'd6;  // TRK_EDGE field
  localparam ACC_LOAD = 4'd7;  // multiplier operands
  localparam ACC_DRAIN = 4'd8;  // last slot difference
  localparam MUL_STEPS = (RECIP_W + 1) / 2;
  localparam LOW_W = 2 * MUL_STEPS;  // product bits shifted out
  localparam HIGH_W = MEAN_W + 3;  // partial sum, up to four times the sum
  localparam MUL_COUNT_W = 4;
  localparam RAM_ADDR_W = EDGE_W + HIST_W;
  localparam [EDGE_W-1:0] EDGE_LAST = 2'd3;

  reg [ACC_STATE_W-1:0] acc_state_q;
  reg [EDGE_W-1:0] acc_edge_q;
  reg [HIST_W-1:0] acc_slot_q;
  reg [ACC_W-1:0] acc_depth_q;
  reg [ACC_W-1:0] acc_read_q;
  reg [ACC_W-1:0] acc_count_q;
  reg signed [MEAN_W-1:0] acc_sum_q;
  reg read_pend_q;
  reg read_valid_q;
  // The slot difference is registered before the sum, because the estimate
  // select, the subtract and the sum do not fit one cycle at 80 MHz.
  reg [PHASE_W-1:0] diff_q;
  reg diff_valid_q;
  // The sum times the reciprocal is too deep for one cycle at 80 MHz, so
  // the product is built two reciprocal bits a cycle. The partial sum is
  // shifted right each cycle, which keeps its adder narrow.
  reg [HIGH_W-1:0] prod_high_q;
  reg [LOW_W-1:0] prod_low_q;
  reg [HIGH_W-1:0] sum3_q;
  reg [RECIP_W:0] recip_q;
  reg [MUL_COUNT_W-1:0] mul_count_q;
  wire [HIGH_W-1:0] sum_ext;
  wire [HIGH_W-1:0] mul_term;
  wire [HIGH_W-1:0] prod_next;
  reg [TRK_EDGE_NUM*EDGE_REG_W-1:0] field_q;
  wire edge_wr;
  wire edge_tracked;
  wire [PHASE_W-1:0] edge_est;
  wire new_valid;
  wire [PHASE_W-1:0] new_est;
  wire [HIST_W-1:0] read_slot;
  wire [RAM_ADDR_W-1:0] ram_addr;
  wire ram_we;
  wire [PHASE_W-1:0] ram_rdata;
  wire [PHASE_W-1:0] slot_diff;
  wire [RECIP_W-1:0] recip;
  wire read_last;
  // Only the rounded phase bits of the mean and the field are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PHASE_W:0] field_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PHASE_W-1:0] mean_units;
  wire [CODE_W-1:0] edge_work;
  wire [PHASE_W-1:0] field_diff;
  wire signed [EDGE_REG_W+1:0] field_shifted;
  wire [EDGE_REG_W-1:0] field_value;

  assign edge_wr = acc_edge_q[1];
  assign edge_tracked = edge_wr ? wr_tracked : rd_tracked;
  assign edge_est = est_q[acc_edge_q*PHASE_W+:PHASE_W];
  assign new_valid = edge_wr ? wr_est_valid_q && (wr_right_q == acc_edge_q[0]) :
      rd_est_valid_q && (rd_right_q == acc_edge_q[0]);
  assign new_est = edge_wr ? wr_est_q : rd_est_q;
  assign read_slot = acc_slot_q - acc_read_q[HIST_W-1:0];
  assign ram_addr = (acc_state_q == ACC_WRITE) ? {acc_edge_q, acc_slot_q} : {acc_edge_q, read_slot};
  assign ram_we = (acc_state_q == ACC_WRITE) && edge_tracked;
  assign slot_diff = ram_rdata - edge_est;
  assign read_last = acc_read_q == acc_depth_q - 1'b1;
  assign recip = recip_of(acc_count_q);
  assign sum_ext = {{(HIGH_W - MEAN_W) {acc_sum_q[MEAN_W-1]}}, acc_sum_q};
  assign mul_term = (recip_q[1:0] == 2'd3) ? sum3_q :
      (recip_q[1:0] == 2'd2) ? {sum_ext[HIGH_W-2:0], 1'b0} :
      (recip_q[1:0] == 2'd1) ? sum_ext : {HIGH_W{1'b0}};
  assign prod_next = prod_high_q + mul_term;

  // Product bits 31:16, rounded at bit 15
  assign mean_units = {prod_high_q[PHASE_W-LOW_W+RECIP_SHIFT-1:0], prod_low_q[LOW_W-1:RECIP_SHIFT]} +
      {{(PHASE_W - 1) {1'b0}}, prod_low_q[RECIP_SHIFT-1]};
  assign edge_work = edge_wr ? work_wr : work_rd;
  assign field_diff = edge_est - {edge_work, {STEP_SHIFT{1'b0}}};
  assign field_sum = $signed({field_diff[PHASE_W-1], field_diff}) + 17'sd64;
  assign field_shifted = field_sum[PHASE_W:QUARTER_SHIFT];
  assign field_value = (field_shifted > FIELD_MAX) ? FIELD_MAX[EDGE_REG_W-1:0] :
      (field_shifted < FIELD_MIN) ? FIELD_MIN[EDGE_REG_W-1:0] : field_shifted[EDGE_REG_W-1:0];

  pmr_track_ram #(
      .ADDR_W(RAM_ADDR_W),
      .DATA_W(PHASE_W)
  ) u_history (
      .clk      (clk),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(new_est),
      .ram_rdata(ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_state_q <= ACC_IDLE;
      acc_edge_q <= {EDGE_W{1'b0}};
      acc_slot_q <= {HIST_W{1'b0}};
      acc_depth_q <= ACC_MAX;
      acc_read_q <= {ACC_W{1'b0}};
      acc_count_q <= {ACC_W{1'b0}};
      acc_sum_q <= {MEAN_W{1'b0}};
      read_pend_q <= 1'b0;
      read_valid_q <= 1'b0;
      diff_q <= {PHASE_W{1'b0}};
      diff_valid_q <= 1'b0;
      prod_high_q <= {HIGH_W{1'b0}};
      prod_low_q <= {LOW_W{1'b0}};
      sum3_q <= {HIGH_W{1'b0}};
      recip_q <= {(RECIP_W + 1) {1'b0}};
      mul_count_q <= {MUL_COUNT_W{1'b0}};
      field_q <= {(TRK_EDGE_NUM * EDGE_REG_W) {1'b0}};
    end else begin
      read_pend_q  <= acc_state_q == ACC_READ;
      read_valid_q <= hist_valid_q[ram_addr];
      diff_q <= slot_diff;
      diff_valid_q <= read_pend_q && read_valid_q;
      if (diff_valid_q) begin
        acc_sum_q   <= acc_sum_q + {{(MEAN_W - PHASE_W) {diff_q[PHASE_W-1]}}, diff_q};
        acc_count_q <= acc_count_q + 1'b1;
      end
      case (acc_state_q)
        ACC_IDLE: begin
          if (acc_start) begin
            acc_edge_q  <= {EDGE_W{1'b0}};
            acc_slot_q  <= acc_slot;
            acc_depth_q <= cfg_acc;
            acc_state_q <= ACC_WRITE;
          end
        end
        ACC_WRITE: begin
          acc_read_q  <= {ACC_W{1'b0}};
          acc_sum_q   <= {MEAN_W{1'b0}};
          acc_count_q <= {ACC_W{1'b0}};
          acc_state_q <= edge_tracked ? ACC_READ : ACC_FIELD;
        end
        ACC_READ: begin
          acc_read_q <= acc_read_q + 1'b1;
          if (read_last) begin
            acc_state_q <= ACC_TAIL;
          end
        end
        ACC_TAIL: begin
          acc_state_q <= ACC_DRAIN;
        end
        ACC_DRAIN: begin
          acc_state_q <= ACC_LOAD;
        end
        ACC_LOAD: begin
          sum3_q <= sum_ext + {sum_ext[HIGH_W-2:0], 1'b0};
          recip_q <= {1'b0, recip};
          mul_count_q <= MUL_STEPS[MUL_COUNT_W-1:0];
          prod_high_q <= {HIGH_W{1'b0}};
          prod_low_q <= {LOW_W{1'b0}};
          acc_state_q <= ACC_MUL;
        end
        ACC_MUL: begin
          prod_high_q <= {{2{prod_next[HIGH_W-1]}}, prod_next[HIGH_W-1:2]};
          prod_low_q <= {prod_next[1:0], prod_low_q[LOW_W-1:2]};
          recip_q <= {2'b00, recip_q[RECIP_W:2]};
          mul_count_q <= mul_count_q - 1'b1;
          if (mul_count_q == 4'd1) begin
            acc_state_q <= ACC_ADD;
          end
        end
        ACC_ADD: begin
          acc_state_q <= ACC_FIELD;
        end
        ACC_FIELD: begin
          if (armed_q) begin
            field_q[acc_edge_q*EDGE_REG_W+:EDGE_REG_W] <= field_value;
          end
          acc_edge_q  <= acc_edge_q + 1'b1;
          acc_state_q <= (acc_edge_q == EDGE_LAST) ? ACC_IDLE : ACC_WRITE;
        end
        default: begin
          acc_state_q <= ACC_IDLE;
        end
      endcase
    end
  end

  // SEED OF A FRESH LANE
  // The edges of a lane armed in this preparation are centered on the
  // working phase, so its first decision keeps the code. An entry with a
  // parity error leaves the edges that arming took from the eye indices.
  wire [CODE_W-1:0] rd_width_index;
  wire [CODE_W-1:0] wr_width_index;
  wire [PHASE_W-1:0] rd_half_width;
  wire [PHASE_W-1:0] wr_half_width;
  wire seed_rd;
  wire seed_wr;

  assign rd_width_index = eye_rd_right - eye_rd_left;
  assign wr_width_index = eye_wr_right - eye_wr_left;
  assign rd_half_width = {1'b0, rd_width_index, {(STEP_SHIFT - 1) {1'b0}}};
  assign wr_half_width = {1'b0, wr_width_index, {(STEP_SHIFT - 1) {1'b0}}};
  assign seed_rd = fresh_q && fetch_ack && (item == ITEM_WORK_RD) && !lk_perr;
  assign seed_wr = fresh_q && fetch_ack && (item == ITEM_WORK_WR) && !lk_perr;

  // ESTIMATES AND HISTORY FLAGS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_q <= {(TRK_EDGE_NUM * PHASE_W) {1'b0}};
      hist_valid_q <= {(TRK_EDGE_NUM * HIST_NUM) {1'b0}};
    end else if (arm) begin
      est_q[EDGE_RD_LEFT*PHASE_W+:PHASE_W] <= {eye_rd_left, {STEP_SHIFT{1'b0}}} - HALF_STEP_UNITS;
      est_q[EDGE_RD_RIGHT*PHASE_W+:PHASE_W] <= {eye_rd_right, {STEP_SHIFT{1'b0}}} + HALF_STEP_UNITS;
      est_q[EDGE_WR_LEFT*PHASE_W+:PHASE_W] <= {eye_wr_left, {STEP_SHIFT{1'b0}}} - HALF_STEP_UNITS;
      est_q[EDGE_WR_RIGHT*PHASE_W+:PHASE_W] <= {eye_wr_right, {STEP_SHIFT{1'b0}}} + HALF_STEP_UNITS;
      hist_valid_q <= {(TRK_EDGE_NUM * HIST_NUM) {1'b0}};
    end else if (seed_rd) begin
      est_q[EDGE_RD_LEFT*PHASE_W+:PHASE_W]  <= item_phase - rd_half_width - HALF_STEP_UNITS;
      est_q[EDGE_RD_RIGHT*PHASE_W+:PHASE_W] <= item_phase + rd_half_width + HALF_STEP_UNITS;
    end else if (seed_wr) begin
      est_q[EDGE_WR_LEFT*PHASE_W+:PHASE_W]  <= item_phase - wr_half_width - HALF_STEP_UNITS;
      est_q[EDGE_WR_RIGHT*PHASE_W+:PHASE_W] <= item_phase + wr_half_width + HALF_STEP_UNITS;
    end else begin
      if (acc_state_q == ACC_WRITE && edge_tracked) begin
        hist_valid_q[{acc_edge_q, acc_slot_q}] <= new_valid;
      end
      if (acc_state_q == ACC_ADD && acc_count_q != {ACC_W{1'b0}}) begin
        est_q[acc_edge_q*PHASE_W+:PHASE_W] <= edge_est + mean_units;
      end
    end
  end

  assign acc_busy = acc_state_q != ACC_IDLE;
  assign trk_edge = field_q;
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
