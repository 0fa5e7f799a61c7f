# CLOCKS
# The tone is timed at the top of its band (84 MHz).
set clk_period 12.5
set tone_period [expr {1000.0 / 84.0}]

# A unit laid out alone may lack a clock port. Its clock is then virtual, so
# the port delays of that domain still have a reference.
foreach {clock_name clock_period} [list clk $clk_period tone_clk $tone_period] {
  set clock_port [get_ports -quiet $clock_name]
  if {[llength $clock_port] > 0} {
    create_clock -name $clock_name -period $clock_period $clock_port
  } else {
    create_clock -name $clock_name -period $clock_period
  }
}

# The clocks have no fixed phase to each other. Paths between them are kept
# in timing, so the bundles below keep their bounds. Every other crossing is
# cut at the first flop of its synchronizer.
set_clock_groups -asynchronous -allow_paths -group [get_clocks clk] -group [get_clocks tone_clk]

# PORT GROUPS
# Ports of the tone domain are known by name at the top. A unit without a clk
# port (the tone counter) is in the tone domain as a whole.
proc port_names {ports} {
  set names {}
  foreach port $ports {
    lappend names [get_name $port]
  }
  return $names
}

proc ports_except {ports excluded} {
  set excluded_names [port_names $excluded]
  set kept {}
  foreach port $ports {
    if {[lsearch -exact $excluded_names [get_name $port]] < 0} {
      lappend kept $port
    }
  }
  return $kept
}

set data_inputs [ports_except [all_inputs] [get_ports -quiet {clk tone_clk}]]
set data_outputs [all_outputs]
if {[llength [get_ports -quiet clk]] > 0} {
  set tone_inputs [get_ports -quiet {tone_rst_n* pd_xor* pd_early*}]
  set tone_outputs {}
} else {
  set tone_inputs $data_inputs
  set tone_outputs $data_outputs
}
set clk_inputs [ports_except $data_inputs $tone_inputs]
set clk_outputs [ports_except $data_outputs $tone_outputs]

# PORT DELAYS
# Other logic takes a quarter of the period on each side at most and
# 5 percent at least.
foreach {clock_name clock_period inputs outputs} [list \
    clk $clk_period $clk_inputs $clk_outputs \
    tone_clk $tone_period $tone_inputs $tone_outputs] {
  set delay_max [expr {0.25 * $clock_period}]
  set delay_min [expr {0.05 * $clock_period}]
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock_name -max $delay_max $inputs
    set_input_delay -clock $clock_name -min $delay_min $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock_name -max $delay_max $outputs
    set_output_delay -clock $clock_name -min [expr {-$delay_min}] $outputs
  }
}

# PORT LOADS
set_load 0.01 [all_outputs]

# CLOCK CROSSINGS
# The registers are named as in the whole block. A unit that lacks either
# end of a crossing skips it, because an empty list would widen the exception.
proc cross_exception {launch capture command args} {
  if {[llength $launch] > 0 && [llength $capture] > 0} {
    $command -from $launch -to $capture {*}$args
  }
}

# Synchronized bits and the tone reset. The tone monitor laid out alone
# keeps the synchronizer of its tone reset input.
cross_exception [get_clocks clk] \
  [get_cells -quiet {u_cal_counter.u_sync_req.meta_q* u_rst_tone.*}] set_false_path
cross_exception [get_clocks tone_clk] \
  [get_cells -quiet {u_cal_ctrl.u_sync_ack.meta_q* u_tone_mon.u_sync_*.meta_q*
    u_sync_tone_rst.meta_q*}] set_false_path

# The tone domain decodes the command bundle (cc_cmd, cc_log2) once the
# synchronized request has risen, and the controller loads the count bundle
# through its select while the synchronized ack holds it. Each bundle must
# settle within one period of the capturing clock, with no clock latency and
# no hold check, as a datapath-only bound.
set command_launch [get_cells -quiet {u_cal_ctrl.cc_cmd* u_cal_ctrl.cc_log2*}]
set command_capture [get_cells -quiet {u_cal_counter.state_q* u_cal_counter.run_left_q*
  u_cal_counter.long_left_q* u_cal_counter.cc_ack* u_cal_counter.cc_gate_*}]
cross_exception $command_launch $command_capture set_false_path -hold
cross_exception $command_launch $command_capture set_max_delay -ignore_clock_latency $tone_period

set count_launch [get_cells -quiet {u_cal_counter.cc_xor_cnt* u_cal_counter.cc_early_cnt*}]
set count_capture [get_cells -quiet {u_cal_ctrl.res_xor* u_cal_ctrl.res_early*}]
cross_exception $count_launch $count_capture set_false_path -hold
cross_exception $count_launch $count_capture set_max_delay -ignore_clock_latency $clk_period
