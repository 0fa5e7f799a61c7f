// Interpolator masks of a lane set, included after pmr_defs.vh

// One interpolator per lane in the set, at the given offset within the lane
// (PI_OFS_WDQS, PI_OFS_WDQ or PI_OFS_RDQS).
function [PI_NUM-1:0] lane_pi_mask;
  input integer offset;
  input [LANE_NUM-1:0] lanes;
  integer mask_lane;
  begin
    lane_pi_mask = {PI_NUM{1'b0}};
    for (mask_lane = 0; mask_lane < LANE_NUM; mask_lane = mask_lane + 1) begin
      lane_pi_mask[mask_lane*PI_PER_LANE+offset] = lanes[mask_lane];
    end
  end
endfunction
