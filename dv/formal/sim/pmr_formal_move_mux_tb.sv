// Random stimulus for the move multiplexer harness.

module pmr_formal_move_mux_tb;

  localparam CYCLES = 20000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [38:0] own_code = 39'd0;
  reg [64:0] offer = 65'd0;
  reg [1:0] offer_kind = 2'd0;
  reg [6:0] offer_target = 7'd0;
  reg [64:0] withdraw = 65'd0;
  reg [64:0] client_abort = 65'd0;
  reg [12:0] mv_ready = 13'd0;
  integer moves = 0;
  integer pi;

  always #5 clk = ~clk;

  pmr_formal_move_mux u_harness (
      .clk         (clk),
      .rst_n       (rst_n),
      .own_code    (own_code),
      .offer       (offer),
      .offer_kind  (offer_kind),
      .offer_target(offer_target),
      .withdraw    (withdraw),
      .client_abort(client_abort),
      .mv_ready    (mv_ready)
  );

  // Owners change every few cycles, while moves of other clients wait.
  pmr_move_mux_checker u_checker (
      .clk         (clk),
      .rst_n       (rst_n),
      .own_sel     (u_harness.own_sel),
      .client_valid(u_harness.valid_q),
      .client_ready(u_harness.ready),
      .mv_valid    (u_harness.mv_valid),
      .mv_ready    (mv_ready)
  );

  always @(posedge clk) begin
    if (rst_n) begin
      moves = moves + $countones(u_harness.mv_valid & mv_ready);
    end
  end

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(negedge clk);
      rst_n = $urandom_range(999) != 0;
      for (pi = 0; pi < 13; pi = pi + 1) begin
        if ($urandom_range(15) == 0) begin
          own_code[pi*3+:3] = $urandom_range(4);
        end
      end
      offer = {$urandom, $urandom, $urandom};
      offer_kind = $urandom;
      offer_target = $urandom;
      withdraw = {$urandom, $urandom, $urandom} & {$urandom, $urandom, $urandom};
      client_abort = {$urandom, $urandom, $urandom} & {$urandom, $urandom, $urandom};
      mv_ready = $urandom & $urandom;
    end
    if (moves == 0) begin
      $error("no move was taken");
    end
    $display("move_mux: %0d cycles, %0d moves taken", CYCLES, moves);
    $finish;
  end

endmodule
