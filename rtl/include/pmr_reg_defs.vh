// APB register map, word offsets in bytes

// ADDRESSES
localparam APB_ADDR_W = 12;
localparam REG_ID = 12'h000;
localparam REG_CTRL = 12'h004;
localparam REG_STATUS = 12'h008;
localparam REG_STICKY = 12'h00C;
localparam REG_IRQ_EN = 12'h010;
localparam REG_SETTLE = 12'h014;
localparam REG_CAL_CFG = 12'h018;
localparam REG_BAND_MIN = 12'h01C;
localparam REG_BAND_MAX = 12'h020;
localparam REG_RATIO_QMAX = 12'h024;
localparam REG_RATIO_LIMIT = 12'h028;
localparam REG_LOST_LIMIT = 12'h02C;
localparam REG_TONE_SHORT = 12'h030;
localparam REG_TONE_LONG = 12'h034;
localparam REG_TABLE_VALID = 12'h038;
localparam REG_FAIL_MONO = 12'h03C;
localparam REG_FAIL_GAP = 12'h040;
localparam REG_FAIL_SPAN = 12'h044;
localparam REG_START_CODE0 = 12'h048;   // four per word, 0x048 to 0x054
localparam REG_TBL_SEL = 12'h058;
localparam REG_PARITY_PI = 12'h05C;
localparam REG_TRN_CFG = 12'h080;
localparam REG_TRN_LAT = 12'h084;
localparam REG_SWEEP = 12'h088;
localparam REG_TRK_CFG = 12'h08C;
localparam REG_TRK_INTERVAL = 12'h090;
localparam REG_TRK_STATUS = 12'h094;
localparam REG_RETRY_CFG = 12'h098;
localparam REG_WDOG0 = 12'h0A0;         // one per watchdog, 0x0A0 to 0x0B8
localparam REG_WDOG_STATUS = 12'h0BC;
localparam REG_LANE_RD0 = 12'h0C0;      // one per lane, 0x0C0 to 0x0CC
localparam REG_LANE_WR0 = 12'h0D0;      // one per lane, 0x0D0 to 0x0DC
localparam REG_LANE_FAIL = 12'h0E0;
localparam REG_LANE_STATE = 12'h0E4;
localparam REG_LANE_FALLBACK = 12'h0E8;
localparam REG_PI_FALLBACK = 12'h0EC;
localparam REG_RECOV_STATUS = 12'h0F0;
localparam REG_TRK_EDGE0 = 12'h180;     // one per lane, 0x180 to 0x18C
localparam REG_CODE0 = 12'h100;         // one per interpolator, 0x100 to 0x130
localparam REG_WORK0 = 12'h140;         // one per interpolator, 0x140 to 0x170
localparam REG_TBL_ENTRY0 = 12'h800;    // one per index, 0x800 to 0x9FC

localparam PMR_ID_VALUE = 32'h504D_5201;

// CTRL
localparam CTRL_BOOT = 0;
localparam CTRL_RETRAIN = 1;
localparam CTRL_RETRAIN_LANES_LSB = 4;  // [7:4]
localparam CTRL_WL_EN = 8;
localparam CTRL_RDEYE_EN = 9;
localparam CTRL_WREYE_EN = 10;

// STATUS
localparam STATUS_STATE_LSB = 0;        // [4:0] boot state
localparam STATUS_STATE_W = 5;
localparam STATUS_BUSY = 8;
localparam STATUS_INIT_DONE = 9;
localparam STATUS_TONE_LOST = 10;
localparam STATUS_TONE_OK = 11;

// STICKY AND IRQ_EN
localparam STICKY_W = 16;
localparam STK_BOOT_DONE = 0;
localparam STK_TONE_BAND = 1;
localparam STK_TONE_RATIO = 2;
localparam STK_TONE_LOST = 3;
localparam STK_TABLE_FAIL = 4;
localparam STK_PARITY = 5;
localparam STK_PROTO = 6;
localparam STK_WL_FAIL = 7;
localparam STK_EYE_FAIL = 8;
localparam STK_WDOG = 9;
localparam STK_RETRY = 10;
localparam STK_FALLBACK = 11;
localparam STK_LANE_FAULT = 12;
localparam STK_WIN_DROP = 13;
localparam STK_RETRAIN_OK = 14;
localparam STK_RECAL_REFUSED = 15;

// TRK_CFG
localparam TRK_EN = 0;
localparam TRK_RECOVER_EN = 1;
localparam TRK_SPAN_LSB = 4;            // [7:4]
localparam TRK_READS_LSB = 8;           // [11:8]
localparam TRK_EDGE_SET_LSB = 12;       // [15:12]
localparam TRK_HYST_LSB = 16;           // [23:16]
localparam TRK_ACC_LSB = 24;            // [27:24]

