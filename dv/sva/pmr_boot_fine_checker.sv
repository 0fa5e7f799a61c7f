// Long tone verdict at the end of a calibration sweep.

module pmr_boot_fine_checker (
    clk,
    rst_n,
    in_fine,
    long_seen,
    long_ok,
    tm_long_done,
    tm_ratio_ok
);

  input clk;
  input rst_n;
  input in_fine;
  input long_seen;  // verdict caught in CAL
  input long_ok;
  input tm_long_done;  // pulse
  input tm_ratio_ok;

  // The long window closes at least 127 code steps before the sweep ends, so
  // FINE always finds the verdict caught and the last check being the long
  // one. The watchdog 1 branch of FINE is taken only where this fails.
  a_fine_has_long_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) in_fine |-> long_seen && !tm_long_done);

  a_fine_verdict_current :
  assert property (@(posedge clk) disable iff (!rst_n) in_fine |-> tm_ratio_ok == long_ok);

endmodule

bind pmr_boot_seq pmr_boot_fine_checker u_boot_fine_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_fine(state_q == BOOT_FINE),
    .long_seen(u_boot_cal.long_seen_q),
    .long_ok(u_boot_cal.long_ok_q),
    .tm_long_done(tm_long_done),
    .tm_ratio_ok(tm_ratio_ok)
);
