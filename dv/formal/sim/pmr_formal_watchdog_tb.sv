// Random stimulus for the watchdog harness.

module pmr_formal_watchdog_tb;

  localparam CYCLES = 20000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [13:0] budget_low = 14'd0;
  reg [4:0] wd_run = 5'd0;
  reg trn_req = 1'b0;
  reg trn_gnt = 1'b0;
  reg tp_idle = 1'b1;
  reg [3:0] tp_res_valid = 4'd0;
  reg [12:0] mv_valid = 13'd0;
  reg [12:0] mv_ready = 13'd0;
  reg [12:0] st_busy = 13'd0;
  integer expiries = 0;
  integer pi;

  always #5 clk = ~clk;

  pmr_formal_watchdog u_harness (
      .clk         (clk),
      .rst_n       (rst_n),
      .budget_low  (budget_low),
      .wd_run      (wd_run),
      .trn_req     (trn_req),
      .trn_gnt     (trn_gnt),
      .tp_idle     (tp_idle),
      .tp_res_valid(tp_res_valid),
      .mv_valid    (mv_valid),
      .mv_ready    (mv_ready),
      .st_busy     (st_busy)
  );

  always @(posedge clk) begin
    if (u_harness.ev_wdog != 0) begin
      expiries = expiries + 1;
    end
  end

  // Steps run for long stretches and make progress rarely, so that most
  // budgets run out.
  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(negedge clk);
      rst_n = $urandom_range(1999) != 0;
      if ($urandom_range(63) == 0) begin
        budget_low = $urandom;
      end
      wd_run = wd_run ^ {$urandom_range(7) == 0, $urandom_range(7) == 0, $urandom_range(7) == 0,
                         $urandom_range(7) == 0, $urandom_range(7) == 0};
      tp_idle = tp_idle ^ ($urandom_range(7) == 0);
      trn_req = $urandom_range(1);
      trn_gnt = $urandom_range(5) == 0;
      tp_res_valid = {$urandom_range(9) == 0, 3'd0};
      for (pi = 0; pi < 13; pi = pi + 1) begin
        st_busy[pi] = st_busy[pi] ^ ($urandom_range(7) == 0);
        mv_valid[pi] = $urandom_range(5) == 0;
        mv_ready[pi] = $urandom_range(1);
      end
    end
    if (expiries == 0) begin
      $error("no watchdog expired");
    end
    $display("watchdog: %0d cycles, %0d cycles with an expiry", CYCLES, expiries);
    $finish;
  end

endmodule
