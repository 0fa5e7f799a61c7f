// Drift tracker widths, limits and estimator constants

// SETTINGS AS THEY ACT
localparam SPAN_W = 3;              // span 1 to 4
localparam SPAN_MAX = 3'd4;
localparam TRK_READS_W = 3;         // reads per point 1, 2 or 4
localparam READS_LOG_W = 2;         // log2 of the reads per point
localparam PERSIST_W = 4;           // persistence 1 to 8
localparam PERSIST_MAX = 4'd8;
localparam ACC_W = 4;               // accumulation depth 1 to 8
localparam ACC_MAX = 4'd8;
localparam HYST_W = 8;
localparam INTERVAL_W = 16;

// PROBE POINTS
localparam POINT_MAX = 8;           // two times the largest span
localparam POINT_W = 3;             // visit step 0 to 7
localparam POINT_CNT_W = 4;         // point count 2 to 8

// MATCH COUNTS
localparam MATCH_W = 7;             // matching bits of one burst, 0 to 64
localparam MSUM_W = 9;              // sum over the reads of a point
localparam GAIN_W = 9;              // chance-corrected count, 0 to 256
localparam BURST_BITS = 64;

// ESTIMATOR
localparam AREA_W = 30;             // trapezoid sum, signed
localparam SHIFT_ONE_READ = 7;      // 64 bits times two for the trapezoid
localparam GAIN_THIRD = 13'd5461;   // 4096*4/3 rounded, three reads of four
localparam GAIN_THIRD_SHIFT = 12;
localparam HIST_NUM = 8;            // history slots per edge
localparam HIST_W = 3;
localparam EDGE_W = 2;              // edge number, as EDGE_* of pmr_defs.vh
localparam MEAN_W = 20;             // sum of eight signed phase differences
localparam RECIP_W = 17;            // 2^16/cnt rounded
localparam RECIP_SHIFT = 16;
localparam EDGE_REG_W = 8;          // TRK_EDGE field, 1/4 step signed
localparam QUARTER_SHIFT = 7;       // 128 phase units per 1/4 step

// DECISION NEIGHBOURS
localparam NEIGHBOUR_NUM = 4;

// FETCH ITEMS OF ONE LANE
localparam ITEM_W = 5;
localparam ITEM_WORK_RD = 5'd0;
localparam ITEM_WORK_WR = 5'd1;
localparam ITEM_NB_RD = 5'd2;       // 2 to 5
localparam ITEM_NB_WR = 5'd6;       // 6 to 9
localparam ITEM_PT_RD = 5'd10;      // 10 to 17
localparam ITEM_PT_WR = 5'd18;      // 18 to 25
localparam ITEM_FIRST_B = 5'd2;     // first item after the working entries
localparam ITEM_LAST = 5'd25;

// MOVE DECISION
localparam MOVE_W = 2;
localparam MOVE_NONE = 2'd0;
localparam MOVE_UP = 2'd1;
localparam MOVE_DOWN = 2'd2;

// 2^16/cnt rounded to nearest, cnt 1 to 8
function [RECIP_W-1:0] recip_of;
  input [ACC_W-1:0] count;
  begin
    case (count)
      4'd1: recip_of = 17'd65536;
      4'd2: recip_of = 17'd32768;
      4'd3: recip_of = 17'd21845;
      4'd4: recip_of = 17'd16384;
      4'd5: recip_of = 17'd13107;
      4'd6: recip_of = 17'd10923;
      4'd7: recip_of = 17'd9362;
      default: recip_of = 17'd8192;
    endcase
  end
endfunction
