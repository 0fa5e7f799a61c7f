// Random stimulus for the stepper harness.

module pmr_formal_stepper_tb;

  localparam CYCLES = 30000;

  reg clk = 1'b0;
  reg por_n = 1'b0;
  reg rst_n = 1'b0;
  reg [2:0] settle_low = 3'd0;
  reg mv_valid = 1'b0;
  reg [1:0] mv_kind = 2'd0;
  reg [6:0] mv_target = 7'd0;
  reg mv_abort = 1'b0;
  reg save_work = 1'b0;
  reg save_good = 1'b0;
  reg lk_answer = 1'b0;
  reg [6:0] lk_code = 7'd0;
  reg [7:0] lk_residue = 8'd0;
  reg lk_perr = 1'b0;
  reg init_done = 1'b0;
  reg maint_req = 1'b0;
  reg maint_ack = 1'b0;
  integer strobes = 0;
  integer seed;

  always #5 clk = ~clk;

  pmr_formal_stepper u_harness (
      .clk       (clk),
      .por_n     (por_n),
      .rst_n     (rst_n),
      .settle_low(settle_low),
      .mv_valid  (mv_valid),
      .mv_kind   (mv_kind),
      .mv_target (mv_target),
      .mv_abort  (mv_abort),
      .save_work (save_work),
      .save_good (save_good),
      .lk_answer (lk_answer),
      .lk_code   (lk_code),
      .lk_residue(lk_residue),
      .lk_perr   (lk_perr),
      .init_done (init_done),
      .maint_req (maint_req),
      .maint_ack (maint_ack)
  );

  always @(posedge clk) begin
    strobes = strobes + (u_harness.pi_update === 1'b1);
  end

  // SETTLE is taken at power-on, so it is drawn from the seed.
  initial begin
    settle_low = $urandom;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(negedge clk);
      rst_n = $urandom_range(499) != 0;
      mv_valid = $urandom_range(3) == 0;
      mv_kind = $urandom;
      mv_target = $urandom;
      mv_abort = $urandom_range(99) == 0;
      save_work = $urandom_range(31) == 0;
      save_good = $urandom_range(31) == 0;
      lk_answer = $urandom_range(3) == 0;
      lk_code = $urandom;
      lk_residue = $urandom;
      lk_perr = $urandom_range(15) == 0;
      if ($urandom_range(63) == 0) begin
        init_done = !init_done;
      end
      if ($urandom_range(15) == 0) begin
        maint_req = !maint_req;
      end
      maint_ack = maint_req && ($urandom_range(7) != 0);
    end
    if (strobes == 0) begin
      $error("no strobe");
    end
    $display("stepper: %0d cycles, SETTLE %0d, %0d strobes", CYCLES, settle_low, strobes);
    $finish;
  end

endmodule
