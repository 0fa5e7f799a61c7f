// Write leveling of the four lanes in parallel.

module pmr_wl_engine (
    clk,
    rst_n,
    cfg_votes,
    cfg_confirm,
    cfg_sweep_first,
    cfg_sweep_count,
    cfg_retry_votes,
    wl_start,
    wl_lanes,
    wl_wide,
    wl_abort,
    wl_done,
    wl_ok,
    wl_edge,
    ev_wl_fail,
    wl_mv_valid,
    wl_mv_kind,
    wl_mv_target,
    wl_mv_abort,
    wl_mv_ready,
    mv_done,
    mv_err,
    st_settled,
    tp_cmd_valid,
    tp_cmd_op,
    tp_cmd_pat,
    tp_cmd_ready,
    tp_abort,
    tp_res_valid,
    tp_res_fbk,
    tp_idle
);

  `include "pmr_defs.vh"
  `include "pmr_lanes.vh"
  `include "pmr_trn_defs.vh"

  input clk;
  input rst_n;
  input [3:0] cfg_votes;
  input [3:0] cfg_confirm;
  input [CODE_W-1:0] cfg_sweep_first;
  input [7:0] cfg_sweep_count;
  input [3:0] cfg_retry_votes;  // votes of a widened run
  input wl_start;  // pulse
  input [LANE_NUM-1:0] wl_lanes;  // lanes of the next run
  input wl_wide;  // full circle with the retry votes
  input wl_abort;  // pulse
  output wl_done;  // pulse
  output [LANE_NUM-1:0] wl_ok;
  output [LANE_NUM*CODE_W-1:0] wl_edge;
  output ev_wl_fail;  // pulse
  // MOVES
  output [PI_NUM-1:0] wl_mv_valid;
  output [PI_NUM*MV_KIND_W-1:0] wl_mv_kind;
  output [PI_NUM*CODE_W-1:0] wl_mv_target;
  output [PI_NUM-1:0] wl_mv_abort;  // pulse
  input [PI_NUM-1:0] wl_mv_ready;
  input [PI_NUM-1:0] mv_done;
  input [PI_NUM-1:0] mv_err;
  input [PI_NUM-1:0] st_settled;
  // COMMAND PORT
  output tp_cmd_valid;
  output [TRN_OP_W-1:0] tp_cmd_op;
  output [TRN_PAT_W-1:0] tp_cmd_pat;
  input tp_cmd_ready;
  output tp_abort;
  input [LANE_NUM-1:0] tp_res_valid;
  input [LANE_NUM-1:0] tp_res_fbk;
  input tp_idle;

  // WIDTHS AND CONSTANTS
  localparam VOTE_W = 4;
  localparam ISSUE_W = 5;
  localparam RUN_W = 8;
  localparam PAT_SEL_W = 2;
  localparam [CODE_W-1:0] QUARTER = 7'd32;  // write DQ offset from write DQS
  localparam [LANE_NUM-1:0] ALL_LANES = {LANE_NUM{1'b1}};
  localparam [PI_NUM-1:0] WDQ_MASK = lane_pi_mask(PI_OFS_WDQ, ALL_LANES);

  // SETTINGS, taken at start
  reg [VOTE_W-1:0] votes_q;
  reg [VOTE_W-1:0] confirm_q;
  reg [LANE_NUM-1:0] lanes_q;
  wire load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      votes_q   <= {VOTE_W{1'b0}};
      confirm_q <= {VOTE_W{1'b0}};
      lanes_q   <= {LANE_NUM{1'b0}};
    end else if (load) begin
      votes_q   <= wl_wide ? cfg_retry_votes : cfg_votes;
      confirm_q <= cfg_confirm;
      lanes_q   <= wl_lanes;
    end
  end

  // SWEEP
  // The sweep is bracketed by WL_ENTER and WL_EXIT. The first point of a
  // partial sweep has no predecessor, so it can never be an edge.
  wire idle;
  wire collect;
  wire abort_take;
  wire abort_wait;
  wire abort_done;
  wire cmd_clear_mpr;
  wire cmd_clear_wl;
  wire cmd_enter;
  wire cmd_exit;
  wire move_start;
  wire move_final;
  wire [CODE_W-1:0] sweep_target;
  wire final_wait;
  wire moves_busy;
  wire [LANE_NUM-1:0] point_vote;
  wire [LANE_NUM-1:0] lane_found;
  wire [LANE_NUM*CODE_W-1:0] lane_edge;
  // OUTPUTS FOR THE EYE TRAINER ONLY
  /* verilator lint_off UNUSEDSIGNAL */
  wire paused;
  wire pause;
  wire cmd_point;
  wire cmd_first;
  wire [PAT_SEL_W-1:0] pat_sel;
  wire search_done;
  wire [LANE_NUM*CODE_W-1:0] lane_stop;
  /* verilator lint_on UNUSEDSIGNAL */

  pmr_sweep_seq #(
      .LEAD_ZERO  (1),
      .POST_SEARCH(0)
  ) u_sweep (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (wl_start),
      .bracket        (1'b1),
      .wide           (wl_wide),
      .slice          (8'd0),
      .slice_cycles   (11'd0),
      .resume         (1'b0),
      .abort          (wl_abort),
      .cfg_sweep_first(cfg_sweep_first),
      .cfg_sweep_count(cfg_sweep_count),
      .cmd_total      ({{(ISSUE_W - VOTE_W) {1'b0}}, votes_q}),
      .cmd_ready      (tp_cmd_ready),
      .tp_idle        (tp_idle),
      .moves_busy     (moves_busy),
      .post_busy      (1'b0),
      .post_done      (1'b0),
      .rec_bits       (point_vote),
      .min_len        ({{(RUN_W - VOTE_W) {1'b0}}, confirm_q}),
      .idle           (idle),
      .load           (load),
      .collect        (collect),
      .paused         (paused),
      .pause          (pause),
      .abort_take     (abort_take),
      .abort_wait     (abort_wait),
      .abort_done     (abort_done),
      .cmd_valid      (tp_cmd_valid),
      .cmd_clear_mpr  (cmd_clear_mpr),
      .cmd_clear_wl   (cmd_clear_wl),
      .cmd_enter      (cmd_enter),
      .cmd_exit       (cmd_exit),
      .cmd_point      (cmd_point),
      .cmd_first      (cmd_first),
      .pat_sel        (pat_sel),
      .move_start     (move_start),
      .move_final     (move_final),
      .sweep_target   (sweep_target),
      .final_wait     (final_wait),
      .search_done    (search_done),
      .found          (lane_found),
      .run_left       (lane_edge),
      .run_right      (lane_stop)
  );

  // COMMANDS
  reg [TRN_OP_W-1:0] cmd_op;

  always @(*) begin
    if (cmd_clear_mpr) begin
      cmd_op = OP_MPR_EXIT;
    end else if (cmd_clear_wl || cmd_exit) begin
      cmd_op = OP_WL_EXIT;
    end else if (cmd_enter) begin
      cmd_op = OP_WL_ENTER;
    end else begin
      cmd_op = OP_WL_PULSE;
    end
  end

  assign tp_cmd_op  = cmd_op;
  assign tp_cmd_pat = {TRN_PAT_W{1'b0}};
  assign tp_abort   = idle || abort_wait;

  // VOTES
  reg [LANE_NUM*VOTE_W-1:0] ones_q;

  genvar lane;
  generate
    for (lane = 0; lane < LANE_NUM; lane = lane + 1) begin : g_vote
      wire [VOTE_W-1:0] ones;

      assign ones = ones_q[lane*VOTE_W+:VOTE_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ones_q[lane*VOTE_W+:VOTE_W] <= {VOTE_W{1'b0}};
        end else if (move_start) begin
          ones_q[lane*VOTE_W+:VOTE_W] <= {VOTE_W{1'b0}};
        end else if (tp_res_valid[lane] && tp_res_fbk[lane] && collect) begin
          ones_q[lane*VOTE_W+:VOTE_W] <= ones + 1'b1;
        end
      end

      // More than half of the pulses must have seen a 1.
      assign point_vote[lane] = ({ones, 1'b0} > {1'b0, votes_q});
    end
  endgenerate

  // MOVES
  // Sweep points move write DQS only, the final moves both write
  // interpolators of the lanes in the run.
  wire [PI_NUM-1:0] wdqs_run;
  wire [PI_NUM-1:0] wdq_run;
  wire [PI_NUM-1:0] move_mask;
  wire [PI_NUM*CODE_W-1:0] final_target;
  wire [LANE_NUM-1:0] lane_err;
  wire [LANE_NUM-1:0] lane_ok;
  wire final_end;
  wire final_done;

  assign wdqs_run  = lane_pi_mask(PI_OFS_WDQS, lanes_q);
  assign wdq_run   = lane_pi_mask(PI_OFS_WDQ, lanes_q);
  assign move_mask = move_final ? (wdqs_run | wdq_run) : wdqs_run;

  genvar pi;
  generate
    for (pi = 0; pi < PI_NUM; pi = pi + 1) begin : g_target
      if (pi < LANE_NUM * PI_PER_LANE) begin : g_lane
        wire [CODE_W-1:0] edge_index;

        assign edge_index = lane_edge[(pi/PI_PER_LANE)*CODE_W+:CODE_W];
        assign final_target[pi*CODE_W+:CODE_W] = WDQ_MASK[pi] ? edge_index + QUARTER : edge_index;
      end else begin : g_ckca
        assign final_target[pi*CODE_W+:CODE_W] = {CODE_W{1'b0}};
      end
    end
  endgenerate

  pmr_lane_moves u_moves (
      .clk         (clk),
      .rst_n       (rst_n),
      .err_clear   (load),
      .lanes       (lanes_q),
      .move_start  (move_start),
      .move_final  (move_final),
      .hold        (1'b0),
      .move_mask   (move_mask),
      .sweep_target(sweep_target),
      .final_target(final_target),
      .lane_found  (lane_found),
      .final_wait  (final_wait),
      .final_end   (final_end),
      .final_done  (final_done),
      .final_fail  (ev_wl_fail),
      .lane_err    (lane_err),
      .lane_ok     (lane_ok),
      .moves_busy  (moves_busy),
      .abort_take  (abort_take),
      .abort_wait  (abort_wait),
      .mv_valid    (wl_mv_valid),
      .mv_kind     (wl_mv_kind),
      .mv_target   (wl_mv_target),
      .mv_abort    (wl_mv_abort),
      .mv_ready    (wl_mv_ready),
      .mv_done     (mv_done),
      .mv_err      (mv_err),
      .st_settled  (st_settled)
  );

  assign wl_done = final_done || abort_done;

  // LANE OUTCOME
  // Lanes outside the run keep their results.
  reg [LANE_NUM*CODE_W-1:0] edge_q;
  reg [LANE_NUM-1:0] ok_q;
  reg [LANE_NUM*CODE_W-1:0] edge_out_q;

  generate
    for (lane = 0; lane < LANE_NUM; lane = lane + 1) begin : g_outcome
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          edge_q[lane*CODE_W+:CODE_W] <= {CODE_W{1'b0}};
          ok_q[lane] <= 1'b0;
          edge_out_q[lane*CODE_W+:CODE_W] <= {CODE_W{1'b0}};
        end else begin
          if (move_final) begin
            edge_q[lane*CODE_W+:CODE_W] <= (lane_found[lane] && !lane_err[lane]) ?
                lane_edge[lane*CODE_W+:CODE_W] : {CODE_W{1'b0}};
          end
          if (final_end && lanes_q[lane]) begin
            ok_q[lane] <= lane_ok[lane];
            edge_out_q[lane*CODE_W+:CODE_W] <= edge_q[lane*CODE_W+:CODE_W];
          end
        end
      end
    end
  endgenerate

  assign wl_ok   = ok_q;
  assign wl_edge = edge_out_q;

endmodule
