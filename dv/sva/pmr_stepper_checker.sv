// Move port, settle and step request checks, bound to every stepper.

module pmr_stepper_checker (
    clk,
    rst_n,
    cfg_settle,
    mv_valid,
    mv_ready,
    mv_done,
    mv_err,
    mv_abort,
    lk_req,
    lk_ack,
    step_req,
    step_dir,
    out_code,
    out_pending,
    st_busy,
    st_settled
);

  `include "pmr_defs.vh"

  input clk;
  input rst_n;
  input [SETTLE_W-1:0] cfg_settle;
  input mv_valid;
  input mv_ready;
  input mv_done;
  input mv_err;
  input mv_abort;
  input lk_req;
  input lk_ack;
  input step_req;
  input step_dir;
  input [CODE_W-1:0] out_code;
  input out_pending;
  input st_busy;
  input st_settled;

  localparam [SETTLE_W-1:0] SINCE_MAX = {SETTLE_W{1'b1}};

  // STROBES AS THE STEPPER SEES THEM
  // A strobe goes out in the cycle in which pending falls.
  logic pending_last_q;
  logic [CODE_W-1:0] code_last_q;
  logic have_strobe_q;
  logic [SETTLE_W-1:0] since_q;  // cycles since the last strobe
  wire strobe = pending_last_q && !out_pending;
  wire code_moved = out_code != code_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_last_q <= 1'b0;
      code_last_q <= '0;
      have_strobe_q <= 1'b0;
      since_q <= '0;
    end else begin
      pending_last_q <= out_pending;
      code_last_q <= out_code;
      if (strobe) begin
        have_strobe_q <= 1'b1;
        since_q <= '0;
      end else if (since_q != SINCE_MAX) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  // SETTLE OF THE MOVE
  // Steps that a reset cut can land in the first cycles after rst_n, under
  // the settle of a move this checker no longer knows. Code changes are
  // checked once the stepper has sent a request of its own.
  // A strobe is checked against the settle of the move that changed its
  // code, because a strobe held over an abort can go out in the next move.
  logic [SETTLE_W-1:0] settle_move_q;
  logic [SETTLE_W-1:0] settle_step_q;  // settle of the change awaiting its strobe
  logic own_step_q;
  logic code_first_q;  // out_code has been sampled since rst_n
  wire accept = mv_valid && mv_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_move_q <= '0;
      settle_step_q <= '0;
      own_step_q <= 1'b0;
      code_first_q <= 1'b0;
    end else begin
      if (accept) begin
        settle_move_q <= cfg_settle;
      end
      if (code_first_q && code_moved) begin
        settle_step_q <= own_step_q ? settle_move_q : '0;
      end
      if (step_req) begin
        own_step_q <= 1'b1;
      end
      code_first_q <= 1'b1;
    end
  end

  // ABORT
  logic aborted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_q <= 1'b0;
    end else if (accept) begin
      aborted_q <= 1'b0;
    end else if (mv_abort && st_busy) begin
      aborted_q <= 1'b1;
    end
  end

  // CLOCKING
  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SETTLE
  // The settle time runs from strobe to strobe. A change may come one cycle
  // before the end of it, because its own strobe follows a cycle later.
  a_settle_after_strobe :
  assert property (code_first_q && code_moved && own_step_q && have_strobe_q
      |-> {1'b0, since_q} + 1'b1 >= {1'b0, settle_move_q})
  else $error("code changed %0d cycles after a strobe, settle %0d", since_q, settle_move_q);

  a_change_after_fall :
  assert property (code_first_q && code_moved && have_strobe_q |-> since_q != '0)
  else $error("code changed in the cycle after a strobe");

  a_settle_between_strobes :
  assert property (strobe && have_strobe_q |-> since_q >= settle_step_q)
  else $error("strobe %0d cycles after the last one, settle %0d", since_q, settle_step_q);

  a_settled_quiet :
  assert property (st_settled |-> !out_pending && !st_busy)
  else $error("st_settled with a strobe pending or a move running");

  a_settled_time :
  assert property (st_settled && have_strobe_q |-> since_q >= cfg_settle)
  else $error("st_settled before the settle time expired");

  // STEP REQUESTS
  a_request_in_move :
  assert property (step_req |-> $past(st_busy))
  else $error("step request with no move");

  a_request_spacing :
  assert property (step_req |-> !$past(step_req) && !$past(step_req, 2))
  else $error("step requests closer than three cycles");

  a_direction_held :
  assert property ($past(step_req) || $past(step_req, 2) |-> $stable(step_dir))
  else $error("step direction changed under a request in flight");

  a_direction_with_request :
  assert property ($changed(step_dir) |-> step_req)
  else $error("step direction changed with no request");

  // MOVE PORT
  a_ready_idle :
  assert property (mv_ready |-> !st_busy)
  else $error("mv_ready during a move");

  a_one_outcome :
  assert property (!(mv_done && mv_err))
  else $error("mv_done and mv_err together");

  a_done_settled :
  assert property (mv_done |-> !st_busy && !out_pending)
  else $error("mv_done with a move running or a strobe pending");

  // An idle stepper, whether after a move, an abort or rst_n, leaves the
  // code where it is.
  a_idle_code_still :
  assert property ($past(mv_ready && !mv_valid) |-> out_code == $past(out_code))
  else $error("code changed while the stepper was idle");

  a_abort_silent :
  assert property (aborted_q |-> !mv_done && !mv_err && !step_req)
  else $error("aborted move went on");

  // LOOKUP HANDSHAKE
  a_lookup_held :
  assert property (lk_req && !lk_ack |=> lk_req)
  else $error("lk_req dropped before its acknowledge");

  a_lookup_ends :
  assert property (lk_req && lk_ack |=> !lk_req)
  else $error("lk_req held after its acknowledge");

endmodule

bind pmr_stepper pmr_stepper_checker u_stepper_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_settle(cfg_settle),
    .mv_valid(mv_valid),
    .mv_ready(mv_ready),
    .mv_done(mv_done),
    .mv_err(mv_err),
    .mv_abort(mv_abort),
    .lk_req(lk_req),
    .lk_ack(lk_ack),
    .step_req(step_req),
    .step_dir(step_dir),
    .out_code(out_code),
    .out_pending(out_pending),
    .st_busy(st_busy),
    .st_settled(st_settled)
);
