// Maintenance window handshake and drift tracker move rules.

module pmr_track_checker (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic maint_req,
    input logic maint_ack,
    input logic [12:0] st_settled,
    input logic [12:0] out_pending,
    input logic tp_idle,
    input logic tp_cmd_valid,
    input logic [3:0] tp_cmd_op,
    input logic [3:0] tp_cmd_pat,
    input logic tp_cmd_ready,
    input logic [12:0] trk_mv_valid,
    input logic [12:0] trk_mv_ready,
    input logic [12:0] save_work,
    input logic [90:0] st_work_index,
    input logic seq_ready,
    input logic fetch_busy,
    input logic [3:0] rc_track_lanes,
    input logic trk_fail,
    input logic [3:0] trk_fail_lanes,
    input logic win_slot_go
);

  localparam int PI_NUM = 13;
  localparam int CODE_W = 7;
  localparam int LANES = 4;

  // EARLY DROP
  logic drop;
  logic dropped_q;
  logic restore_q;  // from the drop edge until maint_req falls
  logic ack_prev_q;

  assign drop = init_done && maint_req && !maint_ack && ack_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_prev_q <= 1'b0;
    end else begin
      ack_prev_q <= maint_ack;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_q <= 1'b0;
    end else if (!maint_req) begin
      restore_q <= 1'b0;
    end else if (drop) begin
      restore_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= 1'b0;
    end else if (!init_done || (maint_req && maint_ack)) begin
      dropped_q <= 1'b0;
    end else if (drop) begin
      dropped_q <= 1'b1;
    end
  end

  // WINDOW HANDSHAKE
  a_rise_after_ack_low :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(maint_req) |-> !$past(maint_ack))
  else $error("maint_req rose while maint_ack was still high");

  a_rise_in_mission :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(maint_req) |-> $past(init_done))
  else $error("maint_req rose while init_done was low");

  a_fall_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      maint_req
  ) |-> $past(
      maint_ack
  ) || !$past(
      init_done
  ) || $past(
      maint_ack, 2
  ))
  else $error("maint_req fell before the window was granted");

  a_fall_when_settled :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      maint_req
  ) && $past(
      maint_ack
  ) |-> $past(
      (&st_settled) && !(|out_pending) && tp_idle
  ))
  else $error("maint_req fell with a stepper moving, a strobe pending or the port busy");

  a_rise_prepared :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(maint_req) |-> $past(seq_ready))
  else $error("maint_req rose before the next tracking window was prepared");

  a_no_fetch_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) maint_req && maint_ack |-> !fetch_busy)
  else $error("table lookups of a preparation ran inside a granted window");

  a_restore_request :
  assert property (@(posedge clk) disable iff (!rst_n) drop |=> maint_req || !init_done)
  else $error("maint_req fell after an early drop instead of asking for the restore window");

  // NOTHING AFTER AN EARLY DROP
  a_no_command_after_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (drop || dropped_q) |-> !(tp_cmd_valid && tp_cmd_ready))
  else $error("tracker command taken after an early drop");

  a_no_move_after_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (drop || dropped_q) |-> (trk_mv_valid & trk_mv_ready) == '0)
  else $error("tracker move taken after an early drop");

  // save_work is registered, so a save seen at one edge was decided at the
  // edge before, and a save decided just ahead of the drop edge is kept.
  a_no_save_after_drop :
  assert property (@(posedge clk) disable iff (!rst_n) (drop || dropped_q) |=> save_work == '0)
  else $error("working code saved after an early drop");

  a_no_slot_after_drop :
  assert property (@(posedge clk) disable iff (!rst_n) win_slot_go |-> !restore_q)
  else $error("slot given at or after an early drop of its window");

  a_no_move_outside_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_mv_valid & trk_mv_ready) != '0 |-> maint_req && maint_ack)
  else $error("tracker move taken outside an open window");

  // PROBE WORDS
  // Within one window the probe writes and the read-backs each go through
  // the words in order from 0, and a word is read back only once written.
  localparam logic [3:0] OP_PRB_WRITE = 4'd9;
  localparam logic [3:0] OP_PRB_READ = 4'd10;
  logic prb_write_taken;
  logic prb_read_taken;
  logic [15:0] written_q;
  logic [4:0] next_write_q;
  logic [4:0] next_read_q;

  assign prb_write_taken = tp_cmd_valid && tp_cmd_ready && tp_cmd_op == OP_PRB_WRITE;
  assign prb_read_taken = tp_cmd_valid && tp_cmd_ready && tp_cmd_op == OP_PRB_READ;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      next_write_q <= '0;
      next_read_q <= '0;
    end else if (!maint_req) begin
      written_q <= '0;
      next_write_q <= '0;
      next_read_q <= '0;
    end else begin
      if (prb_write_taken) begin
        written_q[tp_cmd_pat] <= 1'b1;
        next_write_q <= next_write_q + 5'd1;
      end
      if (prb_read_taken) begin
        next_read_q <= next_read_q + 5'd1;
      end
    end
  end

  a_prb_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      prb_write_taken |-> {1'b0, tp_cmd_pat} == next_write_q)
  else $error("probe word %0d written out of order", tp_cmd_pat);

  a_prb_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      prb_read_taken |-> {1'b0, tp_cmd_pat} == next_read_q)
  else $error("probe word %0d read back out of order", tp_cmd_pat);

  a_prb_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) prb_read_taken |-> written_q[tp_cmd_pat])
  else $error("probe word %0d read back before it was written in this window", tp_cmd_pat);

  a_prb_not_mixed :
  assert property (@(posedge clk) disable iff (!rst_n) prb_write_taken |-> next_read_q == '0)
  else $error("probe word written after the read-back started");

  // FAILED TRACKING STEPS
  // A failed step is reported inside its window, and its lane saves no
  // working code in that window.
  logic [LANES-1:0] failed_q;
  logic [PI_NUM-1:0] failed_pis;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_q <= '0;
    end else if (!maint_req) begin
      failed_q <= '0;
    end else if (trk_fail) begin
      failed_q <= failed_q | trk_fail_lanes;
    end
  end

  always_comb begin
    failed_pis = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      failed_pis[3*lane+1] = failed_q[lane];
      failed_pis[3*lane+2] = failed_q[lane];
    end
  end

  a_fail_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) trk_fail |-> maint_req && maint_ack)
  else $error("failed tracking step reported outside an open window");

  a_no_save_after_fail :
  assert property (@(posedge clk) disable iff (!rst_n) (save_work & failed_pis) == '0)
  else $error("working code saved in a lane whose tracking step failed");

  // ONE LINEAR STEP PER WINDOW
  // The working index of each lane interpolator may move by one index at
  // most from the rise of maint_req to its fall. A lane that is out of
  // tracking at any point of the window is exempt, because a passing retrain
  // step sets a new working code of its own.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic retrain_q;

    always_ff @(posedge clk) begin
      if (!maint_req) begin
        retrain_q <= !rc_track_lanes[lane];
      end else if (!rc_track_lanes[lane]) begin
        retrain_q <= 1'b1;
      end
    end

    for (genvar ofs = 1; ofs < 3; ofs++) begin : g_pi
      localparam int PI = 3 * lane + ofs;
      logic [CODE_W-1:0] start_q;
      logic [CODE_W-1:0] now_index;
      logic [CODE_W-1:0] step;

      assign now_index = st_work_index[PI*CODE_W+:CODE_W];
      assign step = now_index - start_q;

      always_ff @(posedge clk) begin
        if (!maint_req) begin
          start_q <= now_index;
        end
      end

      a_one_step :
      assert property (@(posedge clk) disable iff (!rst_n || !init_done) maint_req && $past(
          maint_req
      ) && !retrain_q && rc_track_lanes[lane] |-> step == 7'd0 || step == 7'd1 || step == 7'd127)
      else $error("interpolator %0d working index moved by more than one in a window", PI);
    end
  end

endmodule

bind pmr_drift_tracker pmr_track_checker u_track_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .maint_req(maint_req),
    .maint_ack(maint_ack),
    .st_settled(st_settled),
    .out_pending(out_pending),
    .tp_idle(tp_idle),
    .tp_cmd_valid(tp_cmd_valid),
    .tp_cmd_op(tp_cmd_op),
    .tp_cmd_pat(tp_cmd_pat),
    .tp_cmd_ready(tp_cmd_ready),
    .trk_mv_valid(trk_mv_valid),
    .trk_mv_ready(trk_mv_ready),
    .save_work(save_work),
    .st_work_index(st_work_index),
    .seq_ready(seq_ready),
    .fetch_busy(fetch_busy),
    .rc_track_lanes(rc_track_lanes),
    .trk_fail(trk_fail),
    .trk_fail_lanes(trk_fail_lanes),
    .win_slot_go(win_slot_go)
);
