// Boot sequencer assertions.

module pmr_supervisor_checker (
    clk,
    rst_n,
    ctrl_boot,
    sv_state,
    sv_busy,
    init_done,
    own_sel,
    tp_idle,
    st_settled,
    sup_mv_valid,
    sup_mv_ready,
    sup_mv_target,
    save_work,
    save_good,
    tv_clear,
    tv_set,
    tm_lost,
    cal_abort,
    cal_busy
);

  `include "pmr_defs.vh"
  `include "pmr_reg_defs.vh"

  input clk;
  input rst_n;
  input ctrl_boot;
  input [STATUS_STATE_W-1:0] sv_state;
  input sv_busy;
  input init_done;
  input [PI_NUM*OWN_W-1:0] own_sel;
  input tp_idle;
  input [PI_NUM-1:0] st_settled;
  input [PI_NUM-1:0] sup_mv_valid;
  input [PI_NUM-1:0] sup_mv_ready;
  input [PI_NUM*CODE_W-1:0] sup_mv_target;
  input [PI_NUM-1:0] save_work;
  input [PI_NUM-1:0] save_good;
  input tv_clear;
  input [PI_NUM-1:0] tv_set;
  input tm_lost;
  input cal_abort;
  input cal_busy;

  // INIT DONE
  a_done_when_settled :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      init_done
  ) |-> $past(
      (&st_settled) && tp_idle
  ));

  a_done_state :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> sv_state == BOOT_DONE);

  a_busy_not_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(sv_busy && init_done));

  // OWNERSHIP
  a_owner_change_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      own_sel
  ) |-> $past(
      (&st_settled) && (sup_mv_valid == 0) && !cal_busy
  ));

  // CALIBRATION ABORT
  a_abort_held :
  assert property (@(posedge clk) disable iff (!rst_n) cal_abort && cal_busy |=> cal_abort);

  // BOOT REQUESTS
  a_boot_ignored_busy :
  assert property (@(posedge clk) disable iff (!rst_n) sv_busy && ctrl_boot |=> !tv_clear);

  a_boot_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sv_busy && ctrl_boot |=> tv_clear && sv_busy && !init_done && sv_state == BOOT_TONE);

  // MOVE HANDSHAKE
  genvar pi;
  generate
    for (pi = 0; pi < PI_NUM; pi = pi + 1) begin : g_pi
      a_move_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          sup_mv_valid[pi] && !sup_mv_ready[pi] |=>
          sup_mv_valid[pi] && $stable(
          sup_mv_target[pi*CODE_W+:CODE_W]
      ));
    end
  endgenerate

  // SAVES AND VALID FLAGS
  a_save_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      save_work != 0 |-> (save_work == save_good) && $past(
      &st_settled
  ));

  a_valid_in_fine :
  assert property (@(posedge clk) disable iff (!rst_n) tv_set != 0 |-> $past(
      sv_state == BOOT_FINE && !tm_lost
  ));

endmodule

bind pmr_supervisor pmr_supervisor_checker u_supervisor_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ctrl_boot(ctrl_boot),
    .sv_state(sv_state),
    .sv_busy(sv_busy),
    .init_done(init_done),
    .own_sel(own_sel),
    .tp_idle(tp_idle),
    .st_settled(st_settled),
    .sup_mv_valid(sup_mv_valid),
    .sup_mv_ready(sup_mv_ready),
    .sup_mv_target(sup_mv_target),
    .save_work(save_work),
    .save_good(save_good),
    .tv_clear(tv_clear),
    .tv_set(tv_set),
    .tm_lost(tm_lost),
    .cal_abort(cal_abort),
    .cal_busy(cal_busy)
);
