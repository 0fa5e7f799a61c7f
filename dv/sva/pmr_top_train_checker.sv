// No interpolator strobe while a training transfer is in flight.

module pmr_top_train_checker (
    input logic clk,
    input logic rst_n,
    input logic tp_idle,
    input logic [12:0] pi_update
);

  // STROBE RULE
  a_no_strobe_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) !tp_idle |-> pi_update[11:0] == '0)
  else $error("lane interpolator strobed while a training transfer is in flight");

endmodule

bind pmr_top pmr_top_train_checker u_top_train_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tp_idle(tp_idle),
    .pi_update(pi_update)
);
