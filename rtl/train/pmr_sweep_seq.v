// Point sequence and run search of a four-lane training sweep.

module pmr_sweep_seq (
    clk,
    rst_n,
    start,
    bracket,
    wide,
    slice,
    slice_cycles,
    resume,
    abort,
    cfg_sweep_first,
    cfg_sweep_count,
    cmd_total,
    cmd_ready,
    tp_idle,
    moves_busy,
    post_busy,
    post_done,
    rec_bits,
    min_len,
    idle,
    load,
    collect,
    paused,
    pause,
    abort_take,
    abort_wait,
    abort_done,
    cmd_valid,
    cmd_clear_mpr,
    cmd_clear_wl,
    cmd_enter,
    cmd_exit,
    cmd_point,
    cmd_first,
    pat_sel,
    move_start,
    move_final,
    sweep_target,
    final_wait,
    search_done,
    found,
    run_left,
    run_right
);

  parameter LEAD_ZERO = 0;  // run rule, see pmr_run_search
  parameter POST_SEARCH = 0;  // 1 holds the sweep after the search until post_done

  `include "pmr_defs.vh"

  localparam ISSUE_W = 5;  // commands of a point, 0 to 16
  localparam RUN_W = 8;
  localparam PAT_SEL_W = 2;
  localparam SLICE_W = 8;
  localparam BUDGET_W = 11;
  localparam TIME_W = 12;  // saturating slice timers

  input clk;
  input rst_n;
  input start;  // pulse, taken when idle
  input bracket;  // the sweep opens and closes with a command
  input wide;  // full circle
  input [SLICE_W-1:0] slice;  // points per slice, 0 for no limit
  input [BUDGET_W-1:0] slice_cycles;  // cycles per slice, 0 for no limit
  input resume;  // pulse, taken when paused
  input abort;  // pulse
  input [CODE_W-1:0] cfg_sweep_first;
  input [7:0] cfg_sweep_count;
  input [ISSUE_W-1:0] cmd_total;
  input cmd_ready;
  input tp_idle;
  input moves_busy;
  input post_busy;  // engine work after the search still in flight
  input post_done;
  input [LANE_NUM-1:0] rec_bits;  // results, valid as each point ends
  input [RUN_W-1:0] min_len;
  output idle;
  output load;
  output collect;  // results belong to the current point
  output paused;
  output pause;  // pulse
  output abort_take;
  output abort_wait;
  output abort_done;  // pulse
  // COMMANDS
  output cmd_valid;
  output cmd_clear_mpr;
  output cmd_clear_wl;
  output cmd_enter;
  output cmd_exit;
  output cmd_point;
  output cmd_first;  // first command of a point
  output [PAT_SEL_W-1:0] pat_sel;  // sweep position mod 4
  // MOVES
  output move_start;
  output move_final;
  output [CODE_W-1:0] sweep_target;
  output final_wait;
  // SEARCH RESULT, indices
  output search_done;
  output [LANE_NUM-1:0] found;
  output [LANE_NUM*CODE_W-1:0] run_left;
  output [LANE_NUM*CODE_W-1:0] run_right;

  // STATES
  localparam STATE_W = 5;
  localparam ST_IDLE = 5'd0;
  localparam ST_CLEAR_MPR = 5'd1;  // exit of a mode left entered
  localparam ST_CLEAR_WL = 5'd2;
  localparam ST_ENTER = 5'd3;  // opening command
  localparam ST_SYNC = 5'd4;  // wait for the port before the first move
  localparam ST_MOVE = 5'd5;  // moves of the point, then settle
  localparam ST_CMDS = 5'd6;  // commands of the point
  localparam ST_DRAIN = 5'd7;  // wait until every read has retired
  localparam ST_EXIT = 5'd8;  // closing command
  localparam ST_EXIT_WAIT = 5'd9;  // also lets the last point result land
  localparam ST_SEARCH = 5'd10;  // run search, one position per cycle
  localparam ST_POST = 5'd11;  // engine work on the search result
  localparam ST_PLAN = 5'd12;  // final moves issued
  localparam ST_FINAL = 5'd13;  // wait for the final moves
  localparam ST_PAUSE_EXIT = 5'd14;  // closing command before a pause
  localparam ST_PAUSE_WAIT = 5'd15;  // wait for the port, interpolators stay on the point
  localparam ST_PAUSED = 5'd16;
  localparam ST_ABORT = 5'd17;  // wait for the port and the steppers

  localparam [7:0] COUNT_FULL = 8'd128;

  reg [STATE_W-1:0] state_q;

  // SWEEP SETTINGS, taken at start
  reg bracket_q;
  reg [CODE_W-1:0] first_q;
  reg [CODE_W-1:0] last_pos_q;
  reg full_q;
  wire [CODE_W-1:0] count_last;
  wire [CODE_W-1:0] last_pos;

  // A count of 0 acts as 1 and a count above 128 as 128.
  assign count_last = (cfg_sweep_count == 8'd0) ? {CODE_W{1'b0}} :
      (cfg_sweep_count >= COUNT_FULL) ? CODE_MAX : cfg_sweep_count[CODE_W-1:0] - 1'b1;
  assign last_pos = wide ? CODE_MAX : count_last;
  assign load = (state_q == ST_IDLE) && start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bracket_q <= 1'b0;
      first_q <= {CODE_W{1'b0}};
      last_pos_q <= {CODE_W{1'b0}};
      full_q <= 1'b0;
    end else if (load) begin
      bracket_q <= bracket;
      first_q <= cfg_sweep_first;
      last_pos_q <= last_pos;
      full_q <= (last_pos == CODE_MAX);
    end
  end

  // SWEEP POSITION
  reg [CODE_W-1:0] pos_q;  // position in sweep order
  reg [CODE_W-1:0] point_q;  // index of the position
  reg [ISSUE_W-1:0] issued_q;
  wire pos_last;
  wire point_end;
  wire cmd_fire;
  wire search_init;
  wire search_step;
  wire search_finish;
  wire slice_end;
  wire pause_end;
  wire abort_end;

  assign pos_last = (pos_q == last_pos_q);
  assign cmd_fire = cmd_valid && cmd_ready;
  assign point_end = (state_q == ST_DRAIN) && tp_idle;
  assign pause_end = (state_q == ST_PAUSE_WAIT) && tp_idle;
  assign move_start = ((state_q == ST_SYNC) && tp_idle) || (point_end && !pos_last && !slice_end) ||
      (state_q == ST_PLAN);
  assign search_init = (state_q == ST_EXIT_WAIT) && tp_idle;
  assign search_step = (state_q == ST_SEARCH);

  // ABORT
  // An abort is taken in any state but IDLE and ABORT, ahead of the
  // sequence below.
  assign abort_take = abort && (state_q != ST_IDLE) && (state_q != ST_ABORT);
  assign abort_end = (state_q == ST_ABORT) && tp_idle && !moves_busy && !post_busy;

  // SLICE
  // A pause follows the point that completes a slice, unless that point
  // was the last of the sweep.
  reg [SLICE_W-1:0] slice_q;
  reg [SLICE_W-1:0] slice_done_q;  // points done in this slice

  reg [BUDGET_W-1:0] budget_q;
  reg time_up_q;
  wire slice_open;

  assign slice_open = load || (paused && resume);
  assign slice_end = ((slice_q != {SLICE_W{1'b0}}) && (slice_done_q + 1'b1 == slice_q)) ||
      time_up_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_q <= {SLICE_W{1'b0}};
      slice_done_q <= {SLICE_W{1'b0}};
      budget_q <= {BUDGET_W{1'b0}};
    end else if (slice_open) begin
      slice_q <= slice;
      slice_done_q <= {SLICE_W{1'b0}};
      budget_q <= slice_cycles;
    end else if (point_end) begin
      slice_done_q <= slice_done_q + 1'b1;
    end
  end

  // SLICE TIME
  // A slice pauses after a point once its time so far, plus that of the
  // point just measured as an estimate of the next one, reaches the budget.
  // The first point always runs, so every slice makes progress.
  localparam [TIME_W-1:0] TIME_TOP = {TIME_W{1'b1}};
  localparam SUM_W = TIME_W + 1;

  reg [TIME_W-1:0] slice_time_q;  // since the slice opened
  reg [TIME_W-1:0] point_time_q;  // since the point was settled
  wire point_settled;
  wire [SUM_W-1:0] time_sum;

  assign point_settled = (state_q == ST_MOVE) && !moves_busy;
  assign time_sum = {1'b0, slice_time_q} + {1'b0, point_time_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_time_q <= {TIME_W{1'b0}};
      point_time_q <= {TIME_W{1'b0}};
      time_up_q <= 1'b0;
    end else begin
      if (slice_open) begin
        slice_time_q <= {TIME_W{1'b0}};
      end else if (slice_time_q != TIME_TOP) begin
        slice_time_q <= slice_time_q + 1'b1;
      end

      if (point_settled) begin
        point_time_q <= {TIME_W{1'b0}};
      end else if (point_time_q != TIME_TOP) begin
        point_time_q <= point_time_q + 1'b1;
      end

      time_up_q <= (budget_q != {BUDGET_W{1'b0}}) &&
          (time_sum >= {{(SUM_W - BUDGET_W) {1'b0}}, budget_q});
    end
  end

  // SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      pos_q <= {CODE_W{1'b0}};
      point_q <= {CODE_W{1'b0}};
      issued_q <= {ISSUE_W{1'b0}};
    end else if (abort_take) begin
      state_q <= ST_ABORT;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            pos_q   <= {CODE_W{1'b0}};
            point_q <= cfg_sweep_first;
            state_q <= ST_CLEAR_MPR;
          end
        end
        ST_CLEAR_MPR: begin
          if (cmd_fire) begin
            state_q <= ST_CLEAR_WL;
          end
        end
        ST_CLEAR_WL: begin
          if (cmd_fire) begin
            state_q <= bracket_q ? ST_ENTER : ST_SYNC;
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
            issued_q <= {ISSUE_W{1'b0}};
            state_q  <= (cmd_total == {ISSUE_W{1'b0}}) ? ST_DRAIN : ST_CMDS;
          end
        end
        ST_CMDS: begin
          if (cmd_fire) begin
            issued_q <= issued_q + 1'b1;
            if (issued_q + 1'b1 == cmd_total) begin
              state_q <= ST_DRAIN;
            end
          end
        end
        ST_DRAIN: begin
          if (tp_idle) begin
            if (!pos_last) begin
              pos_q   <= pos_q + 1'b1;
              point_q <= point_q + 1'b1;
              if (!slice_end) begin
                state_q <= ST_MOVE;
              end else begin
                state_q <= bracket_q ? ST_PAUSE_EXIT : ST_PAUSE_WAIT;
              end
            end else begin
              state_q <= bracket_q ? ST_EXIT : ST_EXIT_WAIT;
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
          if (search_finish) begin
            state_q <= (POST_SEARCH != 0) ? ST_POST : ST_PLAN;
          end
        end
        ST_POST: begin
          if (post_done) begin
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
        ST_PAUSE_EXIT: begin
          if (cmd_fire) begin
            state_q <= ST_PAUSE_WAIT;
          end
        end
        ST_PAUSE_WAIT: begin
          if (tp_idle) begin
            state_q <= ST_PAUSED;
          end
        end
        ST_PAUSED: begin
          if (resume) begin
            state_q <= ST_CLEAR_MPR;
          end
        end
        ST_ABORT: begin
          if (abort_end) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // PULSES
  reg pause_q;
  reg abort_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_q <= 1'b0;
      abort_done_q <= 1'b0;
    end else begin
      pause_q <= pause_end && !abort_take;
      abort_done_q <= abort_end;
    end
  end

  // OUTPUTS
  assign idle = (state_q == ST_IDLE);
  assign collect = (state_q == ST_CMDS) || (state_q == ST_DRAIN);
  assign paused = (state_q == ST_PAUSED);
  assign pause = pause_q;
  assign abort_wait = (state_q == ST_ABORT);
  assign abort_done = abort_done_q;
  assign cmd_clear_mpr = (state_q == ST_CLEAR_MPR);
  assign cmd_clear_wl = (state_q == ST_CLEAR_WL);
  assign cmd_enter = (state_q == ST_ENTER);
  assign cmd_exit = (state_q == ST_EXIT) || (state_q == ST_PAUSE_EXIT);
  assign cmd_point = (state_q == ST_CMDS);
  assign cmd_valid = cmd_clear_mpr || cmd_clear_wl || cmd_enter || cmd_point || cmd_exit;
  assign cmd_first = (issued_q == {ISSUE_W{1'b0}});
  assign pat_sel = pos_q[PAT_SEL_W-1:0];
  assign move_final = (state_q == ST_PLAN);
  assign sweep_target = point_end ? point_q + 1'b1 : point_q;
  assign final_wait = (state_q == ST_FINAL);
  assign search_done = search_finish && !abort_take;

  // SCAN POSITION
  // A full-circle sweep is scanned twice round at most, so that the run open
  // at the last position is completed from the first. No run starts on the
  // second lap.
  reg [CODE_W-1:0] scan_pos_q;
  reg scan_lap_q;
  wire scan_last;
  wire scan_first_lap_end;
  wire [LANE_NUM-1:0] lane_in_run;
  wire any_in_run;

  assign scan_last = (scan_pos_q == last_pos_q);
  assign scan_first_lap_end = scan_last && !scan_lap_q;
  assign any_in_run = |lane_in_run;
  assign search_finish = search_step &&
      (full_q ? (scan_lap_q ? (!any_in_run || scan_last) : (scan_last && !any_in_run)) : scan_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_pos_q <= {CODE_W{1'b0}};
      scan_lap_q <= 1'b0;
    end else if (search_init) begin
      scan_pos_q <= {CODE_W{1'b0}};
      scan_lap_q <= 1'b0;
    end else if (search_step) begin
      scan_pos_q <= scan_last ? {CODE_W{1'b0}} : scan_pos_q + 1'b1;
      if (scan_first_lap_end) begin
        scan_lap_q <= 1'b1;
      end
    end
  end

  // RUN SEARCH PER LANE
  genvar lane;
  generate
    for (lane = 0; lane < LANE_NUM; lane = lane + 1) begin : g_lane
      wire [CODE_W-1:0] run_first;
      wire [CODE_W-1:0] run_last;

      pmr_run_search #(
          .LEAD_ZERO(LEAD_ZERO)
      ) u_run_search (
          .clk      (clk),
          .rst_n    (rst_n),
          .rec_write(point_end),
          .rec_pos  (pos_q),
          .rec_bit  (rec_bits[lane]),
          .full     (full_q),
          .min_len  (min_len),
          .scan_init(search_init),
          .scan_step(search_step),
          .scan_pos (scan_pos_q),
          .scan_lap (scan_lap_q),
          .scan_last(scan_last),
          .in_run   (lane_in_run[lane]),
          .found    (found[lane]),
          .run_first(run_first),
          .run_last (run_last)
      );

      assign run_left[lane*CODE_W+:CODE_W]  = first_q + run_first;
      assign run_right[lane*CODE_W+:CODE_W] = first_q + run_last;
    end
  endgenerate

endmodule
