// Proof harness of interpolator ownership in the move multiplexer.

module pmr_formal_move_mux (
    clk,
    rst_n,
    own_code,
    offer,
    offer_kind,
    offer_target,
    withdraw,
    client_abort,
    mv_ready
);

  `include "pmr_defs.vh"

  localparam CLIENT_NUM = 5;  // supervisor, calibration, leveling, eye, tracker
  localparam [OWN_W-1:0] CLIENT_OWNER[0:CLIENT_NUM-1] = '{OWN_SUP, OWN_CAL, OWN_WL, OWN_EYE, OWN_TRK};
  localparam MOVE_W = MV_KIND_W + CODE_W;

  input clk;
  input rst_n;
  input [PI_NUM*OWN_W-1:0] own_code;
  input [CLIENT_NUM*PI_NUM-1:0] offer;  // a client starts a new move
  input [MV_KIND_W-1:0] offer_kind;
  input [CODE_W-1:0] offer_target;
  input [CLIENT_NUM*PI_NUM-1:0] withdraw;  // engine aborted, pending move dropped
  input [CLIENT_NUM*PI_NUM-1:0] client_abort;
  input [PI_NUM-1:0] mv_ready;

  // OWNER CODES
  // The sequencer and the recovery unit give only the five owner codes. For
  // codes 5 to 7 the multiplexer forwards the supervisor's move without its
  // ready, so those codes are left out here and asserted absent in the
  // bound checker.
  wire [PI_NUM*OWN_W-1:0] own_sel;

  genvar pi_code;
  generate
    for (pi_code = 0; pi_code < PI_NUM; pi_code = pi_code + 1) begin : g_code
      assign own_sel[pi_code*OWN_W+:OWN_W] = own_code[pi_code*OWN_W+:OWN_W] > OWN_TRK ?
          OWN_SUP : own_code[pi_code*OWN_W+:OWN_W];
    end
  endgenerate

  // HISTORY
  reg reset_seen_q;  // assertions start after the first reset

  initial reset_seen_q = 1'b0;

  always @(posedge clk) begin
    reset_seen_q <= reset_seen_q || !rst_n;
  end

  // CLIENT MOVE PORTS
  // Each client holds its move until its own ready, unless its engine is
  // aborted while another client owns the interpolator.
  reg [CLIENT_NUM*PI_NUM-1:0] valid_q;
  reg [MOVE_W-1:0] move_q[0:CLIENT_NUM*PI_NUM-1];
  wire [CLIENT_NUM*PI_NUM-1:0] ready;
  wire [CLIENT_NUM*PI_NUM-1:0] owned;

  genvar client;
  genvar pi;
  generate
    for (client = 0; client < CLIENT_NUM; client = client + 1) begin : g_client
      for (pi = 0; pi < PI_NUM; pi = pi + 1) begin : g_pi
        localparam PORT = client * PI_NUM + pi;
        wire [OWN_W-1:0] owner = own_sel[pi*OWN_W+:OWN_W];

        assign owned[PORT] = owner == CLIENT_OWNER[client];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            valid_q[PORT] <= 1'b0;
            move_q[PORT]  <= {MOVE_W{1'b0}};
          end else if (valid_q[PORT] && ready[PORT]) begin
            valid_q[PORT] <= 1'b0;
          end else if (valid_q[PORT] && withdraw[PORT] && !owned[PORT]) begin
            valid_q[PORT] <= 1'b0;
          end else if (!valid_q[PORT] && offer[PORT]) begin
            valid_q[PORT] <= 1'b1;
            move_q[PORT]  <= {offer_kind, offer_target};
          end
        end
      end
    end
  endgenerate

  // BUS PACKING
  wire [PI_NUM-1:0] client_valid[0:CLIENT_NUM-1];
  wire [PI_NUM*MV_KIND_W-1:0] client_kind[0:CLIENT_NUM-1];
  wire [PI_NUM*CODE_W-1:0] client_target[0:CLIENT_NUM-1];
  wire [PI_NUM-1:0] client_ready[0:CLIENT_NUM-1];

  generate
    for (client = 0; client < CLIENT_NUM; client = client + 1) begin : g_pack
      for (pi = 0; pi < PI_NUM; pi = pi + 1) begin : g_pi
        localparam PORT = client * PI_NUM + pi;
        assign client_valid[client][pi] = valid_q[PORT];
        assign client_kind[client][pi*MV_KIND_W+:MV_KIND_W] = move_q[PORT][MOVE_W-1:CODE_W];
        assign client_target[client][pi*CODE_W+:CODE_W] = move_q[PORT][CODE_W-1:0];
        assign ready[PORT] = client_ready[client][pi];
      end
    end
  endgenerate

  wire [PI_NUM-1:0] mv_valid;
  wire [PI_NUM*MV_KIND_W-1:0] mv_kind;
  wire [PI_NUM*CODE_W-1:0] mv_target;
  wire [PI_NUM-1:0] mv_abort;

  pmr_move_mux u_mux (
      .own_sel      (own_sel),
      .sup_mv_valid (client_valid[0]),
      .sup_mv_kind  (client_kind[0]),
      .sup_mv_target(client_target[0]),
      .sup_mv_ready (client_ready[0]),
      .sup_mv_abort (client_abort[0*PI_NUM+:PI_NUM]),
      .cal_mv_valid (client_valid[1]),
      .cal_mv_kind  (client_kind[1]),
      .cal_mv_target(client_target[1]),
      .cal_mv_ready (client_ready[1]),
      .cal_mv_abort (client_abort[1*PI_NUM+:PI_NUM]),
      .wl_mv_valid  (client_valid[2]),
      .wl_mv_kind   (client_kind[2]),
      .wl_mv_target (client_target[2]),
      .wl_mv_ready  (client_ready[2]),
      .wl_mv_abort  (client_abort[2*PI_NUM+:PI_NUM]),
      .eye_mv_valid (client_valid[3]),
      .eye_mv_kind  (client_kind[3]),
      .eye_mv_target(client_target[3]),
      .eye_mv_ready (client_ready[3]),
      .eye_mv_abort (client_abort[3*PI_NUM+:PI_NUM]),
      .trk_mv_valid (client_valid[4]),
      .trk_mv_kind  (client_kind[4]),
      .trk_mv_target(client_target[4]),
      .trk_mv_ready (client_ready[4]),
      .trk_mv_abort (client_abort[4*PI_NUM+:PI_NUM]),
      .mv_valid     (mv_valid),
      .mv_kind      (mv_kind),
      .mv_target    (mv_target),
      .mv_ready     (mv_ready),
      .mv_abort     (mv_abort)
  );

  // ONE OWNER, ONE TAKER
  // A move is lost when its client sees ready and the stepper does not take
  // it, and doubled when the stepper takes it and the client does not see
  // ready and offers it again.
  generate
    for (pi = 0; pi < PI_NUM; pi = pi + 1) begin : g_check
      wire [OWN_W-1:0] owner = own_sel[pi*OWN_W+:OWN_W];
      wire stepper_take = mv_valid[pi] && mv_ready[pi];
      reg [CLIENT_NUM-1:0] ready_any;
      reg [CLIENT_NUM-1:0] owned_any;
      reg [CLIENT_NUM-1:0] taken_any;
      reg [MOVE_W-1:0] owner_move;
      reg owner_valid;
      reg owner_abort;
      integer index;

      always @* begin
        owner_move = {MOVE_W{1'b0}};
        owner_valid = 1'b0;
        owner_abort = 1'b0;
        for (index = 0; index < CLIENT_NUM; index = index + 1) begin
          ready_any[index] = ready[index*PI_NUM+pi];
          owned_any[index] = owned[index*PI_NUM+pi];
          taken_any[index] = ready[index*PI_NUM+pi] && valid_q[index*PI_NUM+pi];
          if (owned[index*PI_NUM+pi]) begin
            owner_move  = move_q[index*PI_NUM+pi];
            owner_valid = valid_q[index*PI_NUM+pi];
            owner_abort = client_abort[index*PI_NUM+pi];
          end
        end
      end

      always @(posedge clk) begin
        if (rst_n && reset_seen_q) begin
          // one owner, and ready to it alone
          assert (owned_any != 0 && (owned_any & (owned_any - 1'b1)) == 0);
          assert ((ready_any & ~owned_any) == 0);
          assert ((ready_any & (ready_any - 1'b1)) == 0);

          // the stepper sees the owner's port
          assert (mv_valid[pi] == owner_valid);
          assert (mv_abort[pi] == owner_abort);
          assert (!mv_valid[pi] || {mv_kind[pi*MV_KIND_W+:MV_KIND_W], mv_target[pi*CODE_W+:CODE_W]} == owner_move);
          assert ((taken_any != 0) == stepper_take);
        end
      end
    end
  endgenerate

endmodule
