// Table port arbiter, parity and valid flags around the table SRAM.

module pmr_table (
    clk,
    rst_n,
    tw_valid,
    tw_ready,
    tw_pi,
    tw_index,
    tw_code,
    tw_residue,
    tv_clear,
    tv_set,
    tv_valid,
    lk_req,
    lk_index,
    lk_pi,
    lk_ack,
    lk_code,
    lk_residue,
    lk_perr,
    dbg_req,
    dbg_pi,
    dbg_index,
    dbg_ack,
    dbg_entry,
    dbg_perr
);

  `include "pmr_defs.vh"
  `include "pmr_table_defs.vh"

  input clk;
  input rst_n;
  // BUILDER WRITES
  input tw_valid;
  output tw_ready;
  input [PI_W-1:0] tw_pi;
  input [CODE_W-1:0] tw_index;
  input [CODE_W-1:0] tw_code;
  input [RES_W-1:0] tw_residue;
  // VALID FLAGS
  input tv_clear;  // pulse
  input [PI_NUM-1:0] tv_set;  // pulse per interpolator
  output [PI_NUM-1:0] tv_valid;
  // LOOKUPS, 13 steppers and the engine port
  input [LK_NUM-1:0] lk_req;
  input [LK_NUM*CODE_W-1:0] lk_index;
  input [LK_NUM*PI_W-1:0] lk_pi;
  output [LK_NUM-1:0] lk_ack;  // pulse
  output [CODE_W-1:0] lk_code;
  output [RES_W-1:0] lk_residue;
  output lk_perr;
  // DEBUG READS
  input dbg_req;
  input [PI_W-1:0] dbg_pi;
  input [CODE_W-1:0] dbg_index;
  output dbg_ack;  // pulse
  output [ENTRY_W-1:0] dbg_entry;
  output dbg_perr;

  // LOCAL SIZES
  localparam HALF_SEL = 0;  // index bit that selects the half word
  localparam BODY_W = ENTRY_W - 1;  // code and residue, under parity

  // VALID FLAGS
  reg [PI_NUM-1:0] tv_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tv_valid <= {PI_NUM{1'b0}};
    end else begin
      tv_valid <= (tv_clear ? {PI_NUM{1'b0}} : tv_valid) | tv_set;
    end
  end

  // PIPELINE CONTROL
  reg [LK_NUM-1:0] lk_stage1;  // granted last cycle
  reg [LK_NUM-1:0] lk_stage2;  // acknowledged this cycle
  reg dbg_stage1;
  reg dbg_stage2;
  reg [LK_NUM-1:0] rr_mask;  // requesters after the last grant

  // ARBITRATION
  // Builder writes always win, so tw_ready never drops.
  wire grant_write = tw_valid;
  wire debug_busy = dbg_stage1 || dbg_stage2;
  wire grant_debug = !tw_valid && dbg_req && !debug_busy;
  wire lookup_turn = !tw_valid && !grant_debug;
  wire [LK_NUM-1:0] lk_eligible = lk_req & ~lk_stage1 & ~lk_stage2;
  wire [LK_NUM-1:0] lk_after = lk_eligible & rr_mask;
  wire [LK_NUM-1:0] lk_pool = (lk_after != {LK_NUM{1'b0}}) ? lk_after : lk_eligible;
  wire [LK_NUM-1:0] lk_first = lk_pool & (~lk_pool + 1'b1);
  wire [LK_NUM-1:0] grant_lookup = lookup_turn ? lk_first : {LK_NUM{1'b0}};
  wire lookup_any = grant_lookup != {LK_NUM{1'b0}};

  assign tw_ready = 1'b1;

  // GRANTED LOOKUP
  reg [CODE_W-1:0] sel_index;
  reg [PI_W-1:0] sel_pi;
  integer i;

  always @(*) begin
    sel_index = {CODE_W{1'b0}};
    sel_pi = {PI_W{1'b0}};
    for (i = 0; i < LK_NUM; i = i + 1) begin
      sel_index = sel_index | (lk_index[i*CODE_W+:CODE_W] & {CODE_W{grant_lookup[i]}});
      sel_pi = sel_pi | (lk_pi[i*PI_W+:PI_W] & {PI_W{grant_lookup[i]}});
    end
  end

  wire [PI_NUM-1:0] sel_pi_hot = {{(PI_NUM - 1) {1'b0}}, 1'b1} << sel_pi;
  wire sel_table_valid = (tv_valid & sel_pi_hot) != {PI_NUM{1'b0}};
  wire lookup_ram = lookup_any && sel_table_valid;

  // SRAM PORT
  wire [BODY_W-1:0] write_body = {tw_residue, tw_code};
  wire [ENTRY_W-1:0] write_entry = {^write_body, write_body};
  wire ram_en = grant_write || grant_debug || lookup_ram;
  wire ram_we = grant_write;
  reg [RAM_ADDR_W-1:0] ram_addr;
  wire [RAM_DATA_W-1:0] ram_wdata = {write_entry, write_entry};
  wire [RAM_DATA_W-1:0] ram_wmask = tw_index[HALF_SEL] ? {{ENTRY_W{1'b1}}, {ENTRY_W{1'b0}}} :
      {{ENTRY_W{1'b0}}, {ENTRY_W{1'b1}}};
  wire [RAM_DATA_W-1:0] ram_rdata;

  always @(*) begin
    if (grant_write) ram_addr = {tw_pi, tw_index[CODE_W-1:HALF_SEL+1]};
    else if (grant_debug) ram_addr = {dbg_pi, dbg_index[CODE_W-1:HALF_SEL+1]};
    else ram_addr = {sel_pi, sel_index[CODE_W-1:HALF_SEL+1]};
  end

  pmr_table_ram u_ram (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_wmask(ram_wmask),
      .ram_rdata(ram_rdata)
  );

  // STAGE 1, SRAM read
  reg s1_upper;
  reg s1_identity;  // lookup of an invalid table
  reg [CODE_W-1:0] s1_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_stage1 <= {LK_NUM{1'b0}};
      dbg_stage1 <= 1'b0;
      rr_mask <= {LK_NUM{1'b1}};
    end else begin
      lk_stage1  <= grant_lookup;
      dbg_stage1 <= grant_debug;
      if (lookup_any) rr_mask <= ~(grant_lookup | (grant_lookup - 1'b1));
    end
  end

  always @(posedge clk) begin
    if (grant_debug) begin
      s1_upper <= dbg_index[HALF_SEL];
      s1_identity <= 1'b0;
      s1_index <= dbg_index;
    end else begin
      s1_upper <= sel_index[HALF_SEL];
      s1_identity <= !sel_table_valid;
      s1_index <= sel_index;
    end
  end

  // STAGE 2, parity check
  wire [ENTRY_W-1:0] read_entry = s1_upper ? ram_rdata[RAM_DATA_W-1:ENTRY_W] : ram_rdata[ENTRY_W-1:0];
  wire [ENTRY_W-1:0] identity_entry = {{(ENTRY_W - CODE_W) {1'b0}}, s1_index};
  reg [ENTRY_W-1:0] s2_entry;
  reg s2_perr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_stage2  <= {LK_NUM{1'b0}};
      dbg_stage2 <= 1'b0;
    end else begin
      lk_stage2  <= lk_stage1;
      dbg_stage2 <= dbg_stage1;
    end
  end

  always @(posedge clk) begin
    if (s1_identity) begin
      s2_entry <= identity_entry;
      s2_perr  <= 1'b0;
    end else begin
      s2_entry <= read_entry;
      s2_perr  <= ^read_entry;
    end
  end

  // RESPONSES
  assign lk_ack = lk_stage2;
  assign lk_code = s2_entry[ENT_CODE_LSB+:CODE_W];
  assign lk_residue = s2_entry[ENT_RES_LSB+:RES_W];
  assign lk_perr = s2_perr;
  assign dbg_ack = dbg_stage2;
  assign dbg_entry = s2_entry;
  assign dbg_perr = s2_perr;

endmodule
