rtl/common/pmr_sync_bit.v
rtl/cal/pmr_cal_counter.v
rtl/cal/pmr_cal_ctrl.v
dv/sva/pmr_cal_counter_checker.sv
dv/sva/pmr_cal_checker.sv
dv/sva/pmr_cal_cross_checker.sv
dv/formal/pmr_formal_cal_cross.sv
dv/formal/sim/pmr_formal_cal_cross_tb.sv
