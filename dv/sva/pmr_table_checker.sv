// Port, arbitration and acknowledge rules of the table.

module pmr_table_checker (
    clk,
    rst_n,
    tw_valid,
    tw_ready,
    tw_pi,
    tw_index,
    tw_code,
    tw_residue,
    lk_req,
    lk_ack,
    dbg_req,
    dbg_ack,
    grant_write,
    grant_debug,
    grant_lookup,
    lookup_ram,
    ram_en,
    ram_we
);

  `include "pmr_defs.vh"
  `include "pmr_table_defs.vh"

  input clk;
  input rst_n;
  input tw_valid;
  input tw_ready;
  input [PI_W-1:0] tw_pi;
  input [CODE_W-1:0] tw_index;
  input [CODE_W-1:0] tw_code;
  input [RES_W-1:0] tw_residue;
  input [LK_NUM-1:0] lk_req;
  input [LK_NUM-1:0] lk_ack;
  input dbg_req;
  input dbg_ack;
  input grant_write;
  input grant_debug;
  input [LK_NUM-1:0] grant_lookup;
  input lookup_ram;
  input ram_en;
  input ram_we;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ONE ACCESS PER CYCLE
  a_one_access :
  assert property ($onehot0({grant_write, grant_debug, lookup_ram}));
  a_ram_enable :
  assert property (ram_en == (grant_write || grant_debug || lookup_ram));
  a_ram_write :
  assert property (ram_we == grant_write);
  a_one_grant :
  assert property ($onehot0({grant_write, grant_debug, grant_lookup != '0}));
  a_lookup_onehot :
  assert property ($onehot0(grant_lookup));

  // BUILDER WRITES
  a_write_taken :
  assert property (tw_valid && tw_ready |-> grant_write && ram_en && ram_we);
  a_write_held :
  assert property (tw_valid && !tw_ready |=> tw_valid && $stable(
      {tw_pi, tw_index, tw_code, tw_residue}
  ));

  // LOOKUPS
  a_ack_onehot :
  assert property ($onehot0(lk_ack));
  generate
    for (genvar n = 0; n < LK_NUM; n++) begin : g_lookup
      a_grant_requested :
      assert property (grant_lookup[n] |-> lk_req[n]);
      a_ack_after_grant :
      assert property (grant_lookup[n] |-> ##2 lk_ack[n]);
      a_ack_granted :
      assert property (lk_ack[n] |-> $past(grant_lookup[n], 2));
      a_masked :
      assert property (grant_lookup[n] |=> !grant_lookup[n] ##1 !grant_lookup[n]);
    end
  endgenerate

  // DEBUG READS
  a_debug_requested :
  assert property (grant_debug |-> dbg_req);
  a_debug_ack :
  assert property (grant_debug |-> ##2 dbg_ack);
  a_debug_ack_granted :
  assert property (dbg_ack |-> $past(grant_debug, 2) && $past(dbg_req, 2));

endmodule

bind pmr_table pmr_table_checker u_table_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .tw_valid    (tw_valid),
    .tw_ready    (tw_ready),
    .tw_pi       (tw_pi),
    .tw_index    (tw_index),
    .tw_code     (tw_code),
    .tw_residue  (tw_residue),
    .lk_req      (lk_req),
    .lk_ack      (lk_ack),
    .dbg_req     (dbg_req),
    .dbg_ack     (dbg_ack),
    .grant_write (grant_write),
    .grant_debug (grant_debug),
    .grant_lookup(grant_lookup),
    .lookup_ram  (lookup_ram),
    .ram_en      (ram_en),
    .ram_we      (ram_we)
);
