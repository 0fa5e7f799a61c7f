// Move requests of the drift tracker to the 13 steppers.

module pmr_track_moves (
    clk,
    rst_n,
    batch_start,
    batch_mask,
    batch_kind,
    batch_target,
    abort,
    live,
    busy,
    done_mask,
    err_mask,
    mv_valid,
    mv_kind,
    mv_target,
    mv_ready,
    mv_done,
    mv_err,
    mv_abort
);

  `include "pmr_defs.vh"

  input clk;
  input rst_n;
  input batch_start;  // pulse
  input [PI_NUM-1:0] batch_mask;
  input [PI_NUM*MV_KIND_W-1:0] batch_kind;
  input [PI_NUM*CODE_W-1:0] batch_target;
  input abort;  // pulse, drops every request and ends the moves in progress
  input live;  // the window is open, moves may be handed over
  output busy;
  output [PI_NUM-1:0] done_mask;  // moves of the last batch that ended with mv_done
  output [PI_NUM-1:0] err_mask;  // and with mv_err
  // STEPPER MOVE PORTS
  output [PI_NUM-1:0] mv_valid;
  output [PI_NUM*MV_KIND_W-1:0] mv_kind;
  output [PI_NUM*CODE_W-1:0] mv_target;
  input [PI_NUM-1:0] mv_ready;
  input [PI_NUM-1:0] mv_done;
  input [PI_NUM-1:0] mv_err;
  output [PI_NUM-1:0] mv_abort;

  reg [PI_NUM-1:0] req_q;
  reg [PI_NUM-1:0] pend_q;
  reg [PI_NUM-1:0] done_q;
  reg [PI_NUM-1:0] err_q;
  reg [PI_NUM-1:0] abort_q;
  reg [PI_NUM*MV_KIND_W-1:0] kind_q;
  reg [PI_NUM*CODE_W-1:0] target_q;
  wire [PI_NUM-1:0] take;

  // A move is handed over only while the window is live, so an early drop
  // never lets a new move start.
  assign take = req_q & mv_ready & {PI_NUM{live}};

  // PER INTERPOLATOR
  // The done of a move that ended as ours was taken belongs to the old
  // move, so a take wins over a done in the same cycle.
  genvar pi;
  generate
    for (pi = 0; pi < PI_NUM; pi = pi + 1) begin : g_pi
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          req_q[pi] <= 1'b0;
          pend_q[pi] <= 1'b0;
          done_q[pi] <= 1'b0;
          err_q[pi] <= 1'b0;
          abort_q[pi] <= 1'b0;
          kind_q[pi*MV_KIND_W+:MV_KIND_W] <= MV_WORK;
          target_q[pi*CODE_W+:CODE_W] <= {CODE_W{1'b0}};
        end else begin
          abort_q[pi] <= abort && (pend_q[pi] || take[pi]);
          if (abort) begin
            req_q[pi]  <= 1'b0;
            pend_q[pi] <= 1'b0;
          end else if (batch_start) begin
            req_q[pi] <= batch_mask[pi];
            done_q[pi] <= 1'b0;
            err_q[pi] <= 1'b0;
            kind_q[pi*MV_KIND_W+:MV_KIND_W] <= batch_kind[pi*MV_KIND_W+:MV_KIND_W];
            target_q[pi*CODE_W+:CODE_W] <= batch_target[pi*CODE_W+:CODE_W];
          end else if (take[pi]) begin
            req_q[pi]  <= 1'b0;
            pend_q[pi] <= 1'b1;
          end else if (pend_q[pi] && (mv_done[pi] || mv_err[pi])) begin
            pend_q[pi] <= 1'b0;
            done_q[pi] <= mv_done[pi];
            err_q[pi]  <= mv_err[pi];
          end
        end
      end
    end
  endgenerate

  assign busy = |{req_q, pend_q};
  assign done_mask = done_q;
  assign err_mask = err_q;
  assign mv_valid = req_q & {PI_NUM{live}};
  assign mv_kind = kind_q;
  assign mv_target = target_q;
  assign mv_abort = abort_q;

endmodule
