// Write-one-to-clear rules of one register of the register file.

module pmr_w1c_checker #(
    parameter W = 1
) (
    clk,
    rst_n,
    clear_write,
    wdata,
    set,
    value
);

  input clk;
  input rst_n;
  input clear_write;  // completed write to this register
  input [W-1:0] wdata;
  input [W-1:0] set;  // events in this cycle
  input [W-1:0] value;

  a_fall_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      value
  ) & ~value) != 0 |-> $past(
      clear_write
  ) && (($past(
      value
  ) & ~value & ~$past(
      wdata
  )) == 0));

  a_rise_by_event :
  assert property (@(posedge clk) disable iff (!rst_n) (~$past(value) & value & ~$past(set)) == 0);

  a_event_wins :
  assert property (@(posedge clk) disable iff (!rst_n) set != 0 |=> (value & $past(
      set
  )) == $past(
      set
  ));

  a_write_clears :
  assert property (@(posedge clk) disable iff (!rst_n) clear_write |=> (value & $past(
      wdata & ~set
  )) == 0);

endmodule
