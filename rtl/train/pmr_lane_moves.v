// Move requests of a training engine to the 13 steppers and the lane verdicts.

module pmr_lane_moves (
    clk,
    rst_n,
    err_clear,
    lanes,
    move_start,
    move_final,
    hold,
    move_mask,
    sweep_target,
    final_target,
    lane_found,
    final_wait,
    final_end,
    final_done,
    final_fail,
    lane_err,
    lane_ok,
    moves_busy,
    abort_take,
    abort_wait,
    mv_valid,
    mv_kind,
    mv_target,
    mv_abort,
    mv_ready,
    mv_done,
    mv_err,
    st_settled
);

  `include "pmr_defs.vh"

  input clk;
  input rst_n;
  input err_clear;  // engine start
  input [LANE_NUM-1:0] lanes;  // lane set of the run
  input move_start;
  input move_final;  // the moves to the trained codes
  input hold;  // window closed, launch nothing
  input [PI_NUM-1:0] move_mask;
  input [CODE_W-1:0] sweep_target;
  input [PI_NUM*CODE_W-1:0] final_target;
  input [LANE_NUM-1:0] lane_found;
  input final_wait;
  output final_end;
  output final_done;  // pulse
  output final_fail;  // pulse
  output [LANE_NUM-1:0] lane_err;
  output [LANE_NUM-1:0] lane_ok;
  output moves_busy;
  input abort_take;  // launch nothing more, abort the moves in progress
  input abort_wait;  // steppers count as done once idle
  // STEPPER MOVE PORTS
  output [PI_NUM-1:0] mv_valid;
  output [PI_NUM*MV_KIND_W-1:0] mv_kind;
  output [PI_NUM*CODE_W-1:0] mv_target;
  output [PI_NUM-1:0] mv_abort;  // pulse
  input [PI_NUM-1:0] mv_ready;
  input [PI_NUM-1:0] mv_done;
  input [PI_NUM-1:0] mv_err;
  input [PI_NUM-1:0] st_settled;

  localparam LANE_PI_NUM = LANE_NUM * PI_PER_LANE;

  reg [LANE_NUM-1:0] lane_err_q;
  reg [LANE_NUM-1:0] plan_ok_q;
  wire [LANE_NUM-1:0] plan_ok;
  wire [PI_NUM-1:0] pi_busy;
  wire [LANE_PI_NUM-1:0] pi_err;

  assign plan_ok = lane_found & ~lane_err_q;
  assign moves_busy = |pi_busy;

  // ABORT PULSE
  // The pulse goes out one cycle after the abort, so that it also reaches a
  // move taken in the abort cycle.
  reg abort_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= abort_take;
    end
  end

  // REQUEST AND TRACKING PER INTERPOLATOR
  // A lane that cannot be trained goes back to its last-good code. While
  // hold is high no move is handed over and a move in progress is aborted
  // in the same cycle, because the engine's own abort comes two cycles
  // after an early drop and a step launched then would land too late.
  genvar pi;
  generate
    for (pi = 0; pi < PI_NUM; pi = pi + 1) begin : g_move
      reg req_q;
      reg pend_q;
      reg moved_q;
      reg [MV_KIND_W-1:0] kind_q;
      reg [CODE_W-1:0] target_q;
      wire take;
      wire [MV_KIND_W-1:0] kind;
      wire [CODE_W-1:0] target;
      wire lane_plan_ok;

      // CK/CA belongs to no lane and no engine moves it.
      if (pi < LANE_PI_NUM) begin : g_lane_pi
        assign lane_plan_ok = plan_ok[pi/PI_PER_LANE];
      end else begin : g_ckca_pi
        assign lane_plan_ok = 1'b1;
      end

      assign take   = req_q && mv_ready[pi] && !hold;
      assign kind   = (move_final && !lane_plan_ok) ? MV_GOOD : MV_LIN;
      assign target = move_final ? final_target[pi*CODE_W+:CODE_W] : sweep_target;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          req_q <= 1'b0;
          pend_q <= 1'b0;
          moved_q <= 1'b0;
          kind_q <= MV_LIN;
          target_q <= {CODE_W{1'b0}};
        end else begin
          if (abort_take) begin
            req_q <= 1'b0;
          end else if (move_start) begin
            req_q <= move_mask[pi];
            moved_q <= move_mask[pi];
            kind_q <= kind;
            target_q <= target;
          end else if (take) begin
            req_q <= 1'b0;
          end
          pend_q <= (pend_q || take) && !(mv_done[pi] || mv_err[pi] || (abort_wait && mv_ready[pi]));
        end
      end

      // An aborted stepper may go idle with a strobe still pending, so the
      // abort waits for idle steppers and not for settled ones.
      assign pi_busy[pi] = req_q || pend_q || (moved_q && !st_settled[pi] && !abort_wait);
      if (pi < LANE_PI_NUM) begin : g_err
        assign pi_err[pi] = (pend_q || take) && mv_err[pi];
      end
      assign mv_valid[pi] = req_q && !hold;
      assign mv_abort[pi] = (abort_q || hold) && pend_q;
      assign mv_kind[pi*MV_KIND_W+:MV_KIND_W] = kind_q;
      assign mv_target[pi*CODE_W+:CODE_W] = target_q;
    end
  endgenerate

  // LANE VERDICT
  // A move that fails its lookup leaves the lane without a trustworthy
  // sweep, so the lane fails.
  genvar lane;
  generate
    for (lane = 0; lane < LANE_NUM; lane = lane + 1) begin : g_lane
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_err_q[lane] <= 1'b0;
          plan_ok_q[lane]  <= 1'b0;
        end else begin
          if (err_clear) begin
            lane_err_q[lane] <= 1'b0;
          end else if (|pi_err[lane*PI_PER_LANE+:PI_PER_LANE]) begin
            lane_err_q[lane] <= 1'b1;
          end
          if (move_final) begin
            plan_ok_q[lane] <= plan_ok[lane];
          end
        end
      end
    end
  endgenerate

  // CLOSING PULSES
  reg done_q;
  reg fail_q;

  assign final_end = final_wait && !moves_busy && !abort_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      fail_q <= 1'b0;
    end else begin
      done_q <= final_end;
      fail_q <= final_end && |(lanes & ~lane_ok);
    end
  end

  assign lane_err = lane_err_q;
  assign lane_ok = plan_ok_q & ~lane_err_q;
  assign final_done = done_q;
  assign final_fail = fail_q;

endmodule
