// Proof harness of the maintenance window protocol of the window controller.

module pmr_formal_window (
    clk,
    rst_n,
    init_done,
    cfg_track_en,
    cfg_interval_low,
    grant,
    take_back,
    release_ack,
    seq_close,
    seq_ready,
    seq_exit,
    close_ok
);

  `include "pmr_trk_defs.vh"

  // Intervals are proved up to 2^INTERVAL_LOW_W - 1 cycles.
  localparam INTERVAL_LOW_W = 3;
  localparam LEN_W = 16;

  input clk;
  input rst_n;
  input init_done;
  input cfg_track_en;
  input [INTERVAL_LOW_W-1:0] cfg_interval_low;
  input grant;  // controller opens a requested window
  input take_back;  // controller drops an open window early
  input release_ack;  // controller lowers maint_ack after maint_req fell
  input seq_close;
  input seq_ready;
  input seq_exit;
  input close_ok;

  wire maint_req;
  wire track_on;
  wire win_open;
  wire win_live;
  wire win_restore;
  wire win_drop;
  wire win_end;
  wire win_withdraw;
  wire [15:0] trk_windows;
  wire [LEN_W-1:0] trk_win_len_max;

  // CONTROLLER
  // maint_ack rises only on a request, is held until maint_req falls unless
  // the window is taken back, and falls some cycles after maint_req.
  reg maint_ack;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_ack <= 1'b0;
    end else if (maint_ack) begin
      maint_ack <= maint_req ? !take_back : !release_ack;
    end else begin
      maint_ack <= maint_req && grant;
    end
  end

  pmr_window_ctrl u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .cfg_track_en   (cfg_track_en),
      .cfg_interval   ({{(INTERVAL_W - INTERVAL_LOW_W) {1'b0}}, cfg_interval_low}),
      .maint_req      (maint_req),
      .maint_ack      (maint_ack),
      .seq_close      (seq_close),
      .seq_ready      (seq_ready),
      .seq_exit       (seq_exit),
      .close_ok       (close_ok),
      .track_on       (track_on),
      .win_open       (win_open),
      .win_live       (win_live),
      .win_restore    (win_restore),
      .win_drop       (win_drop),
      .win_end        (win_end),
      .win_withdraw   (win_withdraw),
      .trk_windows    (trk_windows),
      .trk_win_len_max(trk_win_len_max)
  );

  // HISTORY
  reg reset_seen_q;
  reg past_valid_q;
  reg req_q;
  reg ack_q;
  reg init_done_q;
  reg track_q;
  reg close_q;
  reg seq_ready_q;
  reg restore_q;
  reg drop_q;  // early drop at the last edge
  reg live_q;  // granted at the edge before the last and still granted
  reg ack_low_seen_q;  // maint_ack seen low at an edge since the last open window

  initial begin
    reset_seen_q = 1'b0;
    past_valid_q = 1'b0;
  end

  always @(posedge clk) begin
    reset_seen_q <= reset_seen_q || !rst_n;
    past_valid_q <= reset_seen_q && rst_n;
    req_q <= maint_req;
    ack_q <= maint_ack;
    init_done_q <= init_done;
    close_q <= seq_close && close_ok;
    seq_ready_q <= seq_ready;
    restore_q <= win_restore;
    drop_q <= maint_req && ack_q && !maint_ack;
    live_q <= maint_req && ack_q && maint_ack;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= 1'b0;
    end else begin
      track_q <= init_done && cfg_track_en;
    end
  end

  // An early drop was seen at an edge and maint_req has not fallen since.
  reg restoring_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restoring_q <= 1'b0;
    end else if (!maint_req) begin
      restoring_q <= 1'b0;
    end else if (ack_q && !maint_ack) begin
      restoring_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_low_seen_q <= 1'b1;
    end else if (maint_req && ack_q && maint_ack) begin
      ack_low_seen_q <= 1'b0;
    end else if (!maint_ack) begin
      ack_low_seen_q <= 1'b1;
    end
  end

  // INTERVAL
  // A rise is due once the interval, taken at the last rise or at the first
  // enabled cycle, has passed since then.
  localparam ELAPSED_W = INTERVAL_LOW_W + 1;

  wire track_now = init_done && cfg_track_en;
  wire first_enabled = track_now && !track_q;
  wire [INTERVAL_LOW_W-1:0] interval_now = cfg_interval_low == 0 ? 1 : cfg_interval_low;
  reg [INTERVAL_LOW_W-1:0] interval_q;
  wire [INTERVAL_LOW_W-1:0] interval_due = first_enabled ? interval_now : interval_q;
  reg [ELAPSED_W-1:0] elapsed_q;
  reg due_q;
  wire due;

  assign due = track_now && !maint_req && !maint_ack && ack_low_seen_q && seq_ready &&
      {1'b0, interval_due} <= elapsed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_q <= 1;
      elapsed_q  <= 1;
    end else begin
      if (first_enabled || due) begin
        interval_q <= interval_now;
      end
      if (!track_now || due) begin
        elapsed_q <= 1;
      end else if (elapsed_q != {ELAPSED_W{1'b1}}) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    due_q <= due;
  end

  // PROTOCOL
  always @(posedge clk) begin
    if (rst_n && past_valid_q) begin
      // A fall needs the grant, with every stepper settled and the port
      // idle, unless init_done fell.
      if (req_q && !maint_req) begin
        assert (!init_done_q || (ack_q && close_q));
      end

      // A rise needs tracking on, the next window prepared and the grant
      // of the last window seen low.
      if (!req_q && maint_req) begin
        assert (track_q && seq_ready_q && !ack_q && ack_low_seen_q);
      end

      // The rise comes at the first edge at which it is due.
      assert ((maint_req && !req_q) == due_q);

      // An early drop keeps the request up as a restore window.
      if (drop_q && init_done_q) begin
        assert (maint_req && win_restore && win_drop);
      end
      if (restore_q && req_q && !ack_q && init_done_q) begin
        assert (maint_req && win_restore);
      end
      assert (!win_drop || drop_q);

      // The window ends at the first edge with its work done.
      if (live_q && close_q) begin
        assert (!maint_req && win_end);
      end
      assert (!win_end || (req_q && !maint_req));

      // No command may wait in mission unless the window is granted now,
      // and from an early drop until the window ends only the exits of the
      // restore window may.
      if (init_done && !(maint_req && maint_ack)) begin
        assert (win_withdraw);
      end
      if (maint_req && ack_q && !maint_ack) begin
        assert (win_withdraw);
      end
      if (restoring_q && maint_req && !seq_exit) begin
        assert (win_withdraw);
      end
    end
  end

endmodule
