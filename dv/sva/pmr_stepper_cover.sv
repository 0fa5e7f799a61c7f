// Cover points of the code stepper.

module pmr_stepper_cover (
    clk,
    rst_n,
    mv_abort,
    walking,
    looking_up
);

  input clk;
  input rst_n;
  input mv_abort;
  input walking;
  input looking_up;

  // ABORTS
  c_abort_in_walk :
  cover property (@(posedge clk) disable iff (!rst_n) mv_abort && walking);

  c_abort_in_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) mv_abort && looking_up);

endmodule

bind pmr_stepper pmr_stepper_cover u_stepper_cover (
    .clk(clk),
    .rst_n(rst_n),
    .mv_abort(mv_abort),
    .walking(move_state_q == MOVE_WALK),
    .looking_up(move_state_q == MOVE_LOOKUP)
);
