// Cover points of the register file.

module pmr_apb_regs_cover (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    pready,
    paddr,
    pwdata,
    ev_bus,
    ev_parity,
    tp_res_valid,
    tp_res_bits,
    ev_wdog,
    ev_lane_fallback,
    ev_pi_fallback
);

  `include "pmr_defs.vh"
  `include "pmr_reg_defs.vh"
  `include "pmr_trn_defs.vh"

  localparam LANE_FAIL_W = LANE_NUM * DQ_W;

  input clk;
  input rst_n;
  input psel;
  input penable;
  input pwrite;
  input pready;
  /* verilator lint_off UNUSEDSIGNAL */
  input [APB_ADDR_W-1:0] paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input [31:0] pwdata;
  input [STICKY_W-1:0] ev_bus;  // events in STICKY bit order
  input [PI_NUM-1:0] ev_parity;
  input [LANE_NUM-1:0] tp_res_valid;
  input [LANE_FAIL_W-1:0] tp_res_bits;
  input [WDOG_NUM-1:0] ev_wdog;
  input [LANE_NUM-1:0] ev_lane_fallback;
  input [PI_NUM-1:0] ev_pi_fallback;

  wire [APB_ADDR_W-1:0] addr_word = {paddr[APB_ADDR_W-1:2], 2'b00};
  wire write_done = psel && penable && pready && pwrite;
  wire [LANE_FAIL_W-1:0] lane_fail_set;

  genvar lane;
  generate
    for (lane = 0; lane < LANE_NUM; lane = lane + 1) begin : g_fail_set
      assign lane_fail_set[lane*DQ_W+:DQ_W] = tp_res_valid[lane] ? tp_res_bits[lane*DQ_W+:DQ_W] : 0;
    end
  endgenerate

  // CLEAR AND SET IN ONE CYCLE
  c_w1c_sticky :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_done && addr_word == REG_STICKY && (pwdata[STICKY_W-1:0] & ev_bus) != 0);

  c_w1c_parity_pi :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_done && addr_word == REG_PARITY_PI && (pwdata[PI_NUM-1:0] & ev_parity) != 0);

  c_w1c_lane_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_done && addr_word == REG_LANE_FAIL && (pwdata[LANE_FAIL_W-1:0] & lane_fail_set) != 0);

  c_w1c_wdog_status :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_done && addr_word == REG_WDOG_STATUS && (pwdata[WDOG_NUM-1:0] & ev_wdog) != 0);

  c_w1c_lane_fallback :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_done && addr_word == REG_LANE_FALLBACK && (pwdata[LANE_NUM-1:0] & ev_lane_fallback) != 0);

  c_w1c_pi_fallback :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_done && addr_word == REG_PI_FALLBACK && (pwdata[PI_NUM-1:0] & ev_pi_fallback) != 0);

endmodule

bind pmr_apb_regs pmr_apb_regs_cover u_apb_regs_cover (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pready(pready),
    .paddr(paddr),
    .pwdata(pwdata),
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
    .tp_res_valid(tp_res_valid),
    .tp_res_bits(tp_res_bits),
    .ev_wdog(ev_wdog),
    .ev_lane_fallback(ev_lane_fallback),
    .ev_pi_fallback(ev_pi_fallback)
);
