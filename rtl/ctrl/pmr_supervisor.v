// Boot sequencer and stepper ownership.

module pmr_supervisor (
    clk,
    rst_n,
    ctrl_boot,
    ctrl_wl_en,
    ctrl_rdeye_en,
    ctrl_wreye_en,
    cfg_start_code,
    sv_state,
    sv_busy,
    sv_tone_ok,
    ev_boot_done,
    ev_tone_band,
    ev_tone_ratio,
    ev_tone_lost,
    ev_table_fail,
    init_done,
    own_sel,
    tp_sel_eye,
    cal_start_short,
    cal_start_sweep,
    cal_abort,
    cal_busy,
    cal_done,
    tm_short_done,
    tm_long_done,
    tm_band_ok,
    tm_ratio_ok,
    tm_lost,
    lb_start,
    lb_done,
    lb_pass,
    tv_clear,
    tv_set,
    sup_mv_valid,
    sup_mv_kind,
    sup_mv_target,
    sup_mv_ready,
    mv_done,
    st_settled,
    save_work,
    save_good,
    wl_start,
    wl_done,
    eye_start,
    eye_mode_wr,
    eye_done,
    tp_idle
);

  `include "pmr_defs.vh"
  `include "pmr_reg_defs.vh"

  input clk;
  input rst_n;
  // REGISTERS
  input ctrl_boot;  // pulse
  input ctrl_wl_en;
  input ctrl_rdeye_en;
  input ctrl_wreye_en;
  input [PI_NUM*CODE_W-1:0] cfg_start_code;
  output [STATUS_STATE_W-1:0] sv_state;
  output sv_busy;
  output sv_tone_ok;
  output ev_boot_done;  // pulse
  output ev_tone_band;  // pulse
  output ev_tone_ratio;  // pulse
  output ev_tone_lost;  // pulse
  output ev_table_fail;  // pulse
  // WINDOW
  output init_done;
  // OWNERSHIP
  output [PI_NUM*OWN_W-1:0] own_sel;
  output tp_sel_eye;  // command port to the eye trainer
  // CALIBRATION
  output cal_start_short;
  output cal_start_sweep;
  output cal_abort;
  input cal_busy;
  input cal_done;
  input tm_short_done;
  input tm_long_done;
  input tm_band_ok;
  input tm_ratio_ok;
  input tm_lost;
  output lb_start;
  input lb_done;
  input [PI_NUM-1:0] lb_pass;
  output tv_clear;
  output [PI_NUM-1:0] tv_set;
  // OWN MOVES AND STEPPER STATUS
  output [PI_NUM-1:0] sup_mv_valid;
  output [PI_NUM*MV_KIND_W-1:0] sup_mv_kind;
  output [PI_NUM*CODE_W-1:0] sup_mv_target;
  input [PI_NUM-1:0] sup_mv_ready;
  input [PI_NUM-1:0] mv_done;  // pulse
  input [PI_NUM-1:0] st_settled;
  output [PI_NUM-1:0] save_work;
  output [PI_NUM-1:0] save_good;
  // ENGINES
  output wl_start;  // pulse
  input wl_done;  // pulse
  output eye_start;  // pulse
  output eye_mode_wr;
  input eye_done;  // pulse
  input tp_idle;

  // SEQUENCE WITHIN A BOOT STATE
  localparam SEQ_W = 2;
  localparam SEQ_HAND = 2'd0;  // hand the steppers over and start the unit
  localparam SEQ_RUN = 2'd1;  // wait for the unit
  localparam SEQ_SETTLE = 2'd2;  // wait for settled steppers, then save the codes

  reg [STATUS_STATE_W-1:0] state_q;
  reg [SEQ_W-1:0] seq_q;
  reg [OWN_W-1:0] owner_q;
  reg tp_sel_eye_q;
  reg eye_mode_wr_q;
  reg init_done_q;
  reg tone_ok_q;
  reg abort_q;
  reg lost_q;

  // PULSES
  reg short_start_q;
  reg sweep_start_q;
  reg wl_start_q;
  reg eye_start_q;
  reg tv_clear_q;
  reg [PI_NUM-1:0] tv_set_q;
  reg save_q;
  reg ev_boot_done_q;
  reg ev_tone_band_q;
  reg ev_tone_ratio_q;
  reg ev_tone_lost_q;
  reg ev_table_fail_q;

  // CALIBRATION PROGRESS
  reg cal_seen_q;
  reg lb_seen_q;
  reg long_seen_q;
  reg long_ok_q;

  // START MOVES
  reg [PI_NUM-1:0] move_pend_q;
  reg [PI_NUM-1:0] done_pend_q;
  reg [PI_NUM*CODE_W-1:0] target_q;

  // CONDITIONS
  wire all_settled;
  wire hand_ok;
  wire settle_ok;
  wire in_cal;
  wire lost_abort;
  wire lost_rise;
  wire sweep_go;
  wire move_go;
  wire in_phase;
  wire phase_end;  // START or a training state has ended and settled
  wire cal_fin;
  wire lb_fin;
  wire long_fin;
  wire long_pass;
  wire [PI_NUM-1:0] done_pend_d;
  reg [STATUS_STATE_W-1:0] next_train;

  assign all_settled = &st_settled;
  assign hand_ok = all_settled & ~cal_busy & ~abort_q;
  assign settle_ok = all_settled & (tp_idle | (state_q == BOOT_START));
  assign in_cal = (state_q == BOOT_TONE) | (state_q == BOOT_CAL) | (state_q == BOOT_FINE);
  assign in_phase = (state_q == BOOT_START) | (state_q == BOOT_WL) | (state_q == BOOT_RDEYE) |
      (state_q == BOOT_WREYE);
  assign lost_abort = in_cal & tm_lost;
  assign lost_rise = tm_lost & ~lost_q;
  assign sweep_go = (state_q == BOOT_CAL) & (seq_q == SEQ_HAND) & hand_ok & ~tm_lost;
  assign move_go = (state_q == BOOT_START) & (seq_q == SEQ_HAND) & hand_ok;
  assign phase_end = in_phase & (seq_q == SEQ_SETTLE) & settle_ok;
  assign cal_fin = cal_seen_q | cal_done;
  assign lb_fin = lb_seen_q | lb_done;
  assign long_fin = long_seen_q | tm_long_done;
  assign long_pass = tm_long_done ? tm_ratio_ok : long_ok_q;
  assign done_pend_d = done_pend_q & ~mv_done & ~(~move_pend_q & st_settled);

  // Training states that follow the current one
  always @* begin
    case (state_q)
      BOOT_START: begin
        if (ctrl_wl_en) begin
          next_train = BOOT_WL;
        end else if (ctrl_rdeye_en) begin
          next_train = BOOT_RDEYE;
        end else if (ctrl_wreye_en) begin
          next_train = BOOT_WREYE;
        end else begin
          next_train = BOOT_FINISH;
        end
      end
      BOOT_WL: begin
        if (ctrl_rdeye_en) begin
          next_train = BOOT_RDEYE;
        end else if (ctrl_wreye_en) begin
          next_train = BOOT_WREYE;
        end else begin
          next_train = BOOT_FINISH;
        end
      end
      BOOT_RDEYE: begin
        if (ctrl_wreye_en) begin
          next_train = BOOT_WREYE;
        end else begin
          next_train = BOOT_FINISH;
        end
      end
      default: next_train = BOOT_FINISH;
    endcase
  end

  // BOOT SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= BOOT_IDLE;
      seq_q           <= SEQ_HAND;
      owner_q         <= OWN_SUP;
      tp_sel_eye_q    <= 1'b0;
      eye_mode_wr_q   <= 1'b0;
      init_done_q     <= 1'b0;
      tone_ok_q       <= 1'b0;
      abort_q         <= 1'b0;
      short_start_q   <= 1'b0;
      sweep_start_q   <= 1'b0;
      wl_start_q      <= 1'b0;
      eye_start_q     <= 1'b0;
      tv_clear_q      <= 1'b0;
      tv_set_q        <= {PI_NUM{1'b0}};
      save_q          <= 1'b0;
      ev_boot_done_q  <= 1'b0;
      ev_tone_band_q  <= 1'b0;
      ev_tone_ratio_q <= 1'b0;
      ev_table_fail_q <= 1'b0;
    end else begin
      short_start_q   <= 1'b0;
      sweep_start_q   <= 1'b0;
      wl_start_q      <= 1'b0;
      eye_start_q     <= 1'b0;
      tv_clear_q      <= 1'b0;
      tv_set_q        <= {PI_NUM{1'b0}};
      save_q          <= 1'b0;
      ev_boot_done_q  <= 1'b0;
      ev_tone_band_q  <= 1'b0;
      ev_tone_ratio_q <= 1'b0;
      ev_table_fail_q <= 1'b0;

      // Abort is held until the calibration controller has gone idle
      if (lost_abort) begin
        abort_q <= 1'b1;
      end else if (!cal_busy) begin
        abort_q <= 1'b0;
      end

      if (lost_abort) begin
        state_q <= BOOT_START;
        seq_q   <= SEQ_HAND;
      end else if (phase_end) begin
        save_q  <= 1'b1;
        state_q <= next_train;
        seq_q   <= (next_train == BOOT_FINISH) ? SEQ_SETTLE : SEQ_HAND;
      end else begin
        case (state_q)
          BOOT_IDLE, BOOT_DONE: begin
            if (ctrl_boot) begin
              state_q     <= BOOT_TONE;
              seq_q       <= SEQ_HAND;
              init_done_q <= 1'b0;
              tone_ok_q   <= 1'b0;
              tv_clear_q  <= 1'b1;
            end
          end

          BOOT_TONE: begin
            if (seq_q == SEQ_HAND) begin
              if (hand_ok) begin
                owner_q       <= OWN_CAL;
                short_start_q <= 1'b1;
                seq_q         <= SEQ_RUN;
              end
            end else if (tm_short_done) begin
              tone_ok_q       <= tm_band_ok & tm_ratio_ok;
              ev_tone_band_q  <= ~tm_band_ok;
              ev_tone_ratio_q <= ~tm_ratio_ok;
              state_q         <= (tm_band_ok & tm_ratio_ok) ? BOOT_CAL : BOOT_START;
              seq_q           <= SEQ_HAND;
            end
          end

          BOOT_CAL: begin
            if (seq_q == SEQ_HAND) begin
              if (sweep_go) begin
                sweep_start_q <= 1'b1;
                seq_q         <= SEQ_RUN;
              end
            end else if (cal_fin && lb_fin) begin
              state_q <= BOOT_FINE;
            end
          end

          BOOT_FINE: begin
            if (long_fin) begin
              tone_ok_q       <= long_pass;
              ev_tone_ratio_q <= ~long_pass;
              ev_table_fail_q <= ~&lb_pass;
              tv_set_q        <= long_pass ? lb_pass : {PI_NUM{1'b0}};
              state_q         <= BOOT_START;
              seq_q           <= SEQ_HAND;
            end
          end

          BOOT_START: begin
            if (seq_q == SEQ_HAND) begin
              if (move_go) begin
                owner_q <= OWN_SUP;
                seq_q   <= SEQ_RUN;
              end
            end else if (seq_q == SEQ_RUN) begin
              if (done_pend_d == {PI_NUM{1'b0}}) begin
                seq_q <= SEQ_SETTLE;
              end
            end
          end

          BOOT_WL: begin
            if (seq_q == SEQ_HAND) begin
              if (hand_ok) begin
                owner_q      <= OWN_WL;
                tp_sel_eye_q <= 1'b0;
                wl_start_q   <= 1'b1;
                seq_q        <= SEQ_RUN;
              end
            end else if (seq_q == SEQ_RUN) begin
              if (wl_done) begin
                seq_q <= SEQ_SETTLE;
              end
            end
          end

          BOOT_RDEYE, BOOT_WREYE: begin
            if (seq_q == SEQ_HAND) begin
              if (hand_ok) begin
                owner_q       <= OWN_EYE;
                tp_sel_eye_q  <= 1'b1;
                eye_mode_wr_q <= (state_q == BOOT_WREYE);
                eye_start_q   <= 1'b1;
                seq_q         <= SEQ_RUN;
              end
            end else if (seq_q == SEQ_RUN) begin
              if (eye_done) begin
                seq_q <= SEQ_SETTLE;
              end
            end
          end

          BOOT_FINISH: begin
            if (settle_ok) begin
              init_done_q    <= 1'b1;
              ev_boot_done_q <= 1'b1;
              state_q        <= BOOT_DONE;
            end
          end

          default: begin
            state_q <= BOOT_IDLE;
            seq_q   <= SEQ_HAND;
          end
        endcase
      end
    end
  end

  // CALIBRATION PROGRESS
  // The long window closes while the sweep still runs, so its verdict is
  // caught in CAL and used in FINE.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_seen_q  <= 1'b0;
      lb_seen_q   <= 1'b0;
      long_seen_q <= 1'b0;
      long_ok_q   <= 1'b0;
    end else if (sweep_go) begin
      cal_seen_q  <= 1'b0;
      lb_seen_q   <= 1'b0;
      long_seen_q <= 1'b0;
      long_ok_q   <= 1'b0;
    end else begin
      if (cal_done) begin
        cal_seen_q <= 1'b1;
      end
      if (lb_done) begin
        lb_seen_q <= 1'b1;
      end
      if (tm_long_done) begin
        long_seen_q <= 1'b1;
        long_ok_q   <= tm_ratio_ok;
      end
    end
  end

  // START MOVES
  // A move that meets a parity error ends with mv_err, which is not a port
  // here. A taken move therefore also counts as ended once its stepper shows
  // settled again, which it does not in the cycle after the move is taken.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_pend_q <= {PI_NUM{1'b0}};
      done_pend_q <= {PI_NUM{1'b0}};
      target_q    <= {(PI_NUM * CODE_W) {1'b0}};
    end else if (move_go) begin
      move_pend_q <= {PI_NUM{1'b1}};
      done_pend_q <= {PI_NUM{1'b1}};
      target_q    <= cfg_start_code;
    end else begin
      move_pend_q <= move_pend_q & ~sup_mv_ready;
      done_pend_q <= done_pend_d;
    end
  end

  // TONE LOST EVENT
  // The previous level resets high so that a tone still missing after reset
  // raises no event, only a loss seen after the tone was present does.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q         <= 1'b1;
      ev_tone_lost_q <= 1'b0;
    end else begin
      lost_q         <= tm_lost;
      ev_tone_lost_q <= lost_rise | lost_abort;
    end
  end

  // OUTPUTS
  assign sv_state = state_q;
  assign sv_busy = (state_q != BOOT_IDLE) & (state_q != BOOT_DONE);
  assign sv_tone_ok = tone_ok_q;
  assign ev_boot_done = ev_boot_done_q;
  assign ev_tone_band = ev_tone_band_q;
  assign ev_tone_ratio = ev_tone_ratio_q;
  assign ev_tone_lost = ev_tone_lost_q;
  assign ev_table_fail = ev_table_fail_q;
  assign init_done = init_done_q;
  assign own_sel = {PI_NUM{owner_q}};
  assign tp_sel_eye = tp_sel_eye_q;
  assign cal_start_short = short_start_q;
  assign cal_start_sweep = sweep_start_q;
  assign cal_abort = abort_q;
  assign lb_start = sweep_start_q;
  assign tv_clear = tv_clear_q;
  assign tv_set = tv_set_q;
  assign sup_mv_valid = move_pend_q;
  assign sup_mv_kind = {PI_NUM{MV_LIN}};
  assign sup_mv_target = target_q;
  assign save_work = {PI_NUM{save_q}};
  assign save_good = {PI_NUM{save_q}};
  assign wl_start = wl_start_q;
  assign eye_start = eye_start_q;
  assign eye_mode_wr = eye_mode_wr_q;

endmodule
