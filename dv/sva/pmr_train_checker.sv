// Training port handshakes and read accounting.

module pmr_train_checker (
    input logic clk,
    input logic rst_n,
    input logic trn_req,
    input logic [7:0] trn_cmd,
    input logic trn_gnt,
    input logic tp_cmd_valid,
    input logic [3:0] tp_cmd_op,
    input logic [3:0] tp_cmd_pat,
    input logic tp_cmd_ready,
    input logic tp_abort,
    input logic tp_withdraw,
    input logic tp_close,
    input logic [3:0] tp_res_valid,
    input logic tp_idle,
    input logic tp_mpr_open,
    input logic tp_wl_open
);

  localparam int LANES = 4;
  localparam logic [7:0] CMD_WL_EXIT = 8'h03;
  localparam logic [7:0] CMD_MPR_EXIT = 8'h06;
  localparam logic [7:0] FLIGHT = 8'd4;
  localparam int COUNT_W = 8;

  // READ ACCOUNTING
  // Reads and pulses taken by the controller, less the results of each
  // lane, give the reads still unretired on that lane.
  logic [COUNT_W-1:0] taken_count;
  logic [COUNT_W-1:0] retired_count[LANES];
  logic [COUNT_W-1:0] open_count[LANES];
  logic taken_read;

  assign taken_read = trn_req && trn_gnt &&
      ((trn_cmd[3:0] == 4'd2) || (trn_cmd[3:0] == 4'd5) || (trn_cmd[3:0] == 4'd8) ||
       (trn_cmd[3:0] == 4'd10));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_count <= '0;
    end else if (taken_read) begin
      taken_count <= taken_count + 1'b1;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        retired_count[lane] <= '0;
      end else if (tp_res_valid[lane]) begin
        retired_count[lane] <= retired_count[lane] + 1'b1;
      end
    end

    assign open_count[lane] = taken_count - retired_count[lane];

    a_unretired_limit :
    assert property (@(posedge clk) disable iff (!rst_n) open_count[lane] <= FLIGHT)
    else $error("lane %0d has %0d reads unretired", lane, open_count[lane]);

    a_result_of_read :
    assert property (@(posedge clk) disable iff (!rst_n) tp_res_valid[lane] |-> open_count[lane] != 0)
    else $error("lane %0d result without an unretired read", lane);

    a_idle_no_read :
    assert property (@(posedge clk) disable iff (!rst_n) tp_idle |-> open_count[lane] == 0)
    else $error("tp_idle with reads unretired on lane %0d", lane);
  end

  // COMMAND HANDSHAKES
  // A window that closes early withdraws the waiting command, the one case
  // in which a request may fall without its grant.
  a_trn_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trn_req && !trn_gnt && !tp_withdraw |=> trn_req && $stable(
      trn_cmd
  ))
  else $error("trn_req or trn_cmd changed before the grant");

  a_withdraw_drops :
  assert property (@(posedge clk) disable iff (!rst_n) trn_req && !trn_gnt && tp_withdraw |=> !trn_req)
  else $error("a withdrawn command is still requested");

  // An engine that aborts may withdraw a command the port has not taken,
  // and raises tp_abort as it does.
  a_engine_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_cmd_valid && !tp_cmd_ready |=> tp_abort || (tp_cmd_valid && $stable(
      tp_cmd_op
  ) && $stable(
      tp_cmd_pat
  )) || tp_withdraw || $past(
      tp_withdraw
  ))
  else $error("engine command changed before it was taken");

  a_idle_no_request :
  assert property (@(posedge clk) disable iff (!rst_n) tp_idle |-> !trn_req)
  else $error("tp_idle with a command waiting");

  // CLOSING EXITS
  // While tp_close is high the port alone loads commands, MPR_EXIT first,
  // and only for a mode that may still be open.
  a_close_no_withdraw :
  assert property (@(posedge clk) disable iff (!rst_n) tp_close |-> !tp_withdraw)
  else $error("tp_withdraw high with tp_close");

  a_close_no_offer :
  assert property (@(posedge clk) disable iff (!rst_n) tp_close |-> !tp_cmd_valid)
  else $error("owner command %0d offered with tp_close", tp_cmd_op);

  a_close_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_close && !trn_req |=> !trn_req || (trn_cmd == CMD_MPR_EXIT && $past(
      tp_mpr_open
  )) || (trn_cmd == CMD_WL_EXIT && $past(
      tp_wl_open && !tp_mpr_open
  )))
  else $error("command 0x%02x loaded by the close", trn_cmd);

  a_close_taken_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_close && trn_req && trn_gnt |-> (trn_cmd == CMD_MPR_EXIT && tp_mpr_open) ||
      (trn_cmd == CMD_WL_EXIT && tp_wl_open))
  else $error("command 0x%02x taken with tp_close, its mode already closed", trn_cmd);

