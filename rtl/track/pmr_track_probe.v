// Point results and window estimate of the edge that one lane probes.

module pmr_track_probe (
    clk,
    rst_n,
    reads_log,
    points,
    visit,
    rd_right,
    wr_right,
    rd_probe,
    wr_probe,
    rd_visit_index,
    wr_visit_index,
    rd_point_res,
    wr_point_res,
    plan_start,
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
    rd_est,
    wr_est,
    rd_est_valid,
    wr_est_valid,
    est_visit
);

  `include "pmr_defs.vh"
  `include "pmr_trk_defs.vh"
  `include "pmr_phase.vh"

  input clk;
  input rst_n;
  // PLAN OF THE WINDOW
  input [READS_LOG_W-1:0] reads_log;  // reads per read point, 1, 2 or 4
  input [POINT_CNT_W-1:0] points;
  input [POINT_W-1:0] visit;
  input rd_right;
  input wr_right;
  input rd_probe;
  input wr_probe;
  input [CODE_W-1:0] rd_visit_index;
  input [CODE_W-1:0] wr_visit_index;
  input [RES_W-1:0] rd_point_res;
  input [RES_W-1:0] wr_point_res;
  input plan_start;  // pulse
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
  // WINDOW ESTIMATES
  output [PHASE_W-1:0] rd_est;
  output [PHASE_W-1:0] wr_est;
  output rd_est_valid;
  output wr_est_valid;
  output [POINT_W-1:0] est_visit;

  localparam [READS_LOG_W-1:0] LOG_ONE = 2'd0;
  localparam [READS_LOG_W-1:0] LOG_TWO = 2'd1;
  localparam [READS_LOG_W-1:0] LOG_FOUR = 2'd2;
  localparam signed [AREA_W-1:0] ROUND_ONE_READ = 30'sd64;
  localparam END_W = GAIN_W + 3;  // end term before its scale, signed
  localparam [END_W-1:0] FULL_FOUR = 12'd256;  // 64 bits times four reads
  localparam [END_W-1:0] FAIL_EIGHTH = 12'd8;  // an eighth of the bits of one read
  localparam [END_W-1:0] PASS_EIGHTHS = 12'd56;
  localparam [PHASE_W-1:0] HOLD_READ = 16'd512;  // one step
  localparam [PHASE_W-1:0] HOLD_WRITE = 16'd1024;  // two steps
  localparam [MSUM_W+GAIN_THIRD_SHIFT+1:0] THIRD_ROUND = 23'd2048;

  // POINT RESULTS
  // An expired read is left out of the pass fraction, so only the reads
  // whose burst arrived are counted. The read-back of a write window comes
  // back to back, so there the lane closes a point itself after R' results
  // and keeps its sums apart for the count.
  reg [MSUM_W-1:0] msum_q;
  reg [TRK_READS_W-1:0] arrived_q;
  reg pass_q;
  reg got_q;
  reg probe_wr_q;
  reg [READS_LOG_W-1:0] log_q;  // reads of the probed edge
  reg [MSUM_W-1:0] back_msum_q;
  reg [TRK_READS_W-1:0] back_arrived_q;
  reg back_count_q;  // results of the point so far, R' is 1 or 2
  reg back_take_q;
  reg back_on_q;  // from the start of a write probe to its end
  reg [POINT_W-1:0] back_visit_q;
  wire res_take;
  wire back_last;
  wire [MSUM_W-1:0] msum_next;
  wire [TRK_READS_W-1:0] arrived_next;

  assign res_take = collect && tp_res_valid;
  assign back_last = back_on_q && (back_count_q || log_q == LOG_ONE);
  assign msum_next = tp_res_expired ? msum_q : msum_q + {{(MSUM_W - MATCH_W) {1'b0}}, tp_res_match};
  assign arrived_next = tp_res_expired ? arrived_q : arrived_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msum_q <= {MSUM_W{1'b0}};
      arrived_q <= {TRK_READS_W{1'b0}};
      pass_q <= 1'b0;
      got_q <= 1'b0;
      back_msum_q <= {MSUM_W{1'b0}};
      back_arrived_q <= {TRK_READS_W{1'b0}};
      back_count_q <= 1'b0;
      back_take_q <= 1'b0;
      back_on_q <= 1'b0;
    end else begin
      back_take_q <= res_take && back_last;
      if (probe_begin) begin
        back_on_q <= probe_wr;
      end else if (probe_end) begin
        back_on_q <= 1'b0;
      end
      if (point_clear) begin
        msum_q <= {MSUM_W{1'b0}};
        arrived_q <= {TRK_READS_W{1'b0}};
        pass_q <= 1'b1;
        got_q <= 1'b0;
        back_count_q <= 1'b0;
      end else if (res_take) begin
        pass_q <= pass_q && tp_res_pass;
        got_q  <= 1'b1;
        if (back_last) begin
          back_msum_q <= msum_next;
          back_arrived_q <= arrived_next;
          msum_q <= {MSUM_W{1'b0}};
          arrived_q <= {TRK_READS_W{1'b0}};
          back_count_q <= 1'b0;
        end else begin
          msum_q <= msum_next;
          arrived_q <= arrived_next;
          back_count_q <= back_on_q;
        end
      end
    end
  end

  assign point_pass = pass_q && got_q;

  // CHANCE-CORRECTED COUNT
  // The count is scaled to the reads of the point when some of them
  // expired. It is registered, because the third of four reads takes a
  // constant multiply, so a point is taken one cycle after point_done.
  reg [GAIN_W-1:0] gain_q;
  wire [MSUM_W-1:0] point_msum;
  wire [TRK_READS_W-1:0] point_arrived;
  wire [MSUM_W:0] bits_all;
  wire [MSUM_W:0] msum_twice;
  wire [MSUM_W:0] gain_wide;
  // A scaled count is at most 256, and the count of three reads at most
  // 192, so the top bits are never set.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MSUM_W+GAIN_THIRD_SHIFT+1:0] gain_third;
  reg [MSUM_W:0] gain_scaled;
  /* verilator lint_on UNUSEDSIGNAL */

  assign point_msum = probe_wr_q ? back_msum_q : msum_q;
  assign point_arrived = probe_wr_q ? back_arrived_q : arrived_q;
  assign bits_all = {1'b0, point_arrived, 6'd0};
  assign msum_twice = {point_msum, 1'b0};
  assign gain_wide = (msum_twice > bits_all) ? msum_twice - bits_all : {(MSUM_W + 1) {1'b0}};
  assign gain_third = gain_wide * GAIN_THIRD + THIRD_ROUND;

  always @(*) begin
    gain_scaled = gain_wide;
    if (log_q == LOG_TWO && point_arrived == 3'd1) begin
      gain_scaled = {gain_wide[MSUM_W-1:0], 1'b0};
    end else if (log_q == LOG_FOUR && point_arrived == 3'd1) begin
      gain_scaled = {gain_wide[MSUM_W-2:0], 2'b00};
    end else if (log_q == LOG_FOUR && point_arrived == 3'd2) begin
      gain_scaled = {gain_wide[MSUM_W-1:0], 1'b0};
    end else if (log_q == LOG_FOUR && point_arrived == 3'd3) begin
      gain_scaled = gain_third[GAIN_THIRD_SHIFT+:MSUM_W+1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_q <= {GAIN_W{1'b0}};
    end else begin
      gain_q <= gain_scaled[GAIN_W-1:0];
    end
  end

  // WINDOW ESTIMATE
  // Each point after the first adds the trapezoid between it and the point
  // visited before it, the sum of their chance-corrected counts times the
  // inward distance between them. The end term stands for the tails beyond
  // the innermost and the outermost point.
  reg probe_on_q;
  reg [PHASE_W-1:0] x_first_q;
  reg [PHASE_W-1:0] x_prev_q;
  reg [GAIN_W-1:0] gain_first_q;
  reg [GAIN_W-1:0] gain_prev_q;
  reg [GAIN_W:0] gain_sum_q;
  reg signed [PHASE_W:0] delta_q;
  reg product_en_q;
  reg signed [AREA_W-1:0] area_q;
  reg [3:0] end_q;
  reg [CODE_W-1:0] idx_take_q;
  reg [CODE_W-1:0] idx_first_q;  // innermost point
  reg [CODE_W-1:0] idx_prev_q;  // outermost point once the probe ends
  reg [PHASE_W-1:0] est_raw_q;
  reg take_q;
  reg take_first_q;
  reg take_lost_q;
  reg [PHASE_W-1:0] x_take_q;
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
  wire [READS_LOG_W-1:0] log_edge;
  wire [POINT_W-1:0] visit_used;
  wire point_take;
  wire point_lost;
  wire signed [AREA_W-1:0] product;
  wire signed [AREA_W-1:0] area_round;
  // Phases are kept modulo 2^16.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [AREA_W-1:0] area_shifted;
  wire signed [END_W+3:0] end_units;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [END_W-1:0] end_count;
  wire [PHASE_W-1:0] area_units;
  wire [PHASE_W-1:0] end_term;
  wire [PHASE_W-1:0] est_new;
  wire [PHASE_W-1:0] hold_units;
  wire [PHASE_W-1:0] inner_bound;
  wire [PHASE_W-1:0] outer_bound;
  wire [PHASE_W-1:0] inner_gap;
  wire [PHASE_W-1:0] outer_gap;
  wire inner_fails;
  wire outer_passes;
  wire [PHASE_W-1:0] est_held;

  assign probe_right = probe_wr_q ? wr_right : rd_right;
  assign x_index = probe_wr_q ? wr_visit_index : rd_visit_index;
  assign x_residue = probe_wr_q ? wr_point_res : rd_point_res;
  assign x_now = phase_of(x_index, x_residue);
  assign x_step = x_prev_q - x_take_q;
  assign x_step_signed = $signed({x_step[PHASE_W-1], x_step});
  assign log_edge = (probe_wr && reads_log != LOG_ONE) ? LOG_TWO : reads_log;
  assign point_lost = point_arrived == {TRK_READS_W{1'b0}};
  assign visit_used = probe_wr_q ? back_visit_q : visit;
  assign point_take = (back_on_q ? back_take_q : point_done) && probe_on_q &&
      ({1'b0, visit_used} < points);
  assign product = $signed({1'b0, gain_sum_q}) * delta_q;
  assign area_round = area_q + (ROUND_ONE_READ <<< log_q);
  assign area_shifted = area_round >>> (SHIFT_ONE_READ + {{(AREA_W - READS_LOG_W) {1'b0}}, log_q});
  assign area_units = area_shifted[PHASE_W-1:0];
  assign end_count = $signed(
      FULL_FOUR >> (LOG_FOUR - log_q)
  ) - $signed(
      {3'b000, gain_first_q}
  ) - $signed(
      {3'b000, gain_prev_q}
  );
  assign end_units = {{4{end_count[END_W-1]}}, end_count} <<< (3 - {{(END_W + 2 - READS_LOG_W) {1'b0}}, log_q});
  assign end_term = end_units[PHASE_W-1:0];
  assign est_new = probe_right ? x_first_q + area_units - end_term : x_first_q - area_units + end_term;

  // END POINTS ON THE GRID
  // A failing innermost point holds the estimate past its grid point, one
  // step on a read edge and two on a write edge, and a passing outermost
  // point as far inside it. This searches an edge that has left the points, and keeps a point
  // whose raw code lies far from its grid point, as in a run of repeated
  // codes, from holding the probe base while the edge drifts away.
  assign hold_units = probe_wr_q ? HOLD_WRITE : HOLD_READ;
  assign inner_bound = probe_right ? {idx_first_q, {STEP_SHIFT{1'b0}}} - hold_units :
      {idx_first_q, {STEP_SHIFT{1'b0}}} + hold_units;
  assign outer_bound = probe_right ? {idx_prev_q, {STEP_SHIFT{1'b0}}} + hold_units :
      {idx_prev_q, {STEP_SHIFT{1'b0}}} - hold_units;
  assign inner_gap = est_raw_q - inner_bound;
  assign outer_gap = est_raw_q - outer_bound;
  assign inner_fails = {3'b000, gain_first_q} < (FAIL_EIGHTH << log_q);
  assign outer_passes = {3'b000, gain_prev_q} > (PASS_EIGHTHS << log_q);
  assign est_held = (inner_fails && (inner_gap[PHASE_W-1] != probe_right) && (inner_gap != 16'd0)) ?
      inner_bound : (!inner_fails && outer_passes && (outer_gap[PHASE_W-1] == probe_right) &&
      (outer_gap != 16'd0)) ? outer_bound : est_raw_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_wr_q <= 1'b0;
      probe_on_q <= 1'b0;
      log_q <= LOG_ONE;
      back_visit_q <= {POINT_W{1'b0}};
      lost_q <= 1'b0;
      x_first_q <= {PHASE_W{1'b0}};
      x_prev_q <= {PHASE_W{1'b0}};
      gain_first_q <= {GAIN_W{1'b0}};
      gain_prev_q <= {GAIN_W{1'b0}};
      gain_sum_q <= {(GAIN_W + 1) {1'b0}};
      delta_q <= {(PHASE_W + 1) {1'b0}};
      product_en_q <= 1'b0;
      area_q <= {AREA_W{1'b0}};
      end_q <= 4'b0000;
      idx_take_q <= {CODE_W{1'b0}};
      idx_first_q <= {CODE_W{1'b0}};
      idx_prev_q <= {CODE_W{1'b0}};
      est_raw_q <= {PHASE_W{1'b0}};
      take_q <= 1'b0;
      take_first_q <= 1'b0;
      take_lost_q <= 1'b0;
      x_take_q <= {PHASE_W{1'b0}};
      rd_est_q <= {PHASE_W{1'b0}};
      wr_est_q <= {PHASE_W{1'b0}};
      rd_est_valid_q <= 1'b0;
      wr_est_valid_q <= 1'b0;
    end else begin
      take_q <= point_take;
      take_first_q <= visit_used == {POINT_W{1'b0}};
      take_lost_q <= point_lost;
      x_take_q <= x_now;
      idx_take_q <= x_index;
      product_en_q <= take_q && !take_first_q;
      end_q <= {end_q[2:0], probe_end};
      if (end_q[2]) begin
        est_raw_q <= est_new;
      end
      if (probe_begin) begin
        probe_wr_q <= probe_wr;
        probe_on_q <= probe_wr ? wr_probe : rd_probe;
        log_q <= log_edge;
        back_visit_q <= {POINT_W{1'b0}};
        area_q <= {AREA_W{1'b0}};
        lost_q <= 1'b0;
      end else begin
        if (product_en_q) begin
          area_q <= area_q + product;
        end
        if (take_q && take_lost_q) begin
          lost_q <= 1'b1;
        end
      end
      if (point_take && probe_wr_q) begin
        back_visit_q <= back_visit_q + 1'b1;
      end
      if (take_q) begin
        x_prev_q <= x_take_q;
        idx_prev_q <= idx_take_q;
        gain_prev_q <= gain_q;
        gain_sum_q <= {1'b0, gain_prev_q} + {1'b0, gain_q};
        delta_q <= probe_right ? -x_step_signed : x_step_signed;
        if (take_first_q) begin
          x_first_q <= x_take_q;
          idx_first_q <= idx_take_q;
          gain_first_q <= gain_q;
        end
      end
      if (plan_start) begin
        rd_est_valid_q <= 1'b0;
        wr_est_valid_q <= 1'b0;
      end else if (end_q[3] && probe_wr_q) begin
        wr_est_q <= est_held;
        wr_est_valid_q <= probe_on_q && !lost_q;
      end else if (end_q[3]) begin
        rd_est_q <= est_held;
        rd_est_valid_q <= probe_on_q && !lost_q;
      end
    end
  end

  assign rd_est = rd_est_q;
  assign wr_est = wr_est_q;
  assign rd_est_valid = rd_est_valid_q;
  assign wr_est_valid = wr_est_valid_q;
  assign est_visit = visit_used;

endmodule
