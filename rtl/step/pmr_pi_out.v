// Interpolator output stage, reset by por_n only.

module pmr_pi_out (
    clk,
    por_n,
    step_req,
    step_dir,
    init_done,
    maint_req,
    maint_ack,
    pi_code,
    pi_update,
    out_pending
);

  `include "pmr_defs.vh"
  `include "pmr_gray.vh"

  input clk;
  input por_n;
  input step_req;
  input step_dir;
  input init_done;
  input maint_req;
  input maint_ack;
  output [CODE_W-1:0] pi_code;  // gray
  output pi_update;
  output out_pending;

  // SYNCHRONIZERS
  wire step_req_sync;
  wire init_done_sync;
  wire maint_req_sync;

  pmr_sync_bit u_step_sync (
      .clk(clk),
      .rst_n(por_n),
      .sync_d(step_req),
      .sync_q(step_req_sync)
  );

  pmr_sync_bit u_init_sync (
      .clk(clk),
      .rst_n(por_n),
      .sync_d(init_done),
      .sync_q(init_done_sync)
  );

  pmr_sync_bit u_maint_sync (
      .clk(clk),
      .rst_n(por_n),
      .sync_d(maint_req),
      .sync_q(maint_req_sync)
  );

  // NEXT CODE
  reg  [CODE_W-1:0] code_q;
  wire [CODE_W-1:0] code_binary;
  wire [CODE_W-1:0] next_binary;
  wire [CODE_W-1:0] next_code;

  assign code_binary = gray_to_binary(code_q);
  assign next_binary = step_dir ? code_binary + 1'b1 : code_binary - 1'b1;
  assign next_code   = next_binary ^ (next_binary >> 1);

  // WINDOW
  // maint_ack is taken directly, because the controller grants the window
  // in the clk domain and the strobe must follow a withdrawn grant at once.
  wire window_open;

  assign window_open = !init_done_sync || (maint_req_sync && maint_ack);

  // STEP GUARD
  // A request is dropped while a strobe is pending or going out, and in the
  // cycle after a strobe that the window held back. The stepper sends its
  // next request before it has seen the strobe of the last one, and it
  // counts on these drops to keep the settle time after a late strobe.
  reg  pending_q;
  reg  update_q;
  reg  held_q;  // the pending strobe has waited for the window
  reg  late_q;  // a held strobe went out in the last cycle
  wire step_take;

  assign step_take = step_req_sync && !pending_q && !update_q && !late_q;

  // CODE, PENDING AND STROBE
  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      code_q <= {CODE_W{1'b0}};
      pending_q <= 1'b0;
      update_q <= 1'b0;
      held_q <= 1'b0;
      late_q <= 1'b0;
    end else begin
      if (step_take) begin
        code_q <= next_code;
      end
      pending_q <= step_take || (pending_q && !window_open);
      update_q <= pending_q && window_open;
      held_q <= pending_q && (held_q || !window_open);
      late_q <= update_q && held_q;
    end
  end

  assign pi_code = code_q;
  assign pi_update = update_q;
  assign out_pending = pending_q;

endmodule