endmodule

bind pmr_train_port pmr_train_checker u_train_port_checker (
    .clk(clk),
    .rst_n(rst_n),
    .trn_req(trn_req),
    .trn_cmd(trn_cmd),
    .trn_gnt(trn_gnt),
    .tp_cmd_valid(tp_cmd_valid),
    .tp_cmd_op(tp_cmd_op),
    .tp_cmd_pat(tp_cmd_pat),
    .tp_cmd_ready(tp_cmd_ready),
    .tp_abort(tp_abort),
    .tp_withdraw(tp_withdraw),
    .tp_close(tp_close),
    .tp_res_valid(tp_res_valid),
    .tp_idle(tp_idle),
    .tp_mpr_open(tp_mpr_open),
    .tp_wl_open(tp_wl_open)
);

// Lane set, abort and pause rules of a training engine.

module pmr_engine_checker #(
    parameter int RESULT_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic idle,
    input logic [3:0] lanes,
    input logic abort,
    input logic done,
    input logic fail,
    input logic pause,
    input logic resume,
    input logic hold,
    input logic [RESULT_W-1:0] results,
    input logic [12:0] mv_valid,
    input logic [25:0] mv_kind,
    input logic [12:0] mv_ready,
    input logic [12:0] mv_abort,
    input logic [12:0] st_settled,
    input logic tp_cmd_valid,
    input logic [3:0] tp_cmd_op,
    input logic tp_cmd_ready,
    input logic tp_idle
);

  localparam int PIS = 13;
  localparam int LANE_PIS = 12;
  localparam logic [1:0] KIND_LIN = 2'd1;
  localparam logic [3:0] OP_WL_ENTER = 4'd1;
  localparam logic [3:0] OP_WL_PULSE = 4'd2;
  localparam logic [3:0] OP_WL_EXIT = 4'd3;
  localparam logic [3:0] OP_MPR_ENTER = 4'd4;
  localparam logic [3:0] OP_MPR_READ = 4'd5;
  localparam logic [3:0] OP_MPR_EXIT = 4'd6;

  // RUN STATE
  logic [1:0] lead_count;  // commands taken since the start or resume, up to 2
  logic aborted;
  logic paused;
  logic mpr_mode;
  logic wl_mode;
  logic [PIS-1:0] moved;  // since the start or the last pause
  logic [PIS*2-1:0] last_kind;
  logic cmd_take;

  assign cmd_take = tp_cmd_valid && tp_cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_count <= '0;
      aborted <= 1'b0;
      paused <= 1'b0;
      mpr_mode <= 1'b0;
      wl_mode <= 1'b0;
    end else begin
      if (load || (resume && paused)) begin
        lead_count <= '0;
      end else if (cmd_take && lead_count != 2'd2) begin
        lead_count <= lead_count + 1'b1;
      end
      if (abort) begin
        aborted <= 1'b1;
      end else if (done) begin
        aborted <= 1'b0;
      end
      if (resume || abort) begin
        paused <= 1'b0;
      end else if (pause) begin
        paused <= 1'b1;
      end
      if (cmd_take && tp_cmd_op == OP_MPR_ENTER) begin
        mpr_mode <= 1'b1;
      end else if (cmd_take && tp_cmd_op == OP_MPR_EXIT) begin
        mpr_mode <= 1'b0;
      end
      if (cmd_take && tp_cmd_op == OP_WL_ENTER) begin
        wl_mode <= 1'b1;
      end else if (cmd_take && tp_cmd_op == OP_WL_EXIT) begin
        wl_mode <= 1'b0;
      end
    end
  end

  // LEADING EXITS
  a_lead_mpr_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take && lead_count == 2'd0 |-> tp_cmd_op == OP_MPR_EXIT)
  else $error("first command of a run or slice is %0d, not MPR_EXIT", tp_cmd_op);

  a_lead_wl_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take && lead_count == 2'd1 |-> tp_cmd_op == OP_WL_EXIT)
  else $error("second command of a run or slice is %0d, not WL_EXIT", tp_cmd_op);

  a_no_move_before_exits :
  assert property (@(posedge clk) disable iff (!rst_n) mv_valid != '0 |-> lead_count == 2'd2)
  else $error("move requested before the exit commands were taken");

  // MODES
  a_pulse_in_leveling :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take && tp_cmd_op == OP_WL_PULSE |-> wl_mode)
  else $error("WL_PULSE outside leveling mode");

  a_read_in_mpr :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take && tp_cmd_op == OP_MPR_READ |-> mpr_mode)
  else $error("MPR_READ outside MPR mode");

  // MOVES WITHIN THE LANE SET
  for (genvar pi = 0; pi < PIS; pi++) begin : g_pi
    logic in_run;
    logic take;

    if (pi < LANE_PIS) begin : g_lane
      assign in_run = lanes[pi/3];
    end else begin : g_ckca
      assign in_run = 1'b0;
    end
    assign take = mv_valid[pi] && mv_ready[pi];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        moved[pi] <= 1'b0;
        last_kind[pi*2+:2] <= '0;
      end else if (load || pause) begin
        moved[pi] <= 1'b0;
      end else if (take) begin
        moved[pi] <= 1'b1;
        last_kind[pi*2+:2] <= mv_kind[pi*2+:2];
      end
    end

    a_move_in_lanes :
    assert property (@(posedge clk) disable iff (!rst_n) mv_valid[pi] |-> in_run && !idle)
    else $error("move of interpolator %0d outside the lanes of the run", pi);

    a_abort_in_lanes :
    assert property (@(posedge clk) disable iff (!rst_n) mv_abort[pi] |-> in_run)
    else $error("move abort of interpolator %0d outside the lanes of the run", pi);

    a_move_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        mv_valid[pi] && !mv_ready[pi] |=> aborted || hold || (mv_valid[pi] && $stable(
        mv_kind[pi*2+:2]
    )))
    else $error("move request of interpolator %0d withdrawn", pi);

    a_pause_on_point :
    assert property (@(posedge clk) disable iff (!rst_n)
        pause && moved[pi] |-> last_kind[pi*2+:2] == KIND_LIN && st_settled[pi])
    else $error("pause with interpolator %0d off its sweep point or still moving", pi);

    a_abort_idle :
    assert property (@(posedge clk) disable iff (!rst_n) done && aborted && moved[pi] |-> mv_ready[pi])
    else $error("abort ended with interpolator %0d still moving", pi);
  end

  // ABORT
  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) aborted |-> !tp_cmd_valid && mv_valid == '0)
  else $error("command or move requested after an abort");

  a_abort_drained :
  assert property (@(posedge clk) disable iff (!rst_n) done && aborted |-> tp_idle && !fail)
  else $error("abort ended with the port busy or with a failure");

  a_abort_keeps_results :
  assert property (@(posedge clk) disable iff (!rst_n) abort || aborted |=> $stable(results))
  else $error("results changed after an abort");

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) mv_abort != '0 |-> $past(abort) || hold)
  else $error("move abort without an engine abort or a closed window");

  // CLOSED WINDOW
  a_hold_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> mv_valid == '0)
  else $error("move requested with the window of the slot closed");

  // PAUSE
  a_pause_idle_port :
  assert property (@(posedge clk) disable iff (!rst_n) pause |-> tp_idle && !mpr_mode)
  else $error("pause with the port busy or in MPR mode");

  a_paused_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) paused |-> !tp_cmd_valid && mv_valid == '0)
  else $error("command or move requested while paused");

