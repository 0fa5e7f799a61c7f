// Interpolator ownership rules of the stepper move multiplexer.

module pmr_move_mux_checker (
    clk,
    rst_n,
    own_sel,
    client_valid,
    client_ready,
    mv_valid,
    mv_ready
);

  `include "pmr_defs.vh"

  localparam CLIENT_NUM = 5;  // supervisor, calibration, leveling, eye, tracker

  input clk;
  input rst_n;
  input [PI_NUM*OWN_W-1:0] own_sel;
  input [CLIENT_NUM*PI_NUM-1:0] client_valid;  // client c at [c*PI_NUM +: PI_NUM]
  input [CLIENT_NUM*PI_NUM-1:0] client_ready;
  input [PI_NUM-1:0] mv_valid;
  input [PI_NUM-1:0] mv_ready;

  localparam [OWN_W*CLIENT_NUM-1:0] CLIENT_OWNER = {OWN_TRK, OWN_EYE, OWN_WL, OWN_CAL, OWN_SUP};

  genvar pi;
  generate
    for (pi = 0; pi < PI_NUM; pi = pi + 1) begin : g_pi
      logic [OWN_W-1:0] owner;
      logic [CLIENT_NUM-1:0] owned;
      logic [CLIENT_NUM-1:0] ready;
      logic [CLIENT_NUM-1:0] taken;
      logic owner_valid;

      always_comb begin
        owner = own_sel[pi*OWN_W+:OWN_W];
        owner_valid = 1'b0;
        for (int client = 0; client < CLIENT_NUM; client++) begin
          owned[client] = owner == CLIENT_OWNER[client*OWN_W+:OWN_W];
          ready[client] = client_ready[client*PI_NUM+pi];
          taken[client] = client_ready[client*PI_NUM+pi] && client_valid[client*PI_NUM+pi];
          if (owned[client]) begin
            owner_valid = client_valid[client*PI_NUM+pi];
          end
        end
      end

      a_owner_code :
      assert property (@(posedge clk) disable iff (!rst_n) owner <= OWN_TRK)
      else $error("interpolator %0d has no owner", pi);

      a_ready_to_owner :
      assert property (@(posedge clk) disable iff (!rst_n) (ready & ~owned) == 0 && $onehot0(ready))
      else $error("interpolator %0d gave ready to a client that does not own it", pi);

      a_owner_forwarded :
      assert property (@(posedge clk) disable iff (!rst_n) mv_valid[pi] == owner_valid)
      else $error("interpolator %0d took a move from a client that does not own it", pi);

      a_taken_once :
      assert property (@(posedge clk) disable iff (!rst_n) (mv_valid[pi] && mv_ready[pi]) == (taken != 0))
      else $error("interpolator %0d took a move that its owner did not see taken", pi);
    end
  endgenerate

endmodule

bind pmr_top pmr_move_mux_checker u_move_mux_checker (
    .clk(clk),
    .rst_n(rst_ctl_n),
    .own_sel(own_sel),
    .client_valid({trk_mv_valid, eye_mv_valid, wl_mv_valid, cal_mv_valid, sup_mv_valid}),
    .client_ready({trk_mv_ready, eye_mv_ready, wl_mv_ready, cal_mv_ready, sup_mv_ready}),
    .mv_valid(mv_valid),
    .mv_ready(mv_ready)
);
