// Reports every result that the table builder takes from the sweep
module pmr_probe (
    clk,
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

  always @(posedge clk) begin
    if (cal_res_valid && cal_res_ready) begin
      pmr_probe_result(int'(cal_res_pi), int'(cal_res_code), int'(cal_res_xor),
                       int'(cal_res_early));
    end
  end

endmodule

bind pmr_top pmr_probe u_pmr_probe (
    .clk(clk),
    .cal_res_valid(cal_res_valid),
    .cal_res_ready(cal_res_ready),
    .cal_res_pi(cal_res_pi),
    .cal_res_code(cal_res_code),
    .cal_res_xor(cal_res_xor),
    .cal_res_early(cal_res_early)
);
