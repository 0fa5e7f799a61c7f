// Code-density counters, frequency windows and tone activity in the tone domain.

module pmr_cal_counter (
    tone_clk,
    tone_rst_n,
    pd_xor,
    pd_early,
    cc_req,
    cc_cmd,
    cc_log2,
    cc_ack,
    cc_xor_cnt,
    cc_early_cnt,
    cc_gate_short,
    cc_gate_long,
    cc_activity
);

  `include "pmr_defs.vh"
  `include "pmr_cal_defs.vh"

  input tone_clk;
  input tone_rst_n;
  input [PI_NUM-1:0] pd_xor;  // asynchronous
  input [PI_NUM-1:0] pd_early;  // asynchronous
  // HANDSHAKE FROM CONTROLLER
  input cc_req;  // asynchronous level
  input [CC_CMD_W-1:0] cc_cmd;  // bundled with cc_req
  input [LOG2_W-1:0] cc_log2;  // bundled with cc_req
  // HANDSHAKE TO CONTROLLER
  output cc_ack;
  output [PI_NUM*COUNT_W-1:0] cc_xor_cnt;  // bundled with cc_ack, no reset
  output [PI_NUM*COUNT_W-1:0] cc_early_cnt;  // bundled with cc_ack, no reset
  output cc_gate_short;
  output cc_gate_long;
  output cc_activity;

  // STATES
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_COUNT = 3'd1;  // sampling the detectors
  localparam [STATE_W-1:0] ST_COPY = 3'd2;  // last sample is in the counters
  localparam [STATE_W-1:0] ST_SHORT = 3'd3;  // short gate high
  localparam [STATE_W-1:0] ST_TAIL = 3'd4;  // gap between gate fall and ack
  localparam [STATE_W-1:0] ST_ACK = 3'd5;  // ack high until the request falls
  localparam [STATE_W-1:0] ST_GAP = 3'd6;  // long gate low before a start

  // WIDTHS
  localparam RUN_W = SHORT_LOG2;  // sample and short window counter
  localparam LONG_W = SAMPLE_LOG2_WIDE + LONG_EXTRA_LOG2;
  localparam ACT_W = ACT_DIV_LOG2 + 1;
  localparam [RUN_W-1:0] SHORT_LAST = {RUN_W{1'b1}};
  localparam [RUN_W-1:0] TAIL_LAST = 1;  // two cycles from gate fall to ack
  localparam [RUN_W-1:0] GAP_LAST = 3;  // four low cycles before a start

  // DECLARATIONS
  wire req_sync;
  wire [PI_NUM-1:0] xor_sync;
  wire [PI_NUM-1:0] early_sync;
  wire start;
  wire long_start;
  wire long_cut;
  wire [RUN_W-1:0] sample_last;
  wire [LONG_W-1:0] long_last;
  wire [WIN_LOG2_W-1:0] long_log2;
  wire run_end;
  wire long_end;

  reg [STATE_W-1:0] state_q;
  reg [RUN_W-1:0] run_left_q;  // cycles left in the count or window
  reg [LONG_W-1:0] long_left_q;
  reg [ACT_W-1:0] act_div_q;
  reg [PI_NUM*COUNT_W-1:0] xor_cnt_q;
  reg [PI_NUM*COUNT_W-1:0] early_cnt_q;
  reg cc_ack;
  reg [PI_NUM*COUNT_W-1:0] cc_xor_cnt;
  reg [PI_NUM*COUNT_W-1:0] cc_early_cnt;
  reg cc_gate_short;
  reg cc_gate_long;

  // SYNCHRONIZERS
  pmr_sync_bit u_sync_req (
      .clk(tone_clk),
      .rst_n(tone_rst_n),
      .sync_d(cc_req),
      .sync_q(req_sync)
  );

  genvar ch;
  generate
    for (ch = 0; ch < PI_NUM; ch = ch + 1) begin : g_pd_sync
      pmr_sync_bit u_sync_xor (
          .clk(tone_clk),
          .rst_n(tone_rst_n),
          .sync_d(pd_xor[ch]),
          .sync_q(xor_sync[ch])
      );

      pmr_sync_bit u_sync_early (
          .clk(tone_clk),
          .rst_n(tone_rst_n),
          .sync_d(pd_early[ch]),
          .sync_q(early_sync[ch])
      );
    end
  endgenerate

  // COMMAND DECODE
  assign start = (state_q == ST_IDLE) && req_sync;
  assign long_cut = start && (cc_cmd == CC_CMD_LONG) && cc_gate_long;
  assign long_start = (state_q == ST_GAP) && req_sync && run_end;
  assign long_log2 = {1'b0, cc_log2} + LONG_EXTRA_LOG2;
  assign sample_last = ~({RUN_W{1'b1}} << cc_log2);
  assign long_last = ~({LONG_W{1'b1}} << long_log2);
  assign run_end = (run_left_q == {RUN_W{1'b0}});
  assign long_end = (long_left_q == {LONG_W{1'b0}});

  // HANDSHAKE AND SHORT WINDOW
  // The short gate is cleared in every state but ST_SHORT. A request that
  // falls with the command word changing under it (a controller reset) can
  // load another state beside a high gate, and the tone check would then
  // wait on that gate for ever.
  always @(posedge tone_clk or negedge tone_rst_n) begin
    if (!tone_rst_n) begin
      state_q <= ST_IDLE;
      run_left_q <= {RUN_W{1'b0}};
      cc_ack <= 1'b0;
      cc_gate_short <= 1'b0;
    end else begin
      if (state_q != ST_SHORT) begin
        cc_gate_short <= 1'b0;
      end

      case (state_q)
        ST_IDLE: begin
          if (req_sync) begin
            case (cc_cmd)
              CC_CMD_MEASURE: begin
                state_q <= ST_COUNT;
                run_left_q <= sample_last;
              end
              CC_CMD_SHORT: begin
                state_q <= ST_SHORT;
                run_left_q <= SHORT_LAST;
                cc_gate_short <= 1'b1;
              end
              default: begin
                state_q <= ST_GAP;
                run_left_q <= GAP_LAST;
              end
            endcase
          end
        end

        ST_COUNT: begin
          if (!req_sync) begin
            state_q <= ST_IDLE;
          end else if (run_end) begin
            state_q <= ST_COPY;
          end else begin
            run_left_q <= run_left_q - 1'b1;
          end
        end

        ST_COPY: begin
          if (!req_sync) begin
            state_q <= ST_IDLE;
          end else begin
            state_q <= ST_ACK;
            cc_ack  <= 1'b1;
          end
        end

        ST_SHORT: begin
          if (!req_sync) begin
            state_q <= ST_IDLE;
            cc_gate_short <= 1'b0;
          end else if (run_end) begin
            state_q <= ST_TAIL;
            run_left_q <= TAIL_LAST;
            cc_gate_short <= 1'b0;
          end else begin
            run_left_q <= run_left_q - 1'b1;
          end
        end

        ST_TAIL: begin
          if (!req_sync) begin
            state_q <= ST_IDLE;
          end else if (run_end) begin
            state_q <= ST_ACK;
            cc_ack  <= 1'b1;
          end else begin
            run_left_q <= run_left_q - 1'b1;
          end
        end

        ST_GAP: begin
          if (!req_sync) begin
            state_q <= ST_IDLE;
          end else if (run_end) begin
            state_q <= ST_ACK;
            cc_ack  <= 1'b1;
          end else begin
            run_left_q <= run_left_q - 1'b1;
          end
        end

        ST_ACK: begin
          if (!req_sync) begin
            state_q <= ST_IDLE;
            cc_ack  <= 1'b0;
          end
        end

        default: begin
          state_q <= ST_IDLE;
          cc_ack <= 1'b0;
          cc_gate_short <= 1'b0;
        end
      endcase
    end
  end

  // LONG WINDOW
  // Every LONG command holds the gate low for four cycles before its window
  // opens, and first closes the window of an abandoned sweep if it is still
  // open. The controller then sees two windows and never one count over
  // both, also when the earlier window closed just before the command.
  always @(posedge tone_clk or negedge tone_rst_n) begin
    if (!tone_rst_n) begin
      long_left_q  <= {LONG_W{1'b0}};
      cc_gate_long <= 1'b0;
    end else if (long_cut) begin
      cc_gate_long <= 1'b0;
    end else if (long_start) begin
      long_left_q  <= long_last;
      cc_gate_long <= 1'b1;
    end else if (cc_gate_long) begin
      if (long_end) begin
        cc_gate_long <= 1'b0;
      end else begin
        long_left_q <= long_left_q - 1'b1;
      end
    end
  end

  // ACTIVITY DIVIDER
  always @(posedge tone_clk or negedge tone_rst_n) begin
    if (!tone_rst_n) begin
      act_div_q <= {ACT_W{1'b0}};
    end else begin
      act_div_q <= act_div_q + 1'b1;
    end
  end

  assign cc_activity = act_div_q[ACT_DIV_LOG2];

  // CODE-DENSITY COUNTERS
  generate
    for (ch = 0; ch < PI_NUM; ch = ch + 1) begin : g_count
      always @(posedge tone_clk or negedge tone_rst_n) begin
        if (!tone_rst_n) begin
          xor_cnt_q[ch*COUNT_W+:COUNT_W]   <= {COUNT_W{1'b0}};
          early_cnt_q[ch*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else if (start) begin
          xor_cnt_q[ch*COUNT_W+:COUNT_W]   <= {COUNT_W{1'b0}};
          early_cnt_q[ch*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else if (state_q == ST_COUNT) begin
          xor_cnt_q[ch*COUNT_W+:COUNT_W]   <= xor_cnt_q[ch*COUNT_W+:COUNT_W] + xor_sync[ch];
          early_cnt_q[ch*COUNT_W+:COUNT_W] <= early_cnt_q[ch*COUNT_W+:COUNT_W] + early_sync[ch];
        end
      end
    end
  endgenerate

  // RESULT BUNDLE
  // No reset here, so a reset on either side never changes counts that the
  // controller may be sampling.
  always @(posedge tone_clk) begin
    if (state_q == ST_COPY) begin
      cc_xor_cnt   <= xor_cnt_q;
      cc_early_cnt <= early_cnt_q;
    end
  end

endmodule
