// Sticky status, write-one-to-clear registers and the interrupt.

module pmr_reg_status (
    clk,
    rst_n,
    wr_en,
    addr_word,
    pwdata,
    tp_res_valid,
    tp_res_bits,
    ev_boot_done,
    ev_tone_band,
    ev_tone_ratio,
    ev_tone_lost,
    ev_table_fail,
    ev_parity,
    ev_proto,
    ev_wl_fail,
    ev_eye_fail,
    ev_wdog,
    ev_retry,
    ev_fallback,
    ev_lane_fault,
    ev_win_drop,
    ev_retrain_ok,
    ev_recal_refused,
    ev_lane_fallback,
    ev_pi_fallback,
    sticky,
    irq_en,
    parity_pi,
    lane_fail,
    wdog_status,
    lane_fallback,
    pi_fallback,
    irq
);

  `include "pmr_defs.vh"
  `include "pmr_reg_defs.vh"
  `include "pmr_trn_defs.vh"

  localparam DATA_W = 32;

  input clk;
  input rst_n;
  // REGISTER ACCESS
  input wr_en;  // completed write
  input [APB_ADDR_W-1:0] addr_word;
  input [DATA_W-1:0] pwdata;
  // EVENTS
  input [LANE_NUM-1:0] tp_res_valid;
  input [LANE_NUM*DQ_W-1:0] tp_res_bits;
  input ev_boot_done;
  input ev_tone_band;
  input ev_tone_ratio;
  input ev_tone_lost;
  input ev_table_fail;
  input [PI_NUM-1:0] ev_parity;  // pulse per interpolator
  input ev_proto;
  input ev_wl_fail;
  input ev_eye_fail;
  input [WDOG_NUM-1:0] ev_wdog;  // pulse per watchdog
  input ev_retry;
  input ev_fallback;
  input ev_lane_fault;
  input ev_win_drop;
  input ev_retrain_ok;
  input ev_recal_refused;
  input [LANE_NUM-1:0] ev_lane_fallback;
  input [PI_NUM-1:0] ev_pi_fallback;
  // REGISTERS
  output [STICKY_W-1:0] sticky;
  output [STICKY_W-1:0] irq_en;
  output [PI_NUM-1:0] parity_pi;
  output [LANE_NUM*DQ_W-1:0] lane_fail;
  output [WDOG_NUM-1:0] wdog_status;
  output [LANE_NUM-1:0] lane_fallback;
  output [PI_NUM-1:0] pi_fallback;
  output irq;

  reg  [     STICKY_W-1:0] sticky_q;
  reg  [     STICKY_W-1:0] irq_en_q;
  reg                      irq_q;
  reg  [       PI_NUM-1:0] parity_pi_q;
  reg  [LANE_NUM*DQ_W-1:0] lane_fail_q;
  reg  [     WDOG_NUM-1:0] wdog_status_q;
  reg  [     LANE_NUM-1:0] lane_fallback_q;
  reg  [       PI_NUM-1:0] pi_fallback_q;

  // WRITE STROBES
  wire                     wr_sticky;
  wire                     wr_irq_en;
  wire                     wr_parity_pi;
  wire                     wr_lane_fail;
  wire                     wr_wdog_status;
  wire                     wr_lane_fallback;
  wire                     wr_pi_fallback;

  assign wr_sticky = wr_en & (addr_word == REG_STICKY);
  assign wr_irq_en = wr_en & (addr_word == REG_IRQ_EN);
  assign wr_parity_pi = wr_en & (addr_word == REG_PARITY_PI);
  assign wr_lane_fail = wr_en & (addr_word == REG_LANE_FAIL);
  assign wr_wdog_status = wr_en & (addr_word == REG_WDOG_STATUS);
  assign wr_lane_fallback = wr_en & (addr_word == REG_LANE_FALLBACK);
  assign wr_pi_fallback = wr_en & (addr_word == REG_PI_FALLBACK);

  // STICKY AND INTERRUPT
  // The next values feed the interrupt flop, so irq matches STICKY & IRQ_EN
  // in every cycle instead of trailing it by one.
  wire [STICKY_W-1:0] sticky_set;
  wire [STICKY_W-1:0] sticky_clear;
  wire [STICKY_W-1:0] sticky_d;
  wire [STICKY_W-1:0] irq_en_d;

  assign sticky_set[STK_BOOT_DONE] = ev_boot_done;
  assign sticky_set[STK_TONE_BAND] = ev_tone_band;
  assign sticky_set[STK_TONE_RATIO] = ev_tone_ratio;
  assign sticky_set[STK_TONE_LOST] = ev_tone_lost;
  assign sticky_set[STK_TABLE_FAIL] = ev_table_fail;
  assign sticky_set[STK_PARITY] = |ev_parity;
  assign sticky_set[STK_PROTO] = ev_proto;
  assign sticky_set[STK_WL_FAIL] = ev_wl_fail;
  assign sticky_set[STK_EYE_FAIL] = ev_eye_fail;
  assign sticky_set[STK_WDOG] = |ev_wdog;
  assign sticky_set[STK_RETRY] = ev_retry;
  assign sticky_set[STK_FALLBACK] = ev_fallback | (|ev_lane_fallback) | (|ev_pi_fallback);
  assign sticky_set[STK_LANE_FAULT] = ev_lane_fault;
  assign sticky_set[STK_WIN_DROP] = ev_win_drop;
  assign sticky_set[STK_RETRAIN_OK] = ev_retrain_ok;
  assign sticky_set[STK_RECAL_REFUSED] = ev_recal_refused;
  assign sticky_clear = wr_sticky ? pwdata[STICKY_W-1:0] : {STICKY_W{1'b0}};
  assign sticky_d = (sticky_q & ~sticky_clear) | sticky_set;
  assign irq_en_d = wr_irq_en ? pwdata[STICKY_W-1:0] : irq_en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky_q <= {STICKY_W{1'b0}};
      irq_en_q <= {STICKY_W{1'b0}};
      irq_q    <= 1'b0;
    end else begin
      sticky_q <= sticky_d;
      irq_en_q <= irq_en_d;
      irq_q    <= |(sticky_d & irq_en_d);
    end
  end

  // LANE_FAIL
  wire [LANE_NUM*DQ_W-1:0] lane_fail_set;

  genvar lane;
  generate
    for (lane = 0; lane < LANE_NUM; lane = lane + 1) begin : g_fail
      assign lane_fail_set[lane*DQ_W+:DQ_W] =
          tp_res_bits[lane*DQ_W+:DQ_W] & {DQ_W{tp_res_valid[lane]}};
    end
  endgenerate

  // DETAIL REGISTERS
  wire [PI_NUM-1:0] parity_pi_clear;
  wire [LANE_NUM*DQ_W-1:0] lane_fail_clear;
  wire [WDOG_NUM-1:0] wdog_status_clear;
  wire [LANE_NUM-1:0] lane_fallback_clear;
  wire [PI_NUM-1:0] pi_fallback_clear;

  assign parity_pi_clear = wr_parity_pi ? pwdata[PI_NUM-1:0] : {PI_NUM{1'b0}};
  assign lane_fail_clear = wr_lane_fail ? pwdata[LANE_NUM*DQ_W-1:0] : {(LANE_NUM * DQ_W) {1'b0}};
  assign wdog_status_clear = wr_wdog_status ? pwdata[WDOG_NUM-1:0] : {WDOG_NUM{1'b0}};
  assign lane_fallback_clear = wr_lane_fallback ? pwdata[LANE_NUM-1:0] : {LANE_NUM{1'b0}};
  assign pi_fallback_clear = wr_pi_fallback ? pwdata[PI_NUM-1:0] : {PI_NUM{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_pi_q     <= {PI_NUM{1'b0}};
      lane_fail_q     <= {(LANE_NUM * DQ_W) {1'b0}};
      wdog_status_q   <= {WDOG_NUM{1'b0}};
      lane_fallback_q <= {LANE_NUM{1'b0}};
      pi_fallback_q   <= {PI_NUM{1'b0}};
    end else begin
      parity_pi_q     <= (parity_pi_q & ~parity_pi_clear) | ev_parity;
      lane_fail_q     <= (lane_fail_q & ~lane_fail_clear) | lane_fail_set;
      wdog_status_q   <= (wdog_status_q & ~wdog_status_clear) | ev_wdog;
      lane_fallback_q <= (lane_fallback_q & ~lane_fallback_clear) | ev_lane_fallback;
      pi_fallback_q   <= (pi_fallback_q & ~pi_fallback_clear) | ev_pi_fallback;
    end
  end

  assign sticky = sticky_q;
  assign irq_en = irq_en_q;
  assign parity_pi = parity_pi_q;
  assign lane_fail = lane_fail_q;
  assign wdog_status = wdog_status_q;
  assign lane_fallback = lane_fallback_q;
  assign pi_fallback = pi_fallback_q;
  assign irq = irq_q;

endmodule
