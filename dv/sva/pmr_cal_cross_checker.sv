// Counts cross from the tone domain exactly once per MEASURE request.

module pmr_cal_cross_checker (
    clk,
    rst_n,
    tone_clk,
    tone_rst_n,
    bundle_write,
    cc_req,
    cc_cmd,
    cal_abort,
    load
);

  `include "pmr_cal_defs.vh"

  input clk;
  input rst_n;
  input tone_clk;
  input tone_rst_n;
  input bundle_write;  // tone domain, the count bundle is written at this edge
  input cc_req;
  input [CC_CMD_W-1:0] cc_cmd;
  input cal_abort;
  input load;  // controller domain, a count is taken from the bundle

  // BUNDLE GENERATIONS
  // A tone reset may cut a count that has written its bundle, and the count
  // is then redone. Requests that see a tone reset are not checked.
  logic [2:0] generation_q;
  logic [2:0] tone_cuts_q;

  always_ff @(posedge tone_clk) begin
    if (bundle_write && tone_rst_n) begin
      generation_q <= generation_q + 1'b1;
    end
  end

  always_ff @(negedge tone_rst_n) begin
    tone_cuts_q <= tone_cuts_q + 1'b1;
  end

  logic asked_valid_q;
  logic [2:0] asked_q;
  logic [2:0] cuts_q;
  logic req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asked_valid_q <= 1'b0;
      req_q <= 1'b0;
    end else begin
      req_q <= cc_req;
      if (cc_req && !req_q && cc_cmd == CC_CMD_MEASURE) begin
        asked_valid_q <= 1'b1;
        asked_q <= generation_q;
        cuts_q <= tone_cuts_q;
      end
    end
  end

  a_count_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      load && !cal_abort && asked_valid_q && cuts_q == tone_cuts_q |-> generation_q == asked_q + 1'b1)
  else $error("a count was taken from a bundle other than the one written for its request");

endmodule

bind pmr_top pmr_cal_cross_checker u_cal_cross_checker (
    .clk(clk),
    .rst_n(rst_ctl_n),
    .tone_clk(tone_clk),
    .tone_rst_n(rst_tone_n),
    .bundle_write(u_cal_counter.state_q == 3'd2),
    .cc_req(u_cal_ctrl.cc_req),
    .cc_cmd(u_cal_ctrl.cc_cmd),
    .cal_abort(cal_abort),
    .load(u_cal_ctrl.load_result)
);
