// Sizes and grid points of the table builder, included after pmr_defs.vh
// and pmr_reg_defs.vh

// SIZES
localparam SLOT_NUM = 8;  // pending grid points per interpolator
localparam SLOT_W = 3;
localparam IDX_W = 8;  // index or raw code, 0 to 128
localparam DIFF_W = 25;  // phase differences without overflow
localparam TOL_W = MONO_TOL_W + RES_SHIFT;

// CONSTANTS
localparam [IDX_W-1:0] IDX_WRAP = 8'd128;
localparam signed [DIFF_W-1:0] WRAP_PHASE = 25'sd65536;

// grid point of slot s in the window that starts at base
function signed [DIFF_W-1:0] slot_grid;
  input [IDX_W-1:0] base;
  input [SLOT_W-1:0] slot;
  reg [IDX_W-1:0] index;
  begin
    index = {
      base[IDX_W-1:SLOT_W] + {{(IDX_W - SLOT_W - 1) {1'b0}}, (slot < base[SLOT_W-1:0])}, slot
    };
    slot_grid = $signed({{(DIFF_W - IDX_W - STEP_SHIFT) {1'b0}}, index, {STEP_SHIFT{1'b0}}});
  end
endfunction
