// Linearization table entry and word layout

// ENTRY
localparam ENTRY_W = 16;
localparam ENT_CODE_LSB = 0;        // [6:0] raw code
localparam ENT_RES_LSB = 7;         // [14:7] residue
localparam ENT_PAR_BIT = 15;        // even parity over [14:0]

// WORD
localparam RAM_ADDR_W = 10;
localparam RAM_DATA_W = 32;
localparam RAM_WORDS_USED = 832;    // 13 interpolators x 64 words

// LOOKUP REQUESTERS
localparam LK_NUM = 15;             // 13 steppers, the engine port and the tracker
localparam LK_ENGINE = 13;
localparam LK_TRACK = 14;
