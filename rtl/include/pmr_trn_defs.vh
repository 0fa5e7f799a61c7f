// Training command codes, patterns and burst layout

// TRN_CMD LAYOUT
localparam TRN_CMD_W = 8;
localparam TRN_OP_W = 4;            // trn_cmd[3:0]
localparam TRN_PAT_W = 4;           // trn_cmd[7:4]

// OPCODES
localparam OP_WL_ENTER = 4'd1;
localparam OP_WL_PULSE = 4'd2;
localparam OP_WL_EXIT = 4'd3;
localparam OP_MPR_ENTER = 4'd4;
localparam OP_MPR_READ = 4'd5;
localparam OP_MPR_EXIT = 4'd6;
localparam OP_PAT_WRITE = 4'd7;
localparam OP_PAT_READ = 4'd8;
localparam OP_PRB_WRITE = 4'd9;
localparam OP_PRB_READ = 4'd10;

// BURSTS, bit beat*8+dq
localparam BURST_W = 64;
localparam DQS_W = 8;
localparam DQ_W = 8;
localparam DQS_EXPECT = 8'h55;      // beat 0 high, toggling

// PATTERNS
localparam PAT_SEL_NUM = 4;
localparam PAT_MPR = 64'hFF00FF00FF00FF00;
localparam PAT_0 = 64'hAA55AA5555AA55AA;
localparam PAT_1 = 64'h0F0FF0F0C3C33C3C;
localparam PAT_2 = 64'hFE01FD02FB04F708;
localparam PAT_3 = 64'h01FE02FD04FB08F7;

// READS IN FLIGHT
localparam RD_FLIGHT = 4;
localparam LAT_W = 8;
