// Read-write configuration registers and their read-back.

module pmr_reg_config (
    clk,
    rst_n,
    wr_en,
    addr_word,
    pwdata,
    sv_busy,
    rd_hit,
    rd_data,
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
    cfg_wdog
);

  `include "pmr_defs.vh"
  `include "pmr_cal_defs.vh"
  `include "pmr_reg_defs.vh"
  `include "pmr_trn_defs.vh"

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
  localparam WDOG_SLOT_W = 3;  // WDOG0 to 6 decoded in an 8-word block
  localparam WDOG_SLOTS = 1 << WDOG_SLOT_W;
  localparam [WDOG_NUM*WDOG_W-1:0] WDOG_RST_ALL = {
    WDOG_STEP_RST,
    WDOG_PORT_RST,
    WDOG_WIN_RST,
    WDOG_EYE_RST,
    WDOG_WL_RST,
    WDOG_TONE_RST,
    WDOG_CAL_RST
  };

  // Fields that a boot uses, in the order of the held copy
  localparam CTRL_EN_W = 3;
  localparam BOOT_CFG_W = CTRL_EN_W + LOG2_W + MONO_TOL_W + 2 * FREQ_SHORT_W + 2 * QMAX_W +
      LIMIT_W + PI_NUM * CODE_W + 3 * TRN_FIELD_W + 3 * LAT_W + CODE_W + SWEEP_COUNT_W;

  input clk;
  input rst_n;
  // REGISTER ACCESS
  input wr_en;  // completed write
  input [APB_ADDR_W-1:0] addr_word;
  input [DATA_W-1:0] pwdata;
  input sv_busy;
  output rd_hit;
  output [DATA_W-1:0] rd_data;
  // CONTROL
  output ctrl_boot;  // pulse
  output ctrl_retrain;  // pulse
  output [LANE_NUM-1:0] ctrl_retrain_lanes;
  output ctrl_wl_en;
  output ctrl_rdeye_en;
  output ctrl_wreye_en;
  // BOOT CONFIGURATION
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
  // MISSION CONFIGURATION
  output cfg_track_en;
  output cfg_recover_en;
  output [TRK_FIELD_W-1:0] cfg_span;
  output [TRK_FIELD_W-1:0] cfg_trk_reads;  // never 0
  output [TRK_EDGE_NUM-1:0] cfg_edge_set;
  output [TRK_HYST_W-1:0] cfg_hyst;
  output [TRK_FIELD_W-1:0] cfg_acc;
  output [TRK_FIELD_W-1:0] cfg_persist;
  output [TRK_INTERVAL_W-1:0] cfg_interval;
  output [RETRY_MAX_W-1:0] cfg_retry_max;
  output [RETRY_FIELD_W-1:0] cfg_retry_votes;
  output [RETRY_FIELD_W-1:0] cfg_retry_reads;  // never 0
  output [RETRY_FIELD_W-1:0] cfg_retry_span;
  output [WDOG_NUM*WDOG_W-1:0] cfg_wdog;

  // REGISTERS
  reg                        ctrl_boot_q;
  reg                        ctrl_retrain_q;
  reg  [       LANE_NUM-1:0] retrain_lanes_q;
  reg                        ctrl_wl_en_q;
  reg                        ctrl_rdeye_en_q;
  reg                        ctrl_wreye_en_q;
  reg  [       SETTLE_W-1:0] settle_q;
  reg  [         LOG2_W-1:0] log2_q;
  reg  [     MONO_TOL_W-1:0] mono_tol_q;
  reg  [   FREQ_SHORT_W-1:0] band_min_q;
  reg  [   FREQ_SHORT_W-1:0] band_max_q;
  reg  [         QMAX_W-1:0] qmax_q;
  reg  [         QMAX_W-1:0] qmax_short_q;
  reg  [        LIMIT_W-1:0] limit_q;
  reg  [         LOST_W-1:0] lost_limit_q;
  reg  [  PI_NUM*CODE_W-1:0] start_code_q;
  reg  [    TRN_FIELD_W-1:0] wl_votes_q;
  reg  [    TRN_FIELD_W-1:0] wl_confirm_q;
  reg  [    TRN_FIELD_W-1:0] reads_q;
  reg  [          LAT_W-1:0] lat_min_q;
  reg  [          LAT_W-1:0] lat_max_q;
  reg  [          LAT_W-1:0] wr_lat_q;
  reg  [         CODE_W-1:0] sweep_first_q;
  reg  [  SWEEP_COUNT_W-1:0] sweep_count_q;
  reg                        track_en_q;
  reg                        recover_en_q;
  reg  [    TRK_FIELD_W-1:0] span_q;
  reg  [    TRK_FIELD_W-1:0] trk_reads_q;
  reg  [   TRK_EDGE_NUM-1:0] edge_set_q;
  reg  [     TRK_HYST_W-1:0] hyst_q;
  reg  [    TRK_FIELD_W-1:0] acc_q;
  reg  [    TRK_FIELD_W-1:0] persist_q;
  reg  [ TRK_INTERVAL_W-1:0] interval_q;
  reg  [    RETRY_MAX_W-1:0] retry_max_q;
  reg  [  RETRY_FIELD_W-1:0] retry_votes_q;
  reg  [  RETRY_FIELD_W-1:0] retry_reads_q;
  reg  [  RETRY_FIELD_W-1:0] retry_span_q;
  reg  [WDOG_NUM*WDOG_W-1:0] wdog_q;
  reg  [     BOOT_CFG_W-1:0] boot_held_q;

  // WRITE STROBES
  wire                       wr_ctrl;
  wire                       wdog_block;
  wire [    WDOG_SLOT_W-1:0] wdog_slot;

  assign wr_ctrl = wr_en & (addr_word == REG_CTRL);
  assign wdog_block = addr_word[APB_ADDR_W-1:5] == REG_WDOG0[APB_ADDR_W-1:5];
  assign wdog_slot = addr_word[2+:WDOG_SLOT_W];

  // CTRL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_boot_q     <= 1'b0;
      ctrl_retrain_q  <= 1'b0;
      retrain_lanes_q <= {LANE_NUM{1'b0}};
      ctrl_wl_en_q    <= 1'b1;
      ctrl_rdeye_en_q <= 1'b1;
      ctrl_wreye_en_q <= 1'b1;
    end else begin
      ctrl_boot_q <= wr_ctrl & pwdata[CTRL_BOOT];
      ctrl_retrain_q <= wr_ctrl & pwdata[CTRL_RETRAIN];
      if (wr_ctrl && pwdata[CTRL_RETRAIN]) begin
        retrain_lanes_q <= pwdata[CTRL_RETRAIN_LANES_LSB+:LANE_NUM];
      end
      if (wr_ctrl) begin
        ctrl_wl_en_q    <= pwdata[CTRL_WL_EN];
        ctrl_rdeye_en_q <= pwdata[CTRL_RDEYE_EN];
        ctrl_wreye_en_q <= pwdata[CTRL_WREYE_EN];
      end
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

  // TRACKING AND RETRY CONFIGURATION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_en_q    <= 1'b0;
      recover_en_q  <= 1'b1;
      span_q        <= TRK_SPAN_RST;
      trk_reads_q   <= TRK_READS_RST;
      edge_set_q    <= TRK_EDGE_SET_RST;
      hyst_q        <= TRK_HYST_RST;
      acc_q         <= TRK_ACC_RST;
      persist_q     <= TRK_PERSIST_RST;
      interval_q    <= TRK_INTERVAL_RST;
      retry_max_q   <= RETRY_MAX_RST;
      retry_votes_q <= RETRY_WL_VOTES_RST;
      retry_reads_q <= RETRY_READS_RST;
      retry_span_q  <= RETRY_SPAN_RST;
    end else if (wr_en) begin
      case (addr_word)
        REG_TRK_CFG: begin
          track_en_q   <= pwdata[TRK_EN];
          recover_en_q <= pwdata[TRK_RECOVER_EN];
          span_q       <= pwdata[TRK_SPAN_LSB+:TRK_FIELD_W];
          trk_reads_q  <= pwdata[TRK_READS_LSB+:TRK_FIELD_W];
          edge_set_q   <= pwdata[TRK_EDGE_SET_LSB+:TRK_EDGE_NUM];
          hyst_q       <= pwdata[TRK_HYST_LSB+:TRK_HYST_W];
          acc_q        <= pwdata[TRK_ACC_LSB+:TRK_FIELD_W];
          persist_q    <= pwdata[TRK_PERSIST_LSB+:TRK_FIELD_W];
        end
        REG_TRK_INTERVAL: interval_q <= pwdata[TRK_INTERVAL_W-1:0];
        REG_RETRY_CFG: begin
          retry_max_q   <= pwdata[RETRY_MAX_LSB+:RETRY_MAX_W];
          retry_votes_q <= pwdata[RETRY_WL_VOTES_LSB+:RETRY_FIELD_W];
          retry_reads_q <= pwdata[RETRY_READS_LSB+:RETRY_FIELD_W];
          retry_span_q  <= pwdata[RETRY_SPAN_LSB+:RETRY_FIELD_W];
        end
        default: ;
      endcase
    end
  end

  // WATCHDOG BUDGETS
  genvar dog;
  generate
    for (dog = 0; dog < WDOG_NUM; dog = dog + 1) begin : g_wdog
      localparam [WDOG_SLOT_W-1:0] SLOT = dog;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wdog_q[dog*WDOG_W+:WDOG_W] <= WDOG_RST_ALL[dog*WDOG_W+:WDOG_W];
        end else if (wr_en && wdog_block && (wdog_slot == SLOT)) begin
          wdog_q[dog*WDOG_W+:WDOG_W] <= pwdata[WDOG_W-1:0];
        end
      end
    end
  endgenerate

  // Budgets padded with zeros to the 8-word block, so a read select never
  // passes the end of wdog_q.
  wire [WDOG_SLOTS*WDOG_W-1:0] wdog_words;

  assign wdog_words = {{((WDOG_SLOTS - WDOG_NUM) * WDOG_W) {1'b0}}, wdog_q};

  // BOOT HOLD
  // The engines sample these fields at different points of a boot, some of
  // them more than once, so a write during a boot would split one boot
  // between two settings. The held copy follows the registers while no boot
  // runs and is what the engines see while one does. The boot sequencer
  // raises sv_busy in the cycle after ctrl_boot, so the copy taken in the
  // ctrl_boot cycle includes the enables of the write that started the boot.
  localparam [BOOT_CFG_W-1:0] BOOT_CFG_RST = {
    {CTRL_EN_W{1'b1}},
    SAMPLE_LOG2_RST,
    MONO_TOL_RST,
    BAND_MIN_RST,
    BAND_MAX_RST,
    QMAX_RST,
    QMAX_SHORT_RST,
    RATIO_LIMIT_RST,
    {(PI_NUM * CODE_W) {1'b0}},
    WL_VOTES_RST,
    WL_CONFIRM_RST,
    READS_RST,
    LAT_MIN_RST,
    LAT_MAX_RST,
    WR_LAT_RST,
    SWEEP_FIRST_RST,
    SWEEP_COUNT_RST
  };

  wire [LOG2_W-1:0] log2_eff;
  wire [BOOT_CFG_W-1:0] boot_live;
  wire [BOOT_CFG_W-1:0] boot_cfg;

  assign log2_eff = (log2_q < SAMPLE_LOG2_MIN) ? SAMPLE_LOG2_MIN :
      (log2_q > SAMPLE_LOG2_MAX) ? SAMPLE_LOG2_MAX : log2_q;
  assign boot_live = {
    ctrl_wl_en_q,
    ctrl_rdeye_en_q,
    ctrl_wreye_en_q,
    log2_eff,
    mono_tol_q,
    band_min_q,
    band_max_q,
    qmax_q,
    qmax_short_q,
    limit_q,
    start_code_q,
    wl_votes_q,
    wl_confirm_q,
    reads_q,
    lat_min_q,
    lat_max_q,
    wr_lat_q,
    sweep_first_q,
    sweep_count_q
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boot_held_q <= BOOT_CFG_RST;
    end else if (!sv_busy) begin
      boot_held_q <= boot_live;
    end
  end

  assign boot_cfg = sv_busy ? boot_held_q : boot_live;

  // CONFIGURATION OUTPUTS
  assign {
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
  } = boot_cfg;

  assign ctrl_boot = ctrl_boot_q;
  assign ctrl_retrain = ctrl_retrain_q;
  assign ctrl_retrain_lanes = retrain_lanes_q;
  assign cfg_settle = settle_q;
  assign cfg_lost_limit = lost_limit_q;
  assign cfg_track_en = track_en_q;
  assign cfg_recover_en = recover_en_q;
  assign cfg_span = span_q;
  assign cfg_trk_reads = (trk_reads_q == {TRK_FIELD_W{1'b0}}) ? {{(TRK_FIELD_W - 1) {1'b0}}, 1'b1} :
      trk_reads_q;
  assign cfg_edge_set = edge_set_q;
  assign cfg_hyst = hyst_q;
  assign cfg_acc = acc_q;
  assign cfg_persist = persist_q;
  assign cfg_interval = interval_q;
  assign cfg_retry_max = retry_max_q;
  assign cfg_retry_votes = retry_votes_q;
  assign cfg_retry_reads = (retry_reads_q == {RETRY_FIELD_W{1'b0}}) ?
      {{(RETRY_FIELD_W - 1) {1'b0}}, 1'b1} : retry_reads_q;
  assign cfg_retry_span = retry_span_q;
  assign cfg_wdog = wdog_q;

  // READ-BACK
  reg [DATA_W-1:0] rd_value;
  reg hit;

  always @* begin
    rd_value = {DATA_W{1'b0}};
    hit = 1'b1;
    case (addr_word)
      REG_CTRL: begin
        rd_value[CTRL_WL_EN]    = ctrl_wl_en_q;
        rd_value[CTRL_RDEYE_EN] = ctrl_rdeye_en_q;
        rd_value[CTRL_WREYE_EN] = ctrl_wreye_en_q;
      end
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
      REG_START_CODE0: rd_value = start_word(start_code_q, 0);
      REG_START_CODE0 + WORD_BYTES: rd_value = start_word(start_code_q, 1);
      REG_START_CODE0 + 2 * WORD_BYTES: rd_value = start_word(start_code_q, 2);
      REG_START_CODE0 + 3 * WORD_BYTES: rd_value = start_word(start_code_q, 3);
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
      REG_TRK_CFG: begin
        rd_value[TRK_EN] = track_en_q;
        rd_value[TRK_RECOVER_EN] = recover_en_q;
        rd_value[TRK_SPAN_LSB+:TRK_FIELD_W] = span_q;
        rd_value[TRK_READS_LSB+:TRK_FIELD_W] = trk_reads_q;
        rd_value[TRK_EDGE_SET_LSB+:TRK_EDGE_NUM] = edge_set_q;
        rd_value[TRK_HYST_LSB+:TRK_HYST_W] = hyst_q;
        rd_value[TRK_ACC_LSB+:TRK_FIELD_W] = acc_q;
        rd_value[TRK_PERSIST_LSB+:TRK_FIELD_W] = persist_q;
      end
      REG_TRK_INTERVAL: rd_value[TRK_INTERVAL_W-1:0] = interval_q;
      REG_RETRY_CFG: begin
        rd_value[RETRY_MAX_LSB+:RETRY_MAX_W] = retry_max_q;
        rd_value[RETRY_WL_VOTES_LSB+:RETRY_FIELD_W] = retry_votes_q;
        rd_value[RETRY_READS_LSB+:RETRY_FIELD_W] = retry_reads_q;
        rd_value[RETRY_SPAN_LSB+:RETRY_FIELD_W] = retry_span_q;
      end
      default: begin
        if (wdog_block && (wdog_slot < WDOG_NUM)) begin
          rd_value[WDOG_W-1:0] = wdog_words[wdog_slot*WDOG_W+:WDOG_W];
        end else begin
          hit = 1'b0;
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

  assign rd_hit  = hit;
  assign rd_data = rd_value;

endmodule
