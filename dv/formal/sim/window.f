rtl/track/pmr_window_ctrl.v
dv/sva/pmr_window_checker.sv
dv/formal/pmr_formal_window.sv
dv/formal/sim/pmr_formal_window_tb.sv
