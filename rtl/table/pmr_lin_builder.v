// Linearization table build: result intake, phase unwrap and table checks.

module pmr_lin_builder (
    clk,
    rst_n,
    lb_start,
    cfg_mono_tol,
    cfg_log2,
    res_valid,
    res_ready,
    res_pi,
    res_code,
    res_xor,
    res_early,
    res_last,
    tw_valid,
    tw_ready,
    tw_pi,
    tw_index,
    tw_code,
    tw_residue,
    lb_done,
    lb_pass,
    lb_fail_mono,
    lb_fail_gap,
    lb_fail_span
);

  `include "pmr_defs.vh"
  `include "pmr_cal_defs.vh"
  `include "pmr_table_defs.vh"
  `include "pmr_reg_defs.vh"
  `include "pmr_lin_defs.vh"

  input clk;
  input rst_n;
  input lb_start;  // pulse, clears every interpolator's state
  input [MONO_TOL_W-1:0] cfg_mono_tol;
  input [LOG2_W-1:0] cfg_log2;
  // RESULT STREAM
  input res_valid;
  output res_ready;
  input [PI_W-1:0] res_pi;
  input [CODE_W-1:0] res_code;
  input [COUNT_W-1:0] res_xor;
  input [COUNT_W-1:0] res_early;
  input res_last;
  // TABLE WRITES
  output tw_valid;
  input tw_ready;
  output [PI_W-1:0] tw_pi;
  output [CODE_W-1:0] tw_index;
  output [CODE_W-1:0] tw_code;
  output [RES_W-1:0] tw_residue;
  // OUTCOME
  output lb_done;  // pulse
  output [PI_NUM-1:0] lb_pass;
  output [PI_NUM-1:0] lb_fail_mono;
  output [PI_NUM-1:0] lb_fail_gap;
  output [PI_NUM-1:0] lb_fail_span;

  // LOCAL CONSTANTS
  localparam [IDX_W-1:0] IDX_LAST = 8'd127;
  localparam [PI_W-1:0] PI_LAST = PI_NUM - 1;
  localparam signed [DIFF_W-1:0] PHASE_MIN = -25'sd8388608;  // below every real phase
  localparam signed [DIFF_W-1:0] SPAN_LOW = 25'sd64000;
  localparam signed [DIFF_W-1:0] SPAN_HIGH = 25'sd66048;
  localparam [LOG2_W-1:0] HALF_PERIOD_LOG2 = 4'd15;  // 32,768 units
  localparam PI_SLOTS = 1 << PI_W;  // every value of an interpolator number

  // BUILD STATES
  localparam BUILD_W = 2;
  localparam BUILD_IDLE = 2'd0;
  localparam BUILD_RUN = 2'd1;  // results accepted
  localparam BUILD_WRAP = 2'd2;  // code 0 at 65,536 offered to each interpolator
  localparam BUILD_DRAIN = 2'd3;  // last entries written

  genvar gi;
  integer i;

  // PER INTERPOLATOR STATE
  reg signed [DIFF_W-1:0] st_phase_q[0:PI_NUM-1];  // phase of the last code
  reg [IDX_W-1:0] st_code_q[0:PI_NUM-1];  // last code
  reg signed [DIFF_W-1:0] st_max_q[0:PI_NUM-1];  // highest phase before the last code
  reg [IDX_W-1:0] st_max_code_q[0:PI_NUM-1];
  reg [PHASE_W-1:0] st_meas_q[0:PI_NUM-1];  // measured phase of the last code
  reg [PI_NUM-1:0] fail_mono_q;
  reg [PI_NUM-1:0] fail_span_q;

  // CONTROL
  reg [BUILD_W-1:0] build_state_q;
  reg [PI_W-1:0] wrap_pi_q;
  reg done_q;
  reg outcome_valid_q;  // from lb_done to the next lb_start

  // STAGE 1, input
  reg p1_valid_q;
  reg [PI_W-1:0] p1_pi_q;
  reg [IDX_W-1:0] p1_code_q;
  reg [COUNT_W-1:0] p1_xor_q;
  reg [COUNT_W-1:0] p1_early_q;
  reg p1_wrap_q;

  // STAGE 2, measured phase and the last code's phases
  reg p2_valid_q;
  reg [PI_W-1:0] p2_pi_q;
  reg [IDX_W-1:0] p2_code_q;
  reg p2_wrap_q;
  reg [PHASE_W-1:0] p2_meas_q;
  reg [PHASE_W-1:0] p2_prev_meas_q;
  reg signed [DIFF_W-1:0] p2_prev_phase_q;

  // STAGE 3, unwrapped phase
  reg p3_valid_q;
  reg [PI_W-1:0] p3_pi_q;
  reg [IDX_W-1:0] p3_code_q;
  reg p3_wrap_q;
  reg [PHASE_W-1:0] p3_meas_q;
  reg signed [DIFF_W-1:0] p3_phase_q;
  reg signed [DIFF_W-1:0] p3_max_q;
  reg [IDX_W-1:0] p3_max_code_q;

  // STAGE 4, distances to the window, taken by the merge
  reg p4_valid_q;
  reg [PI_W-1:0] p4_pi_q;
  reg [IDX_W-1:0] p4_code_q;
  reg p4_wrap_q;
  reg [PHASE_W-1:0] p4_meas_q;
  reg signed [DIFF_W-1:0] p4_phase_q;
  reg signed [DIFF_W-1:0] p4_max_q;
  reg [IDX_W-1:0] p4_max_code_q;
  reg signed [DIFF_W-1:0] p4_max_new_q;
  reg signed [DIFF_W-1:0] p4_diff_q[0:SLOT_NUM-1];

  // MERGE
  wire [SLOT_NUM*DIFF_W-1:0] un_diff;
  wire [PI_NUM*DIFF_W-1:0] un_last_phase;
  wire [PI_NUM*IDX_W-1:0] un_last_code;
  wire [PI_NUM*DIFF_W-1:0] un_high_phase;
  wire [PI_NUM*IDX_W-1:0] un_high_code;
  wire mg_wb_valid;
  wire [PI_W-1:0] mg_wb_pi;
  wire [IDX_W-1:0] mg_wb_code;
  wire [PHASE_W-1:0] mg_wb_meas;
  wire signed [DIFF_W-1:0] mg_wb_phase;
  wire signed [DIFF_W-1:0] mg_wb_max;
  wire [IDX_W-1:0] mg_wb_max_code;
  wire [PI_NUM*IDX_W-1:0] mg_base;
  wire [PI_SLOTS*IDX_W-1:0] mg_base_all;
  wire [PI_NUM-1:0] mg_busy;
  wire mg_idle;
  wire [PI_NUM-1:0] mg_fail_overflow;
  wire [PI_NUM-1:0] mg_fail_entry;

  generate
    for (gi = 0; gi < SLOT_NUM; gi = gi + 1) begin : g_diff
      assign un_diff[gi*DIFF_W+:DIFF_W] = p4_diff_q[gi];
    end
    for (gi = 0; gi < PI_NUM; gi = gi + 1) begin : g_last
      assign un_last_phase[gi*DIFF_W+:DIFF_W] = st_phase_q[gi];
      assign un_last_code[gi*IDX_W+:IDX_W] = st_code_q[gi];
      assign un_high_phase[gi*DIFF_W+:DIFF_W] = st_max_q[gi];
      assign un_high_code[gi*IDX_W+:IDX_W] = st_max_code_q[gi];
    end
  endgenerate

  pmr_lin_merge u_merge (
      .clk(clk),
      .rst_n(rst_n),
      .lb_start(lb_start),
      .cfg_mono_tol(cfg_mono_tol),
      .un_valid(p4_valid_q),
      .un_pi(p4_pi_q),
      .un_code(p4_code_q),
      .un_wrap(p4_wrap_q),
      .un_meas(p4_meas_q),
      .un_phase(p4_phase_q),
      .un_max(p4_max_q),
      .un_max_code(p4_max_code_q),
      .un_max_new(p4_max_new_q),
      .un_diff(un_diff),
      .un_last_phase(un_last_phase),
      .un_last_code(un_last_code),
      .un_high_phase(un_high_phase),
      .un_high_code(un_high_code),
      .mg_wb_valid(mg_wb_valid),
      .mg_wb_pi(mg_wb_pi),
      .mg_wb_code(mg_wb_code),
      .mg_wb_meas(mg_wb_meas),
      .mg_wb_phase(mg_wb_phase),
      .mg_wb_max(mg_wb_max),
      .mg_wb_max_code(mg_wb_max_code),
      .mg_base(mg_base),
      .mg_busy(mg_busy),
      .mg_idle(mg_idle),
      .mg_fail_overflow(mg_fail_overflow),
      .mg_fail_entry(mg_fail_entry),
      .tw_valid(tw_valid),
      .tw_ready(tw_ready),
      .tw_pi(tw_pi),
      .tw_index(tw_index),
      .tw_code(tw_code),
      .tw_residue(tw_residue)
  );

  // Window bases padded with zeros to every interpolator number, so a
  // select by p3_pi_q never passes the end of the bus.
  assign mg_base_all = {{((PI_SLOTS - PI_NUM) * IDX_W) {1'b0}}, mg_base};

  // BUSY INTERPOLATORS
  // A result waits while its interpolator is anywhere in the pipeline or
  // still has final entries to write. The state that stage 2 takes in is
  // then final, and it stays so until the result writes it back.
  wire [PI_NUM-1:0] pi_busy;
  generate
    for (gi = 0; gi < PI_NUM; gi = gi + 1) begin : g_busy
      assign pi_busy[gi] = mg_busy[gi]
          || (p2_valid_q && p2_pi_q == gi)
          || (p3_valid_q && p3_pi_q == gi)
          || (p4_valid_q && p4_pi_q == gi);
    end
  endgenerate

  // Interpolator numbers 13 to 15 have no state and read as zero, so
  // simulation and the netlist agree on them.
  wire p1_busy = (p1_pi_q < PI_NUM) ? pi_busy[p1_pi_q] : 1'b0;
  wire p1_go = p1_valid_q && !p1_busy;
  wire p1_free = !p1_valid_q || p1_go;
  assign res_ready = (build_state_q == BUILD_RUN) && p1_free && !lb_start;
  wire res_fire = res_valid && res_ready;
  wire wrap_load = (build_state_q == BUILD_WRAP) && p1_free;

  wire pipe_empty = !p1_valid_q && !p2_valid_q && !p3_valid_q && !p4_valid_q;

  // BUILD CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_state_q <= BUILD_IDLE;
      wrap_pi_q <= {PI_W{1'b0}};
      done_q <= 1'b0;
      outcome_valid_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (lb_start) begin
        build_state_q <= BUILD_RUN;
        wrap_pi_q <= {PI_W{1'b0}};
        outcome_valid_q <= 1'b0;
      end else begin
        case (build_state_q)
          BUILD_RUN: begin
            if (res_fire && res_last) build_state_q <= BUILD_WRAP;
          end
          BUILD_WRAP: begin
            if (wrap_load) begin
              wrap_pi_q <= wrap_pi_q + 1'b1;
              if (wrap_pi_q == PI_LAST) build_state_q <= BUILD_DRAIN;
            end
          end
          BUILD_DRAIN: begin
            if (pipe_empty && mg_idle) begin
              build_state_q <= BUILD_IDLE;
              done_q <= 1'b1;
              outcome_valid_q <= 1'b1;
            end
          end
          default: build_state_q <= BUILD_IDLE;
        endcase
      end
    end
  end

  assign lb_done = done_q;

  // STAGE 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else if (lb_start) begin
      p1_valid_q <= 1'b0;
    end else if (res_fire || wrap_load) begin
      p1_valid_q <= 1'b1;
    end else if (p1_go) begin
      p1_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (res_fire) begin
      p1_pi_q <= res_pi;
      p1_code_q <= {1'b0, res_code};
      p1_xor_q <= res_xor;
      p1_early_q <= res_early;
      p1_wrap_q <= 1'b0;
    end else if (wrap_load) begin
      p1_pi_q <= wrap_pi_q;
      p1_code_q <= IDX_WRAP;
      p1_xor_q <= {COUNT_W{1'b0}};
      p1_early_q <= {COUNT_W{1'b0}};
      p1_wrap_q <= 1'b1;
    end
  end

  // MEASURED PHASE
  // Sample counts run up to 2^SAMPLE_LOG2_WIDE for a widened retry, which
  // is also the largest value of cfg_log2, so only the low end is clamped.
  // A full count of 2^15 is half a period unshifted, so the count is as
  // wide as the phase.
  wire [LOG2_W-1:0] log2_eff = (cfg_log2 < SAMPLE_LOG2_MIN) ? SAMPLE_LOG2_MIN : cfg_log2;
  wire [LOG2_W-1:0] fold_shift = HALF_PERIOD_LOG2 - log2_eff;
  wire [PHASE_W-1:0] folded = p1_xor_q << fold_shift;
  wire [COUNT_W-1:0] half_count = {{(COUNT_W - 1) {1'b0}}, 1'b1} << (log2_eff - 1'b1);
  wire early_high = p1_early_q > half_count;
  wire [PHASE_W-1:0] measured = early_high ? folded : ({PHASE_W{1'b0}} - folded);

  // PIPELINE VALIDS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
    end else if (lb_start) begin
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_go;
      p3_valid_q <= p2_valid_q;
      p4_valid_q <= p3_valid_q;
    end
  end

  // STAGE 2
  always @(posedge clk) begin
    p2_pi_q   <= p1_pi_q;
    p2_code_q <= p1_code_q;
    p2_wrap_q <= p1_wrap_q;
    p2_meas_q <= measured;
    if (p1_pi_q < PI_NUM) begin
      p2_prev_meas_q  <= st_meas_q[p1_pi_q];
      p2_prev_phase_q <= st_phase_q[p1_pi_q];
    end else begin
      p2_prev_meas_q  <= {PHASE_W{1'b0}};
      p2_prev_phase_q <= {DIFF_W{1'b0}};
    end
  end

  // STAGE 3
  wire [PHASE_W-1:0] meas_step = p2_meas_q - p2_prev_meas_q;
  wire signed [DIFF_W-1:0] phase_step = {{(DIFF_W - PHASE_W) {meas_step[PHASE_W-1]}}, meas_step};
  wire signed [DIFF_W-1:0] prev_phase = p2_prev_phase_q;
  wire signed [DIFF_W-1:0] prev_max = (p2_pi_q < PI_NUM) ? st_max_q[p2_pi_q] : {DIFF_W{1'b0}};
  wire [IDX_W-1:0] prev_code = (p2_pi_q < PI_NUM) ? st_code_q[p2_pi_q] : {IDX_W{1'b0}};
  wire [IDX_W-1:0] prev_max_code = (p2_pi_q < PI_NUM) ? st_max_code_q[p2_pi_q] : {IDX_W{1'b0}};
  wire prev_is_max = prev_phase > prev_max;

  always @(posedge clk) begin
    p3_pi_q   <= p2_pi_q;
    p3_code_q <= p2_code_q;
    p3_wrap_q <= p2_wrap_q;
    p3_meas_q <= p2_meas_q;
    if (p2_wrap_q) p3_phase_q <= WRAP_PHASE;
    else if (p2_code_q == {IDX_W{1'b0}}) p3_phase_q <= {DIFF_W{1'b0}};
    else p3_phase_q <= prev_phase + phase_step;
    p3_max_q <= prev_is_max ? prev_phase : prev_max;
    p3_max_code_q <= prev_is_max ? prev_code : prev_max_code;
  end

  // STAGE 4
  wire signed [DIFF_W-1:0] mono_tol = $signed(
      {{(DIFF_W - TOL_W) {1'b0}}, cfg_mono_tol, {RES_SHIFT{1'b0}}}
  );
  wire signed [DIFF_W-1:0] mono_floor = p3_max_q - mono_tol;
  wire p3_checked = !p3_wrap_q && (p3_code_q != {IDX_W{1'b0}});
  wire mono_bad = p3_checked && (p3_phase_q < mono_floor);
  wire span_bad = !p3_wrap_q && (p3_code_q == IDX_LAST) && ((p3_phase_q < SPAN_LOW) || (p3_phase_q > SPAN_HIGH));
  wire [IDX_W-1:0] p3_base = mg_base_all[p3_pi_q*IDX_W+:IDX_W];

  always @(posedge clk) begin
    p4_pi_q <= p3_pi_q;
    p4_code_q <= p3_code_q;
    p4_wrap_q <= p3_wrap_q;
    p4_meas_q <= p3_meas_q;
    p4_phase_q <= p3_phase_q;
    p4_max_q <= p3_max_q;
    p4_max_code_q <= p3_max_code_q;
    p4_max_new_q <= (p3_phase_q > p3_max_q) ? p3_phase_q : p3_max_q;
    for (i = 0; i < SLOT_NUM; i = i + 1) begin
      p4_diff_q[i] <= p3_phase_q - slot_grid(p3_base, i[SLOT_W-1:0]);
    end
  end

  // PER INTERPOLATOR CHECKS AND STATE
  generate
    for (gi = 0; gi < PI_NUM; gi = gi + 1) begin : g_pi_state
      wire wb_here = mg_wb_valid && (mg_wb_pi == gi);
      wire p3_here = p3_valid_q && (p3_pi_q == gi);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fail_mono_q[gi] <= 1'b0;
          fail_span_q[gi] <= 1'b0;
        end else if (lb_start) begin
          fail_mono_q[gi] <= 1'b0;
          fail_span_q[gi] <= 1'b0;
        end else begin
          if (p3_here && mono_bad) fail_mono_q[gi] <= 1'b1;
          if (p3_here && span_bad) fail_span_q[gi] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (lb_start) begin
          st_phase_q[gi] <= PHASE_MIN;
          st_code_q[gi] <= {IDX_W{1'b0}};
          st_max_q[gi] <= PHASE_MIN;
          st_max_code_q[gi] <= {IDX_W{1'b0}};
        end else if (wb_here) begin
          st_phase_q[gi] <= mg_wb_phase;
          st_code_q[gi] <= mg_wb_code;
          st_max_q[gi] <= mg_wb_max;
          st_max_code_q[gi] <= mg_wb_max_code;
          st_meas_q[gi] <= mg_wb_meas;
        end
      end
    end
  endgenerate

  // OUTCOME
  assign lb_fail_mono = fail_mono_q;
  assign lb_fail_gap = mg_fail_overflow | mg_fail_entry;
  assign lb_fail_span = fail_span_q;
  assign lb_pass = {PI_NUM{outcome_valid_q}}
      & ~(fail_mono_q | mg_fail_overflow | mg_fail_entry | fail_span_q);

endmodule
