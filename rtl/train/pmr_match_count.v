// Number of bits set in a 64-bit word, as a tree of adders.

module pmr_match_count (
    bits,
    count
);

  localparam WORD_W = 64;
  localparam COUNT_W = 7;

  input [WORD_W-1:0] bits;
  output [COUNT_W-1:0] count;

  // LEVELS
  // Level n holds WORD_W >> n sums of n + 1 bits each.
  wire [2*32-1:0] level1;
  wire [3*16-1:0] level2;
  wire [ 4*8-1:0] level3;
  wire [ 5*4-1:0] level4;
  wire [ 6*2-1:0] level5;

  genvar n;
  generate
    for (n = 0; n < 32; n = n + 1) begin : g_level1
      assign level1[2*n+:2] = {1'b0, bits[2*n]} + {1'b0, bits[2*n+1]};
    end
    for (n = 0; n < 16; n = n + 1) begin : g_level2
      assign level2[3*n+:3] = {1'b0, level1[4*n+:2]} + {1'b0, level1[4*n+2+:2]};
    end
    for (n = 0; n < 8; n = n + 1) begin : g_level3
      assign level3[4*n+:4] = {1'b0, level2[6*n+:3]} + {1'b0, level2[6*n+3+:3]};
    end
    for (n = 0; n < 4; n = n + 1) begin : g_level4
      assign level4[5*n+:5] = {1'b0, level3[8*n+:4]} + {1'b0, level3[8*n+4+:4]};
    end
    for (n = 0; n < 2; n = n + 1) begin : g_level5
      assign level5[6*n+:6] = {1'b0, level4[10*n+:5]} + {1'b0, level4[10*n+5+:5]};
    end
  endgenerate

  assign count = {1'b0, level5[5:0]} + {1'b0, level5[11:6]};

endmodule
