// Training traffic rules at the controller side of the block.

module pmr_top_train_checker (
    input logic clk,
    input logic rst_n,
    input logic por_n,
    input logic tp_idle,
    input logic [12:0] pi_update,
    input logic init_done,
    input logic maint_req,
    input logic maint_ack,
    input logic trn_req,
    input logic [7:0] trn_cmd,
    input logic trn_gnt
);

  localparam logic [3:0] OP_WL_ENTER = 4'd1;
  localparam logic [3:0] OP_WL_EXIT = 4'd3;
  localparam logic [3:0] OP_MPR_ENTER = 4'd4;
  localparam logic [3:0] OP_MPR_EXIT = 4'd6;

  // MODES AND RESTORE WINDOWS
  // Modes follow the commands taken, and both count as open after a reset
  // of rst_n or por_n. A restore is pending or open from an early drop
  // until maint_req falls.
  logic taken;
  logic [3:0] op;
  logic ack_q;
  logic restoring_q;
  logic mpr_open_q;
  logic wl_open_q;

  assign taken = trn_req && trn_gnt;
  assign op = trn_cmd[3:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q <= 1'b0;
      restoring_q <= 1'b0;
      mpr_open_q <= 1'b1;
      wl_open_q <= 1'b1;
    end else begin
      ack_q <= maint_ack;
      if (!maint_req) begin
        restoring_q <= 1'b0;
      end else if (init_done && ack_q && !maint_ack) begin
        restoring_q <= 1'b1;
      end
      if (!por_n) begin
        mpr_open_q <= 1'b1;
      end else if (taken && op == OP_MPR_ENTER) begin
        mpr_open_q <= 1'b1;
      end else if (taken && op == OP_MPR_EXIT) begin
        mpr_open_q <= 1'b0;
      end
      if (!por_n) begin
        wl_open_q <= 1'b1;
      end else if (taken && op == OP_WL_ENTER) begin
        wl_open_q <= 1'b1;
      end else if (taken && op == OP_WL_EXIT) begin
        wl_open_q <= 1'b0;
      end
    end
  end

  // MODES CLOSED FOR TRAFFIC
  a_done_modes_closed :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      init_done
  ) |-> !mpr_open_q && !wl_open_q)
  else $error("init_done rose with MPR mode %0d, leveling mode %0d", mpr_open_q, wl_open_q);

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

  // RESTORE WINDOW
  // From an early drop until the window ends the controller takes only the
  // exit of a mode left open.
  a_restore_exits_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      restoring_q && taken |-> (op == OP_MPR_EXIT && mpr_open_q) || (op == OP_WL_EXIT && wl_open_q))
  else $error("command %0d taken between an early drop and the end of its restore window", op);

endmodule

bind pmr_top pmr_top_train_checker u_top_train_checker (
    .clk(clk),
    .rst_n(rst_n),
    .por_n(por_n),
    .tp_idle(tp_idle),
    .pi_update(pi_update),
    .init_done(init_done),
    .maint_req(maint_req),
    .maint_ack(maint_ack),
    .trn_req(trn_req),
    .trn_cmd(trn_cmd),
    .trn_gnt(trn_gnt)
);
