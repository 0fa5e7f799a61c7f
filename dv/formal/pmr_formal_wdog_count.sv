// Proof harness of one watchdog counter at its full budget width.

module pmr_formal_wdog_count (
    clk,
    rst_n,
    cfg_budget,
    active,
    restart
);

  `include "pmr_defs.vh"

  input clk;
  input rst_n;
  input [WDOG_W-1:0] cfg_budget;
  input active;
  input restart;

  // STEP OUT OF RESET
  // The engines share rst_n, so no step runs in the first cycle after it.
  reg awake_q;
  wire active_gated;
  wire expire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  assign active_gated = active && awake_q;

  pmr_wdog_count u_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_budget(cfg_budget),
      .active    (active_gated),
      .restart   (restart),
      .expire    (expire)
  );

  // STALL LENGTH
  reg reset_seen_q;
  reg past_valid_q;
  reg [WDOG_W-1:0] budget_q;
  reg [WDOG_W:0] elapsed_q;
  wire stalled = active_gated && !restart;

  initial begin
    reset_seen_q = 1'b0;
    past_valid_q = 1'b0;
  end

  always @(posedge clk) begin
    reset_seen_q <= reset_seen_q || !rst_n;
    past_valid_q <= reset_seen_q && rst_n;
    if (!rst_n || !stalled) begin
      budget_q  <= cfg_budget == 0 ? 1 : cfg_budget;
      elapsed_q <= 0;
    end else if (elapsed_q <= {1'b0, budget_q}) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && past_valid_q) begin
      assert (expire == (elapsed_q == {1'b0, budget_q}));
    end

    // The count left is the budget less the stall so far. This holds the
    // proof by induction, and names state of the counter.
    if (rst_n && past_valid_q && awake_q) begin
      if (elapsed_q < {1'b0, budget_q}) begin
        assert (!u_count.fired_q && {1'b0, u_count.left_q} == {1'b0, budget_q} - elapsed_q);
      end else begin
        assert (u_count.fired_q);
      end
    end
  end

endmodule
