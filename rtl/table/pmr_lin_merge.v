// Pending grid points of the table build, final entries and table writes.

module pmr_lin_merge (
    clk,
    rst_n,
    lb_start,
    cfg_mono_tol,
    un_valid,
    un_pi,
    un_code,
    un_wrap,
    un_meas,
    un_phase,
    un_max,
    un_max_code,
    un_max_new,
    un_diff,
    un_last_phase,
    un_last_code,
    un_high_phase,
    un_high_code,
    mg_wb_valid,
    mg_wb_pi,
    mg_wb_code,
    mg_wb_meas,
    mg_wb_phase,
    mg_wb_max,
    mg_wb_max_code,
    mg_base,
    mg_busy,
    mg_idle,
    mg_fail_overflow,
    mg_fail_entry,
    tw_valid,
    tw_ready,
    tw_pi,
    tw_index,
    tw_code,
    tw_residue
);

  `include "pmr_defs.vh"
  `include "pmr_reg_defs.vh"
  `include "pmr_lin_defs.vh"

  input clk;
  input rst_n;
  input lb_start;  // pulse, clears every interpolator's state
  input [MONO_TOL_W-1:0] cfg_mono_tol;
  // UNWRAPPED CODE, one per cycle from stage 4 of the builder
  input un_valid;
  input [PI_W-1:0] un_pi;
  input [IDX_W-1:0] un_code;
  input un_wrap;
  input [PHASE_W-1:0] un_meas;
  input signed [DIFF_W-1:0] un_phase;
  input signed [DIFF_W-1:0] un_max;
  input [IDX_W-1:0] un_max_code;
  input signed [DIFF_W-1:0] un_max_new;
  input [SLOT_NUM*DIFF_W-1:0] un_diff;  // phase minus the grid point of each slot
  // LAST CODES OF EVERY INTERPOLATOR
  input [PI_NUM*DIFF_W-1:0] un_last_phase;
  input [PI_NUM*IDX_W-1:0] un_last_code;
  input [PI_NUM*DIFF_W-1:0] un_high_phase;
  input [PI_NUM*IDX_W-1:0] un_high_code;
  // WRITE BACK OF THE LAST CODE
  output mg_wb_valid;
  output [PI_W-1:0] mg_wb_pi;
  output [IDX_W-1:0] mg_wb_code;
  output [PHASE_W-1:0] mg_wb_meas;
  output signed [DIFF_W-1:0] mg_wb_phase;
  output signed [DIFF_W-1:0] mg_wb_max;
  output [IDX_W-1:0] mg_wb_max_code;
  // STATE
  output [PI_NUM*IDX_W-1:0] mg_base;  // lowest index not yet written
  output [PI_NUM-1:0] mg_busy;
  output mg_idle;
  output [PI_NUM-1:0] mg_fail_overflow;
  output [PI_NUM-1:0] mg_fail_entry;
  // TABLE WRITES
  output tw_valid;
  input tw_ready;
  output [PI_W-1:0] tw_pi;
  output [CODE_W-1:0] tw_index;
  output [CODE_W-1:0] tw_code;
  output [RES_W-1:0] tw_residue;

  // LOCAL SIZES
  localparam SLOT_TOTAL = PI_NUM * SLOT_NUM;
  localparam PI_SLOTS = 1 << PI_W;  // every value of an interpolator number
  localparam PAD_NUM = PI_SLOTS - PI_NUM;
  localparam OFF_W = 13;  // entry phase minus grid point, saturated
  localparam DIST_W = 12;
  localparam CNT_W = 8;  // final entries waiting, up to 128
  localparam RES_SUM_W = 14;
  localparam STEP_DIFF_W = 15;

  // LOCAL CONSTANTS
  localparam [IDX_W-1:0] OVF_BASE_MAX = 8'd120;  // window still short of index 127
  localparam signed [OFF_W-1:0] OFF_MAX = 13'sd4095;
  localparam signed [OFF_W-1:0] OFF_MIN = -13'sd4095;
  localparam [DIST_W-1:0] GAP_LIMIT = 12'd1536;
  localparam signed [STEP_DIFF_W-1:0] STEP_GAP_LIMIT = 15'sd1536;
  localparam signed [STEP_DIFF_W-1:0] STEP_NOMINAL = 15'sd512;
  localparam signed [RES_W+1:0] RES_MAX = 10'sd127;
  localparam signed [RES_W+1:0] RES_MIN = -10'sd128;

  genvar gi;
  genvar gs;
  integer i;

  // PER INTERPOLATOR STATE
  reg signed [OFF_W-1:0] st_prev_off_q[0:PI_NUM-1];  // last written entry
  reg [IDX_W-1:0] st_base_q[0:PI_NUM-1];  // lowest index not yet written
  reg [CNT_W-1:0] st_count_q[0:PI_NUM-1];  // final entries not yet written
  reg [PI_NUM-1:0] fail_overflow_q;
  reg [PI_NUM-1:0] fail_entry_q;
  reg [IDX_W-1:0] slot_code_q[0:SLOT_TOTAL-1];  // best code of a pending grid point
  reg signed [OFF_W-1:0] slot_off_q[0:SLOT_TOTAL-1];  // its phase minus the grid point

  // STAGE 5, slot update
  reg p5_valid_q;
  reg [PI_W-1:0] p5_pi_q;
  reg [IDX_W-1:0] p5_code_q;
  reg p5_wrap_q;
  reg [PHASE_W-1:0] p5_meas_q;
  reg signed [DIFF_W-1:0] p5_phase_q;
  reg signed [DIFF_W-1:0] p5_max_q;
  reg [IDX_W-1:0] p5_max_code_q;
  reg signed [DIFF_W-1:0] p5_max_new_q;
  reg signed [DIFF_W-1:0] p5_limit_q;
  reg [IDX_W-1:0] p5_slot_code_q[0:SLOT_NUM-1];
  reg signed [OFF_W-1:0] p5_slot_off_q[0:SLOT_NUM-1];

  // STAGE 6, final grid points and write back
  reg p6_valid_q;
  reg [PI_W-1:0] p6_pi_q;
  reg [IDX_W-1:0] p6_code_q;
  reg p6_wrap_q;
  reg [PHASE_W-1:0] p6_meas_q;
  reg signed [DIFF_W-1:0] p6_phase_q;
  reg signed [DIFF_W-1:0] p6_max_q;
  reg [IDX_W-1:0] p6_max_code_q;
  reg signed [DIFF_W-1:0] p6_max_new_q;
  reg [SLOT_NUM-1:0] p6_final_q;
  reg [IDX_W-1:0] p6_base_q;
  reg [IDX_W-1:0] p6_slot_code_q[0:SLOT_NUM-1];
  reg signed [OFF_W-1:0] p6_slot_off_q[0:SLOT_NUM-1];

  // STAGE 7, entry write
  reg p7_valid_q;
  reg [PI_W-1:0] p7_pi_q;
  reg [IDX_W-1:0] p7_index_q;
  reg [CODE_W-1:0] p7_code_q;
  reg signed [OFF_W-1:0] p7_off_q;
  reg signed [DIFF_W-1:0] p7_last_phase_q;  // for the entering grid point
  reg signed [DIFF_W-1:0] p7_high_phase_q;
  reg signed [DIFF_W:0] p7_pair_sum_q;
  reg [IDX_W-1:0] p7_enter_index_q;

  // STAGE 8, slot refill
  reg [PI_NUM-1:0] p8_pi_hot_q;  // all low when no refill is due
  reg [SLOT_NUM-1:0] p8_slot_hot_q;
  reg [IDX_W-1:0] p8_code_q;
  reg signed [OFF_W-1:0] p8_off_q;

  // TABLE WRITE OUTPUT
  reg tw_valid_q;
  reg [PI_W-1:0] tw_pi_q;
  reg [CODE_W-1:0] tw_index_q;
  reg [CODE_W-1:0] tw_code_q;
  reg [RES_W-1:0] tw_residue_q;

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

  // BUSY INTERPOLATORS
  wire [PI_NUM-1:0] pi_count_busy;
  generate
    for (gi = 0; gi < PI_NUM; gi = gi + 1) begin : g_busy
      assign mg_busy[gi] = (st_count_q[gi] != {CNT_W{1'b0}})
          || (p5_valid_q && p5_pi_q == gi)
          || (p6_valid_q && p6_pi_q == gi)
          || (p7_valid_q && p7_pi_q == gi);
      assign pi_count_busy[gi] = (st_count_q[gi] != {CNT_W{1'b0}});
      assign mg_base[gi*IDX_W+:IDX_W] = st_base_q[gi];
    end
  endgenerate

  assign mg_idle = !p5_valid_q && !p6_valid_q && !p7_valid_q && !tw_valid_q
      && (pi_count_busy == {PI_NUM{1'b0}});

  // PIPELINE VALIDS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p5_valid_q <= 1'b0;
      p6_valid_q <= 1'b0;
    end else if (lb_start) begin
      p5_valid_q <= 1'b0;
      p6_valid_q <= 1'b0;
    end else begin
      p5_valid_q <= un_valid;
      p6_valid_q <= p5_valid_q;
    end
  end

  // STAGE 5
  wire signed [DIFF_W-1:0] mono_tol = $signed(
      {{(DIFF_W - TOL_W) {1'b0}}, cfg_mono_tol, {RES_SHIFT{1'b0}}}
  );
  wire signed [DIFF_W-1:0] limit_tol = un_max_new - mono_tol;
  wire [SLOT_NUM*IDX_W-1:0] upd_code;
  wire [SLOT_NUM*OFF_W-1:0] upd_off;

  generate
    for (gs = 0; gs < SLOT_NUM; gs = gs + 1) begin : g_update
      localparam [SLOT_W-1:0] SLOT_ID = gs;
      wire signed [OFF_W-1:0] new_off = offset_sat(un_diff[gs*DIFF_W+:DIFF_W]);
      wire [PI_W+SLOT_W-1:0] slot_index = {un_pi, SLOT_ID};
      wire signed [OFF_W-1:0] old_off = (slot_index < SLOT_TOTAL) ? slot_off_q[slot_index] : {OFF_W{1'b0}};
      wire [IDX_W-1:0] old_code = (slot_index < SLOT_TOTAL) ? slot_code_q[slot_index] : {IDX_W{1'b0}};
      wire nearer = offset_abs(new_off) < offset_abs(old_off);
      assign upd_off[gs*OFF_W+:OFF_W]  = nearer ? new_off : old_off;
      assign upd_code[gs*IDX_W+:IDX_W] = nearer ? un_code : old_code;
    end
  endgenerate

  always @(posedge clk) begin
    p5_pi_q <= un_pi;
    p5_code_q <= un_code;
    p5_wrap_q <= un_wrap;
    p5_meas_q <= un_meas;
    p5_phase_q <= un_phase;
    p5_max_q <= un_max;
    p5_max_code_q <= un_max_code;
    p5_max_new_q <= un_max_new;
    p5_limit_q <= (limit_tol < WRAP_PHASE) ? limit_tol : WRAP_PHASE;
    for (i = 0; i < SLOT_NUM; i = i + 1) begin
      p5_slot_code_q[i] <= upd_code[i*IDX_W+:IDX_W];
      p5_slot_off_q[i]  <= upd_off[i*OFF_W+:OFF_W];
    end
  end

  // STAGE 6
  // A grid point is final when every later code, at or above the highest
  // phase minus the tolerance, and the wrap code at 65,536 are no nearer.
  wire [IDX_W-1:0] p5_base = (p5_pi_q < PI_NUM) ? st_base_q[p5_pi_q] : {IDX_W{1'b0}};
  wire [SLOT_NUM-1:0] slot_final;

  generate
    for (gs = 0; gs < SLOT_NUM; gs = gs + 1) begin : g_final
      localparam [SLOT_W-1:0] SLOT_ID = gs;
      wire signed [DIFF_W-1:0] room = p5_limit_q - slot_grid(p5_base, SLOT_ID);
      wire signed [DIFF_W-1:0] best_dist = $signed(
          {{(DIFF_W - DIST_W) {1'b0}}, offset_abs(p5_slot_off_q[gs])}
      );
      assign slot_final[gs] = p5_wrap_q || (best_dist <= room);
    end
  endgenerate

  always @(posedge clk) begin
    p6_pi_q <= p5_pi_q;
    p6_code_q <= p5_code_q;
    p6_wrap_q <= p5_wrap_q;
    p6_meas_q <= p5_meas_q;
    p6_phase_q <= p5_phase_q;
    p6_max_q <= p5_max_q;
    p6_max_code_q <= p5_max_code_q;
    p6_max_new_q <= p5_max_new_q;
    p6_final_q <= slot_final;
    p6_base_q <= p5_base;
    for (i = 0; i < SLOT_NUM; i = i + 1) begin
      p6_slot_code_q[i] <= p5_slot_code_q[i];
      p6_slot_off_q[i]  <= p5_slot_off_q[i];
    end
  end

  // FINAL RUN FROM THE BASE
  reg [SLOT_NUM-1:0] final_rot;
  reg [SLOT_W-1:0] rot_slot;
  reg [IDX_W-1:0] final_run;

  always @(*) begin
    for (i = 0; i < SLOT_NUM; i = i + 1) begin
      rot_slot = p6_base_q[SLOT_W-1:0] + i[SLOT_W-1:0];
      final_rot[i] = p6_final_q[rot_slot];
    end
  end

  always @(*) begin
    final_run = SLOT_NUM[IDX_W-1:0];
    for (i = SLOT_NUM - 1; i >= 0; i = i - 1) begin
      if (!final_rot[i]) final_run = i[IDX_W-1:0];
    end
  end

  wire [IDX_W-1:0] index_left = IDX_WRAP - p6_base_q;
  wire [IDX_W-1:0] write_count = p6_wrap_q ? index_left : ((final_run < index_left) ? final_run : index_left);
  wire [IDX_W-1:0] base_next = p6_base_q + write_count;
  wire [IDX_W-1:0] window_top = base_next + 8'd7;

  // The window can no longer hold the grid points that the codes seen so
  // far may win. This never happens on a table that passes the monotonic
  // and gap checks.
  wire overflow = !p6_wrap_q && (base_next <= OVF_BASE_MAX) && (p6_max_new_q >= $signed(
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

  wire p7_go = p7_valid_q && (!tw_valid_q || tw_ready) && !lb_start;
  wire pick_go = pick_valid && (!p7_valid_q || p7_go) && !lb_start;
  wire [IDX_W-1:0] pick_base = (pick_pi < PI_NUM) ? st_base_q[pick_pi] : {IDX_W{1'b0}};
  wire [PI_W+SLOT_W-1:0] pick_slot = {pick_pi, pick_base[SLOT_W-1:0]};

  // UNWRAP STATE BY INTERPOLATOR
  // Padded with zeros to every interpolator number, so a select by
  // interpolator never passes the end of a bus.
  wire [PI_SLOTS*IDX_W-1:0] last_code_all = {{(PAD_NUM * IDX_W) {1'b0}}, un_last_code};
  wire [PI_SLOTS*IDX_W-1:0] high_code_all = {{(PAD_NUM * IDX_W) {1'b0}}, un_high_code};
  wire [PI_SLOTS*DIFF_W-1:0] last_phase_all = {{(PAD_NUM * DIFF_W) {1'b0}}, un_last_phase};
  wire [PI_SLOTS*DIFF_W-1:0] high_phase_all = {{(PAD_NUM * DIFF_W) {1'b0}}, un_high_phase};
  wire signed [DIFF_W-1:0] pick_last_phase = last_phase_all[pick_pi*DIFF_W+:DIFF_W];
  wire signed [DIFF_W-1:0] pick_high_phase = high_phase_all[pick_pi*DIFF_W+:DIFF_W];

  // PAIR SUM BY INTERPOLATOR
  // Each interpolator's sum is formed ahead of the pick and only the sum is
  // selected, to keep the adder off the path from the pending counts.
  wire [PI_SLOTS*(DIFF_W+1)-1:0] pair_sum_all;

  generate
    for (gi = 0; gi < PI_SLOTS; gi = gi + 1) begin : g_pair_sum
      wire signed [DIFF_W-1:0] pi_last_phase = last_phase_all[gi*DIFF_W+:DIFF_W];
      wire signed [DIFF_W-1:0] pi_high_phase = high_phase_all[gi*DIFF_W+:DIFF_W];
      assign pair_sum_all[gi*(DIFF_W+1)+:DIFF_W+1] = {pi_last_phase[DIFF_W-1], pi_last_phase}
          + {pi_high_phase[DIFF_W-1], pi_high_phase};
    end
  endgenerate

  wire signed [DIFF_W:0] pick_pair_sum = pair_sum_all[pick_pi*(DIFF_W+1)+:DIFF_W+1];

  // ENTERING GRID POINT
  // The grid point that takes over the slot lies above every code before
  // the last one, so only the highest of those and the last code compete.
  // Their phases are taken into the write stage with the pick. They cannot
  // change before the write, because the interpolator stays busy from its
  // write back until its last entry is written.
  wire [IDX_W-1:0] enter_index = p7_enter_index_q;
  wire signed [DIFF_W-1:0] enter_grid = $signed(
      {{(DIFF_W - IDX_W - STEP_SHIFT) {1'b0}}, enter_index, {STEP_SHIFT{1'b0}}}
  );
  wire signed [DIFF_W-1:0] last_phase = p7_last_phase_q;
  wire signed [DIFF_W-1:0] high_phase = p7_high_phase_q;
  wire signed [DIFF_W:0] pair_sum = p7_pair_sum_q;
  wire signed [DIFF_W:0] grid_twice = {enter_grid, 1'b0};
  wire last_below = last_phase < enter_grid;
  wire last_wins = last_below ? (last_phase > high_phase) : (pair_sum < grid_twice);
  wire signed [OFF_W-1:0] enter_off = last_wins ? offset_sat(
      last_phase - enter_grid
  ) : offset_sat(
      high_phase - enter_grid
  );
  wire [IDX_W-1:0] last_code = last_code_all[p7_pi_q*IDX_W+:IDX_W];
  wire [IDX_W-1:0] high_code = high_code_all[p7_pi_q*IDX_W+:IDX_W];
  wire [IDX_W-1:0] enter_code = last_wins ? last_code : high_code;

  // ENTRY CHECKS
  wire [DIST_W-1:0] p7_dist = offset_abs(p7_off_q);
  wire signed [OFF_W-1:0] prev_off = (p7_pi_q < PI_NUM) ? st_prev_off_q[p7_pi_q] : {OFF_W{1'b0}};
  wire signed [STEP_DIFF_W-1:0] step_diff = STEP_NOMINAL + {{(STEP_DIFF_W - OFF_W) {p7_off_q[OFF_W-1]}}, p7_off_q}
      - {{(STEP_DIFF_W - OFF_W) {prev_off[OFF_W-1]}}, prev_off};
  wire step_gap = (p7_index_q != {IDX_W{1'b0}}) && ((step_diff > STEP_GAP_LIMIT) || (step_diff < -STEP_GAP_LIMIT));
  wire entry_bad = (p7_dist > GAP_LIMIT) || step_gap;

  // RESIDUE
  wire signed [RES_SUM_W-1:0] res_sum = {p7_off_q[OFF_W-1], p7_off_q} + 14'sd8;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [RES_SUM_W-1:0] res_shifted = res_sum >>> RES_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [RES_W+1:0] res_full = res_shifted[RES_W+1:0];
  wire [RES_W-1:0] res_clamped = (res_full > RES_MAX) ? RES_MAX[RES_W-1:0] :
      (res_full < RES_MIN) ? RES_MIN[RES_W-1:0] : res_full[RES_W-1:0];

  // STAGE 7
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p7_valid_q <= 1'b0;
    end else if (lb_start) begin
      p7_valid_q <= 1'b0;
    end else if (pick_go) begin
      p7_valid_q <= 1'b1;
    end else if (p7_go) begin
      p7_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pick_go) begin
      p7_pi_q <= pick_pi;
      p7_index_q <= pick_base;
      if (pick_slot < SLOT_TOTAL) begin
        p7_code_q <= slot_code_q[pick_slot][CODE_W-1:0];
        p7_off_q  <= slot_off_q[pick_slot];
      end else begin
        p7_code_q <= {CODE_W{1'b0}};
        p7_off_q  <= {OFF_W{1'b0}};
      end
      p7_enter_index_q <= pick_base + 8'd8;
      p7_last_phase_q <= pick_last_phase;
      p7_high_phase_q <= pick_high_phase;
      p7_pair_sum_q <= pick_pair_sum;
    end
  end

  // STAGE 8
  // The entering grid point is stored one cycle after its entry is written,
  // so the fan-out to every slot starts at a register. Nothing reads the slot
  // sooner, because its next pick is eight entries away and the next result
  // of the interpolator reads the slots three cycles after it enters.
  wire [  PI_NUM-1:0] p7_pi_hot = {{(PI_NUM - 1) {1'b0}}, 1'b1} << p7_pi_q;
  wire [SLOT_NUM-1:0] p7_slot_hot = {{(SLOT_NUM - 1) {1'b0}}, 1'b1} << p7_index_q[SLOT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p8_pi_hot_q <= {PI_NUM{1'b0}};
    end else begin
      p8_pi_hot_q <= p7_go ? p7_pi_hot : {PI_NUM{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (p7_go) begin
      p8_slot_hot_q <= p7_slot_hot;
      p8_code_q <= enter_code;
      p8_off_q <= enter_off;
    end
  end

  // TABLE WRITE OUTPUT
  // A pending write is kept across lb_start so that a transfer is never
  // withdrawn.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tw_valid_q <= 1'b0;
    end else if (p7_go) begin
      tw_valid_q <= 1'b1;
    end else if (tw_ready) begin
      tw_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (p7_go) begin
      tw_pi_q <= p7_pi_q;
      tw_index_q <= p7_index_q[CODE_W-1:0];
      tw_code_q <= p7_code_q;
      tw_residue_q <= res_clamped;
    end
  end

  // PER INTERPOLATOR CONTROL
  generate
    for (gi = 0; gi < PI_NUM; gi = gi + 1) begin : g_pi_ctrl
      wire wb_here = p6_valid_q && (p6_pi_q == gi);
      wire pick_here = pick_go && (pick_pi == gi);
      wire p7_here = p7_go && (p7_pi_q == gi);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          st_base_q[gi] <= {IDX_W{1'b0}};
          st_count_q[gi] <= {CNT_W{1'b0}};
          fail_overflow_q[gi] <= 1'b0;
          fail_entry_q[gi] <= 1'b0;
        end else if (lb_start) begin
          st_base_q[gi] <= {IDX_W{1'b0}};
          st_count_q[gi] <= {CNT_W{1'b0}};
          fail_overflow_q[gi] <= 1'b0;
          fail_entry_q[gi] <= 1'b0;
        end else begin
          if (wb_here) st_count_q[gi] <= write_count;
          else if (pick_here) st_count_q[gi] <= st_count_q[gi] - 1'b1;
          if (pick_here) st_base_q[gi] <= st_base_q[gi] + 1'b1;
          if (wb_here && overflow) fail_overflow_q[gi] <= 1'b1;
          if (p7_here && entry_bad) fail_entry_q[gi] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (lb_start) begin
          st_prev_off_q[gi] <= {OFF_W{1'b0}};
        end else if (p7_here) begin
          st_prev_off_q[gi] <= p7_off_q;
        end
      end

      for (gs = 0; gs < SLOT_NUM; gs = gs + 1) begin : g_slot
        wire refill_here = p8_pi_hot_q[gi] && p8_slot_hot_q[gs];

        always @(posedge clk) begin
          if (lb_start) begin
            slot_code_q[gi*SLOT_NUM+gs] <= {IDX_W{1'b0}};
            slot_off_q[gi*SLOT_NUM+gs]  <= OFF_MAX;
          end else if (wb_here) begin
            slot_code_q[gi*SLOT_NUM+gs] <= p6_slot_code_q[gs];
            slot_off_q[gi*SLOT_NUM+gs]  <= p6_slot_off_q[gs];
          end else if (refill_here) begin
            slot_code_q[gi*SLOT_NUM+gs] <= p8_code_q;
            slot_off_q[gi*SLOT_NUM+gs]  <= p8_off_q;
          end
        end
      end
    end
  endgenerate

  // OUTPUTS
  assign mg_wb_valid = p6_valid_q;
  assign mg_wb_pi = p6_pi_q;
  assign mg_wb_code = p6_code_q;
  assign mg_wb_meas = p6_meas_q;
  assign mg_wb_phase = p6_phase_q;
  assign mg_wb_max = p6_max_q;
  assign mg_wb_max_code = p6_max_code_q;
  assign mg_fail_overflow = fail_overflow_q;
  assign mg_fail_entry = fail_entry_q;
  assign tw_valid = tw_valid_q;
  assign tw_pi = tw_pi_q;
  assign tw_index = tw_index_q;
  assign tw_code = tw_code_q;
  assign tw_residue = tw_residue_q;

endmodule
