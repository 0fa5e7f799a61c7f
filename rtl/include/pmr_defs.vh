// Shared constants of the block, included inside every module body
// (no include guard, because localparams are module scoped)

// INTERPOLATORS AND LANES
localparam PI_NUM = 13;             // interpolators
localparam PI_W = 4;                // interpolator number
localparam LANE_NUM = 4;
localparam LANE_W = 2;
localparam PI_OFS_WDQS = 0;         // lane-major numbering, 3 per lane
localparam PI_OFS_WDQ = 1;
localparam PI_OFS_RDQS = 2;
localparam PI_PER_LANE = 3;
localparam PI_CKCA = 12;

// CODES AND PHASE UNITS
localparam CODE_W = 7;              // raw code and linear index
localparam CODE_NUM = 128;
localparam CODE_MAX = 7'd127;
localparam PHASE_W = 16;            // 65,536 units per period
localparam STEP_UNITS = 512;
localparam STEP_SHIFT = 9;
localparam UPHASE_W = 18;           // unwrapped phase, signed
localparam RES_W = 8;               // residue, signed, 1/32 step
localparam RES_SHIFT = 4;           // phase units per residue LSB = 16

// STEPPER MOVE KINDS
localparam MV_KIND_W = 2;
localparam MV_RAW = 2'd0;           // to a raw code, index follows the code
localparam MV_LIN = 2'd1;           // to a linear index through the table
localparam MV_WORK = 2'd2;          // back to the working code
localparam MV_GOOD = 2'd3;          // back to the last-good code

// STEPPER OWNERS
localparam OWN_W = 3;
localparam OWN_SUP = 3'd0;          // boot sequencer and recovery moves
localparam OWN_CAL = 3'd1;
localparam OWN_WL = 3'd2;
localparam OWN_EYE = 3'd3;
localparam OWN_TRK = 3'd4;          // drift tracker

// COMMAND PORT OWNERS
localparam TP_SEL_W = 2;
localparam TP_SEL_WL = 2'd0;
localparam TP_SEL_EYE = 2'd1;
localparam TP_SEL_TRK = 2'd2;

// TRACKED EDGES OF A LANE, as bits of the edge set
localparam TRK_EDGE_NUM = 4;
localparam EDGE_RD_LEFT = 0;
localparam EDGE_RD_RIGHT = 1;
localparam EDGE_WR_LEFT = 2;
localparam EDGE_WR_RIGHT = 3;

// WATCHDOGS, as bits of WDOG_STATUS
localparam WDOG_NUM = 7;
localparam WDOG_CAL = 0;            // calibration sweep and table build
localparam WDOG_TONE = 1;           // tone checks
localparam WDOG_WL = 2;             // write leveling
localparam WDOG_EYE = 3;            // eye trainer
localparam WDOG_WIN = 4;            // tracker window
localparam WDOG_PORT = 5;           // command port
localparam WDOG_STEP = 6;           // stepper moves
localparam WDOG_W = 24;

// SETTLE
localparam SETTLE_W = 8;
