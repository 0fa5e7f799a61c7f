// Interpolator interface checks, bound to every output stage.

module pmr_pi_checker (
    clk,
    por_n,
    pi_code,
    pi_update,
    out_pending,
    step_req_sync,
    init_done_sync,
    maint_req_sync,
    maint_ack
);

  `include "pmr_defs.vh"

  // The por_n disable of the properties is not a synchronous use of the reset.
  /* verilator lint_off SYNCASYNCNET */

  input clk;
  input por_n;
  input [CODE_W-1:0] pi_code;
  input pi_update;
  input out_pending;
  input step_req_sync;
  input init_done_sync;
  input maint_req_sync;
  input maint_ack;

  localparam [CODE_W-1:0] STEP_UP = 7'd1;
  localparam [CODE_W-1:0] STEP_DOWN = 7'd127;

  function automatic [CODE_W-1:0] gray_to_binary(input [CODE_W-1:0] gray);
    gray_to_binary[CODE_W-1] = gray[CODE_W-1];
    for (int bit_index = CODE_W - 2; bit_index >= 0; bit_index--) begin
      gray_to_binary[bit_index] = gray_to_binary[bit_index+1] ^ gray[bit_index];
    end
  endfunction

  // WINDOW AS THE STAGE SEES IT
  wire window_open = !init_done_sync || (maint_req_sync && maint_ack);

  // CODE CHANGE AND OWED STROBE
  logic [CODE_W-1:0] code_last_q;
  logic strobe_owed_q;
  wire code_moved = pi_code != code_last_q;
  wire [CODE_W-1:0] code_distance = gray_to_binary(pi_code) - gray_to_binary(code_last_q);

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      code_last_q   <= '0;
      strobe_owed_q <= 1'b0;
    end else begin
      code_last_q <= pi_code;
      if (code_moved) begin
        strobe_owed_q <= 1'b1;
      end else if (pi_update) begin
        strobe_owed_q <= 1'b0;
      end
    end
  end

  // HELD STROBES
  logic pending_last_q;
  logic pending_prev_q;
  logic held_out_q;  // a strobe that waited for the window went out last cycle
  wire  held_strobe = pi_update && pending_prev_q;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      pending_last_q <= 1'b0;
      pending_prev_q <= 1'b0;
      held_out_q <= 1'b0;
    end else begin
      pending_last_q <= out_pending;
      pending_prev_q <= pending_last_q;
      held_out_q <= held_strobe;
    end
  end

  // CLOCKING
  default clocking @(posedge clk);
  endclocking

  default disable iff (!por_n);

  // CODE CHANGES
  a_one_gray_bit :
  assert property (code_moved |-> $onehot(pi_code ^ code_last_q))
  else $error("pi_code changed by more than one bit");

  a_neighbour_codes :
  assert property (code_moved |-> code_distance == STEP_UP || code_distance == STEP_DOWN)
  else $error("pi_code moved between codes that are not neighbours");

  a_code_not_pending :
  assert property (code_moved |-> !$past(out_pending))
  else $error("pi_code changed while a strobe was pending");

  a_code_not_strobe :
  assert property (code_moved |-> !$past(pi_update))
  else $error("pi_code changed at the fall of a strobe");

  a_code_from_request :
  assert property (code_moved |-> $past(step_req_sync))
  else $error("pi_code changed with no step request");

  a_request_dropped :
  assert property (step_req_sync && (out_pending || pi_update || held_out_q) |=> !code_moved)
  else $error("step request taken over a pending or fresh strobe");

  a_strobe_between :
  assert property (code_moved |-> !strobe_owed_q)
  else $error("pi_code changed twice without a strobe");

  // STROBE
  a_strobe_width :
  assert property (pi_update |=> !pi_update)
  else $error("pi_update longer than one cycle");

  a_strobe_window :
  assert property (pi_update |-> $past(window_open))
  else $error("pi_update with the window closed");

  a_strobe_pending :
  assert property (pi_update |-> $past(out_pending))
  else $error("pi_update without a pending strobe");

  a_strobe_first_open :
  assert property (out_pending && window_open |=> pi_update)
  else $error("pending strobe held in an open window");

endmodule

bind pmr_pi_out pmr_pi_checker u_pi_checker (
    .clk(clk),
    .por_n(por_n),
    .pi_code(pi_code),
    .pi_update(pi_update),
    .out_pending(out_pending),
    .step_req_sync(step_req_sync),
    .init_done_sync(init_done_sync),
    .maint_req_sync(maint_req_sync),
    .maint_ack(maint_ack)
);