localparam TRK_FIELD_W = 4;             // SPAN, TRK_READS, EDGE_SET, ACC
localparam TRK_HYST_W = 8;
localparam TRK_INTERVAL_W = 16;

// RETRY_CFG
localparam RETRY_MAX_LSB = 0;           // [1:0]
localparam RETRY_WL_VOTES_LSB = 8;      // [11:8]
localparam RETRY_READS_LSB = 12;        // [15:12]
localparam RETRY_SPAN_LSB = 16;         // [19:16]
localparam RETRY_MAX_W = 2;
localparam RETRY_FIELD_W = 4;

// TRK_STATUS
localparam TRK_STATUS_WINDOWS_LSB = 0;  // [15:0]
localparam TRK_STATUS_WINDOWS_W = 16;
localparam TRK_STATUS_LEN_LSB = 16;     // [31:16] WIN_LEN_MAX
localparam TRK_STATUS_LEN_W = 16;

// LANE_STATE, one bit per lane in each field
localparam LANE_STATE_TRACKED_LSB = 0;
localparam LANE_STATE_FAULTY_LSB = 4;
localparam LANE_STATE_RETRAINING_LSB = 8;
localparam LANE_STATE_CENTER_FAIL_LSB = 12;

// RECOV_STATUS
localparam RECOV_STATUS_STATE_LSB = 0;  // [2:0]
localparam RECOV_STATUS_STATE_W = 3;
localparam RECOV_STATUS_LANE_LSB = 4;   // [5:4]
localparam RECOV_STATUS_ATTEMPT_LSB = 8;  // [9:8]
localparam RECOV_STATUS_ATTEMPT_W = 2;
localparam RECOV_STATUS_DETECT_LSB = 16;  // [23:16]
localparam RECOV_STATUS_DETECT_W = 8;

// TRK_EDGE, one signed byte per edge in edge-set order
localparam TRK_EDGE_EST_W = 8;

// BOOT STATES, as read in STATUS
localparam BOOT_IDLE = 5'd0;
localparam BOOT_TONE = 5'd1;
localparam BOOT_CAL = 5'd2;
localparam BOOT_FINE = 5'd3;
localparam BOOT_START = 5'd4;
localparam BOOT_WL = 5'd5;
localparam BOOT_RDEYE = 5'd6;
localparam BOOT_WREYE = 5'd7;
localparam BOOT_FINISH = 5'd8;
localparam BOOT_DONE = 5'd9;
localparam BOOT_RECHECK = 5'd10;     // tone check of a recalibration in mission

// RESET VALUES
localparam SETTLE_RST = 8'd2;
localparam MONO_TOL_RST = 7'd64;        // 2 steps in 1/32 step
localparam MONO_TOL_W = 7;
localparam BAND_MIN_RST = 17'd62415;    // tone at 84 MHz
localparam BAND_MAX_RST = 17'd74898;    // tone at 70 MHz
localparam QMAX_RST = 9'd256;
localparam QMAX_SHORT_RST = 9'd8;
localparam RATIO_LIMIT_RST = 16'd655;   // 0.01
localparam LOST_LIMIT_RST = 16'd64;
localparam WL_VOTES_RST = 4'd5;
localparam WL_CONFIRM_RST = 4'd4;
localparam READS_RST = 4'd4;
localparam LAT_MIN_RST = 8'd4;
localparam LAT_MAX_RST = 8'd32;
localparam WR_LAT_RST = 8'd8;
localparam SWEEP_FIRST_RST = 7'd0;
localparam SWEEP_COUNT_RST = 8'd128;
localparam TRK_SPAN_RST = 4'd3;
localparam TRK_READS_RST = 4'd2;
localparam TRK_EDGE_SET_RST = 4'hF;
localparam TRK_HYST_RST = 8'd32;        // 1/16 step in phase units
localparam TRK_ACC_RST = 4'd4;
localparam TRK_INTERVAL_RST = 16'd1000;
localparam RETRY_MAX_RST = 2'd3;
localparam RETRY_WL_VOTES_RST = 4'd9;
localparam RETRY_READS_RST = 4'd8;
localparam RETRY_SPAN_RST = 4'd4;
localparam WDOG_CAL_RST = 24'hFF_FFFF;
localparam WDOG_TONE_RST = 24'h04_0000;
localparam WDOG_WL_RST = 24'h10_0000;
localparam WDOG_EYE_RST = 24'h10_0000;
localparam WDOG_WIN_RST = 24'h00_1000;
localparam WDOG_PORT_RST = 24'h00_0400;
localparam WDOG_STEP_RST = 24'h00_4200;
