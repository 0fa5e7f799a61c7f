// Range of a state register whose encoding leaves values unused.

module pmr_state_range_checker (
    clk,
    rst_n,
    legal
);

  input clk;
  input rst_n;
  input legal;  // the register holds a named state

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) legal);

endmodule

bind pmr_cal_counter pmr_state_range_checker u_state_range (
    .clk(tone_clk),
    .rst_n(tone_rst_n),
    .legal(state_q <= ST_GAP)
);

bind pmr_cal_ctrl pmr_state_range_checker u_state_range (
    .clk(clk),
    .rst_n(rst_n),
    .legal(state_q <= ST_FINISH)
);

bind pmr_boot_seq pmr_state_range_checker u_state_range (
    .clk(clk),
    .rst_n(rst_n),
    .legal(state_q <= BOOT_RECHECK)
);

bind pmr_track_fetch pmr_state_range_checker u_state_range (
    .clk(clk),
    .rst_n(rst_n),
    .legal(state_q <= ST_DECIDE)
);

bind pmr_track_acc pmr_state_range_checker u_state_range (
    .clk(clk),
    .rst_n(rst_n),
    .legal(acc_state_q <= ACC_DRAIN)
);

bind pmr_sweep_seq pmr_state_range_checker u_state_range (
    .clk(clk),
    .rst_n(rst_n),
    .legal(state_q <= ST_ABORT)
);
