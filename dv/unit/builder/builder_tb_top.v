// Builder, table and SRAM model with a stall on the builder write port.

module builder_tb_top (
    clk,
    rst_n,
    lb_start,
    cfg_mono_tol,
    cfg_log2,
    res_valid,
    res_ready,
    res_pi,
    res_code,
    res_xor,
    res_early,
    res_last,
    tw_stall,
    tw_valid,
    tw_ready,
    tw_pi,
    tw_index,
    tw_code,
    tw_residue,
    lb_done,
    lb_pass,
    lb_fail_mono,
    lb_fail_gap,
    lb_fail_span,
    tv_clear,
    tv_set,
    tv_valid,
    lk_req,
    lk_index,
    lk_pi,
    lk_ack,
    lk_code,
    lk_residue,
    lk_perr,
    dbg_req,
    dbg_pi,
    dbg_index,
    dbg_ack,
    dbg_entry,
    dbg_perr
);

  `include "pmr_defs.vh"
  `include "pmr_cal_defs.vh"
  `include "pmr_table_defs.vh"
  `include "pmr_reg_defs.vh"

  input clk;
  input rst_n;
  input lb_start;
  input [MONO_TOL_W-1:0] cfg_mono_tol;
  input [LOG2_W-1:0] cfg_log2;
  input res_valid;
  output res_ready;
  input [PI_W-1:0] res_pi;
  input [CODE_W-1:0] res_code;
  input [COUNT_W-1:0] res_xor;
  input [COUNT_W-1:0] res_early;
  input res_last;
  input tw_stall;  // holds writes back from the table
  output tw_valid;
  output tw_ready;
  output [PI_W-1:0] tw_pi;
  output [CODE_W-1:0] tw_index;
  output [CODE_W-1:0] tw_code;
  output [RES_W-1:0] tw_residue;
  output lb_done;
  output [PI_NUM-1:0] lb_pass;
  output [PI_NUM-1:0] lb_fail_mono;
  output [PI_NUM-1:0] lb_fail_gap;
  output [PI_NUM-1:0] lb_fail_span;
  input tv_clear;
  input [PI_NUM-1:0] tv_set;
  output [PI_NUM-1:0] tv_valid;
  input [LK_NUM-1:0] lk_req;
  input [LK_NUM*CODE_W-1:0] lk_index;
  input [LK_NUM*PI_W-1:0] lk_pi;
  output [LK_NUM-1:0] lk_ack;
  output [CODE_W-1:0] lk_code;
  output [RES_W-1:0] lk_residue;
  output lk_perr;
  input dbg_req;
  input [PI_W-1:0] dbg_pi;
  input [CODE_W-1:0] dbg_index;
  output dbg_ack;
  output [ENTRY_W-1:0] dbg_entry;
  output dbg_perr;

  wire table_tw_ready;

  assign tw_ready = table_tw_ready && !tw_stall;

  pmr_lin_builder u_builder (
      .clk         (clk),
      .rst_n       (rst_n),
      .lb_start    (lb_start),
      .cfg_mono_tol(cfg_mono_tol),
      .cfg_log2    (cfg_log2),
      .res_valid   (res_valid),
      .res_ready   (res_ready),
      .res_pi      (res_pi),
      .res_code    (res_code),
      .res_xor     (res_xor),
      .res_early   (res_early),
      .res_last    (res_last),
      .tw_valid    (tw_valid),
      .tw_ready    (tw_ready),
      .tw_pi       (tw_pi),
      .tw_index    (tw_index),
      .tw_code     (tw_code),
      .tw_residue  (tw_residue),
      .lb_done     (lb_done),
      .lb_pass     (lb_pass),
      .lb_fail_mono(lb_fail_mono),
      .lb_fail_gap (lb_fail_gap),
      .lb_fail_span(lb_fail_span)
  );

  pmr_table u_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .tw_valid  (tw_valid && !tw_stall),
      .tw_ready  (table_tw_ready),
      .tw_pi     (tw_pi),
      .tw_index  (tw_index),
      .tw_code   (tw_code),
      .tw_residue(tw_residue),
      .tv_clear  (tv_clear),
      .tv_set    (tv_set),
      .tv_valid  (tv_valid),
      .lk_req    (lk_req),
      .lk_index  (lk_index),
      .lk_pi     (lk_pi),
      .lk_ack    (lk_ack),
      .lk_code   (lk_code),
      .lk_residue(lk_residue),
      .lk_perr   (lk_perr),
      .dbg_req   (dbg_req),
      .dbg_pi    (dbg_pi),
      .dbg_index (dbg_index),
      .dbg_ack   (dbg_ack),
      .dbg_entry (dbg_entry),
      .dbg_perr  (dbg_perr)
  );

endmodule
