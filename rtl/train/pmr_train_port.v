// Training command issue, read tracking and burst compare.

module pmr_train_port (
    clk,
    rst_n,
    cfg_lat_min,
    cfg_lat_max,
    cfg_wr_lat,
    trn_req,
    trn_cmd,
    trn_gnt,
    dq_smp,
    dqs_smp,
    smp_valid,
    tp_cmd_valid,
    tp_cmd_op,
    tp_cmd_pat,
    tp_cmd_ready,
    tp_abort,
    tp_withdraw,
    tp_close,
    tp_res_valid,
    tp_res_pass,
    tp_res_fbk,
    tp_res_bits,
    tp_res_match,
    tp_res_expired,
    tp_idle,
    tp_mpr_open,
    tp_wl_open,
    tp_proto
);

  `include "pmr_defs.vh"
  `include "pmr_trn_defs.vh"
  `include "pmr_trk_defs.vh"

  input clk;
  input rst_n;
  input [LAT_W-1:0] cfg_lat_min;
  input [LAT_W-1:0] cfg_lat_max;
  input [LAT_W-1:0] cfg_wr_lat;
  // CONTROLLER
  output trn_req;
  output [TRN_CMD_W-1:0] trn_cmd;
  input trn_gnt;
  input [LANE_NUM*BURST_W-1:0] dq_smp;
  input [LANE_NUM*DQS_W-1:0] dqs_smp;
  input [LANE_NUM-1:0] smp_valid;
  // ENGINE
  input tp_cmd_valid;
  input [TRN_OP_W-1:0] tp_cmd_op;
  input [TRN_PAT_W-1:0] tp_cmd_pat;
  output tp_cmd_ready;
  input tp_abort;  // level, stop issuing and drain
  input tp_withdraw;  // drop a command still waiting for its grant
  input tp_close;  // level, send the exits of the modes that may be open
  output [LANE_NUM-1:0] tp_res_valid;  // pulse per lane, in command order
  output [LANE_NUM-1:0] tp_res_pass;
  output [LANE_NUM-1:0] tp_res_fbk;  // leveling feedback
  output [LANE_NUM*DQ_W-1:0] tp_res_bits;  // failing DQ bits
  output [LANE_NUM*MATCH_W-1:0] tp_res_match;  // DQ bits equal to the pattern
  output [LANE_NUM-1:0] tp_res_expired;  // the read retired with no burst
  output tp_idle;
  output tp_mpr_open;  // MPR mode may be open
  output tp_wl_open;  // leveling mode may be open
  output tp_proto;  // pulse

  // QUEUE LAYOUT
  localparam SLOT_W = 2;  // slot number, RD_FLIGHT slots
  localparam FILL_W = 3;  // 0 to RD_FLIGHT
  localparam KIND_W = 2;
  localparam KIND_PULSE = 2'd0;
  localparam KIND_MPR = 2'd1;
  localparam KIND_PAT = 2'd2;
  localparam SEL_W = 2;  // pattern select kept per slot
  localparam BEAT_NUM = 8;
  localparam [LAT_W-1:0] AGE_TOP = {LAT_W{1'b1}};

  // COMMAND REGISTER
  reg cmd_req_q;
  reg [TRN_CMD_W-1:0] cmd_q;
  wire [TRN_OP_W-1:0] cmd_op;
  wire [SEL_W-1:0] cmd_sel;  // selects 0 to 3, upper bits unused
  wire cmd_is_read;
  wire cmd_taken;
  wire cmd_accept;
  wire [KIND_W-1:0] cmd_kind;

  assign cmd_op = cmd_q[TRN_OP_W-1:0];
  assign cmd_sel = cmd_q[TRN_OP_W+:SEL_W];
  assign cmd_is_read = (cmd_op == OP_WL_PULSE) || (cmd_op == OP_MPR_READ) || (cmd_op == OP_PAT_READ) ||
      (cmd_op == OP_PRB_READ);
  assign cmd_taken = cmd_req_q && trn_gnt;
  assign cmd_kind = (cmd_op == OP_MPR_READ) ? KIND_MPR :
      (cmd_op == OP_PAT_READ || cmd_op == OP_PRB_READ) ? KIND_PAT : KIND_PULSE;

  // QUEUE STATE
  reg [RD_FLIGHT-1:0] slot_valid_q;
  reg [RD_FLIGHT*KIND_W-1:0] slot_kind_q;
  reg [RD_FLIGHT*SEL_W-1:0] slot_sel_q;
  reg [RD_FLIGHT*LAT_W-1:0] slot_age_q;
  reg [RD_FLIGHT*LANE_NUM-1:0] slot_done_q;  // bit slot*LANE_NUM+lane
  reg [SLOT_W-1:0] write_slot_q;
  reg [LANE_NUM*SLOT_W-1:0] head_q;  // oldest unresolved slot of each lane
  wire [RD_FLIGHT*LANE_NUM-1:0] slot_done_set;
  wire [RD_FLIGHT*LANE_NUM-1:0] slot_done_next;
  wire [FILL_W-1:0] fill;
  wire push;

  assign fill = {2'b00, slot_valid_q[0]} + {2'b00, slot_valid_q[1]} + {2'b00, slot_valid_q[2]} +
      {2'b00, slot_valid_q[3]} + {2'b00, cmd_req_q && cmd_is_read};
  assign push = cmd_taken && cmd_is_read;
  assign slot_done_next = slot_done_q | slot_done_set;

  // MODES THAT MAY BE OPEN
  // Both modes count as open after a reset, because a run cut by the reset
  // can have left the DRAM in either.
  reg mpr_open_q;
  reg wl_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mpr_open_q <= 1'b1;
      wl_open_q  <= 1'b1;
    end else if (cmd_taken) begin
      if (cmd_op == OP_MPR_ENTER) begin
        mpr_open_q <= 1'b1;
      end else if (cmd_op == OP_MPR_EXIT) begin
        mpr_open_q <= 1'b0;
      end
      if (cmd_op == OP_WL_ENTER) begin
        wl_open_q <= 1'b1;
      end else if (cmd_op == OP_WL_EXIT) begin
        wl_open_q <= 1'b0;
      end
    end
  end

  // CLOSING EXITS
  // An exit is loaded only into an empty register, never in the cycle of a
  // grant, so it sees the flag that grant clears and goes out once. The
  // close ignores tp_abort, which every idle owner holds high.
  wire close_load;
  wire [TRN_OP_W-1:0] close_op;

  assign close_load = tp_close && !cmd_req_q && !tp_withdraw && (mpr_open_q || wl_open_q);
  assign close_op = mpr_open_q ? OP_MPR_EXIT : OP_WL_EXIT;

  // ENGINE HANDSHAKE
  assign cmd_accept = tp_cmd_valid && tp_cmd_ready;
  assign tp_cmd_ready = !tp_abort && !tp_withdraw && (!cmd_req_q || trn_gnt) && (fill < RD_FLIGHT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_req_q <= 1'b0;
      cmd_q <= {TRN_CMD_W{1'b0}};
    end else begin
      if (cmd_accept) begin
        cmd_req_q <= 1'b1;
        cmd_q <= {tp_cmd_pat, tp_cmd_op};
      end else if (close_load) begin
        cmd_req_q <= 1'b1;
        cmd_q <= {{TRN_PAT_W{1'b0}}, close_op};
      end else if (cmd_taken) begin
        cmd_req_q <= 1'b0;
      end else if (tp_withdraw) begin
        cmd_req_q <= 1'b0;
      end
    end
  end

  assign trn_req = cmd_req_q;
  assign trn_cmd = cmd_q;

  // WRITE BURST IN FLIGHT
  reg [LAT_W-1:0] write_left_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_left_q <= {LAT_W{1'b0}};
    end else if (cmd_taken && (cmd_op == OP_PAT_WRITE || cmd_op == OP_PRB_WRITE)) begin
      write_left_q <= cfg_wr_lat;
    end else if (write_left_q != {LAT_W{1'b0}}) begin
      write_left_q <= write_left_q - 1'b1;
    end
  end

  // SAMPLE REGISTERS
  // The burst of cycle t is compared in cycle t+1, when the age of a slot
  // taken in cycle a reads t-a, so the window bounds apply unchanged.
  reg [LANE_NUM-1:0] smp_valid_q;
  reg [LANE_NUM*BURST_W-1:0] dq_q;
  reg [LANE_NUM*DQS_W-1:0] dqs_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smp_valid_q <= {LANE_NUM{1'b0}};
    end else begin
      smp_valid_q <= smp_valid;
    end
  end

  always @(posedge clk) begin
    dq_q  <= dq_smp;
    dqs_q <= dqs_smp;
  end

  // SLOTS
  genvar slot;
  generate
    for (slot = 0; slot < RD_FLIGHT; slot = slot + 1) begin : g_slot
      wire write_here;
      wire [LAT_W-1:0] age;

      assign write_here = push && (write_slot_q == slot);
      assign age = slot_age_q[slot*LAT_W+:LAT_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_valid_q[slot] <= 1'b0;
          slot_kind_q[slot*KIND_W+:KIND_W] <= KIND_PULSE;
          slot_sel_q[slot*SEL_W+:SEL_W] <= {SEL_W{1'b0}};
          slot_age_q[slot*LAT_W+:LAT_W] <= {LAT_W{1'b0}};
          slot_done_q[slot*LANE_NUM+:LANE_NUM] <= {LANE_NUM{1'b0}};
        end else if (write_here) begin
          slot_valid_q[slot] <= 1'b1;
          slot_kind_q[slot*KIND_W+:KIND_W] <= cmd_kind;
          slot_sel_q[slot*SEL_W+:SEL_W] <= cmd_sel;
          slot_age_q[slot*LAT_W+:LAT_W] <= {LAT_W{1'b0}};
          slot_done_q[slot*LANE_NUM+:LANE_NUM] <= {LANE_NUM{1'b0}};
        end else if (slot_valid_q[slot]) begin
          slot_valid_q[slot] <= !(&slot_done_next[slot*LANE_NUM+:LANE_NUM]);
          slot_done_q[slot*LANE_NUM+:LANE_NUM] <= slot_done_next[slot*LANE_NUM+:LANE_NUM];
          if (age != AGE_TOP) begin
            slot_age_q[slot*LAT_W+:LAT_W] <= age + 1'b1;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot_q <= {SLOT_W{1'b0}};
    end else if (push) begin
      write_slot_q <= write_slot_q + 1'b1;
    end
  end

  // LANES
  reg [LANE_NUM-1:0] res_valid_q;
  reg [LANE_NUM-1:0] res_pass_q;
  reg [LANE_NUM-1:0] res_fbk_q;
  reg [LANE_NUM*DQ_W-1:0] res_bits_q;
  reg [LANE_NUM*MATCH_W-1:0] res_match_q;
  reg [LANE_NUM-1:0] res_expired_q;
  wire [LANE_NUM-1:0] lane_drop;
  wire [LANE_NUM-1:0] lane_expire;

  genvar lane;
  generate
    for (lane = 0; lane < LANE_NUM; lane = lane + 1) begin : g_lane
      wire [SLOT_W-1:0] head;
      wire head_open;
      wire [LAT_W-1:0] head_age;
      wire [KIND_W-1:0] head_kind;
      wire [SEL_W-1:0] head_sel;
      wire burst;
      wire in_window;
      wire match;
      wire resolve;
      reg [BURST_W-1:0] expected;
      wire [BURST_W-1:0] mismatch;
      reg [DQ_W-1:0] bad_bits;
      wire dqs_ok;
      wire data_ok;
      wire [MATCH_W-1:0] match_count;
      integer beat;

      // HEAD OF THE LANE
      assign head = head_q[lane*SLOT_W+:SLOT_W];
      assign head_open = slot_valid_q[head] && !slot_done_q[head*LANE_NUM+lane];
      assign head_age = slot_age_q[head*LAT_W+:LAT_W];
      assign head_kind = slot_kind_q[head*KIND_W+:KIND_W];
      assign head_sel = slot_sel_q[head*SEL_W+:SEL_W];

      // WINDOW MATCH
      assign burst = smp_valid_q[lane];
      assign in_window = head_open && (head_age >= cfg_lat_min) && (head_age <= cfg_lat_max);
      assign match = burst && in_window;
      assign lane_drop[lane] = burst && !in_window;
      assign lane_expire[lane] = head_open && !match && (head_age >= cfg_lat_max);
      assign resolve = match || lane_expire[lane];

      for (slot = 0; slot < RD_FLIGHT; slot = slot + 1) begin : g_done
        assign slot_done_set[slot*LANE_NUM+lane] = resolve && (head == slot);
      end

      // COMPARE
      always @(*) begin
        if (head_kind == KIND_MPR) begin
          expected = PAT_MPR;
        end else begin
          case (head_sel)
            2'd0: expected = PAT_0;
            2'd1: expected = PAT_1;
            2'd2: expected = PAT_2;
            default: expected = PAT_3;
          endcase
        end
      end

      assign mismatch = dq_q[lane*BURST_W+:BURST_W] ^ expected;

      always @(*) begin
        bad_bits = {DQ_W{1'b0}};
        for (beat = 0; beat < BEAT_NUM; beat = beat + 1) begin
          bad_bits = bad_bits | mismatch[beat*DQ_W+:DQ_W];
        end
      end

      pmr_match_count u_match_count (
          .bits (~mismatch),
          .count(match_count)
      );

      assign dqs_ok  = (dqs_q[lane*DQS_W+:DQS_W] == DQS_EXPECT);
      assign data_ok = (bad_bits == {DQ_W{1'b0}}) && dqs_ok;

      // RESULT
      // A leveling pulse carries no pattern, so it passes when its burst
      // arrives. An expired read reports every DQ bit as failing and no
      // bit as matching.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_q[lane*SLOT_W+:SLOT_W] <= {SLOT_W{1'b0}};
          res_valid_q[lane] <= 1'b0;
          res_pass_q[lane] <= 1'b0;
          res_fbk_q[lane] <= 1'b0;
          res_bits_q[lane*DQ_W+:DQ_W] <= {DQ_W{1'b0}};
          res_match_q[lane*MATCH_W+:MATCH_W] <= {MATCH_W{1'b0}};
          res_expired_q[lane] <= 1'b0;
        end else begin
          res_valid_q[lane] <= resolve;
          if (resolve) begin
            head_q[lane*SLOT_W+:SLOT_W] <= head + 1'b1;
            res_fbk_q[lane] <= match && dq_q[lane*BURST_W];
            res_expired_q[lane] <= !match;
            if (!match) begin
              res_pass_q[lane] <= 1'b0;
              res_bits_q[lane*DQ_W+:DQ_W] <= {DQ_W{1'b1}};
              res_match_q[lane*MATCH_W+:MATCH_W] <= {MATCH_W{1'b0}};
            end else if (head_kind == KIND_PULSE) begin
              res_pass_q[lane] <= 1'b1;
              res_bits_q[lane*DQ_W+:DQ_W] <= {DQ_W{1'b0}};
              res_match_q[lane*MATCH_W+:MATCH_W] <= {MATCH_W{1'b0}};
            end else begin
              res_pass_q[lane] <= data_ok;
              res_bits_q[lane*DQ_W+:DQ_W] <= bad_bits;
              res_match_q[lane*MATCH_W+:MATCH_W] <= match_count;
            end
          end
        end
      end
    end
  endgenerate

  // PROTOCOL EVENT
  reg proto_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proto_q <= 1'b0;
    end else begin
      proto_q <= |{lane_drop, lane_expire};
    end
  end

  // OUTPUTS
  assign tp_res_valid = res_valid_q;
  assign tp_res_pass = res_pass_q;
  assign tp_res_fbk = res_fbk_q;
  assign tp_res_bits = res_bits_q;
  assign tp_res_match = res_match_q;
  assign tp_res_expired = res_expired_q;
  assign tp_mpr_open = mpr_open_q;
  assign tp_wl_open = wl_open_q;
  assign tp_proto = proto_q;

  // Idle waits one cycle past the last result pulse, so an engine that
  // sees tp_idle has already counted every result of its point.
  assign tp_idle = !cmd_req_q && !(|slot_valid_q) && (write_left_q == {LAT_W{1'b0}}) && !(|res_valid_q);

endmodule
