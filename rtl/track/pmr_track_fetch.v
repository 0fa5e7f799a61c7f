// Table lookups of the tracker's plan, one lane item at a time.

module pmr_track_fetch (
    clk,
    rst_n,
    fetch_start,
    fetch_busy,
    item,
    item_need,
    item_index,
    item_wr,
    fetch_ack,
    center_calc,
    decide,
    lk_req,
    lk_pi,
    lk_index,
    lk_ack,
    lk_perr,
    fail_lanes,
    parity_pi
);

  `include "pmr_defs.vh"
  `include "pmr_trk_defs.vh"

  input clk;
  input rst_n;
  input fetch_start;  // pulse
  output fetch_busy;
  // LANE ITEMS
  output [ITEM_W-1:0] item;
  input [LANE_NUM-1:0] item_need;
  input [LANE_NUM*CODE_W-1:0] item_index;
  input [LANE_NUM-1:0] item_wr;
  output [LANE_NUM-1:0] fetch_ack;  // pulse to the lane of the item
  output center_calc;  // pulse after the working entries of every lane
  output decide;  // pulse after the last item
  // TABLE PORT
  output lk_req;
  output [PI_W-1:0] lk_pi;
  output [CODE_W-1:0] lk_index;
  input lk_ack;
  input lk_perr;
  // PARITY ERRORS
  output [LANE_NUM-1:0] fail_lanes;  // pulse
  output [PI_NUM-1:0] parity_pi;  // pulse

  // STATES
  localparam STATE_W = 3;
  localparam ST_IDLE = 3'd0;
  localparam ST_SCAN = 3'd1;  // skip items the lane does not need
  localparam ST_WAIT = 3'd2;  // lookup in flight
  localparam ST_CALC = 3'd3;  // center and direction of every lane
  localparam ST_DECIDE = 3'd4;

  localparam [LANE_W-1:0] LANE_LAST = 2'd3;

  reg [STATE_W-1:0] state_q;
  reg [LANE_W-1:0] lane_q;
  reg [ITEM_W-1:0] item_q;
  reg second_q;  // items after the working entries
  reg [LANE_NUM-1:0] ack;
  reg decide_q;
  reg [LANE_NUM-1:0] fail_lanes_q;
  reg [PI_NUM-1:0] parity_q;
  wire need;
  wire [ITEM_W-1:0] item_end;
  wire item_last;
  wire lane_last;
  wire taken;
  wire [PI_W-1:0] pi_base;
  wire [PI_W-1:0] pi;

  assign need = item_need[lane_q];
  assign item_end = second_q ? ITEM_LAST : ITEM_WORK_WR;
  assign item_last = item_q == item_end;
  assign lane_last = lane_q == LANE_LAST;
  assign taken = (state_q == ST_WAIT) && lk_ack;
  assign pi_base = {1'b0, lane_q, 1'b0} + {2'b00, lane_q};
  assign pi = pi_base + (item_wr[lane_q] ? PI_OFS_WDQ[PI_W-1:0] : PI_OFS_RDQS[PI_W-1:0]);

  // SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= ST_IDLE;
      lane_q   <= {LANE_W{1'b0}};
      item_q   <= ITEM_WORK_RD;
      second_q <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (fetch_start) begin
            lane_q   <= {LANE_W{1'b0}};
            item_q   <= ITEM_WORK_RD;
            second_q <= 1'b0;
            state_q  <= ST_SCAN;
          end
        end
        ST_SCAN, ST_WAIT: begin
          if ((state_q == ST_SCAN && need) && !taken) begin
            state_q <= ST_WAIT;
          end else if (state_q == ST_SCAN || taken) begin
            state_q <= ST_SCAN;
            if (!item_last) begin
              item_q <= item_q + 1'b1;
            end else if (!lane_last) begin
              lane_q <= lane_q + 1'b1;
              item_q <= second_q ? ITEM_FIRST_B : ITEM_WORK_RD;
            end else begin
              state_q <= second_q ? ST_DECIDE : ST_CALC;
            end
          end
        end
        ST_CALC: begin
          lane_q   <= {LANE_W{1'b0}};
          item_q   <= ITEM_FIRST_B;
          second_q <= 1'b1;
          state_q  <= ST_SCAN;
        end
        ST_DECIDE: begin
          state_q <= ST_IDLE;
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // PULSES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_q <= 1'b0;
      fail_lanes_q <= {LANE_NUM{1'b0}};
      parity_q <= {PI_NUM{1'b0}};
    end else begin
      decide_q <= state_q == ST_DECIDE;
      fail_lanes_q <= (taken && lk_perr) ? ({{(LANE_NUM - 1) {1'b0}}, 1'b1} << lane_q) :
          {LANE_NUM{1'b0}};
      parity_q <= (taken && lk_perr) ? ({{(PI_NUM - 1) {1'b0}}, 1'b1} << pi) : {PI_NUM{1'b0}};
    end
  end

  // The lane takes the entry in the cycle of the acknowledge, while the
  // item is still on its input.
  always @(*) begin
    ack = {LANE_NUM{1'b0}};
    ack[lane_q] = taken;
  end

  assign fetch_busy = state_q != ST_IDLE;
  assign item = item_q;
  assign fetch_ack = ack;
  // The lanes take their directions at the end of the calc cycle, so the
  // neighbour lookup requested in the next cycle already uses them.
  assign center_calc = state_q == ST_CALC;
  assign decide = decide_q;
  assign lk_req = (state_q == ST_WAIT) || (state_q == ST_SCAN && need);
  assign lk_pi = pi;
  assign lk_index = item_index[lane_q*CODE_W+:CODE_W];
  assign fail_lanes = fail_lanes_q;
  assign parity_pi = parity_q;

endmodule
