// Read and write eye training of the four lanes in parallel.

module pmr_eye_trainer (
    clk,
    rst_n,
    cfg_reads,
    cfg_sweep_first,
    cfg_sweep_count,
    eye_start,
    eye_mode_wr,
    eye_done,
    rd_ok,
    rd_left,
    rd_right,
    rd_center,
    wr_ok,
    wr_left,
    wr_right,
    wr_center,
    ev_eye_fail,
    eye_mv_valid,
    eye_mv_kind,
    eye_mv_target,
    eye_mv_ready,
    mv_done,
    mv_err,
    st_settled,
    lk_req,
    lk_pi,
    lk_index,
    lk_ack,
    lk_residue,
    tp_cmd_valid,
    tp_cmd_op,
    tp_cmd_pat,
    tp_cmd_ready,
    tp_abort,
    tp_res_valid,
    tp_res_pass,
    tp_idle
);

  `include "pmr_defs.vh"
  `include "pmr_trn_defs.vh"

  input clk;
  input rst_n;
  input [3:0] cfg_reads;
  input [CODE_W-1:0] cfg_sweep_first;
  input [7:0] cfg_sweep_count;
  input eye_start;  // pulse
  input eye_mode_wr;  // 0 read eye, 1 write eye
  output eye_done;  // pulse
  output [LANE_NUM-1:0] rd_ok;
  output [LANE_NUM*CODE_W-1:0] rd_left;
  output [LANE_NUM*CODE_W-1:0] rd_right;
  output [LANE_NUM*CODE_W-1:0] rd_center;
  output [LANE_NUM-1:0] wr_ok;
  output [LANE_NUM*CODE_W-1:0] wr_left;
  output [LANE_NUM*CODE_W-1:0] wr_right;
  output [LANE_NUM*CODE_W-1:0] wr_center;
  output ev_eye_fail;  // pulse
  // MOVES
  output [PI_NUM-1:0] eye_mv_valid;
  output [PI_NUM*MV_KIND_W-1:0] eye_mv_kind;
  output [PI_NUM*CODE_W-1:0] eye_mv_target;
  input [PI_NUM-1:0] eye_mv_ready;
  input [PI_NUM-1:0] mv_done;
  input [PI_NUM-1:0] mv_err;
  input [PI_NUM-1:0] st_settled;
  // TABLE LOOKUP FOR RESIDUES
  output lk_req;
  output [PI_W-1:0] lk_pi;
  output [CODE_W-1:0] lk_index;
  input lk_ack;
  input [RES_W-1:0] lk_residue;
  // COMMAND PORT
  output tp_cmd_valid;
  output [TRN_OP_W-1:0] tp_cmd_op;
  output [TRN_PAT_W-1:0] tp_cmd_pat;
  input tp_cmd_ready;
  output tp_abort;
  input [LANE_NUM-1:0] tp_res_valid;
  input [LANE_NUM-1:0] tp_res_pass;
  input tp_idle;
  // STATES
  localparam STATE_W = 4;
  localparam ST_IDLE = 4'd0;
  localparam ST_ENTER = 4'd1;  // send MPR_ENTER, read eye only
  localparam ST_SYNC = 4'd2;  // wait for the port before the first move
  localparam ST_MOVE = 4'd3;  // moves of the point, then settle
  localparam ST_CMDS = 4'd4;  // commands of the point
  localparam ST_DRAIN = 4'd5;  // wait until every read has retired
  localparam ST_EXIT = 4'd6;  // send MPR_EXIT, read eye only
  localparam ST_EXIT_WAIT = 4'd7;  // also lets the last pass bit land
  localparam ST_SEARCH = 4'd8;  // eye search, one point per cycle
  localparam ST_LOOKUP = 4'd9;  // residues of both edges of every lane
  localparam ST_SUM = 4'd10;
  localparam ST_PLAN = 4'd11;  // final moves issued
  localparam ST_FINAL = 4'd12;  // wait for the final moves

  // WIDTHS AND CONSTANTS
  localparam READS_W = 4;
  localparam ISSUE_W = 5;  // reads plus one write
  localparam RUN_W = 8;  // run length, 1 to 128
  localparam SUM_W = 20;  // signed, twice the center in phase units
  localparam EDGE_NUM = 2 * LANE_NUM;  // residues looked up
  localparam EDGE_W = 3;
  localparam [7:0] COUNT_FULL = 8'd128;
  localparam [PI_NUM-1:0] WDQ_MASK = 13'b0_0100_1001_0010;
  localparam [PI_NUM-1:0] RDQS_MASK = 13'b0_1001_0010_0100;
  localparam signed [SUM_W-1:0] HALF_STEP = 20'sd256;

  reg [STATE_W-1:0] state_q;

  // SWEEP SETTINGS, taken at start
  reg mode_wr_q;
  reg [CODE_W-1:0] first_q;
  reg [CODE_W-1:0] last_pos_q;
  reg full_q;
  reg [READS_W-1:0] reads_q;
  wire [CODE_W-1:0] count_last;
  wire [ISSUE_W-1:0] issue_total;

  // A count of 0 acts as 1 and a count above 128 as 128. A point needs at
  // least one read, so READS of 0 acts as 1.
  assign count_last = (cfg_sweep_count == 8'd0) ? {CODE_W{1'b0}} :
      (cfg_sweep_count >= COUNT_FULL) ? CODE_MAX : cfg_sweep_count[CODE_W-1:0] - 1'b1;
  assign issue_total = {1'b0, reads_q} + {{(ISSUE_W - 1) {1'b0}}, mode_wr_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_wr_q <= 1'b0;
      first_q <= {CODE_W{1'b0}};
      last_pos_q <= {CODE_W{1'b0}};
      full_q <= 1'b0;
      reads_q <= {READS_W{1'b0}};
    end else if ((state_q == ST_IDLE) && eye_start) begin
      mode_wr_q <= eye_mode_wr;
      first_q <= cfg_sweep_first;
      last_pos_q <= count_last;
      full_q <= (count_last == CODE_MAX);
      reads_q <= (cfg_reads == {READS_W{1'b0}}) ? {{(READS_W - 1) {1'b0}}, 1'b1} : cfg_reads;
    end
  end

  // SWEEP POSITION
  reg [CODE_W-1:0] pos_q;  // position in sweep order
  reg [CODE_W-1:0] point_q;  // index of the position
  reg [ISSUE_W-1:0] issued_q;
  reg [EDGE_W-1:0] edge_sel_q;
  reg lk_req_q;
  wire pos_last;
  wire cmd_fire;
  wire point_end;
  wire move_start;
  wire moves_busy;
  wire scan_finish;
  wire search_init;

  assign pos_last = (pos_q == last_pos_q);
  assign cmd_fire = tp_cmd_valid && tp_cmd_ready;
  assign point_end = (state_q == ST_DRAIN) && tp_idle;
  assign move_start = ((state_q == ST_SYNC) && tp_idle) || (point_end && !pos_last) || (state_q == ST_PLAN);
  assign search_init = (state_q == ST_EXIT_WAIT) && tp_idle;

  // SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      pos_q <= {CODE_W{1'b0}};
      point_q <= {CODE_W{1'b0}};
      issued_q <= {ISSUE_W{1'b0}};
      edge_sel_q <= {EDGE_W{1'b0}};
      lk_req_q <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (eye_start) begin
            pos_q   <= {CODE_W{1'b0}};
            point_q <= cfg_sweep_first;
            state_q <= eye_mode_wr ? ST_SYNC : ST_ENTER;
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
            state_q  <= ST_CMDS;
          end
        end
        ST_CMDS: begin
          if (cmd_fire) begin
            issued_q <= issued_q + 1'b1;
            if (issued_q + 1'b1 == issue_total) begin
              state_q <= ST_DRAIN;
            end
          end
        end
        ST_DRAIN: begin
          if (tp_idle) begin
            if (!pos_last) begin
              pos_q   <= pos_q + 1'b1;
              point_q <= point_q + 1'b1;
              state_q <= ST_MOVE;
            end else begin
              state_q <= mode_wr_q ? ST_EXIT_WAIT : ST_EXIT;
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
            edge_sel_q <= {EDGE_W{1'b0}};
            lk_req_q <= 1'b1;
            state_q <= ST_LOOKUP;
          end
        end
        ST_LOOKUP: begin
          if (lk_ack) begin
            edge_sel_q <= edge_sel_q + 1'b1;
            if (edge_sel_q == EDGE_NUM - 1) begin
              lk_req_q <= 1'b0;
              state_q  <= ST_SUM;
            end
          end
        end
        ST_SUM: begin
          state_q <= ST_PLAN;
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
  // The write eye writes pattern i mod 4 at position i and reads it back,
  // so data left by the previous point cannot pass.
  reg [TRN_OP_W-1:0] cmd_op;

  always @(*) begin
    case (state_q)
      ST_ENTER: cmd_op = OP_MPR_ENTER;
      ST_EXIT:  cmd_op = OP_MPR_EXIT;
      default: begin
        if (!mode_wr_q) begin
          cmd_op = OP_MPR_READ;
        end else if (issued_q == {ISSUE_W{1'b0}}) begin
          cmd_op = OP_PAT_WRITE;
        end else begin
          cmd_op = OP_PAT_READ;
        end
      end
    endcase
  end

  assign tp_cmd_valid = (state_q == ST_ENTER) || (state_q == ST_CMDS) || (state_q == ST_EXIT);
  assign tp_cmd_op = cmd_op;
  assign tp_cmd_pat = ((state_q == ST_CMDS) && mode_wr_q) ? {{(TRN_PAT_W - 2) {1'b0}}, pos_q[1:0]} : {TRN_PAT_W{1'b0}};
  assign tp_abort = (state_q == ST_IDLE);

  // POINT RESULTS
  reg [LANE_NUM*CODE_NUM-1:0] pass_q;  // bit lane*128+position
  reg [LANE_NUM*ISSUE_W-1:0] res_count_q;
  reg [LANE_NUM-1:0] res_fail_q;
  wire [LANE_NUM-1:0] point_pass;
  integer lane_index;

  genvar lane;
  generate
    for (lane = 0; lane < LANE_NUM; lane = lane + 1) begin : g_point
      wire [ISSUE_W-1:0] res_count;

      assign res_count = res_count_q[lane*ISSUE_W+:ISSUE_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          res_count_q[lane*ISSUE_W+:ISSUE_W] <= {ISSUE_W{1'b0}};
          res_fail_q[lane] <= 1'b0;
        end else if (move_start) begin
          res_count_q[lane*ISSUE_W+:ISSUE_W] <= {ISSUE_W{1'b0}};
          res_fail_q[lane] <= 1'b0;
        end else if (tp_res_valid[lane] && (state_q != ST_IDLE)) begin
          res_count_q[lane*ISSUE_W+:ISSUE_W] <= res_count + 1'b1;
          if (!tp_res_pass[lane]) begin
            res_fail_q[lane] <= 1'b1;
          end
        end
      end

      assign point_pass[lane] = !res_fail_q[lane] && (res_count == {1'b0, reads_q});
    end
  endgenerate

  always @(posedge clk) begin
    if (point_end) begin
      for (lane_index = 0; lane_index < LANE_NUM; lane_index = lane_index + 1) begin
        pass_q[lane_index*CODE_NUM+{25'd0, pos_q}] <= point_pass[lane_index];
      end
    end
  end

  // EYE SEARCH
  // A full-circle sweep is scanned twice round at most, so that the run
  // open at the last position is completed from the first. No run starts
  // on the second lap.
  reg [CODE_W-1:0] scan_pos_q;
  reg scan_lap_q;
  wire scan_last;
  wire scan_first_lap_end;
  wire [LANE_NUM-1:0] lane_in_run;
  wire [LANE_NUM-1:0] lane_found;
  wire [LANE_NUM*CODE_W-1:0] lane_left;
  wire [LANE_NUM*CODE_W-1:0] lane_right;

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
      reg zero_seen_q;
      reg best_found_q;
      reg [CODE_W-1:0] best_start_q;
      reg [RUN_W-1:0] best_len_q;
      wire pass;
      wire extend;
      wire begin_run;
      wire [CODE_W-1:0] cur_start;
      wire [RUN_W-1:0] cur_len;
      wire close_run;
      wire close_end;
      wire [CODE_W-1:0] eval_start;
      wire [RUN_W-1:0] eval_len;
      wire better;
      wire all_pass;
      wire [CODE_W-1:0] eye_start_pos;
      wire [CODE_W-1:0] eye_len;  // 128 wraps to 0

      assign pass = pass_q[lane*CODE_NUM+scan_pos_q];
      assign extend = run_on_q && pass;
      assign begin_run = !run_on_q && pass && !prev_q && !scan_lap_q;
      assign lane_in_run[lane] = extend || begin_run;
      assign cur_start = begin_run ? scan_pos_q : run_start_q;
      assign cur_len = begin_run ? {{(RUN_W - 1) {1'b0}}, 1'b1} : run_len_q + 1'b1;

      // RUN CLOSE
      // Runs close in the order they start, so a later run must be
      // strictly longer to win.
      assign close_run = run_on_q && !pass;
      assign close_end = !full_q && scan_last && lane_in_run[lane];
      assign eval_start = close_run ? run_start_q : cur_start;
      assign eval_len = close_run ? run_len_q : cur_len;
      assign better = (close_run || close_end) && (!best_found_q || (eval_len > best_len_q));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          prev_q <= 1'b0;
          run_on_q <= 1'b0;
          run_start_q <= {CODE_W{1'b0}};
          run_len_q <= {RUN_W{1'b0}};
          zero_seen_q <= 1'b0;
          best_found_q <= 1'b0;
          best_start_q <= {CODE_W{1'b0}};
          best_len_q <= {RUN_W{1'b0}};
        end else if (search_init) begin
          prev_q <= full_q && pass_q[lane*CODE_NUM+CODE_NUM-1];
          run_on_q <= 1'b0;
          zero_seen_q <= 1'b0;
          best_found_q <= 1'b0;
          best_len_q <= {RUN_W{1'b0}};
        end else if (state_q == ST_SEARCH) begin
          prev_q <= pass;
          run_on_q <= lane_in_run[lane];
          run_start_q <= cur_start;
          run_len_q <= cur_len;
          if (!pass) begin
            zero_seen_q <= 1'b1;
          end
          if (better) begin
            best_found_q <= 1'b1;
            best_start_q <= eval_start;
            best_len_q   <= eval_len;
          end
        end
      end

      // EDGES
      // A full circle that passes everywhere has no run start, so it is
      // taken as one eye from the first point.
      assign all_pass = full_q && !zero_seen_q;
      assign lane_found[lane] = best_found_q || all_pass;
      assign eye_start_pos = all_pass ? {CODE_W{1'b0}} : best_start_q;
      assign eye_len = all_pass ? {CODE_W{1'b0}} : best_len_q[CODE_W-1:0];
      assign lane_left[lane*CODE_W+:CODE_W] = first_q + eye_start_pos;
      assign lane_right[lane*CODE_W+:CODE_W] = first_q + eye_start_pos + eye_len - 1'b1;
    end
  endgenerate

  // RESIDUE LOOKUPS, left then right edge of lanes 0 to 3
  wire [LANE_W-1:0] lk_lane;
  wire [PI_W-1:0] lk_pi_base;
  reg [EDGE_NUM*RES_W-1:0] residue_q;

  assign lk_lane = edge_sel_q[EDGE_W-1:1];
  assign lk_pi_base = {lk_lane, 1'b0} + {2'b00, lk_lane};
  assign lk_req = lk_req_q;
  assign lk_pi = lk_pi_base + (mode_wr_q ? PI_OFS_WDQ : PI_OFS_RDQS);
  assign lk_index = edge_sel_q[0] ? lane_right[lk_lane*CODE_W+:CODE_W] : lane_left[lk_lane*CODE_W+:CODE_W];

  always @(posedge clk) begin
    if ((state_q == ST_LOOKUP) && lk_ack) begin
      residue_q[edge_sel_q*RES_W+:RES_W] <= lk_residue;
    end
  end

  // CENTER
  // The sum is twice the center in phase units. The right edge is taken
  // past the wrap when the eye straddles index 0.
  reg  [ LANE_NUM*SUM_W-1:0] sum_q;
  wire [LANE_NUM*CODE_W-1:0] lane_center;

  generate
    for (lane = 0; lane < LANE_NUM; lane = lane + 1) begin : g_center
      wire [CODE_W-1:0] left;
      wire [CODE_W-1:0] right;
      wire [CODE_W:0] right_unwrapped;
      wire signed [SUM_W-1:0] left_units;
      wire signed [SUM_W-1:0] right_units;
      wire signed [SUM_W-1:0] left_res;
      wire signed [SUM_W-1:0] right_res;
      wire signed [SUM_W-1:0] sum;
      wire signed [SUM_W-1:0] twice_center;
      wire signed [SUM_W-1:0] center_units;
      // Only the index bits of the rounded center are kept.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SUM_W-1:0] center_full;
      /* verilator lint_on UNUSEDSIGNAL */

      assign left = lane_left[lane*CODE_W+:CODE_W];
      assign right = lane_right[lane*CODE_W+:CODE_W];
      assign right_unwrapped = (right < left) ? {1'b1, right} : {1'b0, right};
      assign left_units = {{(SUM_W - CODE_W - STEP_SHIFT) {1'b0}}, left, {STEP_SHIFT{1'b0}}};
      assign right_units = {
        {(SUM_W - CODE_W - 1 - STEP_SHIFT) {1'b0}}, right_unwrapped, {STEP_SHIFT{1'b0}}
      };
      assign left_res = {
        {(SUM_W - RES_W - RES_SHIFT) {residue_q[(2*lane)*RES_W+RES_W-1]}},
        residue_q[(2*lane)*RES_W+:RES_W],
        {RES_SHIFT{1'b0}}
      };
      assign right_res = {
        {(SUM_W - RES_W - RES_SHIFT) {residue_q[(2*lane+1)*RES_W+RES_W-1]}},
        residue_q[(2*lane+1)*RES_W+:RES_W],
        {RES_SHIFT{1'b0}}
      };
      assign sum = left_units + left_res + right_units + right_res;

      always @(posedge clk) begin
        if (state_q == ST_SUM) begin
          sum_q[lane*SUM_W+:SUM_W] <= sum;
        end
      end

      assign twice_center = sum_q[lane*SUM_W+:SUM_W];
      assign center_units = twice_center >>> 1;
      assign center_full = (center_units + HALF_STEP) >>> STEP_SHIFT;
      assign lane_center[lane*CODE_W+:CODE_W] = center_full[CODE_W-1:0];
    end
  endgenerate

  // MOVES
  reg [LANE_NUM-1:0] lane_err_q;
  reg [LANE_NUM-1:0] plan_ok_q;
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
      wire in_mask;
      wire [MV_KIND_W-1:0] kind;
      wire [CODE_W-1:0] target;

      assign take = req_q && eye_mv_ready[pi];
      assign plan_ok = lane_found[LANE_OF_PI] && !lane_err_q[LANE_OF_PI];
      assign in_mask = mode_wr_q ? WDQ_MASK[pi] : RDQS_MASK[pi];
      assign kind = ((state_q == ST_PLAN) && !plan_ok) ? MV_GOOD : MV_LIN;
      assign target = (state_q == ST_PLAN) ? lane_center[LANE_OF_PI*CODE_W+:CODE_W] :
          point_end ? point_q + 1'b1 : point_q;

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
      assign eye_mv_valid[pi] = req_q;
      assign eye_mv_kind[pi*MV_KIND_W+:MV_KIND_W] = kind_q;
      assign eye_mv_target[pi*CODE_W+:CODE_W] = target_q;
    end
  endgenerate

  // LANE OUTCOME
  // A move that fails its lookup leaves the lane without a trustworthy
  // sweep, so the lane fails.
  reg [LANE_NUM-1:0] rd_ok_q;
  reg [LANE_NUM*CODE_W-1:0] rd_left_q;
  reg [LANE_NUM*CODE_W-1:0] rd_right_q;
  reg [LANE_NUM*CODE_W-1:0] rd_center_q;
  reg [LANE_NUM-1:0] wr_ok_q;
  reg [LANE_NUM*CODE_W-1:0] wr_left_q;
  reg [LANE_NUM*CODE_W-1:0] wr_right_q;
  reg [LANE_NUM*CODE_W-1:0] wr_center_q;
  reg [LANE_NUM*CODE_W-1:0] plan_left_q;
  reg [LANE_NUM*CODE_W-1:0] plan_right_q;
  reg [LANE_NUM*CODE_W-1:0] plan_center_q;
  reg done_q;
  reg fail_q;
  wire final_end;
  wire [LANE_NUM-1:0] ok_next;

  assign final_end = (state_q == ST_FINAL) && !moves_busy;
  assign ok_next   = plan_ok_q & ~lane_err_q;

  generate
    for (lane = 0; lane < LANE_NUM; lane = lane + 1) begin : g_outcome
      wire plan_ok;
      wire [CODE_W-1:0] left_out;
      wire [CODE_W-1:0] right_out;
      wire [CODE_W-1:0] center_out;

      assign plan_ok = lane_found[lane] && !lane_err_q[lane];
      assign left_out = ok_next[lane] ? plan_left_q[lane*CODE_W+:CODE_W] : {CODE_W{1'b0}};
      assign right_out = ok_next[lane] ? plan_right_q[lane*CODE_W+:CODE_W] : {CODE_W{1'b0}};
      assign center_out = ok_next[lane] ? plan_center_q[lane*CODE_W+:CODE_W] : {CODE_W{1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_err_q[lane] <= 1'b0;
          plan_ok_q[lane] <= 1'b0;
          plan_left_q[lane*CODE_W+:CODE_W] <= {CODE_W{1'b0}};
          plan_right_q[lane*CODE_W+:CODE_W] <= {CODE_W{1'b0}};
          plan_center_q[lane*CODE_W+:CODE_W] <= {CODE_W{1'b0}};
          rd_ok_q[lane] <= 1'b0;
          rd_left_q[lane*CODE_W+:CODE_W] <= {CODE_W{1'b0}};
          rd_right_q[lane*CODE_W+:CODE_W] <= {CODE_W{1'b0}};
          rd_center_q[lane*CODE_W+:CODE_W] <= {CODE_W{1'b0}};
          wr_ok_q[lane] <= 1'b0;
          wr_left_q[lane*CODE_W+:CODE_W] <= {CODE_W{1'b0}};
          wr_right_q[lane*CODE_W+:CODE_W] <= {CODE_W{1'b0}};
          wr_center_q[lane*CODE_W+:CODE_W] <= {CODE_W{1'b0}};
        end else begin
          if ((state_q == ST_IDLE) && eye_start) begin
            lane_err_q[lane] <= 1'b0;
          end else if (|pi_err[lane*PI_PER_LANE+:PI_PER_LANE]) begin
            lane_err_q[lane] <= 1'b1;
          end
          if (state_q == ST_PLAN) begin
            plan_ok_q[lane] <= plan_ok;
            plan_left_q[lane*CODE_W+:CODE_W] <= lane_left[lane*CODE_W+:CODE_W];
            plan_right_q[lane*CODE_W+:CODE_W] <= lane_right[lane*CODE_W+:CODE_W];
            plan_center_q[lane*CODE_W+:CODE_W] <= lane_center[lane*CODE_W+:CODE_W];
          end
          if (final_end && !mode_wr_q) begin
            rd_ok_q[lane] <= ok_next[lane];
            rd_left_q[lane*CODE_W+:CODE_W] <= left_out;
            rd_right_q[lane*CODE_W+:CODE_W] <= right_out;
            rd_center_q[lane*CODE_W+:CODE_W] <= center_out;
          end
          if (final_end && mode_wr_q) begin
            wr_ok_q[lane] <= ok_next[lane];
            wr_left_q[lane*CODE_W+:CODE_W] <= left_out;
            wr_right_q[lane*CODE_W+:CODE_W] <= right_out;
            wr_center_q[lane*CODE_W+:CODE_W] <= center_out;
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

  assign eye_done = done_q;
  assign ev_eye_fail = fail_q;
  assign rd_ok = rd_ok_q;
  assign rd_left = rd_left_q;
  assign rd_right = rd_right_q;
  assign rd_center = rd_center_q;
  assign wr_ok = wr_ok_q;
  assign wr_left = wr_left_q;
  assign wr_right = wr_right_q;
  assign wr_center = wr_center_q;

endmodule
