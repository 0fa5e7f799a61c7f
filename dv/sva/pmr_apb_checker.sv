// Protocol and invariant checks of the APB register file.

module pmr_apb_checker (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq,
    ctrl_boot,
    ctrl_retrain,
    ctrl_retrain_lanes,
    sv_busy,
    boot_bus,
    cfg_bus,
    sticky,
    irq_en,
    parity_pi,
    lane_fail,
    wdog_status,
    lane_fallback,
    pi_fallback,
    ev_bus,
    ev_parity,
    ev_wdog,
    ev_lane_fallback,
    ev_pi_fallback,
    tp_res_valid,
    tp_res_bits,
    dbg_req,
    dbg_pi,
    dbg_index,
    dbg_ack
);

  `include "pmr_defs.vh"
  `include "pmr_cal_defs.vh"
  `include "pmr_reg_defs.vh"
  `include "pmr_trn_defs.vh"

  localparam TRN_FIELD_W = 4;
  localparam SWEEP_COUNT_W = 8;
  localparam TBL_SEL_W = 4;
  localparam CTRL_EN_W = 3;
  localparam LANE_FAIL_W = LANE_NUM * DQ_W;
  localparam BOOT_BUS_W = CTRL_EN_W + LOG2_W + MONO_TOL_W + 2 * FREQ_SHORT_W + 2 * QMAX_W +
      LIMIT_W + PI_NUM * CODE_W + 3 * TRN_FIELD_W + 3 * LAT_W + CODE_W + SWEEP_COUNT_W;
  localparam CFG_BUS_W = SETTLE_W + LOST_W + 2 + 4 * TRK_FIELD_W + TRK_HYST_W +
      TRK_INTERVAL_W + RETRY_MAX_W + 3 * RETRY_FIELD_W + WDOG_NUM * WDOG_W + TBL_SEL_W;

  input clk;
  input rst_n;
  input psel;
  input penable;
  input pwrite;
  /* verilator lint_off UNUSEDSIGNAL */
  input [APB_ADDR_W-1:0] paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input [31:0] pwdata;
  input [31:0] prdata;
  input pready;
  input pslverr;
  input irq;
  input ctrl_boot;
  input ctrl_retrain;
  input [LANE_NUM-1:0] ctrl_retrain_lanes;
  input sv_busy;
  input [BOOT_BUS_W-1:0] boot_bus;  // configuration a boot holds
  input [CFG_BUS_W-1:0] cfg_bus;  // every other configuration output and TBL_SEL
  input [STICKY_W-1:0] sticky;
  input [STICKY_W-1:0] irq_en;
  input [PI_NUM-1:0] parity_pi;
  input [LANE_FAIL_W-1:0] lane_fail;
  input [WDOG_NUM-1:0] wdog_status;
  input [LANE_NUM-1:0] lane_fallback;
  input [PI_NUM-1:0] pi_fallback;
  input [STICKY_W-1:0] ev_bus;  // events in STICKY bit order
  input [PI_NUM-1:0] ev_parity;
  input [WDOG_NUM-1:0] ev_wdog;
  input [LANE_NUM-1:0] ev_lane_fallback;
  input [PI_NUM-1:0] ev_pi_fallback;
  input [LANE_NUM-1:0] tp_res_valid;
  input [LANE_FAIL_W-1:0] tp_res_bits;
  input dbg_req;
  input [PI_W-1:0] dbg_pi;
  input [CODE_W-1:0] dbg_index;
  input dbg_ack;

  wire [APB_ADDR_W-1:0] addr_word = {paddr[APB_ADDR_W-1:2], 2'b00};
  wire setup = psel && !penable;
  wire access = psel && penable;
  wire write_done = access && pready && pwrite;
  wire tbl_read = !pwrite && (addr_word[APB_ADDR_W-1:9] == REG_TBL_ENTRY0[APB_ADDR_W-1:9]);

  // APB RESPONSE
  a_ready_in_access :
  assert property (@(posedge clk) pready |-> access);

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_error_with_ready :
  assert property (@(posedge clk) pslverr |-> pready);

  a_response_known :
  assert property (@(posedge clk) pready |-> !$isunknown({prdata, pslverr}));

  a_error_reads_zero :
  assert property (@(posedge clk) pready && pslverr && !pwrite |-> prdata == 32'd0);

  a_no_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) setup && !tbl_read |=> pready || !access);

  // WRITES ONLY BY COMPLETED ACCESSES
  a_cfg_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(cfg_bus) |-> $past(write_done));

  a_boot_cfg_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      boot_bus
  ) |-> $past(
      write_done
  ) || $fell(
      sv_busy
  ));

  a_boot_cfg_held :
  assert property (@(posedge clk) disable iff (!rst_n) sv_busy |-> $stable(boot_bus));

  a_boot_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_boot |-> $past(
      write_done && addr_word == REG_CTRL && pwdata[CTRL_BOOT]
  ));

  a_boot_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_boot |=> !ctrl_boot);

  a_retrain_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_retrain |-> $past(
      write_done && addr_word == REG_CTRL && pwdata[CTRL_RETRAIN]
  ) && ctrl_retrain_lanes == $past(
      pwdata[CTRL_RETRAIN_LANES_LSB+:LANE_NUM]
  ));

  a_retrain_write_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_done && addr_word == REG_CTRL && pwdata[CTRL_RETRAIN] |=> ctrl_retrain);

  a_retrain_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_retrain |=> !ctrl_retrain);

  a_retrain_lanes_held :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      ctrl_retrain_lanes
  ) |-> ctrl_retrain);

  a_irq_en_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      irq_en
  ) |-> $past(
      write_done && addr_word == REG_IRQ_EN
  ));

  // W1C REGISTERS
  wire [LANE_FAIL_W-1:0] lane_fail_set;

  genvar lane;
  generate
    for (lane = 0; lane < LANE_NUM; lane = lane + 1) begin : g_fail_set
      assign lane_fail_set[lane*DQ_W+:DQ_W] = tp_res_valid[lane] ? tp_res_bits[lane*DQ_W+:DQ_W] : 0;
    end
  endgenerate

  pmr_w1c_checker #(
      .W(STICKY_W)
  ) u_sticky (
      .clk(clk),
      .rst_n(rst_n),
      .clear_write(write_done && addr_word == REG_STICKY),
      .wdata(pwdata[STICKY_W-1:0]),
      .set(ev_bus),
      .value(sticky)
  );

  pmr_w1c_checker #(
      .W(PI_NUM)
  ) u_parity_pi (
      .clk(clk),
      .rst_n(rst_n),
      .clear_write(write_done && addr_word == REG_PARITY_PI),
      .wdata(pwdata[PI_NUM-1:0]),
      .set(ev_parity),
      .value(parity_pi)
  );

  pmr_w1c_checker #(
      .W(LANE_FAIL_W)
  ) u_lane_fail (
      .clk(clk),
      .rst_n(rst_n),
      .clear_write(write_done && addr_word == REG_LANE_FAIL),
      .wdata(pwdata[LANE_FAIL_W-1:0]),
      .set(lane_fail_set),
      .value(lane_fail)
  );

  pmr_w1c_checker #(
      .W(WDOG_NUM)
  ) u_wdog_status (
      .clk(clk),
      .rst_n(rst_n),
      .clear_write(write_done && addr_word == REG_WDOG_STATUS),
      .wdata(pwdata[WDOG_NUM-1:0]),
      .set(ev_wdog),
      .value(wdog_status)
  );

  pmr_w1c_checker #(
      .W(LANE_NUM)
  ) u_lane_fallback (
      .clk(clk),
      .rst_n(rst_n),
      .clear_write(write_done && addr_word == REG_LANE_FALLBACK),
      .wdata(pwdata[LANE_NUM-1:0]),
      .set(ev_lane_fallback),
      .value(lane_fallback)
  );

  pmr_w1c_checker #(
      .W(PI_NUM)
  ) u_pi_fallback (
      .clk(clk),
      .rst_n(rst_n),
      .clear_write(write_done && addr_word == REG_PI_FALLBACK),
      .wdata(pwdata[PI_NUM-1:0]),
      .set(ev_pi_fallback),
      .value(pi_fallback)
  );

  // SUMMARY BITS
  a_parity_summary :
  assert property (@(posedge clk) disable iff (!rst_n) ev_parity != 0 |=> sticky[STK_PARITY]);

  a_wdog_summary :
  assert property (@(posedge clk) disable iff (!rst_n) ev_wdog != 0 |=> sticky[STK_WDOG]);

  a_fallback_summary :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_lane_fallback != 0 || ev_pi_fallback != 0 |=> sticky[STK_FALLBACK]);

  // INTERRUPT
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(sticky & irq_en));

  // TABLE DEBUG READ
  a_dbg_held :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_req && !dbg_ack |=> dbg_req && $stable(
      dbg_pi
  ) && $stable(
      dbg_index
  ));

  a_dbg_one_ack :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_req && dbg_ack |=> !dbg_req);

  a_dbg_pi_range :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_req |-> dbg_pi < PI_NUM);

  a_dbg_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_req |-> psel && tbl_read);

