// Maintenance window request, grant, early drop and window statistics.

module pmr_window_ctrl (
    clk,
    rst_n,
    init_done,
    cfg_track_en,
    cfg_interval,
    maint_req,
    maint_ack,
    seq_close,
    seq_ready,
    seq_exit,
    close_ok,
    track_on,
    win_open,
    win_live,
    win_restore,
    win_drop,
    win_end,
    win_withdraw,
    trk_windows,
    trk_win_len_max
);

  `include "pmr_trk_defs.vh"

  localparam LEN_W = 16;
  localparam [INTERVAL_W-1:0] COUNT_ONE = 16'd1;
  localparam [INTERVAL_W-1:0] COUNT_TOP = {INTERVAL_W{1'b1}};
  localparam [LEN_W-1:0] LEN_TOP = {LEN_W{1'b1}};

  input clk;
  input rst_n;
  input init_done;
  input cfg_track_en;
  input [INTERVAL_W-1:0] cfg_interval;
  // CONTROLLER
  output maint_req;
  input maint_ack;
  // SEQUENCER
  input seq_close;  // level, the window's work is done
  input seq_ready;  // level, the next tracking window is prepared
  input seq_exit;  // level, the restore window sends its mode exits
  input close_ok;  // steppers settled, nothing pending, port idle
  output track_on;
  output win_open;  // request and grant seen at the last edge
  output win_live;  // open and the grant still high now
  output win_restore;  // the open or requested window is a restore window
  output win_drop;  // pulse
  output win_end;  // pulse, maint_req fell at the end of a window
  output win_withdraw;  // level, no command may wait for its grant
  // STATUS
  output [15:0] trk_windows;
  output [LEN_W-1:0] trk_win_len_max;

  // ENABLE
  wire track_en_now;

  assign track_en_now = init_done && cfg_track_en;

  // REQUEST STATE
  reg req_q;
  reg ack_q;
  reg restore_q;
  reg wait_low_q;  // window ended, grant not yet seen low
  reg [INTERVAL_W-1:0] count_q;
  wire [INTERVAL_W-1:0] interval;
  wire drop;
  wire close;
  wire rise;

  assign interval = (cfg_interval == {INTERVAL_W{1'b0}}) ? COUNT_ONE : cfg_interval;

  // INTERVAL SAMPLE
  // Taken when tracking becomes enabled and at each rise, for the time to
  // the next rise. The first enabled cycle compares with the live value.
  reg enabled_q;
  reg [INTERVAL_W-1:0] interval_q;
  wire first_enabled;
  wire [INTERVAL_W-1:0] interval_used;

  assign first_enabled = track_en_now && !enabled_q;
  assign interval_used = first_enabled ? interval : interval_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled_q  <= 1'b0;
      interval_q <= COUNT_ONE;
    end else begin
      enabled_q <= track_en_now;
      if (first_enabled || rise) begin
        interval_q <= interval;
      end
    end
  end
  assign drop = req_q && ack_q && !maint_ack;
  assign close = req_q && ack_q && maint_ack && seq_close && close_ok;
  assign rise = track_en_now && !req_q && !wait_low_q && !maint_ack && seq_ready &&
      (count_q >= interval_used);

  // A rise at edge t is followed by the next one at edge t + interval, so
  // the count reads 1 after the rise and the interval just before the next.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= COUNT_ONE;
    end else if (!track_en_now || rise) begin
      count_q <= COUNT_ONE;
    end else if (count_q != COUNT_TOP) begin
      count_q <= count_q + 1'b1;
    end
  end

  // A request that is not granted when init_done falls is dropped. A
  // granted window is ended by the sequencer's abort and closes as usual.
  // After an early drop the request stays up and asks for the restore
  // window, so the controller never sees a gap in which it could start
  // traffic with a probe out or a mode entered.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= 1'b0;
      ack_q <= 1'b0;
      restore_q <= 1'b0;
      wait_low_q <= 1'b0;
    end else begin
      ack_q <= maint_ack;
      if (!init_done && !(req_q && ack_q)) begin
        req_q <= 1'b0;
        restore_q <= 1'b0;
      end else if (drop) begin
        restore_q <= 1'b1;
      end else if (close) begin
        req_q <= 1'b0;
        restore_q <= 1'b0;
        wait_low_q <= 1'b1;
      end else if (rise) begin
        req_q <= 1'b1;
        restore_q <= 1'b0;
      end
      if (wait_low_q && !maint_ack) begin
        wait_low_q <= 1'b0;
      end
    end
  end

  // WITHDRAWAL
  // In mission the port takes no command and keeps none waiting unless the
  // window is granted now. From a drop until the restore window ends it
  // takes only the exits of that window. The grant alone is not enough,
  // because an engine stopped by the registered drop pulse still offers
  // commands for two more cycles, and the restore grant can come by then.
  wire withdraw;

  assign withdraw = drop || (init_done && !(req_q && maint_ack)) || (restore_q && !seq_exit);

  // PULSES
  reg drop_pulse_q;
  reg end_pulse_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_pulse_q <= 1'b0;
      end_pulse_q  <= 1'b0;
    end else begin
      drop_pulse_q <= init_done && drop;
      end_pulse_q  <= close;
    end
  end

  // WINDOW STATISTICS
  reg [15:0] windows_q;
  reg [LEN_W-1:0] len_q;
  reg [LEN_W-1:0] len_max_q;
  wire both_high;
  wire [LEN_W-1:0] len_next;

  assign both_high = req_q && maint_ack;
  assign len_next  = (len_q == LEN_TOP) ? LEN_TOP : len_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      windows_q <= 16'd0;
      len_q <= {LEN_W{1'b0}};
      len_max_q <= {LEN_W{1'b0}};
    end else if (!init_done) begin
      windows_q <= 16'd0;
      len_q <= {LEN_W{1'b0}};
      len_max_q <= {LEN_W{1'b0}};
    end else begin
      if (drop || close) begin
        windows_q <= windows_q + 1'b1;
      end
      if (rise || drop) begin
        len_q <= {LEN_W{1'b0}};
      end else if (both_high) begin
        len_q <= len_next;
        if (len_next > len_max_q) begin
          len_max_q <= len_next;
        end
      end
    end
  end

  // OUTPUTS
  assign maint_req = req_q;
  assign track_on = track_en_now;
  assign win_open = req_q && ack_q;
  assign win_live = req_q && ack_q && maint_ack;
  assign win_restore = restore_q;
  assign win_drop = drop_pulse_q;
  assign win_end = end_pulse_q;
  assign win_withdraw = withdraw;
  assign trk_windows = windows_q;
  assign trk_win_len_max = len_max_q;

endmodule
