// Proof harness of the code walk rules of the stepper and its output stage.

module pmr_formal_stepper (
    clk,
    por_n,
    rst_n,
    settle_low,
    mv_valid,
    mv_kind,
    mv_target,
    mv_abort,
    save_work,
    save_good,
    lk_answer,
    lk_code,
    lk_residue,
    lk_perr,
    init_done,
    maint_req,
    maint_ack
);

  `include "pmr_defs.vh"
  `include "pmr_gray.vh"

  // SETTLE is proved from 0 to 2^SETTLE_LOW_W - 1.
  localparam SETTLE_LOW_W = 3;
  localparam SPACE_W = SETTLE_LOW_W + 1;
  localparam [SPACE_W-1:0] SPACE_TOP = {SPACE_W{1'b1}};
  localparam IDLE_W = 1;
  localparam [IDLE_W-1:0] IDLE_QUIET = 1;  // idle cycles after which the code must hold

  input clk;
  input por_n;
  input rst_n;
  input [SETTLE_LOW_W-1:0] settle_low;
  input mv_valid;
  input [MV_KIND_W-1:0] mv_kind;
  input [CODE_W-1:0] mv_target;
  input mv_abort;
  input save_work;
  input save_good;
  input lk_answer;  // the table answers a pending lookup
  input [CODE_W-1:0] lk_code;
  input [RES_W-1:0] lk_residue;
  input lk_perr;
  input init_done;
  input maint_req;
  input maint_ack;

  // POWER-ON
  // por_n is asserted once at the start, with rst_n, and SETTLE is taken
  // then and held.
  reg por_done_q;
  reg past_valid_q;
  reg [SETTLE_LOW_W-1:0] settle_q;
  wire stage_por_n;
  wire stepper_rst_n;

  initial begin
    por_done_q   = 1'b0;
    past_valid_q = 1'b0;
  end

  always @(posedge clk) begin
    por_done_q <= 1'b1;
    if (!por_done_q) begin
      settle_q <= settle_low;
    end
  end

  assign stage_por_n   = por_done_q;
  assign stepper_rst_n = por_done_q && rst_n;

  // DESIGN
  wire mv_ready;
  wire mv_done;
  wire mv_err;
  wire lk_req;
  wire [CODE_W-1:0] lk_index;
  wire step_req;
  wire step_dir;
  wire [CODE_W-1:0] pi_code;
  wire pi_update;
  wire out_pending;
  wire [CODE_W-1:0] st_raw;
  wire [CODE_W-1:0] st_index;
  wire [RES_W-1:0] st_residue;
  wire st_busy;
  wire st_settled;
  wire [CODE_W-1:0] st_work_index;
  wire [CODE_W-1:0] st_good_index;

  pmr_stepper u_stepper (
      .clk          (clk),
      .rst_n        (stepper_rst_n),
      .cfg_settle   ({{(SETTLE_W - SETTLE_LOW_W) {1'b0}}, settle_q}),
      .mv_valid     (mv_valid),
      .mv_kind      (mv_kind),
      .mv_target    (mv_target),
      .mv_ready     (mv_ready),
      .mv_done      (mv_done),
      .mv_err       (mv_err),
      .mv_abort     (mv_abort),
      .save_work    (save_work),
      .save_good    (save_good),
      .lk_req       (lk_req),
      .lk_index     (lk_index),
      .lk_ack       (lk_req && lk_answer),
      .lk_code      (lk_code),
      .lk_residue   (lk_residue),
      .lk_perr      (lk_perr),
      .step_req     (step_req),
      .step_dir     (step_dir),
      .out_code     (pi_code),
      .out_pending  (out_pending),
      .st_raw       (st_raw),
      .st_index     (st_index),
      .st_residue   (st_residue),
      .st_busy      (st_busy),
      .st_settled   (st_settled),
      .st_work_index(st_work_index),
      .st_good_index(st_good_index)
  );

  pmr_pi_out u_out (
      .clk        (clk),
      .por_n      (stage_por_n),
      .step_req   (step_req),
      .step_dir   (step_dir),
      .init_done  (init_done),
      .maint_req  (maint_req),
      .maint_ack  (maint_ack),
      .pi_code    (pi_code),
      .pi_update  (pi_update),
      .out_pending(out_pending)
  );

  // HISTORY
  // The window is the one the stage sees, after its synchronizers.
  wire window_open = !u_out.init_done_sync || (u_out.maint_req_sync && maint_ack);
  wire [CODE_W-1:0] code_now = gray_to_binary(pi_code);

  reg [CODE_W-1:0] code_last_q;
  reg update_last_q;
  reg window_last_q;
  reg owed_q;  // the code changed and its strobe has not come
  reg [SPACE_W-1:0] space_q;  // cycles since the last strobe
  reg strobe_seen_q;
  reg [IDLE_W-1:0] idle_q;  // cycles the stepper has been idle

  wire [CODE_W-1:0] code_step = code_now - gray_to_binary(code_last_q);
  wire code_moved = pi_code != code_last_q;
  wire [CODE_W-1:0] gray_diff = pi_code ^ code_last_q;

  always @(posedge clk) begin
    past_valid_q  <= por_done_q;
    code_last_q   <= pi_code;
    update_last_q <= pi_update;
    window_last_q <= window_open;
  end

  always @(posedge clk or negedge stage_por_n) begin
    if (!stage_por_n) begin
      owed_q <= 1'b0;
      space_q <= SPACE_TOP;
      strobe_seen_q <= 1'b0;
      idle_q <= {IDLE_W{1'b0}};
    end else begin
      if (code_moved) begin
        owed_q <= 1'b1;
      end else if (pi_update) begin
        owed_q <= 1'b0;
      end
      if (pi_update) begin
        space_q <= 1;
        strobe_seen_q <= 1'b1;
      end else if (space_q != SPACE_TOP) begin
        space_q <= space_q + 1'b1;
      end
      if (!mv_ready || (mv_valid && mv_ready)) begin
        idle_q <= {IDLE_W{1'b0}};
      end else if (idle_q != IDLE_QUIET) begin
        idle_q <= idle_q + 1'b1;
      end
    end
  end

  // CODE RULES
  always @(posedge clk) begin
    if (past_valid_q) begin
      // one gray bit, to a neighbour code, and only once the last code has
      // had its strobe
      if (code_moved) begin
        assert ((gray_diff & (gray_diff - 1'b1)) == 0);
        assert (code_step == 7'd1 || code_step == 7'd127);
        assert (!owed_q);
        assert (!update_last_q && !pi_update);
      end

      // a strobe is one cycle long, follows a change and rises only with
      // the window open in the cycle before
      if (pi_update) begin
        assert (!update_last_q);
        assert (owed_q);
        assert (window_last_q);
      end

      // SETTLE full cycles between two strobes
      if (pi_update && strobe_seen_q) begin
        assert (space_q >= {1'b0, settle_q} + 1'b1);
      end

      // a stepper idle for some cycles, after a move, an abort or rst_n,
      // leaves its interpolator where it is
      if (idle_q == IDLE_QUIET) begin
        assert (!code_moved);
      end
    end
  end

endmodule
