// Proof harness of the W1C and interrupt rules of the status registers.

module pmr_formal_status (
    clk,
    rst_n,
    wr_en,
    addr_word,
    pwdata,
    tp_res_valid,
    tp_res_bits,
    ev_single,
    ev_parity,
    ev_wdog,
    ev_lane_fallback,
    ev_pi_fallback
);

  `include "pmr_defs.vh"
  `include "pmr_reg_defs.vh"
  `include "pmr_trn_defs.vh"

  localparam DATA_W = 32;
  localparam SINGLE_NUM = 15;  // one-bit events, in port order
  localparam FAIL_W = LANE_NUM * DQ_W;

  input clk;
  input rst_n;
  input wr_en;
  input [APB_ADDR_W-1:0] addr_word;
  input [DATA_W-1:0] pwdata;
  input [LANE_NUM-1:0] tp_res_valid;
  input [FAIL_W-1:0] tp_res_bits;
  input [SINGLE_NUM-1:0] ev_single;
  input [PI_NUM-1:0] ev_parity;
  input [WDOG_NUM-1:0] ev_wdog;
  input [LANE_NUM-1:0] ev_lane_fallback;
  input [PI_NUM-1:0] ev_pi_fallback;

  wire [STICKY_W-1:0] sticky;
  wire [STICKY_W-1:0] irq_en;
  wire [PI_NUM-1:0] parity_pi;
  wire [FAIL_W-1:0] lane_fail;
  wire [WDOG_NUM-1:0] wdog_status;
  wire [LANE_NUM-1:0] lane_fallback;
  wire [PI_NUM-1:0] pi_fallback;
  wire irq;

  pmr_reg_status u_status (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_en           (wr_en),
      .addr_word       (addr_word),
      .pwdata          (pwdata),
      .tp_res_valid    (tp_res_valid),
      .tp_res_bits     (tp_res_bits),
      .ev_boot_done    (ev_single[0]),
      .ev_tone_band    (ev_single[1]),
      .ev_tone_ratio   (ev_single[2]),
      .ev_tone_lost    (ev_single[3]),
      .ev_table_fail   (ev_single[4]),
      .ev_parity       (ev_parity),
      .ev_proto        (ev_single[5]),
      .ev_wl_fail      (ev_single[6]),
      .ev_eye_fail     (ev_single[7]),
      .ev_wdog         (ev_wdog),
      .ev_retry        (ev_single[8]),
      .ev_fallback     (ev_single[9]),
      .ev_lane_fault   (ev_single[10]),
      .ev_win_drop     (ev_single[11]),
      .ev_retrain_ok   (ev_single[12]),
      .ev_recal_refused(ev_single[13]),
      .ev_lane_fallback(ev_lane_fallback),
      .ev_pi_fallback  (ev_pi_fallback),
      .sticky          (sticky),
      .irq_en          (irq_en),
      .parity_pi       (parity_pi),
      .lane_fail       (lane_fail),
      .wdog_status     (wdog_status),
      .lane_fallback   (lane_fallback),
      .pi_fallback     (pi_fallback),
      .irq             (irq)
  );

  // EXPECTED SETS AND CLEARS
  reg [STICKY_W-1:0] sticky_set;
  reg [FAIL_W-1:0] fail_set;
  integer lane;

  always @* begin
    sticky_set = {STICKY_W{1'b0}};
    sticky_set[STK_BOOT_DONE] = ev_single[0];
    sticky_set[STK_TONE_BAND] = ev_single[1];
    sticky_set[STK_TONE_RATIO] = ev_single[2];
    sticky_set[STK_TONE_LOST] = ev_single[3];
    sticky_set[STK_TABLE_FAIL] = ev_single[4];
    sticky_set[STK_PARITY] = |ev_parity;
    sticky_set[STK_PROTO] = ev_single[5];
    sticky_set[STK_WL_FAIL] = ev_single[6];
    sticky_set[STK_EYE_FAIL] = ev_single[7];
    sticky_set[STK_WDOG] = |ev_wdog;
    sticky_set[STK_RETRY] = ev_single[8];
    sticky_set[STK_FALLBACK] = ev_single[9] || |ev_lane_fallback || |ev_pi_fallback;
    sticky_set[STK_LANE_FAULT] = ev_single[10];
    sticky_set[STK_WIN_DROP] = ev_single[11];
    sticky_set[STK_RETRAIN_OK] = ev_single[12];
    sticky_set[STK_RECAL_REFUSED] = ev_single[13];
    for (lane = 0; lane < LANE_NUM; lane = lane + 1) begin
      fail_set[lane*DQ_W+:DQ_W] = tp_res_valid[lane] ? tp_res_bits[lane*DQ_W+:DQ_W] : {DQ_W{1'b0}};
    end
  end

  function [DATA_W-1:0] clear_of;
    input [APB_ADDR_W-1:0] address;
    begin
      clear_of = (wr_en && addr_word == address) ? pwdata : {DATA_W{1'b0}};
    end
  endfunction

  // HISTORY
  reg reset_seen_q;  // assertions start after the first reset
  reg past_valid_q;
  reg [STICKY_W-1:0] sticky_want_q;
  reg [STICKY_W-1:0] irq_en_want_q;
  reg [PI_NUM-1:0] parity_want_q;
  reg [FAIL_W-1:0] fail_want_q;
  reg [WDOG_NUM-1:0] wdog_want_q;
  reg [LANE_NUM-1:0] lane_fallback_want_q;
  reg [PI_NUM-1:0] pi_fallback_want_q;
  reg [63:0] clear_q;

  initial begin
    reset_seen_q = 1'b0;
    past_valid_q = 1'b0;
  end

  always @(posedge clk) begin
    reset_seen_q <= reset_seen_q || !rst_n;
    past_valid_q <= reset_seen_q && rst_n;
    sticky_want_q <= (sticky & ~clear_of(REG_STICKY)) | sticky_set;
    irq_en_want_q <= (wr_en && addr_word == REG_IRQ_EN) ? pwdata[STICKY_W-1:0] : irq_en;
    parity_want_q <= (parity_pi & ~clear_of(REG_PARITY_PI)) | ev_parity;
    fail_want_q <= (lane_fail & ~clear_of(REG_LANE_FAIL)) | fail_set;
    wdog_want_q <= (wdog_status & ~clear_of(REG_WDOG_STATUS)) | ev_wdog;
    lane_fallback_want_q <= (lane_fallback & ~clear_of(REG_LANE_FALLBACK)) | ev_lane_fallback;
    pi_fallback_want_q <= (pi_fallback & ~clear_of(REG_PI_FALLBACK)) | ev_pi_fallback;
  end

  // RULES
  always @(posedge clk) begin
    if (rst_n && past_valid_q) begin
      assert (sticky == sticky_want_q);
      assert (irq_en == irq_en_want_q);
      assert (parity_pi == parity_want_q);
      assert (lane_fail == fail_want_q);
      assert (wdog_status == wdog_want_q);
      assert (lane_fallback == lane_fallback_want_q);
      assert (pi_fallback == pi_fallback_want_q);
    end
    if (rst_n && reset_seen_q) begin
      assert (irq == |(sticky & irq_en));
    end
  end

endmodule
