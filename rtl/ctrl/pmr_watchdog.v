// Cycle budget watchdogs of the engines, the command port and the steppers.

module pmr_watchdog (
    clk,
    rst_n,
    cfg_wdog,
    wd_run,
    trn_req,
    trn_gnt,
    tp_idle,
    tp_res_valid,
    mv_valid,
    mv_ready,
    st_busy,
    wd_expire,
    wd_step_expire,
    ev_wdog
);

  `include "pmr_defs.vh"

  input clk;
  input rst_n;
  input [WDOG_NUM*WDOG_W-1:0] cfg_wdog;
  // STEPS UNDER WATCH
  input [WDOG_PORT-1:0] wd_run;  // levels of watchdogs 0 to 4
  input trn_req;
  input trn_gnt;
  input tp_idle;
  input [LANE_NUM-1:0] tp_res_valid;
  input [PI_NUM-1:0] mv_valid;
  input [PI_NUM-1:0] mv_ready;
  input [PI_NUM-1:0] st_busy;
  // EXPIRIES
  output [WDOG_STEP-1:0] wd_expire;  // pulses of watchdogs 0 to 5
  output [PI_NUM-1:0] wd_step_expire;  // pulse per stepper
  output [WDOG_NUM-1:0] ev_wdog;  // pulses

  // STEP WATCHDOGS AND THE PORT
  // The port watchdog restarts on every grant and every retired read, so it
  // measures the time without progress rather than the length of a run.
  wire [WDOG_STEP-1:0] active;
  wire [WDOG_STEP-1:0] restart;

  assign active  = {~tp_idle, wd_run};
  assign restart = {(trn_req & trn_gnt) | (|tp_res_valid), {WDOG_PORT{1'b0}}};

  genvar wd;
  generate
    for (wd = 0; wd < WDOG_STEP; wd = wd + 1) begin : g_wd
      pmr_wdog_count u_count (
          .clk       (clk),
          .rst_n     (rst_n),
          .cfg_budget(cfg_wdog[wd*WDOG_W+:WDOG_W]),
          .active    (active[wd]),
          .restart   (restart[wd]),
          .expire    (wd_expire[wd])
      );
    end
  endgenerate

  // STEPPER WATCHDOGS
  genvar pi;
  generate
    for (pi = 0; pi < PI_NUM; pi = pi + 1) begin : g_pi
      pmr_wdog_count u_count (
          .clk       (clk),
          .rst_n     (rst_n),
          .cfg_budget(cfg_wdog[WDOG_STEP*WDOG_W+:WDOG_W]),
          .active    (st_busy[pi]),
          .restart   (mv_valid[pi] & mv_ready[pi]),
          .expire    (wd_step_expire[pi])
      );
    end
  endgenerate

  // EVENTS
  assign ev_wdog = {|wd_step_expire, wd_expire};

endmodule
