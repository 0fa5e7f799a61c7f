// Two-flop bit synchronizer with asynchronous reset.

module pmr_sync_bit (
    clk,
    rst_n,
    sync_d,
    sync_q
);

  input clk;
  input rst_n;
  input sync_d;
  output sync_q;

  reg meta_q;  // first stage, may go metastable
  reg sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= sync_d;
      sync_q <= meta_q;
    end
  end

endmodule
