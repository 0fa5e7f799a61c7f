// Tone-side handshake and window assertions of the code-density counter.

module pmr_cal_counter_checker (
    tone_clk,
    tone_rst_n,
    req_sync,
    cc_ack,
    cc_xor_cnt,
    cc_early_cnt,
    cc_gate_short
);

  `include "pmr_defs.vh"
  `include "pmr_cal_defs.vh"

  input tone_clk;
  input tone_rst_n;
  input req_sync;  // cc_req after the tone synchronizer
  input cc_ack;
  input [PI_NUM*COUNT_W-1:0] cc_xor_cnt;
  input [PI_NUM*COUNT_W-1:0] cc_early_cnt;
  input cc_gate_short;

  reg req_sync_q;
  reg ack_q;
  reg [PI_NUM*COUNT_W-1:0] xor_cnt_q;  // values of the previous cycle
  reg [PI_NUM*COUNT_W-1:0] early_cnt_q;

  // PREVIOUS CYCLE
  always @(posedge tone_clk or negedge tone_rst_n) begin
    if (!tone_rst_n) begin
      req_sync_q <= 1'b0;
      ack_q <= 1'b0;
    end else begin
      req_sync_q <= req_sync;
      ack_q <= cc_ack;
    end
  end

  always @(posedge tone_clk) begin
    xor_cnt_q   <= cc_xor_cnt;
    early_cnt_q <= cc_early_cnt;
  end

  // ACKNOWLEDGE
  a_ack_rise_req_high :
  assert property (@(posedge tone_clk) disable iff (!tone_rst_n) cc_ack && !ack_q |-> req_sync_q);

  a_ack_hold :
  assert property (@(posedge tone_clk) disable iff (!tone_rst_n) cc_ack && req_sync |=> cc_ack);

  a_ack_release :
  assert property (@(posedge tone_clk) disable iff (!tone_rst_n) cc_ack && !req_sync |=> !cc_ack);

  a_bundle_stable :
  assert property (@(posedge tone_clk) disable iff (!tone_rst_n)
      cc_ack && ack_q |-> (cc_xor_cnt == xor_cnt_q) && (cc_early_cnt == early_cnt_q));

  // SHORT WINDOW
  a_gate_before_ack :
  assert property (@(posedge tone_clk) disable iff (!tone_rst_n) cc_ack |-> !cc_gate_short);

endmodule

bind pmr_cal_counter pmr_cal_counter_checker u_counter_checker (
    .tone_clk(tone_clk),
    .tone_rst_n(tone_rst_n),
    .req_sync(req_sync),
    .cc_ack(cc_ack),
    .cc_xor_cnt(cc_xor_cnt),
    .cc_early_cnt(cc_early_cnt),
    .cc_gate_short(cc_gate_short)
);
