// Long tone verdict at the end of a calibration attempt.

module pmr_boot_fine_checker (
    clk,
    rst_n,
    in_fine,
    long_seen
);

  input clk;
  input rst_n;
  input in_fine;
  input long_seen;  // verdict latched since the start of the sweep

  a_fine_has_long_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) in_fine |-> long_seen);

endmodule

bind pmr_boot_seq pmr_boot_fine_checker u_boot_fine_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_fine(state_q == BOOT_FINE),
    .long_seen(u_boot_cal.long_seen_q)
);
