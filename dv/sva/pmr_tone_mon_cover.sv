// Cover points of the tone monitor.

module pmr_tone_mon_cover (
    clk,
    rst_n,
    tm_short_done,
    tm_long_done,
    tm_ratio_ok,
    short_low,
    short_high
);

  input clk;
  input rst_n;
  input tm_short_done;  // pulse
  input tm_long_done;  // pulse
  input tm_ratio_ok;
  input short_low;  // short count below BAND_MIN
  input short_high;  // short count above BAND_MAX

  // TONES REJECTED BY EACH RULE
  c_tone_band_low :
  cover property (@(posedge clk) disable iff (!rst_n) tm_short_done && short_low);

  c_tone_band_high :
  cover property (@(posedge clk) disable iff (!rst_n) tm_short_done && short_high);

  c_tone_ratio_short :
  cover property (@(posedge clk) disable iff (!rst_n) tm_short_done && !tm_ratio_ok);

  c_tone_ratio_long :
  cover property (@(posedge clk) disable iff (!rst_n) tm_long_done && !tm_ratio_ok);

endmodule

bind pmr_tone_mon pmr_tone_mon_cover u_tone_mon_cover (
    .clk(clk),
    .rst_n(rst_n),
    .tm_short_done(tm_short_done),
    .tm_long_done(tm_long_done),
    .tm_ratio_ok(tm_ratio_ok),
    .short_low(tm_short_count < cfg_band_min),
    .short_high(tm_short_count > cfg_band_max)
);
