// Handshake, move and result stream assertions of the calibration controller.

module pmr_cal_checker (
    clk,
    rst_n,
    cal_start_short,
    cal_start_sweep,
    cal_abort,
    cal_busy,
    cal_done,
    cc_req,
    cc_cmd,
    cc_log2,
    ack_sync,
    cal_mv_valid,
    cal_mv_kind,
    cal_mv_target,
    cal_mv_ready,
    st_settled,
    res_valid,
    res_ready,
    res_pi,
    res_code,
    res_xor,
    res_early,
    res_last
);

  `include "pmr_defs.vh"
  `include "pmr_cal_defs.vh"

  input clk;
  input rst_n;
  input cal_start_short;
  input cal_start_sweep;
  input cal_abort;
  input cal_busy;
  input cal_done;
  input cc_req;
  input [CC_CMD_W-1:0] cc_cmd;
  input [LOG2_W-1:0] cc_log2;
  input ack_sync;  // cc_ack after the controller synchronizer
  input [PI_NUM-1:0] cal_mv_valid;
  input [PI_NUM*MV_KIND_W-1:0] cal_mv_kind;
  input [PI_NUM*CODE_W-1:0] cal_mv_target;
  input [PI_NUM-1:0] cal_mv_ready;
  input [PI_NUM-1:0] st_settled;
  input res_valid;
  input res_ready;
  input [PI_W-1:0] res_pi;
  input [CODE_W-1:0] res_code;
  input [COUNT_W-1:0] res_xor;
  input [COUNT_W-1:0] res_early;
  input res_last;

  localparam [PI_W-1:0] PI_LAST = PI_NUM - 1;

  wire measure_out;
  wire res_take;
  wire bundle_same;
  wire res_same;

  reg req_q;
  reg [CC_CMD_W-1:0] cmd_q;  // values of the previous cycle
  reg [LOG2_W-1:0] log2_q;
  reg [PI_NUM*MV_KIND_W-1:0] mv_kind_q;
  reg [PI_NUM*CODE_W-1:0] mv_target_q;
  reg [PI_W-1:0] res_pi_q;
  reg [CODE_W-1:0] res_code_q;
  reg [COUNT_W-1:0] res_xor_q;
  reg [COUNT_W-1:0] res_early_q;
  reg res_last_q;
  reg [PI_W-1:0] exp_pi_q;
  reg [CODE_W-1:0] exp_code_q;

  assign measure_out = cc_req && (cc_cmd == CC_CMD_MEASURE);
  assign res_take = res_valid && res_ready;

  // PREVIOUS CYCLE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= 1'b0;
    end else begin
      req_q <= cc_req;
    end
  end

  always @(posedge clk) begin
    cmd_q <= cc_cmd;
    log2_q <= cc_log2;
    mv_kind_q <= cal_mv_kind;
    mv_target_q <= cal_mv_target;
    res_pi_q <= res_pi;
    res_code_q <= res_code;
    res_xor_q <= res_xor;
    res_early_q <= res_early;
    res_last_q <= res_last;
  end

  assign bundle_same = (cc_cmd == cmd_q) && (cc_log2 == log2_q);
  assign res_same = (res_pi == res_pi_q) && (res_code == res_code_q) &&
      (res_xor == res_xor_q) && (res_early == res_early_q) && (res_last == res_last_q);

  // EXPECTED STREAM POSITION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_pi_q   <= {PI_W{1'b0}};
      exp_code_q <= {CODE_W{1'b0}};
    end else if (cal_abort || cal_start_sweep) begin
      exp_pi_q   <= {PI_W{1'b0}};
      exp_code_q <= {CODE_W{1'b0}};
    end else if (res_take) begin
      if (exp_pi_q == PI_LAST) begin
        exp_pi_q   <= {PI_W{1'b0}};
        exp_code_q <= exp_code_q + 1'b1;
      end else begin
        exp_pi_q <= exp_pi_q + 1'b1;
      end
    end
  end

  // REQUEST BUNDLE
  // The bundle is set at least one cycle before the request rises and holds
  // while it is high.
  a_bundle_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cc_req |-> bundle_same);

  a_log2_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_req |-> (cc_log2 >= SAMPLE_LOG2_MIN) && (cc_log2 <= SAMPLE_LOG2_WIDE));

  a_cmd_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_req |-> (cc_cmd == CC_CMD_MEASURE) || (cc_cmd == CC_CMD_SHORT) || (cc_cmd == CC_CMD_LONG));

  // FOUR-PHASE ORDER
  a_req_rise_ack_low :
  assert property (@(posedge clk) disable iff (!rst_n) cc_req && !req_q |-> !ack_sync);

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_req && !ack_sync && !cal_abort |=> cc_req);

  a_req_low_until_ack_low :
  assert property (@(posedge clk) disable iff (!rst_n) !cc_req && ack_sync |=> !cc_req);

  // MOVES
  a_no_move_in_measure :
  assert property (@(posedge clk) disable iff (!rst_n)
      measure_out |-> (cal_mv_valid == {PI_NUM{1'b0}}));

  a_measure_settled :
  assert property (@(posedge clk) disable iff (!rst_n) measure_out && !req_q |-> &st_settled);

  genvar pi;
  generate
    for (pi = 0; pi < PI_NUM; pi = pi + 1) begin : g_move
      a_move_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          cal_mv_valid[pi] && !cal_mv_ready[pi] && !cal_abort |=>
          cal_mv_valid[pi] &&
          (cal_mv_kind[pi*MV_KIND_W+:MV_KIND_W] == mv_kind_q[pi*MV_KIND_W+:MV_KIND_W]) &&
          (cal_mv_target[pi*CODE_W+:CODE_W] == mv_target_q[pi*CODE_W+:CODE_W]));

      a_move_raw :
      assert property (@(posedge clk) disable iff (!rst_n)
          cal_mv_valid[pi] |-> (cal_mv_kind[pi*MV_KIND_W+:MV_KIND_W] == MV_RAW));
    end
  endgenerate

  // RESULT STREAM
  a_res_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_ready && !cal_abort |=> res_valid && res_same);

  a_res_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> (res_pi == exp_pi_q) && (res_code == exp_code_q));

  a_res_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> (res_last == ((res_pi == PI_LAST) && (res_code == CODE_MAX))));

  a_res_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> cal_busy);

  // OPERATION
  a_start_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cal_start_short || cal_start_sweep) && !cal_busy && !cal_abort |=> cal_busy);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cal_done |-> !cal_busy ##1 !cal_done);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cal_busy |-> !cc_req && (cal_mv_valid == {PI_NUM{1'b0}}));

endmodule

bind pmr_cal_ctrl pmr_cal_checker u_cal_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cal_start_short(cal_start_short),
    .cal_start_sweep(cal_start_sweep),
    .cal_abort(cal_abort),
    .cal_busy(cal_busy),
    .cal_done(cal_done),
    .cc_req(cc_req),
    .cc_cmd(cc_cmd),
    .cc_log2(cc_log2),
    .ack_sync(ack_sync),
    .cal_mv_valid(cal_mv_valid),
    .cal_mv_kind(cal_mv_kind),
    .cal_mv_target(cal_mv_target),
    .cal_mv_ready(cal_mv_ready),
    .st_settled(st_settled),
    .res_valid(res_valid),
    .res_ready(res_ready),
    .res_pi(res_pi),
    .res_code(res_code),
    .res_xor(res_xor),
    .res_early(res_early),
    .res_last(res_last)
);
