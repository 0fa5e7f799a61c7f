// Proof harness of the watchdog expiry bounds.

module pmr_formal_watchdog (
    clk,
    rst_n,
    budget_low,
    wd_run,
    trn_req,
    trn_gnt,
    tp_idle,
    tp_res_valid,
    mv_valid,
    mv_ready,
    st_busy
);

  `include "pmr_defs.vh"

  // Budgets are proved up to 2^BUDGET_LOW_W - 1 cycles, with the upper bits
  // of every WDOGn held at 0.
  localparam BUDGET_LOW_W = 2;
  localparam COUNT_NUM = WDOG_STEP + PI_NUM;
  localparam ELAPSED_W = BUDGET_LOW_W + 1;
  localparam [ELAPSED_W-1:0] ELAPSED_TOP = {ELAPSED_W{1'b1}};

  input clk;
  input rst_n;
  input [WDOG_NUM*BUDGET_LOW_W-1:0] budget_low;
  input [WDOG_PORT-1:0] wd_run;
  input trn_req;
  input trn_gnt;
  input tp_idle;
  input [LANE_NUM-1:0] tp_res_valid;
  input [PI_NUM-1:0] mv_valid;
  input [PI_NUM-1:0] mv_ready;
  input [PI_NUM-1:0] st_busy;

  wire [WDOG_NUM*WDOG_W-1:0] cfg_wdog;
  wire [WDOG_PORT-1:0] run_gated;
  wire idle_gated;
  wire [PI_NUM-1:0] busy_gated;
  wire [WDOG_STEP-1:0] wd_expire;
  wire [PI_NUM-1:0] wd_step_expire;
  wire [WDOG_NUM-1:0] ev_wdog;

  genvar wd;
  generate
    for (wd = 0; wd < WDOG_NUM; wd = wd + 1) begin : g_budget
      assign cfg_wdog[wd*WDOG_W+:WDOG_W] = {
        {(WDOG_W - BUDGET_LOW_W) {1'b0}}, budget_low[wd*BUDGET_LOW_W+:BUDGET_LOW_W]
      };
    end
  endgenerate

  // ENGINES OUT OF RESET
  // The engines share rst_n, so no step runs in the first cycle after it.
  reg awake_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  assign run_gated  = awake_q ? wd_run : {WDOG_PORT{1'b0}};
  assign idle_gated = tp_idle || !awake_q;
  assign busy_gated = awake_q ? st_busy : {PI_NUM{1'b0}};

  pmr_watchdog u_watchdog (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_wdog      (cfg_wdog),
      .wd_run        (run_gated),
      .trn_req       (trn_req),
      .trn_gnt       (trn_gnt),
      .tp_idle       (idle_gated),
      .tp_res_valid  (tp_res_valid),
      .mv_valid      (mv_valid),
      .mv_ready      (mv_ready),
      .st_busy       (busy_gated),
      .wd_expire     (wd_expire),
      .wd_step_expire(wd_step_expire),
      .ev_wdog       (ev_wdog)
  );

  // STEPS UNDER WATCH
  // Counters 0 to 5 are watchdogs 0 to 5, counters 6 and up the steppers
  // under watchdog 6.
  wire [COUNT_NUM-1:0] running;
  wire [COUNT_NUM-1:0] progress;
  wire [COUNT_NUM-1:0] expired;

  assign running = {busy_gated, ~idle_gated, run_gated};
  assign progress = {mv_valid & mv_ready, (trn_req && trn_gnt) || |tp_res_valid, {WDOG_PORT{1'b0}}};
  assign expired = {wd_step_expire, wd_expire};

  // HISTORY
  reg reset_seen_q;
  reg past_valid_q;

  initial begin
    reset_seen_q = 1'b0;
    past_valid_q = 1'b0;
  end

  always @(posedge clk) begin
    reset_seen_q <= reset_seen_q || !rst_n;
    past_valid_q <= reset_seen_q && rst_n;
  end

  // A stall is a run of cycles with the step running and no progress. Its
  // budget is the one taken in the last cycle before it.
  genvar count;
  generate
    for (count = 0; count < COUNT_NUM; count = count + 1) begin : g_count
      localparam BUDGET_SEL = count < WDOG_STEP ? count : WDOG_STEP;

      wire [BUDGET_LOW_W-1:0] budget_now = budget_low[BUDGET_SEL*BUDGET_LOW_W+:BUDGET_LOW_W];
      wire [BUDGET_LOW_W-1:0] budget_used = budget_now == 0 ? 1 : budget_now;
      wire stalled = running[count] && !progress[count];

      reg [BUDGET_LOW_W-1:0] budget_q;
      reg [ELAPSED_W-1:0] elapsed_q;  // stalled cycles so far

      always @(posedge clk) begin
        if (!rst_n || !stalled) begin
          budget_q  <= budget_used;
          elapsed_q <= 0;
        end else if (elapsed_q != ELAPSED_TOP) begin
          elapsed_q <= elapsed_q + 1'b1;
        end
      end

      // The expiry follows the last stalled cycle of the budget, and comes
      // at no other time.
      always @(posedge clk) begin
        if (rst_n && past_valid_q) begin
          assert (expired[count] == (elapsed_q == {1'b0, budget_q}));
        end
      end
    end
  endgenerate

  // EVENTS
  always @(posedge clk) begin
    if (rst_n && reset_seen_q) begin
      assert (ev_wdog == {|wd_step_expire, wd_expire});
    end
  end

endmodule
