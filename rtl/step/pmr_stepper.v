// Code stepper of one interpolator.

module pmr_stepper (
    clk,
    rst_n,
    cfg_settle,
    mv_valid,
    mv_kind,
    mv_target,
    mv_ready,
    mv_done,
    mv_err,
    mv_abort,
    save_work,
    save_good,
    lk_req,
    lk_index,
    lk_ack,
    lk_code,
    lk_residue,
    lk_perr,
    step_req,
    step_dir,
    out_code,
    out_pending,
    st_raw,
    st_index,
    st_residue,
    st_busy,
    st_settled,
    st_work_index,
    st_good_index
);

  `include "pmr_defs.vh"
  `include "pmr_gray.vh"

  input clk;
  input rst_n;
  input [SETTLE_W-1:0] cfg_settle;
  // MOVE PORT
  input mv_valid;
  input [MV_KIND_W-1:0] mv_kind;
  input [CODE_W-1:0] mv_target;
  output mv_ready;
  output mv_done;  // pulse
  output mv_err;  // pulse
  input mv_abort;  // pulse
  input save_work;  // pulse
  input save_good;  // pulse
  // TABLE LOOKUP
  output lk_req;
  output [CODE_W-1:0] lk_index;
  input lk_ack;
  input [CODE_W-1:0] lk_code;
  input [RES_W-1:0] lk_residue;
  input lk_perr;
  // OUTPUT STAGE
  output step_req;  // pulse
  output step_dir;  // no reset, 1 counts up
  input [CODE_W-1:0] out_code;  // gray
  input out_pending;
  // STATUS
  output [CODE_W-1:0] st_raw;
  output [CODE_W-1:0] st_index;
  output [RES_W-1:0] st_residue;
  output st_busy;
  output st_settled;
  output [CODE_W-1:0] st_work_index;
  output [CODE_W-1:0] st_good_index;

  // MOVE STATES
  localparam MOVE_W = 2;
  localparam MOVE_IDLE = 2'd0;
  localparam MOVE_LOOKUP = 2'd1;
  localparam MOVE_WALK = 2'd2;
  localparam MOVE_ABORT = 2'd3;

  // After rst_n a step request cut by the reset can still reach the output
  // stage. Its two synchronizer flops and the code register take three
  // edges, so the stage's code is final only after that long.
  localparam RECOVER_W = 2;
  localparam RECOVER_CYCLES = 2'd3;

  // A step launched in one cycle shows on the stage's code four cycles
  // later and is strobed in the cycle after that. The settle time runs from
  // one strobe to the next, so a launch may come five cycles ahead of the
  // end of the settle time.
  localparam [SETTLE_W:0] LAUNCH_LEAD = 5;
  localparam [SETTLE_W-1:0] SETTLE_AT_STROBE = 4;  // largest settle a launch at the strobe meets
  localparam [SETTLE_W-1:0] SETTLE_EARLY_SYNC = 2;  // largest settle for a launch before landing
  localparam [SETTLE_W-1:0] SETTLE_EARLY_LAND = 3;  // settle for a launch at landing
  localparam [SETTLE_W-1:0] SINCE_MAX = {SETTLE_W{1'b1}};
  localparam [CODE_W-1:0] ONE_STEP = 7'd1;

  localparam HALF_TURN = 7'd64;  // shorter way up when the distance is at most this

  // REGISTERS
  reg [MOVE_W-1:0] move_state_q;
  reg [RECOVER_W-1:0] recover_count_q;
  reg rearm_q;  // settle time not yet restarted after rst_n
  reg step_req_q;
  reg step_dir_q;
  reg req_meta_q;  // request in the stage's first synchronizer flop
  reg req_sync_q;  // request in the stage's second synchronizer flop
  reg req_land_q;  // code shows the request, or the stage dropped it
  reg [CODE_W-1:0] code_last_q;
  reg pending_last_q;
  reg [SETTLE_W-1:0] since_q;  // cycles since the last strobe
  reg [SETTLE_W-1:0] settle_q;
  reg [CODE_W-1:0] target_q;
  reg [CODE_W-1:0] index_q;
  reg [RES_W-1:0] residue_q;
  reg lk_req_q;
  reg [CODE_W-1:0] lk_index_q;
  reg mv_done_q;
  reg mv_err_q;
  reg [CODE_W-1:0] work_raw_q;
  reg [CODE_W-1:0] work_index_q;
  reg [RES_W-1:0] work_residue_q;
  reg [CODE_W-1:0] good_raw_q;
  reg [CODE_W-1:0] good_index_q;
  reg [RES_W-1:0] good_residue_q;

  // CURRENT CODE
  wire [CODE_W-1:0] raw_code;

  assign raw_code = gray_to_binary(out_code);

  // STAGE AS SEEN FROM HERE
  wire recovered;
  wire strobe_seen;
  wire strobe_held;
  wire landed;
  wire in_flight;
  wire rearm_done;

  assign recovered = recover_count_q == {RECOVER_W{1'b0}};
  assign strobe_seen = pending_last_q && !out_pending;
  assign strobe_held = pending_last_q && out_pending;
  assign landed = req_land_q && out_code != code_last_q;
  assign in_flight = step_req_q || req_meta_q || req_sync_q;
  assign rearm_done = rearm_q && recovered && !out_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recover_count_q <= RECOVER_CYCLES;
    end else if (!recovered) begin
      recover_count_q <= recover_count_q - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rearm_q <= 1'b1;
    end else if (rearm_done) begin
      rearm_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_last_q <= {CODE_W{1'b0}};
      pending_last_q <= 1'b0;
    end else begin
      code_last_q <= out_code;
      pending_last_q <= out_pending;
    end
  end

  // SETTLE
  // A move keeps the settle value it was accepted with, because its next
  // step is launched before the strobe of the last one.
  wire [SETTLE_W-1:0] settle_now;
  wire settle_done;

  assign settle_now  = move_state_q == MOVE_IDLE ? cfg_settle : settle_q;
  assign settle_done = since_q >= settle_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= {SETTLE_W{1'b0}};
    end else if (move_state_q == MOVE_IDLE) begin
      settle_q <= cfg_settle;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= {SETTLE_W{1'b0}};
    end else if (strobe_seen || rearm_done) begin
      since_q <= {SETTLE_W{1'b0}};
    end else if (since_q != SINCE_MAX) begin
      since_q <= since_q + 1'b1;
    end
  end

  // STEP ENGINE
  wire settled;
  wire [CODE_W-1:0] distance_up;
  wire walk_up;
  wire [CODE_W-1:0] distance;
  wire at_target;
  wire lead_done;
  wire launch_quiet;
  wire launch_sync;
  wire launch_land;
  wire walking;
  wire launch;

  assign settled = !in_flight && !out_pending && !strobe_seen && !rearm_q && settle_done;
  assign distance_up = target_q - raw_code;
  assign walk_up = distance_up <= HALF_TURN;
  assign distance = walk_up ? distance_up : {CODE_W{1'b0}} - distance_up;
  assign at_target = distance == {CODE_W{1'b0}};
  assign lead_done = strobe_seen ? settle_q <= SETTLE_AT_STROBE
      : {1'b0, since_q} + LAUNCH_LEAD >= {1'b0, settle_q};

  // First step of a walk, or the next one once the last strobe is out.
  assign launch_quiet = !in_flight && !out_pending && lead_done && !at_target;

  // Next step while the last one is in the synchronizer, for settle values
  // of two or less. A pending strobe means the stage drops the last one,
  // and then this one would wait for the window too.
  assign launch_sync = req_sync_q && !out_pending && settle_q <= SETTLE_EARLY_SYNC
      && distance > ONE_STEP;

  // Next step as the last one lands, for a settle of three.
  assign launch_land = landed && settle_q == SETTLE_EARLY_LAND && !at_target;

  assign walking = move_state_q == MOVE_WALK && !mv_abort;
  assign launch = walking && (launch_quiet || launch_sync || launch_land);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_req_q <= 1'b0;
      req_meta_q <= 1'b0;
      req_sync_q <= 1'b0;
      req_land_q <= 1'b0;
    end else begin
      step_req_q <= launch;
      req_meta_q <= step_req_q;
      req_sync_q <= req_meta_q;
      req_land_q <= req_sync_q;
    end
  end

  // The direction has no reset. It must hold through a step that a reset
  // cut while the request was on its way to the stage. A launch behind a
  // step in flight writes the same direction again.
  always @(posedge clk) begin
    if (launch) begin
      step_dir_q <= walk_up;
    end
  end

  // MOVE CONTROL
  wire accept;
  wire busy;
  wire abort;
  wire lookup_done;
  wire lookup_hit;
  wire lookup_fail;
  wire walk_done;
  wire abort_done;

  assign mv_ready = move_state_q == MOVE_IDLE && recovered;
  assign accept = mv_valid && mv_ready;
  assign busy = move_state_q == MOVE_LOOKUP || move_state_q == MOVE_WALK;
  assign abort = busy && mv_abort;
  assign lookup_done = lk_req_q && lk_ack;
  assign lookup_hit = move_state_q == MOVE_LOOKUP && lk_ack && !lk_perr && !mv_abort;
  assign lookup_fail = move_state_q == MOVE_LOOKUP && lk_ack && lk_perr && !mv_abort;
  assign walk_done = move_state_q == MOVE_WALK && at_target && settled;
  assign abort_done = !lk_req_q && !in_flight && (settled || strobe_held);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_state_q <= MOVE_IDLE;
    end else begin
      case (move_state_q)
        MOVE_IDLE: begin
          if (accept) begin
            move_state_q <= mv_kind == MV_LIN ? MOVE_LOOKUP : MOVE_WALK;
          end
        end
        MOVE_LOOKUP: begin
          if (abort) begin
            move_state_q <= MOVE_ABORT;
          end else if (lk_ack) begin
            move_state_q <= lk_perr ? MOVE_IDLE : MOVE_WALK;
          end
        end
        MOVE_WALK: begin
          if (abort) begin
            move_state_q <= MOVE_ABORT;
          end else if (walk_done) begin
            move_state_q <= MOVE_IDLE;
          end
        end
        default: begin
          if (abort_done) begin
            move_state_q <= MOVE_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mv_done_q <= 1'b0;
      mv_err_q  <= 1'b0;
    end else begin
      mv_done_q <= walk_done && !mv_abort;
      mv_err_q  <= lookup_fail;
    end
  end

  // LOOKUP
  // An abort leaves the request up until its acknowledge, as the table
  // port requires.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_req_q   <= 1'b0;
      lk_index_q <= {CODE_W{1'b0}};
    end else if (accept && mv_kind == MV_LIN) begin
      lk_req_q   <= 1'b1;
      lk_index_q <= mv_target;
    end else if (lookup_done) begin
      lk_req_q <= 1'b0;
    end
  end

  // TARGET, INDEX AND RESIDUE
  wire follow_raw;

  assign follow_raw = !recovered || move_state_q == MOVE_ABORT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q  <= {CODE_W{1'b0}};
      index_q   <= {CODE_W{1'b0}};
      residue_q <= {RES_W{1'b0}};
    end else if (follow_raw) begin
      index_q   <= raw_code;
      residue_q <= {RES_W{1'b0}};
    end else if (accept) begin
      case (mv_kind)
        MV_RAW: begin
          target_q  <= mv_target;
          index_q   <= mv_target;
          residue_q <= {RES_W{1'b0}};
        end
        MV_WORK: begin
          target_q  <= work_raw_q;
          index_q   <= work_index_q;
          residue_q <= work_residue_q;
        end
        MV_GOOD: begin
          target_q  <= good_raw_q;
          index_q   <= good_index_q;
          residue_q <= good_residue_q;
        end
        default: begin
        end
      endcase
    end else if (lookup_hit) begin
      target_q  <= lk_code;
      index_q   <= lk_index_q;
      residue_q <= lk_residue;
    end
  end

  // WORKING AND LAST-GOOD CODES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_raw_q <= {CODE_W{1'b0}};
      work_index_q <= {CODE_W{1'b0}};
      work_residue_q <= {RES_W{1'b0}};
    end else if (save_work) begin
      work_raw_q <= raw_code;
      work_index_q <= index_q;
      work_residue_q <= residue_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_raw_q <= {CODE_W{1'b0}};
      good_index_q <= {CODE_W{1'b0}};
      good_residue_q <= {RES_W{1'b0}};
    end else if (save_good && save_work) begin
      good_raw_q <= raw_code;
      good_index_q <= index_q;
      good_residue_q <= residue_q;
    end else if (save_good) begin
      good_raw_q <= work_raw_q;
      good_index_q <= work_index_q;
      good_residue_q <= work_residue_q;
    end
  end

  // OUTPUTS
  assign mv_done = mv_done_q;
  assign mv_err = mv_err_q;
  assign lk_req = lk_req_q;
  assign lk_index = lk_index_q;
  assign step_req = step_req_q;
  assign step_dir = step_dir_q;
  assign st_raw = raw_code;
  assign st_index = index_q;
  assign st_residue = residue_q;
  assign st_busy = move_state_q != MOVE_IDLE;
  assign st_settled = move_state_q == MOVE_IDLE && settled;
  assign st_work_index = work_index_q;
  assign st_good_index = good_index_q;

endmodule
