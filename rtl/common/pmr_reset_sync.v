// Reset synchronizer, asynchronous assert and synchronous release.

module pmr_reset_sync (
    clk,
    arst_n,
    rst_n_sync
);

  input clk;
  input arst_n;
  output rst_n_sync;

  reg meta_q;  // first stage, may go metastable
  reg rst_n_sync;

  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      meta_q <= 1'b0;
      rst_n_sync <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      rst_n_sync <= meta_q;
    end
  end

endmodule
