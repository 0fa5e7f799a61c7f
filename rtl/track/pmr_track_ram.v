// Edge history register file of one lane, one write or read per cycle.

module pmr_track_ram (
    clk,
    ram_we,
    ram_addr,
    ram_wdata,
    ram_rdata
);

  parameter ADDR_W = 5;
  parameter DATA_W = 16;

  localparam WORDS = 1 << ADDR_W;

  input clk;
  input ram_we;
  input [ADDR_W-1:0] ram_addr;
  input [DATA_W-1:0] ram_wdata;
  output [DATA_W-1:0] ram_rdata;

  // Flops stand in for a register-file macro. Their contents are data
  // guarded by valid flags kept outside, so they have no reset.
  reg [DATA_W-1:0] words[0:WORDS-1];
  reg [DATA_W-1:0] rdata_q;

  always @(posedge clk) begin
    if (ram_we) begin
      words[ram_addr] <= ram_wdata;
    end else begin
      rdata_q <= words[ram_addr];
    end
  end

  assign ram_rdata = rdata_q;

endmodule
