// Proof harness of the count handshake between the tone and controller domains.

module pmr_formal_cal_cross (
    clk,
    tone_clk,
    cal_start_short,
    cal_start_sweep,
    cal_abort,
    pd_xor,
    pd_early,
    cal_mv_ready,
    settle_end,
    res_ready
);

  `include "pmr_defs.vh"
  `include "pmr_cal_defs.vh"

  // The shortest count the register allows, 16 samples per code.
  localparam [LOG2_W-1:0] PROOF_LOG2 = SAMPLE_LOG2_MIN;
  localparam GEN_W = 3;  // bundle generations, compared modulo 8

  input clk;
  input tone_clk;
  input cal_start_short;
  input cal_start_sweep;
  input cal_abort;
  input [PI_NUM-1:0] pd_xor;
  input [PI_NUM-1:0] pd_early;
  input [PI_NUM-1:0] cal_mv_ready;
  input [PI_NUM-1:0] settle_end;  // a stepper ends its move
  input res_ready;

  // RESETS
  // Each domain is reset once at the start, the tone domain first. A later
  // reset cuts a count on purpose, and is left to the reset tests.
  reg clk_ready_q;
  reg tone_ready_q;
  wire ctrl_rst_n;
  wire count_rst_n;

  initial begin
    clk_ready_q  = 1'b0;
    tone_ready_q = 1'b0;
  end

  always @(posedge tone_clk) begin
    tone_ready_q <= 1'b1;
  end

  always @(posedge clk) begin
    clk_ready_q <= tone_ready_q;
  end

  assign ctrl_rst_n  = clk_ready_q;
  assign count_rst_n = tone_ready_q;

  // CLOCK RATIO
  // The tone runs near 77 MHz and clk near 80 MHz. Each clock is taken to
  // have at most two edges between two edges of the other.
  reg tone_toggle_q;
  reg clk_toggle_q;
  reg tone_seen_q;  // tone_toggle_q at the last clk edge
  reg clk_seen_q;
  reg [1:0] clk_alone_q;  // clk edges since the last tone edge
  reg [1:0] tone_alone_q;

  initial begin
    tone_toggle_q = 1'b0;
    clk_toggle_q = 1'b0;
    tone_seen_q = 1'b0;
    clk_seen_q = 1'b0;
    clk_alone_q = 2'd0;
    tone_alone_q = 2'd0;
  end

  always @(posedge clk) begin
    clk_toggle_q <= !clk_toggle_q;
    tone_seen_q  <= tone_toggle_q;
    if (tone_toggle_q != tone_seen_q) begin
      clk_alone_q <= 2'd1;
    end else begin
      assume (clk_alone_q < 2'd2);
      clk_alone_q <= clk_alone_q + 1'b1;
    end
  end

  always @(posedge tone_clk) begin
    tone_toggle_q <= !tone_toggle_q;
    clk_seen_q <= clk_toggle_q;
    if (clk_toggle_q != clk_seen_q) begin
      tone_alone_q <= 2'd1;
    end else begin
      assume (tone_alone_q < 2'd2);
      tone_alone_q <= tone_alone_q + 1'b1;
    end
  end

  // DESIGN
  wire cc_req;
  wire [CC_CMD_W-1:0] cc_cmd;
  wire [LOG2_W-1:0] cc_log2;
  wire cc_ack;
  wire [PI_NUM*COUNT_W-1:0] cc_xor_cnt;
  wire [PI_NUM*COUNT_W-1:0] cc_early_cnt;
  wire cc_gate_short;
  wire cc_gate_long;
  wire cc_activity;
  wire cal_busy;
  wire cal_done;
  wire [PI_NUM-1:0] cal_mv_valid;
  wire [PI_NUM*MV_KIND_W-1:0] cal_mv_kind;
  wire [PI_NUM*CODE_W-1:0] cal_mv_target;
  wire res_valid;
  wire [PI_W-1:0] res_pi;
  wire [CODE_W-1:0] res_code;
  wire [COUNT_W-1:0] res_xor;
  wire [COUNT_W-1:0] res_early;
  wire res_last;

  // STEPPERS
  // A stepper is not settled from the move it takes until it ends it.
  reg [PI_NUM-1:0] st_settled;

  always @(posedge clk or negedge ctrl_rst_n) begin
    if (!ctrl_rst_n) begin
      st_settled <= {PI_NUM{1'b1}};
    end else begin
      st_settled <= (st_settled | settle_end) & ~(cal_mv_valid & cal_mv_ready);
    end
  end

  pmr_cal_counter u_counter (
      .tone_clk     (tone_clk),
      .tone_rst_n   (count_rst_n),
      .pd_xor       (pd_xor),
      .pd_early     (pd_early),
      .cc_req       (cc_req),
      .cc_cmd       (cc_cmd),
      .cc_log2      (cc_log2),
      .cc_ack       (cc_ack),
      .cc_xor_cnt   (cc_xor_cnt),
      .cc_early_cnt (cc_early_cnt),
      .cc_gate_short(cc_gate_short),
      .cc_gate_long (cc_gate_long),
      .cc_activity  (cc_activity)
  );

  pmr_cal_ctrl u_ctrl (
      .clk            (clk),
      .rst_n          (ctrl_rst_n),
      .cal_start_short(cal_start_short),
      .cal_start_sweep(cal_start_sweep),
      .cal_abort      (cal_abort),
      .cal_busy       (cal_busy),
      .cal_done       (cal_done),
      .cfg_log2       (PROOF_LOG2),
      .cc_req         (cc_req),
      .cc_cmd         (cc_cmd),
      .cc_log2        (cc_log2),
      .cc_ack         (cc_ack),
      .cc_xor_cnt     (cc_xor_cnt),
      .cc_early_cnt   (cc_early_cnt),
      .cal_mv_valid   (cal_mv_valid),
      .cal_mv_kind    (cal_mv_kind),
      .cal_mv_target  (cal_mv_target),
      .cal_mv_ready   (cal_mv_ready),
      .st_settled     (st_settled),
      .res_valid      (res_valid),
      .res_ready      (res_ready),
      .res_pi         (res_pi),
      .res_code       (res_code),
      .res_xor        (res_xor),
      .res_early      (res_early),
      .res_last       (res_last)
  );

  // BUNDLE GENERATIONS
  // The tone side counts every write of the count bundle. The controller
  // notes the generation when it raises a MEASURE request, and must load
  // every count of that request from the very next generation.
  localparam [2:0] COUNTER_COPY = 3'd2;
  localparam [2:0] CTRL_SETTLE = 3'd3;
  localparam [2:0] CTRL_MEASURE = 3'd4;
  localparam [2:0] CTRL_STREAM = 3'd5;

  reg [GEN_W-1:0] gen_q;
  reg [GEN_W-1:0] asked_q;  // generation when the request rose
  reg streaming_q;  // a stream has loaded its first count
  reg ctrl_live_q;

  wire measure_rise = u_ctrl.state_q == CTRL_SETTLE && u_ctrl.cc_req == 1'b0 &&
      !cal_abort && u_ctrl.moves_idle && u_ctrl.settle_wait_q == 0 && u_ctrl.all_settled &&
      u_ctrl.may_raise;
  wire load = u_ctrl.load_result && !cal_abort;

  always @(posedge tone_clk or negedge count_rst_n) begin
    if (!count_rst_n) begin
      gen_q <= {GEN_W{1'b0}};
    end else if (u_counter.state_q == COUNTER_COPY) begin
      gen_q <= gen_q + 1'b1;
    end
  end

  always @(posedge clk or negedge ctrl_rst_n) begin
    if (!ctrl_rst_n) begin
      asked_q <= {GEN_W{1'b0}};
      streaming_q <= 1'b0;
      ctrl_live_q <= 1'b0;
    end else begin
      ctrl_live_q <= 1'b1;
      if (measure_rise) begin
        asked_q <= gen_q;
      end
      if (cal_abort || u_ctrl.state_q != CTRL_STREAM) begin
        streaming_q <= 1'b0;
      end else if (load) begin
        streaming_q <= 1'b1;
      end
    end
  end

  // EXACTLY ONCE
  always @(posedge clk) begin
    if (ctrl_live_q) begin
      // the counts of a stream come from the one bundle written after the
      // request, and that bundle holds still until the last is loaded
      if (load) begin
        assert (gen_q == asked_q + 1'b1);
      end

      if (load) begin
        assert (u_ctrl.load_pi_q < PI_NUM);
      end

      // a stream takes every interpolator once, in order
      if (load && !streaming_q) begin
        assert (u_ctrl.load_pi_q == 0);
      end
    end
  end

endmodule
