// Calibration abort, sweep progress and tone-lost event of the boot sequencer.

module pmr_boot_cal (
    clk,
    rst_n,
    abort_req,
    sweep_go,
    lost_abort,
    cal_busy,
    cal_done,
    lb_done,
    tm_long_done,
    tm_ratio_ok,
    tm_lost,
    tm_short_idle,
    tm_tick,
    cal_abort,
    quiet,
    cal_fin,
    lb_fin,
    long_fin,
    long_pass,
    ev_tone_lost
);

  input clk;
  input rst_n;
  // BOOT SEQUENCER
  input abort_req;  // pulse
  input sweep_go;  // pulse
  input lost_abort;
  output cal_abort;
  output quiet;  // no verdict of a cut window can come
  output cal_fin;
  output lb_fin;
  output long_fin;
  output long_pass;
  output ev_tone_lost;  // pulse
  // CALIBRATION UNITS
  input cal_busy;
  input cal_done;  // pulse
  input lb_done;  // pulse
  input tm_long_done;  // pulse
  input tm_ratio_ok;
  input tm_lost;
  input tm_short_idle;  // no short gate open and no short check waiting or running
  input tm_tick;  // pulse, an edge of the tone activity toggle

  // A short window cut by an abort or by a reset can still reach the tone
  // monitor: the tone side drops its gate only when it sees the request
  // fall, and the check of that late fall runs QMAX_SHORT orders. After an
  // abort the next request waits QUIET_CYCLES. After an abort or a reset it
  // also waits for three activity edges, by which the tone side has run
  // long enough to see the request low even after a pause of the tone, and
  // then until the tone monitor shows no short gate and no short check. The
  // first edge after a reset can be false.
  localparam QUIET_W = 9;
  localparam [QUIET_W-1:0] QUIET_CYCLES = {QUIET_W{1'b1}};
  localparam TICK_W = 2;
  localparam [TICK_W-1:0] QUIET_TICKS = 2'd3;

  reg abort_q;
  reg [QUIET_W-1:0] quiet_q;
  reg [TICK_W-1:0] ticks_q;  // activity edges since the last abort or reset
  reg cal_seen_q;
  reg lb_seen_q;
  reg long_seen_q;
  reg long_ok_q;
  reg lost_q;
  reg ev_tone_lost_q;

  wire lost_rise;

  assign quiet = (quiet_q == {QUIET_W{1'b0}}) & (ticks_q == QUIET_TICKS) & tm_short_idle;
  assign lost_rise = tm_lost & ~lost_q;
  assign cal_fin = cal_seen_q | cal_done;
  assign lb_fin = lb_seen_q | lb_done;
  assign long_fin = long_seen_q | tm_long_done;
  assign long_pass = long_ok_q;

  // CALIBRATION ABORT
  // The abort is held until the calibration controller has gone idle, and
  // the next attempt waits for the tone monitor to go quiet.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
      quiet_q <= {QUIET_W{1'b0}};
      ticks_q <= {TICK_W{1'b0}};
    end else begin
      if (abort_req) begin
        abort_q <= 1'b1;
      end else if (!cal_busy) begin
        abort_q <= 1'b0;
      end

      if (abort_req) begin
        quiet_q <= QUIET_CYCLES;
      end else if (quiet_q != {QUIET_W{1'b0}}) begin
        quiet_q <= quiet_q - 1'b1;
      end

      if (abort_req) begin
        ticks_q <= {TICK_W{1'b0}};
      end else if (tm_tick && (ticks_q != QUIET_TICKS)) begin
        ticks_q <= ticks_q + 1'b1;
      end
    end
  end

  // CALIBRATION PROGRESS
  // The long window closes while the sweep still runs, so its verdict is
  // caught in CAL, which waits for it, and used in FINE.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_seen_q  <= 1'b0;
      lb_seen_q   <= 1'b0;
      long_seen_q <= 1'b0;
      long_ok_q   <= 1'b0;
    end else if (sweep_go) begin
      cal_seen_q  <= 1'b0;
      lb_seen_q   <= 1'b0;
      long_seen_q <= 1'b0;
      long_ok_q   <= 1'b0;
    end else begin
      if (cal_done) begin
        cal_seen_q <= 1'b1;
      end
      if (lb_done) begin
        lb_seen_q <= 1'b1;
      end
      if (tm_long_done) begin
        long_seen_q <= 1'b1;
        long_ok_q   <= tm_ratio_ok;
      end
    end
  end

  // TONE LOST EVENT
  // The previous level resets high so that a tone still missing after reset
  // raises no event, only a loss seen after the tone was present does.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q         <= 1'b1;
      ev_tone_lost_q <= 1'b0;
    end else begin
      lost_q         <= tm_lost;
      ev_tone_lost_q <= lost_rise | lost_abort;
    end
  end

  // OUTPUTS
  assign cal_abort = abort_q;
  assign ev_tone_lost = ev_tone_lost_q;

endmodule
