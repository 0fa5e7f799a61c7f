// Random stimulus for the status register harness.

module pmr_formal_status_tb;

  localparam CYCLES = 20000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg wr_en = 1'b0;
  reg [11:0] addr_word = 12'd0;
  reg [31:0] pwdata = 32'd0;
  reg [3:0] tp_res_valid = 4'd0;
  reg [31:0] tp_res_bits = 32'd0;
  reg [14:0] ev_single = 15'd0;
  reg [12:0] ev_parity = 13'd0;
  reg [6:0] ev_wdog = 7'd0;
  reg [3:0] ev_lane_fallback = 4'd0;
  reg [12:0] ev_pi_fallback = 13'd0;
  integer races = 0;

  always #5 clk = ~clk;

  pmr_formal_status u_harness (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_en           (wr_en),
      .addr_word       (addr_word),
      .pwdata          (pwdata),
      .tp_res_valid    (tp_res_valid),
      .tp_res_bits     (tp_res_bits),
      .ev_single       (ev_single),
      .ev_parity       (ev_parity),
      .ev_wdog         (ev_wdog),
      .ev_lane_fallback(ev_lane_fallback),
      .ev_pi_fallback  (ev_pi_fallback)
  );

  // W1C RULES
  wire [15:0] sticky_set = {
    ev_single[13:10], ev_single[9] || |ev_lane_fallback || |ev_pi_fallback, ev_single[8],
    |ev_wdog, ev_single[7:5], |ev_parity, ev_single[4:0]
  };

  pmr_w1c_checker #(
      .W(16)
  ) u_sticky_checker (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_write(wr_en && addr_word == 12'h00C),
      .wdata      (pwdata[15:0]),
      .set        (sticky_set),
      .value      (u_harness.sticky)
  );

  pmr_w1c_checker #(
      .W(13)
  ) u_parity_checker (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_write(wr_en && addr_word == 12'h05C),
      .wdata      (pwdata[12:0]),
      .set        (ev_parity),
      .value      (u_harness.parity_pi)
  );

  // Events are sparse so that bits are seen both set and cleared.
  function [31:0] sparse;
    input integer width;
    integer bit_index;
    begin
      sparse = 32'd0;
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
        sparse[bit_index] = $urandom_range(15) == 0;
      end
    end
  endfunction

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(negedge clk);
      rst_n = $urandom_range(999) != 0;
      wr_en = $urandom_range(2) == 0;
      case ($urandom_range(7))
        0: addr_word = 12'h00C;  // STICKY
        1: addr_word = 12'h010;  // IRQ_EN
        2: addr_word = 12'h05C;  // PARITY_PI
        3: addr_word = 12'h0BC;  // WDOG_STATUS
        4: addr_word = 12'h0E0;  // LANE_FAIL
        5: addr_word = 12'h0E8;  // LANE_FALLBACK
        6: addr_word = 12'h0EC;  // PI_FALLBACK
        default: addr_word = 12'h004;
      endcase
      pwdata = $urandom;
      tp_res_valid = sparse(4);
      tp_res_bits = $urandom;
      ev_single = sparse(15);
      ev_parity = sparse(13);
      ev_wdog = sparse(7);
      ev_lane_fallback = sparse(4);
      ev_pi_fallback = sparse(13);
      if (wr_en && (ev_single != 0 || ev_parity != 0)) begin
        races = races + 1;
      end
    end
    if (races == 0) begin
      $error("no write met an event");
    end
    $display("status: %0d cycles, %0d writes beside events", CYCLES, races);
    $finish;
  end

endmodule
