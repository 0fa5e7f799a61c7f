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

  // A budget of 0 acts as 1.
  wire [WDOG_W-1:0] last_count;
  wire at_last;

  reg [WDOG_W-1:0] count_q;
  reg fired_q;
  reg expire_q;

  assign last_count = (cfg_budget == {WDOG_W{1'b0}}) ? {WDOG_W{1'b0}} : cfg_budget - 1'b1;
  assign at_last = (count_q >= last_count);

  // COUNT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q  <= {WDOG_W{1'b0}};
      fired_q  <= 1'b0;
      expire_q <= 1'b0;
    end else if (!active || restart) begin
      count_q  <= {WDOG_W{1'b0}};
      fired_q  <= 1'b0;
      expire_q <= 1'b0;
    end else if (fired_q) begin
      expire_q <= 1'b0;
    end else if (at_last) begin
      fired_q  <= 1'b1;
      expire_q <= 1'b1;
    end else begin
      count_q <= count_q + 1'b1;
    end
  end

  assign expire = expire_q;

endmodule
