rtl/ctrl/pmr_reg_status.v
dv/sva/pmr_reg_status_checker.sv
dv/formal/pmr_formal_status.sv
dv/formal/sim/pmr_formal_status_tb.sv
dv/sva/pmr_w1c_checker.sv
