// Calibration handshake, counters and tone check constants

// HANDSHAKE COMMANDS
localparam CC_CMD_W = 2;
localparam CC_CMD_MEASURE = 2'd0;   // count pd_xor and pd_early highs
localparam CC_CMD_SHORT = 2'd1;     // short frequency window, ack at its end
localparam CC_CMD_LONG = 2'd2;      // long frequency window, ack at its start

// SAMPLE COUNT
localparam LOG2_W = 4;
localparam SAMPLE_LOG2_MIN = 4'd4;
localparam SAMPLE_LOG2_MAX = 4'd14;
localparam SAMPLE_LOG2_RST = 4'd14; // 16,384 samples per code
// CAL_CFG.SAMPLE_LOG2 stops at SAMPLE_LOG2_MAX. Only a widened calibration
// retry, which doubles the programmed count, reaches SAMPLE_LOG2_WIDE.
localparam SAMPLE_LOG2_WIDE = 4'd15;
localparam COUNT_W = SAMPLE_LOG2_WIDE + 1;  // holds 2^SAMPLE_LOG2_WIDE inclusive

// FREQUENCY WINDOWS
localparam SHORT_LOG2 = 5'd16;      // 2^16 tone cycles
localparam LONG_EXTRA_LOG2 = 5'd7;  // long window is 128 times the sample count
localparam WIN_LOG2_W = 5;
localparam FREQ_SHORT_W = 17;       // clk count over the short window
localparam FREQ_LONG_W = 24;        // clk count over the long window

// TONE ACTIVITY
localparam ACT_DIV_LOG2 = 3;        // activity toggles every 8 tone cycles
localparam LOST_W = 16;

// RATIO CHECK
localparam QMAX_W = 9;
localparam FRAC_W = 24;             // fraction of s = 2r
localparam LIMIT_W = 16;            // limit in 2^-16
