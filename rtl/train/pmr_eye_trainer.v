// Read and write eye training of the four lanes in parallel.

module pmr_eye_trainer (
    clk,
    rst_n,
    cfg_reads,
    cfg_sweep_first,
    cfg_sweep_count,
    cfg_retry_reads,
    eye_start,
    eye_mode_wr,
    eye_lanes,
    eye_wide,
    eye_narrow,
    eye_sweep_first,
    eye_sweep_count,
    eye_slice,
    eye_slice_cycles,
    eye_hold,
    eye_resume,
    eye_abort,
    eye_pause,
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
    eye_mv_abort,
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
  `include "pmr_lanes.vh"
  `include "pmr_trn_defs.vh"

  input clk;
  input rst_n;
  input [3:0] cfg_reads;
  input [CODE_W-1:0] cfg_sweep_first;
  input [7:0] cfg_sweep_count;
  input [3:0] cfg_retry_reads;  // reads per point of a widened run
  input eye_start;  // pulse
  input eye_mode_wr;  // 0 read eye, 1 write eye
  input [LANE_NUM-1:0] eye_lanes;  // lanes of the next run
  input eye_wide;  // full circle with the retry reads
  input eye_narrow;  // sweep given by the next two, widened or not
  input [CODE_W-1:0] eye_sweep_first;
  input [7:0] eye_sweep_count;
  input [7:0] eye_slice;  // points per slice, 0 for no limit
  input [10:0] eye_slice_cycles;  // cycles per slice, 0 for no limit
  input eye_hold;  // the window of the slot is closed
  input eye_resume;  // pulse
  input eye_abort;  // pulse
  output eye_pause;  // pulse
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
  output [PI_NUM-1:0] eye_mv_abort;  // pulse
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

  // WIDTHS AND CONSTANTS
  localparam READS_W = 4;
  localparam ISSUE_W = 5;  // reads plus one write
  localparam RUN_W = 8;
  localparam PAT_SEL_W = 2;
  localparam [RUN_W-1:0] RUN_ONE = 8'd1;  // every run counts
  localparam SUM_W = 20;  // signed, twice the center in phase units
  localparam EDGE_NUM = 2 * LANE_NUM;  // residues looked up
  localparam EDGE_W = 3;
  localparam [PI_W-1:0] LANE_PI_STEP = PI_PER_LANE;
  localparam [PI_W-1:0] OFS_WDQ = PI_OFS_WDQ;
  localparam [PI_W-1:0] OFS_RDQS = PI_OFS_RDQS;
  localparam signed [SUM_W-1:0] HALF_STEP = 20'sd256;

  // SETTINGS, taken at start
  // A point needs at least one read, so a read count of 0 acts as 1.
  reg mode_wr_q;
  reg [READS_W-1:0] reads_q;
  reg [LANE_NUM-1:0] lanes_q;
  wire [READS_W-1:0] reads_cfg;
  wire [ISSUE_W-1:0] issue_total;
  wire load;

  assign reads_cfg   = eye_wide ? cfg_retry_reads : cfg_reads;
  assign issue_total = {1'b0, reads_q} + {{(ISSUE_W - 1) {1'b0}}, mode_wr_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_wr_q <= 1'b0;
      reads_q   <= {READS_W{1'b0}};
      lanes_q   <= {LANE_NUM{1'b0}};
    end else if (load) begin
      mode_wr_q <= eye_mode_wr;
      reads_q   <= (reads_cfg == {READS_W{1'b0}}) ? {{(READS_W - 1) {1'b0}}, 1'b1} : reads_cfg;
      lanes_q   <= eye_lanes;
    end
  end

  // SWEEP
  // Only the read eye is bracketed, by MPR_ENTER and MPR_EXIT.
  wire idle;
  wire collect;
  wire paused;
  wire abort_take;
  wire abort_wait;
  wire abort_done;
  wire cmd_clear_mpr;
  wire cmd_clear_wl;
  wire cmd_enter;
  wire cmd_exit;
  wire cmd_point;
  wire cmd_first;
  wire [PAT_SEL_W-1:0] pat_sel;
  wire move_start;
  wire move_final;
  wire [CODE_W-1:0] sweep_target;
  wire final_wait;
  wire search_done;
  wire moves_busy;
  wire [LANE_NUM-1:0] point_pass;
  wire [LANE_NUM-1:0] lane_found;
  wire [LANE_NUM*CODE_W-1:0] lane_left;
  wire [LANE_NUM*CODE_W-1:0] lane_right;
  reg sum_en_q;
  reg lk_req_q;

  // SWEEP OF THE RUN
  wire narrow;
  wire [CODE_W-1:0] sweep_first;
  wire [7:0] sweep_count;

  assign narrow = eye_narrow;
  assign sweep_first = narrow ? eye_sweep_first : cfg_sweep_first;
  assign sweep_count = narrow ? eye_sweep_count : cfg_sweep_count;

  pmr_sweep_seq #(
      .LEAD_ZERO  (0),
      .POST_SEARCH(1)
  ) u_sweep (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (eye_start),
      .bracket        (!eye_mode_wr),
      .wide           (eye_wide && !eye_narrow),
      .slice          (eye_slice),
      .slice_cycles   (eye_slice_cycles),
      .resume         (eye_resume),
      .abort          (eye_abort),
      .cfg_sweep_first(sweep_first),
      .cfg_sweep_count(sweep_count),
      .cmd_total      (issue_total),
      .cmd_ready      (tp_cmd_ready),
      .tp_idle        (tp_idle),
      .moves_busy     (moves_busy),
      .post_busy      (lk_req_q),
      .post_done      (sum_en_q),
      .rec_bits       (point_pass),
      .min_len        (RUN_ONE),
      .idle           (idle),
      .load           (load),
      .collect        (collect),
      .paused         (paused),
      .pause          (eye_pause),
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
      .run_left       (lane_left),
      .run_right      (lane_right)
  );

  // COMMANDS
  // The write eye writes pattern i mod 4 at position i and reads it back,
  // so data left by the previous point cannot pass.
  reg [TRN_OP_W-1:0] cmd_op;

  always @(*) begin
    if (cmd_clear_mpr || cmd_exit) begin
      cmd_op = OP_MPR_EXIT;
    end else if (cmd_clear_wl) begin
      cmd_op = OP_WL_EXIT;
    end else if (cmd_enter) begin
      cmd_op = OP_MPR_ENTER;
    end else if (!mode_wr_q) begin
      cmd_op = OP_MPR_READ;
    end else if (cmd_first) begin
      cmd_op = OP_PAT_WRITE;
    end else begin
      cmd_op = OP_PAT_READ;
    end
  end

  assign tp_cmd_op = cmd_op;
  assign tp_cmd_pat = (cmd_point && mode_wr_q) ? {{(TRN_PAT_W - PAT_SEL_W) {1'b0}}, pat_sel} :
      {TRN_PAT_W{1'b0}};
  assign tp_abort = idle || abort_wait || paused;

  // POINT RESULTS
  reg [LANE_NUM*ISSUE_W-1:0] res_count_q;
  reg [LANE_NUM-1:0] res_fail_q;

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
        end else if (tp_res_valid[lane] && collect) begin
          res_count_q[lane*ISSUE_W+:ISSUE_W] <= res_count + 1'b1;
          if (!tp_res_pass[lane]) begin
            res_fail_q[lane] <= 1'b1;
          end
        end
      end

      assign point_pass[lane] = !res_fail_q[lane] && (res_count == {1'b0, reads_q});
    end
  endgenerate

  // RESIDUE LOOKUPS, left then right edge of lanes 0 to 3
  // An abort lets the lookup in progress complete, because a request is
  // held until its acknowledge.
  reg [EDGE_W-1:0] edge_sel_q;
  reg [EDGE_NUM*RES_W-1:0] residue_q;
  wire lookup_take;
  wire lookup_last;
  wire [LANE_W-1:0] lk_lane;
  wire [PI_W-1:0] lk_pi_base;

  assign lookup_take = lk_req_q && lk_ack;
  assign lookup_last = lookup_take && (edge_sel_q == EDGE_NUM - 1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_sel_q <= {EDGE_W{1'b0}};
      lk_req_q   <= 1'b0;
      sum_en_q   <= 1'b0;
    end else begin
      if (search_done) begin
        edge_sel_q <= {EDGE_W{1'b0}};
        lk_req_q   <= 1'b1;
      end else if (lookup_take) begin
        edge_sel_q <= edge_sel_q + 1'b1;
        if (lookup_last || abort_take || abort_wait) begin
          lk_req_q <= 1'b0;
        end
      end
      sum_en_q <= lookup_last;
    end
  end

  assign lk_lane = edge_sel_q[EDGE_W-1:1];
  assign lk_pi_base = {{(PI_W - LANE_W) {1'b0}}, lk_lane} * LANE_PI_STEP;
  assign lk_req = lk_req_q;
  assign lk_pi = lk_pi_base + (mode_wr_q ? OFS_WDQ : OFS_RDQS);
  assign lk_index = edge_sel_q[0] ? lane_right[lk_lane*CODE_W+:CODE_W] : lane_left[lk_lane*CODE_W+:CODE_W];

  always @(posedge clk) begin
    if (lookup_take) begin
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
        if (sum_en_q) begin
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
  // Only the swept interpolator of each lane in the run moves, at the
  // points, at a pause and at the end. The write eye leaves read DQS where
  // it is.
  wire [PI_NUM-1:0] wdq_run;
  wire [PI_NUM-1:0] rdqs_run;
  wire [PI_NUM-1:0] move_mask;
  wire [PI_NUM*CODE_W-1:0] final_target;
  wire [LANE_NUM-1:0] lane_ok;
  // A lane error already shows in the lane verdict.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANE_NUM-1:0] lane_err;
  /* verilator lint_on UNUSEDSIGNAL */
  wire final_end;
  wire final_done;

  assign wdq_run   = lane_pi_mask(PI_OFS_WDQ, lanes_q);
  assign rdqs_run  = lane_pi_mask(PI_OFS_RDQS, lanes_q);
  assign move_mask = mode_wr_q ? wdq_run : rdqs_run;

  genvar pi;
  generate
    for (pi = 0; pi < PI_NUM; pi = pi + 1) begin : g_target
      if (pi < LANE_NUM * PI_PER_LANE) begin : g_lane
        assign final_target[pi*CODE_W+:CODE_W] = lane_center[(pi/PI_PER_LANE)*CODE_W+:CODE_W];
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
      .hold        (eye_hold),
      .move_mask   (move_mask),
      .sweep_target(sweep_target),
      .final_target(final_target),
      .lane_found  (lane_found),
      .final_wait  (final_wait),
      .final_end   (final_end),
      .final_done  (final_done),
      .final_fail  (ev_eye_fail),
      .lane_err    (lane_err),
      .lane_ok     (lane_ok),
      .moves_busy  (moves_busy),
      .abort_take  (abort_take),
      .abort_wait  (abort_wait),
      .mv_valid    (eye_mv_valid),
      .mv_kind     (eye_mv_kind),
      .mv_target   (eye_mv_target),
      .mv_abort    (eye_mv_abort),
      .mv_ready    (eye_mv_ready),
      .mv_done     (mv_done),
      .mv_err      (mv_err),
      .st_settled  (st_settled)
  );

  assign eye_done = final_done || abort_done;

  // LANE OUTCOME
  // Lanes outside the run keep their results.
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

  generate
    for (lane = 0; lane < LANE_NUM; lane = lane + 1) begin : g_outcome
      wire [CODE_W-1:0] left_out;
      wire [CODE_W-1:0] right_out;
      wire [CODE_W-1:0] center_out;

      assign left_out   = lane_ok[lane] ? plan_left_q[lane*CODE_W+:CODE_W] : {CODE_W{1'b0}};
      assign right_out  = lane_ok[lane] ? plan_right_q[lane*CODE_W+:CODE_W] : {CODE_W{1'b0}};
      assign center_out = lane_ok[lane] ? plan_center_q[lane*CODE_W+:CODE_W] : {CODE_W{1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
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
          if (move_final) begin
            plan_left_q[lane*CODE_W+:CODE_W]   <= lane_left[lane*CODE_W+:CODE_W];
            plan_right_q[lane*CODE_W+:CODE_W]  <= lane_right[lane*CODE_W+:CODE_W];
            plan_center_q[lane*CODE_W+:CODE_W] <= lane_center[lane*CODE_W+:CODE_W];
          end
          if (final_end && lanes_q[lane] && !mode_wr_q) begin
            rd_ok_q[lane] <= lane_ok[lane];
            rd_left_q[lane*CODE_W+:CODE_W] <= left_out;
            rd_right_q[lane*CODE_W+:CODE_W] <= right_out;
            rd_center_q[lane*CODE_W+:CODE_W] <= center_out;
          end
          if (final_end && lanes_q[lane] && mode_wr_q) begin
            wr_ok_q[lane] <= lane_ok[lane];
            wr_left_q[lane*CODE_W+:CODE_W] <= left_out;
            wr_right_q[lane*CODE_W+:CODE_W] <= right_out;
            wr_center_q[lane*CODE_W+:CODE_W] <= center_out;
          end
        end
      end
    end
  endgenerate

  assign rd_ok = rd_ok_q;
  assign rd_left = rd_left_q;
  assign rd_right = rd_right_q;
  assign rd_center = rd_center_q;
  assign wr_ok = wr_ok_q;
  assign wr_left = wr_left_q;
  assign wr_right = wr_right_q;
  assign wr_center = wr_center_q;

endmodule
