// Edge history and accumulation of one lane.

module pmr_track_acc (
    clk,
    rst_n,
    cfg_acc,
    arm,
    hist_hold,
    armed,
    rd_tracked,
    wr_tracked,
    rd_right,
    wr_right,
    work_rd,
    work_wr,
    rd_est,
    wr_est,
    rd_est_valid,
    wr_est_valid,
    est,
    acc_start,
    acc_slot,
    acc_busy,
    est_we,
    est_edge,
    est_value,
    slot_rd,
    slot_wr,
    trk_edge
);

  `include "pmr_defs.vh"
  `include "pmr_trk_defs.vh"

  input clk;
  input rst_n;
  input [ACC_W-1:0] cfg_acc;
  // LANE STATE
  input arm;  // pulse, clears the history flags
  input hist_hold;  // pulse, a fresh lane takes its edges
  input armed;
  input rd_tracked;
  input wr_tracked;
  input rd_right;
  input wr_right;
  input [CODE_W-1:0] work_rd;
  input [CODE_W-1:0] work_wr;
  // WINDOW ESTIMATES
  input [PHASE_W-1:0] rd_est;
  input [PHASE_W-1:0] wr_est;
  input rd_est_valid;
  input wr_est_valid;
  input [TRK_EDGE_NUM*PHASE_W-1:0] est;  // edge estimates, by EDGE_*
  // ACCUMULATION
  input acc_start;  // pulse
  input [HIST_W-1:0] acc_slot;  // window number mod 8
  output acc_busy;
  output est_we;  // pulse
  output [EDGE_W-1:0] est_edge;
  output [PHASE_W-1:0] est_value;
  output slot_rd;  // pulse, a valid slot of a read DQS edge
  output slot_wr;  // pulse, a valid slot of a write DQ edge
  output [TRK_EDGE_NUM*EDGE_REG_W-1:0] trk_edge;

  localparam signed [EDGE_REG_W+1:0] FIELD_MAX = 10'sd127;
  localparam signed [EDGE_REG_W+1:0] FIELD_MIN = -10'sd128;

  reg [TRK_EDGE_NUM*HIST_NUM-1:0] hist_valid_q;

  localparam ACC_STATE_W = 4;
  localparam ACC_IDLE = 4'd0;
  localparam ACC_WRITE = 4'd1;  // this window's slot
  localparam ACC_READ = 4'd2;  // one slot per cycle
  localparam ACC_TAIL = 4'd3;  // last read data
  localparam ACC_MUL = 4'd4;  // radix-4 multiply, two reciprocal bits a cycle
  localparam ACC_ADD = 4'd5;
  localparam ACC_FIELD = 4'd6;  // TRK_EDGE field
  localparam ACC_LOAD = 4'd7;  // multiplier operands
  localparam ACC_DRAIN = 4'd8;  // last slot difference
  localparam MUL_STEPS = (RECIP_W + 1) / 2;
  localparam LOW_W = 2 * MUL_STEPS;  // product bits shifted out
  localparam HIGH_W = MEAN_W + 3;  // partial sum, up to four times the sum
  localparam MUL_COUNT_W = 4;
  localparam RAM_ADDR_W = EDGE_W + HIST_W;
  localparam [EDGE_W-1:0] EDGE_LAST = 2'd3;

  reg [ACC_STATE_W-1:0] acc_state_q;
  reg [EDGE_W-1:0] acc_edge_q;
  reg [HIST_W-1:0] acc_slot_q;
  reg [ACC_W-1:0] acc_depth_q;
  reg [ACC_W-1:0] acc_read_q;
  reg [ACC_W-1:0] acc_count_q;
  reg signed [MEAN_W-1:0] acc_sum_q;
  reg read_pend_q;
  reg read_valid_q;
  // The slot difference is registered before the sum, because the estimate
  // select, the subtract and the sum do not fit one cycle at 80 MHz.
  reg [PHASE_W-1:0] diff_q;
  reg diff_valid_q;
  // The sum times the reciprocal is too deep for one cycle at 80 MHz, so
  // the product is built two reciprocal bits a cycle. The partial sum is
  // shifted right each cycle, which keeps its adder narrow.
  reg [HIGH_W-1:0] prod_high_q;
  reg [LOW_W-1:0] prod_low_q;
  reg [HIGH_W-1:0] sum3_q;
  reg [RECIP_W:0] recip_q;
  reg [MUL_COUNT_W-1:0] mul_count_q;
  wire [HIGH_W-1:0] sum_ext;
  wire [HIGH_W-1:0] mul_term;
  wire [HIGH_W-1:0] prod_next;
  reg [TRK_EDGE_NUM*EDGE_REG_W-1:0] field_q;
  wire edge_wr;
  wire edge_tracked;
  wire [PHASE_W-1:0] edge_est;
  wire new_valid;
  wire [PHASE_W-1:0] new_est;
  wire [HIST_W-1:0] read_slot;
  wire [RAM_ADDR_W-1:0] ram_addr;
  wire ram_we;
  wire [PHASE_W-1:0] ram_rdata;
  wire [PHASE_W-1:0] slot_diff;
  wire [RECIP_W-1:0] recip;
  wire read_last;
  // Only the rounded phase bits of the mean and the field are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PHASE_W:0] field_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PHASE_W-1:0] mean_units;
  wire [CODE_W-1:0] edge_work;
  wire [PHASE_W-1:0] field_diff;
  wire signed [EDGE_REG_W+1:0] field_shifted;
  wire [EDGE_REG_W-1:0] field_value;

  assign edge_wr = acc_edge_q[1];
  assign edge_tracked = edge_wr ? wr_tracked : rd_tracked;
  assign edge_est = est[acc_edge_q*PHASE_W+:PHASE_W];
  assign new_valid = edge_wr ? wr_est_valid && (wr_right == acc_edge_q[0]) :
      rd_est_valid && (rd_right == acc_edge_q[0]);
  assign new_est = edge_wr ? wr_est : rd_est;
  assign read_slot = acc_slot_q - acc_read_q[HIST_W-1:0];
  assign ram_addr = (acc_state_q == ACC_WRITE) ? {acc_edge_q, acc_slot_q} : {acc_edge_q, read_slot};
  assign ram_we = (acc_state_q == ACC_WRITE) && edge_tracked;
  assign slot_diff = ram_rdata - edge_est;
  assign read_last = acc_read_q == acc_depth_q - 1'b1;
  assign recip = recip_of(acc_count_q);
  assign sum_ext = {{(HIGH_W - MEAN_W) {acc_sum_q[MEAN_W-1]}}, acc_sum_q};
  assign mul_term = (recip_q[1:0] == 2'd3) ? sum3_q :
      (recip_q[1:0] == 2'd2) ? {sum_ext[HIGH_W-2:0], 1'b0} :
      (recip_q[1:0] == 2'd1) ? sum_ext : {HIGH_W{1'b0}};
  assign prod_next = prod_high_q + mul_term;

  // Product bits 31:16, rounded at bit 15
  assign mean_units = {prod_high_q[PHASE_W-LOW_W+RECIP_SHIFT-1:0], prod_low_q[LOW_W-1:RECIP_SHIFT]} +
      {{(PHASE_W - 1) {1'b0}}, prod_low_q[RECIP_SHIFT-1]};
  assign edge_work = edge_wr ? work_wr : work_rd;
  assign field_diff = edge_est - {edge_work, {STEP_SHIFT{1'b0}}};
  assign field_sum = $signed({field_diff[PHASE_W-1], field_diff}) + 17'sd64;
  assign field_shifted = field_sum[PHASE_W:QUARTER_SHIFT];
  assign field_value = (field_shifted > FIELD_MAX) ? FIELD_MAX[EDGE_REG_W-1:0] :
      (field_shifted < FIELD_MIN) ? FIELD_MIN[EDGE_REG_W-1:0] : field_shifted[EDGE_REG_W-1:0];

  pmr_track_ram #(
      .ADDR_W(RAM_ADDR_W),
      .DATA_W(PHASE_W)
  ) u_history (
      .clk      (clk),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(new_est),
      .ram_rdata(ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_state_q <= ACC_IDLE;
      acc_edge_q <= {EDGE_W{1'b0}};
      acc_slot_q <= {HIST_W{1'b0}};
      acc_depth_q <= ACC_MAX;
      acc_read_q <= {ACC_W{1'b0}};
      acc_count_q <= {ACC_W{1'b0}};
      acc_sum_q <= {MEAN_W{1'b0}};
      read_pend_q <= 1'b0;
      read_valid_q <= 1'b0;
      diff_q <= {PHASE_W{1'b0}};
      diff_valid_q <= 1'b0;
      prod_high_q <= {HIGH_W{1'b0}};
      prod_low_q <= {LOW_W{1'b0}};
      sum3_q <= {HIGH_W{1'b0}};
      recip_q <= {(RECIP_W + 1) {1'b0}};
      mul_count_q <= {MUL_COUNT_W{1'b0}};
      field_q <= {(TRK_EDGE_NUM * EDGE_REG_W) {1'b0}};
    end else begin
      read_pend_q <= acc_state_q == ACC_READ;
      read_valid_q <= hist_valid_q[ram_addr];
      diff_q <= slot_diff;
      diff_valid_q <= read_pend_q && read_valid_q;
      if (diff_valid_q) begin
        acc_sum_q   <= acc_sum_q + {{(MEAN_W - PHASE_W) {diff_q[PHASE_W-1]}}, diff_q};
        acc_count_q <= acc_count_q + 1'b1;
      end
      case (acc_state_q)
        ACC_IDLE: begin
          if (acc_start) begin
            acc_edge_q  <= {EDGE_W{1'b0}};
            acc_slot_q  <= acc_slot;
            acc_depth_q <= cfg_acc;
            acc_state_q <= ACC_WRITE;
          end
        end
        ACC_WRITE: begin
          acc_read_q  <= {ACC_W{1'b0}};
          acc_sum_q   <= {MEAN_W{1'b0}};
          acc_count_q <= {ACC_W{1'b0}};
          acc_state_q <= edge_tracked ? ACC_READ : ACC_FIELD;
        end
        ACC_READ: begin
          acc_read_q <= acc_read_q + 1'b1;
          if (read_last) begin
            acc_state_q <= ACC_TAIL;
          end
        end
        ACC_TAIL: begin
          acc_state_q <= ACC_DRAIN;
        end
        ACC_DRAIN: begin
          acc_state_q <= ACC_LOAD;
        end
        ACC_LOAD: begin
          sum3_q <= sum_ext + {sum_ext[HIGH_W-2:0], 1'b0};
          recip_q <= {1'b0, recip};
          mul_count_q <= MUL_STEPS[MUL_COUNT_W-1:0];
          prod_high_q <= {HIGH_W{1'b0}};
          prod_low_q <= {LOW_W{1'b0}};
          acc_state_q <= ACC_MUL;
        end
        ACC_MUL: begin
          prod_high_q <= {{2{prod_next[HIGH_W-1]}}, prod_next[HIGH_W-1:2]};
          prod_low_q <= {prod_next[1:0], prod_low_q[LOW_W-1:2]};
          recip_q <= {2'b00, recip_q[RECIP_W:2]};
          mul_count_q <= mul_count_q - 1'b1;
          if (mul_count_q == 4'd1) begin
            acc_state_q <= ACC_ADD;
          end
        end
        ACC_ADD: begin
          acc_state_q <= ACC_FIELD;
        end
        ACC_FIELD: begin
          if (armed) begin
            field_q[acc_edge_q*EDGE_REG_W+:EDGE_REG_W] <= field_value;
          end
          acc_edge_q  <= acc_edge_q + 1'b1;
          acc_state_q <= (acc_edge_q == EDGE_LAST) ? ACC_IDLE : ACC_WRITE;
        end
        default: begin
          acc_state_q <= ACC_IDLE;
        end
      endcase
    end
  end

  // HISTORY FLAGS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_q <= {(TRK_EDGE_NUM * HIST_NUM) {1'b0}};
    end else if (arm) begin
      hist_valid_q <= {(TRK_EDGE_NUM * HIST_NUM) {1'b0}};
    end else if (!hist_hold && acc_state_q == ACC_WRITE && edge_tracked) begin
      hist_valid_q[{acc_edge_q, acc_slot_q}] <= new_valid;
    end
  end

  assign acc_busy = acc_state_q != ACC_IDLE;
  assign est_we = acc_state_q == ACC_ADD && acc_count_q != {ACC_W{1'b0}};
  assign est_edge = acc_edge_q;
  assign est_value = edge_est + mean_units;
  assign slot_rd = !arm && !hist_hold && acc_state_q == ACC_WRITE && edge_tracked && new_valid &&
      !edge_wr;
  assign slot_wr = !arm && !hist_hold && acc_state_q == ACC_WRITE && edge_tracked && new_valid &&
      edge_wr;
  assign trk_edge = field_q;

endmodule
