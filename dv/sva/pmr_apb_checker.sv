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
    cfg_bus,
    sticky,
    irq_en,
    parity_pi,
    ev_bus,
    ev_parity,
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
  localparam CFG_BUS_W = CTRL_EN_W + SETTLE_W + LOG2_W + MONO_TOL_W + 2 * FREQ_SHORT_W +
      2 * QMAX_W + LIMIT_W + LOST_W + PI_NUM * CODE_W + 3 * TRN_FIELD_W + 3 * LAT_W +
      CODE_W + SWEEP_COUNT_W + TBL_SEL_W;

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
  input [CFG_BUS_W-1:0] cfg_bus;  // every configuration output and TBL_SEL
  input [STICKY_W-1:0] sticky;
  input [STICKY_W-1:0] irq_en;
  input [PI_NUM-1:0] parity_pi;
  input [STICKY_W-1:0] ev_bus;  // events in STICKY bit order
  input [PI_NUM-1:0] ev_parity;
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

  a_boot_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_boot |-> $past(
      write_done && addr_word == REG_CTRL && pwdata[CTRL_BOOT]
  ));

  a_boot_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_boot |=> !ctrl_boot);

  a_irq_en_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      irq_en
  ) |-> $past(
      write_done && addr_word == REG_IRQ_EN
  ));

  a_sticky_clear_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      sticky
  ) & ~sticky) != 0 |-> $past(
      write_done && addr_word == REG_STICKY
  ) && (($past(
      sticky
  ) & ~sticky & ~$past(
      pwdata[STICKY_W-1:0]
  )) == 0));

  a_parity_clear_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      parity_pi
  ) & ~parity_pi) != 0 |-> $past(
      write_done && addr_word == REG_PARITY_PI
  ) && (($past(
      parity_pi
  ) & ~parity_pi & ~$past(
      pwdata[PI_NUM-1:0]
  )) == 0));

  // STICKY STATUS AND INTERRUPT
  a_event_sets_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) ev_bus != 0 |=> (sticky & $past(
      ev_bus
  )) == $past(
      ev_bus
  ));

  a_parity_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_parity != 0 |=> sticky[STK_PARITY] && ((parity_pi & $past(
      ev_parity
  )) == $past(
      ev_parity
  )));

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
    .cfg_bus({
      ctrl_wl_en,
      ctrl_rdeye_en,
      ctrl_wreye_en,
      cfg_settle,
      cfg_log2,
      cfg_mono_tol,
      cfg_band_min,
      cfg_band_max,
      cfg_qmax,
      cfg_qmax_short,
      cfg_limit,
      cfg_lost_limit,
      cfg_start_code,
      cfg_wl_votes,
      cfg_wl_confirm,
      cfg_reads,
      cfg_lat_min,
      cfg_lat_max,
      cfg_wr_lat,
      cfg_sweep_first,
      cfg_sweep_count,
      tbl_sel_q
    }),
    .sticky(sticky_q),
    .irq_en(irq_en_q),
    .parity_pi(parity_pi_q),
    .ev_bus({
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
    .dbg_req(dbg_req),
    .dbg_pi(dbg_pi),
    .dbg_index(dbg_index),
    .dbg_ack(dbg_ack)
);
