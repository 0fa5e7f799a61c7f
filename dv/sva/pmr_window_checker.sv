// Request rules of the maintenance window controller.

module pmr_window_checker (
    clk,
    rst_n,
    init_done,
    track_on,
    seq_close,
    seq_ready,
    close_ok,
    maint_req,
    maint_ack,
    win_restore,
    win_drop,
    win_end
);

  input clk;
  input rst_n;
  input init_done;
  input track_on;
  input seq_close;
  input seq_ready;
  input close_ok;
  input maint_req;
  input maint_ack;
  input win_restore;
  input win_drop;
  input win_end;

  // HISTORY
  logic ack_q;
  logic ack_low_seen_q;  // maint_ack seen low at an edge since the last open window
  wire drop = maint_req && ack_q && !maint_ack;
  wire live = maint_req && ack_q && maint_ack;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q <= 1'b0;
      ack_low_seen_q <= 1'b1;
    end else begin
      ack_q <= maint_ack;
      if (live) begin
        ack_low_seen_q <= 1'b0;
      end else if (!maint_ack) begin
        ack_low_seen_q <= 1'b1;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // FALL
  a_fall_closed :
  assert property ($fell(maint_req) |-> !$past(init_done) || $past(live && seq_close && close_ok))
  else $error("maint_req fell with work left or a step not settled");

  a_close_ends :
  assert property (live && seq_close && close_ok |=> !maint_req && win_end)
  else $error("window did not end at the edge after its work was done");

  // RISE
  a_rise_allowed :
  assert property ($rose(maint_req) |-> $past(track_on && seq_ready && !maint_ack && ack_low_seen_q))
  else $error("maint_req rose with tracking off, no window prepared or the grant still up");

  // EARLY DROP
  a_drop_restores :
  assert property (drop && init_done |=> maint_req && win_restore && win_drop)
  else $error("an early drop did not ask for a restore window");

  a_restore_held :
  assert property (maint_req && win_restore && !maint_ack && init_done |=> maint_req && win_restore)
  else $error("a restore request fell before its grant");

endmodule

bind pmr_window_ctrl pmr_window_checker u_window_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .track_on(track_on),
    .seq_close(seq_close),
    .seq_ready(seq_ready),
    .close_ok(close_ok),
    .maint_req(maint_req),
    .maint_ack(maint_ack),
    .win_restore(win_restore),
    .win_drop(win_drop),
    .win_end(win_end)
);
