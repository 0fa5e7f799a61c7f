[options]
mode bmc
depth 140
timeout 600
multiclock on

[engines]
abc bmc3

[script]
read_slang -I . pmr_sync_bit.v pmr_cal_counter.v pmr_cal_ctrl.v pmr_formal_cal_cross.sv --top pmr_formal_cal_cross
prep -top pmr_formal_cal_cross

[files]
rtl/common/pmr_sync_bit.v
rtl/cal/pmr_cal_counter.v
rtl/cal/pmr_cal_ctrl.v
rtl/include/pmr_defs.vh
rtl/include/pmr_cal_defs.vh
dv/formal/pmr_formal_cal_cross.sv
