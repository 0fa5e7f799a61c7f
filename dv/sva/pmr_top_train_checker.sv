// Training traffic rules at the controller side of the block.

module pmr_top_train_checker (
    input logic clk,
    input logic rst_n,
    input logic tp_idle,
    input logic [12:0] pi_update,
    input logic init_done,
    input logic maint_req,
    input logic maint_ack,
    input logic trn_req
);

  // STROBE RULE
  a_no_strobe_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) !tp_idle |-> pi_update[11:0] == '0)
  else $error("lane interpolator strobed while a training transfer is in flight");

  // REQUEST ONLY IN A GRANTED WINDOW
  // The request seen at an edge was set at the one before, so it must be
  // low after every edge at which the window was not granted in mission.
  // The fall of init_done at that edge releases the rule.
  a_req_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && !(maint_req && maint_ack) |=> !(trn_req && init_done))
  else $error("trn_req high in mission without a granted window");

endmodule

bind pmr_top pmr_top_train_checker u_top_train_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tp_idle(tp_idle),
    .pi_update(pi_update),
    .init_done(init_done),
    .maint_req(maint_req),
    .maint_ack(maint_ack),
    .trn_req(trn_req)
);
