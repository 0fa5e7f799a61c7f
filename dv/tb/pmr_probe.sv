// Reports every result that the table builder takes from the sweep
module pmr_probe (
    clk,
    cc_cmd,
    cc_ack,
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
  input [1:0] cc_cmd;
  input cc_ack;  // asynchronous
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

endmodule

bind pmr_top pmr_probe u_pmr_probe (
    .clk(clk),
    .cc_cmd(cc_cmd),
    .cc_ack(cc_ack),
    .cal_res_valid(cal_res_valid),
    .cal_res_ready(cal_res_ready),
    .cal_res_pi(cal_res_pi),
    .cal_res_code(cal_res_code),
    .cal_res_xor(cal_res_xor),
    .cal_res_early(cal_res_early)
);
