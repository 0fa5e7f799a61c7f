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

  // After rst_n a step request cut by the reset can still reach the output
  // stage. Its two synchronizer flops and the code register take three
  // edges, so the stage is left alone for that long.
  localparam RECOVER_W = 2;
  localparam RECOVER_CYCLES = 2'd3;

  localparam HALF_TURN = 7'd64;  // shorter way up when the distance is at most this

  // REGISTERS
  reg [MOVE_W-1:0] move_state_q;
  reg [RECOVER_W-1:0] recover_count_q;
  reg flight_q;  // stage not yet quiet after a step or a reset
  reg launched_q;  // the flight is a step of our own
  reg [CODE_W-1:0] launch_code_q;
  reg [SETTLE_W-1:0] settle_count_q;
  reg step_req_q;
  reg step_dir_q;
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

  // STEP ENGINE
  wire recovered;
  wire landed;
  wire engine_ready;
  wire at_target;
  wire [CODE_W-1:0] distance_up;
  wire walk_up;
  wire launch;

  assign recovered = recover_count_q == {RECOVER_W{1'b0}};
  assign landed = flight_q && recovered && !out_pending
      && (!launched_q || out_code != launch_code_q);
  assign engine_ready = !flight_q && settle_count_q == {SETTLE_W{1'b0}};
  assign at_target = raw_code == target_q;
  assign distance_up = target_q - raw_code;
  assign walk_up = distance_up <= HALF_TURN;
  assign launch = move_state_q == MOVE_WALK && engine_ready && !at_target;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recover_count_q <= RECOVER_CYCLES;
    end else if (!recovered) begin
      recover_count_q <= recover_count_q - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q   <= 1'b1;
      launched_q <= 1'b0;
    end else if (launch) begin
      flight_q   <= 1'b1;
      launched_q <= 1'b1;
    end else if (landed) begin
      flight_q   <= 1'b0;
      launched_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count_q <= {SETTLE_W{1'b0}};
    end else if (landed) begin
      settle_count_q <= cfg_settle;
    end else if (settle_count_q != {SETTLE_W{1'b0}}) begin
      settle_count_q <= settle_count_q - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_req_q <= 1'b0;
    end else begin
      step_req_q <= launch;
    end
  end

  // The direction has no reset. It must hold through a step that a reset
  // cut while the request was on its way to the stage.
  always @(posedge clk) begin
    if (launch) begin
      step_dir_q <= walk_up;
      launch_code_q <= out_code;
    end
  end

  // MOVE CONTROL
  wire accept;
  wire lookup_done;

  assign mv_ready = move_state_q == MOVE_IDLE && recovered;
  assign accept = mv_valid && mv_ready;
  assign lookup_done = move_state_q == MOVE_LOOKUP && lk_ack;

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
          if (lk_ack) begin
            move_state_q <= lk_perr ? MOVE_IDLE : MOVE_WALK;
          end
        end
        MOVE_WALK: begin
          if (engine_ready && at_target) begin
            move_state_q <= MOVE_IDLE;
          end
        end
        default: begin
          move_state_q <= MOVE_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mv_done_q <= 1'b0;
      mv_err_q  <= 1'b0;
    end else begin
      mv_done_q <= move_state_q == MOVE_WALK && engine_ready && at_target;
      mv_err_q  <= lookup_done && lk_perr;
    end
  end

  // LOOKUP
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
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q  <= {CODE_W{1'b0}};
      index_q   <= {CODE_W{1'b0}};
      residue_q <= {RES_W{1'b0}};
    end else if (!recovered) begin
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
    end else if (lookup_done && !lk_perr) begin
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
  assign st_settled = move_state_q == MOVE_IDLE && engine_ready;
  assign st_work_index = work_index_q;
  assign st_good_index = good_index_q;

endmodule
