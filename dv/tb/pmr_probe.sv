// Reports the sweep results and the calibration handshake to the testbench
module pmr_probe (
    clk,
    tone_clk,
    cc_req,
    cc_cmd,
    cc_ack,
    cc_gate_short,
    cc_gate_long,
    cal_res_valid,
    cal_res_ready,
    cal_res_pi,
    cal_res_code,
    cal_res_xor,
    cal_res_early
);

  localparam PI_FIELD_W = 4;
  localparam CODE_FIELD_W = 7;
  localparam COUNT_FIELD_W = 16;

  input clk;
  input tone_clk;
  input cc_req;
  input [1:0] cc_cmd;
  input cc_ack;  // asynchronous
  input cc_gate_short;  // tone domain
  input cc_gate_long;  // tone domain
  input cal_res_valid;
  input cal_res_ready;
  input [PI_FIELD_W-1:0] cal_res_pi;
  input [CODE_FIELD_W-1:0] cal_res_code;
  input [COUNT_FIELD_W-1:0] cal_res_xor;
  input [COUNT_FIELD_W-1:0] cal_res_early;

  import "DPI-C" function void pmr_probe_result(
    input int pi,
    input int code,
    input int xcount,
    input int ecount
  );

  import "DPI-C" function void pmr_probe_count_end();

  import "DPI-C" function void pmr_probe_request(
    input int level,
    input int cmd
  );

  import "DPI-C" function void pmr_probe_tone_side(
    input int req,
    input int cmd,
    input int gate_short,
    input int gate_long
  );

  // The codes of a count are taken at the rise of its acknowledge, which
  // ends the count, and the results follow it through the builder.
  localparam [1:0] CMD_MEASURE = 2'd0;
  reg ack_q = 1'b0;

  always @(posedge clk) begin
    ack_q <= cc_ack;
    if (cc_ack && !ack_q && (cc_cmd == CMD_MEASURE)) begin
      pmr_probe_count_end();
    end
  end

  always @(posedge clk) begin
    if (cal_res_valid && cal_res_ready) begin
      pmr_probe_result(int'(cal_res_pi), int'(cal_res_code), int'(cal_res_xor),
                       int'(cal_res_early));
    end
  end

  // REQUEST AS CLK SEES IT
  reg req_q = 1'b0;

  always @(posedge clk) begin
    req_q <= cc_req;
    if (cc_req != req_q) begin
      pmr_probe_request(int'(cc_req), int'(cc_cmd));
    end
  end

  // TONE SIDE
  // The request is sampled at the same tone edges as the first flop of the
  // tone side's synchronizer. A gate is seen at the tone edge after the one
  // that changed it.
  reg [2:0] tone_q = 3'b000;
  wire [2:0] tone_now = {cc_gate_long, cc_gate_short, cc_req};

  always @(posedge tone_clk) begin
    tone_q <= tone_now;
    if (tone_now != tone_q) begin
      pmr_probe_tone_side(int'(cc_req), int'(cc_cmd), int'(cc_gate_short),
                          int'(cc_gate_long));
    end
  end

endmodule

bind pmr_top pmr_probe u_pmr_probe (
    .clk(clk),
    .tone_clk(tone_clk),
    .cc_req(cc_req),
    .cc_cmd(cc_cmd),
    .cc_ack(cc_ack),
    .cc_gate_short(cc_gate_short),
    .cc_gate_long(cc_gate_long),
    .cal_res_valid(cal_res_valid),
    .cal_res_ready(cal_res_ready),
    .cal_res_pi(cal_res_pi),
    .cal_res_code(cal_res_code),
    .cal_res_xor(cal_res_xor),
    .cal_res_early(cal_res_early)
);
