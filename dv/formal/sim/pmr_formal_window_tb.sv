// Random stimulus for the window controller harness.

module pmr_formal_window_tb;

  localparam CYCLES = 20000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg init_done = 1'b0;
  reg cfg_track_en = 1'b0;
  reg [2:0] cfg_interval_low = 3'd0;
  reg grant = 1'b0;
  reg take_back = 1'b0;
  reg release_ack = 1'b0;
  reg seq_close = 1'b0;
  reg seq_ready = 1'b0;
  reg close_ok = 1'b0;
  reg seq_exit = 1'b0;
  integer windows = 0;
  integer drops = 0;

  always #5 clk = ~clk;

  pmr_formal_window u_harness (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .cfg_track_en    (cfg_track_en),
      .cfg_interval_low(cfg_interval_low),
      .grant           (grant),
      .take_back       (take_back),
      .release_ack     (release_ack),
      .seq_close       (seq_close),
      .seq_ready       (seq_ready),
      .seq_exit        (seq_exit),
      .close_ok        (close_ok)
  );

  always @(posedge clk) begin
    windows = windows + (u_harness.win_end === 1'b1);
    drops = drops + (u_harness.win_drop === 1'b1);
  end

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(negedge clk);
      rst_n = $urandom_range(1999) != 0;
      init_done = $urandom_range(199) == 0 ? !init_done : (init_done || $urandom_range(19) == 0);
      cfg_track_en = $urandom_range(99) != 0;
      if ($urandom_range(31) == 0) begin
        cfg_interval_low = $urandom;
      end
      grant = $urandom_range(3) == 0;
      take_back = $urandom_range(15) == 0;
      release_ack = $urandom_range(1);
      seq_close = $urandom_range(3) == 0;
      seq_ready = $urandom_range(3) != 0;
      close_ok = $urandom_range(1);
      seq_exit = $urandom_range(3) == 0;
    end
    if (windows == 0 || drops == 0) begin
      $error("windows ended %0d, dropped %0d", windows, drops);
    end
    $display("window: %0d cycles, %0d windows ended, %0d dropped", CYCLES, windows, drops);
    $finish;
  end

endmodule
