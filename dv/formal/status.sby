[options]
mode prove
timeout 600
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . pmr_reg_status.v pmr_formal_status.sv --top pmr_formal_status
prep -top pmr_formal_status

[files]
rtl/ctrl/pmr_reg_status.v
rtl/include/pmr_defs.vh
rtl/include/pmr_reg_defs.vh
rtl/include/pmr_trn_defs.vh
dv/formal/pmr_formal_status.sv
