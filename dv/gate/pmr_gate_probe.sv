// Probe of a gate netlist, which has no internal nets to report.

// The harness links the calls of the full probe, so they are declared here
// and never made. Tests that depend on the probe's reports cannot run on a
// netlist.
module pmr_gate_probe (
    clk
);

  input clk;

  import "DPI-C" function void pmr_probe_result(
    input int pi,
    input int code,
    input int xcount,
    input int ecount
  );

  import "DPI-C" function void pmr_probe_count_end();

  import "DPI-C" function void pmr_probe_request(
    input int level,
    input int cmd
  );

  import "DPI-C" function void pmr_probe_tone_side(
    input int req,
    input int cmd,
    input int gate_short,
    input int gate_long
  );

endmodule

bind pmr_top pmr_gate_probe u_pmr_probe (.clk(clk));
