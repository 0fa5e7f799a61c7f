// One watchdog counter with a programmable cycle budget.

module pmr_wdog_count (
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
  input active;  // level, the guarded step is running
  input restart;  // pulse, progress seen
  output expire;  // pulse, once per step

  // The budget is loaded while the step is not running and at every
  // restart, so a write during a step takes effect at the next one. A
  // budget of 0 acts as 1.
  localparam [WDOG_W-1:0] ONE = {{(WDOG_W - 1) {1'b0}}, 1'b1};

  wire [WDOG_W-1:0] budget;

  reg [WDOG_W-1:0] left_q;  // cycles left, counting this one
  reg fired_q;
  reg expire_q;

  assign budget = (cfg_budget == {WDOG_W{1'b0}}) ? ONE : cfg_budget;

  // COUNT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q   <= ONE;
      fired_q  <= 1'b0;
      expire_q <= 1'b0;
    end else if (!active || restart) begin
      left_q   <= budget;
      fired_q  <= 1'b0;
      expire_q <= 1'b0;
    end else if (fired_q) begin
      expire_q <= 1'b0;
    end else if (left_q == ONE) begin
      fired_q  <= 1'b1;
      expire_q <= 1'b1;
    end else begin
      left_q <= left_q - 1'b1;
    end
  end

  assign expire = expire_q;

endmodule
