// Measured phase of a table entry, included after pmr_defs.vh

function [PHASE_W-1:0] phase_of;
  input [CODE_W-1:0] index;
  input [RES_W-1:0] residue;
  begin
    phase_of = {index, {STEP_SHIFT{1'b0}}} +
        {{(PHASE_W - RES_W - RES_SHIFT) {residue[RES_W-1]}}, residue, {RES_SHIFT{1'b0}}};
  end
endfunction
