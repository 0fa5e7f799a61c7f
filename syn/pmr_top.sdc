# CLOCKS
set clk_period 12.5
set tone_period 11.9
create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name tone_clk -period $tone_period [get_ports tone_clk]

# The synchronizers carry every crossing, so their first flops need no
# exception beyond these groups.
set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks tone_clk]

# PORT TIMING
set io_max [expr {0.25 * $clk_period}]
set io_min [expr {0.05 * $clk_period}]
set tone_io_max [expr {0.25 * $tone_period}]
set tone_io_min [expr {0.05 * $tone_period}]

set clk_inputs [get_ports {rst_n por_n trn_gnt maint_ack dq_smp* dqs_smp* smp_valid* psel penable pwrite paddr* pwdata*}]
set clk_outputs [get_ports {pi_code* pi_update* trn_req trn_cmd* maint_req init_done prdata* pready pslverr irq}]
set tone_inputs [get_ports {tone_rst_n pd_xor* pd_early*}]

set_input_delay -clock clk -max $io_max $clk_inputs
set_input_delay -clock clk -min $io_min $clk_inputs
set_input_delay -clock tone_clk -max $tone_io_max $tone_inputs
set_input_delay -clock tone_clk -min $tone_io_min $tone_inputs
set_output_delay -clock clk -max $io_max $clk_outputs
set_output_delay -clock clk -min [expr {-$io_min}] $clk_outputs

# PORT LOADS
set_load 0.01 [all_outputs]
