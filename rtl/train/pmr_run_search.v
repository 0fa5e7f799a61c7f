// Longest run of ones among the recorded sweep points of one lane.

module pmr_run_search (
    clk,
    rst_n,
    rec_write,
    rec_pos,
    rec_bit,
    full,
    min_len,
    scan_init,
    scan_step,
    scan_pos,
    scan_lap,
    scan_last,
    in_run,
    found,
    run_first,
    run_last
);

  // With LEAD_ZERO set, a run counts only when it follows a zero, as a
  // leveling edge does. Otherwise the first point of a partial sweep may
  // open a run, and a full circle of ones is one run from the first point.
  parameter LEAD_ZERO = 0;

  `include "pmr_defs.vh"

  localparam RUN_W = 8;  // run length, 1 to 128

  input clk;
  input rst_n;
  input rec_write;
  input [CODE_W-1:0] rec_pos;
  input rec_bit;
  input full;
  input [RUN_W-1:0] min_len;
  input scan_init;
  input scan_step;
  input [CODE_W-1:0] scan_pos;
  input scan_lap;
  input scan_last;
  output in_run;
  output found;
  output [CODE_W-1:0] run_first;  // sweep positions
  output [CODE_W-1:0] run_last;

  // CONSTANTS
  localparam [RUN_W-1:0] RUN_ONE = 8'd1;
  localparam [0:0] LEAD_BIT = (LEAD_ZERO != 0);

  // POINT RECORD
  reg [CODE_NUM-1:0] record_q;  // bit per sweep position

  always @(posedge clk) begin
    if (rec_write) begin
      record_q[rec_pos] <= rec_bit;
    end
  end

  // RUN TRACKING
  reg prev_q;
  reg run_on_q;
  reg [CODE_W-1:0] run_start_q;
  reg [RUN_W-1:0] run_len_q;
  reg zero_seen_q;
  reg best_found_q;
  reg [CODE_W-1:0] best_start_q;
  reg [RUN_W-1:0] best_len_q;
  wire point;
  wire extend;
  wire begin_run;
  wire [CODE_W-1:0] cur_start;
  wire [RUN_W-1:0] cur_len;
  wire close_run;
  wire close_end;
  wire [CODE_W-1:0] eval_start;
  wire [RUN_W-1:0] eval_len;
  wire better;

  assign point = record_q[scan_pos];
  assign extend = run_on_q && point;
  assign begin_run = !run_on_q && point && !prev_q && !scan_lap;
  assign in_run = extend || begin_run;
  assign cur_start = begin_run ? scan_pos : run_start_q;
  assign cur_len = begin_run ? RUN_ONE : run_len_q + 1'b1;

  // RUN CLOSE
  // Runs close in the order they start, so a later run must be strictly
  // longer to win.
  assign close_run = run_on_q && !point;
  assign close_end = !full && scan_last && in_run;
  assign eval_start = close_run ? run_start_q : cur_start;
  assign eval_len = close_run ? run_len_q : cur_len;
  assign better = (close_run || close_end) && (eval_len >= min_len) &&
      (!best_found_q || (eval_len > best_len_q));

  // A full-circle sweep starts with the last point as predecessor, so a run
  // across the wrap is taken up on the second lap.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_q <= 1'b0;
      run_on_q <= 1'b0;
      run_start_q <= {CODE_W{1'b0}};
      run_len_q <= {RUN_W{1'b0}};
      zero_seen_q <= 1'b0;
      best_found_q <= 1'b0;
      best_start_q <= {CODE_W{1'b0}};
      best_len_q <= {RUN_W{1'b0}};
    end else if (scan_init) begin
      prev_q <= full ? record_q[CODE_NUM-1] : LEAD_BIT;
      run_on_q <= 1'b0;
      zero_seen_q <= 1'b0;
      best_found_q <= 1'b0;
      best_len_q <= {RUN_W{1'b0}};
    end else if (scan_step) begin
      prev_q <= point;
      run_on_q <= in_run;
      run_start_q <= cur_start;
      run_len_q <= cur_len;
      if (!point) begin
        zero_seen_q <= 1'b1;
      end
      if (better) begin
        best_found_q <= 1'b1;
        best_start_q <= eval_start;
        best_len_q   <= eval_len;
      end
    end
  end

  // RESULT
  // A full circle of ones has no run start. Under the leading-zero rule it
  // holds no run at all, otherwise it is one run from the first point.
  wire all_ones;
  wire [CODE_W-1:0] result_len;  // 128 wraps to 0

  assign all_ones = full && !zero_seen_q && !LEAD_BIT;
  assign found = best_found_q || all_ones;
  assign run_first = all_ones ? {CODE_W{1'b0}} : best_start_q;
  assign result_len = all_ones ? {CODE_W{1'b0}} : best_len_q[CODE_W-1:0];
  assign run_last = run_first + result_len - 1'b1;

endmodule
