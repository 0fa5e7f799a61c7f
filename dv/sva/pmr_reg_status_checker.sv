// Interrupt and enable rules of the status registers.

module pmr_reg_status_checker (
    clk,
    rst_n,
    irq_en_write,
    pwdata,
    sticky,
    irq_en,
    irq
);

  `include "pmr_reg_defs.vh"

  input clk;
  input rst_n;
  input irq_en_write;
  input [31:0] pwdata;
  input [STICKY_W-1:0] sticky;
  input [STICKY_W-1:0] irq_en;
  input irq;

  a_irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(sticky & irq_en))
  else $error("irq differs from STICKY & IRQ_EN");

  a_irq_en_write :
  assert property (@(posedge clk) disable iff (!rst_n) irq_en_write |=> irq_en == $past(pwdata[STICKY_W-1:0]))
  else $error("IRQ_EN did not take the written value");

  a_irq_en_held :
  assert property (@(posedge clk) disable iff (!rst_n) !irq_en_write |=> $stable(irq_en))
  else $error("IRQ_EN changed without a write");

endmodule

bind pmr_reg_status pmr_reg_status_checker u_reg_status_checker (
    .clk(clk),
    .rst_n(rst_n),
    .irq_en_write(wr_irq_en),
    .pwdata(pwdata),
    .sticky(sticky),
    .irq_en(irq_en),
    .irq(irq)
);
