[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -I . pmr_wdog_count.v pmr_watchdog.v pmr_formal_watchdog.sv --top pmr_formal_watchdog
prep -top pmr_formal_watchdog

[files]
rtl/ctrl/pmr_wdog_count.v
rtl/ctrl/pmr_watchdog.v
rtl/include/pmr_defs.vh
dv/formal/pmr_formal_watchdog.sv