endmodule

bind pmr_wl_engine pmr_engine_checker #(
    .RESULT_W(4 + 4 * 7)
) u_wl_engine_checker (
    .clk(clk),
    .rst_n(rst_n),
    .load(load),
    .idle(idle),
    .lanes(lanes_q),
    .abort(abort_take),
    .done(wl_done),
    .fail(ev_wl_fail),
    .pause(1'b0),
    .resume(1'b0),
    .hold(1'b0),
    .results({wl_ok, wl_edge}),
    .mv_valid(wl_mv_valid),
    .mv_kind(wl_mv_kind),
    .mv_ready(wl_mv_ready),
    .mv_abort(wl_mv_abort),
    .st_settled(st_settled),
    .tp_cmd_valid(tp_cmd_valid),
    .tp_cmd_op(tp_cmd_op),
    .tp_cmd_ready(tp_cmd_ready),
    .tp_idle(tp_idle)
);

bind pmr_eye_trainer pmr_engine_checker #(
    .RESULT_W(8 + 24 * 7)
) u_eye_trainer_checker (
    .clk(clk),
    .rst_n(rst_n),
    .load(load),
    .idle(idle),
    .lanes(lanes_q),
    .abort(abort_take),
    .done(eye_done),
    .fail(ev_eye_fail),
    .pause(eye_pause),
    .resume(eye_resume),
    .hold(eye_hold),
    .results({rd_ok, rd_left, rd_right, rd_center, wr_ok, wr_left, wr_right, wr_center}),
    .mv_valid(eye_mv_valid),
    .mv_kind(eye_mv_kind),
    .mv_ready(eye_mv_ready),
    .mv_abort(eye_mv_abort),
    .st_settled(st_settled),
    .tp_cmd_valid(tp_cmd_valid),
    .tp_cmd_op(tp_cmd_op),
    .tp_cmd_ready(tp_cmd_ready),
    .tp_idle(tp_idle)
);
