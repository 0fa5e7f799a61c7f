// Expiry bound of one watchdog counter.

module pmr_wdog_checker (
    clk,
    rst_n,
    cfg_budget,
    active,
    restart,
    expire
);

  `include "pmr_defs.vh"

  input clk;
  input rst_n;
  input [WDOG_W-1:0] cfg_budget;
  input active;
  input restart;
  input expire;

  // STALL LENGTH
  // A stall is a run of cycles with the step running and no restart. Its
  // budget is the one taken in the cycle before it, so nothing is checked
  // until a cycle has taken one.
  logic armed_q;
  logic [WDOG_W-1:0] budget_q;
  logic [WDOG_W:0] elapsed_q;
  wire stalled = active && !restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      budget_q <= '0;
      elapsed_q <= '0;
    end else if (!stalled) begin
      armed_q <= 1'b1;
      budget_q <= cfg_budget == '0 ? WDOG_W'(1) : cfg_budget;
      elapsed_q <= '0;
    end else if (elapsed_q <= {1'b0, budget_q}) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  a_expire_at_budget :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> expire == (elapsed_q == {1'b0, budget_q}))
  else $error("watchdog expiry not at the end of its budget");

endmodule

bind pmr_wdog_count pmr_wdog_checker u_wdog_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_budget(cfg_budget),
    .active(active),
    .restart(restart),
    .expire(expire)
);
