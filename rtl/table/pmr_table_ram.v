// Wrapper of the single-port table SRAM macro with its BIST port tied off.

module pmr_table_ram (
    clk,
    ram_en,
    ram_we,
    ram_addr,
    ram_wdata,
    ram_wmask,
    ram_rdata
);

  `include "pmr_table_defs.vh"

  input clk;
  input ram_en;
  input ram_we;
  input [RAM_ADDR_W-1:0] ram_addr;
  input [RAM_DATA_W-1:0] ram_wdata;
  input [RAM_DATA_W-1:0] ram_wmask;
  output [RAM_DATA_W-1:0] ram_rdata;

  // The macro needs A_DLY high. The BIST port is unused.
  RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
      .A_CLK      (clk),
      .A_MEN      (ram_en),
      .A_WEN      (ram_we),
      .A_REN      (ram_en && !ram_we),
      .A_ADDR     (ram_addr),
      .A_DIN      (ram_wdata),
      .A_DLY      (1'b1),
      .A_DOUT     (ram_rdata),
      .A_BM       (ram_wmask),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR({RAM_ADDR_W{1'b0}}),
      .A_BIST_DIN ({RAM_DATA_W{1'b0}}),
      .A_BIST_BM  ({RAM_DATA_W{1'b0}})
  );

endmodule
