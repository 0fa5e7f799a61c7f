// Tone watchdog, frequency count and band and ratio verdicts.

module pmr_tone_mon (
    clk,
    rst_n,
    cc_gate_short,
    cc_gate_long,
    cc_activity,
    tone_rst_n_sync,
    cfg_log2,
    cfg_band_min,
    cfg_band_max,
    cfg_qmax,
    cfg_qmax_short,
    cfg_limit,
    cfg_lost_limit,
    tm_short_done,
    tm_long_done,
    tm_band_ok,
    tm_ratio_ok,
    tm_lost,
    tm_short_idle,
    tm_tick,
    tm_short_count,
    tm_long_count
);

  `include "pmr_defs.vh"
  `include "pmr_cal_defs.vh"

  input clk;
  input rst_n;
  input cc_gate_short;  // asynchronous
  input cc_gate_long;  // asynchronous
  input cc_activity;  // asynchronous
  input tone_rst_n_sync;  // asynchronous, tone domain reset
  // CONFIGURATION
  input [LOG2_W-1:0] cfg_log2;
  input [FREQ_SHORT_W-1:0] cfg_band_min;
  input [FREQ_SHORT_W-1:0] cfg_band_max;
  input [QMAX_W-1:0] cfg_qmax;
  input [QMAX_W-1:0] cfg_qmax_short;
  input [LIMIT_W-1:0] cfg_limit;
  input [LOST_W-1:0] cfg_lost_limit;
  // VERDICTS
  output tm_short_done;  // pulse
  output tm_long_done;  // pulse
  output tm_band_ok;  // valid with either done
  output tm_ratio_ok;  // valid with either done
  output tm_lost;  // level
  output tm_short_idle;  // level
  output tm_tick;  // pulse, an edge of the activity toggle
  output [FREQ_SHORT_W-1:0] tm_short_count;
  output [FREQ_LONG_W-1:0] tm_long_count;

  // RATIO CHECK WIDTHS
  localparam FRAC_POINT = FRAC_W + 3;  // F holds the fraction of 8*N/2^K
  localparam SHIFT_W = 5;
  localparam SHIFT_MAX = FRAC_POINT - SAMPLE_LOG2_MIN - LONG_EXTRA_LOG2;
  localparam [SHIFT_W-1:0] SHIFT_SHORT = FRAC_POINT - SHORT_LOG2;
  localparam [SHIFT_W-1:0] SHIFT_LONG_BASE = FRAC_POINT - LONG_EXTRA_LOG2;
  localparam SQ_W = 2 * QMAX_W + SHIFT_MAX;  // q*q shifted
  localparam RHS_W = SQ_W + 1;
  localparam PROD_W = QMAX_W + FRAC_W;
  localparam ORD_SPLIT = 4;  // order bits in the low partial product
  localparam LIMIT_SHIFT = 8;

  // DECLARATIONS
  wire gate_short_sync;
  wire gate_long_sync;
  wire activity_sync;
  wire tone_run_sync;
  wire short_fall;
  wire long_fall;
  wire chk_start;
  wire chk_start_long;
  wire chk_finish;
  wire [FREQ_LONG_W-1:0] start_count;
  wire [SHIFT_W-1:0] start_shift;
  wire [QMAX_W-1:0] start_qmax;
  wire [FRAC_W-1:0] start_frac;
  wire [FRAC_W-1:0] distance;
  wire [RHS_W-1:0] limit_term;
  wire issue_last;
  wire [PROD_W-1:0] p2_prod;

  reg gate_short_q;
  reg gate_long_q;
  reg activity_q;
  reg [FREQ_SHORT_W-1:0] short_run_q;  // clk cycles in the open short window
  reg [FREQ_LONG_W-1:0] long_run_q;
  reg [FREQ_SHORT_W-1:0] tm_short_count;
  reg [FREQ_LONG_W-1:0] tm_long_count;
  reg short_pend_q;
  reg long_pend_q;
  reg [LOST_W:0] quiet_q;  // clk cycles since the last activity edge
  reg tm_lost;

  reg chk_busy_q;
  reg chk_long_q;
  reg chk_run_q;
  reg [QMAX_W-1:0] chk_qmax_q;
  reg [QMAX_W-1:0] ord_q;  // order q being issued
  reg [FRAC_W-1:0] frac_q;  // F
  reg [FRAC_W-1:0] acc_a_q;  // A_q
  reg [SQ_W-1:0] acc_sq_q;  // q*q << (27-K)
  reg [SQ_W-1:0] acc_odd_q;  // (2q+1) << (27-K)
  reg [SQ_W-1:0] odd_step_q;  // 2 << (27-K)
  reg p1_valid_q;
  reg [QMAX_W-1:0] p1_ord_q;
  reg [FRAC_W-1:0] p1_distance_q;
  reg [SQ_W-1:0] p1_sq_q;
  reg [LIMIT_W-1:0] p1_limit_q;
  reg p2_valid_q;
  reg [ORD_SPLIT+FRAC_W-1:0] p2_prod_lo_q;  // q[3:0] * distance
  reg [PROD_W-ORD_SPLIT-1:0] p2_prod_hi_q;  // q[8:4] * distance
  reg [RHS_W-1:0] p2_rhs_q;
  reg chk_fail_q;
  reg tm_short_done;
  reg tm_long_done;
  reg tm_band_ok;
  reg tm_ratio_ok;

  // SYNCHRONIZERS
  pmr_sync_bit u_sync_gate_short (
      .clk(clk),
      .rst_n(rst_n),
      .sync_d(cc_gate_short),
      .sync_q(gate_short_sync)
  );

  pmr_sync_bit u_sync_gate_long (
      .clk(clk),
      .rst_n(rst_n),
      .sync_d(cc_gate_long),
      .sync_q(gate_long_sync)
  );

  pmr_sync_bit u_sync_activity (
      .clk(clk),
      .rst_n(rst_n),
      .sync_d(cc_activity),
      .sync_q(activity_sync)
  );

  pmr_sync_bit u_sync_tone_rst (
      .clk(clk),
      .rst_n(rst_n),
      .sync_d(tone_rst_n_sync),
      .sync_q(tone_run_sync)
  );

  // EDGE DETECT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_short_q <= 1'b0;
      gate_long_q  <= 1'b0;
      activity_q   <= 1'b0;
    end else begin
      gate_short_q <= gate_short_sync;
      gate_long_q  <= gate_long_sync;
      activity_q   <= activity_sync;
    end
  end

  assign short_fall = gate_short_q && !gate_short_sync;
  assign long_fall  = gate_long_q && !gate_long_sync;

  // WINDOW COUNTS
  // Both counters saturate, so a slow tone never wraps into the band.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_run_q <= {FREQ_SHORT_W{1'b0}};
      long_run_q  <= {FREQ_LONG_W{1'b0}};
    end else begin
      if (gate_short_sync && !gate_short_q) begin
        short_run_q <= 1;
      end else if (gate_short_sync && (short_run_q != {FREQ_SHORT_W{1'b1}})) begin
        short_run_q <= short_run_q + 1'b1;
      end

      if (gate_long_sync && !gate_long_q) begin
        long_run_q <= 1;
      end else if (gate_long_sync && (long_run_q != {FREQ_LONG_W{1'b1}})) begin
        long_run_q <= long_run_q + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_short_count <= {FREQ_SHORT_W{1'b0}};
      tm_long_count <= {FREQ_LONG_W{1'b0}};
      short_pend_q <= 1'b0;
      long_pend_q <= 1'b0;
    end else begin
      if (short_fall) begin
        tm_short_count <= short_run_q;
      end
      if (long_fall) begin
        tm_long_count <= long_run_q;
      end
      short_pend_q <= short_fall || (short_pend_q && !(chk_start && !chk_start_long));
      long_pend_q  <= long_fall || (long_pend_q && !chk_start_long);
    end
  end

  // LOST TONE
  // The flag resets high, as the synchronized tone reset does, so a
  // controller reset alone never shows a new loss once the flag clears.
  // The count has one bit more than the limit, so that it can pass a limit
  // of all ones.
  assign tm_tick = (activity_sync != activity_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= {(LOST_W + 1) {1'b0}};
      tm_lost <= 1'b1;
    end else begin
      if (tm_tick) begin
        quiet_q <= {(LOST_W + 1) {1'b0}};
      end else if (quiet_q != {(LOST_W + 1) {1'b1}}) begin
        quiet_q <= quiet_q + 1'b1;
      end
      tm_lost <= !tone_run_sync || (quiet_q > {1'b0, cfg_lost_limit});
    end
  end

  // SHORT SIDE IDLE
  // No short gate is high or falling here and no short window waits for or
  // runs its check, so no short verdict can come until the gate rises again.
  assign tm_short_idle = !gate_short_sync && !gate_short_q && !short_pend_q && !(chk_busy_q && !chk_long_q);

  // RATIO CHECK START
  // The short window is checked first when both are waiting.
  assign chk_start = !chk_busy_q && (short_pend_q || long_pend_q);
  assign chk_start_long = chk_start && !short_pend_q;
  assign start_count = chk_start_long ? tm_long_count : {{(FREQ_LONG_W - FREQ_SHORT_W) {1'b0}}, tm_short_count};
  assign start_shift = chk_start_long ? (SHIFT_LONG_BASE - {1'b0, cfg_log2}) : SHIFT_SHORT;
  assign start_qmax = chk_start_long ? cfg_qmax : cfg_qmax_short;
  assign start_frac = start_count << start_shift;

  // ORDER ISSUE
  // A_q, q*q and 2q+1 follow q by addition, so no multiplier is needed
  // before the product stage.
  assign issue_last = (ord_q == chk_qmax_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_busy_q <= 1'b0;
      chk_long_q <= 1'b0;
      chk_run_q <= 1'b0;
      chk_qmax_q <= {QMAX_W{1'b0}};
      ord_q <= {QMAX_W{1'b0}};
      frac_q <= {FRAC_W{1'b0}};
      acc_a_q <= {FRAC_W{1'b0}};
      acc_sq_q <= {SQ_W{1'b0}};
      acc_odd_q <= {SQ_W{1'b0}};
      odd_step_q <= {SQ_W{1'b0}};
    end else if (chk_start) begin
      chk_busy_q <= 1'b1;
      chk_long_q <= chk_start_long;
      chk_run_q <= (start_qmax != {QMAX_W{1'b0}});
      chk_qmax_q <= start_qmax;
      ord_q <= 1;
      frac_q <= start_frac;
      acc_a_q <= start_frac;
      acc_sq_q <= {{(SQ_W - 1) {1'b0}}, 1'b1} << start_shift;
      acc_odd_q <= {{(SQ_W - 2) {1'b0}}, 2'd3} << start_shift;
      odd_step_q <= {{(SQ_W - 2) {1'b0}}, 2'd2} << start_shift;
    end else if (chk_finish) begin
      chk_busy_q <= 1'b0;
    end else if (chk_run_q) begin
      if (issue_last) begin
        chk_run_q <= 1'b0;
      end else begin
        ord_q <= ord_q + 1'b1;
        acc_a_q <= acc_a_q + frac_q;
        acc_sq_q <= acc_sq_q + acc_odd_q;
        acc_odd_q <= acc_odd_q + odd_step_q;
      end
    end
  end

  // DISTANCE AND LIMIT
  assign distance   = acc_a_q[FRAC_W-1] ? (~acc_a_q + 1'b1) : acc_a_q;
  assign limit_term = {{(RHS_W - LIMIT_W - LIMIT_SHIFT) {1'b0}}, p1_limit_q, {LIMIT_SHIFT{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p1_ord_q <= {QMAX_W{1'b0}};
      p1_distance_q <= {FRAC_W{1'b0}};
      p1_sq_q <= {SQ_W{1'b0}};
      p1_limit_q <= {LIMIT_W{1'b0}};
    end else begin
      p1_valid_q <= chk_run_q;
      p1_ord_q <= ord_q;
      p1_distance_q <= distance;
      p1_sq_q <= acc_sq_q;
      p1_limit_q <= cfg_limit;
    end
  end

  // PRODUCT
  // The order is split into two partial products, which the compare stage
  // adds, because the whole 9 by 24 bit multiply does not fit one cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_q   <= 1'b0;
      p2_prod_lo_q <= {(ORD_SPLIT + FRAC_W) {1'b0}};
      p2_prod_hi_q <= {(PROD_W - ORD_SPLIT) {1'b0}};
      p2_rhs_q     <= {RHS_W{1'b0}};
    end else begin
      p2_valid_q   <= p1_valid_q;
      p2_prod_lo_q <= p1_ord_q[ORD_SPLIT-1:0] * p1_distance_q;
      p2_prod_hi_q <= p1_ord_q[QMAX_W-1:ORD_SPLIT] * p1_distance_q;
      p2_rhs_q     <= limit_term + {1'b0, p1_sq_q};
    end
  end

  // COMPARE
  assign p2_prod = {p2_prod_hi_q, {ORD_SPLIT{1'b0}}} + {{(QMAX_W - ORD_SPLIT) {1'b0}}, p2_prod_lo_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_fail_q <= 1'b0;
    end else if (chk_start) begin
      chk_fail_q <= 1'b0;
    end else if (p2_valid_q && ({{(RHS_W - PROD_W) {1'b0}}, p2_prod} < p2_rhs_q)) begin
      chk_fail_q <= 1'b1;
    end
  end

  // VERDICTS
  assign chk_finish = chk_busy_q && !chk_run_q && !p1_valid_q && !p2_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_short_done <= 1'b0;
      tm_long_done <= 1'b0;
      tm_band_ok <= 1'b0;
      tm_ratio_ok <= 1'b0;
    end else begin
      tm_short_done <= chk_finish && !chk_long_q;
      tm_long_done  <= chk_finish && chk_long_q;
      if (chk_finish) begin
        tm_band_ok <= chk_long_q || ((tm_short_count >= cfg_band_min) && (tm_short_count <= cfg_band_max));
        tm_ratio_ok <= !chk_fail_q;
      end
    end
  end

endmodule
