// APB register file, sticky status and interrupt.

module pmr_apb_regs (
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
    sv_state,
    sv_busy,
    sv_tone_ok,
    init_done,
    tm_lost,
    tm_short_count,
    tm_long_count,
    tv_valid,
    lb_fail_mono,
    lb_fail_gap,
    lb_fail_span,
    st_raw,
    st_index,
    st_residue,
    st_busy,
    st_settled,
    st_work_index,
    st_good_index,
    wl_edge,
    wl_ok,
    rd_left,
    rd_right,
    rd_center,
    rd_ok,
    wr_left,
    wr_right,
    wr_center,
    wr_ok,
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
    dbg_req,
    dbg_pi,
    dbg_index,
    dbg_ack,
    dbg_entry,
    dbg_perr
);

  `include "pmr_defs.vh"
  `include "pmr_cal_defs.vh"
  `include "pmr_reg_defs.vh"
  `include "pmr_table_defs.vh"
  `include "pmr_trn_defs.vh"

  input clk;
  input rst_n;
  // APB
  input psel;
  input penable;
  input pwrite;
  /* verilator lint_off UNUSEDSIGNAL */
  input [APB_ADDR_W-1:0] paddr;  // bits 1:0 ignored
  /* verilator lint_on UNUSEDSIGNAL */
  input [31:0] pwdata;
  output [31:0] prdata;
  output pready;
  output pslverr;
  output irq;
  // CONTROL
  output ctrl_boot;  // pulse
  output ctrl_wl_en;
  output ctrl_rdeye_en;
  output ctrl_wreye_en;
  output [SETTLE_W-1:0] cfg_settle;
  output [LOG2_W-1:0] cfg_log2;  // clamped to 4 to 14
  output [MONO_TOL_W-1:0] cfg_mono_tol;
  output [FREQ_SHORT_W-1:0] cfg_band_min;
  output [FREQ_SHORT_W-1:0] cfg_band_max;
  output [QMAX_W-1:0] cfg_qmax;
  output [QMAX_W-1:0] cfg_qmax_short;
  output [LIMIT_W-1:0] cfg_limit;
  output [LOST_W-1:0] cfg_lost_limit;
  output [PI_NUM*CODE_W-1:0] cfg_start_code;
  output [3:0] cfg_wl_votes;
  output [3:0] cfg_wl_confirm;
  output [3:0] cfg_reads;
  output [LAT_W-1:0] cfg_lat_min;
  output [LAT_W-1:0] cfg_lat_max;
  output [LAT_W-1:0] cfg_wr_lat;
  output [CODE_W-1:0] cfg_sweep_first;
  output [7:0] cfg_sweep_count;
  // STATUS
  input [STATUS_STATE_W-1:0] sv_state;
  input sv_busy;
  input sv_tone_ok;
  input init_done;
  input tm_lost;
  input [FREQ_SHORT_W-1:0] tm_short_count;
  input [FREQ_LONG_W-1:0] tm_long_count;
  input [PI_NUM-1:0] tv_valid;
  input [PI_NUM-1:0] lb_fail_mono;
  input [PI_NUM-1:0] lb_fail_gap;
  input [PI_NUM-1:0] lb_fail_span;
  input [PI_NUM*CODE_W-1:0] st_raw;
  input [PI_NUM*CODE_W-1:0] st_index;
  input [PI_NUM*RES_W-1:0] st_residue;
  input [PI_NUM-1:0] st_busy;
  input [PI_NUM-1:0] st_settled;
  input [PI_NUM*CODE_W-1:0] st_work_index;
  input [PI_NUM*CODE_W-1:0] st_good_index;
  input [LANE_NUM*CODE_W-1:0] wl_edge;
  input [LANE_NUM-1:0] wl_ok;
  input [LANE_NUM*CODE_W-1:0] rd_left;
  input [LANE_NUM*CODE_W-1:0] rd_right;
  input [LANE_NUM*CODE_W-1:0] rd_center;
  input [LANE_NUM-1:0] rd_ok;
  input [LANE_NUM*CODE_W-1:0] wr_left;
  input [LANE_NUM*CODE_W-1:0] wr_right;
  input [LANE_NUM*CODE_W-1:0] wr_center;
  input [LANE_NUM-1:0] wr_ok;
  input [LANE_NUM-1:0] tp_res_valid;
  input [LANE_NUM*DQ_W-1:0] tp_res_bits;
  // EVENTS
  input ev_boot_done;
  input ev_tone_band;
  input ev_tone_ratio;
  input ev_tone_lost;
  input ev_table_fail;
  input [PI_NUM-1:0] ev_parity;  // pulse per interpolator
  input ev_proto;
  input ev_wl_fail;
  input ev_eye_fail;
  // TABLE DEBUG READ
  output dbg_req;
  output [PI_W-1:0] dbg_pi;
  output [CODE_W-1:0] dbg_index;
  input dbg_ack;
  input [ENTRY_W-1:0] dbg_entry;
  input dbg_perr;

  // FIELD LAYOUT
  localparam DATA_W = 32;
  localparam WORD_BYTES = 4;
  localparam CFG_LOG2_LSB = 0;
  localparam CFG_MONO_TOL_LSB = 8;
  localparam QMAX_LSB = 0;
  localparam QMAX_SHORT_LSB = 16;
  localparam TRN_FIELD_W = 4;
  localparam TRN_VOTES_LSB = 0;
  localparam TRN_CONFIRM_LSB = 8;
  localparam TRN_READS_LSB = 16;
  localparam LAT_MIN_LSB = 0;
  localparam LAT_MAX_LSB = 8;
  localparam WR_LAT_LSB = 16;
  localparam SWEEP_FIRST_LSB = 0;
  localparam SWEEP_COUNT_LSB = 8;
  localparam SWEEP_COUNT_W = 8;
  localparam START_FIELD_STRIDE = 8;  // one interpolator per byte
  localparam START_PER_WORD = 4;
  localparam LANE_A_LSB = 0;  // WL_EDGE and WR_LEFT
  localparam LANE_B_LSB = 8;  // RD_LEFT and WR_RIGHT
  localparam LANE_C_LSB = 16;  // RD_RIGHT and WR_CENTER
  localparam LANE_D_LSB = 24;  // RD_CENTER
  localparam LANE_WL_OK = 24;
  localparam LANE_RD_OK = 25;
  localparam LANE_WR_OK = 26;
  localparam CODE_RAW_LSB = 0;
  localparam CODE_INDEX_LSB = 8;
  localparam CODE_RES_LSB = 16;
  localparam CODE_BUSY = 24;
  localparam CODE_SETTLED = 25;
  localparam WORK_GOOD_LSB = 8;
  localparam TBL_CODE_LSB = 0;
  localparam TBL_RES_LSB = 8;
  localparam TBL_PAR = 16;
  localparam TBL_PERR = 17;
  localparam TBL_SEL_W = 4;
  localparam CODE_SLOTS = 16;  // CODE0 to 12 decoded in a 16-word block
  localparam SLOT_W = 4;

  // ACCESS STATE
  reg                      pready_q;
  reg                      pslverr_q;
  reg  [       DATA_W-1:0] prdata_q;
  reg                      dbg_req_q;  // TBL_ENTRY read waiting for the table
  reg  [         PI_W-1:0] dbg_pi_q;
  reg  [       CODE_W-1:0] dbg_index_q;

  // REGISTERS
  reg                      ctrl_boot_q;
  reg                      ctrl_wl_en_q;
  reg                      ctrl_rdeye_en_q;
  reg                      ctrl_wreye_en_q;
  reg  [     STICKY_W-1:0] sticky_q;
  reg  [     STICKY_W-1:0] irq_en_q;
  reg                      irq_q;
  reg  [     SETTLE_W-1:0] settle_q;
  reg  [       LOG2_W-1:0] log2_q;
  reg  [   MONO_TOL_W-1:0] mono_tol_q;
  reg  [ FREQ_SHORT_W-1:0] band_min_q;
  reg  [ FREQ_SHORT_W-1:0] band_max_q;
  reg  [       QMAX_W-1:0] qmax_q;
  reg  [       QMAX_W-1:0] qmax_short_q;
  reg  [      LIMIT_W-1:0] limit_q;
  reg  [       LOST_W-1:0] lost_limit_q;
  reg  [PI_NUM*CODE_W-1:0] start_code_q;
  reg  [    TBL_SEL_W-1:0] tbl_sel_q;
  reg  [       PI_NUM-1:0] parity_pi_q;
  reg  [LANE_NUM*DQ_W-1:0] lane_fail_q;
  reg  [  TRN_FIELD_W-1:0] wl_votes_q;
  reg  [  TRN_FIELD_W-1:0] wl_confirm_q;
  reg  [  TRN_FIELD_W-1:0] reads_q;
  reg  [        LAT_W-1:0] lat_min_q;
  reg  [        LAT_W-1:0] lat_max_q;
  reg  [        LAT_W-1:0] wr_lat_q;
  reg  [       CODE_W-1:0] sweep_first_q;
  reg  [SWEEP_COUNT_W-1:0] sweep_count_q;

  // ADDRESS DECODE
  wire [   APB_ADDR_W-1:0] addr_word;
  wire [       SLOT_W-1:0] code_slot;
  wire [       LANE_W-1:0] lane_slot;
  wire                     code_hit;
  wire                     work_hit;
  wire                     lane_addr_ok;
  wire                     lane_wr_hit;
  wire                     tbl_hit;
  wire                     tbl_sel_ok;

  assign addr_word = {paddr[APB_ADDR_W-1:2], 2'b00};
  assign code_slot = paddr[2+:SLOT_W];
  assign lane_slot = paddr[2+:LANE_W];
  assign code_hit = (addr_word[APB_ADDR_W-1:6] == REG_CODE0[APB_ADDR_W-1:6]) &&
      (code_slot < PI_NUM);
  assign work_hit = (addr_word[APB_ADDR_W-1:6] == REG_WORK0[APB_ADDR_W-1:6]) &&
      (code_slot < PI_NUM);
  assign lane_addr_ok = addr_word[APB_ADDR_W-1:4] == REG_LANE_RD0[APB_ADDR_W-1:4];
  assign lane_wr_hit = addr_word[APB_ADDR_W-1:4] == REG_LANE_WR0[APB_ADDR_W-1:4];
  assign tbl_hit = addr_word[APB_ADDR_W-1:9] == REG_TBL_ENTRY0[APB_ADDR_W-1:9];
  assign tbl_sel_ok = tbl_sel_q < PI_NUM;

  // ACCESS CONTROL
  // A transfer starts in its setup cycle. An access phase that has neither a
  // response nor a table read under way also starts one, so a transfer whose
  // setup fell inside the reset still completes a cycle late.
  wire acc_start;
  wire acc_done;
  wire wr_en;
  wire tbl_read;

  assign acc_start = psel & (~penable | (~pready_q & ~dbg_req_q));
  assign acc_done = psel & penable & pready_q;
  assign wr_en = acc_done & pwrite;
  assign tbl_read = tbl_hit & ~pwrite & tbl_sel_ok;

  // STATUS WORDS PER LANE AND INTERPOLATOR
  wire [  LANE_NUM*DATA_W-1:0] lane_rd_words;
  wire [  LANE_NUM*DATA_W-1:0] lane_wr_words;
  wire [CODE_SLOTS*DATA_W-1:0] code_words;
  wire [CODE_SLOTS*DATA_W-1:0] work_words;

  genvar lane;
  generate
    for (lane = 0; lane < LANE_NUM; lane = lane + 1) begin : g_lane
      reg [DATA_W-1:0] rd_word;
      reg [DATA_W-1:0] wr_word;

      always @* begin
        rd_word = {DATA_W{1'b0}};
        rd_word[LANE_A_LSB+:CODE_W] = wl_edge[lane*CODE_W+:CODE_W];
        rd_word[LANE_B_LSB+:CODE_W] = rd_left[lane*CODE_W+:CODE_W];
        rd_word[LANE_C_LSB+:CODE_W] = rd_right[lane*CODE_W+:CODE_W];
        rd_word[LANE_D_LSB+:CODE_W] = rd_center[lane*CODE_W+:CODE_W];
      end

      always @* begin
        wr_word = {DATA_W{1'b0}};
        wr_word[LANE_A_LSB+:CODE_W] = wr_left[lane*CODE_W+:CODE_W];
        wr_word[LANE_B_LSB+:CODE_W] = wr_right[lane*CODE_W+:CODE_W];
        wr_word[LANE_C_LSB+:CODE_W] = wr_center[lane*CODE_W+:CODE_W];
        wr_word[LANE_WL_OK] = wl_ok[lane];
        wr_word[LANE_RD_OK] = rd_ok[lane];
        wr_word[LANE_WR_OK] = wr_ok[lane];
      end

      assign lane_rd_words[lane*DATA_W+:DATA_W] = rd_word;
      assign lane_wr_words[lane*DATA_W+:DATA_W] = wr_word;
    end
  endgenerate

  genvar slot;
  generate
    for (slot = 0; slot < CODE_SLOTS; slot = slot + 1) begin : g_slot
      if (slot < PI_NUM) begin : g_used
        reg [DATA_W-1:0] word;

        always @* begin
          word = {DATA_W{1'b0}};
          word[CODE_RAW_LSB+:CODE_W] = st_raw[slot*CODE_W+:CODE_W];
          word[CODE_INDEX_LSB+:CODE_W] = st_index[slot*CODE_W+:CODE_W];
          word[CODE_RES_LSB+:RES_W] = st_residue[slot*RES_W+:RES_W];
          word[CODE_BUSY] = st_busy[slot];
          word[CODE_SETTLED] = st_settled[slot];
        end

        assign code_words[slot*DATA_W+:DATA_W] = word;
        assign work_words[slot*DATA_W+:DATA_W] = {
          {(DATA_W - WORK_GOOD_LSB - CODE_W) {1'b0}},
          st_good_index[slot*CODE_W+:CODE_W],
          {(WORK_GOOD_LSB - CODE_W) {1'b0}},
          st_work_index[slot*CODE_W+:CODE_W]
        };
      end else begin : g_unused
        assign code_words[slot*DATA_W+:DATA_W] = {DATA_W{1'b0}};
        assign work_words[slot*DATA_W+:DATA_W] = {DATA_W{1'b0}};
      end
    end
  endgenerate

  // READ MULTIPLEXER
  reg [DATA_W-1:0] rd_value;
  reg addr_ok;

  always @* begin
    rd_value = {DATA_W{1'b0}};
    addr_ok  = 1'b1;
    case (addr_word)
      REG_ID: rd_value = PMR_ID_VALUE;
      REG_CTRL: begin
        rd_value[CTRL_WL_EN]    = ctrl_wl_en_q;
        rd_value[CTRL_RDEYE_EN] = ctrl_rdeye_en_q;
        rd_value[CTRL_WREYE_EN] = ctrl_wreye_en_q;
      end
      REG_STATUS: begin
        rd_value[STATUS_STATE_LSB+:STATUS_STATE_W] = sv_state;
        rd_value[STATUS_BUSY] = sv_busy;
        rd_value[STATUS_INIT_DONE] = init_done;
        rd_value[STATUS_TONE_LOST] = tm_lost;
        rd_value[STATUS_TONE_OK] = sv_tone_ok;
      end
      REG_STICKY: rd_value[STICKY_W-1:0] = sticky_q;
      REG_IRQ_EN: rd_value[STICKY_W-1:0] = irq_en_q;
      REG_SETTLE: rd_value[SETTLE_W-1:0] = settle_q;
      REG_CAL_CFG: begin
        rd_value[CFG_LOG2_LSB+:LOG2_W] = log2_q;
        rd_value[CFG_MONO_TOL_LSB+:MONO_TOL_W] = mono_tol_q;
      end
      REG_BAND_MIN: rd_value[FREQ_SHORT_W-1:0] = band_min_q;
      REG_BAND_MAX: rd_value[FREQ_SHORT_W-1:0] = band_max_q;
      REG_RATIO_QMAX: begin
        rd_value[QMAX_LSB+:QMAX_W] = qmax_q;
        rd_value[QMAX_SHORT_LSB+:QMAX_W] = qmax_short_q;
      end
      REG_RATIO_LIMIT: rd_value[LIMIT_W-1:0] = limit_q;
      REG_LOST_LIMIT: rd_value[LOST_W-1:0] = lost_limit_q;
      REG_TONE_SHORT: rd_value[FREQ_SHORT_W-1:0] = tm_short_count;
      REG_TONE_LONG: rd_value[FREQ_LONG_W-1:0] = tm_long_count;
      REG_TABLE_VALID: rd_value[PI_NUM-1:0] = tv_valid;
      REG_FAIL_MONO: rd_value[PI_NUM-1:0] = lb_fail_mono;
      REG_FAIL_GAP: rd_value[PI_NUM-1:0] = lb_fail_gap;
      REG_FAIL_SPAN: rd_value[PI_NUM-1:0] = lb_fail_span;
      REG_START_CODE0: rd_value = start_word(start_code_q, 0);
      REG_START_CODE0 + WORD_BYTES: rd_value = start_word(start_code_q, 1);
      REG_START_CODE0 + 2 * WORD_BYTES: rd_value = start_word(start_code_q, 2);
      REG_START_CODE0 + 3 * WORD_BYTES: rd_value = start_word(start_code_q, 3);
      REG_TBL_SEL: rd_value[TBL_SEL_W-1:0] = tbl_sel_q;
      REG_PARITY_PI: rd_value[PI_NUM-1:0] = parity_pi_q;
      REG_LANE_FAIL: rd_value = lane_fail_q;
      REG_TRN_CFG: begin
        rd_value[TRN_VOTES_LSB+:TRN_FIELD_W]   = wl_votes_q;
        rd_value[TRN_CONFIRM_LSB+:TRN_FIELD_W] = wl_confirm_q;
        rd_value[TRN_READS_LSB+:TRN_FIELD_W]   = reads_q;
      end
      REG_TRN_LAT: begin
        rd_value[LAT_MIN_LSB+:LAT_W] = lat_min_q;
        rd_value[LAT_MAX_LSB+:LAT_W] = lat_max_q;
        rd_value[WR_LAT_LSB+:LAT_W]  = wr_lat_q;
      end
      REG_SWEEP: begin
        rd_value[SWEEP_FIRST_LSB+:CODE_W] = sweep_first_q;
        rd_value[SWEEP_COUNT_LSB+:SWEEP_COUNT_W] = sweep_count_q;
      end
      default: begin
        if (lane_addr_ok) begin
          rd_value = lane_rd_words[lane_slot*DATA_W+:DATA_W];
        end else if (lane_wr_hit) begin
          rd_value = lane_wr_words[lane_slot*DATA_W+:DATA_W];
        end else if (code_hit) begin
          rd_value = code_words[code_slot*DATA_W+:DATA_W];
        end else if (work_hit) begin
          rd_value = work_words[code_slot*DATA_W+:DATA_W];
        end else if (tbl_hit) begin
          addr_ok = pwrite | tbl_sel_ok;
        end else begin
          addr_ok = 1'b0;
        end
      end
    endcase
  end

  // START_CODE word of four interpolators
  function [DATA_W-1:0] start_word;
    input [PI_NUM*CODE_W-1:0] codes;
    input integer word;
    integer field;
    begin
      start_word = {DATA_W{1'b0}};
      for (field = 0; field < START_PER_WORD; field = field + 1) begin
        if (word * START_PER_WORD + field < PI_NUM) begin
          start_word[field*START_FIELD_STRIDE+:CODE_W] =
              codes[(word*START_PER_WORD+field)*CODE_W+:CODE_W];
        end
      end
    end
  endfunction

  // RESPONSE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q    <= 1'b0;
      pslverr_q   <= 1'b0;
      prdata_q    <= {DATA_W{1'b0}};
      dbg_req_q   <= 1'b0;
      dbg_pi_q    <= {PI_W{1'b0}};
      dbg_index_q <= {CODE_W{1'b0}};
    end else if (acc_start) begin
      pready_q    <= ~tbl_read;
      pslverr_q   <= ~addr_ok;
      prdata_q    <= pwrite ? {DATA_W{1'b0}} : rd_value;
      dbg_req_q   <= tbl_read;
      dbg_pi_q    <= tbl_sel_q[PI_W-1:0];
      dbg_index_q <= paddr[2+:CODE_W];
    end else if (dbg_req_q) begin
      pready_q  <= dbg_ack;
      dbg_req_q <= ~dbg_ack;
      if (dbg_ack) begin
        prdata_q <= {DATA_W{1'b0}};
        prdata_q[TBL_CODE_LSB+:CODE_W] <= dbg_entry[ENT_CODE_LSB+:CODE_W];
        prdata_q[TBL_RES_LSB+:RES_W] <= dbg_entry[ENT_RES_LSB+:RES_W];
        prdata_q[TBL_PAR] <= dbg_entry[ENT_PAR_BIT];
        prdata_q[TBL_PERR] <= dbg_perr;
      end
    end else begin
      pready_q <= 1'b0;
    end
  end

  assign pready = pready_q & psel & penable;
  assign pslverr = pready & pslverr_q;
  assign prdata = prdata_q;
  assign dbg_req = dbg_req_q;
  assign dbg_pi = dbg_pi_q;
  assign dbg_index = dbg_index_q;

  // WRITE STROBES
  wire wr_ctrl;
  wire wr_sticky;
  wire wr_irq_en;
  wire wr_parity_pi;
  wire wr_lane_fail;

  assign wr_ctrl = wr_en & (addr_word == REG_CTRL);
  assign wr_sticky = wr_en & (addr_word == REG_STICKY);
  assign wr_irq_en = wr_en & (addr_word == REG_IRQ_EN);
  assign wr_parity_pi = wr_en & (addr_word == REG_PARITY_PI);
  assign wr_lane_fail = wr_en & (addr_word == REG_LANE_FAIL);

  // CTRL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_boot_q     <= 1'b0;
      ctrl_wl_en_q    <= 1'b1;
      ctrl_rdeye_en_q <= 1'b1;
      ctrl_wreye_en_q <= 1'b1;
    end else begin
      ctrl_boot_q <= wr_ctrl & pwdata[CTRL_BOOT];
      if (wr_ctrl) begin
        ctrl_wl_en_q    <= pwdata[CTRL_WL_EN];
        ctrl_rdeye_en_q <= pwdata[CTRL_RDEYE_EN];
        ctrl_wreye_en_q <= pwdata[CTRL_WREYE_EN];
      end
    end
  end

  // STICKY, PARITY_PI AND INTERRUPT
  // The next values feed the interrupt flop, so irq matches STICKY & IRQ_EN
  // in every cycle instead of trailing it by one.
  wire [STICKY_W-1:0] sticky_set;
  wire [STICKY_W-1:0] sticky_clear;
  wire [STICKY_W-1:0] sticky_d;
  wire [STICKY_W-1:0] irq_en_d;
  wire [  PI_NUM-1:0] parity_pi_clear;

  assign sticky_set[STK_BOOT_DONE] = ev_boot_done;
  assign sticky_set[STK_TONE_BAND] = ev_tone_band;
  assign sticky_set[STK_TONE_RATIO] = ev_tone_ratio;
  assign sticky_set[STK_TONE_LOST] = ev_tone_lost;
  assign sticky_set[STK_TABLE_FAIL] = ev_table_fail;
  assign sticky_set[STK_PARITY] = |ev_parity;
  assign sticky_set[STK_PROTO] = ev_proto;
  assign sticky_set[STK_WL_FAIL] = ev_wl_fail;
  assign sticky_set[STK_EYE_FAIL] = ev_eye_fail;
  // The sticky bits of the mission events have no source wired yet. Left
  // undriven they take a random value in simulation and set themselves.
  assign sticky_set[STICKY_W-1:STK_EYE_FAIL+1] = {(STICKY_W - STK_EYE_FAIL - 1) {1'b0}};
  assign sticky_clear = wr_sticky ? pwdata[STICKY_W-1:0] : {STICKY_W{1'b0}};
  assign sticky_d = (sticky_q & ~sticky_clear) | sticky_set;
  assign irq_en_d = wr_irq_en ? pwdata[STICKY_W-1:0] : irq_en_q;
  assign parity_pi_clear = wr_parity_pi ? pwdata[PI_NUM-1:0] : {PI_NUM{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky_q    <= {STICKY_W{1'b0}};
      irq_en_q    <= {STICKY_W{1'b0}};
      irq_q       <= 1'b0;
      parity_pi_q <= {PI_NUM{1'b0}};
    end else begin
      sticky_q    <= sticky_d;
      irq_en_q    <= irq_en_d;
      irq_q       <= |(sticky_d & irq_en_d);
      parity_pi_q <= (parity_pi_q & ~parity_pi_clear) | ev_parity;
    end
  end

  assign irq = irq_q;

  // LANE_FAIL
  wire [LANE_NUM*DQ_W-1:0] lane_fail_set;
  wire [LANE_NUM*DQ_W-1:0] lane_fail_clear;

  genvar fail_lane;
  generate
    for (fail_lane = 0; fail_lane < LANE_NUM; fail_lane = fail_lane + 1) begin : g_fail
      assign lane_fail_set[fail_lane*DQ_W+:DQ_W] =
          tp_res_bits[fail_lane*DQ_W+:DQ_W] & {DQ_W{tp_res_valid[fail_lane]}};
    end
  endgenerate

  assign lane_fail_clear = wr_lane_fail ? pwdata[LANE_NUM*DQ_W-1:0] : {(LANE_NUM * DQ_W) {1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_fail_q <= {(LANE_NUM * DQ_W) {1'b0}};
    end else begin
      lane_fail_q <= (lane_fail_q & ~lane_fail_clear) | lane_fail_set;
    end
  end

  // CALIBRATION CONFIGURATION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q     <= SETTLE_RST;
      log2_q       <= SAMPLE_LOG2_RST;
      mono_tol_q   <= MONO_TOL_RST;
      band_min_q   <= BAND_MIN_RST;
      band_max_q   <= BAND_MAX_RST;
      qmax_q       <= QMAX_RST;
      qmax_short_q <= QMAX_SHORT_RST;
      limit_q      <= RATIO_LIMIT_RST;
      lost_limit_q <= LOST_LIMIT_RST;
      tbl_sel_q    <= {TBL_SEL_W{1'b0}};
    end else if (wr_en) begin
      case (addr_word)
        REG_SETTLE:      settle_q <= pwdata[SETTLE_W-1:0];
        REG_CAL_CFG: begin
          log2_q     <= pwdata[CFG_LOG2_LSB+:LOG2_W];
          mono_tol_q <= pwdata[CFG_MONO_TOL_LSB+:MONO_TOL_W];
        end
        REG_BAND_MIN:    band_min_q <= pwdata[FREQ_SHORT_W-1:0];
        REG_BAND_MAX:    band_max_q <= pwdata[FREQ_SHORT_W-1:0];
        REG_RATIO_QMAX: begin
          qmax_q       <= pwdata[QMAX_LSB+:QMAX_W];
          qmax_short_q <= pwdata[QMAX_SHORT_LSB+:QMAX_W];
        end
        REG_RATIO_LIMIT: limit_q <= pwdata[LIMIT_W-1:0];
        REG_LOST_LIMIT:  lost_limit_q <= pwdata[LOST_W-1:0];
        REG_TBL_SEL:     tbl_sel_q <= pwdata[TBL_SEL_W-1:0];
        default:         ;
      endcase
    end
  end

  // TRAINING CONFIGURATION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wl_votes_q    <= WL_VOTES_RST;
      wl_confirm_q  <= WL_CONFIRM_RST;
      reads_q       <= READS_RST;
      lat_min_q     <= LAT_MIN_RST;
      lat_max_q     <= LAT_MAX_RST;
      wr_lat_q      <= WR_LAT_RST;
      sweep_first_q <= SWEEP_FIRST_RST;
      sweep_count_q <= SWEEP_COUNT_RST;
    end else if (wr_en) begin
      case (addr_word)
        REG_TRN_CFG: begin
          wl_votes_q   <= pwdata[TRN_VOTES_LSB+:TRN_FIELD_W];
          wl_confirm_q <= pwdata[TRN_CONFIRM_LSB+:TRN_FIELD_W];
          reads_q      <= pwdata[TRN_READS_LSB+:TRN_FIELD_W];
        end
        REG_TRN_LAT: begin
          lat_min_q <= pwdata[LAT_MIN_LSB+:LAT_W];
          lat_max_q <= pwdata[LAT_MAX_LSB+:LAT_W];
          wr_lat_q  <= pwdata[WR_LAT_LSB+:LAT_W];
        end
        REG_SWEEP: begin
          sweep_first_q <= pwdata[SWEEP_FIRST_LSB+:CODE_W];
          sweep_count_q <= pwdata[SWEEP_COUNT_LSB+:SWEEP_COUNT_W];
        end
        default: ;
      endcase
    end
  end

  // START CODES
  genvar pi;
  generate
    for (pi = 0; pi < PI_NUM; pi = pi + 1) begin : g_start
      localparam [APB_ADDR_W-1:0] WORD_ADDR = REG_START_CODE0 + WORD_BYTES * (pi / START_PER_WORD);
      localparam FIELD_LSB = START_FIELD_STRIDE * (pi % START_PER_WORD);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          start_code_q[pi*CODE_W+:CODE_W] <= {CODE_W{1'b0}};
        end else if (wr_en && (addr_word == WORD_ADDR)) begin
          start_code_q[pi*CODE_W+:CODE_W] <= pwdata[FIELD_LSB+:CODE_W];
        end
      end
    end
  endgenerate

  // CONFIGURATION OUTPUTS
  assign ctrl_boot = ctrl_boot_q;
  assign ctrl_wl_en = ctrl_wl_en_q;
  assign ctrl_rdeye_en = ctrl_rdeye_en_q;
  assign ctrl_wreye_en = ctrl_wreye_en_q;
  assign cfg_settle = settle_q;
  assign cfg_log2 = (log2_q < SAMPLE_LOG2_MIN) ? SAMPLE_LOG2_MIN :
      (log2_q > SAMPLE_LOG2_MAX) ? SAMPLE_LOG2_MAX : log2_q;
  assign cfg_mono_tol = mono_tol_q;
  assign cfg_band_min = band_min_q;
  assign cfg_band_max = band_max_q;
  assign cfg_qmax = qmax_q;
  assign cfg_qmax_short = qmax_short_q;
  assign cfg_limit = limit_q;
  assign cfg_lost_limit = lost_limit_q;
  assign cfg_start_code = start_code_q;
  assign cfg_wl_votes = wl_votes_q;
  assign cfg_wl_confirm = wl_confirm_q;
  assign cfg_reads = reads_q;
  assign cfg_lat_min = lat_min_q;
  assign cfg_lat_max = lat_max_q;
  assign cfg_wr_lat = wr_lat_q;
  assign cfg_sweep_first = sweep_first_q;
  assign cfg_sweep_count = sweep_count_q;

endmodule
