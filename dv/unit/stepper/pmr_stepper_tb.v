// One code stepper with its output stage, for the unit testbench.

module pmr_stepper_tb (
    clk,
    rst_n,
    por_n,
    cfg_settle,
    mv_valid,
    mv_kind,
    mv_target,
    mv_ready,
    mv_done,
    mv_err,
    mv_abort,
    save_work,
    save_good,
    lk_req,
    lk_index,
    lk_ack,
    lk_code,
    lk_residue,
    lk_perr,
    init_done,
    maint_req,
    maint_ack,
    force_step,
    step_req,
    step_dir,
    pi_code,
    pi_update,
    out_pending,
    st_raw,
    st_index,
    st_residue,
    st_busy,
    st_settled,
    st_work_index,
    st_good_index,
    launch_probe
);

  `include "pmr_defs.vh"

  input clk;
  input rst_n;
  input por_n;
  input [SETTLE_W-1:0] cfg_settle;
  input mv_valid;
  input [MV_KIND_W-1:0] mv_kind;
  input [CODE_W-1:0] mv_target;
  output mv_ready;
  output mv_done;
  output mv_err;
  input mv_abort;
  input save_work;
  input save_good;
  output lk_req;
  output [CODE_W-1:0] lk_index;
  input lk_ack;
  input [CODE_W-1:0] lk_code;
  input [RES_W-1:0] lk_residue;
  input lk_perr;
  input init_done;
  input maint_req;
  input maint_ack;
  input force_step;  // extra request straight into the stage
  output step_req;
  output step_dir;
  output [CODE_W-1:0] pi_code;
  output pi_update;
  output out_pending;
  output [CODE_W-1:0] st_raw;
  output [CODE_W-1:0] st_index;
  output [RES_W-1:0] st_residue;
  output st_busy;
  output st_settled;
  output [CODE_W-1:0] st_work_index;
  output [CODE_W-1:0] st_good_index;
  output launch_probe;  // internal launch of the stepper

  // The controller reset of the block also follows por_n.
  wire ctrl_rst_n;
  wire stage_step_req;

  assign ctrl_rst_n = rst_n && por_n;
  assign stage_step_req = step_req || force_step;
  assign launch_probe = u_stepper.launch;

  pmr_stepper u_stepper (
      .clk(clk),
      .rst_n(ctrl_rst_n),
      .cfg_settle(cfg_settle),
      .mv_valid(mv_valid),
      .mv_kind(mv_kind),
      .mv_target(mv_target),
      .mv_ready(mv_ready),
      .mv_done(mv_done),
      .mv_err(mv_err),
      .mv_abort(mv_abort),
      .save_work(save_work),
      .save_good(save_good),
      .lk_req(lk_req),
      .lk_index(lk_index),
      .lk_ack(lk_ack),
      .lk_code(lk_code),
      .lk_residue(lk_residue),
      .lk_perr(lk_perr),
      .step_req(step_req),
      .step_dir(step_dir),
      .out_code(pi_code),
      .out_pending(out_pending),
      .st_raw(st_raw),
      .st_index(st_index),
      .st_residue(st_residue),
      .st_busy(st_busy),
      .st_settled(st_settled),
      .st_work_index(st_work_index),
      .st_good_index(st_good_index)
  );

  pmr_pi_out u_pi_out (
      .clk(clk),
      .por_n(por_n),
      .step_req(stage_step_req),
      .step_dir(step_dir),
      .init_done(init_done),
      .maint_req(maint_req),
      .maint_ack(maint_ack),
      .pi_code(pi_code),
      .pi_update(pi_update),
      .out_pending(out_pending)
  );

endmodule
