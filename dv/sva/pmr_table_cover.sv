// Cover points of the table lookups.

module pmr_table_cover (
    clk,
    rst_n,
    lk_ack,
    lk_perr
);

  `include "pmr_defs.vh"
  `include "pmr_table_defs.vh"

  input clk;
  input rst_n;
  input [LK_NUM-1:0] lk_ack;
  input lk_perr;

  wire [PI_NUM-1:0] stepper_ack = lk_ack[PI_NUM-1:0];

  // PARITY ERROR BY LOOKUP KIND
  c_parity_stepper :
  cover property (@(posedge clk) disable iff (!rst_n) (stepper_ack != 0) && lk_perr);

  c_parity_engine :
  cover property (@(posedge clk) disable iff (!rst_n) lk_ack[LK_ENGINE] && lk_perr);

  c_parity_tracker :
  cover property (@(posedge clk) disable iff (!rst_n) lk_ack[LK_TRACK] && lk_perr);

endmodule

bind pmr_table pmr_table_cover u_table_cover (
    .clk(clk),
    .rst_n(rst_n),
    .lk_ack(lk_ack),
    .lk_perr(lk_perr)
);
