// Training states, enables and own moves of the boot sequencer.

module pmr_boot_train (
    clk,
    rst_n,
    ctrl_boot,
    ctrl_wl_en,
    ctrl_rdeye_en,
    ctrl_wreye_en,
    cfg_start_code,
    tm_lost,
    boot_state,
    next_train,
    trained_pis,
    run_ok,
    wl_ok,
    rd_ok,
    wr_ok,
    move_go,
    fall_go,
    fail_lanes,
    mv_valid,
    mv_kind,
    mv_target,
    moves_over,
    sup_mv_ready,
    mv_done,
    st_settled
);

  `include "pmr_defs.vh"
  `include "pmr_reg_defs.vh"
  `include "pmr_recov_defs.vh"

  input clk;
  input rst_n;
  // REGISTERS
  input ctrl_boot;  // pulse
  input ctrl_wl_en;
  input ctrl_rdeye_en;
  input ctrl_wreye_en;
  input [PI_NUM*CODE_W-1:0] cfg_start_code;
  input tm_lost;
  // BOOT SEQUENCER
  input [STATUS_STATE_W-1:0] boot_state;
  output [STATUS_STATE_W-1:0] next_train;  // training state after this one
  output [PI_NUM-1:0] trained_pis;  // interpolators the training state moves
  output [LANE_NUM-1:0] run_ok;
  input move_go;  // pulse, START moves
  input fall_go;  // pulse, fallback walks of fail_lanes
  input [LANE_NUM-1:0] fail_lanes;
  // ENGINE RESULTS
  input [LANE_NUM-1:0] wl_ok;
  input [LANE_NUM-1:0] rd_ok;
  input [LANE_NUM-1:0] wr_ok;
  // OWN MOVES AND STEPPER STATUS
  output [PI_NUM-1:0] mv_valid;
  output [PI_NUM*MV_KIND_W-1:0] mv_kind;
  output [PI_NUM*CODE_W-1:0] mv_target;
  output moves_over;
  input [PI_NUM-1:0] sup_mv_ready;
  input [PI_NUM-1:0] mv_done;  // pulse
  input [PI_NUM-1:0] st_settled;

  localparam [PI_NUM-1:0] ALL_PIS = {PI_NUM{1'b1}};

  reg wl_en_q;  // training enables of the boot, taken at its start
  reg rdeye_en_q;
  reg wreye_en_q;
  reg [PI_NUM-1:0] move_pend_q;
  reg [PI_NUM-1:0] done_pend_q;
  reg [MV_KIND_W-1:0] move_kind_q;
  reg [PI_NUM*CODE_W-1:0] target_q;
  reg [STATUS_STATE_W-1:0] train_after;
  reg [PI_NUM-1:0] train_pis;
  reg [LANE_NUM-1:0] train_ok;

  // TRAINING STATES
  // Training states that follow the current one
  always @* begin
    case (boot_state)
      BOOT_START: begin
        if (wl_en_q) begin
          train_after = BOOT_WL;
        end else if (rdeye_en_q) begin
          train_after = BOOT_RDEYE;
        end else if (wreye_en_q) begin
          train_after = BOOT_WREYE;
        end else begin
          train_after = BOOT_FINISH;
        end
      end
      BOOT_WL: begin
        if (rdeye_en_q) begin
          train_after = BOOT_RDEYE;
        end else if (wreye_en_q) begin
          train_after = BOOT_WREYE;
        end else begin
          train_after = BOOT_FINISH;
        end
      end
      BOOT_RDEYE: begin
        if (wreye_en_q) begin
          train_after = BOOT_WREYE;
        end else begin
          train_after = BOOT_FINISH;
        end
      end
      default: train_after = BOOT_FINISH;
    endcase
  end

  // Interpolators and results of the training state
  always @* begin
    case (boot_state)
      BOOT_WL: begin
        train_pis = WDQS_PIS | WDQ_PIS;
        train_ok  = wl_ok;
      end
      BOOT_RDEYE: begin
        train_pis = RDQS_PIS;
        train_ok  = rd_ok;
      end
      default: begin
        train_pis = WDQ_PIS;
        train_ok  = wr_ok;
      end
    endcase
  end

  // TRAINING ENABLES
  // A boot keeps the enables it started with, so a CTRL write during the
  // boot cannot skip a state that is still to come.
  wire boot_accept;

  assign boot_accept = ctrl_boot & ((boot_state == BOOT_IDLE) | ((boot_state == BOOT_DONE) & ~tm_lost));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wl_en_q    <= 1'b1;
      rdeye_en_q <= 1'b1;
      wreye_en_q <= 1'b1;
    end else if (boot_accept) begin
      wl_en_q    <= ctrl_wl_en;
      rdeye_en_q <= ctrl_rdeye_en;
      wreye_en_q <= ctrl_wreye_en;
    end
  end

  // OWN MOVES
  // START moves every interpolator to its start code through the table, and
  // a fallback walks the failed ones to their last-good codes. A move that
  // meets a parity error ends with mv_err and an aborted one with neither
  // pulse, so a taken move also counts as ended once its stepper shows
  // settled again, which it does not in the cycle after the move is taken.
  wire [PI_NUM-1:0] done_pend_d;

  assign done_pend_d = done_pend_q & ~mv_done & ~(~move_pend_q & st_settled);
  assign moves_over  = (done_pend_d == {PI_NUM{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_pend_q <= {PI_NUM{1'b0}};
      done_pend_q <= {PI_NUM{1'b0}};
      move_kind_q <= MV_LIN;
      target_q    <= {(PI_NUM * CODE_W) {1'b0}};
    end else if (move_go) begin
      move_pend_q <= ALL_PIS;
      done_pend_q <= ALL_PIS;
      move_kind_q <= MV_LIN;
      target_q    <= cfg_start_code;
    end else if (fall_go) begin
      move_pend_q <= train_pis & lane_pis(fail_lanes);
      done_pend_q <= train_pis & lane_pis(fail_lanes);
      move_kind_q <= MV_GOOD;
    end else begin
      move_pend_q <= move_pend_q & ~sup_mv_ready;
      done_pend_q <= done_pend_d;
    end
  end

  // OUTPUTS
  assign next_train = train_after;
  assign trained_pis = train_pis;
  assign run_ok = train_ok;
  assign mv_valid = move_pend_q;
  assign mv_kind = {PI_NUM{move_kind_q}};
  assign mv_target = target_q;

endmodule
