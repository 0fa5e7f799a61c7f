// APB slave, address decode and read multiplexer of the register file.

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
    ctrl_retrain,
    ctrl_retrain_lanes,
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
    cfg_track_en,
    cfg_recover_en,
    cfg_span,
    cfg_trk_reads,
    cfg_edge_set,
    cfg_hyst,
    cfg_acc,
    cfg_persist,
    cfg_interval,
    cfg_retry_max,
    cfg_retry_votes,
    cfg_retry_reads,
    cfg_retry_span,
    cfg_wdog,
    lane_fallback,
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
    lane_tracked,
    lane_faulty,
    lane_retraining,
    lane_center_fail,
    recov_state,
    recov_lane,
    recov_attempt,
    recov_detect,
    trk_windows,
    trk_win_len_max,
    trk_edge,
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

  // FIELD LAYOUT
  localparam DATA_W = 32;
  localparam TRN_FIELD_W = 4;
  localparam SWEEP_COUNT_W = 8;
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
  localparam TRK_EDGE_WORD_W = TRK_EDGE_NUM * TRK_EDGE_EST_W;

  input clk;
  input rst_n;
  // APB
  input psel;
  input penable;
  input pwrite;
  /* verilator lint_off UNUSEDSIGNAL */
  input [APB_ADDR_W-1:0] paddr;  // bits 1:0 ignored
  /* verilator lint_on UNUSEDSIGNAL */
  input [DATA_W-1:0] pwdata;
  output [DATA_W-1:0] prdata;
  output pready;
  output pslverr;
  output irq;
  // CONTROL
  output ctrl_boot;  // pulse
  output ctrl_retrain;  // pulse
  output [LANE_NUM-1:0] ctrl_retrain_lanes;  // valid with ctrl_retrain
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
  output [TRN_FIELD_W-1:0] cfg_wl_votes;
  output [TRN_FIELD_W-1:0] cfg_wl_confirm;
  output [TRN_FIELD_W-1:0] cfg_reads;
  output [LAT_W-1:0] cfg_lat_min;
  output [LAT_W-1:0] cfg_lat_max;
  output [LAT_W-1:0] cfg_wr_lat;
  output [CODE_W-1:0] cfg_sweep_first;
  output [SWEEP_COUNT_W-1:0] cfg_sweep_count;
  output cfg_track_en;
  output cfg_recover_en;
  output [TRK_FIELD_W-1:0] cfg_span;
  output [TRK_FIELD_W-1:0] cfg_trk_reads;  // 0 given as 1
  output [TRK_EDGE_NUM-1:0] cfg_edge_set;
  output [TRK_HYST_W-1:0] cfg_hyst;
  output [TRK_FIELD_W-1:0] cfg_acc;
  output [TRK_FIELD_W-1:0] cfg_persist;
  output [TRK_INTERVAL_W-1:0] cfg_interval;
  output [RETRY_MAX_W-1:0] cfg_retry_max;
  output [RETRY_FIELD_W-1:0] cfg_retry_votes;
  output [RETRY_FIELD_W-1:0] cfg_retry_reads;  // 0 given as 1
  output [RETRY_FIELD_W-1:0] cfg_retry_span;
  output [WDOG_NUM*WDOG_W-1:0] cfg_wdog;
  output [LANE_NUM-1:0] lane_fallback;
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
  input [LANE_NUM-1:0] lane_tracked;
  input [LANE_NUM-1:0] lane_faulty;
  input [LANE_NUM-1:0] lane_retraining;
  input [LANE_NUM-1:0] lane_center_fail;
  input [RECOV_STATUS_STATE_W-1:0] recov_state;
  input [LANE_W-1:0] recov_lane;
  input [RECOV_STATUS_ATTEMPT_W-1:0] recov_attempt;
  input [RECOV_STATUS_DETECT_W-1:0] recov_detect;
  input [TRK_STATUS_WINDOWS_W-1:0] trk_windows;
  input [TRK_STATUS_LEN_W-1:0] trk_win_len_max;
  input [LANE_NUM*TRK_EDGE_WORD_W-1:0] trk_edge;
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
  input [WDOG_NUM-1:0] ev_wdog;  // pulse per watchdog
  input ev_retry;
  input ev_fallback;
  input ev_lane_fault;
  input ev_win_drop;
  input ev_retrain_ok;
  input ev_recal_refused;
  input [LANE_NUM-1:0] ev_lane_fallback;
  input [PI_NUM-1:0] ev_pi_fallback;
  // TABLE DEBUG READ
  output dbg_req;
  output [PI_W-1:0] dbg_pi;
  output [CODE_W-1:0] dbg_index;
  input dbg_ack;
  input [ENTRY_W-1:0] dbg_entry;
  input dbg_perr;

  // ACCESS STATE
  reg                   pready_q;
  reg                   pslverr_q;
  reg  [    DATA_W-1:0] prdata_q;
  reg                   dbg_req_q;  // TBL_ENTRY read waiting for the table
  reg  [      PI_W-1:0] dbg_pi_q;
  reg  [    CODE_W-1:0] dbg_index_q;
  reg  [ TBL_SEL_W-1:0] tbl_sel_q;

  // ADDRESS DECODE
  wire [APB_ADDR_W-1:0] addr_word;
  wire [    SLOT_W-1:0] code_slot;
  wire [    LANE_W-1:0] lane_slot;
  wire                  code_hit;
  wire                  work_hit;
  wire                  lane_addr_ok;
  wire                  lane_wr_hit;
  wire                  trk_edge_hit;
  wire                  tbl_hit;
  wire                  tbl_sel_ok;

  assign addr_word = {paddr[APB_ADDR_W-1:2], 2'b00};
  assign code_slot = paddr[2+:SLOT_W];
  assign lane_slot = paddr[2+:LANE_W];
  assign code_hit = (addr_word[APB_ADDR_W-1:6] == REG_CODE0[APB_ADDR_W-1:6]) &&
      (code_slot < PI_NUM);
  assign work_hit = (addr_word[APB_ADDR_W-1:6] == REG_WORK0[APB_ADDR_W-1:6]) &&
      (code_slot < PI_NUM);
  assign lane_addr_ok = addr_word[APB_ADDR_W-1:4] == REG_LANE_RD0[APB_ADDR_W-1:4];
  assign lane_wr_hit = addr_word[APB_ADDR_W-1:4] == REG_LANE_WR0[APB_ADDR_W-1:4];
  assign trk_edge_hit = addr_word[APB_ADDR_W-1:4] == REG_TRK_EDGE0[APB_ADDR_W-1:4];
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

  // CONFIGURATION AND STATUS REGISTERS
  wire                     cfg_rd_hit;
  wire [       DATA_W-1:0] cfg_rd_data;
  wire [     STICKY_W-1:0] sticky;
  wire [     STICKY_W-1:0] irq_en;
  wire [       PI_NUM-1:0] parity_pi;
  wire [LANE_NUM*DQ_W-1:0] lane_fail;
  wire [     WDOG_NUM-1:0] wdog_status;
  wire [       PI_NUM-1:0] pi_fallback;

  pmr_reg_config u_config (
      .clk               (clk),
      .rst_n             (rst_n),
      .wr_en             (wr_en),
      .addr_word         (addr_word),
      .pwdata            (pwdata),
      .sv_busy           (sv_busy),
      .rd_hit            (cfg_rd_hit),
      .rd_data           (cfg_rd_data),
      .ctrl_boot         (ctrl_boot),
      .ctrl_retrain      (ctrl_retrain),
      .ctrl_retrain_lanes(ctrl_retrain_lanes),
      .ctrl_wl_en        (ctrl_wl_en),
      .ctrl_rdeye_en     (ctrl_rdeye_en),
      .ctrl_wreye_en     (ctrl_wreye_en),
      .cfg_settle        (cfg_settle),
      .cfg_log2          (cfg_log2),
      .cfg_mono_tol      (cfg_mono_tol),
      .cfg_band_min      (cfg_band_min),
      .cfg_band_max      (cfg_band_max),
      .cfg_qmax          (cfg_qmax),
      .cfg_qmax_short    (cfg_qmax_short),
      .cfg_limit         (cfg_limit),
      .cfg_lost_limit    (cfg_lost_limit),
      .cfg_start_code    (cfg_start_code),
      .cfg_wl_votes      (cfg_wl_votes),
      .cfg_wl_confirm    (cfg_wl_confirm),
      .cfg_reads         (cfg_reads),
      .cfg_lat_min       (cfg_lat_min),
      .cfg_lat_max       (cfg_lat_max),
      .cfg_wr_lat        (cfg_wr_lat),
      .cfg_sweep_first   (cfg_sweep_first),
      .cfg_sweep_count   (cfg_sweep_count),
      .cfg_track_en      (cfg_track_en),
      .cfg_recover_en    (cfg_recover_en),
      .cfg_span          (cfg_span),
      .cfg_trk_reads     (cfg_trk_reads),
      .cfg_edge_set      (cfg_edge_set),
      .cfg_hyst          (cfg_hyst),
      .cfg_acc           (cfg_acc),
      .cfg_persist       (cfg_persist),
      .cfg_interval      (cfg_interval),
      .cfg_retry_max     (cfg_retry_max),
      .cfg_retry_votes   (cfg_retry_votes),
      .cfg_retry_reads   (cfg_retry_reads),
      .cfg_retry_span    (cfg_retry_span),
      .cfg_wdog          (cfg_wdog)
  );

  pmr_reg_status u_status (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_en           (wr_en),
      .addr_word       (addr_word),
      .pwdata          (pwdata),
      .tp_res_valid    (tp_res_valid),
      .tp_res_bits     (tp_res_bits),
      .ev_boot_done    (ev_boot_done),
      .ev_tone_band    (ev_tone_band),
      .ev_tone_ratio   (ev_tone_ratio),
      .ev_tone_lost    (ev_tone_lost),
      .ev_table_fail   (ev_table_fail),
      .ev_parity       (ev_parity),
      .ev_proto        (ev_proto),
      .ev_wl_fail      (ev_wl_fail),
      .ev_eye_fail     (ev_eye_fail),
      .ev_wdog         (ev_wdog),
      .ev_retry        (ev_retry),
      .ev_fallback     (ev_fallback),
      .ev_lane_fault   (ev_lane_fault),
      .ev_win_drop     (ev_win_drop),
      .ev_retrain_ok   (ev_retrain_ok),
      .ev_recal_refused(ev_recal_refused),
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
      REG_STATUS: begin
        rd_value[STATUS_STATE_LSB+:STATUS_STATE_W] = sv_state;
        rd_value[STATUS_BUSY] = sv_busy;
        rd_value[STATUS_INIT_DONE] = init_done;
        rd_value[STATUS_TONE_LOST] = tm_lost;
        rd_value[STATUS_TONE_OK] = sv_tone_ok;
      end
      REG_STICKY: rd_value[STICKY_W-1:0] = sticky;
      REG_IRQ_EN: rd_value[STICKY_W-1:0] = irq_en;
      REG_TONE_SHORT: rd_value[FREQ_SHORT_W-1:0] = tm_short_count;
      REG_TONE_LONG: rd_value[FREQ_LONG_W-1:0] = tm_long_count;
      REG_TABLE_VALID: rd_value[PI_NUM-1:0] = tv_valid;
      REG_FAIL_MONO: rd_value[PI_NUM-1:0] = lb_fail_mono;
      REG_FAIL_GAP: rd_value[PI_NUM-1:0] = lb_fail_gap;
      REG_FAIL_SPAN: rd_value[PI_NUM-1:0] = lb_fail_span;
      REG_TBL_SEL: rd_value[TBL_SEL_W-1:0] = tbl_sel_q;
      REG_PARITY_PI: rd_value[PI_NUM-1:0] = parity_pi;
      REG_TRK_STATUS: begin
        rd_value[TRK_STATUS_WINDOWS_LSB+:TRK_STATUS_WINDOWS_W] = trk_windows;
        rd_value[TRK_STATUS_LEN_LSB+:TRK_STATUS_LEN_W] = trk_win_len_max;
      end
      REG_WDOG_STATUS: rd_value[WDOG_NUM-1:0] = wdog_status;
      REG_LANE_FAIL: rd_value = lane_fail;
      REG_LANE_STATE: begin
        rd_value[LANE_STATE_TRACKED_LSB+:LANE_NUM] = lane_tracked;
        rd_value[LANE_STATE_FAULTY_LSB+:LANE_NUM] = lane_faulty;
        rd_value[LANE_STATE_RETRAINING_LSB+:LANE_NUM] = lane_retraining;
        rd_value[LANE_STATE_CENTER_FAIL_LSB+:LANE_NUM] = lane_center_fail;
      end
      REG_LANE_FALLBACK: rd_value[LANE_NUM-1:0] = lane_fallback;
      REG_PI_FALLBACK: rd_value[PI_NUM-1:0] = pi_fallback;
      REG_RECOV_STATUS: begin
        rd_value[RECOV_STATUS_STATE_LSB+:RECOV_STATUS_STATE_W] = recov_state;
        rd_value[RECOV_STATUS_LANE_LSB+:LANE_W] = recov_lane;
        rd_value[RECOV_STATUS_ATTEMPT_LSB+:RECOV_STATUS_ATTEMPT_W] = recov_attempt;
        rd_value[RECOV_STATUS_DETECT_LSB+:RECOV_STATUS_DETECT_W] = recov_detect;
      end
      default: begin
        if (cfg_rd_hit) begin
          rd_value = cfg_rd_data;
        end else if (lane_addr_ok) begin
          rd_value = lane_rd_words[lane_slot*DATA_W+:DATA_W];
        end else if (lane_wr_hit) begin
          rd_value = lane_wr_words[lane_slot*DATA_W+:DATA_W];
        end else if (trk_edge_hit) begin
          rd_value = trk_edge[lane_slot*TRK_EDGE_WORD_W+:TRK_EDGE_WORD_W];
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

  // TBL_SEL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_sel_q <= {TBL_SEL_W{1'b0}};
    end else if (wr_en && (addr_word == REG_TBL_SEL)) begin
      tbl_sel_q <= pwdata[TBL_SEL_W-1:0];
    end
  end

endmodule
