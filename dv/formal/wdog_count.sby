[options]
mode prove
timeout 600
depth 6

[engines]
smtbmc yices

[script]
read_slang -I . pmr_wdog_count.v pmr_formal_wdog_count.sv --top pmr_formal_wdog_count
prep -top pmr_formal_wdog_count

[files]
rtl/ctrl/pmr_wdog_count.v
rtl/include/pmr_defs.vh
dv/formal/pmr_formal_wdog_count.sv
