rtl/ctrl/pmr_wdog_count.v
rtl/ctrl/pmr_watchdog.v
dv/sva/pmr_wdog_checker.sv
dv/formal/pmr_formal_watchdog.sv
dv/formal/sim/pmr_formal_watchdog_tb.sv
