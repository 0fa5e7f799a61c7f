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

  // STATES
  localparam STATE_W = 4;
  localparam ST_IDLE = 4'd0;
  localparam ST_ENTER = 4'd1;  // send WL_ENTER
  localparam ST_SYNC = 4'd2;  // wait for the port before the first move
  localparam ST_MOVE = 4'd3;  // moves of the point, then settle
  localparam ST_PULSE = 4'd4;  // send the votes
  localparam ST_DRAIN = 4'd5;  // wait until every pulse has retired
  localparam ST_EXIT = 4'd6;  // send WL_EXIT
  localparam ST_EXIT_WAIT = 4'd7;
  localparam ST_SEARCH = 4'd8;  // edge search, one point per cycle
  localparam ST_PLAN = 4'd9;  // final moves issued
  localparam ST_FINAL = 4'd10;  // wait for the final moves

  // WIDTHS AND CONSTANTS
  localparam VOTE_W = 4;
  localparam RUN_W = 8;  // run length, 1 to 128
  localparam [CODE_W-1:0] QUARTER = 7'd32;  // write DQ offset from write DQS
  localparam [7:0] COUNT_FULL = 8'd128;
  localparam [PI_NUM-1:0] WDQS_MASK = 13'b0_0010_0100_1001;
  localparam [PI_NUM-1:0] WDQ_MASK = 13'b0_0100_1001_0010;

  reg [STATE_W-1:0] state_q;

  // SWEEP SETTINGS, taken at start
  reg [CODE_W-1:0] first_q;
  reg [CODE_W-1:0] last_pos_q;
  reg full_q;
  reg [VOTE_W-1:0] votes_q;
  reg [VOTE_W-1:0] confirm_q;
  wire [CODE_W-1:0] count_last;

  // A count of 0 acts as 1 and a count above 128 as 128.
  assign count_last = (cfg_sweep_count == 8'd0) ? {CODE_W{1'b0}} :
      (cfg_sweep_count >= COUNT_FULL) ? CODE_MAX : cfg_sweep_count[CODE_W-1:0] - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= {CODE_W{1'b0}};
      last_pos_q <= {CODE_W{1'b0}};
      full_q <= 1'b0;
      votes_q <= {VOTE_W{1'b0}};
      confirm_q <= {VOTE_W{1'b0}};
    end else if ((state_q == ST_IDLE) && wl_start) begin
      first_q <= cfg_sweep_first;
      last_pos_q <= count_last;
      full_q <= (count_last == CODE_MAX);
      votes_q <= cfg_votes;
      confirm_q <= cfg_confirm;
    end
  end

  // SWEEP POSITION
  reg [CODE_W-1:0] pos_q;  // position in sweep order
  reg [CODE_W-1:0] point_q;  // index of the position
  reg [VOTE_W-1:0] issued_q;
  wire pos_last;
  wire cmd_fire;
  wire point_end;
  wire move_start;
  wire moves_busy;
  wire scan_finish;

  assign pos_last = (pos_q == last_pos_q);
  assign cmd_fire = tp_cmd_valid && tp_cmd_ready;
  assign point_end = (state_q == ST_DRAIN) && tp_idle;
  assign move_start = ((state_q == ST_SYNC) && tp_idle) || (point_end && !pos_last) || (state_q == ST_PLAN);

  // SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      pos_q <= {CODE_W{1'b0}};
      point_q <= {CODE_W{1'b0}};
      issued_q <= {VOTE_W{1'b0}};
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (wl_start) begin
            pos_q   <= {CODE_W{1'b0}};
            point_q <= cfg_sweep_first;
            state_q <= ST_ENTER;
          end
        end
        ST_ENTER: begin
          if (cmd_fire) begin
            state_q <= ST_SYNC;
          end
        end
        ST_SYNC: begin
          if (tp_idle) begin
            state_q <= ST_MOVE;
          end
        end
        ST_MOVE: begin
          if (!moves_busy) begin
            issued_q <= {VOTE_W{1'b0}};
            state_q  <= (votes_q == {VOTE_W{1'b0}}) ? ST_DRAIN : ST_PULSE;
          end
        end
        ST_PULSE: begin
          if (cmd_fire) begin
            issued_q <= issued_q + 1'b1;
            if (issued_q + 1'b1 == votes_q) begin
              state_q <= ST_DRAIN;
            end
          end
        end
        ST_DRAIN: begin
          if (tp_idle) begin
            if (pos_last) begin
              state_q <= ST_EXIT;
            end else begin
              pos_q   <= pos_q + 1'b1;
              point_q <= point_q + 1'b1;
              state_q <= ST_MOVE;
            end
          end
        end
        ST_EXIT: begin
          if (cmd_fire) begin
            state_q <= ST_EXIT_WAIT;
          end
        end
        ST_EXIT_WAIT: begin
          if (tp_idle) begin
            state_q <= ST_SEARCH;
          end
        end
        ST_SEARCH: begin
          if (scan_finish) begin
            state_q <= ST_PLAN;
          end
        end
        ST_PLAN: begin
          state_q <= ST_FINAL;
        end
        ST_FINAL: begin
          if (!moves_busy) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // COMMANDS
  reg [TRN_OP_W-1:0] cmd_op;

  always @(*) begin
    case (state_q)
      ST_ENTER: cmd_op = OP_WL_ENTER;
      ST_EXIT:  cmd_op = OP_WL_EXIT;
      default:  cmd_op = OP_WL_PULSE;
    endcase
  end

  assign tp_cmd_valid = (state_q == ST_ENTER) || (state_q == ST_PULSE) || (state_q == ST_EXIT);
  assign tp_cmd_op = cmd_op;
  assign tp_cmd_pat = {TRN_PAT_W{1'b0}};
  assign tp_abort = (state_q == ST_IDLE);

  // VOTES
  reg [LANE_NUM*CODE_NUM-1:0] vote_q;  // bit lane*128+position
  reg [LANE_NUM*VOTE_W-1:0] ones_q;
  wire [LANE_NUM-1:0] point_vote;
  integer lane_index;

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
        end else if (tp_res_valid[lane] && tp_res_fbk[lane] && (state_q != ST_IDLE)) begin
          ones_q[lane*VOTE_W+:VOTE_W] <= ones + 1'b1;
        end
      end

      // More than half of the pulses must have seen a 1.
      assign point_vote[lane] = ({ones, 1'b0} > {1'b0, votes_q});
    end
  endgenerate

  always @(posedge clk) begin
    if (point_end) begin
      for (lane_index = 0; lane_index < LANE_NUM; lane_index = lane_index + 1) begin
        vote_q[lane_index*CODE_NUM+{25'd0, pos_q}] <= point_vote[lane_index];
      end
    end
  end

  // EDGE SEARCH
  // A full-circle sweep is scanned twice round at most, so that the run
  // open at the last position is completed from the first. No run starts
  // on the second lap.
  reg [CODE_W-1:0] scan_pos_q;
  reg scan_lap_q;
  wire scan_last;
  wire scan_first_lap_end;
  wire [LANE_NUM-1:0] lane_in_run;
  wire [LANE_NUM-1:0] lane_found;
  wire [LANE_NUM*CODE_W-1:0] lane_start;
  wire search_init;

  assign search_init = (state_q == ST_EXIT_WAIT) && tp_idle;
  assign scan_last = (scan_pos_q == last_pos_q);
  assign scan_first_lap_end = scan_last && !scan_lap_q;
  assign scan_finish = (state_q == ST_SEARCH) &&
      (full_q ? (scan_lap_q ? (!(|lane_in_run) || scan_last) : (scan_last && !(|lane_in_run))) : scan_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_pos_q <= {CODE_W{1'b0}};
      scan_lap_q <= 1'b0;
    end else if (search_init) begin
      scan_pos_q <= {CODE_W{1'b0}};
      scan_lap_q <= 1'b0;
    end else if (state_q == ST_SEARCH) begin
      scan_pos_q <= scan_last ? {CODE_W{1'b0}} : scan_pos_q + 1'b1;
      if (scan_first_lap_end) begin
        scan_lap_q <= 1'b1;
      end
    end
  end

  generate
    for (lane = 0; lane < LANE_NUM; lane = lane + 1) begin : g_search
      reg prev_q;
      reg run_on_q;
      reg [CODE_W-1:0] run_start_q;
      reg [RUN_W-1:0] run_len_q;
      reg best_found_q;
      reg [CODE_W-1:0] best_start_q;
      reg [RUN_W-1:0] best_len_q;
      wire vote;
      wire extend;
      wire begin_run;
      wire [CODE_W-1:0] cur_start;
      wire [RUN_W-1:0] cur_len;
      wire close_run;
      wire close_end;
      wire [CODE_W-1:0] eval_start;
      wire [RUN_W-1:0] eval_len;
      wire better;

      assign vote = vote_q[lane*CODE_NUM+scan_pos_q];
      assign extend = run_on_q && vote;
      assign begin_run = !run_on_q && vote && !prev_q && !scan_lap_q;
      assign lane_in_run[lane] = extend || begin_run;
      assign cur_start = begin_run ? scan_pos_q : run_start_q;
      assign cur_len = begin_run ? {{(RUN_W - 1) {1'b0}}, 1'b1} : run_len_q + 1'b1;

      // RUN CLOSE
      // Runs close in the order they start, so a later run must be
      // strictly longer to win.
      assign close_run = run_on_q && !vote;
      assign close_end = !full_q && scan_last && lane_in_run[lane];
      assign eval_start = close_run ? run_start_q : cur_start;
      assign eval_len = close_run ? run_len_q : cur_len;
      assign better = (close_run || close_end) && (eval_len >= {4'd0, confirm_q}) &&
          (!best_found_q || (eval_len > best_len_q));

      // The first point of a partial sweep has no predecessor, so it can
      // never be an edge.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          prev_q <= 1'b1;
          run_on_q <= 1'b0;
          run_start_q <= {CODE_W{1'b0}};
          run_len_q <= {RUN_W{1'b0}};
          best_found_q <= 1'b0;
          best_start_q <= {CODE_W{1'b0}};
          best_len_q <= {RUN_W{1'b0}};
        end else if (search_init) begin
          prev_q <= full_q ? vote_q[lane*CODE_NUM+CODE_NUM-1] : 1'b1;
          run_on_q <= 1'b0;
          best_found_q <= 1'b0;
          best_len_q <= {RUN_W{1'b0}};
        end else if (state_q == ST_SEARCH) begin
          prev_q <= vote;
          run_on_q <= lane_in_run[lane];
          run_start_q <= cur_start;
          run_len_q <= cur_len;
          if (better) begin
            best_found_q <= 1'b1;
            best_start_q <= eval_start;
            best_len_q   <= eval_len;
          end
        end
      end

      assign lane_found[lane] = best_found_q;
      assign lane_start[lane*CODE_W+:CODE_W] = best_start_q;
    end
  endgenerate

  // MOVES
  reg [LANE_NUM-1:0] lane_err_q;
  reg [LANE_NUM-1:0] plan_ok_q;
  reg [LANE_NUM*CODE_W-1:0] edge_q;
  wire [PI_NUM-1:0] pi_busy;
  wire [LANE_NUM*PI_PER_LANE-1:0] pi_err;

  assign moves_busy = |pi_busy;

  genvar pi;
  generate
    for (pi = 0; pi < PI_NUM; pi = pi + 1) begin : g_move
      localparam LANE_OF_PI = (pi / PI_PER_LANE) % LANE_NUM;
      reg req_q;
      reg pend_q;
      reg moved_q;
      reg [MV_KIND_W-1:0] kind_q;
      reg [CODE_W-1:0] target_q;
      wire take;
      wire plan_ok;
      wire [CODE_W-1:0] lane_edge;
      wire [MV_KIND_W-1:0] kind;
      wire [CODE_W-1:0] target;
      wire in_mask;

      assign take = req_q && wl_mv_ready[pi];
      assign plan_ok = lane_found[LANE_OF_PI] && !lane_err_q[LANE_OF_PI];
      assign lane_edge = first_q + lane_start[LANE_OF_PI*CODE_W+:CODE_W];

      // Sweep points move write DQS only, the final moves both write
      // interpolators.
      assign in_mask = (state_q == ST_PLAN) ? (WDQS_MASK[pi] || WDQ_MASK[pi]) : WDQS_MASK[pi];
      assign kind = ((state_q == ST_PLAN) && !plan_ok) ? MV_GOOD : MV_LIN;
      assign target = (state_q != ST_PLAN) ? (point_end ? point_q + 1'b1 : point_q) :
          WDQ_MASK[pi] ? lane_edge + QUARTER : lane_edge;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          req_q <= 1'b0;
          pend_q <= 1'b0;
          moved_q <= 1'b0;
          kind_q <= MV_LIN;
          target_q <= {CODE_W{1'b0}};
        end else begin
          if (move_start) begin
            req_q <= in_mask;
            moved_q <= in_mask;
            kind_q <= kind;
            target_q <= target;
          end else if (take) begin
            req_q <= 1'b0;
          end
          pend_q <= (pend_q || take) && !(mv_done[pi] || mv_err[pi]);
        end
      end

      assign pi_busy[pi] = req_q || pend_q || (moved_q && !st_settled[pi]);
      if (pi < LANE_NUM * PI_PER_LANE) begin : g_err
        assign pi_err[pi] = (pend_q || take) && mv_err[pi];
      end
      assign wl_mv_valid[pi] = req_q;
      assign wl_mv_kind[pi*MV_KIND_W+:MV_KIND_W] = kind_q;
      assign wl_mv_target[pi*CODE_W+:CODE_W] = target_q;
    end
  endgenerate

  // LANE OUTCOME
  // A move that fails its lookup leaves the lane without a trustworthy
  // sweep, so the lane fails.
  reg [LANE_NUM-1:0] ok_q;
  reg [LANE_NUM*CODE_W-1:0] edge_out_q;
  reg done_q;
  reg fail_q;
  wire final_end;
  wire [LANE_NUM-1:0] ok_next;

  assign final_end = (state_q == ST_FINAL) && !moves_busy;
  assign ok_next   = plan_ok_q & ~lane_err_q;

  generate
    for (lane = 0; lane < LANE_NUM; lane = lane + 1) begin : g_outcome
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_err_q[lane] <= 1'b0;
          plan_ok_q[lane] <= 1'b0;
          edge_q[lane*CODE_W+:CODE_W] <= {CODE_W{1'b0}};
          ok_q[lane] <= 1'b0;
          edge_out_q[lane*CODE_W+:CODE_W] <= {CODE_W{1'b0}};
        end else begin
          if ((state_q == ST_IDLE) && wl_start) begin
            lane_err_q[lane] <= 1'b0;
          end else if (|pi_err[lane*PI_PER_LANE+:PI_PER_LANE]) begin
            lane_err_q[lane] <= 1'b1;
          end
          if (state_q == ST_PLAN) begin
            plan_ok_q[lane] <= lane_found[lane] && !lane_err_q[lane];
            edge_q[lane*CODE_W+:CODE_W] <= (lane_found[lane] && !lane_err_q[lane]) ?
                first_q + lane_start[lane*CODE_W+:CODE_W] : {CODE_W{1'b0}};
          end
          if (final_end) begin
            ok_q[lane] <= ok_next[lane];
            edge_out_q[lane*CODE_W+:CODE_W] <= edge_q[lane*CODE_W+:CODE_W];
          end
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      fail_q <= 1'b0;
    end else begin
      done_q <= final_end;
      fail_q <= final_end && !(&ok_next);
    end
  end

  assign wl_done = done_q;
  assign wl_ok = ok_q;
  assign wl_edge = edge_out_q;
  assign ev_wl_fail = fail_q;

endmodule
