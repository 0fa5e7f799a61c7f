// Cover points of the interpolator output stage.

module pmr_pi_out_cover (
    clk,
    por_n,
    pi_code
);

  `include "pmr_defs.vh"

  localparam [CODE_W-1:0] GRAY_MAX = CODE_MAX ^ (CODE_MAX >> 1);
  localparam [CODE_W-1:0] GRAY_ZERO = {CODE_W{1'b0}};

  input clk;
  input por_n;
  input [CODE_W-1:0] pi_code;  // gray

  // CODE WRAP
  c_wrap_up :
  cover property (@(posedge clk) disable iff (!por_n) $past(pi_code) == GRAY_MAX && pi_code == GRAY_ZERO);

  c_wrap_down :
  cover property (@(posedge clk) disable iff (!por_n) $past(pi_code) == GRAY_ZERO && pi_code == GRAY_MAX);

endmodule

bind pmr_pi_out pmr_pi_out_cover u_pi_out_cover (
    .clk(clk),
    .por_n(por_n),
    .pi_code(pi_code)
);