endmodule

bind pmr_apb_regs pmr_apb_checker u_apb_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .ctrl_boot(ctrl_boot),
    .ctrl_retrain(ctrl_retrain),
    .ctrl_retrain_lanes(ctrl_retrain_lanes),
    .sv_busy(sv_busy),
    .boot_bus({
      ctrl_wl_en,
      ctrl_rdeye_en,
      ctrl_wreye_en,
      cfg_log2,
      cfg_mono_tol,
      cfg_band_min,
      cfg_band_max,
      cfg_qmax,
      cfg_qmax_short,
      cfg_limit,
      cfg_start_code,
      cfg_wl_votes,
      cfg_wl_confirm,
      cfg_reads,
      cfg_lat_min,
      cfg_lat_max,
      cfg_wr_lat,
      cfg_sweep_first,
      cfg_sweep_count
    }),
    .cfg_bus({
      cfg_settle,
      cfg_lost_limit,
      cfg_track_en,
      cfg_recover_en,
      cfg_span,
      cfg_trk_reads,
      cfg_edge_set,
      cfg_hyst,
      cfg_acc,
      cfg_interval,
      cfg_retry_max,
      cfg_retry_votes,
      cfg_retry_reads,
      cfg_retry_span,
      cfg_wdog,
      tbl_sel_q
    }),
    .sticky(sticky),
    .irq_en(irq_en),
    .parity_pi(parity_pi),
    .lane_fail(lane_fail),
    .wdog_status(wdog_status),
    .lane_fallback(lane_fallback),
    .pi_fallback(pi_fallback),
    .ev_bus({
      ev_recal_refused,
      ev_retrain_ok,
      ev_win_drop,
      ev_lane_fault,
      ev_fallback | (|ev_lane_fallback) | (|ev_pi_fallback),
      ev_retry,
      |ev_wdog,
      ev_eye_fail,
      ev_wl_fail,
      ev_proto,
      |ev_parity,
      ev_table_fail,
      ev_tone_lost,
      ev_tone_ratio,
      ev_tone_band,
      ev_boot_done
    }),
    .ev_parity(ev_parity),
    .ev_wdog(ev_wdog),
    .ev_lane_fallback(ev_lane_fallback),
    .ev_pi_fallback(ev_pi_fallback),
    .tp_res_valid(tp_res_valid),
    .tp_res_bits(tp_res_bits),
    .dbg_req(dbg_req),
    .dbg_pi(dbg_pi),
    .dbg_index(dbg_index),
    .dbg_ack(dbg_ack)
);
