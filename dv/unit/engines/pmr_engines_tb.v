// Both training engines on one command port, for the unit testbench.

module pmr_engines_tb (
    clk,
    rst_n,
    cfg_votes,
    cfg_confirm,
    cfg_reads,
    cfg_retry_votes,
    cfg_retry_reads,
    cfg_sweep_first,
    cfg_sweep_count,
    cfg_lat_min,
    cfg_lat_max,
    cfg_wr_lat,
    sel_eye,
    wl_start,
    wl_lanes,
    wl_wide,
    wl_abort,
    wl_done,
    wl_ok,
    wl_edge,
    ev_wl_fail,
    eye_start,
    eye_mode_wr,
    eye_lanes,
    eye_wide,
    eye_narrow,
    eye_sweep_first,
    eye_sweep_count,
    eye_slice,
    eye_slice_cycles,
    eye_resume,
    eye_abort,
    eye_pause,
    eye_done,
    rd_ok,
    rd_left,
    rd_right,
    rd_center,
    wr_ok,
    wr_left,
    wr_right,
    wr_center,
    ev_eye_fail,
    mv_valid,
    mv_kind,
    mv_target,
    mv_abort,
    mv_ready,
    mv_done,
    mv_err,
    st_settled,
    lk_req,
    lk_pi,
    lk_index,
    lk_ack,
    lk_residue,
    trn_req,
    trn_cmd,
    trn_gnt,
    dq_smp,
    dqs_smp,
    smp_valid,
    tp_close,
    tp_take,
    tp_idle,
    tp_mpr_open,
    tp_wl_open
);

  `include "pmr_defs.vh"
  `include "pmr_trn_defs.vh"
  `include "pmr_trk_defs.vh"

  input clk;
  input rst_n;
  input [3:0] cfg_votes;
  input [3:0] cfg_confirm;
  input [3:0] cfg_reads;
  input [3:0] cfg_retry_votes;
  input [3:0] cfg_retry_reads;
  input [CODE_W-1:0] cfg_sweep_first;
  input [7:0] cfg_sweep_count;
  input [LAT_W-1:0] cfg_lat_min;
  input [LAT_W-1:0] cfg_lat_max;
  input [LAT_W-1:0] cfg_wr_lat;
  input sel_eye;  // steppers and port to the eye trainer
  // LEVELING
  input wl_start;
  input [LANE_NUM-1:0] wl_lanes;
  input wl_wide;
  input wl_abort;
  output wl_done;
  output [LANE_NUM-1:0] wl_ok;
  output [LANE_NUM*CODE_W-1:0] wl_edge;
  output ev_wl_fail;
  // EYES
  input eye_start;
  input eye_mode_wr;
  input [LANE_NUM-1:0] eye_lanes;
  input eye_wide;
  input eye_narrow;
  input [CODE_W-1:0] eye_sweep_first;
  input [7:0] eye_sweep_count;
  input [7:0] eye_slice;
  input [10:0] eye_slice_cycles;
  input eye_resume;
  input eye_abort;
  output eye_pause;
  output eye_done;
  output [LANE_NUM-1:0] rd_ok;
  output [LANE_NUM*CODE_W-1:0] rd_left;
  output [LANE_NUM*CODE_W-1:0] rd_right;
  output [LANE_NUM*CODE_W-1:0] rd_center;
  output [LANE_NUM-1:0] wr_ok;
  output [LANE_NUM*CODE_W-1:0] wr_left;
  output [LANE_NUM*CODE_W-1:0] wr_right;
  output [LANE_NUM*CODE_W-1:0] wr_center;
  output ev_eye_fail;
  // STEPPERS
  output [PI_NUM-1:0] mv_valid;
  output [PI_NUM*MV_KIND_W-1:0] mv_kind;
  output [PI_NUM*CODE_W-1:0] mv_target;
  output [PI_NUM-1:0] mv_abort;
  input [PI_NUM-1:0] mv_ready;
  input [PI_NUM-1:0] mv_done;
  input [PI_NUM-1:0] mv_err;
  input [PI_NUM-1:0] st_settled;
  // TABLE LOOKUP
  output lk_req;
  output [PI_W-1:0] lk_pi;
  output [CODE_W-1:0] lk_index;
  input lk_ack;
  input [RES_W-1:0] lk_residue;
  // CONTROLLER
  output trn_req;
  output [TRN_CMD_W-1:0] trn_cmd;
  input trn_gnt;
  input [LANE_NUM*BURST_W-1:0] dq_smp;
  input [LANE_NUM*DQS_W-1:0] dqs_smp;
  input [LANE_NUM-1:0] smp_valid;
  input tp_close;
  output tp_take;
  output tp_idle;
  output tp_mpr_open;
  output tp_wl_open;

  // LEVELING ENGINE
  wire [PI_NUM-1:0] wl_mv_valid;
  wire [PI_NUM*MV_KIND_W-1:0] wl_mv_kind;
  wire [PI_NUM*CODE_W-1:0] wl_mv_target;
  wire [PI_NUM-1:0] wl_mv_abort;
  wire wl_tp_cmd_valid;
  wire [TRN_OP_W-1:0] wl_tp_cmd_op;
  wire [TRN_PAT_W-1:0] wl_tp_cmd_pat;
  wire wl_tp_abort;
  wire tp_cmd_ready;
  wire [LANE_NUM-1:0] tp_res_valid;
  wire [LANE_NUM-1:0] tp_res_pass;
  wire [LANE_NUM-1:0] tp_res_fbk;

  pmr_wl_engine u_wl_engine (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_votes      (cfg_votes),
      .cfg_confirm    (cfg_confirm),
      .cfg_sweep_first(cfg_sweep_first),
      .cfg_sweep_count(cfg_sweep_count),
      .cfg_retry_votes(cfg_retry_votes),
      .wl_start       (wl_start),
      .wl_lanes       (wl_lanes),
      .wl_wide        (wl_wide),
      .wl_abort       (wl_abort),
      .wl_done        (wl_done),
      .wl_ok          (wl_ok),
      .wl_edge        (wl_edge),
      .ev_wl_fail     (ev_wl_fail),
      .wl_mv_valid    (wl_mv_valid),
      .wl_mv_kind     (wl_mv_kind),
      .wl_mv_target   (wl_mv_target),
      .wl_mv_abort    (wl_mv_abort),
      .wl_mv_ready    (mv_ready & {PI_NUM{!sel_eye}}),
      .mv_done        (mv_done),
      .mv_err         (mv_err),
      .st_settled     (st_settled),
      .tp_cmd_valid   (wl_tp_cmd_valid),
      .tp_cmd_op      (wl_tp_cmd_op),
      .tp_cmd_pat     (wl_tp_cmd_pat),
      .tp_cmd_ready   (tp_cmd_ready & !sel_eye),
      .tp_abort       (wl_tp_abort),
      .tp_res_valid   (tp_res_valid),
      .tp_res_fbk     (tp_res_fbk),
      .tp_idle        (tp_idle)
  );

  // EYE TRAINER
  wire [PI_NUM-1:0] eye_mv_valid;
  wire [PI_NUM*MV_KIND_W-1:0] eye_mv_kind;
  wire [PI_NUM*CODE_W-1:0] eye_mv_target;
  wire [PI_NUM-1:0] eye_mv_abort;
  wire eye_tp_cmd_valid;
  wire [TRN_OP_W-1:0] eye_tp_cmd_op;
  wire [TRN_PAT_W-1:0] eye_tp_cmd_pat;
  wire eye_tp_abort;

  pmr_eye_trainer u_eye_trainer (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_reads       (cfg_reads),
      .cfg_sweep_first (cfg_sweep_first),
      .cfg_sweep_count (cfg_sweep_count),
      .cfg_retry_reads (cfg_retry_reads),
      .eye_start       (eye_start),
      .eye_mode_wr     (eye_mode_wr),
      .eye_lanes       (eye_lanes),
      .eye_wide        (eye_wide),
      .eye_narrow      (eye_narrow),
      .eye_sweep_first (eye_sweep_first),
      .eye_sweep_count (eye_sweep_count),
      .eye_slice       (eye_slice),
      .eye_slice_cycles(eye_slice_cycles),
      .eye_hold        (1'b0),
      .eye_resume      (eye_resume),
      .eye_abort       (eye_abort),
      .eye_pause       (eye_pause),
      .eye_done        (eye_done),
      .rd_ok           (rd_ok),
      .rd_left         (rd_left),
      .rd_right        (rd_right),
      .rd_center       (rd_center),
      .wr_ok           (wr_ok),
      .wr_left         (wr_left),
      .wr_right        (wr_right),
      .wr_center       (wr_center),
      .ev_eye_fail     (ev_eye_fail),
      .eye_mv_valid    (eye_mv_valid),
      .eye_mv_kind     (eye_mv_kind),
      .eye_mv_target   (eye_mv_target),
      .eye_mv_abort    (eye_mv_abort),
      .eye_mv_ready    (mv_ready & {PI_NUM{sel_eye}}),
      .mv_done         (mv_done),
      .mv_err          (mv_err),
      .st_settled      (st_settled),
      .lk_req          (lk_req),
      .lk_pi           (lk_pi),
      .lk_index        (lk_index),
      .lk_ack          (lk_ack),
      .lk_residue      (lk_residue),
      .tp_cmd_valid    (eye_tp_cmd_valid),
      .tp_cmd_op       (eye_tp_cmd_op),
      .tp_cmd_pat      (eye_tp_cmd_pat),
      .tp_cmd_ready    (tp_cmd_ready & sel_eye),
      .tp_abort        (eye_tp_abort),
      .tp_res_valid    (tp_res_valid),
      .tp_res_pass     (tp_res_pass),
      .tp_idle         (tp_idle)
  );

  // OWNERSHIP
  wire tp_cmd_valid;
  wire [TRN_OP_W-1:0] tp_cmd_op;
  wire [TRN_PAT_W-1:0] tp_cmd_pat;
  wire tp_abort;

  assign mv_valid = sel_eye ? eye_mv_valid : wl_mv_valid;
  assign mv_kind = sel_eye ? eye_mv_kind : wl_mv_kind;
  assign mv_target = sel_eye ? eye_mv_target : wl_mv_target;
  assign mv_abort = sel_eye ? eye_mv_abort : wl_mv_abort;
  assign tp_cmd_valid = sel_eye ? eye_tp_cmd_valid : wl_tp_cmd_valid;
  assign tp_cmd_op = sel_eye ? eye_tp_cmd_op : wl_tp_cmd_op;
  assign tp_cmd_pat = sel_eye ? eye_tp_cmd_pat : wl_tp_cmd_pat;
  assign tp_abort = sel_eye ? eye_tp_abort : wl_tp_abort;
  assign tp_take = tp_cmd_valid && tp_cmd_ready;

  // COMMAND PORT
  // The failing DQ bits are checked by the top-level tests.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANE_NUM*DQ_W-1:0] tp_res_bits;
  wire tp_proto;
  wire [LANE_NUM*MATCH_W-1:0] tp_res_match;
  /* verilator lint_on UNUSEDSIGNAL */

  pmr_train_port u_train_port (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_lat_min (cfg_lat_min),
      .cfg_lat_max (cfg_lat_max),
      .cfg_wr_lat  (cfg_wr_lat),
      .trn_req     (trn_req),
      .trn_cmd     (trn_cmd),
      .trn_gnt     (trn_gnt),
      .dq_smp      (dq_smp),
      .dqs_smp     (dqs_smp),
      .smp_valid   (smp_valid),
      .tp_cmd_valid(tp_cmd_valid),
      .tp_cmd_op   (tp_cmd_op),
      .tp_cmd_pat  (tp_cmd_pat),
      .tp_cmd_ready(tp_cmd_ready),
      .tp_abort    (tp_abort),
      .tp_withdraw (1'b0),
      .tp_close    (tp_close),
      .tp_res_valid(tp_res_valid),
      .tp_res_match(tp_res_match),
      .tp_mpr_open (tp_mpr_open),
      .tp_wl_open  (tp_wl_open),
      .tp_res_pass (tp_res_pass),
      .tp_res_fbk  (tp_res_fbk),
      .tp_res_bits (tp_res_bits),
      .tp_idle     (tp_idle),
      .tp_proto    (tp_proto)
  );

endmodule
