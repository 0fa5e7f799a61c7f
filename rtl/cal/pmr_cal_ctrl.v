// Calibration sweep and controller side of the tone handshake.

module pmr_cal_ctrl (
    clk,
    rst_n,
    cal_start_short,
    cal_start_sweep,
    cal_abort,
    cal_busy,
    cal_done,
    cfg_log2,
    cc_req,
    cc_cmd,
    cc_log2,
    cc_ack,
    cc_xor_cnt,
    cc_early_cnt,
    cal_mv_valid,
    cal_mv_kind,
    cal_mv_target,
    cal_mv_ready,
    st_settled,
    res_valid,
    res_ready,
    res_pi,
    res_code,
    res_xor,
    res_early,
    res_last
);

  `include "pmr_defs.vh"
  `include "pmr_cal_defs.vh"

  input clk;
  input rst_n;
  // SUPERVISOR
  input cal_start_short;  // pulse, short frequency window
  input cal_start_sweep;  // pulse, long window and code sweep
  input cal_abort;  // level, ends the current operation
  output cal_busy;
  output cal_done;  // pulse
  input [LOG2_W-1:0] cfg_log2;
  // HANDSHAKE
  output cc_req;
  output [CC_CMD_W-1:0] cc_cmd;
  output [LOG2_W-1:0] cc_log2;
  input cc_ack;  // asynchronous
  input [PI_NUM*COUNT_W-1:0] cc_xor_cnt;
  input [PI_NUM*COUNT_W-1:0] cc_early_cnt;
  // STEPPER MOVES
  output [PI_NUM-1:0] cal_mv_valid;
  output [PI_NUM*MV_KIND_W-1:0] cal_mv_kind;
  output [PI_NUM*CODE_W-1:0] cal_mv_target;
  input [PI_NUM-1:0] cal_mv_ready;
  input [PI_NUM-1:0] st_settled;
  // RESULT STREAM
  output res_valid;
  input res_ready;
  output [PI_W-1:0] res_pi;
  output [CODE_W-1:0] res_code;
  output [COUNT_W-1:0] res_xor;
  output [COUNT_W-1:0] res_early;
  output res_last;  // with code 127 of interpolator 12

  // STATES
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_SHORT = 3'd1;  // SHORT request
  localparam [STATE_W-1:0] ST_LONG = 3'd2;  // LONG request beside the moves to code 0
  localparam [STATE_W-1:0] ST_SETTLE = 3'd3;  // moves out, waiting to measure
  localparam [STATE_W-1:0] ST_MEASURE = 3'd4;  // MEASURE request
  localparam [STATE_W-1:0] ST_STREAM = 3'd5;  // results out of the held counts
  localparam [STATE_W-1:0] ST_FINISH = 3'd6;  // last release, then done

  // CONSTANTS
  localparam [PI_W-1:0] PI_LAST = PI_NUM - 1;
  localparam GUARD_W = 5;
  localparam [GUARD_W-1:0] GUARD_END = {GUARD_W{1'b1}};
  localparam SETTLE_WAIT_W = 2;

  // DECLARATIONS
  wire ack_sync;
  wire may_raise;
  wire moves_idle;
  wire all_settled;
  wire load_slot;
  wire load_result;
  wire load_last;
  wire [PI_NUM-1:0] mv_taken;

  reg [STATE_W-1:0] state_q;
  reg cc_req;
  reg [CC_CMD_W-1:0] cc_cmd;
  reg [LOG2_W-1:0] cc_log2;
  reg [GUARD_W-1:0] guard_q;  // cycles since an unacknowledged request fell
  reg [CODE_W-1:0] code_q;
  reg [PI_NUM-1:0] mv_pend_q;
  reg [SETTLE_WAIT_W-1:0] settle_wait_q;
  reg [PI_W-1:0] load_pi_q;
  reg cal_done;
  reg res_valid;
  reg [PI_W-1:0] res_pi;
  reg [CODE_W-1:0] res_code;
  reg [COUNT_W-1:0] res_xor;
  reg [COUNT_W-1:0] res_early;
  reg res_last;
  reg [COUNT_W-1:0] pick_xor;
  reg [COUNT_W-1:0] pick_early;

  integer pi;

  // ACK SYNCHRONIZER
  pmr_sync_bit u_sync_ack (
      .clk(clk),
      .rst_n(rst_n),
      .sync_d(cc_ack),
      .sync_q(ack_sync)
  );

  // HANDSHAKE GUARD
  // A request that falls before its ack can cross with an ack raised just
  // before the tone side saw the fall. The guard keeps the request low long
  // enough for such an ack to rise and fall again, so it is never taken for
  // the ack of the next request.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_q <= {GUARD_W{1'b0}};
    end else if (cc_req) begin
      guard_q <= ack_sync ? GUARD_END : {GUARD_W{1'b0}};
    end else if (guard_q != GUARD_END) begin
      guard_q <= guard_q + 1'b1;
    end
  end

  assign may_raise = !cc_req && !ack_sync && (guard_q == GUARD_END);

  // MOVES
  assign mv_taken = mv_pend_q & cal_mv_ready;
  assign moves_idle = (mv_pend_q == {PI_NUM{1'b0}});
  assign all_settled = &st_settled;
  assign cal_mv_valid = mv_pend_q;
  assign cal_mv_kind = {PI_NUM{MV_RAW}};
  assign cal_mv_target = {PI_NUM{code_q}};

  // A stepper may show its old settled flag in the cycle after it takes a
  // move, so the flags are trusted only once every move has been taken for
  // a few cycles.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_wait_q <= {SETTLE_WAIT_W{1'b0}};
    end else if (!moves_idle) begin
      settle_wait_q <= {SETTLE_WAIT_W{1'b1}};
    end else if (settle_wait_q != {SETTLE_WAIT_W{1'b0}}) begin
      settle_wait_q <= settle_wait_q - 1'b1;
    end
  end

  // RESULT SELECT
  always @(*) begin
    pick_xor   = {COUNT_W{1'b0}};
    pick_early = {COUNT_W{1'b0}};
    for (pi = 0; pi < PI_NUM; pi = pi + 1) begin
      if (load_pi_q == pi[PI_W-1:0]) begin
        pick_xor   = cc_xor_cnt[pi*COUNT_W+:COUNT_W];
        pick_early = cc_early_cnt[pi*COUNT_W+:COUNT_W];
      end
    end
  end

  assign load_slot   = !res_valid || res_ready;
  assign load_result = (state_q == ST_STREAM) && load_slot;
  assign load_last   = load_result && (load_pi_q == PI_LAST);

  // SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      cc_req <= 1'b0;
      cc_cmd <= CC_CMD_MEASURE;
      cc_log2 <= SAMPLE_LOG2_RST;
      code_q <= {CODE_W{1'b0}};
      mv_pend_q <= {PI_NUM{1'b0}};
      load_pi_q <= {PI_W{1'b0}};
      cal_done <= 1'b0;
    end else if (cal_abort) begin
      state_q <= ST_IDLE;
      cc_req <= 1'b0;
      mv_pend_q <= {PI_NUM{1'b0}};
      cal_done <= 1'b0;
    end else begin
      cal_done  <= 1'b0;
      mv_pend_q <= mv_pend_q & ~mv_taken;

      case (state_q)
        ST_IDLE: begin
          if (cal_start_short) begin
            state_q <= ST_SHORT;
            cc_cmd  <= CC_CMD_SHORT;
          end else if (cal_start_sweep) begin
            state_q <= ST_LONG;
            cc_cmd <= CC_CMD_LONG;
            cc_log2 <= cfg_log2;
            code_q <= {CODE_W{1'b0}};
            mv_pend_q <= {PI_NUM{1'b1}};
          end
        end

        ST_SHORT: begin
          if (may_raise) begin
            cc_req <= 1'b1;
          end else if (cc_req && ack_sync) begin
            cc_req  <= 1'b0;
            state_q <= ST_FINISH;
          end
        end

        ST_LONG: begin
          if (may_raise) begin
            cc_req <= 1'b1;
          end else if (cc_req && ack_sync) begin
            cc_req  <= 1'b0;
            cc_cmd  <= CC_CMD_MEASURE;
            state_q <= ST_SETTLE;
          end
        end

        ST_SETTLE: begin
          if (moves_idle && (settle_wait_q == {SETTLE_WAIT_W{1'b0}}) && all_settled && may_raise) begin
            cc_req  <= 1'b1;
            state_q <= ST_MEASURE;
          end
        end

        ST_MEASURE: begin
          if (ack_sync) begin
            state_q   <= ST_STREAM;
            load_pi_q <= {PI_W{1'b0}};
          end
        end

        ST_STREAM: begin
          if (load_result) begin
            load_pi_q <= load_pi_q + 1'b1;
          end

          // Every count has left the bundle once the last one is loaded, so
          // the request falls and the next move starts behind the stream.
          if (load_last) begin
            cc_req <= 1'b0;
            if (code_q == CODE_MAX) begin
              state_q <= ST_FINISH;
            end else begin
              state_q <= ST_SETTLE;
              code_q <= code_q + 1'b1;
              mv_pend_q <= {PI_NUM{1'b1}};
            end
          end
        end

        ST_FINISH: begin
          if (!ack_sync && !res_valid) begin
            state_q  <= ST_IDLE;
            cal_done <= 1'b1;
          end
        end

        default: begin
          state_q <= ST_IDLE;
          cc_req  <= 1'b0;
        end
      endcase
    end
  end

  assign cal_busy = (state_q != ST_IDLE);

  // RESULT STREAM
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
      res_last  <= 1'b0;
    end else if (cal_abort) begin
      res_valid <= 1'b0;
      res_last  <= 1'b0;
    end else if (load_result) begin
      res_valid <= 1'b1;
      res_last  <= (load_pi_q == PI_LAST) && (code_q == CODE_MAX);
    end else if (res_ready) begin
      res_valid <= 1'b0;
      res_last  <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_pi   <= {PI_W{1'b0}};
      res_code <= {CODE_W{1'b0}};
    end else if (load_result) begin
      res_pi   <= load_pi_q;
      res_code <= code_q;
    end
  end

  // Data registers, read from the bundle only while the ack holds it.
  always @(posedge clk) begin
    if (load_result) begin
      res_xor   <= pick_xor;
      res_early <= pick_early;
    end
  end

endmodule
