// Simulation model of the 1024x32 single-port SRAM macro with bit mask.

module RM_IHPSG13_1P_1024x32_c2_bm_bist (
    A_CLK,
    A_MEN,
    A_WEN,
    A_REN,
    A_ADDR,
    A_DIN,
    A_DLY,
    A_DOUT,
    A_BM,
    A_BIST_CLK,
    A_BIST_EN,
    A_BIST_MEN,
    A_BIST_WEN,
    A_BIST_REN,
    A_BIST_ADDR,
    A_BIST_DIN,
    A_BIST_BM
);

  localparam ADDR_W = 10;
  localparam DATA_W = 32;
  localparam WORDS = 1024;

  input A_CLK;
  input A_MEN;
  input A_WEN;
  input A_REN;
  input [ADDR_W-1:0] A_ADDR;
  input [DATA_W-1:0] A_DIN;
  /* verilator lint_off UNUSEDSIGNAL */
  input A_DLY;
  input A_BIST_CLK;
  input A_BIST_EN;
  input A_BIST_MEN;
  input A_BIST_WEN;
  input A_BIST_REN;
  input [ADDR_W-1:0] A_BIST_ADDR;
  input [DATA_W-1:0] A_BIST_DIN;
  input [DATA_W-1:0] A_BIST_BM;
  /* verilator lint_on UNUSEDSIGNAL */
  output [DATA_W-1:0] A_DOUT;
  input [DATA_W-1:0] A_BM;

  localparam COUNT_W = 16;

  reg [DATA_W-1:0] mem[0:WORDS-1]  /*verilator public*/;
  reg [DATA_W-1:0] A_DOUT;
  integer i;

  // FAULT INJECTION
  // The testbench flips stored bits in mem and follows the accesses of each
  // word here, so that it can undo a flip after a given number of reads and
  // drop it once the word has been written again.
  reg [COUNT_W-1:0] read_count[0:WORDS-1]  /*verilator public*/;
  reg [COUNT_W-1:0] write_count[0:WORDS-1]  /*verilator public*/;

  // CONTENT AT POWER UP
  // The array starts unknown, so every word gets random data in simulation.
  initial begin
    for (i = 0; i < WORDS; i = i + 1) begin
      mem[i] = $random;
      read_count[i] = 0;
      write_count[i] = 0;
    end
    A_DOUT = $random;
  end

  // ACCESS
  // The output keeps the last read word in cycles without a read.
  always @(posedge A_CLK) begin
    if (A_MEN) begin
      if (A_WEN) begin
        mem[A_ADDR] <= (mem[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
        write_count[A_ADDR] <= write_count[A_ADDR] + 1'b1;
      end
      if (A_REN) begin
        A_DOUT <= mem[A_ADDR];
        read_count[A_ADDR] <= read_count[A_ADDR] + 1'b1;
      end
    end
  end

endmodule
