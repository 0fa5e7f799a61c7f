// Stepper move port selection by owner.

module pmr_move_mux (
    own_sel,
    sup_mv_valid,
    sup_mv_kind,
    sup_mv_target,
    sup_mv_ready,
    sup_mv_abort,
    cal_mv_valid,
    cal_mv_kind,
    cal_mv_target,
    cal_mv_ready,
    cal_mv_abort,
    wl_mv_valid,
    wl_mv_kind,
    wl_mv_target,
    wl_mv_ready,
    wl_mv_abort,
    eye_mv_valid,
    eye_mv_kind,
    eye_mv_target,
    eye_mv_ready,
    eye_mv_abort,
    trk_mv_valid,
    trk_mv_kind,
    trk_mv_target,
    trk_mv_ready,
    trk_mv_abort,
    mv_valid,
    mv_kind,
    mv_target,
    mv_ready,
    mv_abort
);

  `include "pmr_defs.vh"

  input [PI_NUM*OWN_W-1:0] own_sel;
  input [PI_NUM-1:0] sup_mv_valid;
  input [PI_NUM*MV_KIND_W-1:0] sup_mv_kind;
  input [PI_NUM*CODE_W-1:0] sup_mv_target;
  output [PI_NUM-1:0] sup_mv_ready;
  input [PI_NUM-1:0] sup_mv_abort;
  input [PI_NUM-1:0] cal_mv_valid;
  input [PI_NUM*MV_KIND_W-1:0] cal_mv_kind;
  input [PI_NUM*CODE_W-1:0] cal_mv_target;
  output [PI_NUM-1:0] cal_mv_ready;
  input [PI_NUM-1:0] cal_mv_abort;
  input [PI_NUM-1:0] wl_mv_valid;
  input [PI_NUM*MV_KIND_W-1:0] wl_mv_kind;
  input [PI_NUM*CODE_W-1:0] wl_mv_target;
  output [PI_NUM-1:0] wl_mv_ready;
  input [PI_NUM-1:0] wl_mv_abort;
  input [PI_NUM-1:0] eye_mv_valid;
  input [PI_NUM*MV_KIND_W-1:0] eye_mv_kind;
  input [PI_NUM*CODE_W-1:0] eye_mv_target;
  output [PI_NUM-1:0] eye_mv_ready;
  input [PI_NUM-1:0] eye_mv_abort;
  input [PI_NUM-1:0] trk_mv_valid;
  input [PI_NUM*MV_KIND_W-1:0] trk_mv_kind;
  input [PI_NUM*CODE_W-1:0] trk_mv_target;
  output [PI_NUM-1:0] trk_mv_ready;
  input [PI_NUM-1:0] trk_mv_abort;
  output [PI_NUM-1:0] mv_valid;
  output [PI_NUM*MV_KIND_W-1:0] mv_kind;
  output [PI_NUM*CODE_W-1:0] mv_target;
  input [PI_NUM-1:0] mv_ready;
  output [PI_NUM-1:0] mv_abort;  // pulse, from the owner

  // PER STEPPER SELECTION
  genvar pi;
  generate
    for (pi = 0; pi < PI_NUM; pi = pi + 1) begin : g_pi
      wire [OWN_W-1:0] owner;
      reg valid_sel;
      reg [MV_KIND_W-1:0] kind_sel;
      reg [CODE_W-1:0] target_sel;
      reg abort_sel;

      assign owner = own_sel[pi*OWN_W+:OWN_W];

      always @* begin
        case (owner)
          OWN_CAL: begin
            valid_sel  = cal_mv_valid[pi];
            kind_sel   = cal_mv_kind[pi*MV_KIND_W+:MV_KIND_W];
            target_sel = cal_mv_target[pi*CODE_W+:CODE_W];
            abort_sel  = cal_mv_abort[pi];
          end
          OWN_WL: begin
            valid_sel  = wl_mv_valid[pi];
            kind_sel   = wl_mv_kind[pi*MV_KIND_W+:MV_KIND_W];
            target_sel = wl_mv_target[pi*CODE_W+:CODE_W];
            abort_sel  = wl_mv_abort[pi];
          end
          OWN_EYE: begin
            valid_sel  = eye_mv_valid[pi];
            kind_sel   = eye_mv_kind[pi*MV_KIND_W+:MV_KIND_W];
            target_sel = eye_mv_target[pi*CODE_W+:CODE_W];
            abort_sel  = eye_mv_abort[pi];
          end
          OWN_TRK: begin
            valid_sel  = trk_mv_valid[pi];
            kind_sel   = trk_mv_kind[pi*MV_KIND_W+:MV_KIND_W];
            target_sel = trk_mv_target[pi*CODE_W+:CODE_W];
            abort_sel  = trk_mv_abort[pi];
          end
          default: begin
            valid_sel  = sup_mv_valid[pi];
            kind_sel   = sup_mv_kind[pi*MV_KIND_W+:MV_KIND_W];
            target_sel = sup_mv_target[pi*CODE_W+:CODE_W];
            abort_sel  = sup_mv_abort[pi];
          end
        endcase
      end

      assign mv_valid[pi] = valid_sel;
      assign mv_kind[pi*MV_KIND_W+:MV_KIND_W] = kind_sel;
      assign mv_target[pi*CODE_W+:CODE_W] = target_sel;
      assign mv_abort[pi] = abort_sel;

      // READY TO THE OWNER ONLY
      assign sup_mv_ready[pi] = mv_ready[pi] & (owner == OWN_SUP);
      assign cal_mv_ready[pi] = mv_ready[pi] & (owner == OWN_CAL);
      assign wl_mv_ready[pi] = mv_ready[pi] & (owner == OWN_WL);
      assign eye_mv_ready[pi] = mv_ready[pi] & (owner == OWN_EYE);
      assign trk_mv_ready[pi] = mv_ready[pi] & (owner == OWN_TRK);
    end
  endgenerate

endmodule
