// Step sequence of tracking and restore windows.

module pmr_track_seq (
    clk,
    rst_n,
    init_done,
    track_on,
    cfg_edge_set,
    cfg_reads,
    maint_req,
    win_open,
    win_live,
    win_restore,
    win_drop,
    win_end,
    seq_close,
    seq_ready,
    seq_exit,
    prep_start,
    rc_track_lanes,
    rc_trk_abort,
    win_slot_req,
    win_slot_go,
    win_slot_done,
    own_sel,
    armed,
    arm,
    disarm,
    plan_start,
    plan_rd_right,
    plan_rd_want,
    plan_wr_right,
    plan_wr_want,
    fetch_start,
    fetch_busy,
    rd_tracked,
    wr_tracked,
    rd_move,
    rd_target,
    wr_move,
    wr_target,
    rd_probe,
    wr_probe,
    rd_points,
    wr_points,
    visit,
    rd_point_code,
    wr_point_code,
    point_clear,
    collect,
    point_pass,
    probe_begin,
    probe_wr,
    point_done,
    probe_end,
    acc_start,
    acc_slot,
    acc_busy,
    batch_start,
    batch_mask,
    batch_kind,
    batch_target,
    moves_abort,
    moves_busy,
    done_mask,
    err_mask,
    all_settled,
    tp_idle,
    tp_cmd_valid,
    tp_cmd_op,
    tp_cmd_pat,
    tp_cmd_ready,
    tp_abort,
    tp_mpr_open,
    tp_wl_open,
    save_work,
    save_good,
    trk_center_valid,
    trk_center_pass,
    prep_fail_lanes,
    move_fail,
    move_fail_lanes
);

  `include "pmr_defs.vh"
  `include "pmr_trn_defs.vh"
  `include "pmr_trk_defs.vh"

  input clk;
  input rst_n;
  input init_done;
  input track_on;
  input [TRK_EDGE_NUM-1:0] cfg_edge_set;
  input [TRK_READS_W-1:0] cfg_reads;
  // WINDOW
  input maint_req;
  input win_open;
  input win_live;
  input win_restore;
  input win_drop;  // pulse
  input win_end;  // pulse
  output seq_close;
  output seq_ready;
  output seq_exit;  // level, an exit of the restore window is offered or waits
  output prep_start;  // pulse
  // ERROR SUPERVISOR
  input [LANE_NUM-1:0] rc_track_lanes;
  input rc_trk_abort;  // pulse
  input win_slot_req;
  output win_slot_go;  // pulse
  input win_slot_done;  // pulse
  input [PI_NUM*OWN_W-1:0] own_sel;
  // LANES
  input [LANE_NUM-1:0] armed;
  output [LANE_NUM-1:0] arm;
  output [LANE_NUM-1:0] disarm;
  output plan_start;
  output plan_rd_right;
  output plan_rd_want;
  output plan_wr_right;
  output plan_wr_want;
  output fetch_start;
  input fetch_busy;
  input [LANE_NUM-1:0] rd_tracked;
  input [LANE_NUM-1:0] wr_tracked;
  input [LANE_NUM-1:0] rd_move;
  input [LANE_NUM*CODE_W-1:0] rd_target;
  input [LANE_NUM-1:0] wr_move;
  input [LANE_NUM*CODE_W-1:0] wr_target;
  input [LANE_NUM-1:0] rd_probe;
  input [LANE_NUM-1:0] wr_probe;
  input [LANE_NUM*POINT_CNT_W-1:0] rd_points;
  input [LANE_NUM*POINT_CNT_W-1:0] wr_points;
  output [POINT_W-1:0] visit;
  input [LANE_NUM*CODE_W-1:0] rd_point_code;
  input [LANE_NUM*CODE_W-1:0] wr_point_code;
  output point_clear;
  output collect;
  input [LANE_NUM-1:0] point_pass;
  output probe_begin;
  output probe_wr;
  output point_done;
  output probe_end;
  output acc_start;
  output [HIST_W-1:0] acc_slot;
  input [LANE_NUM-1:0] acc_busy;
  // MOVES
  output batch_start;
  output [PI_NUM-1:0] batch_mask;
  output [PI_NUM*MV_KIND_W-1:0] batch_kind;
  output [PI_NUM*CODE_W-1:0] batch_target;
  output moves_abort;
  input moves_busy;
  input [PI_NUM-1:0] done_mask;
  input [PI_NUM-1:0] err_mask;
  input all_settled;
  // COMMAND PORT
  input tp_idle;
  output tp_cmd_valid;
  output [TRN_OP_W-1:0] tp_cmd_op;
  output [TRN_PAT_W-1:0] tp_cmd_pat;
  input tp_cmd_ready;
  output tp_abort;
  input tp_mpr_open;
  input tp_wl_open;
  // RESULTS
  output [PI_NUM-1:0] save_work;
  output [PI_NUM-1:0] save_good;
  output trk_center_valid;  // pulse
  output [LANE_NUM-1:0] trk_center_pass;
  input [LANE_NUM-1:0] prep_fail_lanes;  // pulse, lookup parity errors
  output move_fail;  // pulse
  output [LANE_NUM-1:0] move_fail_lanes;

  // STATES
  localparam STATE_W = 5;
  localparam ST_OFF = 5'd0;
  localparam ST_ACC = 5'd1;  // accumulation of the window that ended
  localparam ST_PREP = 5'd2;  // arming
  localparam ST_PLAN = 5'd3;
  localparam ST_FETCH = 5'd4;  // lookups and decisions
  localparam ST_READY = 5'd5;  // wait for the grant
  localparam ST_MOVE = 5'd6;  // step 1
  localparam ST_CENTER = 5'd7;  // step 2
  localparam ST_CDRAIN = 5'd8;
  localparam ST_SAVE = 5'd9;  // step 3
  localparam ST_OUT = 5'd10;  // step 4
  localparam ST_RCMD = 5'd11;  // step 5, read window
  localparam ST_RDRAIN = 5'd12;
  localparam ST_RNEXT = 5'd13;
  localparam ST_RSTEP = 5'd14;
  localparam ST_WCMD = 5'd16;  // step 5, write window
  localparam ST_WDRAIN = 5'd17;
  localparam ST_WNEXT = 5'd18;
  localparam ST_WSTEP = 5'd19;
  localparam ST_WRET = 5'd20;  // step 6
  localparam ST_BCMD = 5'd21;  // step 7
  localparam ST_BDRAIN = 5'd22;
  localparam ST_SLOT = 5'd23;  // error supervisor's slot
  localparam ST_CLOSE = 5'd24;
  localparam ST_DROP = 5'd25;  // wait for the restore window
  localparam ST_REXIT = 5'd26;  // restore, mode exits
  localparam ST_RWORK = 5'd27;  // back to working codes
  localparam ST_ABORT = 5'd28;  // watchdog abort, drain
  localparam ST_SEXIT = 5'd29;  // mode exits after a slot

  // MOVE BATCHES
  localparam BATCH_W = 3;
  localparam BATCH_NONE = 3'd0;
  localparam BATCH_MOVE = 3'd1;
  localparam BATCH_OUT = 3'd2;
  localparam BATCH_RSTEP = 3'd3;
  localparam BATCH_RET = 3'd4;
  localparam BATCH_WSTEP = 3'd5;
  localparam BATCH_ALL = 3'd7;

  localparam ISSUE_W = 5;  // commands of a burst, up to sixteen read-backs
  localparam PAT_SEL_W = 2;

  reg [STATE_W-1:0] state_q;
  reg [STATE_W-1:0] state_d;
  reg [BATCH_W-1:0] batch;
  reg [HIST_W-1:0] number_q;  // tracking window number mod 8
  reg [POINT_W-1:0] visit_q;
  reg [ISSUE_W-1:0] issued_q;
  reg [TRK_READS_W-1:0] reads_q;
  reg completed_q;
  reg want_mpr_q;
  reg want_wl_q;
  reg track_lost_q;  // tracking was disabled since the last stop

  // STEP CONDITIONS
  wire step_end;
  wire write_window;  // n mod 8 is 3 or 7
  wire read_right;
  wire window_state;
  wire closing_state;  // restore, abort and close steps run to their end
  wire any_rd_probe;
  wire any_wr_probe;
  reg [POINT_CNT_W-1:0] rd_count_max;
  reg [POINT_CNT_W-1:0] wr_count_max;
  wire rd_more;
  wire wr_more;
  integer lane_index;

  assign step_end = !moves_busy && all_settled && tp_idle;
  // Rotation: read left in 0, 2 and 5, read right in 1, 4 and 6, write
  // left in 3 and write right in 7.
  assign write_window = number_q[1:0] == 2'b11;
  assign read_right = (number_q == 3'd1) || (number_q == 3'd4) || (number_q == 3'd6);
  assign window_state = (state_q >= ST_MOVE) && (state_q <= ST_SLOT);
  assign closing_state = (state_q == ST_CLOSE) || (state_q >= ST_REXIT);
  assign any_rd_probe = |rd_probe;
  assign any_wr_probe = |wr_probe;

  always @(*) begin
    rd_count_max = {POINT_CNT_W{1'b0}};
    wr_count_max = {POINT_CNT_W{1'b0}};
    for (lane_index = 0; lane_index < LANE_NUM; lane_index = lane_index + 1) begin
      if (rd_probe[lane_index] && rd_points[lane_index*POINT_CNT_W+:POINT_CNT_W] > rd_count_max) begin
        rd_count_max = rd_points[lane_index*POINT_CNT_W+:POINT_CNT_W];
      end
      if (wr_probe[lane_index] && wr_points[lane_index*POINT_CNT_W+:POINT_CNT_W] > wr_count_max) begin
        wr_count_max = wr_points[lane_index*POINT_CNT_W+:POINT_CNT_W];
      end
    end
  end

  assign rd_more = {1'b0, visit_q} + 1'b1 < rd_count_max;
  assign wr_more = {1'b0, visit_q} + 1'b1 < wr_count_max;

  // LANES OWNED
  reg lanes_owned;
  integer pi_owned;

  always @(*) begin
    lanes_owned = 1'b1;
    for (pi_owned = 0; pi_owned < LANE_NUM * PI_PER_LANE; pi_owned = pi_owned + 1) begin
      if (own_sel[pi_owned*OWN_W+:OWN_W] != OWN_TRK) begin
        lanes_owned = 1'b0;
      end
    end
  end

  // COMMANDS
  wire cmd_state;
  wire [ISSUE_W-1:0] reads_issue;
  reg [ISSUE_W-1:0] cmd_total;
  reg [TRN_OP_W-1:0] cmd_op;
  reg [TRN_PAT_W-1:0] cmd_sel;
  wire cmd_exit_left;
  wire exit_state;
  wire cmd_valid;
  wire cmd_fire;
  wire burst_last;
  wire [ISSUE_W-1:0] words_issue;
  wire [ISSUE_W-1:0] words_total;  // read-backs of a write window
  wire [TRN_PAT_W-1:0] center_sel;
  wire [TRN_PAT_W-1:0] word_sel;

  assign exit_state = (state_q == ST_REXIT) || (state_q == ST_SEXIT);
  assign cmd_state = (state_q == ST_CENTER) || (state_q == ST_RCMD) || (state_q == ST_WCMD) ||
      (state_q == ST_BCMD) || exit_state;
  assign reads_issue = {{(ISSUE_W - TRK_READS_W) {1'b0}}, reads_q};
  assign words_issue = (reads_q > 3'd2) ? 5'd2 : reads_issue;
  assign words_total = (words_issue == 5'd2) ? {wr_count_max, 1'b0} : {1'b0, wr_count_max};
  assign center_sel = {{(TRN_PAT_W - PAT_SEL_W) {1'b0}}, number_q[PAT_SEL_W-1:0]};
  // Probe word visit*R' + issued, with R' of 1 or 2
  assign word_sel = (state_q == ST_BCMD) ? issued_q[TRN_PAT_W-1:0] :
      (words_issue == 5'd2) ? {visit_q, issued_q[0]} : {1'b0, visit_q};
  assign cmd_exit_left = want_mpr_q || want_wl_q;

  always @(*) begin
    cmd_total = reads_issue;
    cmd_op = OP_PAT_READ;
    cmd_sel = center_sel;
    case (state_q)
      ST_CENTER: begin
        cmd_total = 5'd2;
        cmd_op = (issued_q == {ISSUE_W{1'b0}}) ? OP_PAT_WRITE : OP_PAT_READ;
      end
      ST_WCMD: begin
        cmd_total = words_issue;
        cmd_op = OP_PRB_WRITE;
        cmd_sel = word_sel;
      end
      ST_BCMD: begin
        cmd_total = words_total;
        cmd_op = OP_PRB_READ;
        cmd_sel = word_sel;
      end
      ST_REXIT, ST_SEXIT: begin
        cmd_op  = want_mpr_q ? OP_MPR_EXIT : OP_WL_EXIT;
        cmd_sel = {TRN_PAT_W{1'b0}};
      end
      default: begin
      end
    endcase
  end

  assign cmd_valid = cmd_state && win_live &&
      (exit_state ? cmd_exit_left : (issued_q < cmd_total));
  assign cmd_fire = cmd_valid && tp_cmd_ready;
  assign burst_last = cmd_fire && (issued_q + 1'b1 == cmd_total);

  // SEQUENCE
  reg arm_pulse;
  reg plan_pulse;
  reg clear_pulse;
  reg begin_pulse;
  reg done_pulse;
  reg end_pulse;
  reg acc_pulse;
  reg center_pulse;
  reg save_pulse;
  reg fail_pulse;
  reg slot_pulse;
  reg abort_pulse;

  always @(*) begin
    state_d = state_q;
    batch = BATCH_NONE;
    arm_pulse = 1'b0;
    plan_pulse = 1'b0;
    clear_pulse = 1'b0;
    begin_pulse = 1'b0;
    done_pulse = 1'b0;
    end_pulse = 1'b0;
    acc_pulse = 1'b0;
    center_pulse = 1'b0;
    save_pulse = 1'b0;
    fail_pulse = 1'b0;
    slot_pulse = 1'b0;
    abort_pulse = 1'b0;
    case (state_q)
      ST_OFF: begin
        if (track_on) begin
          state_d = ST_PREP;
        end
      end
      ST_ACC: begin
        if (!(|acc_busy)) begin
          state_d = ST_PREP;
        end
      end
      ST_PREP: begin
        arm_pulse = 1'b1;
        state_d   = ST_PLAN;
      end
      ST_PLAN: begin
        plan_pulse = 1'b1;
        state_d = ST_FETCH;
      end
      ST_FETCH: begin
        if (!fetch_busy) begin
          state_d = ST_READY;
        end
      end
      ST_READY: begin
        if (win_open && !win_restore) begin
          batch   = BATCH_MOVE;
          state_d = ST_MOVE;
        end else if ((!track_on || track_lost_q) && !maint_req) begin
          state_d = ST_OFF;
        end
      end
      ST_MOVE: begin
        if (step_end) begin
          fail_pulse = 1'b1;
          clear_pulse = 1'b1;
          state_d = ST_CENTER;
        end
      end
      ST_CENTER: begin
        if (burst_last) begin
          state_d = ST_CDRAIN;
        end
      end
      ST_CDRAIN: begin
        if (tp_idle) begin
          center_pulse = 1'b1;
          state_d = ST_SAVE;
        end
      end
      ST_SAVE: begin
        save_pulse = 1'b1;
        batch = BATCH_OUT;
        state_d = ST_OUT;
      end
      ST_OUT: begin
        if (step_end) begin
          if (any_rd_probe) begin
            begin_pulse = 1'b1;
            clear_pulse = 1'b1;
            state_d = ST_RCMD;
          end else if (any_wr_probe) begin
            clear_pulse = 1'b1;
            state_d = ST_WCMD;
          end else begin
            batch   = BATCH_RET;
            state_d = ST_WRET;
          end
        end
      end
      ST_RCMD: begin
        if (burst_last) begin
          state_d = ST_RDRAIN;
        end
      end
      ST_RDRAIN: begin
        if (tp_idle) begin
          done_pulse = 1'b1;
          if (rd_more) begin
            state_d = ST_RNEXT;
          end else begin
            end_pulse = 1'b1;
            batch = BATCH_RET;
            state_d = ST_WRET;
          end
        end
      end
      ST_RNEXT: begin
        batch   = BATCH_RSTEP;
        state_d = ST_RSTEP;
      end
      ST_RSTEP: begin
        if (step_end) begin
          clear_pulse = 1'b1;
          state_d = ST_RCMD;
        end
      end
      ST_WCMD: begin
        if (burst_last) begin
          state_d = ST_WDRAIN;
        end
      end
      ST_WDRAIN: begin
        if (tp_idle) begin
          if (wr_more) begin
            state_d = ST_WNEXT;
          end else begin
            batch   = BATCH_RET;
            state_d = ST_WRET;
          end
        end
      end
      ST_WNEXT: begin
        batch   = BATCH_WSTEP;
        state_d = ST_WSTEP;
      end
      ST_WSTEP: begin
        if (step_end) begin
          clear_pulse = 1'b1;
          state_d = ST_WCMD;
        end
      end
      ST_WRET: begin
        if (step_end) begin
          if (any_wr_probe) begin
            begin_pulse = 1'b1;
            clear_pulse = 1'b1;
            state_d = ST_BCMD;
          end else begin
            slot_pulse = win_slot_req;
            state_d = win_slot_req ? ST_SLOT : ST_CLOSE;
          end
        end
      end
      ST_BCMD: begin
        if (burst_last) begin
          state_d = ST_BDRAIN;
        end
      end
      // The lanes take the points of the read-back by counting their own
      // results, so the reads of all points go out back to back.
      ST_BDRAIN: begin
        if (tp_idle) begin
          end_pulse = 1'b1;
          slot_pulse = win_slot_req;
          state_d = win_slot_req ? ST_SLOT : ST_CLOSE;
        end
      end
      // A slice aborted by a watchdog sends no closing exit, so a mode
      // that it left open is closed here, before the controller gets the
      // channel back.
      ST_SLOT: begin
        if (win_slot_done) begin
          state_d = (tp_mpr_open || tp_wl_open) ? ST_SEXIT : ST_CLOSE;
        end
      end
      ST_SEXIT: begin
        if (!cmd_exit_left && tp_idle) begin
          state_d = ST_CLOSE;
        end
      end
      ST_CLOSE: begin
        if (win_end) begin
          acc_pulse = completed_q;
          state_d   = completed_q ? ST_ACC : ST_PREP;
        end
      end
      ST_DROP: begin
        if (win_open && win_restore && tp_idle && !fetch_busy && !(|acc_busy)) begin
          state_d = ST_REXIT;
        end
      end
      // The return waits until the error supervisor has handed back the
      // lane of a slot that the drop cut, so that it returns with the rest.
      ST_REXIT: begin
        if (!cmd_exit_left && tp_idle && lanes_owned) begin
          batch   = BATCH_ALL;
          state_d = ST_RWORK;
        end
      end
      ST_RWORK: begin
        if (step_end) begin
          state_d = ST_CLOSE;
        end
      end
      ST_ABORT: begin
        if (tp_idle && !moves_busy) begin
          batch   = BATCH_ALL;
          state_d = ST_RWORK;
        end
      end
      default: begin
        state_d = ST_OFF;
      end
    endcase

    // Exits that override the step sequence. A drop stops everything at
    // once and the restore window then takes over. A watchdog abort, and
    // the fall of init_done in a granted window, end the window with the
    // interpolators back on their working codes. An abort gives no slot,
    // and one that comes after the slot was given waits for its end,
    // because the slot owns the port and the lane then. With init_done low
    // a window that is not granted loses its request, so no return could
    // be handed over and the sequence stops instead.
    if (!init_done) begin
      acc_pulse  = 1'b0;
      slot_pulse = 1'b0;
      if (window_state || (win_open && !closing_state)) begin
        state_d = ST_ABORT;
        batch = BATCH_NONE;
        abort_pulse = 1'b1;
      end else if (!closing_state || !win_open) begin
        state_d = ST_OFF;
        batch = BATCH_NONE;
        abort_pulse = state_q != ST_OFF;
      end
    end else if (win_drop) begin
      state_d = ST_DROP;
      batch = BATCH_NONE;
      abort_pulse = 1'b1;
      acc_pulse = 1'b0;
    end else if (rc_trk_abort && window_state && state_q != ST_SLOT) begin
      state_d = ST_ABORT;
      batch = BATCH_NONE;
      abort_pulse = 1'b1;
      slot_pulse = 1'b0;
    end

    // The moves are aborted in the cycle of the drop edge and not with the
    // registered drop pulse. A stepper would launch one more step in the
    // cycle between, which can land in a restore window granted next.
    if (init_done && win_open && !win_live) begin
      abort_pulse = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_OFF;
      number_q <= {HIST_W{1'b0}};
      visit_q <= {POINT_W{1'b0}};
      issued_q <= {ISSUE_W{1'b0}};
      reads_q <= {{(TRK_READS_W - 1) {1'b0}}, 1'b1};
      completed_q <= 1'b0;
      want_mpr_q <= 1'b0;
      want_wl_q <= 1'b0;
      track_lost_q <= 1'b0;
    end else begin
      state_q <= state_d;
      track_lost_q <= (state_q != ST_OFF) && (track_lost_q || !track_on);
      if (state_q == ST_OFF) begin
        number_q <= {HIST_W{1'b0}};
      end else if (acc_pulse) begin
        number_q <= number_q + 1'b1;
      end
      if (plan_pulse) begin
        reads_q <= cfg_reads;
      end
      if (state_d == ST_DROP || state_d == ST_ABORT || state_d == ST_OFF ||
          (state_d == ST_MOVE && state_q != ST_MOVE)) begin
        completed_q <= 1'b0;
      end else if ((state_q == ST_WRET || state_q == ST_BDRAIN) &&
                   (state_d == ST_SLOT || state_d == ST_CLOSE)) begin
        completed_q <= 1'b1;
      end
      if (plan_pulse || (state_q == ST_OUT && state_d == ST_WCMD) ||
          (state_q == ST_WRET && state_d == ST_BCMD)) begin
        visit_q <= {POINT_W{1'b0}};
      end else if (state_d == ST_RNEXT || state_d == ST_WNEXT) begin
        visit_q <= visit_q + 1'b1;
      end
      if (clear_pulse) begin
        issued_q <= {ISSUE_W{1'b0}};
      end else if (cmd_fire && !exit_state) begin
        issued_q <= issued_q + 1'b1;
      end
      if ((state_d == ST_REXIT && state_q != ST_REXIT) ||
          (state_d == ST_SEXIT && state_q != ST_SEXIT)) begin
        want_mpr_q <= tp_mpr_open;
        want_wl_q  <= tp_wl_open;
      end else if (cmd_fire && exit_state) begin
        if (want_mpr_q) begin
          want_mpr_q <= 1'b0;
        end else begin
          want_wl_q <= 1'b0;
        end
      end
    end
  end

  // MOVE BATCHES
  reg [PI_NUM-1:0] mask;
  reg [PI_NUM*MV_KIND_W-1:0] kind;
  reg [PI_NUM*CODE_W-1:0] target;
  integer lane;
  integer pi;

  always @(*) begin
    mask   = {PI_NUM{1'b0}};
    kind   = {PI_NUM{MV_WORK}};
    target = {(PI_NUM * CODE_W) {1'b0}};
    for (lane = 0; lane < LANE_NUM; lane = lane + 1) begin
      case (batch)
        BATCH_MOVE: begin
          mask[PI_PER_LANE*lane+PI_OFS_RDQS] = rd_move[lane];
          mask[PI_PER_LANE*lane+PI_OFS_WDQ] = wr_move[lane];
          kind[(PI_PER_LANE*lane+PI_OFS_RDQS)*MV_KIND_W+:MV_KIND_W] = MV_LIN;
          kind[(PI_PER_LANE*lane+PI_OFS_WDQ)*MV_KIND_W+:MV_KIND_W] = MV_LIN;
          target[(PI_PER_LANE*lane+PI_OFS_RDQS)*CODE_W+:CODE_W] = rd_target[lane*CODE_W+:CODE_W];
          target[(PI_PER_LANE*lane+PI_OFS_WDQ)*CODE_W+:CODE_W] = wr_target[lane*CODE_W+:CODE_W];
        end
        BATCH_OUT, BATCH_RSTEP, BATCH_WSTEP: begin
          mask[PI_PER_LANE*lane+PI_OFS_RDQS] = rd_probe[lane] && (batch != BATCH_WSTEP) &&
              ({1'b0, visit_q} < rd_points[lane*POINT_CNT_W+:POINT_CNT_W]);
          mask[PI_PER_LANE*lane+PI_OFS_WDQ] = wr_probe[lane] && (batch != BATCH_RSTEP) &&
              ({1'b0, visit_q} < wr_points[lane*POINT_CNT_W+:POINT_CNT_W]);
          kind[(PI_PER_LANE*lane+PI_OFS_RDQS)*MV_KIND_W+:MV_KIND_W] = MV_RAW;
          kind[(PI_PER_LANE*lane+PI_OFS_WDQ)*MV_KIND_W+:MV_KIND_W] = MV_RAW;
          target[(PI_PER_LANE*lane+PI_OFS_RDQS)*CODE_W+:CODE_W] = rd_point_code[lane*CODE_W+:CODE_W];
          target[(PI_PER_LANE*lane+PI_OFS_WDQ)*CODE_W+:CODE_W] = wr_point_code[lane*CODE_W+:CODE_W];
        end
        BATCH_RET: begin
          mask[PI_PER_LANE*lane+PI_OFS_RDQS] = rd_tracked[lane];
          mask[PI_PER_LANE*lane+PI_OFS_WDQ]  = wr_tracked[lane];
        end
        default: begin
        end
      endcase
    end
    if (batch == BATCH_ALL) begin
      for (pi = 0; pi < PI_NUM; pi = pi + 1) begin
        mask[pi] = own_sel[pi*OWN_W+:OWN_W] == OWN_TRK;
      end
    end
  end

  // SAVES AND VERDICTS
  reg [PI_NUM-1:0] save_q;
  reg center_valid_q;
  reg [LANE_NUM-1:0] center_pass_q;
  reg fail_q;
  reg [LANE_NUM-1:0] fail_lanes_q;
  reg slot_go_q;
  reg [LANE_NUM-1:0] prep_fail_q;  // failed preparation, not yet reported
  reg [PI_NUM-1:0] save_mask;
  reg [LANE_NUM-1:0] err_lanes;
  wire [LANE_NUM-1:0] step_fail_lanes;
  integer lane_save;

  // A lane whose move failed on its lookup saves neither interpolator, so
  // a move of the other one is undone by its return.
  always @(*) begin
    save_mask = {PI_NUM{1'b0}};
    err_lanes = {LANE_NUM{1'b0}};
    for (lane_save = 0; lane_save < LANE_NUM; lane_save = lane_save + 1) begin
      err_lanes[lane_save] = err_mask[PI_PER_LANE*lane_save+PI_OFS_RDQS] ||
          err_mask[PI_PER_LANE*lane_save+PI_OFS_WDQ];
      save_mask[PI_PER_LANE*lane_save+PI_OFS_RDQS] = center_pass_q[lane_save] &&
          !err_lanes[lane_save] && done_mask[PI_PER_LANE*lane_save+PI_OFS_RDQS];
      save_mask[PI_PER_LANE*lane_save+PI_OFS_WDQ] = center_pass_q[lane_save] &&
          !err_lanes[lane_save] && done_mask[PI_PER_LANE*lane_save+PI_OFS_WDQ];
    end
  end

  assign step_fail_lanes = err_lanes | prep_fail_q;

  // PREPARATION FAILURES
  // The lookups run before the window opens, while the error supervisor
  // still counts the window before. A failure is therefore held and reported
  // with the verdicts of step 1, or in a later window when this one drops
  // first. A tracker abort fails every tracked lane, so it drops what is
  // held.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_fail_q <= {LANE_NUM{1'b0}};
    end else if (state_q == ST_OFF || state_d == ST_ABORT || (fail_pulse && win_live)) begin
      prep_fail_q <= prep_fail_lanes;
    end else begin
      prep_fail_q <= prep_fail_q | prep_fail_lanes;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      save_q <= {PI_NUM{1'b0}};
      center_valid_q <= 1'b0;
      center_pass_q <= {LANE_NUM{1'b0}};
      fail_q <= 1'b0;
      fail_lanes_q <= {LANE_NUM{1'b0}};
      slot_go_q <= 1'b0;
    end else begin
      save_q <= (save_pulse && win_live) ? save_mask : {PI_NUM{1'b0}};
      center_valid_q <= center_pulse && win_live;
      if (center_pulse && win_live) begin
        center_pass_q <= point_pass;
      end
      fail_q <= fail_pulse && win_live && (step_fail_lanes != {LANE_NUM{1'b0}});
      fail_lanes_q <= (fail_pulse && win_live) ? step_fail_lanes : {LANE_NUM{1'b0}};
      slot_go_q <= slot_pulse && win_live;
    end
  end

  // OUTPUTS
  assign seq_close = state_q == ST_CLOSE;
  assign seq_ready = (state_q == ST_READY) && track_on && !track_lost_q;
  assign seq_exit = (state_q == ST_REXIT) && (cmd_exit_left || !tp_idle);
  assign prep_start = init_done && (((state_q == ST_OFF) && track_on) ||
      ((state_q == ST_CLOSE) && win_end));
  assign arm = (arm_pulse && track_on) ? rc_track_lanes & ~armed : {LANE_NUM{1'b0}};
  assign disarm = (state_q == ST_OFF) ? {LANE_NUM{1'b1}} :
      arm_pulse ? (track_on ? armed & ~rc_track_lanes : {LANE_NUM{1'b1}}) : {LANE_NUM{1'b0}};
  assign plan_start = plan_pulse;
  assign plan_rd_right = read_right;
  assign plan_rd_want = !write_window && cfg_edge_set[read_right?EDGE_RD_RIGHT : EDGE_RD_LEFT];
  assign plan_wr_right = number_q[2];
  assign plan_wr_want = write_window && cfg_edge_set[number_q[2]?EDGE_WR_RIGHT : EDGE_WR_LEFT];
  assign fetch_start = plan_pulse;
  assign visit = visit_q;
  assign point_clear = clear_pulse;
  assign collect = (state_q == ST_CENTER) || (state_q == ST_CDRAIN) || (state_q == ST_RCMD) ||
      (state_q == ST_RDRAIN) || (state_q == ST_BCMD) || (state_q == ST_BDRAIN);
  assign probe_begin = begin_pulse;
  assign probe_wr = state_q == ST_WRET;
  assign point_done = done_pulse && win_live;
  assign probe_end = end_pulse;
  assign acc_start = acc_pulse;
  assign acc_slot = number_q;
  assign batch_start = batch != BATCH_NONE;
  assign batch_mask = mask;
  assign batch_kind = kind;
  assign batch_target = target;
  assign moves_abort = abort_pulse;
  assign tp_cmd_valid = cmd_valid;
  assign tp_cmd_op = cmd_op;
  assign tp_cmd_pat = cmd_sel & {TRN_PAT_W{(cmd_op == OP_PAT_WRITE) || (cmd_op == OP_PAT_READ) ||
      (cmd_op == OP_PRB_WRITE) || (cmd_op == OP_PRB_READ)}};
  assign tp_abort = !cmd_state;
  assign save_work = save_q;
  assign save_good = save_q;
  assign trk_center_valid = center_valid_q;
  assign trk_center_pass = center_pass_q;
  assign move_fail = fail_q;
  assign move_fail_lanes = fail_lanes_q;
  assign win_slot_go = slot_go_q;

endmodule
