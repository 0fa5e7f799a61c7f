// Random stimulus for the count crossing harness, with the two clocks at
// their nominal rates.

`timescale 1ns / 1ps

module pmr_formal_cal_cross_tb;

  localparam CYCLES = 40000;

  reg clk = 1'b0;
  reg tone_clk = 1'b0;
  reg cal_start_short = 1'b0;
  reg cal_start_sweep = 1'b0;
  reg cal_abort = 1'b0;
  reg [12:0] pd_xor = 13'd0;
  reg [12:0] pd_early = 13'd0;
  reg [12:0] cal_mv_ready = 13'd0;
  reg [12:0] settle_end = 13'd0;
  reg res_ready = 1'b0;
  integer loads = 0;

  always #6.25 clk = ~clk;
  always #6.5 tone_clk = ~tone_clk;

  pmr_formal_cal_cross u_harness (
      .clk            (clk),
      .tone_clk       (tone_clk),
      .cal_start_short(cal_start_short),
      .cal_start_sweep(cal_start_sweep),
      .cal_abort      (cal_abort),
      .pd_xor         (pd_xor),
      .pd_early       (pd_early),
      .cal_mv_ready   (cal_mv_ready),
      .settle_end     (settle_end),
      .res_ready      (res_ready)
  );

  pmr_cal_cross_checker u_checker (
      .clk         (clk),
      .rst_n       (u_harness.ctrl_rst_n),
      .tone_clk    (tone_clk),
      .tone_rst_n  (u_harness.count_rst_n),
      .bundle_write(u_harness.u_counter.state_q == 3'd2),
      .cc_req      (u_harness.u_ctrl.cc_req),
      .cc_cmd      (u_harness.u_ctrl.cc_cmd),
      .cal_abort   (cal_abort),
      .load        (u_harness.u_ctrl.load_result)
  );

  always @(posedge clk) begin
    loads = loads + (u_harness.load === 1'b1);
  end

  always @(posedge tone_clk) begin
    pd_xor   <= $urandom;
    pd_early <= $urandom;
  end

  // Sweeps start whenever the controller is idle, short windows now and
  // then, and an abort cuts one operation in about 4,000 cycles.
  initial begin
    wait (u_harness.ctrl_rst_n === 1'b1);
    repeat (CYCLES) begin
      @(negedge clk);
      cal_start_sweep = !u_harness.cal_busy && $urandom_range(3) == 0;
      cal_start_short = !u_harness.cal_busy && $urandom_range(3) == 0;
      cal_abort = $urandom_range(3999) == 0;
      cal_mv_ready = $urandom;
      settle_end = $urandom & $urandom;
      res_ready = $urandom_range(1);
    end
    if (loads == 0) begin
      $error("no count was taken");
    end
    $display("cal_cross: %0d cycles, %0d counts taken", CYCLES, loads);
    $finish;
  end

endmodule
