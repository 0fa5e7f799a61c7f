[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -I . pmr_boot_cal.v pmr_boot_train.v pmr_boot_seq.v pmr_formal_boot_fine.sv --top pmr_formal_boot_fine
prep -top pmr_formal_boot_fine

[files]
rtl/ctrl/pmr_boot_cal.v
rtl/ctrl/pmr_boot_train.v
rtl/ctrl/pmr_boot_seq.v
rtl/include/pmr_defs.vh
rtl/include/pmr_cal_defs.vh
rtl/include/pmr_reg_defs.vh
rtl/include/pmr_recov_defs.vh
dv/formal/pmr_formal_boot_fine.sv
