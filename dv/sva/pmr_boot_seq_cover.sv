// Cover points of the boot sequencer.

module pmr_boot_seq_cover (
    clk,
    rst_n,
    sweep_start,
    wl_start,
    eye_start,
    attempt,
    in_finish,
    mpr_open,
    wl_open
);

  `include "pmr_defs.vh"
  `include "pmr_recov_defs.vh"

  input clk;
  input rst_n;
  input sweep_start;  // pulse
  input wl_start;  // pulse
  input eye_start;  // pulse
  input [RETRY_W-1:0] attempt;
  input in_finish;
  input mpr_open;
  input wl_open;

  // WIDENED RETRIES
  c_cal_attempt1 :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_start && attempt == 2'd1);

  c_cal_attempt2 :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_start && attempt == 2'd2);

  c_cal_attempt3 :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_start && attempt == 2'd3);

  c_wl_attempt1 :
  cover property (@(posedge clk) disable iff (!rst_n) wl_start && attempt == 2'd1);

  c_wl_attempt2 :
  cover property (@(posedge clk) disable iff (!rst_n) wl_start && attempt == 2'd2);

  c_wl_attempt3 :
  cover property (@(posedge clk) disable iff (!rst_n) wl_start && attempt == 2'd3);

  c_eye_attempt1 :
  cover property (@(posedge clk) disable iff (!rst_n) eye_start && attempt == 2'd1);

  c_eye_attempt2 :
  cover property (@(posedge clk) disable iff (!rst_n) eye_start && attempt == 2'd2);

  c_eye_attempt3 :
  cover property (@(posedge clk) disable iff (!rst_n) eye_start && attempt == 2'd3);

  // EXITS OF FINISH
  // A flag of the port falls only when the exit of its mode is taken.
  c_finish_exit :
  cover property (@(posedge clk) disable iff (!rst_n) in_finish && ($fell(
      mpr_open
  ) || $fell(
      wl_open
  )));

endmodule

bind pmr_boot_seq pmr_boot_seq_cover u_boot_seq_cover (
    .clk(clk),
    .rst_n(rst_n),
    .sweep_start(sweep_start_q),
    .wl_start(wl_start_q),
    .eye_start(eye_start_q),
    .attempt(attempt_q),
    .in_finish(state_q == BOOT_FINISH),
    .mpr_open(tp_mpr_open),
    .wl_open(tp_wl_open)
);
