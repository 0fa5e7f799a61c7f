// Error supervisor constants, included after pmr_defs.vh

// RETRIES
localparam RETRY_W = 2;             // attempt number, 0 to RETRY_MAX

// MISSION RETRAIN
localparam SLICE_W = 8;             // eye_slice, sweep points
localparam [SLICE_W-1:0] SLICE_POINTS = 8'd8;
localparam SLICE_TIME_W = 11;        // eye_slice_cycles
localparam [SLICE_TIME_W-1:0] SLICE_CYCLES = 11'd300;
localparam [6:0] REFRESH_MARGIN = 7'd8;  // refresh points beyond each edge, attempt 0
localparam DETECT_W = 8;

// RECOV_STATUS STATES
localparam RECOV_STATE_W = 3;
localparam RECOV_IDLE = 3'd0;
localparam RECOV_WAIT = 3'd1;       // lanes queued, slot requested
localparam RECOV_RDEYE = 3'd2;
localparam RECOV_WREYE = 3'd3;
localparam RECOV_FALLBACK = 3'd4;   // walk to last-good codes
localparam RECOV_RETRY = 3'd5;      // a boot step in a retry

// LANE INTERPOLATORS, as masks over all 13
localparam [12:0] WDQS_PIS = 13'b0_0010_0100_1001;
localparam [12:0] WDQ_PIS = 13'b0_0100_1001_0010;
localparam [12:0] RDQS_PIS = 13'b0_1001_0010_0100;

// Interpolators of a set of lanes
function [PI_NUM-1:0] lane_pis;
  input [LANE_NUM-1:0] lanes;
  integer lane_index;
  begin
    lane_pis = {PI_NUM{1'b0}};
    for (lane_index = 0; lane_index < LANE_NUM; lane_index = lane_index + 1) begin
      lane_pis[lane_index*PI_PER_LANE+:PI_PER_LANE] = {PI_PER_LANE{lanes[lane_index]}};
    end
  end
endfunction
