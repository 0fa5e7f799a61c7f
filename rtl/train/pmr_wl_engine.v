// Write leveling of the four lanes in parallel.

module pmr_wl_engine (
    clk,
    rst_n,
    cfg_votes,
    cfg_confirm,
    cfg_sweep_first,
    cfg_sweep_count,
    wl_start,
    wl_done,
    wl_ok,
    wl_edge,
    ev_wl_fail,
    wl_mv_valid,
    wl_mv_kind,
    wl_mv_target,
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
  `include "pmr_trn_defs.vh"

  input clk;
  input rst_n;
  input [3:0] cfg_votes;
  input [3:0] cfg_confirm;
  input [CODE_W-1:0] cfg_sweep_first;
  input [7:0] cfg_sweep_count;
  input wl_start;  // pulse
  output wl_done;  // pulse
  output [LANE_NUM-1:0] wl_ok;
  output [LANE_NUM*CODE_W-1:0] wl_edge;
  output ev_wl_fail;  // pulse
  // MOVES
  output [PI_NUM-1:0] wl_mv_valid;
  output [PI_NUM*MV_KIND_W-1:0] wl_mv_kind;
  output [PI_NUM*CODE_W-1:0] wl_mv_target;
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
  localparam [PI_NUM-1:0] WDQS_MASK = 13'b0_0010_0100_1001;
  localparam [PI_NUM-1:0] WDQ_MASK = 13'b0_0100_1001_0010;

  // SETTINGS, taken at start
  reg [VOTE_W-1:0] votes_q;
  reg [VOTE_W-1:0] confirm_q;
  wire load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      votes_q   <= {VOTE_W{1'b0}};
      confirm_q <= {VOTE_W{1'b0}};
    end else if (load) begin
      votes_q   <= cfg_votes;
      confirm_q <= cfg_confirm;
    end
  end

  // SWEEP
  // The sweep is bracketed by WL_ENTER and WL_EXIT. The first point of a
  // partial sweep has no predecessor, so it can never be an edge.
  wire idle;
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
      .cfg_sweep_first(cfg_sweep_first),
      .cfg_sweep_count(cfg_sweep_count),
      .cmd_total      ({{(ISSUE_W - VOTE_W) {1'b0}}, votes_q}),
      .cmd_ready      (tp_cmd_ready),
      .tp_idle        (tp_idle),
      .moves_busy     (moves_busy),
      .post_done      (1'b0),
      .rec_bits       (point_vote),
      .min_len        ({{(RUN_W - VOTE_W) {1'b0}}, confirm_q}),
      .idle           (idle),
      .load           (load),
      .cmd_valid      (tp_cmd_valid),
      .cmd_enter      (cmd_enter),
      .cmd_exit       (cmd_exit),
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
  assign tp_cmd_op  = cmd_enter ? OP_WL_ENTER : cmd_exit ? OP_WL_EXIT : OP_WL_PULSE;
  assign tp_cmd_pat = {TRN_PAT_W{1'b0}};
  assign tp_abort   = idle;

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
        end else if (tp_res_valid[lane] && tp_res_fbk[lane] && !idle) begin
          ones_q[lane*VOTE_W+:VOTE_W] <= ones + 1'b1;
        end
      end

      // More than half of the pulses must have seen a 1.
      assign point_vote[lane] = ({ones, 1'b0} > {1'b0, votes_q});
    end
  endgenerate

  // MOVES
  // Sweep points move write DQS only, the final moves both write
  // interpolators.
  wire [PI_NUM-1:0] move_mask;
  wire [PI_NUM*CODE_W-1:0] final_target;
  wire [LANE_NUM-1:0] lane_err;
  wire [LANE_NUM-1:0] lane_ok;
  wire final_end;

  assign move_mask = move_final ? (WDQS_MASK | WDQ_MASK) : WDQS_MASK;

  genvar pi;
  generate
    for (pi = 0; pi < PI_NUM; pi = pi + 1) begin : g_target
      localparam LANE_OF_PI = (pi / PI_PER_LANE) % LANE_NUM;
      wire [CODE_W-1:0] edge_index;

      assign edge_index = lane_edge[LANE_OF_PI*CODE_W+:CODE_W];
      assign final_target[pi*CODE_W+:CODE_W] = WDQ_MASK[pi] ? edge_index + QUARTER : edge_index;
    end
  endgenerate

  pmr_lane_moves u_moves (
      .clk         (clk),
      .rst_n       (rst_n),
      .err_clear   (load),
      .move_start  (move_start),
      .move_final  (move_final),
      .move_mask   (move_mask),
      .sweep_target(sweep_target),
      .final_target(final_target),
      .lane_found  (lane_found),
      .final_wait  (final_wait),
      .final_end   (final_end),
      .final_done  (wl_done),
      .final_fail  (ev_wl_fail),
      .lane_err    (lane_err),
      .lane_ok     (lane_ok),
      .moves_busy  (moves_busy),
      .mv_valid    (wl_mv_valid),
      .mv_kind     (wl_mv_kind),
      .mv_target   (wl_mv_target),
      .mv_ready    (wl_mv_ready),
      .mv_done     (mv_done),
      .mv_err      (mv_err),
      .st_settled  (st_settled)
  );

  // LANE OUTCOME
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
          if (final_end) begin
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
