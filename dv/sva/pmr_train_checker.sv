// Training port handshakes and read accounting.

module pmr_train_checker (
    input logic clk,
    input logic rst_n,
    input logic trn_req,
    input logic [7:0] trn_cmd,
    input logic trn_gnt,
    input logic tp_cmd_valid,
    input logic [3:0] tp_cmd_op,
    input logic [3:0] tp_cmd_pat,
    input logic tp_cmd_ready,
    input logic tp_withdraw,
    input logic [3:0] tp_res_valid,
    input logic tp_idle
);

  localparam int LANES = 4;
  localparam logic [7:0] FLIGHT = 8'd4;
  localparam int COUNT_W = 8;

  // READ ACCOUNTING
  // Reads and pulses taken by the controller, less the results of each
  // lane, give the reads still unretired on that lane.
  logic [COUNT_W-1:0] taken_count;
  logic [COUNT_W-1:0] retired_count[LANES];
  logic [COUNT_W-1:0] open_count[LANES];
  logic taken_read;

  assign taken_read = trn_req && trn_gnt &&
      ((trn_cmd[3:0] == 4'd2) || (trn_cmd[3:0] == 4'd5) || (trn_cmd[3:0] == 4'd8));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_count <= '0;
    end else if (taken_read) begin
      taken_count <= taken_count + 1'b1;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        retired_count[lane] <= '0;
      end else if (tp_res_valid[lane]) begin
        retired_count[lane] <= retired_count[lane] + 1'b1;
      end
    end

    assign open_count[lane] = taken_count - retired_count[lane];

    a_unretired_limit :
    assert property (@(posedge clk) disable iff (!rst_n) open_count[lane] <= FLIGHT)
    else $error("lane %0d has %0d reads unretired", lane, open_count[lane]);

    a_result_of_read :
    assert property (@(posedge clk) disable iff (!rst_n) tp_res_valid[lane] |-> open_count[lane] != 0)
    else $error("lane %0d result without an unretired read", lane);

    a_idle_no_read :
    assert property (@(posedge clk) disable iff (!rst_n) tp_idle |-> open_count[lane] == 0)
    else $error("tp_idle with reads unretired on lane %0d", lane);
  end

  // COMMAND HANDSHAKES
  // A window that closes early withdraws the waiting command, the one case
  // in which a request may fall without its grant.
  a_trn_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trn_req && !trn_gnt && !tp_withdraw |=> trn_req && $stable(
      trn_cmd
  ))
  else $error("trn_req or trn_cmd changed before the grant");

  a_withdraw_drops :
  assert property (@(posedge clk) disable iff (!rst_n) trn_req && !trn_gnt && tp_withdraw |=> !trn_req)
  else $error("a withdrawn command is still requested");

  a_engine_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_cmd_valid && !tp_cmd_ready |=> (tp_cmd_valid && $stable(
      tp_cmd_op
  ) && $stable(
      tp_cmd_pat
  )) || tp_withdraw || $past(
      tp_withdraw
  ))
  else $error("engine command changed before it was taken");

  a_idle_no_request :
  assert property (@(posedge clk) disable iff (!rst_n) tp_idle |-> !trn_req)
  else $error("tp_idle with a command waiting");

endmodule

bind pmr_train_port pmr_train_checker u_train_port_checker (
    .clk(clk),
    .rst_n(rst_n),
    .trn_req(trn_req),
    .trn_cmd(trn_cmd),
    .trn_gnt(trn_gnt),
    .tp_cmd_valid(tp_cmd_valid),
    .tp_cmd_op(tp_cmd_op),
    .tp_cmd_pat(tp_cmd_pat),
    .tp_cmd_ready(tp_cmd_ready),
    .tp_withdraw(tp_withdraw),
    .tp_res_valid(tp_res_valid),
    .tp_idle(tp_idle)
);
