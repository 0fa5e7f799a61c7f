// Streaming linearization table build and table checks.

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

  // LOCAL SIZES
  localparam SLOT_NUM = 8;  // pending grid points per interpolator
  localparam SLOT_W = 3;
  localparam SLOT_TOTAL = PI_NUM * SLOT_NUM;
  localparam IDX_W = 8;  // index or raw code, 0 to 128
  localparam DIFF_W = 25;  // phase differences without overflow
  localparam OFF_W = 13;  // entry phase minus grid point, saturated
  localparam DIST_W = 12;
  localparam TOL_W = MONO_TOL_W + RES_SHIFT;
  localparam CNT_W = 8;  // final entries waiting, up to 128
  localparam RES_SUM_W = 14;
  localparam STEP_DIFF_W = 15;

  // LOCAL CONSTANTS
  localparam [IDX_W-1:0] IDX_WRAP = 8'd128;
  localparam [IDX_W-1:0] IDX_LAST = 8'd127;
  localparam [IDX_W-1:0] OVF_BASE_MAX = 8'd120;  // window still short of index 127
  localparam [PI_W-1:0] PI_LAST = PI_NUM - 1;
  localparam signed [DIFF_W-1:0] PHASE_MIN = -25'sd8388608;  // below every real phase
  localparam signed [DIFF_W-1:0] WRAP_PHASE = 25'sd65536;
  localparam signed [DIFF_W-1:0] SPAN_LOW = 25'sd64000;
  localparam signed [DIFF_W-1:0] SPAN_HIGH = 25'sd66048;
  localparam signed [OFF_W-1:0] OFF_MAX = 13'sd4095;
  localparam signed [OFF_W-1:0] OFF_MIN = -13'sd4095;
  localparam [DIST_W-1:0] GAP_LIMIT = 12'd1536;
  localparam signed [STEP_DIFF_W-1:0] STEP_GAP_LIMIT = 15'sd1536;
  localparam signed [STEP_DIFF_W-1:0] STEP_NOMINAL = 15'sd512;
  localparam signed [RES_W+1:0] RES_MAX = 10'sd127;
  localparam signed [RES_W+1:0] RES_MIN = -10'sd128;

  // BUILD STATES
  localparam BUILD_W = 2;
  localparam BUILD_IDLE = 2'd0;
  localparam BUILD_RUN = 2'd1;  // results accepted
  localparam BUILD_WRAP = 2'd2;  // code 0 at 65,536 offered to each interpolator
  localparam BUILD_DRAIN = 2'd3;  // last entries written

  genvar gi;
  genvar gs;
  integer i;

  // PER INTERPOLATOR STATE
  reg signed [DIFF_W-1:0] st_phase[0:PI_NUM-1];  // phase of the last code
  reg [IDX_W-1:0] st_code[0:PI_NUM-1];  // last code
  reg signed [DIFF_W-1:0] st_max[0:PI_NUM-1];  // highest phase before the last code
  reg [IDX_W-1:0] st_max_code[0:PI_NUM-1];
  reg [PHASE_W-1:0] st_meas[0:PI_NUM-1];  // measured phase of the last code
  reg signed [OFF_W-1:0] st_prev_off[0:PI_NUM-1];  // last written entry
  reg [IDX_W-1:0] st_base[0:PI_NUM-1];  // lowest index not yet written
  reg [CNT_W-1:0] st_count[0:PI_NUM-1];  // final entries not yet written
  reg [PI_NUM-1:0] fail_mono;
  reg [PI_NUM-1:0] fail_span;
  reg [PI_NUM-1:0] fail_overflow;
  reg [PI_NUM-1:0] fail_entry;
  reg [IDX_W-1:0] slot_code[0:SLOT_TOTAL-1];  // best code of a pending grid point
  reg signed [OFF_W-1:0] slot_off[0:SLOT_TOTAL-1];  // its phase minus the grid point

  // CONTROL
  reg [BUILD_W-1:0] build_state;
  reg [PI_W-1:0] wrap_pi;
  reg done_q;
  reg outcome_valid;  // from lb_done to the next lb_start

  // INPUT STAGE
  reg in_valid;
  reg [PI_W-1:0] in_pi;
  reg [IDX_W-1:0] in_code;
  reg [COUNT_W-1:0] in_xor;
  reg [COUNT_W-1:0] in_early;
  reg in_wrap;

  // STAGE A, measured phase and the last code's phases
  reg a_valid;
  reg [PI_W-1:0] a_pi;
  reg [IDX_W-1:0] a_code;
  reg a_wrap;
  reg [PHASE_W-1:0] a_meas;
  reg [PHASE_W-1:0] a_prev_meas;
  reg signed [DIFF_W-1:0] a_prev_phase;

  // STAGE B, unwrapped phase
  reg b_valid;
  reg [PI_W-1:0] b_pi;
  reg [IDX_W-1:0] b_code;
  reg b_wrap;
  reg [PHASE_W-1:0] b_meas;
  reg signed [DIFF_W-1:0] b_phase;
  reg signed [DIFF_W-1:0] b_max;
  reg [IDX_W-1:0] b_max_code;

  // STAGE C, distances to the window
  reg c_valid;
  reg [PI_W-1:0] c_pi;
  reg [IDX_W-1:0] c_code;
  reg c_wrap;
  reg [PHASE_W-1:0] c_meas;
  reg signed [DIFF_W-1:0] c_phase;
  reg signed [DIFF_W-1:0] c_max;
  reg [IDX_W-1:0] c_max_code;
  reg signed [DIFF_W-1:0] c_max_new;
  reg signed [DIFF_W-1:0] c_diff[0:SLOT_NUM-1];

  // STAGE D, slot update
  reg d_valid;
  reg [PI_W-1:0] d_pi;
  reg [IDX_W-1:0] d_code;
  reg d_wrap;
  reg [PHASE_W-1:0] d_meas;
  reg signed [DIFF_W-1:0] d_phase;
  reg signed [DIFF_W-1:0] d_max;
  reg [IDX_W-1:0] d_max_code;
  reg signed [DIFF_W-1:0] d_max_new;
  reg signed [DIFF_W-1:0] d_limit;
  reg [IDX_W-1:0] d_slot_code[0:SLOT_NUM-1];
  reg signed [OFF_W-1:0] d_slot_off[0:SLOT_NUM-1];

  // STAGE E, final grid points and write back
  reg e_valid;
  reg [PI_W-1:0] e_pi;
  reg [IDX_W-1:0] e_code;
  reg e_wrap;
  reg [PHASE_W-1:0] e_meas;
  reg signed [DIFF_W-1:0] e_phase;
  reg signed [DIFF_W-1:0] e_max;
  reg [IDX_W-1:0] e_max_code;
  reg signed [DIFF_W-1:0] e_max_new;
  reg [SLOT_NUM-1:0] e_final;
  reg [IDX_W-1:0] e_base;
  reg [IDX_W-1:0] e_slot_code[0:SLOT_NUM-1];
  reg signed [OFF_W-1:0] e_slot_off[0:SLOT_NUM-1];

  // WRITE STAGE
  reg w_valid;
  reg [PI_W-1:0] w_pi;
  reg [IDX_W-1:0] w_index;
  reg [CODE_W-1:0] w_code;
  reg signed [OFF_W-1:0] w_off;
  reg signed [DIFF_W-1:0] w_last_phase;  // for the entering grid point
  reg signed [DIFF_W-1:0] w_high_phase;

  // REFILL STAGE
  reg [PI_NUM-1:0] refill_pi_hot;  // all low when no refill is due
  reg [SLOT_NUM-1:0] refill_slot_hot;
  reg [IDX_W-1:0] refill_code;
  reg signed [OFF_W-1:0] refill_off;

  // TABLE WRITE OUTPUT
  reg tw_valid;
  reg [PI_W-1:0] tw_pi;
  reg [CODE_W-1:0] tw_index;
  reg [CODE_W-1:0] tw_code;
  reg [RES_W-1:0] tw_residue;

  // SATURATION
  function signed [OFF_W-1:0] offset_sat;
    input signed [DIFF_W-1:0] value;
    begin
      if (value > $signed({{(DIFF_W - OFF_W) {1'b0}}, OFF_MAX})) offset_sat = OFF_MAX;
      else if (value < $signed({{(DIFF_W - OFF_W) {1'b1}}, OFF_MIN})) offset_sat = OFF_MIN;
      else offset_sat = value[OFF_W-1:0];
    end
  endfunction

  function [DIST_W-1:0] offset_abs;
    input signed [OFF_W-1:0] value;
    reg [DIST_W-1:0] negated;
    begin
      negated = -value[DIST_W-1:0];
      if (value[OFF_W-1]) offset_abs = negated[DIST_W-1:0];
      else offset_abs = value[DIST_W-1:0];
    end
  endfunction

  // grid point of slot s in the window that starts at base
  function signed [DIFF_W-1:0] slot_grid;
    input [IDX_W-1:0] base;
    input [SLOT_W-1:0] slot;
    reg [IDX_W-1:0] index;
    begin
      index = {
        base[IDX_W-1:SLOT_W] + {{(IDX_W - SLOT_W - 1) {1'b0}}, (slot < base[SLOT_W-1:0])}, slot
      };
      slot_grid = $signed({{(DIFF_W - IDX_W - STEP_SHIFT) {1'b0}}, index, {STEP_SHIFT{1'b0}}});
    end
  endfunction

  // BUSY INTERPOLATORS
  // A result waits while its interpolator is anywhere in the pipeline or
  // still has final entries to write. The state that stage A takes in is
  // then final, and it stays so until the result writes it back.
  wire [PI_NUM-1:0] pi_busy;
  generate
    for (gi = 0; gi < PI_NUM; gi = gi + 1) begin : g_busy
      assign pi_busy[gi] = (st_count[gi] != {CNT_W{1'b0}})
          || (a_valid && a_pi == gi)
          || (b_valid && b_pi == gi)
          || (c_valid && c_pi == gi)
          || (d_valid && d_pi == gi)
          || (e_valid && e_pi == gi)
          || (w_valid && w_pi == gi);
    end
  endgenerate

  // Interpolator numbers 13 to 15 have no state and read as zero, so
  // simulation and the netlist agree on them.
  wire in_busy = (in_pi < PI_NUM) ? pi_busy[in_pi] : 1'b0;
  wire in_go = in_valid && !in_busy;
  wire in_free = !in_valid || in_go;
  assign res_ready = (build_state == BUILD_RUN) && in_free && !lb_start;
  wire res_fire = res_valid && res_ready;
  wire wrap_load = (build_state == BUILD_WRAP) && in_free;

  wire [PI_NUM-1:0] pi_count_busy;
  generate
    for (gi = 0; gi < PI_NUM; gi = gi + 1) begin : g_count_busy
      assign pi_count_busy[gi] = (st_count[gi] != {CNT_W{1'b0}});
    end
  endgenerate

  wire pipe_empty = !in_valid && !a_valid && !b_valid && !c_valid && !d_valid && !e_valid;
  wire write_empty = !w_valid && !tw_valid && (pi_count_busy == {PI_NUM{1'b0}});

  // BUILD CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_state <= BUILD_IDLE;
      wrap_pi <= {PI_W{1'b0}};
      done_q <= 1'b0;
      outcome_valid <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (lb_start) begin
        build_state <= BUILD_RUN;
        wrap_pi <= {PI_W{1'b0}};
        outcome_valid <= 1'b0;
      end else begin
        case (build_state)
          BUILD_RUN: begin
            if (res_fire && res_last) build_state <= BUILD_WRAP;
          end
          BUILD_WRAP: begin
            if (wrap_load) begin
              wrap_pi <= wrap_pi + 1'b1;
              if (wrap_pi == PI_LAST) build_state <= BUILD_DRAIN;
            end
          end
          BUILD_DRAIN: begin
            if (pipe_empty && write_empty) begin
              build_state <= BUILD_IDLE;
              done_q <= 1'b1;
              outcome_valid <= 1'b1;
            end
          end
          default: build_state <= BUILD_IDLE;
        endcase
      end
    end
  end

  assign lb_done = done_q;

  // INPUT STAGE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else if (lb_start) begin
      in_valid <= 1'b0;
    end else if (res_fire || wrap_load) begin
      in_valid <= 1'b1;
    end else if (in_go) begin
      in_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (res_fire) begin
      in_pi <= res_pi;
      in_code <= {1'b0, res_code};
      in_xor <= res_xor;
      in_early <= res_early;
      in_wrap <= 1'b0;
    end else if (wrap_load) begin
      in_pi <= wrap_pi;
      in_code <= IDX_WRAP;
      in_xor <= {COUNT_W{1'b0}};
      in_early <= {COUNT_W{1'b0}};
      in_wrap <= 1'b1;
    end
  end

  // MEASURED PHASE
  wire [LOG2_W-1:0] log2_eff = (cfg_log2 < SAMPLE_LOG2_MIN) ? SAMPLE_LOG2_MIN :
      (cfg_log2 > SAMPLE_LOG2_MAX) ? SAMPLE_LOG2_MAX : cfg_log2;
  wire [LOG2_W-1:0] fold_shift = 4'd15 - log2_eff;
  wire [PHASE_W-1:0] folded = {1'b0, in_xor} << fold_shift;
  wire [COUNT_W-1:0] half_count = {{(COUNT_W - 1) {1'b0}}, 1'b1} << (log2_eff - 1'b1);
  wire early_high = in_early > half_count;
  wire [PHASE_W-1:0] measured = early_high ? folded : ({PHASE_W{1'b0}} - folded);

  // PIPELINE VALIDS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      b_valid <= 1'b0;
      c_valid <= 1'b0;
      d_valid <= 1'b0;
      e_valid <= 1'b0;
    end else if (lb_start) begin
      a_valid <= 1'b0;
      b_valid <= 1'b0;
      c_valid <= 1'b0;
      d_valid <= 1'b0;
      e_valid <= 1'b0;
    end else begin
      a_valid <= in_go;
      b_valid <= a_valid;
      c_valid <= b_valid;
      d_valid <= c_valid;
      e_valid <= d_valid;
    end
  end

  // STAGE A
  always @(posedge clk) begin
    a_pi   <= in_pi;
    a_code <= in_code;
    a_wrap <= in_wrap;
    a_meas <= measured;
    if (in_pi < PI_NUM) begin
      a_prev_meas  <= st_meas[in_pi];
      a_prev_phase <= st_phase[in_pi];
    end else begin
      a_prev_meas  <= {PHASE_W{1'b0}};
      a_prev_phase <= {DIFF_W{1'b0}};
    end
  end

  // STAGE B
  wire [PHASE_W-1:0] meas_step = a_meas - a_prev_meas;
  wire signed [DIFF_W-1:0] phase_step = {{(DIFF_W - PHASE_W) {meas_step[PHASE_W-1]}}, meas_step};
  wire signed [DIFF_W-1:0] prev_phase = a_prev_phase;
  wire signed [DIFF_W-1:0] prev_max = (a_pi < PI_NUM) ? st_max[a_pi] : {DIFF_W{1'b0}};
  wire [IDX_W-1:0] prev_code = (a_pi < PI_NUM) ? st_code[a_pi] : {IDX_W{1'b0}};
  wire [IDX_W-1:0] prev_max_code = (a_pi < PI_NUM) ? st_max_code[a_pi] : {IDX_W{1'b0}};
  wire prev_is_max = prev_phase > prev_max;

  always @(posedge clk) begin
    b_pi   <= a_pi;
    b_code <= a_code;
    b_wrap <= a_wrap;
    b_meas <= a_meas;
    if (a_wrap) b_phase <= WRAP_PHASE;
    else if (a_code == {IDX_W{1'b0}}) b_phase <= {DIFF_W{1'b0}};
    else b_phase <= prev_phase + phase_step;
    b_max <= prev_is_max ? prev_phase : prev_max;
    b_max_code <= prev_is_max ? prev_code : prev_max_code;
  end

  // STAGE C
  wire signed [DIFF_W-1:0] mono_tol = $signed(
      {{(DIFF_W - TOL_W) {1'b0}}, cfg_mono_tol, {RES_SHIFT{1'b0}}}
  );
  wire signed [DIFF_W-1:0] mono_floor = b_max - mono_tol;
  wire b_checked = !b_wrap && (b_code != {IDX_W{1'b0}});
  wire mono_bad = b_checked && (b_phase < mono_floor);
  wire span_bad = !b_wrap && (b_code == IDX_LAST) && ((b_phase < SPAN_LOW) || (b_phase > SPAN_HIGH));
  wire [IDX_W-1:0] b_base = (b_pi < PI_NUM) ? st_base[b_pi] : {IDX_W{1'b0}};

  always @(posedge clk) begin
    c_pi <= b_pi;
    c_code <= b_code;
    c_wrap <= b_wrap;
    c_meas <= b_meas;
    c_phase <= b_phase;
    c_max <= b_max;
    c_max_code <= b_max_code;
    c_max_new <= (b_phase > b_max) ? b_phase : b_max;
    for (i = 0; i < SLOT_NUM; i = i + 1) begin
      c_diff[i] <= b_phase - slot_grid(b_base, i[SLOT_W-1:0]);
    end
  end

  // STAGE D
  wire signed [DIFF_W-1:0] limit_tol = c_max_new - mono_tol;
  wire [SLOT_NUM*IDX_W-1:0] upd_code;
  wire [SLOT_NUM*OFF_W-1:0] upd_off;

  generate
    for (gs = 0; gs < SLOT_NUM; gs = gs + 1) begin : g_update
      localparam [SLOT_W-1:0] SLOT_ID = gs;
      wire signed [OFF_W-1:0] new_off = offset_sat(c_diff[gs]);
      wire [PI_W+SLOT_W-1:0] slot_index = {c_pi, SLOT_ID};
      wire signed [OFF_W-1:0] old_off = (slot_index < SLOT_TOTAL) ? slot_off[slot_index] : {OFF_W{1'b0}};
      wire [IDX_W-1:0] old_code = (slot_index < SLOT_TOTAL) ? slot_code[slot_index] : {IDX_W{1'b0}};
      wire nearer = offset_abs(new_off) < offset_abs(old_off);
      assign upd_off[gs*OFF_W+:OFF_W]  = nearer ? new_off : old_off;
      assign upd_code[gs*IDX_W+:IDX_W] = nearer ? c_code : old_code;
    end
  endgenerate

  always @(posedge clk) begin
    d_pi <= c_pi;
    d_code <= c_code;
    d_wrap <= c_wrap;
    d_meas <= c_meas;
    d_phase <= c_phase;
    d_max <= c_max;
    d_max_code <= c_max_code;
    d_max_new <= c_max_new;
    d_limit <= (limit_tol < WRAP_PHASE) ? limit_tol : WRAP_PHASE;
    for (i = 0; i < SLOT_NUM; i = i + 1) begin
      d_slot_code[i] <= upd_code[i*IDX_W+:IDX_W];
      d_slot_off[i]  <= upd_off[i*OFF_W+:OFF_W];
    end
  end

  // STAGE E
  // A grid point is final when every later code, at or above the highest
  // phase minus the tolerance, and the wrap code at 65,536 are no nearer.
  wire [IDX_W-1:0] d_base = (d_pi < PI_NUM) ? st_base[d_pi] : {IDX_W{1'b0}};
  wire [SLOT_NUM-1:0] slot_final;

  generate
    for (gs = 0; gs < SLOT_NUM; gs = gs + 1) begin : g_final
      localparam [SLOT_W-1:0] SLOT_ID = gs;
      wire signed [DIFF_W-1:0] room = d_limit - slot_grid(d_base, SLOT_ID);
      wire signed [DIFF_W-1:0] best_dist = $signed(
          {{(DIFF_W - DIST_W) {1'b0}}, offset_abs(d_slot_off[gs])}
      );
      assign slot_final[gs] = d_wrap || (best_dist <= room);
    end
  endgenerate

  always @(posedge clk) begin
    e_pi <= d_pi;
    e_code <= d_code;
    e_wrap <= d_wrap;
    e_meas <= d_meas;
    e_phase <= d_phase;
    e_max <= d_max;
    e_max_code <= d_max_code;
    e_max_new <= d_max_new;
    e_final <= slot_final;
    e_base <= d_base;
    for (i = 0; i < SLOT_NUM; i = i + 1) begin
      e_slot_code[i] <= d_slot_code[i];
      e_slot_off[i]  <= d_slot_off[i];
    end
  end

  // FINAL RUN FROM THE BASE
  reg [SLOT_NUM-1:0] final_rot;
  reg [SLOT_W-1:0] rot_slot;
  reg [IDX_W-1:0] final_run;

  always @(*) begin
    for (i = 0; i < SLOT_NUM; i = i + 1) begin
      rot_slot = e_base[SLOT_W-1:0] + i[SLOT_W-1:0];
      final_rot[i] = e_final[rot_slot];
    end
  end

  always @(*) begin
    final_run = SLOT_NUM[IDX_W-1:0];
    for (i = SLOT_NUM - 1; i >= 0; i = i - 1) begin
      if (!final_rot[i]) final_run = i[IDX_W-1:0];
    end
  end

  wire [IDX_W-1:0] index_left = IDX_WRAP - e_base;
  wire [IDX_W-1:0] write_count = e_wrap ? index_left : ((final_run < index_left) ? final_run : index_left);
  wire [IDX_W-1:0] base_next = e_base + write_count;
  wire [IDX_W-1:0] window_top = base_next + 8'd7;

  // The window can no longer hold the grid points that the codes seen so
  // far may win. This never happens on a table that passes the monotonic
  // and gap checks.
  wire overflow = !e_wrap && (base_next <= OVF_BASE_MAX) && (e_max_new >= $signed(
      {{(DIFF_W - IDX_W - STEP_SHIFT) {1'b0}}, window_top, {STEP_SHIFT{1'b0}}}
  ));

  // WRITE SELECTION
  reg [PI_W-1:0] pick_pi;
  reg pick_valid;

  always @(*) begin
    pick_pi = {PI_W{1'b0}};
    pick_valid = 1'b0;
    for (i = PI_NUM - 1; i >= 0; i = i - 1) begin
      if (pi_count_busy[i]) begin
        pick_pi = i[PI_W-1:0];
        pick_valid = 1'b1;
      end
    end
  end

  wire w_go = w_valid && (!tw_valid || tw_ready) && !lb_start;
  wire pick_go = pick_valid && (!w_valid || w_go) && !lb_start;
  wire [IDX_W-1:0] pick_base = (pick_pi < PI_NUM) ? st_base[pick_pi] : {IDX_W{1'b0}};
  wire [PI_W+SLOT_W-1:0] pick_slot = {pick_pi, pick_base[SLOT_W-1:0]};

  // ENTERING GRID POINT
  // The grid point that takes over the slot lies above every code before
  // the last one, so only the highest of those and the last code compete.
  // Their phases are taken into the write stage with the pick. They cannot
  // change before the write, because the interpolator stays busy from its
  // write back until its last entry is written.
  wire [IDX_W-1:0] enter_index = w_index + 8'd8;
  wire signed [DIFF_W-1:0] enter_grid = $signed(
      {{(DIFF_W - IDX_W - STEP_SHIFT) {1'b0}}, enter_index, {STEP_SHIFT{1'b0}}}
  );
  wire signed [DIFF_W-1:0] last_phase = w_last_phase;
  wire signed [DIFF_W-1:0] high_phase = w_high_phase;
  wire signed [DIFF_W:0] pair_sum = {last_phase[DIFF_W-1], last_phase} + {high_phase[DIFF_W-1], high_phase};
  wire signed [DIFF_W:0] grid_twice = {enter_grid, 1'b0};
  wire last_below = last_phase < enter_grid;
  wire last_wins = last_below ? (last_phase > high_phase) : (pair_sum < grid_twice);
  wire signed [OFF_W-1:0] enter_off = last_wins ? offset_sat(
      last_phase - enter_grid
  ) : offset_sat(
      high_phase - enter_grid
  );
  wire [IDX_W-1:0] last_code = (w_pi < PI_NUM) ? st_code[w_pi] : {IDX_W{1'b0}};
  wire [IDX_W-1:0] high_code = (w_pi < PI_NUM) ? st_max_code[w_pi] : {IDX_W{1'b0}};
  wire [IDX_W-1:0] enter_code = last_wins ? last_code : high_code;

  // ENTRY CHECKS
  wire [DIST_W-1:0] w_dist = offset_abs(w_off);
  wire signed [OFF_W-1:0] prev_off = (w_pi < PI_NUM) ? st_prev_off[w_pi] : {OFF_W{1'b0}};
  wire signed [STEP_DIFF_W-1:0] step_diff = STEP_NOMINAL + {{(STEP_DIFF_W - OFF_W) {w_off[OFF_W-1]}}, w_off}
      - {{(STEP_DIFF_W - OFF_W) {prev_off[OFF_W-1]}}, prev_off};
  wire step_gap = (w_index != {IDX_W{1'b0}}) && ((step_diff > STEP_GAP_LIMIT) || (step_diff < -STEP_GAP_LIMIT));
  wire entry_bad = (w_dist > GAP_LIMIT) || step_gap;

  // RESIDUE
  wire signed [RES_SUM_W-1:0] res_sum = {w_off[OFF_W-1], w_off} + 14'sd8;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [RES_SUM_W-1:0] res_shifted = res_sum >>> RES_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [RES_W+1:0] res_full = res_shifted[RES_W+1:0];
  wire [RES_W-1:0] res_clamped = (res_full > RES_MAX) ? RES_MAX[RES_W-1:0] :
      (res_full < RES_MIN) ? RES_MIN[RES_W-1:0] : res_full[RES_W-1:0];

  // WRITE STAGE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid <= 1'b0;
    end else if (lb_start) begin
      w_valid <= 1'b0;
    end else if (pick_go) begin
      w_valid <= 1'b1;
    end else if (w_go) begin
      w_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pick_go) begin
      w_pi <= pick_pi;
      w_index <= pick_base;
      if (pick_slot < SLOT_TOTAL) begin
        w_code <= slot_code[pick_slot][CODE_W-1:0];
        w_off  <= slot_off[pick_slot];
      end else begin
        w_code <= {CODE_W{1'b0}};
        w_off  <= {OFF_W{1'b0}};
      end
      if (pick_pi < PI_NUM) begin
        w_last_phase <= st_phase[pick_pi];
        w_high_phase <= st_max[pick_pi];
      end else begin
        w_last_phase <= {DIFF_W{1'b0}};
        w_high_phase <= {DIFF_W{1'b0}};
      end
    end
  end

  // SLOT REFILL
  // The entering grid point is stored one cycle after its entry is written,
  // so the fan-out to every slot starts at a register. Nothing reads the slot
  // sooner, because its next pick is eight entries away and the next result
  // of the interpolator reads the slots three cycles after it enters.
  wire [  PI_NUM-1:0] w_pi_hot = {{(PI_NUM - 1) {1'b0}}, 1'b1} << w_pi;
  wire [SLOT_NUM-1:0] w_slot_hot = {{(SLOT_NUM - 1) {1'b0}}, 1'b1} << w_index[SLOT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_pi_hot <= {PI_NUM{1'b0}};
    end else begin
      refill_pi_hot <= w_go ? w_pi_hot : {PI_NUM{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (w_go) begin
      refill_slot_hot <= w_slot_hot;
      refill_code <= enter_code;
      refill_off <= enter_off;
    end
  end

  // TABLE WRITE OUTPUT
  // A pending write is kept across lb_start so that a transfer is never
  // withdrawn.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tw_valid <= 1'b0;
    end else if (w_go) begin
      tw_valid <= 1'b1;
    end else if (tw_ready) begin
      tw_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (w_go) begin
      tw_pi <= w_pi;
      tw_index <= w_index[CODE_W-1:0];
      tw_code <= w_code;
      tw_residue <= res_clamped;
    end
  end

  // PER INTERPOLATOR CONTROL
  generate
    for (gi = 0; gi < PI_NUM; gi = gi + 1) begin : g_pi_ctrl
      wire wb_here = e_valid && (e_pi == gi);
      wire pick_here = pick_go && (pick_pi == gi);
      wire w_here = w_go && (w_pi == gi);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          st_base[gi] <= {IDX_W{1'b0}};
          st_count[gi] <= {CNT_W{1'b0}};
          fail_mono[gi] <= 1'b0;
          fail_span[gi] <= 1'b0;
          fail_overflow[gi] <= 1'b0;
          fail_entry[gi] <= 1'b0;
        end else if (lb_start) begin
          st_base[gi] <= {IDX_W{1'b0}};
          st_count[gi] <= {CNT_W{1'b0}};
          fail_mono[gi] <= 1'b0;
          fail_span[gi] <= 1'b0;
          fail_overflow[gi] <= 1'b0;
          fail_entry[gi] <= 1'b0;
        end else begin
          if (wb_here) st_count[gi] <= write_count;
          else if (pick_here) st_count[gi] <= st_count[gi] - 1'b1;
          if (pick_here) st_base[gi] <= st_base[gi] + 1'b1;
          if (b_valid && b_pi == gi && mono_bad) fail_mono[gi] <= 1'b1;
          if (b_valid && b_pi == gi && span_bad) fail_span[gi] <= 1'b1;
          if (wb_here && overflow) fail_overflow[gi] <= 1'b1;
          if (w_here && entry_bad) fail_entry[gi] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (lb_start) begin
          st_phase[gi] <= PHASE_MIN;
          st_code[gi] <= {IDX_W{1'b0}};
          st_max[gi] <= PHASE_MIN;
          st_max_code[gi] <= {IDX_W{1'b0}};
          st_prev_off[gi] <= {OFF_W{1'b0}};
        end else begin
          if (wb_here) begin
            st_phase[gi] <= e_phase;
            st_code[gi] <= e_code;
            st_max[gi] <= e_max;
            st_max_code[gi] <= e_max_code;
            st_meas[gi] <= e_meas;
          end
          if (w_here) st_prev_off[gi] <= w_off;
        end
      end

      for (gs = 0; gs < SLOT_NUM; gs = gs + 1) begin : g_slot
        wire refill_here = refill_pi_hot[gi] && refill_slot_hot[gs];

        always @(posedge clk) begin
          if (lb_start) begin
            slot_code[gi*SLOT_NUM+gs] <= {IDX_W{1'b0}};
            slot_off[gi*SLOT_NUM+gs]  <= OFF_MAX;
          end else if (wb_here) begin
            slot_code[gi*SLOT_NUM+gs] <= e_slot_code[gs];
            slot_off[gi*SLOT_NUM+gs]  <= e_slot_off[gs];
          end else if (refill_here) begin
            slot_code[gi*SLOT_NUM+gs] <= refill_code;
            slot_off[gi*SLOT_NUM+gs]  <= refill_off;
          end
        end
      end
    end
  endgenerate

  // OUTCOME
  assign lb_fail_mono = fail_mono;
  assign lb_fail_gap = fail_overflow | fail_entry;
  assign lb_fail_span = fail_span;
  assign lb_pass = {PI_NUM{outcome_valid}} & ~(fail_mono | fail_overflow | fail_entry | fail_span);

endmodule
