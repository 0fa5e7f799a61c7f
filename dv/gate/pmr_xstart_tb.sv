// Takes a gate netlist from an unknown state through reset and checks its control outputs.

`timescale 1ns / 10ps

module pmr_xstart_tb;

  `include "pmr_defs.vh"
  `include "pmr_trn_defs.vh"
  `include "pmr_reg_defs.vh"

  localparam real CLK_HALF = 6.25;
  localparam real TONE_HALF = 6.494;  // 77 MHz
  localparam RESET_CYCLES = 8;
  localparam CHECK_CYCLES = 400;

  reg clk = 1'b0;
  reg tone_clk = 1'b0;
  reg rst_n = 1'b0;
  reg por_n = 1'b0;
  reg tone_rst_n = 1'b0;

  wire [PI_NUM*CODE_W-1:0] pi_code;
  wire [PI_NUM-1:0] pi_update;
  wire trn_req;
  wire [TRN_CMD_W-1:0] trn_cmd;
  wire maint_req;
  wire init_done;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  integer cycle;
  integer unknown_cycles = 0;

  always #(CLK_HALF) clk = ~clk;
  always #(TONE_HALF) tone_clk = ~tone_clk;

  pmr_top u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .por_n     (por_n),
      .tone_clk  (tone_clk),
      .tone_rst_n(tone_rst_n),
      .pi_code   (pi_code),
      .pi_update (pi_update),
      .pd_xor    ({PI_NUM{1'b0}}),
      .pd_early  ({PI_NUM{1'b0}}),
      .dq_smp    ({(LANE_NUM * BURST_W) {1'b0}}),
      .dqs_smp   ({(LANE_NUM * DQS_W) {1'b0}}),
      .smp_valid ({LANE_NUM{1'b0}}),
      .trn_req   (trn_req),
      .trn_cmd   (trn_cmd),
      .trn_gnt   (1'b0),
      .maint_req (maint_req),
      .maint_ack (1'b0),
      .init_done (init_done),
      .psel      (1'b0),
      .penable   (1'b0),
      .pwrite    (1'b0),
      .paddr     ({APB_ADDR_W{1'b0}}),
      .pwdata    (32'd0),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .irq       (irq)
  );

  // CHECK
  task check_outputs;
    begin
      if ($isunknown(
              {pi_code, pi_update, trn_req, trn_cmd, maint_req, init_done, irq, pready, pslverr}
          )) begin
        unknown_cycles = unknown_cycles + 1;
        $error(
            "cycle %0d: pi_code %h pi_update %b trn_req %b trn_cmd %h maint_req %b init_done %b irq %b pready %b pslverr %b",
            cycle, pi_code, pi_update, trn_req, trn_cmd, maint_req, init_done, irq, pready,
            pslverr);
      end
    end
  endtask

  // RESET AND RUN
  // The resets are released between clock edges, and the outputs are checked
  // from the last cycle of reset on.
  initial begin
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
    end
    #1;
    check_outputs;
    @(negedge clk);
    por_n = 1'b1;
    rst_n = 1'b1;
    tone_rst_n = 1'b1;
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #1;
      check_outputs;
    end
    if (unknown_cycles == 0) begin
      $display("PASS xstart: every control output known for %0d cycles after reset", CHECK_CYCLES);
    end else begin
      $display("FAIL xstart: unknown control outputs in %0d cycles", unknown_cycles);
    end
    $finish;
  end

endmodule
