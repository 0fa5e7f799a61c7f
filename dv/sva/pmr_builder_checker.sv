// Write order and outcome rules of the table builder.

module pmr_builder_checker (
    clk,
    rst_n,
    lb_start,
    res_valid,
    res_pi,
    tw_valid,
    tw_ready,
    tw_pi,
    tw_index,
    lb_done,
    lb_pass,
    lb_fail_mono,
    lb_fail_gap,
    lb_fail_span
);

  `include "pmr_defs.vh"

  input clk;
  input rst_n;
  input lb_start;
  input res_valid;
  input [PI_W-1:0] res_pi;
  input tw_valid;
  input tw_ready;
  input [PI_W-1:0] tw_pi;
  input [CODE_W-1:0] tw_index;
  input lb_done;
  input [PI_NUM-1:0] lb_pass;
  input [PI_NUM-1:0] lb_fail_mono;
  input [PI_NUM-1:0] lb_fail_gap;
  input [PI_NUM-1:0] lb_fail_span;

  // ENTRIES WRITTEN PER INTERPOLATOR
  reg [CODE_W:0] written[0:PI_NUM-1];
  reg building;
  reg [PI_NUM-1:0] all_written;
  integer pi;

  always @(*) begin
    for (pi = 0; pi < PI_NUM; pi = pi + 1) begin
      all_written[pi] = written[pi] == CODE_NUM;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      building <= 1'b0;
      for (pi = 0; pi < PI_NUM; pi = pi + 1) written[pi] <= {(CODE_W + 1) {1'b0}};
    end else if (lb_start) begin
      building <= 1'b1;
      for (pi = 0; pi < PI_NUM; pi = pi + 1) written[pi] <= {(CODE_W + 1) {1'b0}};
    end else begin
      if (tw_valid && tw_ready && (tw_pi < PI_NUM)) written[tw_pi] <= written[tw_pi] + 1'b1;
      if (lb_done) building <= 1'b0;
    end
  end

  // RESULTS
  a_result_pi :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> res_pi < PI_NUM)
  else $error("result for interpolator %0d", res_pi);

  // WRITES
  a_write_pi :
  assert property (@(posedge clk) disable iff (!rst_n) tw_valid |-> tw_pi < PI_NUM)
  else $error("table write to interpolator %0d", tw_pi);

  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      building && !lb_start && tw_valid && tw_ready && (tw_pi < PI_NUM) |->
      {1'b0, tw_index} == written[tw_pi])
  else $error("interpolator %0d wrote index %0d, expected %0d", tw_pi, tw_index, written[tw_pi]);

  a_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tw_valid && !tw_ready && !lb_start |=> tw_valid && $stable(
      tw_pi
  ) && $stable(
      tw_index
  ))
  else $error("table write changed before it was taken");

  // OUTCOME
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) lb_done |=> !lb_done)
  else $error("lb_done longer than one cycle");

  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n) lb_done |-> building && (&all_written))
  else $error("lb_done before every table was written");

  a_pass_flags :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      lb_done
  ) |-> lb_pass == ~(lb_fail_mono | lb_fail_gap | lb_fail_span))
  else $error("lb_pass disagrees with the fail flags");

endmodule

bind pmr_lin_builder pmr_builder_checker u_builder_checker (
    .clk(clk),
    .rst_n(rst_n),
    .lb_start(lb_start),
    .res_valid(res_valid),
    .res_pi(res_pi),
    .tw_valid(tw_valid),
    .tw_ready(tw_ready),
    .tw_pi(tw_pi),
    .tw_index(tw_index),
    .lb_done(lb_done),
    .lb_pass(lb_pass),
    .lb_fail_mono(lb_fail_mono),
    .lb_fail_gap(lb_fail_gap),
    .lb_fail_span(lb_fail_span)
);
